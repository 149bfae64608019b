// Assertions on the write-slot reservation tables.
module rn_wbsched_chk
  import rn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input sel_t                        prt_wbs_mdu_sel,
    input slot_claim_t                 mdu_wbs_div_claim,
    input logic        [WBS_SLOTS-1:0] wbs_mdu_slot_busy
);

  localparam int MinClaimOfs = 3;

  // MULTIPLY RESERVATION
  a_multiply_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    prt_wbs_mdu_sel.valid && prt_wbs_mdu_sel.kind.is_mul |-> !wbs_mdu_slot_busy[MUL_SLOT_OFS]);

  // DIVIDER CLAIM
  a_claim_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    mdu_wbs_div_claim.valid |-> (mdu_wbs_div_claim.offset >= WBS_OFS_W'(MinClaimOfs)) &&
        (mdu_wbs_div_claim.offset != WBS_OFS_W'(MUL_SLOT_OFS)));

  a_claim_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    mdu_wbs_div_claim.valid |-> !wbs_mdu_slot_busy[mdu_wbs_div_claim.offset]);

  a_claim_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {mdu_wbs_div_claim.valid, wbs_mdu_slot_busy}
  ));

endmodule

bind rn_wbsched rn_wbsched_chk u_wbsched_chk (.*);
