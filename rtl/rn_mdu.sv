// Multiply and divide port: pipelined multiplier and radix-4 divider.
module rn_mdu
  import rn_pkg::*;
  import rn_mdu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input thread_vec_t rob_all_flush,
    input br_mask_t    rcv_all_kill_mask,
    input br_mask_t rcv_all_clear_mask,
    input shadow_t  rpl_all_cancel,
    input shadow_t  rpl_all_confirm,

    input  sel_t     prt_mdu_sel,
    output ent_idx_t mdu_pld_rd_idx,
    input  payload_t pld_mdu_rd_data,
    input  logic     pld_mdu_rd_perr,

    output rd_req_t            [1:0] mdu_prf_rd_req,
    input  xdata_t             [1:0] byp_mdu_operand,
    input  logic               [1:0] byp_mdu_use_rf,
    input  ecc_flag_t          [1:0] prf_mdu_ecc,
    input  ecc_t               [1:0] prf_mdu_syndrome,
    input  xdata_t             [1:0] prf_mdu_fixed_data,
    input  scrub_notice_pair_t       prf_mdu_scrub_notice,

    input  logic        [WBS_SLOTS-1:0] wbs_mdu_slot_busy,
    output slot_claim_t                 mdu_wbs_div_claim,
    output logic        [WBS_SLOTS-1:0] mdu_wbs_slot_free,

    output bus_t                            mdu_all_bus,
    output bus_t       [NUM_BUS_COPIES-1:1] mdu_all_bus_copy,  // copies of the bus for other loads
    output tag_valid_t                      mdu_all_wb_ex,
    output wb_t                             mdu_all_wb_r1,
    output wb_t                             mdu_all_wb_r2,
    output cmp_t                            mdu_rob_cmp,

    output port_open_t         mdu_prt_open,
    output ent_release_t [1:0] mdu_prt_release,
    output ent_revert_t  [1:0] mdu_prt_revert,
    output ent_hold_t          mdu_prt_hold,
    output err_event_t         mdu_all_err
);

  mdu_ex_t                     iss_exe_op_ex;
  logic        [WBS_SLOTS-1:0] iss_mdu_slot_free;
  logic                        iss_mdu_div_pending;
  logic                        mdu_exe_slot_taken;
  slot_claim_t                 exe_mdu_slot_held;
  logic                        exe_mdu_div_busy;
  logic        [WBS_SLOTS-1:0] exe_mdu_slot_free;
  logic                        div_fix_slot;

  // READ AND CHECK
  rn_mdu_issue u_issue (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rob_all_flush       (rob_all_flush),
      .rcv_all_kill_mask   (rcv_all_kill_mask),
      .rcv_all_clear_mask  (rcv_all_clear_mask),
      .rpl_all_cancel      (rpl_all_cancel),
      .rpl_all_confirm     (rpl_all_confirm),
      .prt_mdu_sel         (prt_mdu_sel),
      .mdu_pld_rd_idx      (mdu_pld_rd_idx),
      .pld_mdu_rd_data     (pld_mdu_rd_data),
      .pld_mdu_rd_perr     (pld_mdu_rd_perr),
      .mdu_prf_rd_req      (mdu_prf_rd_req),
      .byp_mdu_operand     (byp_mdu_operand),
      .byp_mdu_use_rf      (byp_mdu_use_rf),
      .prf_mdu_ecc         (prf_mdu_ecc),
      .prf_mdu_syndrome    (prf_mdu_syndrome),
      .prf_mdu_fixed_data  (prf_mdu_fixed_data),
      .prf_mdu_scrub_notice(prf_mdu_scrub_notice),
      .iss_exe_op_ex       (iss_exe_op_ex),
      .iss_mdu_slot_free   (iss_mdu_slot_free),
      .iss_mdu_div_pending (iss_mdu_div_pending),
      .mdu_prt_revert      (mdu_prt_revert),
      .mdu_prt_hold        (mdu_prt_hold),
      .mdu_all_err         (mdu_all_err)
  );

  // MULTIPLY, DIVIDE AND WRITE
  rn_mdu_exec u_exec (
      .clk               (clk),
      .rst_n             (rst_n),
      .rob_all_flush     (rob_all_flush),
      .rcv_all_kill_mask (rcv_all_kill_mask),
      .rcv_all_clear_mask(rcv_all_clear_mask),
      .iss_exe_op_ex     (iss_exe_op_ex),
      .wbs_mdu_slot_busy (wbs_mdu_slot_busy),
      .mdu_wbs_div_claim (mdu_wbs_div_claim),
      .mdu_exe_slot_taken(mdu_exe_slot_taken),
      .exe_mdu_slot_held (exe_mdu_slot_held),
      .exe_mdu_div_busy  (exe_mdu_div_busy),
      .exe_mdu_slot_free (exe_mdu_slot_free),
      .mdu_all_bus       (mdu_all_bus),
      .mdu_all_bus_copy  (mdu_all_bus_copy),
      .mdu_all_wb_ex     (mdu_all_wb_ex),
      .mdu_all_wb_r1     (mdu_all_wb_r1),
      .mdu_all_wb_r2     (mdu_all_wb_r2),
      .mdu_rob_cmp       (mdu_rob_cmp),
      .mdu_prt_release   (mdu_prt_release)
  );

  // WRITE-SLOT GIVE-BACK
  assign mdu_wbs_slot_free = iss_mdu_slot_free | exe_mdu_slot_free;

  // PORT CONDITIONS
  // A corrected multiply may take the slot seven cycles ahead from the
  // divider, which holds it only through a far claim.
  assign div_fix_slot = exe_mdu_slot_held.valid &&
      (exe_mdu_slot_held.offset == WBS_OFS_W'(MUL_FIX_SLOT_OFS));
  assign mdu_exe_slot_taken = prt_mdu_sel.mul_fix_kept && div_fix_slot;

  assign mdu_prt_open.mul_open = !wbs_mdu_slot_busy[MUL_SLOT_OFS];
  assign mdu_prt_open.mul_fix_open = !wbs_mdu_slot_busy[MUL_FIX_SLOT_OFS] || div_fix_slot;
  assign mdu_prt_open.div_open = !exe_mdu_div_busy && !iss_mdu_div_pending;
  assign mdu_prt_open.load_open = 1'b0;
  assign mdu_prt_open.load_budget_open = 1'b0;
  assign mdu_prt_open.load_fix_pass = 1'b0;
  assign mdu_prt_open.load_urgent_pass = 1'b0;
  assign mdu_prt_open.any_open = 1'b0;

endmodule
