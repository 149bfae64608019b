// Schedule-and-execute cluster, top level: instances and wiring only.
module rn_cluster
  import rn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Rename
    input  logic        ren_dsp_valid,
    input  dsp_group_t  ren_dsp_group,
    output thread_vec_t dsp_ren_ready,  // one bit per thread

    // ROB
    input  thread_vec_t               rob_cls_flush,  // one bit per thread
    output cmp_t        [NUM_CMP-1:0] cls_rob_cmp,

    // Branch outcome, to rename, front end and LSU
    output br_mask_t                     cls_all_kill_mask,
    output br_mask_t                     cls_all_clear_mask,
    output br_resolve_t [NUM_BR_ALU-1:0] cls_fe_resolve,

    // Front-end PC read
    output pc_req_t [NUM_BR_ALU-1:0] cls_fe_pc_req,
    input  pc_rsp_t [NUM_BR_ALU-1:0] fe_cls_pc_rsp,

    // LSU
    output lsu_req_t     [1:0] cls_lsu_req,
    input  lsu_rsp_t     [1:0] lsu_cls_rsp,
    input  fill_notice_t [1:0] lsu_cls_fill_notice,
    output logic         [1:0] cls_lsu_fill_ready,
    input  fill_data_t   [1:0] lsu_cls_fill_data,
    output std_data_t          cls_lsu_std,

    // APB error registers
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,
    output logic                  cls_irq
);

  // Each ALU R1 record has a copy per ALU port, one for the MDU and FP ports
  // and one for the AGU and store-data ports.
  localparam int NumR1Copies = NUM_ALU + 2;

  // Each file holds the architectural registers of every thread and at least
  // 32 for renaming.
  localparam int MinRegs = 32 * NUM_THREADS + 32;

  if (NUM_PREGS < MinRegs || NUM_FP_PREGS < MinRegs) begin : g_file_size_check
    $error("rn_cluster: each register file needs 32 registers per thread plus 32");
  end

  // GLOBAL CONTROL
  thread_vec_t        [NUM_FLUSH_COPIES-1:0]                     fls_all_flush;
  thread_vec_t        [   NUM_ENT_FLUSH-1:0]                     fls_ent_flush;
  thread_vec_t        [   NUM_REG_FLUSH-1:0]                     fls_reg_flush;
  br_mask_t                                                      rcv_all_kill_mask;
  br_mask_t                                                      rcv_all_clear_mask;
  br_mask_t           [     NUM_THREADS-1:0]                     rcv_fls_kill_mask;
  br_mask_t           [     NUM_THREADS-1:0]                     rcv_fls_clear_mask;
  reserve_t                                                      rcv_dsp_reserve;
  shadow_t                                                       rpl_all_cancel;
  shadow_t                                                       rpl_all_confirm;
  epoch_t                                                        rpl_prt_epoch;
  logic                                                          prf_dsp_init_done;
  logic                                                          fprf_prf_init_done;

  // BUSES AND RESULTS
  // Each bus flop has a copy per partition, one for dispatch and one for rn_regstat
  bus_t               [  NUM_BUS_COPIES-1:0][       NUM_BUS-1:0] wkup_bus;
  tag_valid_t         [          NUM_WR-1:0]                     wb_ex;
  wb_t                [          NUM_WR-1:0]                     wb_r1;
  wb_t                [         NUM_ALU-1:0][   NumR1Copies-1:0] alu_byp_r1_copy;
  wb_t                [          NUM_WR-1:0]                     wb_r2;
  wb_t                [       NUM_FP_WR-1:0]                     fwb_r1;  // FP file writes

  // DISPATCH AND PARTITIONS
  ent_write_t         [       NUM_PARTS-1:0][DISPATCH_WIDTH-1:0] dsp_prt_write;
  pld_write_t         [       NUM_PARTS-1:0][DISPATCH_WIDTH-1:0] dsp_pld_write;
  logic               [       NUM_PARTS-1:0][   MAX_ENTRIES-1:0] prt_dsp_valid_vec;
  logic               [       NUM_PARTS-1:0][       ENT_IDX_W:0] prt_dsp_free_count;
  ent_count_t         [       NUM_PARTS-1:0][   NUM_THREADS-1:0] prt_dsp_thread_count;
  ent_count_t         [       NUM_PARTS-1:0]                     prt_rpl_kept_count;
  logic               [       NUM_PARTS-1:0]                     prt_rpl_fresh;

  reg_alloc_t         [  DISPATCH_WIDTH-1:0]                     dsp_rgs_alloc;
  preg_t              [2*DISPATCH_WIDTH-1:0]                     dsp_rgs_ds1_tag;
  part_idx_t          [2*DISPATCH_WIDTH-1:0]                     rgs_dsp_ds1_part;
  preg_t              [2*DISPATCH_WIDTH-1:0]                     dsp_rgs_ds2_tag;
  reg_state_t         [2*DISPATCH_WIDTH-1:0]                     rgs_dsp_ds2_state;
  preg_t              [                 1:0]                     dsp_rgs_ds2_src3_tag;
  reg_state_t         [                 1:0]                     rgs_dsp_ds2_src3_state;

  sel_t               [       NUM_PARTS-1:0]                     prt_port_sel;
  bus_t               [       NUM_PARTS-1:0]                     prt_bus_launch;
  bus_t               [       NUM_PARTS-1:0][NUM_BUS_COPIES-1:1] prt_bus_launch_copy;
  port_open_t         [       NUM_PARTS-1:0]                     port_prt_open;
  ent_release_t       [       NUM_PARTS-1:0][               1:0] port_prt_release;
  ent_revert_t        [       NUM_PARTS-1:0][               1:0] port_prt_revert;
  ent_hold_t          [       NUM_PARTS-1:0]                     port_prt_hold;
  ent_idx_t           [       NUM_PARTS-1:0]                     port_pld_rd_idx;
  payload_t           [       NUM_PARTS-1:0]                     pld_port_rd_data;
  logic               [       NUM_PARTS-1:0]                     pld_port_rd_perr;
  err_event_t         [       NUM_PARTS-1:0]                     port_all_err;

  // REGISTER FILE
  rd_req_t            [          NUM_RD-1:0]                     port_prf_rd_req;
  xdata_t             [          NUM_RD-1:0]                     prf_byp_rd_data;
  ecc_flag_t          [          NUM_RD-1:0]                     prf_port_ecc;
  ecc_t               [          NUM_RD-1:0]                     prf_port_syndrome;
  xdata_t             [          NUM_RD-1:0]                     prf_port_fixed_data;
  xdata_t             [          RD_FPU-1:0]                     byp_port_operand;
  logic               [          RD_FPU-1:0]                     byp_port_use_rf;
  logic               [          NUM_RD-1:0]                     port_byp_fix;
  scrub_req_t                                                    rpl_prf_scrub_req;
  logic                                                          prf_rpl_scrub_ready;
  scrub_done_t                                                   prf_all_scrub_done;
  scrub_notice_pair_t                                            prf_all_scrub_notice;

  // FP REGISTER FILE
  rd_req_t            [       NUM_FP_RD-1:0]                     port_fprf_rd_req;
  xdata_t             [       NUM_FP_RD-1:0]                     fprf_byp_rd_data;
  ecc_flag_t          [       NUM_FP_RD-1:0]                     fprf_port_ecc;
  ecc_t               [       NUM_FP_RD-1:0]                     fprf_port_syndrome;
  xdata_t             [       NUM_FP_RD-1:0]                     fprf_port_fixed_data;
  xdata_t             [         MAX_SRC-1:0]                     byp_fpu_operand;
  logic               [         MAX_SRC-1:0]                     byp_fpu_use_rf;
  scrub_req_t                                                    rpl_fprf_scrub_req;
  logic                                                          fprf_rpl_scrub_ready;
  scrub_done_t                                                   fprf_all_scrub_done;
  scrub_notice_pair_t                                            fprf_all_scrub_notice;

  // MDU, FP PORT AND WRITE SLOTS
  bus_t               [  NUM_BUS_COPIES-1:1]                     mdu_all_bus_copy;
  logic               [       WBS_SLOTS-1:0]                     wbs_mdu_slot_busy;
  logic               [       WBS_SLOTS-1:0]                     mdu_wbs_slot_free;
  slot_claim_t                                                   mdu_wbs_div_claim;
  bus_t               [  NUM_BUS_COPIES-1:1]                     fpu_all_bus_copy;
  logic               [       WBS_SLOTS-1:0]                     wbs_fpu_slot_busy;
  logic               [       WBS_SLOTS-1:0]                     fpu_wbs_slot_free;
  slot_claim_t                                                   fpu_wbs_div_claim;
  logic               [                 1:0]                     wbs_agu_fill_open;
  logic               [                 1:0][               2:0] wbs_agu_a1_busy;
  logic               [                 1:0]                     agu_rpl_reserve;

  // LOADS
  logic               [                 1:0]                     agu_rpl_slot_req;
  thread_t            [                 1:0]                     agu_rpl_slot_thread;
  ld_slot_grant_t     [                 1:0]                     rpl_agu_slot_grant;
  ld_resolve_t        [                 1:0]                     agu_rpl_resolve;
  logic               [                 1:0]                     rpl_agu_load_open;

  // BRANCHES
  br_result_t         [      NUM_BR_ALU-1:0]                     alu_rcv_result;

  // OUTPUTS BEFORE FLUSH SUPPRESSION
  cmp_t               [         NUM_CMP-1:0]                     int_rob_cmp;
  br_resolve_t        [      NUM_BR_ALU-1:0]                     int_fe_resolve;
  lsu_req_t           [                 1:0]                     int_lsu_req;
  std_data_t                                                     int_lsu_std;

  // FLUSH
  rn_flush u_flush (
      .clk               (clk),
      .rst_n             (rst_n),
      .rob_fls_flush     (rob_cls_flush),
      .fls_all_flush     (fls_all_flush),
      .fls_ent_flush     (fls_ent_flush),
      .fls_reg_flush     (fls_reg_flush),
      .int_rob_cmp       (int_rob_cmp),
      .rcv_fls_kill_mask (rcv_fls_kill_mask),
      .rcv_fls_clear_mask(rcv_fls_clear_mask),
      .int_fe_resolve    (int_fe_resolve),
      .int_lsu_req       (int_lsu_req),
      .int_lsu_std       (int_lsu_std),
      .cls_rob_cmp       (cls_rob_cmp),
      .cls_all_kill_mask (cls_all_kill_mask),
      .cls_all_clear_mask(cls_all_clear_mask),
      .cls_fe_resolve    (cls_fe_resolve),
      .cls_lsu_req       (cls_lsu_req),
      .cls_lsu_std       (cls_lsu_std)
  );

  // DISPATCH
  rn_dispatch u_dispatch (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ren_dsp_valid         (ren_dsp_valid),
      .ren_dsp_group         (ren_dsp_group),
      .dsp_ren_ready         (dsp_ren_ready),
      .prf_dsp_init_done     (prf_dsp_init_done),
      .rob_all_flush         (fls_all_flush[FLUSH_DSP]),
      .rcv_all_kill_mask     (rcv_all_kill_mask),
      .rcv_all_clear_mask    (rcv_all_clear_mask),
      .rpl_all_cancel        (rpl_all_cancel),
      .rpl_all_confirm       (rpl_all_confirm),
      .wkup_bus              (wkup_bus[BUS_COPY_DSP]),
      .prt_dsp_valid_vec     (prt_dsp_valid_vec),
      .prt_dsp_free_count    (prt_dsp_free_count),
      .prt_dsp_thread_count  (prt_dsp_thread_count),
      .rcv_dsp_reserve       (rcv_dsp_reserve),
      .dsp_rgs_ds1_tag       (dsp_rgs_ds1_tag),
      .rgs_dsp_ds1_part      (rgs_dsp_ds1_part),
      .dsp_rgs_ds2_tag       (dsp_rgs_ds2_tag),
      .rgs_dsp_ds2_state     (rgs_dsp_ds2_state),
      .dsp_rgs_ds2_src3_tag  (dsp_rgs_ds2_src3_tag),
      .rgs_dsp_ds2_src3_state(rgs_dsp_ds2_src3_state),
      .dsp_rgs_alloc         (dsp_rgs_alloc),
      .dsp_prt_write         (dsp_prt_write),
      .dsp_pld_write         (dsp_pld_write)
  );

  rn_regstat #(
      .NUM_COPIES(NUM_REG_FLUSH + 1)
  ) u_regstat (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rob_all_flush         ({fls_reg_flush, fls_all_flush[FLUSH_RGS]}),
      .rpl_all_cancel        (rpl_all_cancel),
      .rpl_all_confirm       (rpl_all_confirm),
      .wkup_bus              (wkup_bus[BUS_COPY_RGS]),
      .dsp_rgs_alloc         (dsp_rgs_alloc),
      .dsp_rgs_ds1_tag       (dsp_rgs_ds1_tag),
      .rgs_dsp_ds1_part      (rgs_dsp_ds1_part),
      .dsp_rgs_ds2_tag       (dsp_rgs_ds2_tag),
      .rgs_dsp_ds2_state     (rgs_dsp_ds2_state),
      .dsp_rgs_ds2_src3_tag  (dsp_rgs_ds2_src3_tag),
      .rgs_dsp_ds2_src3_state(rgs_dsp_ds2_src3_state)
  );

  // PARTITIONS AND PAYLOADS
  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_part
    rn_sched_part #(
        .PART_ID         (p),
        .PART_CLASS      (part_class(p)),
        .NUM_ENTRIES     (part_entries(p)),
        .NUM_SRC         (part_sources(p)),
        .NUM_FLUSH_GROUPS(part_flush_groups(p))
    ) u_part (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .rob_all_flush          (fls_all_flush[FLUSH_PART+p]),
        .rob_ent_flush          (fls_ent_flush[part_flush_base(p)+:part_flush_groups(p)]),
        .rcv_all_kill_mask      (rcv_all_kill_mask),
        .rcv_all_clear_mask     (rcv_all_clear_mask),
        .rpl_all_cancel         (rpl_all_cancel),
        .rpl_all_confirm        (rpl_all_confirm),
        .rpl_prt_epoch          (rpl_prt_epoch),
        .wkup_bus               (wkup_bus[p]),
        .dsp_prt_write          (dsp_prt_write[p]),
        .port_prt_open          (port_prt_open[p]),
        .port_prt_release       (port_prt_release[p]),
        .port_prt_revert        (port_prt_revert[p]),
        .port_prt_hold          (port_prt_hold[p]),
        .prf_prt_scrub_notice   (prf_all_scrub_notice[0]),
        .prf_prt_fp_scrub_notice((p == PART_FP || p == PART_STD) ? fprf_all_scrub_notice[0] : '0),
        .prt_port_sel           (prt_port_sel[p]),
        .prt_bus_launch         (prt_bus_launch[p]),
        .prt_bus_launch_copy    (prt_bus_launch_copy[p]),
        .prt_dsp_valid_vec      (prt_dsp_valid_vec[p]),
        .prt_dsp_free_count     (prt_dsp_free_count[p]),
        .prt_dsp_thread_count   (prt_dsp_thread_count[p]),
        .prt_rpl_kept_count     (prt_rpl_kept_count[p]),
        .prt_rpl_fresh          (prt_rpl_fresh[p])
    );

    rn_payload #(
        .NUM_ENTRIES(part_entries(p))
    ) u_payload (
        .clk             (clk),
        .rst_n           (rst_n),
        .dsp_pld_write   (dsp_pld_write[p]),
        .port_pld_rd_idx (port_pld_rd_idx[p]),
        .pld_port_rd_data(pld_port_rd_data[p]),
        .pld_port_rd_perr(pld_port_rd_perr[p])
    );
  end

  // ALU PORTS
  for (genvar a = 0; a < NUM_ALU; a++) begin : g_alu
    if (a < NUM_BR_ALU) begin : g_branch
      rn_alu #(
          .ALU_ID       (a),
          .HAS_BRANCH   (1'b1),
          .NUM_R1_COPIES(NumR1Copies)
      ) u_alu (
          .clk                 (clk),
          .rst_n               (rst_n),
          .rob_all_flush       (fls_all_flush[FLUSH_PORT+a]),
          .rcv_all_kill_mask   (rcv_all_kill_mask),
          .rcv_all_clear_mask  (rcv_all_clear_mask),
          .rpl_all_cancel      (rpl_all_cancel),
          .rpl_all_confirm     (rpl_all_confirm),
          .prt_alu_sel         (prt_port_sel[a]),
          .alu_pld_rd_idx      (port_pld_rd_idx[a]),
          .pld_alu_rd_data     (pld_port_rd_data[a]),
          .pld_alu_rd_perr     (pld_port_rd_perr[a]),
          .alu_prf_rd_req      (port_prf_rd_req[2*a+1:2*a]),
          .byp_alu_operand     (byp_port_operand[2*a+1:2*a]),
          .byp_alu_use_rf      (byp_port_use_rf[2*a+1:2*a]),
          .prf_alu_ecc         (prf_port_ecc[2*a+1:2*a]),
          .prf_alu_syndrome    (prf_port_syndrome[2*a+1:2*a]),
          .prf_alu_scrub_notice(prf_all_scrub_notice),
          .alu_byp_fix         (port_byp_fix[2*a+1:2*a]),
          .alu_fe_pc_req       (cls_fe_pc_req[a]),
          .fe_alu_pc_rsp       (fe_cls_pc_rsp[a]),
          .alu_rcv_result      (alu_rcv_result[a]),
          .alu_all_wb_ex       (wb_ex[a]),
          .alu_all_wb_r1       (wb_r1[a]),
          .alu_byp_r1_copy     (alu_byp_r1_copy[a]),
          .alu_all_wb_r2       (wb_r2[a]),
          .alu_rob_cmp         (int_rob_cmp[a]),
          .alu_prt_open        (port_prt_open[a]),
          .alu_prt_release     (port_prt_release[a]),
          .alu_prt_revert      (port_prt_revert[a]),
          .alu_prt_hold        (port_prt_hold[a]),
          .alu_all_err         (port_all_err[a])
      );
    end else begin : g_plain
      pc_req_t    alu_fe_pc_req_unused;
      br_result_t alu_rcv_result_unused;

      rn_alu #(
          .ALU_ID       (a),
          .HAS_BRANCH   (1'b0),
          .NUM_R1_COPIES(NumR1Copies)
      ) u_alu (
          .clk                 (clk),
          .rst_n               (rst_n),
          .rob_all_flush       (fls_all_flush[FLUSH_PORT+a]),
          .rcv_all_kill_mask   (rcv_all_kill_mask),
          .rcv_all_clear_mask  (rcv_all_clear_mask),
          .rpl_all_cancel      (rpl_all_cancel),
          .rpl_all_confirm     (rpl_all_confirm),
          .prt_alu_sel         (prt_port_sel[a]),
          .alu_pld_rd_idx      (port_pld_rd_idx[a]),
          .pld_alu_rd_data     (pld_port_rd_data[a]),
          .pld_alu_rd_perr     (pld_port_rd_perr[a]),
          .alu_prf_rd_req      (port_prf_rd_req[2*a+1:2*a]),
          .byp_alu_operand     (byp_port_operand[2*a+1:2*a]),
          .byp_alu_use_rf      (byp_port_use_rf[2*a+1:2*a]),
          .prf_alu_ecc         (prf_port_ecc[2*a+1:2*a]),
          .prf_alu_syndrome    (prf_port_syndrome[2*a+1:2*a]),
          .prf_alu_scrub_notice(prf_all_scrub_notice),
          .alu_byp_fix         (port_byp_fix[2*a+1:2*a]),
          .alu_fe_pc_req       (alu_fe_pc_req_unused),
          .fe_alu_pc_rsp       ('0),
          .alu_rcv_result      (alu_rcv_result_unused),
          .alu_all_wb_ex       (wb_ex[a]),
          .alu_all_wb_r1       (wb_r1[a]),
          .alu_byp_r1_copy     (alu_byp_r1_copy[a]),
          .alu_all_wb_r2       (wb_r2[a]),
          .alu_rob_cmp         (int_rob_cmp[a]),
          .alu_prt_open        (port_prt_open[a]),
          .alu_prt_release     (port_prt_release[a]),
          .alu_prt_revert      (port_prt_revert[a]),
          .alu_prt_hold        (port_prt_hold[a]),
          .alu_all_err         (port_all_err[a])
      );
    end

    assign wkup_bus[0][a] = prt_bus_launch[a];
    for (genvar c = 1; c < NUM_BUS_COPIES; c++) begin : g_bus_copy
      assign wkup_bus[c][a] = prt_bus_launch_copy[a][c];
    end
  end

  // MULTIPLY AND DIVIDE PORT
  rn_mdu u_mdu (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rob_all_flush       (fls_all_flush[FLUSH_PORT+PART_MDU]),
      .rcv_all_kill_mask   (rcv_all_kill_mask),
      .rcv_all_clear_mask  (rcv_all_clear_mask),
      .rpl_all_cancel      (rpl_all_cancel),
      .rpl_all_confirm     (rpl_all_confirm),
      .prt_mdu_sel         (prt_port_sel[PART_MDU]),
      .mdu_pld_rd_idx      (port_pld_rd_idx[PART_MDU]),
      .pld_mdu_rd_data     (pld_port_rd_data[PART_MDU]),
      .pld_mdu_rd_perr     (pld_port_rd_perr[PART_MDU]),
      .mdu_prf_rd_req      (port_prf_rd_req[RD_MDU+1:RD_MDU]),
      .byp_mdu_operand     (byp_port_operand[RD_MDU+1:RD_MDU]),
      .byp_mdu_use_rf      (byp_port_use_rf[RD_MDU+1:RD_MDU]),
      .prf_mdu_ecc         (prf_port_ecc[RD_MDU+1:RD_MDU]),
      .prf_mdu_syndrome    (prf_port_syndrome[RD_MDU+1:RD_MDU]),
      .prf_mdu_fixed_data  (prf_port_fixed_data[RD_MDU+1:RD_MDU]),
      .prf_mdu_scrub_notice(prf_all_scrub_notice),
      .wbs_mdu_slot_busy   (wbs_mdu_slot_busy),
      .mdu_wbs_div_claim   (mdu_wbs_div_claim),
      .mdu_wbs_slot_free   (mdu_wbs_slot_free),
      .mdu_all_bus         (wkup_bus[0][BUS_MDU]),
      .mdu_all_bus_copy    (mdu_all_bus_copy),
      .mdu_all_wb_ex       (wb_ex[BUS_MDU]),
      .mdu_all_wb_r1       (wb_r1[BUS_MDU]),
      .mdu_all_wb_r2       (wb_r2[BUS_MDU]),
      .mdu_rob_cmp         (int_rob_cmp[CMP_MDU]),
      .mdu_prt_open        (port_prt_open[PART_MDU]),
      .mdu_prt_release     (port_prt_release[PART_MDU]),
      .mdu_prt_revert      (port_prt_revert[PART_MDU]),
      .mdu_prt_hold        (port_prt_hold[PART_MDU]),
      .mdu_all_err         (port_all_err[PART_MDU])
  );

  for (genvar c = 1; c < NUM_BUS_COPIES; c++) begin : g_mdu_bus_copy
    assign wkup_bus[c][BUS_MDU] = mdu_all_bus_copy[c];
  end

  rn_wbsched u_wbsched (
      .clk              (clk),
      .rst_n            (rst_n),
      .rob_all_flush    (fls_all_flush[FLUSH_WBS]),
      .prt_wbs_mdu_sel  (prt_port_sel[PART_MDU]),
      .mdu_wbs_div_claim(mdu_wbs_div_claim),
      .mdu_wbs_slot_free(mdu_wbs_slot_free),
      .wbs_mdu_slot_busy(wbs_mdu_slot_busy),
      .prt_wbs_fpu_sel  (prt_port_sel[PART_FP]),
      .fpu_wbs_div_claim(fpu_wbs_div_claim),
      .fpu_wbs_slot_free(fpu_wbs_slot_free),
      .wbs_fpu_slot_busy(wbs_fpu_slot_busy),
      .prt_wbs_agu_sel  (prt_port_sel[PART_AGU1:PART_AGU0]),
      .wbs_agu_fill_open(wbs_agu_fill_open),
      .wbs_agu_a1_busy  (wbs_agu_a1_busy)
  );

  // ADDRESS-GENERATION PORTS
  for (genvar g = 0; g < 2; g++) begin : g_agu
    localparam int Part = PART_AGU0 + g;
    localparam int Bus = BUS_LD0 + g;

    bus_t [NUM_BUS_COPIES-1:1] agu_all_bus_copy;

    for (genvar c = 1; c < NUM_BUS_COPIES; c++) begin : g_bus_copy
      assign wkup_bus[c][Bus] = agu_all_bus_copy[c];
    end

    rn_agu #(
        .AGU_ID(g)
    ) u_agu (
        .clk                 (clk),
        .rst_n               (rst_n),
        .rob_all_flush       (fls_all_flush[FLUSH_PORT+Part]),
        .rob_agu_flush_now   (rob_cls_flush),
        .rcv_all_kill_mask   (rcv_all_kill_mask),
        .rcv_all_clear_mask  (rcv_all_clear_mask),
        .rpl_all_cancel      (rpl_all_cancel),
        .rpl_all_confirm     (rpl_all_confirm),
        .prt_agu_sel         (prt_port_sel[Part]),
        .agu_pld_rd_idx      (port_pld_rd_idx[Part]),
        .pld_agu_rd_data     (pld_port_rd_data[Part]),
        .pld_agu_rd_perr     (pld_port_rd_perr[Part]),
        .agu_prf_rd_req      (port_prf_rd_req[RD_AGU0+g]),
        .byp_agu_operand     (byp_port_operand[RD_AGU0+g]),
        .byp_agu_use_rf      (byp_port_use_rf[RD_AGU0+g]),
        .prf_agu_ecc         (prf_port_ecc[RD_AGU0+g]),
        .prf_agu_syndrome    (prf_port_syndrome[RD_AGU0+g]),
        .agu_byp_fix         (port_byp_fix[RD_AGU0+g]),
        .prf_agu_scrub_notice(prf_all_scrub_notice),
        .prf_agu_init_done   (prf_dsp_init_done),
        .agu_lsu_req         (int_lsu_req[g]),
        .lsu_agu_rsp         (lsu_cls_rsp[g]),
        .lsu_agu_fill_notice (lsu_cls_fill_notice[g]),
        .agu_lsu_fill_ready  (cls_lsu_fill_ready[g]),
        .lsu_agu_fill_data   (lsu_cls_fill_data[g]),
        .wbs_agu_fill_open   (wbs_agu_fill_open[g]),
        .wbs_agu_a1_busy     (wbs_agu_a1_busy[g]),
        .rpl_agu_load_open   (rpl_agu_load_open[g]),
        .agu_rpl_reserve     (agu_rpl_reserve[g]),
        .agu_rpl_slot_req    (agu_rpl_slot_req[g]),
        .agu_rpl_slot_thread (agu_rpl_slot_thread[g]),
        .rpl_agu_slot_grant  (rpl_agu_slot_grant[g]),
        .agu_rpl_resolve     (agu_rpl_resolve[g]),
        .agu_all_bus         (wkup_bus[0][Bus]),
        .agu_all_bus_copy    (agu_all_bus_copy),
        .agu_all_wb_ex       (wb_ex[Bus]),
        .agu_all_wb_r1       (wb_r1[Bus]),
        .agu_all_wb_r2       (wb_r2[Bus]),
        .agu_rob_ld_cmp      (int_rob_cmp[CMP_LD0+g]),
        .agu_rob_sta_cmp     (int_rob_cmp[CMP_STA0+g]),
        .agu_prt_open        (port_prt_open[Part]),
        .agu_prt_release     (port_prt_release[Part]),
        .agu_prt_revert      (port_prt_revert[Part]),
        .agu_prt_hold        (port_prt_hold[Part]),
        .agu_all_err         (port_all_err[Part])
    );
  end

  // STORE-DATA PORT
  rn_std u_std (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rob_all_flush        (fls_all_flush[FLUSH_PORT+PART_STD]),
      .rcv_all_kill_mask    (rcv_all_kill_mask),
      .rcv_all_clear_mask   (rcv_all_clear_mask),
      .rpl_all_cancel       (rpl_all_cancel),
      .rpl_all_confirm      (rpl_all_confirm),
      .prt_std_sel          (prt_port_sel[PART_STD]),
      .std_pld_rd_idx       (port_pld_rd_idx[PART_STD]),
      .pld_std_rd_data      (pld_port_rd_data[PART_STD]),
      .pld_std_rd_perr      (pld_port_rd_perr[PART_STD]),
      .std_prf_rd_req       (port_prf_rd_req[RD_STD]),
      .std_fprf_rd_req      (port_fprf_rd_req[FRD_STD]),
      .byp_std_operand      (byp_port_operand[RD_STD]),
      .byp_std_use_rf       (byp_port_use_rf[RD_STD]),
      .prf_std_ecc          (prf_port_ecc[RD_STD]),
      .prf_std_syndrome     (prf_port_syndrome[RD_STD]),
      .prf_std_fixed_data   (prf_port_fixed_data[RD_STD]),
      .prf_std_scrub_notice (prf_all_scrub_notice),
      .fprf_std_ecc         (fprf_port_ecc[FRD_STD]),
      .fprf_std_syndrome    (fprf_port_syndrome[FRD_STD]),
      .fprf_std_fixed_data  (fprf_port_fixed_data[FRD_STD]),
      .fprf_std_scrub_notice(fprf_all_scrub_notice),
      .std_lsu_data         (int_lsu_std),
      .std_rob_cmp          (int_rob_cmp[CMP_STD]),
      .std_prt_open         (port_prt_open[PART_STD]),
      .std_prt_release      (port_prt_release[PART_STD]),
      .std_prt_revert       (port_prt_revert[PART_STD]),
      .std_prt_hold         (port_prt_hold[PART_STD]),
      .std_all_err          (port_all_err[PART_STD])
  );

  // FP PORT
  rn_fpu u_fpu (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rob_all_flush        (fls_all_flush[FLUSH_PORT+PART_FP]),
      .rcv_all_kill_mask    (rcv_all_kill_mask),
      .rcv_all_clear_mask   (rcv_all_clear_mask),
      .rpl_all_cancel       (rpl_all_cancel),
      .rpl_all_confirm      (rpl_all_confirm),
      .prt_fpu_sel          (prt_port_sel[PART_FP]),
      .fpu_pld_rd_idx       (port_pld_rd_idx[PART_FP]),
      .pld_fpu_rd_data      (pld_port_rd_data[PART_FP]),
      .pld_fpu_rd_perr      (pld_port_rd_perr[PART_FP]),
      .fpu_prf_rd_req       (port_prf_rd_req[RD_FPU]),
      .fpu_fprf_rd_req      (port_fprf_rd_req[FRD_FPU+MAX_SRC-1:FRD_FPU]),
      .byp_fpu_operand      (byp_fpu_operand),
      .byp_fpu_use_rf       (byp_fpu_use_rf),
      .prf_fpu_ecc          (prf_port_ecc[RD_FPU]),
      .prf_fpu_syndrome     (prf_port_syndrome[RD_FPU]),
      .prf_fpu_fixed_data   (prf_port_fixed_data[RD_FPU]),
      .fprf_fpu_ecc         (fprf_port_ecc[FRD_FPU+MAX_SRC-1:FRD_FPU]),
      .fprf_fpu_syndrome    (fprf_port_syndrome[FRD_FPU+MAX_SRC-1:FRD_FPU]),
      .fprf_fpu_fixed_data  (fprf_port_fixed_data[FRD_FPU+MAX_SRC-1:FRD_FPU]),
      .prf_fpu_scrub_notice (prf_all_scrub_notice),
      .fprf_fpu_scrub_notice(fprf_all_scrub_notice),
      .wbs_fpu_slot_busy    (wbs_fpu_slot_busy),
      .fpu_wbs_div_claim    (fpu_wbs_div_claim),
      .fpu_wbs_slot_free    (fpu_wbs_slot_free),
      .fpu_all_bus          (wkup_bus[0][BUS_FPU]),
      .fpu_all_bus_copy     (fpu_all_bus_copy),
      .fpu_all_wb_ex        (wb_ex[BUS_FPU]),
      .fpu_all_wb_r1        (wb_r1[BUS_FPU]),
      .fpu_all_wb_r2        (wb_r2[BUS_FPU]),
      .fpu_rob_cmp          (int_rob_cmp[CMP_FPU]),
      .fpu_prt_open         (port_prt_open[PART_FP]),
      .fpu_prt_release      (port_prt_release[PART_FP]),
      .fpu_prt_revert       (port_prt_revert[PART_FP]),
      .fpu_prt_hold         (port_prt_hold[PART_FP]),
      .fpu_all_err          (port_all_err[PART_FP])
  );

  for (genvar c = 1; c < NUM_BUS_COPIES; c++) begin : g_fpu_bus_copy
    assign wkup_bus[c][BUS_FPU] = fpu_all_bus_copy[c];
  end

  // REGISTER FILES AND BYPASS
  // Each file writes the records whose destination is of its own class, so the
  // load ports and the FP port feed both.
  rn_prf #(
      .FP_FILE  (1'b0),
      .NUM_REGS (NUM_PREGS),
      .NUM_READ (NUM_RD),
      .NUM_WRITE(NUM_WR)
  ) u_prf (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rob_all_flush       (fls_all_flush[FLUSH_PRF]),
      .port_prf_rd_req     (port_prf_rd_req),
      .prf_byp_rd_data     (prf_byp_rd_data),
      .prf_port_ecc        (prf_port_ecc),
      .prf_port_syndrome   (prf_port_syndrome),
      .prf_port_fixed_data (prf_port_fixed_data),
      .port_prf_wr         (wb_r1),
      .rpl_prf_scrub_req   (rpl_prf_scrub_req),
      .prf_rpl_scrub_ready (prf_rpl_scrub_ready),
      .prf_all_scrub_done  (prf_all_scrub_done),
      .prf_all_scrub_notice(prf_all_scrub_notice),
      .prf_prf_init_done   (fprf_prf_init_done),
      .prf_dsp_init_done   (prf_dsp_init_done)
  );

  assign fwb_r1[FWR_FPU] = wb_r1[BUS_FPU];
  assign fwb_r1[FWR_LD0] = wb_r1[BUS_LD0];
  assign fwb_r1[FWR_LD1] = wb_r1[BUS_LD1];

  rn_prf #(
      .FP_FILE  (1'b1),
      .NUM_REGS (NUM_FP_PREGS),
      .NUM_READ (NUM_FP_RD),
      .NUM_WRITE(NUM_FP_WR)
  ) u_fprf (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rob_all_flush       (fls_all_flush[FLUSH_PRF]),
      .port_prf_rd_req     (port_fprf_rd_req),
      .prf_byp_rd_data     (fprf_byp_rd_data),
      .prf_port_ecc        (fprf_port_ecc),
      .prf_port_syndrome   (fprf_port_syndrome),
      .prf_port_fixed_data (fprf_port_fixed_data),
      .port_prf_wr         (fwb_r1),
      .rpl_prf_scrub_req   (rpl_fprf_scrub_req),
      .prf_rpl_scrub_ready (fprf_rpl_scrub_ready),
      .prf_all_scrub_done  (fprf_all_scrub_done),
      .prf_all_scrub_notice(fprf_all_scrub_notice),
      .prf_prf_init_done   (1'b1),
      .prf_dsp_init_done   (fprf_prf_init_done)
  );

  // Only the ALU and AGU ports take their corrected operand from the bypass.
  assign port_byp_fix[RD_AGU0-1:RD_MDU] = '0;
  assign port_byp_fix[RD_STD] = '0;
  assign port_byp_fix[RD_FPU] = '0;

  rn_bypass #(
      .ALU_R1_COPIES(1'b1),
      .NUM_R1_COPIES(NumR1Copies)
  ) u_bypass (
      .clk               (clk),
      .rst_n             (rst_n),
      .port_byp_rd_req   (port_prf_rd_req),
      .port_byp_frd_req  (port_fprf_rd_req),
      .port_byp_fix      (port_byp_fix),
      .wb_ex             (wb_ex),
      .wb_r1             (wb_r1),
      .alu_byp_r1_copy   (alu_byp_r1_copy),
      .wb_r2             (wb_r2),
      .prf_byp_rd_data   (prf_byp_rd_data),
      .prf_byp_fixed_data(prf_port_fixed_data),
      .fprf_byp_rd_data  (fprf_byp_rd_data),
      .byp_port_operand  (byp_port_operand),
      .byp_port_use_rf   (byp_port_use_rf),
      .byp_fpu_operand   (byp_fpu_operand),
      .byp_fpu_use_rf    (byp_fpu_use_rf)
  );

  // REPLAY AND RECOVERY
  rn_replay u_replay (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rob_all_flush       (fls_all_flush[FLUSH_RPL]),
      .prt_rpl_agu_sel     (prt_port_sel[PART_AGU1:PART_AGU0]),
      .agu_rpl_reserve     (agu_rpl_reserve),
      .prt_rpl_kept_count  (prt_rpl_kept_count[PART_AGU1:PART_AGU0]),
      .prt_rpl_fresh       (prt_rpl_fresh[PART_AGU1:PART_AGU0]),
      .agu_rpl_slot_req    (agu_rpl_slot_req),
      .agu_rpl_slot_thread (agu_rpl_slot_thread),
      .rpl_agu_slot_grant  (rpl_agu_slot_grant),
      .agu_rpl_resolve     (agu_rpl_resolve),
      .rpl_agu_load_open   (rpl_agu_load_open),
      .port_rpl_err        (port_all_err),
      .rpl_prf_scrub_req   (rpl_prf_scrub_req),
      .prf_rpl_scrub_ready (prf_rpl_scrub_ready),
      .rpl_fprf_scrub_req  (rpl_fprf_scrub_req),
      .fprf_rpl_scrub_ready(fprf_rpl_scrub_ready),
      .rpl_prt_epoch       (rpl_prt_epoch),
      .rpl_all_cancel      (rpl_all_cancel),
      .rpl_all_confirm     (rpl_all_confirm)
  );

  rn_recover u_recover (
      .clk                (clk),
      .rst_n              (rst_n),
      .rob_all_flush      (fls_all_flush[FLUSH_RCV]),
      .alu_rcv_result     (alu_rcv_result),
      .rpl_all_cancel     (rpl_all_cancel),
      .port_rcv_err       (port_all_err),
      .prf_rcv_scrub_done (prf_all_scrub_done),
      .fprf_rcv_scrub_done(fprf_all_scrub_done),
      .rcv_all_kill_mask  (rcv_all_kill_mask),
      .rcv_all_clear_mask (rcv_all_clear_mask),
      .rcv_fls_kill_mask  (rcv_fls_kill_mask),
      .rcv_fls_clear_mask (rcv_fls_clear_mask),
      .rcv_fe_resolve     (int_fe_resolve),
      .rcv_dsp_reserve    (rcv_dsp_reserve),
      .apb_psel           (apb_psel),
      .apb_penable        (apb_penable),
      .apb_pwrite         (apb_pwrite),
      .apb_paddr          (apb_paddr),
      .apb_pwdata         (apb_pwdata),
      .apb_prdata         (apb_prdata),
      .apb_pready         (apb_pready),
      .apb_pslverr        (apb_pslverr),
      .rcv_irq            (cls_irq)
  );

endmodule
