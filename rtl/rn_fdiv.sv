// FP divide and square root unit with write-slot claim, one op at a time.
module rn_fdiv
  import rn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input thread_vec_t rob_all_flush,
    input br_mask_t    rcv_all_kill_mask,
    input br_mask_t    rcv_all_clear_mask,

    input logic     fpu_fdiv_valid_ex,     // an op in EX1, live or not, loads the data flops
    input logic     fpu_fdiv_start_ex,
    input logic     fpu_fdiv_kill_ex,      // the start clears no data enable
    input thread_t  fpu_fdiv_thread_ex,
    input fp_op_t   fpu_fdiv_op_ex,
    input xdata_t   fpu_fdiv_src1_ex,
    input xdata_t   fpu_fdiv_src2_ex,
    input preg_t    fpu_fdiv_dest_tag_ex,
    input rob_idx_t fpu_fdiv_rob_idx_ex,
    input ent_idx_t fpu_fdiv_idx_ex,
    input logic     fpu_fdiv_part_ex,
    input br_mask_t fpu_fdiv_br_mask_ex,
    input logic     fpu_fdiv_mcheck_ex,

    input  logic        [WBS_SLOTS-1:0] wbs_fdiv_slot_busy,
    output slot_claim_t                 fdiv_wbs_claim,
    input  logic                        fpu_fdiv_slot_taken,  // a corrected FP op takes the claim
    output slot_claim_t                 fdiv_fpu_slot_held,
    output slot_claim_t                 fdiv_fpu_slot_free,

    output logic       fdiv_fpu_busy,
    output logic       fdiv_fpu_launch,
    output logic       fdiv_fpu_last,
    output logic       fdiv_fpu_dead,      // launch and last stand only while this is low
    output preg_t      fdiv_fpu_dest_tag,
    output rob_idx_t   fdiv_fpu_rob_idx,
    output ent_idx_t   fdiv_fpu_idx,
    output logic       fdiv_fpu_part,
    output thread_t    fdiv_fpu_thread,
    output br_mask_t   fdiv_fpu_br_mask,
    output logic       fdiv_fpu_mcheck,
    output fp_result_t fdiv_fpu_result
);

  localparam int MaxSteps = 26;  // iterations of a double after PREP
  localparam int StepW = $clog2(MaxSteps + 1);
  localparam int MinClaimOfs = 3;
  localparam int MaxNearOfs = FP_SLOT_OFS - 1;
  localparam int FarClaimOfs = FP_FIX_SLOT_OFS + 1;
  localparam int ReadyW = $clog2(MaxSteps + MinClaimOfs + 1);

  typedef enum logic [2:0] {
    FDIV_IDLE,
    FDIV_PREP,
    FDIV_ITER,
    FDIV_ROUND,
    FDIV_HOLD
  } fdiv_state_e;

  typedef struct packed {
    preg_t    dest_tag;
    rob_idx_t rob_idx;
    ent_idx_t idx;
    logic     part;
    thread_t  thread;
    logic     mcheck;
  } fdiv_info_t;

  fdiv_state_e                 state_q;
  fdiv_state_e                 state_d;
  fdiv_info_t                  info_q;
  br_mask_t                    br_mask_q;
  logic                        dead;
  logic                        load_ex;

  logic        [    StepW-1:0] steps_prep;
  logic        [    StepW-1:0] count_q;

  logic                        claimed_q;
  logic        [WBS_OFS_W-1:0] slot_in_q;  // cycles from now to the claimed R1 slot
  logic        [   ReadyW-1:0] ready_in_q;  // cycles from now to the earliest usable slot
  logic        [   ReadyW-1:0] ready_in;
  logic        [   ReadyW-1:0] want_ofs;
  logic                        claim_ok;
  logic        [WBS_OFS_W-1:0] claim_ofs;
  logic                        launch_near;

  // KILL AND FLUSH
  assign dead = thread_flushed(
      rob_all_flush, info_q.thread
  ) || br_killed(
      br_mask_q, rcv_all_kill_mask
  );

  // STATE
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      FDIV_IDLE:  if (fpu_fdiv_start_ex && !fpu_fdiv_kill_ex) state_d = FDIV_PREP;
      FDIV_PREP:  state_d = (steps_prep == '0) ? FDIV_ROUND : FDIV_ITER;
      FDIV_ITER:  if (count_q == StepW'(1)) state_d = FDIV_ROUND;
      FDIV_ROUND: state_d = FDIV_HOLD;
      FDIV_HOLD:  ;
      default:    state_d = FDIV_IDLE;
    endcase
    if (state_q != FDIV_IDLE && (dead || fdiv_fpu_last)) state_d = FDIV_IDLE;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) state_q <= FDIV_IDLE;
    else state_q <= state_d;
  end

  // OP RECORD
  assign load_ex = fpu_fdiv_valid_ex && state_q == FDIV_IDLE;

  always_ff @(posedge clk) begin
    if (load_ex) begin
      info_q.dest_tag <= fpu_fdiv_dest_tag_ex;
      info_q.rob_idx  <= fpu_fdiv_rob_idx_ex;
      info_q.idx      <= fpu_fdiv_idx_ex;
      info_q.part     <= fpu_fdiv_part_ex;
      info_q.thread   <= fpu_fdiv_thread_ex;
      info_q.mcheck   <= fpu_fdiv_mcheck_ex;
    end
  end

  always_ff @(posedge clk) begin
    if (load_ex) begin
      br_mask_q <= br_cleared(fpu_fdiv_br_mask_ex, rcv_all_clear_mask);
    end else if (state_q != FDIV_IDLE) begin
      br_mask_q <= br_cleared(br_mask_q, rcv_all_clear_mask);
    end
  end

  // DATAPATH
  rn_fdiv_core #(
      .StepW(StepW)
  ) u_core (
      .clk                (clk),
      .ctl_core_load_ex   (load_ex),
      .ctl_core_op_ex     (fpu_fdiv_op_ex),
      .ctl_core_src1_ex   (fpu_fdiv_src1_ex),
      .ctl_core_src2_ex   (fpu_fdiv_src2_ex),
      .ctl_core_mcheck_ex (fpu_fdiv_mcheck_ex),
      .ctl_core_prep      (state_q == FDIV_PREP),
      .ctl_core_iter      (state_q == FDIV_ITER),
      .ctl_core_round     (state_q == FDIV_ROUND),
      .core_ctl_steps_prep(steps_prep),
      .core_ctl_result    (fdiv_fpu_result)
  );

  always_ff @(posedge clk) begin
    if (state_q == FDIV_PREP) count_q <= steps_prep;
    else if (state_q == FDIV_ITER) count_q <= count_q - StepW'(1);
  end

  // SLOT CLAIM
  // The earliest slot is three cycles past the last iteration. A claim takes
  // the first free slot from that point up to the one before a pipelined op
  // selected now would write, or else one past a corrected op selected now,
  // which no pipelined op holds yet. The two slots between are never claimed,
  // because an op selected now may be taking them in the same cycle.
  assign ready_in = (state_q == FDIV_PREP) ? ReadyW'(steps_prep) + ReadyW'(MinClaimOfs) :
      ready_in_q;
  assign want_ofs = (ready_in < ReadyW'(MinClaimOfs)) ? ReadyW'(MinClaimOfs) : ready_in;

  always_comb begin
    claim_ok  = 1'b0;
    claim_ofs = '0;
    if (want_ofs <= ReadyW'(MaxNearOfs)) begin
      for (int ofs = MaxNearOfs; ofs >= MinClaimOfs; ofs--) begin
        if (ofs >= int'(want_ofs) && !wbs_fdiv_slot_busy[ofs]) begin
          claim_ok  = 1'b1;
          claim_ofs = WBS_OFS_W'(ofs);
        end
      end
      if (!claim_ok && !wbs_fdiv_slot_busy[FarClaimOfs]) begin
        claim_ok  = 1'b1;
        claim_ofs = WBS_OFS_W'(FarClaimOfs);
      end
    end else if (want_ofs >= ReadyW'(FarClaimOfs) && want_ofs < ReadyW'(WBS_SLOTS)) begin
      claim_ok  = !wbs_fdiv_slot_busy[want_ofs[WBS_OFS_W-1:0]];
      claim_ofs = want_ofs[WBS_OFS_W-1:0];
    end
  end

  assign fdiv_wbs_claim.valid  = (state_q != FDIV_IDLE) && !claimed_q && !dead && claim_ok;
  assign fdiv_wbs_claim.offset = claim_ofs;

  // A corrected FP op may take a far claim while it is FP_FIX_SLOT_OFS cycles
  // ahead. The result is held and the tag not yet launched, so the unit
  // claims again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claimed_q <= 1'b0;
    end else if (state_d == FDIV_IDLE) begin
      claimed_q <= 1'b0;
    end else if (fdiv_wbs_claim.valid) begin
      claimed_q <= 1'b1;
    end else if (fpu_fdiv_slot_taken) begin
      claimed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fdiv_wbs_claim.valid) slot_in_q <= claim_ofs - WBS_OFS_W'(1);
    else if (claimed_q) slot_in_q <= slot_in_q - WBS_OFS_W'(1);
  end

  always_ff @(posedge clk) begin
    if (state_q == FDIV_PREP || ready_in_q != '0) ready_in_q <= ready_in - ReadyW'(1);
  end

  // LAUNCH AND LAST CYCLE
  // The launch is three cycles before the R1 slot. A claim three cycles
  // ahead is made exactly when the earliest slot is three cycles ahead and
  // free, so the launch tests that directly. Kill and flush are left to the
  // port, which keeps them off the data enables.
  assign launch_near = (state_q == FDIV_PREP) ? (steps_prep == '0) :
      (ready_in_q <= ReadyW'(MinClaimOfs));
  assign fdiv_fpu_launch = ((state_q != FDIV_IDLE) && !claimed_q && launch_near &&
      !wbs_fdiv_slot_busy[MinClaimOfs]) || (claimed_q && slot_in_q == WBS_OFS_W'(MinClaimOfs));
  assign fdiv_fpu_last = claimed_q && (slot_in_q == WBS_OFS_W'(1));
  assign fdiv_fpu_dead = dead;

  // HELD SLOT AND GIVE-BACK
  assign fdiv_fpu_slot_held.valid = claimed_q;
  assign fdiv_fpu_slot_held.offset = slot_in_q;

  assign fdiv_fpu_slot_free.valid = dead && claimed_q && !fpu_fdiv_slot_taken;
  assign fdiv_fpu_slot_free.offset = slot_in_q;

  // OUTPUTS
  assign fdiv_fpu_busy = state_q != FDIV_IDLE;
  assign fdiv_fpu_dest_tag = info_q.dest_tag;
  assign fdiv_fpu_rob_idx = info_q.rob_idx;
  assign fdiv_fpu_idx = info_q.idx;
  assign fdiv_fpu_part = info_q.part;
  assign fdiv_fpu_thread = info_q.thread;
  assign fdiv_fpu_br_mask = br_cleared(br_mask_q, rcv_all_clear_mask);
  assign fdiv_fpu_mcheck = info_q.mcheck;

endmodule
