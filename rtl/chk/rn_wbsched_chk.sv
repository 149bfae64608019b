// Assertions on the write-slot reservation tables.
module rn_wbsched_chk
  import rn_pkg::*;
#(
    parameter int LoadBusDelay = 4
) (
    input logic clk,
    input logic rst_n,

    input thread_vec_t                 rob_all_flush,
    input sel_t                        prt_wbs_mdu_sel,
    input slot_claim_t                 mdu_wbs_div_claim,
    input logic        [WBS_SLOTS-1:0] mdu_wbs_slot_free,
    input logic        [WBS_SLOTS-1:0] wbs_mdu_slot_busy,
    input sel_t                        prt_wbs_fpu_sel,
    input slot_claim_t                 fpu_wbs_div_claim,
    input logic        [WBS_SLOTS-1:0] fpu_wbs_slot_free,
    input logic        [WBS_SLOTS-1:0] wbs_fpu_slot_busy,

    input sel_t    [1:0]                   prt_wbs_agu_sel,
    input logic    [1:0][LoadBusDelay-1:0] load_age_q,
    input thread_t [1:0][LoadBusDelay-1:0] load_thread_q
);

  localparam int MinClaimOfs = 3;

  logic                 mul_grant;
  logic                 mul_fix_grant;
  logic                 grant_flushed;
  logic [WBS_SLOTS-1:0] grant_slot;
  logic [WBS_SLOTS-1:0] div_held_q;
  logic [WBS_SLOTS-1:0] div_held_d;

  assign mul_grant = prt_wbs_mdu_sel.valid && prt_wbs_mdu_sel.kind.is_mul;
  assign mul_fix_grant = mul_grant && prt_wbs_mdu_sel.fix;
  assign grant_flushed = thread_flushed(rob_all_flush, thread_of(prt_wbs_mdu_sel.thread));

  always_comb begin
    grant_slot = '0;
    grant_slot[MUL_SLOT_OFS] = mul_grant && !prt_wbs_mdu_sel.fix;
    grant_slot[MUL_FIX_SLOT_OFS] = mul_fix_grant;
  end

  // DIVIDER CLAIM SEEN FROM THE TABLE
  // The bit the divider holds follows its claim down the table until it is
  // given back, taken by a corrected multiply or reaches R1.
  always_comb begin
    div_held_d = {1'b0, div_held_q[WBS_SLOTS-1:1]};
    if (mul_fix_grant && !grant_flushed) div_held_d[MUL_FIX_SLOT_OFS-1] = 1'b0;
    div_held_d = div_held_d & ~{1'b0, mdu_wbs_slot_free[WBS_SLOTS-1:1]};
    if (mdu_wbs_div_claim.valid && mdu_wbs_div_claim.offset != '0) begin
      div_held_d[mdu_wbs_div_claim.offset-WBS_OFS_W'(1)] = 1'b1;
    end
    div_held_d[0] = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) div_held_q <= '0;
    else if (all_flushed(rob_all_flush)) div_held_q <= '0;
    else div_held_q <= div_held_d;
  end

  // MULTIPLY RESERVATION
  a_multiply_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    mul_grant && !prt_wbs_mdu_sel.fix |-> !wbs_mdu_slot_busy[MUL_SLOT_OFS]);

  a_fix_multiply_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    mul_fix_grant |-> !wbs_mdu_slot_busy[MUL_FIX_SLOT_OFS] || div_held_q[MUL_FIX_SLOT_OFS]);

  // DIVIDER CLAIM
  a_claim_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    mdu_wbs_div_claim.valid |-> (mdu_wbs_div_claim.offset >= WBS_OFS_W'(MinClaimOfs)) &&
        (mdu_wbs_div_claim.offset != WBS_OFS_W'(MUL_SLOT_OFS)) &&
        (mdu_wbs_div_claim.offset != WBS_OFS_W'(MUL_FIX_SLOT_OFS)));

  a_claim_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    mdu_wbs_div_claim.valid |-> !wbs_mdu_slot_busy[mdu_wbs_div_claim.offset]);

  a_claim_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    mdu_wbs_div_claim.valid |-> div_held_q == '0);

  a_divider_holds_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(div_held_q));

  a_divider_bit_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (div_held_q & ~wbs_mdu_slot_busy) == '0);

  // GIVE-BACK
  a_give_back_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mdu_wbs_slot_free & ~wbs_mdu_slot_busy & ~grant_slot) == '0);

  a_give_back_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) !mdu_wbs_slot_free[0]);

  // FLUSH
  a_full_flush_clears :
  assert property (@(posedge clk) disable iff (!rst_n) all_flushed(
      rob_all_flush
  ) |=> wbs_mdu_slot_busy == '0);

  // A load keeps its fill block through a flush of the other thread and
  // loses it in a flush of its own.
  for (genvar port = 0; port < 2; port++) begin : g_load
    for (genvar step = 1; step < LoadBusDelay - 1; step++) begin : g_step
      a_load_block_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
        load_age_q[port][step] && !thread_flushed(
          rob_all_flush, load_thread_q[port][step]
      ) |=> load_age_q[port][step+1] && load_thread_q[port][step+1] == $past(
          load_thread_q[port][step]
      ));

      a_load_block_flushed :
      assert property (@(posedge clk) disable iff (!rst_n) thread_flushed(
          rob_all_flush, load_thread_q[port][step]
      ) |=> !load_age_q[port][step+1]);
    end

    a_new_load_flushed :
    assert property (@(posedge clk) disable iff (!rst_n)
      prt_wbs_agu_sel[port].valid && prt_wbs_agu_sel[port].kind.is_load &&
          thread_flushed(
        rob_all_flush, thread_of(prt_wbs_agu_sel[port].thread)
    ) |=> !load_age_q[port][prt_wbs_agu_sel[port].fix?0 : 1] || $past(
        !prt_wbs_agu_sel[port].fix && load_age_q[port][0] && !thread_flushed(
            rob_all_flush, load_thread_q[port][0]
        )
    ));
  end

  // FP TABLE
  // The same rules with the FP port's offsets: every reservation and claim
  // lands on a free slot, so no two results of the port meet in one R1 cycle.
  logic                 fp_grant;
  logic                 fp_fix_grant;
  logic                 fp_grant_flushed;
  logic [WBS_SLOTS-1:0] fp_grant_slot;
  logic [WBS_SLOTS-1:0] fp_div_held_q;
  logic [WBS_SLOTS-1:0] fp_div_held_d;

  assign fp_grant = prt_wbs_fpu_sel.valid && prt_wbs_fpu_sel.kind.is_mul;
  assign fp_fix_grant = fp_grant && prt_wbs_fpu_sel.fix;
  assign fp_grant_flushed = thread_flushed(rob_all_flush, thread_of(prt_wbs_fpu_sel.thread));

  always_comb begin
    fp_grant_slot = '0;
    fp_grant_slot[FP_SLOT_OFS] = fp_grant && !prt_wbs_fpu_sel.fix;
    fp_grant_slot[FP_FIX_SLOT_OFS] = fp_fix_grant;
  end

  always_comb begin
    fp_div_held_d = {1'b0, fp_div_held_q[WBS_SLOTS-1:1]};
    if (fp_fix_grant && !fp_grant_flushed) fp_div_held_d[FP_FIX_SLOT_OFS-1] = 1'b0;
    fp_div_held_d = fp_div_held_d & ~{1'b0, fpu_wbs_slot_free[WBS_SLOTS-1:1]};
    if (fpu_wbs_div_claim.valid && fpu_wbs_div_claim.offset != '0) begin
      fp_div_held_d[fpu_wbs_div_claim.offset-WBS_OFS_W'(1)] = 1'b1;
    end
    fp_div_held_d[0] = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fp_div_held_q <= '0;
    else if (all_flushed(rob_all_flush)) fp_div_held_q <= '0;
    else fp_div_held_q <= fp_div_held_d;
  end

  a_fp_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    fp_grant && !prt_wbs_fpu_sel.fix |-> !wbs_fpu_slot_busy[FP_SLOT_OFS]);

  a_fp_fix_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    fp_fix_grant |-> !wbs_fpu_slot_busy[FP_FIX_SLOT_OFS] || fp_div_held_q[FP_FIX_SLOT_OFS]);

  a_fp_claim_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    fpu_wbs_div_claim.valid |-> (fpu_wbs_div_claim.offset >= WBS_OFS_W'(MinClaimOfs)) &&
        (fpu_wbs_div_claim.offset != WBS_OFS_W'(FP_SLOT_OFS)) &&
        (fpu_wbs_div_claim.offset != WBS_OFS_W'(FP_FIX_SLOT_OFS)));

  a_fp_claim_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    fpu_wbs_div_claim.valid |-> !wbs_fpu_slot_busy[fpu_wbs_div_claim.offset]);

  a_fp_claim_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    fpu_wbs_div_claim.valid |-> fp_div_held_q == '0);

  a_fp_divider_holds_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fp_div_held_q));

  a_fp_divider_bit_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (fp_div_held_q & ~wbs_fpu_slot_busy) == '0);

  a_fp_give_back_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fpu_wbs_slot_free & ~wbs_fpu_slot_busy & ~fp_grant_slot) == '0);

  a_fp_give_back_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) !fpu_wbs_slot_free[0]);

  a_fp_full_flush_clears :
  assert property (@(posedge clk) disable iff (!rst_n) all_flushed(
      rob_all_flush
  ) |=> wbs_fpu_slot_busy == '0);

  a_fp_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {fpu_wbs_div_claim.valid, fpu_wbs_slot_free, wbs_fpu_slot_busy}
  ));

  a_claim_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {mdu_wbs_div_claim.valid, mdu_wbs_slot_free, wbs_mdu_slot_busy}
  ));

endmodule

bind rn_wbsched rn_wbsched_chk u_wbsched_chk (.*);
