// Assertions on the slot claim, announce, hold and cycle bound of the FP divider.
module rn_fdiv_chk
  import rn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                        fpu_fdiv_start_ex,
    input logic                        fpu_fdiv_kill_ex,
    input fp_fmt_e                     start_fmt,
    input logic        [WBS_SLOTS-1:0] wbs_fdiv_slot_busy,
    input slot_claim_t                 fdiv_wbs_claim,
    input logic                        fpu_fdiv_slot_taken,
    input slot_claim_t                 fdiv_fpu_slot_held,
    input slot_claim_t                 fdiv_fpu_slot_free,
    input logic                        fdiv_fpu_busy,
    input logic                        fdiv_fpu_launch,
    input logic                        fdiv_fpu_last,
    input logic                        fdiv_fpu_dead,
    input fp_result_t                  fdiv_fpu_result,
    input logic                        hold
);

  localparam int BoundD = 32;  // select to R1 with the slot free
  localparam int BoundS = 18;
  localparam int StartOfs = 2;  // the unit starts in EX1
  localparam int CountW = 8;

  // OWN MODEL OF THE CLAIMED SLOT
  // slot_in_q counts down to the R1 slot of the last claim, zero when none.
  logic [WBS_OFS_W-1:0] slot_in_q;
  logic                 live;

  assign live = fdiv_fpu_busy && !fdiv_fpu_dead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_in_q <= '0;
    end else if (!live || fdiv_fpu_last || fpu_fdiv_slot_taken) begin
      slot_in_q <= '0;
    end else if (fdiv_wbs_claim.valid) begin
      slot_in_q <= fdiv_wbs_claim.offset - WBS_OFS_W'(1);
    end else if (slot_in_q != '0) begin
      slot_in_q <= slot_in_q - WBS_OFS_W'(1);
    end
  end

  // OWN MODEL OF THE CYCLE BOUND
  // age_q counts cycles from the start in EX1. The bound is checked only while
  // the slot table has been empty and no claim was taken back.
  logic [   CountW-1:0] age_q;
  logic                 double_q;
  logic                 crowded_q;
  int                   bound;
  logic [WBS_SLOTS-1:0] other_busy;  // slots held by others

  always_comb begin
    other_busy = wbs_fdiv_slot_busy;
    if (fdiv_fpu_slot_held.valid) other_busy[fdiv_fpu_slot_held.offset] = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q     <= '0;
      double_q  <= 1'b0;
      crowded_q <= 1'b0;
    end else if (fpu_fdiv_start_ex && !fpu_fdiv_kill_ex && !fdiv_fpu_busy) begin
      age_q     <= CountW'(1);
      double_q  <= start_fmt == FMT_D;
      crowded_q <= wbs_fdiv_slot_busy != '0;
    end else if (fdiv_fpu_busy) begin
      if (age_q != '1) age_q <= age_q + CountW'(1);
      if (other_busy != '0 || fpu_fdiv_slot_taken) crowded_q <= 1'b1;
    end
  end

  // R1 is one cycle after the last cycle and the start two cycles after select
  assign bound = (double_q ? BoundD : BoundS) - StartOfs - 1;

  // ONE DIVIDE AT A TIME
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    fpu_fdiv_start_ex && !fpu_fdiv_kill_ex |-> !fdiv_fpu_busy);

  a_single_claim :
  assert property (@(posedge clk) disable iff (!rst_n)
    fdiv_wbs_claim.valid |-> !fdiv_fpu_slot_held.valid && fdiv_fpu_busy && !fdiv_fpu_dead);

  // CLAIM RULES
  a_claim_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
    fdiv_wbs_claim.valid |-> fdiv_wbs_claim.offset >= WBS_OFS_W'(3) &&
        fdiv_wbs_claim.offset != WBS_OFS_W'(FP_SLOT_OFS) &&
        fdiv_wbs_claim.offset != WBS_OFS_W'(FP_FIX_SLOT_OFS));

  a_claim_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    fdiv_wbs_claim.valid |-> !wbs_fdiv_slot_busy[fdiv_wbs_claim.offset]);

  a_take_back_far_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    fpu_fdiv_slot_taken |-> fdiv_fpu_slot_held.valid &&
        fdiv_fpu_slot_held.offset == WBS_OFS_W'(FP_FIX_SLOT_OFS));

  // ANNOUNCE AND LAST CYCLE
  a_launch_late :
  assert property (@(posedge clk) disable iff (!rst_n) fdiv_fpu_launch |-> fdiv_fpu_busy);

  a_launch_leads_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    fdiv_fpu_launch && !fdiv_fpu_dead ##1 !fdiv_fpu_dead ##1 !fdiv_fpu_dead |-> fdiv_fpu_last);

  a_last_after_launch :
  assert property (@(posedge clk) disable iff (!rst_n) fdiv_fpu_last && !fdiv_fpu_dead |-> $past(
      fdiv_fpu_launch, 2
  ));

  // RESULT HELD UNTIL ITS SLOT
  a_last_in_own_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    fdiv_fpu_last && !fdiv_fpu_dead |-> slot_in_q == WBS_OFS_W'(1));

  a_last_from_hold :
  assert property (@(posedge clk) disable iff (!rst_n) fdiv_fpu_last |-> hold);

  a_result_held :
  assert property (@(posedge clk) disable iff (!rst_n) hold && $past(
      hold
  ) |-> $stable(
      fdiv_fpu_result
  ));

  // CYCLE BOUND
  a_cycle_bound :
  assert property (@(posedge clk) disable iff (!rst_n) live && !crowded_q |-> int'(age_q) <= bound);

  // KILL AND FLUSH
  a_dead_gives_back :
  assert property (@(posedge clk) disable iff (!rst_n)
    fdiv_fpu_dead && fdiv_fpu_slot_held.valid && !fpu_fdiv_slot_taken |->
        fdiv_fpu_slot_free.valid && fdiv_fpu_slot_free.offset == fdiv_fpu_slot_held.offset);

  a_free_only_dead :
  assert property (@(posedge clk) disable iff (!rst_n)
    fdiv_fpu_slot_free.valid |-> fdiv_fpu_dead && fdiv_fpu_slot_held.valid);

  a_dead_goes_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    fdiv_fpu_busy && fdiv_fpu_dead |=> !fdiv_fpu_busy && !fdiv_fpu_slot_held.valid);

  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        fdiv_fpu_busy,
        fdiv_fpu_launch,
        fdiv_fpu_last,
        fdiv_fpu_dead,
        fdiv_wbs_claim.valid,
        fdiv_fpu_slot_free.valid
      }
  ));

endmodule

bind rn_fdiv rn_fdiv_chk u_fdiv_chk (
    .*,
    .start_fmt(fpu_fdiv_op_ex.fmt),
    .hold(state_q == FDIV_HOLD)
);
