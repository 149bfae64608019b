// FP port: pipelined FMA, short ops and conversions, iterative divide and square root.
module rn_fpu
  import rn_pkg::*;
  import rn_fpu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input thread_vec_t rob_all_flush,
    input br_mask_t    rcv_all_kill_mask,
    input br_mask_t    rcv_all_clear_mask,
    input shadow_t     rpl_all_cancel,
    input shadow_t     rpl_all_confirm,

    input  sel_t     prt_fpu_sel,
    output ent_idx_t fpu_pld_rd_idx,
    input  payload_t pld_fpu_rd_data,
    input  logic     pld_fpu_rd_perr,

    output rd_req_t                          fpu_prf_rd_req,
    output rd_req_t            [MAX_SRC-1:0] fpu_fprf_rd_req,
    input  xdata_t             [MAX_SRC-1:0] byp_fpu_operand,
    input  logic               [MAX_SRC-1:0] byp_fpu_use_rf,
    input  ecc_flag_t                        prf_fpu_ecc,
    input  ecc_t                             prf_fpu_syndrome,
    input  xdata_t                           prf_fpu_fixed_data,
    input  ecc_flag_t          [MAX_SRC-1:0] fprf_fpu_ecc,
    input  ecc_t               [MAX_SRC-1:0] fprf_fpu_syndrome,
    input  xdata_t             [MAX_SRC-1:0] fprf_fpu_fixed_data,
    input  scrub_notice_pair_t               prf_fpu_scrub_notice,
    input  scrub_notice_pair_t               fprf_fpu_scrub_notice,

    input  logic        [WBS_SLOTS-1:0] wbs_fpu_slot_busy,
    output slot_claim_t                 fpu_wbs_div_claim,
    output logic        [WBS_SLOTS-1:0] fpu_wbs_slot_free,

    output bus_t                            fpu_all_bus,
    output bus_t       [NUM_BUS_COPIES-1:1] fpu_all_bus_copy,  // copies of the bus for other loads
    output tag_valid_t                      fpu_all_wb_ex,
    output wb_t                             fpu_all_wb_r1,     // either file, by the tag's class
    output wb_t                             fpu_all_wb_r2,
    output cmp_t                            fpu_rob_cmp,

    output port_open_t         fpu_prt_open,
    output ent_release_t [1:0] fpu_prt_release,
    output ent_revert_t  [1:0] fpu_prt_revert,
    output ent_hold_t          fpu_prt_hold,
    output err_event_t         fpu_all_err
);

  fpu_ex_t                     iss_exe_op_ex;
  logic        [WBS_SLOTS-1:0] iss_fpu_slot_free;
  logic                        iss_fpu_div_pending;
  logic                        fpu_exe_slot_taken;
  slot_claim_t                 exe_fpu_slot_held;
  logic                        exe_fpu_div_busy;
  logic        [WBS_SLOTS-1:0] exe_fpu_slot_free;
  logic                        div_fix_slot;

  // READ AND CHECK
  rn_fpu_issue u_issue (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rob_all_flush        (rob_all_flush),
      .rcv_all_kill_mask    (rcv_all_kill_mask),
      .rcv_all_clear_mask   (rcv_all_clear_mask),
      .rpl_all_cancel       (rpl_all_cancel),
      .rpl_all_confirm      (rpl_all_confirm),
      .prt_fpu_sel          (prt_fpu_sel),
      .fpu_pld_rd_idx       (fpu_pld_rd_idx),
      .pld_fpu_rd_data      (pld_fpu_rd_data),
      .pld_fpu_rd_perr      (pld_fpu_rd_perr),
      .fpu_prf_rd_req       (fpu_prf_rd_req),
      .fpu_fprf_rd_req      (fpu_fprf_rd_req),
      .byp_fpu_operand      (byp_fpu_operand),
      .byp_fpu_use_rf       (byp_fpu_use_rf),
      .prf_fpu_ecc          (prf_fpu_ecc),
      .prf_fpu_syndrome     (prf_fpu_syndrome),
      .prf_fpu_fixed_data   (prf_fpu_fixed_data),
      .fprf_fpu_ecc         (fprf_fpu_ecc),
      .fprf_fpu_syndrome    (fprf_fpu_syndrome),
      .fprf_fpu_fixed_data  (fprf_fpu_fixed_data),
      .prf_fpu_scrub_notice (prf_fpu_scrub_notice),
      .fprf_fpu_scrub_notice(fprf_fpu_scrub_notice),
      .iss_exe_op_ex        (iss_exe_op_ex),
      .iss_fpu_slot_free    (iss_fpu_slot_free),
      .iss_fpu_div_pending  (iss_fpu_div_pending),
      .fpu_prt_revert       (fpu_prt_revert),
      .fpu_prt_hold         (fpu_prt_hold),
      .fpu_all_err          (fpu_all_err)
  );

  // EXECUTE AND WRITE
  rn_fpu_exec u_exec (
      .clk               (clk),
      .rst_n             (rst_n),
      .rob_all_flush     (rob_all_flush),
      .rcv_all_kill_mask (rcv_all_kill_mask),
      .rcv_all_clear_mask(rcv_all_clear_mask),
      .iss_exe_op_ex     (iss_exe_op_ex),
      .wbs_fpu_slot_busy (wbs_fpu_slot_busy),
      .fpu_wbs_div_claim (fpu_wbs_div_claim),
      .fpu_exe_slot_taken(fpu_exe_slot_taken),
      .exe_fpu_slot_held (exe_fpu_slot_held),
      .exe_fpu_div_busy  (exe_fpu_div_busy),
      .exe_fpu_slot_free (exe_fpu_slot_free),
      .fpu_all_bus       (fpu_all_bus),
      .fpu_all_bus_copy  (fpu_all_bus_copy),
      .fpu_all_wb_ex     (fpu_all_wb_ex),
      .fpu_all_wb_r1     (fpu_all_wb_r1),
      .fpu_all_wb_r2     (fpu_all_wb_r2),
      .fpu_rob_cmp       (fpu_rob_cmp),
      .fpu_prt_release   (fpu_prt_release)
  );

  // WRITE-SLOT GIVE-BACK
  assign fpu_wbs_slot_free = iss_fpu_slot_free | exe_fpu_slot_free;

  // PORT CONDITIONS
  // A corrected op may take its slot from the divider, which holds it only
  // through a far claim.
  assign div_fix_slot = exe_fpu_slot_held.valid &&
      (exe_fpu_slot_held.offset == WBS_OFS_W'(FP_FIX_SLOT_OFS));
  assign fpu_exe_slot_taken = prt_fpu_sel.mul_fix_kept && div_fix_slot;

  assign fpu_prt_open.mul_open = !wbs_fpu_slot_busy[FP_SLOT_OFS];
  assign fpu_prt_open.mul_fix_open = !wbs_fpu_slot_busy[FP_FIX_SLOT_OFS] || div_fix_slot;
  assign fpu_prt_open.div_open = !exe_fpu_div_busy && !iss_fpu_div_pending;
  assign fpu_prt_open.load_open = 1'b0;
  assign fpu_prt_open.load_budget_open = 1'b0;
  assign fpu_prt_open.load_fix_pass = 1'b0;
  assign fpu_prt_open.load_urgent_pass = 1'b0;
  assign fpu_prt_open.any_open = 1'b0;

endmodule
