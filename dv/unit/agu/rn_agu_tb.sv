// Unit testbench of the two address-generation ports, the store-data port and the load tracker.
module rn_agu_tb;
  import rn_pkg::*;

  localparam int MaxOps = 32768;
  localparam int Watchdog = 20000;
  localparam int DrainStart = 8200;
  localparam int EndCycle = 8500;
  localparam int ResetCycle = 4700;

  // Test phases
  localparam int PhaseBasicEnd = 400;
  localparam int PhaseStreamEnd = 700;
  localparam int PhaseStarve0End = 950;
  localparam int PhaseStarve1End = 1200;
  localparam int PhaseFixStreamEnd = 1500;
  localparam int PhaseNoticeEnd = 1800;
  localparam int PhaseReturnedEnd = 2150;

  // Directed notice cases, one every CaseSpacing cycles from the start of their phase
  localparam int CaseSpacing = 37;
  localparam int NumCases = 4;

  // Directed returned-load cases
  localparam int ReturnedStart = PhaseNoticeEnd + 10;
  localparam int ReturnedSpacing = 50;
  localparam int NumReturnedCases = 6;

  // Issue ports of the model: AGU0, AGU1, then store data
  localparam int NumPorts = 3;
  localparam int PortStd = 2;

  // Write ports whose results the testbench drives into the bypass (ALU0.., MDU)
  localparam int NumProducers = NUM_ALU + 2;  // ALU ports, the MDU and the FP port

  // Write port of each testbench producer
  function automatic int producer_port(int k);
    return (k < NumProducers - 1) ? k : BUS_FPU;
  endfunction
  localparam int ProducerWindow = 8;
  localparam int HistWindow = 8;

  // Register tags: operands low, then the scrub requeue register, then noise producers
  localparam int OperandTagTop = NUM_PREGS - 6;
  localparam preg_t RequeueTag = preg_t'(NUM_PREGS - 5);
  localparam int NoiseTagBase = NUM_PREGS - 4;

  // Registers of the scrub order case, three of them in one group of sixteen
  localparam int ScrubGroup = 16;
  localparam int OrderStart = DrainStart + 30;
  localparam preg_t OrderOther = preg_t'(3);
  localparam preg_t OrderLow = preg_t'(17);
  localparam preg_t OrderMid = preg_t'(20);
  localparam preg_t OrderHigh = preg_t'(26);

  typedef enum int {
    OP_FREE,
    OP_WAIT,  // in the partition, not issued
    OP_PIPE,  // issued, in the port
    OP_LSU,   // missed, the LSU owns it
    OP_DONE,
    OP_DEAD
  } op_state_e;

  typedef enum int {
    LSU_NONE,
    LSU_OWNED,    // miss answered, fill notice to come
    LSU_FILLING,  // notice taken
    LSU_FILLED,
    LSU_DROPPED
  } lsu_state_e;

  typedef enum int {
    KIND_LOAD,
    KIND_STORE,
    KIND_DATA
  } kind_e;

  // Where the base or store data comes from in one attempt
  typedef enum int {
    SRC_RF,
    SRC_R1,
    SRC_R2,
    SRC_ZERO
  } src_e;

  // State of the register-file word in one attempt
  typedef enum int {
    ECC_NONE,
    ECC_SINGLE,
    ECC_DOUBLE
  } ecc_e;

  typedef struct {
    op_state_e   state;
    int          port;
    kind_e       kind;
    uop_e        uop;
    preg_t       base_tag;
    preg_t       dest_tag;
    rob_idx_t    rob_idx;
    ent_idx_t    idx;
    xdata_t      base;
    logic [31:0] imm;
    bit          perr;
    bit          fix;
    bit          base_fix;      // the base flip that sent it to the corrected path
    bit          scrubbed_once;  // the grant marks the base's scrub notice as spent
    bit          err_on;
    bit          after_single;
    bit          replayed;
    src_e        src;
    ecc_e        ecc;
    ld_outcome_e outcome;
    xdata_t      data;
    br_mask_t    mask;
    shadow_t     shadow;
    bit          want_shadow;
    int          ready_cycle;
    int          sel_cycle;
    int          req_cycle;
    bit          live;
    bit          sent;
    int          data_sends;    // store data sent over the whole life of the op
    bit          has_slot;
    int          slot;
    ecc_t        syndrome;
    int          notice_cycle;
    int          take_cycle;
    int          miss_cycle;
    lsu_state_e  lsu_state;
    int          create_cycle;
    thread_t     thread;
    int          due_cycle;     // select cycle that may pass the budget, after an A+1 replay
    bit          urgent;        // squashed by a read-epoch cancel since its last grant
    bit          kept;          // a returned load that keeps its budget charge while fresh
    int          fresh_start;   // first and last cycle of the window after a read-epoch cancel
    int          fresh_end;
    int          epoch_cycle;   // the select takes the read epoch of this cycle into its shadow
    int          return_ready;  // ready cycle after a read-epoch cancel returns it
    int          return_wait;   // op whose completion it waits for after that return
    int          wait_for;
    int          done_cycle;
    bit          retry_hit;     // a forward replay retries at once and then hits
    bit          flip_base;     // the next attempt reads its base from the file with one flip
  } op_t;

  typedef struct {
    lsu_req_t     req;
    logic         slot_req;
    ld_resolve_t  resolve;
    tag_valid_t   wb_ex;
    wb_t          wb_r1;
    cmp_t         ld_cmp;
    cmp_t         sta_cmp;
    ent_release_t rel0;
    ent_release_t rel1;
    ent_revert_t  rev0;
    ent_revert_t  rev1;
    err_event_t   err;
    rd_req_t      rd_req;
    ent_idx_t     pld_idx;
    logic         fill_ready;
    logic         reserve;
  } expect_t;

  typedef struct {
    std_data_t    data;
    cmp_t         cmp;
    ent_release_t rel;
    ent_revert_t  rev;
    err_event_t   err;
    rd_req_t      rd_req;
    ent_idx_t     pld_idx;
  } std_expect_t;

  // Register-file read of an attempt squashed in RR, whose flags arrive in the next cycle
  typedef struct {
    bit     valid;
    src_e   src;
    ecc_e   ecc;
    xdata_t base;
    bit     fp;
  } read_t;

  // A result on one testbench write port: tag in its last execute cycle, then R1 and R2
  typedef struct {
    bit     valid;
    int     exec_cycle;
    preg_t  tag;
    xdata_t data;
  } producer_t;

  logic clk;
  logic rst_n;
  int cycle;

  // DUT SIGNALS
  thread_vec_t flush_req;  // raw request, cycle F
  thread_vec_t rob_all_flush;  // registered copy, F+1
  br_mask_t rcv_all_kill_mask;
  br_mask_t rcv_all_clear_mask;
  shadow_t rpl_all_cancel;
  shadow_t rpl_all_confirm;
  epoch_t rpl_prt_epoch;
  sel_t [NumPorts-1:0] prt_sel;
  ent_idx_t [NumPorts-1:0] pld_rd_idx;
  payload_t [NumPorts-1:0] pld_rd_data;
  logic [NumPorts-1:0] pld_rd_perr;
  rd_req_t [NumPorts-1:0] prf_rd_req;
  xdata_t [NumPorts-1:0] byp_operand;
  logic [NumPorts-1:0] byp_use_rf;
  ecc_flag_t [NumPorts-1:0] prf_ecc;
  ecc_t [NumPorts-1:0] prf_syndrome;
  xdata_t [NumPorts-1:0] prf_fixed;
  xdata_t [NumPorts-1:0] prf_raw;
  port_open_t [NumPorts-1:0] port_open;
  ent_release_t [NumPorts-1:0][1:0] port_release;
  ent_revert_t [NumPorts-1:0][1:0] port_revert;
  logic prf_init_done;
  lsu_req_t [1:0] agu_lsu_req;
  lsu_rsp_t [1:0] lsu_rsp;
  fill_notice_t [1:0] fill_notice;
  logic [1:0] agu_fill_ready;
  fill_data_t [1:0] fill_data;
  logic [1:0] wbs_fill_open;
  logic [1:0][2:0] wbs_a1_busy;
  logic [1:0] rpl_agu_load_open;
  ent_count_t [1:0] kept_count;
  logic [1:0] fresh_vec;
  logic [1:0] agu_rpl_reserve;
  logic [1:0] agu_rpl_slot_req;
  thread_t [1:0] agu_rpl_slot_thread;
  ld_slot_grant_t [1:0] rpl_agu_slot_grant;
  ld_resolve_t [1:0] agu_rpl_resolve;
  bus_t [1:0] agu_bus;
  tag_valid_t [1:0] agu_wb_ex;
  wb_t [1:0] agu_wb_r1;
  wb_t [1:0] agu_wb_r2;
  cmp_t [1:0] agu_ld_cmp;
  cmp_t [1:0] agu_sta_cmp;
  std_data_t std_lsu_data;
  cmp_t std_cmp;
  err_event_t [NUM_PARTS-1:0] port_err;
  err_event_t [NUM_PARTS-1:0] tb_port_err;
  scrub_req_t scrub_req;
  logic scrub_ready;

  // Bypass network
  rd_req_t [NUM_RD-1:0] byp_rd_req;
  logic [NUM_RD-1:0] byp_fix;
  logic [1:0] agu_byp_fix;
  ent_hold_t [1:0] agu_hold;
  tag_valid_t [NUM_WR-1:0] wb_ex;
  wb_t [NUM_WR-1:0] wb_r1;
  wb_t [NUM_WR-1:0] wb_r2;
  xdata_t [NUM_RD-1:0] byp_rd_data;
  xdata_t [NUM_RD-1:0] byp_fixed_data;
  xdata_t [RD_FPU-1:0] byp_all_operand;
  logic [RD_FPU-1:0] byp_all_use_rf;
  xdata_t [MAX_SRC-1:0] byp_fpu_operand_unused;
  logic [MAX_SRC-1:0] byp_fpu_use_rf_unused;
  rd_req_t std_fprf_rd_req;
  scrub_notice_pair_t int_notice;  // scrub writes of the integer file, this cycle and the last
  scrub_notice_pair_t fp_notice;  // the same of the FP file
  ecc_flag_t fprf_ecc;  // FP file read of the store-data port
  ecc_t fprf_syndrome;
  xdata_t fprf_raw;
  xdata_t fprf_fixed;
  xdata_t [NUM_FP_RD-1:0] byp_frd_data;
  rd_req_t [NUM_FP_RD-1:0] byp_frd_req;
  scrub_req_t fp_scrub_req;
  tag_valid_t [NumProducers-1:0] prod_ex;
  wb_t [NumProducers-1:0] prod_r1;
  wb_t [NumProducers-1:0] prod_r2;

  // PAYLOAD TABLES
  // Outside RR the read port returns noise, so that a port sampling it late is caught.
  payload_t pld_table[NumPorts][MAX_ENTRIES];
  logic perr_table[NumPorts][MAX_ENTRIES];
  logic [NumPorts-1:0] pld_read_now;
  payload_t [NumPorts-1:0] pld_noise;
  logic [NumPorts-1:0] perr_noise;

  for (genvar p = 0; p < NumPorts; p++) begin : g_read
    localparam int Rd = (p < 2) ? RD_AGU0 + p : RD_STD;
    assign pld_rd_data[p] = pld_read_now[p] ? pld_table[p][pld_rd_idx[p]] : pld_noise[p];
    assign pld_rd_perr[p] = pld_read_now[p] ? perr_table[p][pld_rd_idx[p]] : perr_noise[p];
    assign byp_operand[p] = byp_all_operand[Rd];
    assign byp_use_rf[p]  = byp_all_use_rf[Rd];
  end

  for (genvar g = 0; g < 2; g++) begin : g_port
    rn_agu #(
        .AGU_ID(g)
    ) u_agu (
        .clk                (clk),
        .rst_n              (rst_n),
        .rob_all_flush      (rob_all_flush),
        .rob_agu_flush_now  (flush_req),
        .rcv_all_kill_mask  (rcv_all_kill_mask),
        .rcv_all_clear_mask (rcv_all_clear_mask),
        .rpl_all_cancel     (rpl_all_cancel),
        .rpl_all_confirm    (rpl_all_confirm),
        .prt_agu_sel        (prt_sel[g]),
        .agu_pld_rd_idx     (pld_rd_idx[g]),
        .pld_agu_rd_data    (pld_rd_data[g]),
        .pld_agu_rd_perr    (pld_rd_perr[g]),
        .agu_prf_rd_req     (prf_rd_req[g]),
        .byp_agu_operand    (byp_operand[g]),
        .byp_agu_use_rf     (byp_use_rf[g]),
        .prf_agu_ecc        (prf_ecc[g]),
        .prf_agu_syndrome   (prf_syndrome[g]),
        .agu_byp_fix        (agu_byp_fix[g]),
        .prf_agu_scrub_notice(int_notice),
        .prf_agu_init_done  (prf_init_done),
        .agu_lsu_req        (agu_lsu_req[g]),
        .lsu_agu_rsp        (lsu_rsp[g]),
        .lsu_agu_fill_notice(fill_notice[g]),
        .agu_lsu_fill_ready (agu_fill_ready[g]),
        .lsu_agu_fill_data  (fill_data[g]),
        .wbs_agu_fill_open  (wbs_fill_open[g]),
        .wbs_agu_a1_busy    (wbs_a1_busy[g]),
        .rpl_agu_load_open  (rpl_agu_load_open[g]),
        .agu_rpl_reserve    (agu_rpl_reserve[g]),
        .agu_rpl_slot_req   (agu_rpl_slot_req[g]),
        .agu_rpl_slot_thread(agu_rpl_slot_thread[g]),
        .rpl_agu_slot_grant (rpl_agu_slot_grant[g]),
        .agu_rpl_resolve    (agu_rpl_resolve[g]),
        .agu_all_bus        (agu_bus[g]),
        .agu_all_wb_ex      (agu_wb_ex[g]),
        .agu_all_wb_r1      (agu_wb_r1[g]),
        .agu_all_wb_r2      (agu_wb_r2[g]),
        .agu_rob_ld_cmp     (agu_ld_cmp[g]),
        .agu_rob_sta_cmp    (agu_sta_cmp[g]),
        .agu_prt_open       (port_open[g]),
        .agu_prt_release    (port_release[g]),
        .agu_prt_revert     (port_revert[g]),
        .agu_prt_hold       (agu_hold[g]),
        .agu_all_err        (port_err[PART_AGU0+g])
    );
  end

  rn_std u_std (
      .clk               (clk),
      .rst_n             (rst_n),
      .rob_all_flush     (rob_all_flush),
      .rcv_all_kill_mask (rcv_all_kill_mask),
      .rcv_all_clear_mask(rcv_all_clear_mask),
      .rpl_all_cancel    (rpl_all_cancel),
      .rpl_all_confirm   (rpl_all_confirm),
      .prt_std_sel       (prt_sel[PortStd]),
      .std_pld_rd_idx    (pld_rd_idx[PortStd]),
      .pld_std_rd_data   (pld_rd_data[PortStd]),
      .pld_std_rd_perr   (pld_rd_perr[PortStd]),
      .std_prf_rd_req    (prf_rd_req[PortStd]),
      .std_fprf_rd_req   (std_fprf_rd_req),
      .byp_std_operand   (byp_operand[PortStd]),
      .byp_std_use_rf    (byp_use_rf[PortStd]),
      .prf_std_ecc       (prf_ecc[PortStd]),
      .prf_std_syndrome  (prf_syndrome[PortStd]),
      .prf_std_fixed_data(prf_fixed[PortStd]),
      .prf_std_scrub_notice(int_notice),
      .fprf_std_ecc      (fprf_ecc),
      .fprf_std_syndrome (fprf_syndrome),
      .fprf_std_fixed_data(fprf_fixed),
      .fprf_std_scrub_notice(fp_notice),
      .std_lsu_data      (std_lsu_data),
      .std_rob_cmp       (std_cmp),
      .std_prt_open      (port_open[PortStd]),
      .std_prt_release   (port_release[PortStd]),
      .std_prt_revert    (port_revert[PortStd]),
      .std_all_err       (port_err[PART_STD])
  );

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_err
    if (p != PART_AGU0 && p != PART_AGU1 && p != PART_STD) begin : g_tb
      assign port_err[p] = tb_port_err[p];
    end
  end

  rn_replay u_replay (
      .clk                (clk),
      .rst_n              (rst_n),
      .rob_all_flush      (rob_all_flush),
      .prt_rpl_agu_sel    (prt_sel[1:0]),
      .agu_rpl_reserve    (agu_rpl_reserve),
      .prt_rpl_kept_count (kept_count),
      .prt_rpl_fresh      (fresh_vec),
      .agu_rpl_slot_req   (agu_rpl_slot_req),
      .agu_rpl_slot_thread(agu_rpl_slot_thread),
      .rpl_agu_slot_grant (rpl_agu_slot_grant),
      .agu_rpl_resolve    (agu_rpl_resolve),
      .rpl_agu_load_open  (rpl_agu_load_open),
      .port_rpl_err       (port_err),
      .rpl_prf_scrub_req  (scrub_req),
      .prf_rpl_scrub_ready(scrub_ready),
      .rpl_fprf_scrub_req (fp_scrub_req),
      .fprf_rpl_scrub_ready(1'b1),
      .rpl_prt_epoch      (rpl_prt_epoch),
      .rpl_all_cancel     (rpl_all_cancel),
      .rpl_all_confirm    (rpl_all_confirm)
  );

  // LOAD WRITE-SLOT TABLE
  // Only the load ports' chains are used. The model below checks their outputs.
  logic [WBS_SLOTS-1:0] wbs_mdu_busy_unused;
  logic [WBS_SLOTS-1:0] wbs_fpu_busy_unused;

  rn_wbsched u_wbsched (
      .clk              (clk),
      .rst_n            (rst_n),
      .rob_all_flush    (rob_all_flush),
      .prt_wbs_mdu_sel  ('0),
      .mdu_wbs_div_claim('0),
      .mdu_wbs_slot_free('0),
      .wbs_mdu_slot_busy(wbs_mdu_busy_unused),
      .prt_wbs_fpu_sel  ('0),
      .fpu_wbs_div_claim('0),
      .fpu_wbs_slot_free('0),
      .wbs_fpu_slot_busy(wbs_fpu_busy_unused),
      .prt_wbs_agu_sel  (prt_sel[1:0]),
      .wbs_agu_fill_open(wbs_fill_open),
      .wbs_agu_a1_busy  (wbs_a1_busy)
  );

  // BYPASS
  // Only the testbench write ports feed the bypass, so a load result never meets an operand.
  // The AGU ports take their corrected base from the bypass. The store-data port selects its
  // corrected word itself, so its fix input is low.
  always_comb begin
    byp_fix = '0;
    byp_fix[RD_AGU0] = agu_byp_fix[0];
    byp_fix[RD_AGU1] = agu_byp_fix[1];
    byp_rd_req = '0;
    byp_rd_req[RD_AGU0] = prf_rd_req[0];
    byp_rd_req[RD_AGU1] = prf_rd_req[1];
    byp_rd_req[RD_STD] = prf_rd_req[PortStd];
    byp_frd_req = '0;
    byp_frd_req[FRD_STD] = std_fprf_rd_req;
    byp_frd_data = '0;
    byp_frd_data[FRD_STD] = fprf_raw;
    wb_ex = '0;
    wb_r1 = '0;
    wb_r2 = '0;
    for (int w = 0; w < NumProducers; w++) begin
      wb_ex[producer_port(w)] = prod_ex[w];
      wb_r1[producer_port(w)] = prod_r1[w];
      wb_r2[producer_port(w)] = prod_r2[w];
    end
    byp_rd_data = '0;
    byp_rd_data[RD_AGU0] = prf_raw[0];
    byp_rd_data[RD_AGU1] = prf_raw[1];
    byp_rd_data[RD_STD] = prf_raw[PortStd];
    byp_fixed_data = '0;
    byp_fixed_data[RD_AGU0] = prf_fixed[0];
    byp_fixed_data[RD_AGU1] = prf_fixed[1];
    byp_fixed_data[RD_STD] = prf_fixed[PortStd];
  end

  rn_bypass u_bypass (
      .clk               (clk),
      .rst_n             (rst_n),
      .port_byp_rd_req   (byp_rd_req),
      .port_byp_frd_req  (byp_frd_req),
      .port_byp_fix      (byp_fix),
      .wb_ex             (wb_ex),
      .wb_r1             (wb_r1),
      .wb_r2             (wb_r2),
      .prf_byp_rd_data   (byp_rd_data),
      .prf_byp_fixed_data(byp_fixed_data),
      .fprf_byp_rd_data  (byp_frd_data),
      .byp_port_operand  (byp_all_operand),
      .byp_port_use_rf   (byp_all_use_rf),
      .byp_fpu_operand   (byp_fpu_operand_unused),
      .byp_fpu_use_rf    (byp_fpu_use_rf_unused)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // MODEL STATE
  op_t ops[MaxOps];
  int num_ops;
  int active[$];
  int waitq[NumPorts][$];
  int lsu_owned[2][$];
  int fills[$];
  bit entry_busy[NumPorts][MAX_ENTRIES];
  bit tag_live[BR_MASK_W];
  bit tag_busy[NUM_PREGS];
  int tag_free_at[NUM_PREGS];
  producer_t producers[NumProducers][ProducerWindow];
  read_t squashed_read[NumPorts];

  int slot_hold_until[NUM_LD_TRACK];
  shadow_t m_slot_cancel_next;
  shadow_t m_slot_confirm_next;
  shadow_t m_cancel;
  shadow_t m_confirm;
  thread_t slot_owner[NUM_LD_TRACK];
  int charge_hist[NUM_THREADS][3];  // load charges of the last three cycles, newest first
  int plain_loads_now[NUM_THREADS];
  int fix_loads_now[NUM_THREADS];
  int fix_loads_last[NUM_THREADS];
  int reserve_now;  // loads squashed in A+1 now, charged in the next cycle only
  int reserve_last;
  bit m_swap;
  epoch_t epoch_hist[$];
  int cycles_since_reset;
  bit last_grant_fix[NumPorts];
  thread_vec_t load_a1[2][HistWindow];  // a load selected earlier is in A+1 in that cycle
  thread_vec_t load_a1_fix[2][HistWindow];
  thread_vec_t flush_hist[HistWindow];
  thread_vec_t flush_copy_next;
  bit lsu_late_drop;
  thread_vec_t lsu_drop_pending;
  int notice_id[2];  // notice offered now
  int hold_id[2];  // notice offered and not taken, to offer again
  int notice_waits[2];  // cycles the held notice was refused for a load in A+1
  bit m_fill_open[2];
  bit [2:0] m_a1_busy[2];
  bit m_pending[2];
  int m_notice_age[2];  // cycles the offered notice has been refused, up to two
  int kept_extra[2];  // charges kept by entries outside the model
  bit fresh_extra[2];  // a fresh load outside the model
  bit m_fresh[2];  // the partition holds a fresh load in this cycle
  int kept_last;  // both kept counts of the last cycle
  bit notice_withdrawn_last[2];  // a pending notice was refused for a flush of its thread
  int case_flush_cycle;
  thread_vec_t case_flush;
  int case_ops[$];  // ops of the running directed case
  int case_cycles[$];  // the select or notice-take cycle each must see
  int case_cancel_cycle;  // a directed read-epoch cancel
  int case_kill_cycle;  // a directed branch kill
  br_mask_t case_kill;

  int rsp_op[2][4];  // LSU outcomes due, by cycle modulo four
  int fill_data_op[2][4];
  bus_t exp_bus[2];
  wb_t exp_r2[2];

  int scrub_set[int];
  int fp_scrub_set[int];  // FP registers found and not yet sent to the FP file's scrub port
  int scrub_pending[int];  // queued registers, by the cycle each was found
  bit scrub_held;  // last cycle's request was not taken
  int scrub_held_tag;
  int scrub_last;  // last register requested, -1 after reset
  int order_sends[$];
  int errors;
  int seed;
  int max_starve_wait[2];
  int hits[string];
  bit alu_single_now;
  int requeue_step;
  int requeue_sends;
  int found_now[int];
  bit in_reset;

  // STIMULUS OF THE CYCLE
  br_mask_t kill_now;
  br_mask_t clear_now;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, text);
    end
  endfunction

  function automatic void hit_cover(string name);
    if (hits.exists(name)) begin
      hits[name]++;
    end else begin
      hits[name] = 1;
    end
  endfunction

  function automatic mem_size_e expected_size(uop_e uop);
    case (uop)
      UOP_LB, UOP_LBU, UOP_SB: return MEM_BYTE;
      UOP_LH, UOP_LHU, UOP_SH: return MEM_HALF;
      UOP_LW, UOP_LWU, UOP_SW, UOP_FLW: return MEM_WORD;
      default: return MEM_DOUBLE;
    endcase
  endfunction

  function automatic bit expected_unsigned(uop_e uop);
    return uop == UOP_LBU || uop == UOP_LHU || uop == UOP_LWU;
  endfunction

  function automatic string phase_name();
    if (cycle < PhaseBasicEnd) return "basic";
    if (cycle < PhaseStreamEnd) return "stream";
    if (cycle < PhaseStarve0End) return "starve0";
    if (cycle < PhaseStarve1End) return "starve1";
    if (cycle < PhaseFixStreamEnd) return "fixstream";
    if (cycle < PhaseNoticeEnd) return "notice";
    if (cycle < PhaseReturnedEnd) return "returned";
    if (cycle < DrainStart) return "random";
    return "drain";
  endfunction

  function automatic string op_kind(int id);
    case (ops[id].kind)
      KIND_LOAD: return "load";
      KIND_STORE: return "store";
      default: return "data";
    endcase
  endfunction

  function automatic string src_name(src_e src);
    case (src)
      SRC_RF:  return "rf";
      SRC_R1:  return "r1";
      SRC_R2:  return "r2";
      default: return "zero";
    endcase
  endfunction

  function automatic string path_prefix(int id);
    return ops[id].fix ? "fix_" : "";
  endfunction

  // A flush request of the thread in any cycle from first to last, within the history window
  function automatic bit flush_between(thread_t thread, int first, int last);
    for (int c = first; c <= last; c++) begin
      if (c > cycle - HistWindow && c <= cycle && thread_flushed(flush_hist[c%HistWindow], thread))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // The op's thread is flushed in this cycle, through the registered copy
  function automatic bit op_flushed(int id);
    return thread_flushed(rob_all_flush, ops[id].thread);
  endfunction

  // One thread flushed while the other goes on
  function automatic bit one_thread_flush();
    return rob_all_flush != '0 && !all_flushed(rob_all_flush);
  endfunction

  function automatic thread_t random_thread();
    return thread_t'($urandom_range(0, NUM_THREADS - 1));
  endfunction

  // A quarter of the flushes take both threads.
  function automatic thread_vec_t random_flush();
    thread_vec_t flush;
    if (NUM_THREADS == 1 || $urandom_range(0, 3) == 0) return '1;
    flush = '0;
    flush[random_thread()] = 1'b1;
    return flush;
  endfunction

  // PIPELINE POSITION
  // A corrected op spends one more cycle, in RC, before its EX.
  function automatic int ex_age(int id);
    return ops[id].fix ? 3 : 2;
  endfunction

  // A single-bit base error is named unless it is the flip that sent the op to the
  // corrected path.
  function automatic bit agu_single_named(int id);
    return ops[id].src == SRC_RF && ops[id].ecc == ECC_SINGLE && !(ops[id].fix && ops[id].base_fix);
  endfunction

  function automatic bit agu_replay(int id);
    return ops[id].src == SRC_RF && ops[id].ecc == ECC_SINGLE && !ops[id].fix && !ops[id].perr;
  endfunction

  function automatic err_kind_e agu_error(int id);
    bit from_rf;
    from_rf = ops[id].src == SRC_RF;
    if (from_rf && ops[id].ecc == ECC_DOUBLE) return ERR_ECC_DOUBLE;
    if (ops[id].perr) return ERR_PARITY;
    if (agu_single_named(id)) return ERR_ECC_SINGLE;
    return ERR_NONE;
  endfunction

  // The store-data port reports a parity error ahead of a double-bit error. Its source is
  // named like the base of an address op.
  function automatic err_kind_e std_error(int id);
    bit from_rf;
    from_rf = ops[id].src == SRC_RF;
    if (ops[id].perr) return ERR_PARITY;
    if (from_rf && ops[id].ecc == ECC_DOUBLE) return ERR_ECC_DOUBLE;
    if (agu_single_named(id)) return ERR_ECC_SINGLE;
    return ERR_NONE;
  endfunction

  function automatic bit is_mcheck(err_kind_e kind);
    return kind == ERR_ECC_DOUBLE || kind == ERR_PARITY;
  endfunction

  function automatic xdata_t address_of(int id);
    return ops[id].base + {{32{ops[id].imm[31]}}, ops[id].imm};
  endfunction

  // OP CREATION
  function automatic int free_entry(int port);
    int entries;
    entries = (port == PortStd) ? STD_ENTRIES : AGU_ENTRIES;
    for (int i = 0; i < entries; i++) begin
      if (!entry_busy[port][i]) return i;
    end
    return -1;
  endfunction

  // Operand registers are unique among live ops, so that a bypass hit belongs to one op.
  function automatic preg_t alloc_base_tag();
    if ($urandom_range(0, 11) == 0) return '0;
    for (int attempt = 0; attempt < 40; attempt++) begin
      int tag;
      tag = $urandom_range(1, OperandTagTop);
      if (!tag_busy[tag] && tag_free_at[tag] <= cycle) begin
        tag_busy[tag] = 1'b1;
        return preg_t'(tag);
      end
    end
    return '0;
  endfunction

  function automatic void free_base_tag(int id);
    if (ops[id].base_tag != '0 && tag_busy[tag_idx(ops[id].base_tag)]) begin
      tag_busy[tag_idx(ops[id].base_tag)] = 1'b0;
      tag_free_at[tag_idx(ops[id].base_tag)] = cycle + 4;
    end
  endfunction

  function automatic br_mask_t random_mask();
    br_mask_t mask;
    mask = '0;
    for (int b = 0; b < BR_MASK_W; b++) begin
      if (tag_live[b] && $urandom_range(0, 3) == 0) mask[b] = 1'b1;
    end
    return mask;
  endfunction

  function automatic ld_outcome_e random_outcome(int miss_pct, int replay_pct);
    int roll;
    roll = $urandom_range(0, 99);
    if (roll < miss_pct) return LD_MISS;
    if (roll < miss_pct + replay_pct) return LD_REPLAY;
    return LD_HIT;
  endfunction

  function automatic void create_op(int port, kind_e kind, bit errors_on, int miss_pct,
                                    int replay_pct, bit use_masks, bit shadows_on, int fix_pct);
    int  id;
    int  entry;
    op_t op;
    entry = free_entry(port);
    if (entry < 0 || num_ops >= MaxOps) return;
    id = num_ops++;
    op = ops[id];
    op.state = OP_WAIT;
    op.port = port;
    op.kind = kind;
    case (kind)
      KIND_LOAD: begin
        op.uop = uop_e'($urandom_range(UOP_LB, UOP_LWU));
        op.dest_tag = ($urandom_range(0, 9) == 0) ? '0 : preg_t'($urandom_range(1, NUM_PREGS - 1));
        // FP loads name a register of the FP file, register 0 included
        if ($urandom_range(0, 4) == 0) begin
          op.uop = $urandom_range(0, 1) ? UOP_FLW : UOP_FLD;
          op.dest_tag = fp_tag(preg_idx_t'($urandom_range(0, NUM_FP_PREGS - 1)));
        end
      end
      KIND_STORE: begin
        op.uop = uop_e'($urandom_range(UOP_SB, UOP_SD));
        op.dest_tag = '0;
      end
      default: begin
        op.uop = UOP_STD;
        op.dest_tag = '0;
      end
    endcase
    op.base_tag = alloc_base_tag();
    // Store data of an FP store reads the FP file
    if (kind == KIND_DATA && op.base_tag != '0 && tag_idx(op.base_tag) < NUM_FP_PREGS &&
        $urandom_range(0, 2) == 0) begin
      op.base_tag = fp_tag(tag_idx(op.base_tag));
    end
    op.rob_idx = rob_idx_t'(id);
    op.idx = ent_idx_t'(entry);
    op.base = (op.base_tag == '0) ? '0 : {$urandom(), $urandom()};
    op.imm = $urandom();
    op.err_on = errors_on;
    op.perr = errors_on && ($urandom_range(0, 32) == 0);
    op.fix = $urandom_range(0, 99) < fix_pct;
    op.base_fix = op.fix && ($urandom_range(0, 3) != 0);
    op.after_single = op.fix && ($urandom_range(0, 1) == 0);
    op.replayed = 1'b0;
    op.outcome = random_outcome(miss_pct, replay_pct);
    op.data = {$urandom(), $urandom()};
    op.mask = use_masks ? random_mask() : '0;
    op.shadow = '0;
    op.want_shadow = shadows_on && ($urandom_range(0, 3) == 0);
    op.ready_cycle = cycle + 1;
    op.create_cycle = cycle;
    op.thread = random_thread();
    op.live = 1'b0;
    op.data_sends = 0;
    op.has_slot = 1'b0;
    op.lsu_state = LSU_NONE;
    op.due_cycle = -1;
    op.urgent = 1'b0;
    op.kept = 1'b0;
    op.fresh_start = -1;
    op.fresh_end = -1;
    op.epoch_cycle = -1;
    op.return_ready = -1;
    op.return_wait = -1;
    op.wait_for = -1;
    op.done_cycle = -1;
    op.retry_hit = 1'b0;
    op.flip_base = 1'b0;
    ops[id] = op;
    entry_busy[port][entry] = 1'b1;
    pld_table[port][entry] = '{
        uop: op.uop,
        use_imm: kind != KIND_DATA,
        imm: op.imm,
        br_owner: 1'b0,
        br_tag: '0,
        fmt: FMT_S,
        rm: RM_RNE
    };
    perr_table[port][entry] = op.perr;
    waitq[port].push_back(id);
  endfunction

  // PER-CYCLE GLOBAL INPUTS
  task automatic drive_globals();
    string phase;
    bit random_phase;
    phase = phase_name();
    random_phase = phase == "random";

    // The flush request of the last cycle reaches the units through their registered copy.
    rob_all_flush = flush_copy_next;
    flush_req = '0;
    kill_now = '0;
    clear_now = '0;
    if (random_phase && !in_reset) begin
      if ($urandom_range(0, 49) == 0) flush_req = random_flush();
      if ($urandom_range(0, 7) == 0) begin
        int b;
        b = $urandom_range(0, BR_MASK_W - 1);
        if (tag_live[b]) begin
          if ($urandom_range(0, 1) == 0) kill_now[b] = 1'b1;
          else clear_now[b] = 1'b1;
        end
      end
    end
    if (phase == "notice" && cycle == case_flush_cycle) flush_req = case_flush;
    if (phase == "returned" && cycle == case_kill_cycle) kill_now |= case_kill;
    flush_hist[cycle%HistWindow] = flush_req;
    if (flush_req != '0) lsu_late_drop = $urandom_range(0, 1);
    rcv_all_kill_mask = kill_now;
    rcv_all_clear_mask = clear_now;

    // Errors of the other ports
    alu_single_now = 1'b0;
    tb_port_err = '0;
    if (random_phase && !in_reset) begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        if (p == PART_AGU0 || p == PART_AGU1 || p == PART_STD) continue;
        // More errors in the flush cycle of one thread, to meet both threads' epochs there
        if ($urandom_range(0, one_thread_flush() ? 2 : 29) == 0) begin
          int roll;
          roll = $urandom_range(0, 7);
          tb_port_err[p].valid = 1'b1;
          tb_port_err[p].kind = (roll < 2) ? ERR_ECC_DOUBLE : (roll == 2) ? ERR_PARITY :
              ERR_ECC_SINGLE;
          tb_port_err[p].part = part_idx_t'(p);
          tb_port_err[p].thread = random_thread();
          // A few registers only, so that repeats meet a queued or waiting scrub
          tb_port_err[p].tag = preg_t'($urandom_range(0, 6));
          if (tb_port_err[p].kind == ERR_ECC_SINGLE) begin
            tb_port_err[p].single_valid[0] = 1'b1;
            tb_port_err[p].single_tag[0] = tb_port_err[p].tag;
            // A corrected op names a new error without a replay
            tb_port_err[p].replay = $urandom_range(0, 3) != 0;
          end

          // A parity error logs no register but still names its flipped sources
          if (tb_port_err[p].kind == ERR_PARITY) begin
            tb_port_err[p].single_valid[0] = $urandom_range(0, 1);
            tb_port_err[p].single_tag[0] = tb_port_err[p].tag;
            tb_port_err[p].tag = '0;
          end
          // Ports with two sources may name the other source with a single-bit error
          if ((p < NUM_ALU || p == PART_MDU) && $urandom_range(0, 1) == 0) begin
            tb_port_err[p].single_valid[1] = 1'b1;
            tb_port_err[p].single_tag[1]   = preg_t'($urandom_range(0, 6));
          end
          // An error of an op whose thread alone is flushed cancels no epoch.
          if (p < NUM_ALU && tb_port_err[p].replay) begin
            if (one_thread_flush() && thread_flushed(rob_all_flush, tb_port_err[p].thread)) begin
              hit_cover("epoch_cancel_of_flushed_thread");
            end else begin
              alu_single_now = 1'b1;
              if (one_thread_flush()) hit_cover("epoch_cancel_beside_flush");
            end
          end
        end
      end
    end

    // Directed read-epoch cancel, from a corrected error on ALU0
    if (cycle == case_cancel_cycle && !in_reset) begin
      tb_port_err[0] = '0;
      tb_port_err[0].valid = 1'b1;
      tb_port_err[0].kind = ERR_ECC_SINGLE;
      tb_port_err[0].replay = 1'b1;
      tb_port_err[0].part = part_idx_t'(0);
      tb_port_err[0].thread = random_thread();
      tb_port_err[0].tag = preg_t'($urandom_range(1, 6));
      tb_port_err[0].single_valid[0] = 1'b1;
      tb_port_err[0].single_tag[0] = tb_port_err[0].tag;
      alu_single_now = 1'b1;
    end

    scrub_ready = (phase == "drain") ? 1'b1 : ($urandom_range(0, 2) == 0);

    // Drain: new errors on a register while it is queued, while its request waits at the
    // port, and in the cycle its request is taken. None of them queues it again.
    if (phase == "drain" && !in_reset) begin
      if (cycle >= DrainStart + 10 && cycle <= DrainStart + 13) begin
        tb_port_err[PART_MDU] = '0;
        tb_port_err[PART_MDU].valid = 1'b1;
        tb_port_err[PART_MDU].kind = ERR_ECC_SINGLE;
        tb_port_err[PART_MDU].replay = 1'b1;
        tb_port_err[PART_MDU].part = part_idx_t'(PART_MDU);
        tb_port_err[PART_MDU].tag = RequeueTag;
        tb_port_err[PART_MDU].single_valid[0] = 1'b1;
        tb_port_err[PART_MDU].single_tag[0] = RequeueTag;
        scrub_ready = cycle == DrainStart + 13;
        requeue_step = requeue_step + 1;
        if (cycle == DrainStart + 13) hit_cover("scrub_requeue_directed");
      end

      // Other and Mid are found together and served in that order, and Mid is held at the
      // port. High and then Low are found while Mid waits, so High must follow Mid.
      if (cycle >= OrderStart && cycle <= OrderStart + 5) begin
        tb_port_err[PART_MDU] = '0;
        tb_port_err[PART_MDU].valid = cycle == OrderStart || cycle == OrderStart + 3 ||
            cycle == OrderStart + 4;
        tb_port_err[PART_MDU].kind = ERR_ECC_SINGLE;
        tb_port_err[PART_MDU].replay = 1'b1;
        tb_port_err[PART_MDU].part = part_idx_t'(PART_MDU);
        tb_port_err[PART_MDU].tag = (cycle == OrderStart) ? OrderOther :
            (cycle == OrderStart + 3) ? OrderHigh : OrderLow;
        tb_port_err[PART_MDU].single_valid[0] = 1'b1;
        tb_port_err[PART_MDU].single_tag[0] = tb_port_err[PART_MDU].tag;
        tb_port_err[PART_MDU].single_valid[1] = cycle == OrderStart;
        tb_port_err[PART_MDU].single_tag[1] = OrderMid;
        scrub_ready = cycle == OrderStart + 2;
      end
    end
    prf_init_done = cycles_since_reset >= 12;

    for (int p = 0; p < 2; p++) begin
      int id;
      // LSU outcome three cycles after the request. The LSU drops outstanding loads from
      // the cycle after a flush request, so an outcome due then may or may not come.
      // Fields of an idle interface carry noise, which the port must ignore.
      lsu_rsp[p] = '{
          valid: 1'b0,
          outcome: ld_outcome_e'($urandom_range(0, 2)),
          data: {$urandom(), $urandom()},
          thread: thread_t'($urandom_range(0, 1))
      };
      id = rsp_op[p][cycle%4];
      if (id >= 0 && !(flush_between(
              ops[id].thread, cycle - 2, cycle - 1
          ) && $urandom_range(
              0, 1
          ) == 0)) begin
        lsu_rsp[p].valid = 1'b1;
        lsu_rsp[p].outcome = ops[id].outcome;
        lsu_rsp[p].data = ops[id].data;
        lsu_rsp[p].thread = ops[id].thread;
        if (one_thread_flush() && !op_flushed(id)) hit_cover("outcome_beside_flush");
        // The LSU owns a miss from here and may send its notice in the next cycle, A+4.
        if (ops[id].outcome == LD_MISS && ops[id].live && !flush_between(
                ops[id].thread, ops[id].req_cycle + 1, cycle
            )) begin
          ops[id].lsu_state = LSU_OWNED;
          ops[id].miss_cycle = cycle + 1;
          ops[id].notice_cycle = cycle + 1 +
              (($urandom_range(0, 1) == 0) ? 0 : $urandom_range(1, 6));
          lsu_owned[p].push_back(id);
        end
      end

      // Fill data two cycles after the notice, also when a flush came in between
      fill_data[p] = '{valid: 1'b0, data: {$urandom(), $urandom()}};
      id = fill_data_op[p][cycle%4];
      if (id >= 0 && ops[id].lsu_state == LSU_FILLING) begin
        fill_data[p].valid = 1'b1;
        fill_data[p].data  = ops[id].data;
        if (rob_all_flush) hit_cover("fill_data_after_flush");
      end

      // Oldest due fill notice, now and then held back a cycle so that notices queue. A
      // notice that was not taken is offered again unless its thread was flushed. Past a
      // notice of a thread being flushed, the LSU may offer the first due notice of the
      // other thread.
      fill_notice[p] = fill_notice_t'({$urandom(), $urandom()});
      fill_notice[p].valid = 1'b0;
      notice_id[p] = -1;
      if (hold_id[p] >= 0 && ops[hold_id[p]].lsu_state == LSU_OWNED) begin
        notice_id[p] = hold_id[p];
      end else if (lsu_owned[p].size() > 0 && ops[lsu_owned[p][0]].notice_cycle <= cycle &&
                   (phase == "notice" || $urandom_range(
              0, 3
          ) != 0)) begin
        notice_id[p] = lsu_owned[p][0];
        if (thread_flushed(
                flush_req | rob_all_flush, ops[notice_id[p]].thread
            ) && (phase == "notice" || $urandom_range(
                0, 3
            ) != 0)) begin
          foreach (lsu_owned[p][i]) begin
            id = lsu_owned[p][i];
            if (ops[id].notice_cycle <= cycle && !thread_flushed(
                    flush_req | rob_all_flush, ops[id].thread
                )) begin
              notice_id[p] = id;
              break;
            end
          end
        end
      end
      if (notice_id[p] >= 0) begin
        id = notice_id[p];
        fill_notice[p].valid = 1'b1;
        fill_notice[p].dest_tag = ops[id].dest_tag;
        fill_notice[p].rob_idx = ops[id].rob_idx;
        fill_notice[p].br_mask = ops[id].mask;
        fill_notice[p].thread = ops[id].thread;
      end

      // Write-slot model: a notice waits while a load is in A+1 on its port. Loads already
      // selected give the A+1 cycles ahead.
      m_fill_open[p] = load_a1[p][cycle%HistWindow] == '0;
      for (int k = 0; k < 3; k++) m_a1_busy[p][k] = load_a1[p][(cycle+k+1)%HistWindow] != '0;
      m_pending[p] = fill_notice[p].valid && !(prf_init_done && m_fill_open[p] &&
          !thread_flushed(flush_req | rob_all_flush, thread_of(fill_notice[p].thread)));

      // Kept charges and fresh loads of the partition, with a few more now and then in
      // random traffic. A kept charge outside the model comes with a fresh load there.
      if (random_phase && !in_reset) begin
        kept_extra[p] = ($urandom_range(0, 7) == 0) ? $urandom_range(1, 3) : 0;
        fresh_extra[p] = kept_extra[p] != 0 || $urandom_range(0, 15) == 0;
      end else if (phase != "notice") begin
        kept_extra[p] = 0;
        fresh_extra[p] = 1'b0;
      end else begin
        fresh_extra[p] = kept_extra[p] != 0;
      end
      begin
        int count;
        count = kept_extra[p];
        m_fresh[p] = fresh_extra[p];
        for (int i = 0; i < waitq[p].size(); i++) begin
          int id;
          id = waitq[p][i];
          if (kept_now(id)) count++;
          if (fresh_now(id)) m_fresh[p] = 1'b1;
          if (ops[id].kept && ops[id].fresh_end == cycle - 1) hit_cover("kept_dropped_at_window_end");
        end
        kept_count[p] = ent_count_t'(count);
        fresh_vec[p] = m_fresh[p];
        if (kept_extra[p] != 0 && count > kept_extra[p]) hit_cover("kept_count_mixed");
      end
    end
  endtask

  // RETURNED LOADS
  // A load that a read-epoch cancel returns is fresh in the five cycles after the cancel,
  // and a charged one keeps its charge for as long.
  function automatic bit fresh_now(int id);
    return ops[id].fresh_start <= cycle && cycle <= ops[id].fresh_end;
  endfunction

  function automatic bit kept_now(int id);
    return ops[id].kept && fresh_now(id);
  endfunction

  function automatic void mark_returned(int id, bit charged);
    ops[id].urgent = 1'b1;
    ops[id].kept = kept_now(id) || charged;
    ops[id].fresh_start = cycle + 1;
    ops[id].fresh_end = cycle + 5;
  endfunction

  // Model budget of this cycle, before the clamp at zero
  function automatic int model_budget();
    int budget;
    budget = NUM_LD_TRACK - reserve_last - kept_last;
    for (int t = 0; t < NUM_THREADS; t++) begin
      budget = budget - charge_hist[t][0] - charge_hist[t][1] - charge_hist[t][2];
    end
    return budget;
  endfunction

  // Port with the budget threshold of one: the only partition with a fresh load, or else
  // the alternating one
  function automatic int low_port();
    if (m_fresh[0] && !m_fresh[1]) return 0;
    if (m_fresh[1] && !m_fresh[0]) return 1;
    return m_swap ? 1 : 0;
  endfunction

  function automatic int threshold(int p);
    return (p == low_port()) ? 1 : 2;
  endfunction

  // SELECT, AS THE PARTITION DOES
  // An op inherits load bits only from loads of its own thread.
  function automatic shadow_t pick_shadow(thread_t thread);
    shadow_t bits;
    bits = '0;
    for (int s = 0; s < NUM_LD_TRACK; s++) begin
      if (slot_owner[s] != thread) continue;
      if ((slot_hold_until[s] == cycle + 2 || slot_hold_until[s] == cycle + 1) && $urandom_range(
              0, 1
          ) == 0) begin
        bits[s] = 1'b1;
      end
    end
    if (epoch_hist.size() >= 2 && $urandom_range(0, 1) == 0) begin
      bits[SHADOW_W-1:EPOCH_LSB] |= epoch_hist[epoch_hist.size()-1-$urandom_range(0, 1)];
    end
    return bits;
  endfunction

  // A producer occupies its write port in its last execute cycle, in R1 and in R2. Only the
  // FP port's write port carries an FP register among the testbench's producers.
  function automatic bit reserve_producer(int first_port, int exec_cycle, preg_t tag, xdata_t data);
    for (int k = 0; k < NumProducers; k++) begin
      int w;
      int slot;
      w = tag_is_fp(tag) ? NumProducers - 1 : (first_port + k) % NumProducers;
      slot = exec_cycle % ProducerWindow;
      if (!(producers[w][slot].valid && producers[w][slot].exec_cycle == exec_cycle)) begin
        producers[w][slot] = '{valid: 1'b1, exec_cycle: exec_cycle, tag: tag, data: data};
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Operand source and register-file state of one attempt. A result in R1 during the read
  // cycle was in its last execute cycle during RR, and one in R2 a cycle earlier.
  function automatic void start_attempt(int id);
    int roll;
    ops[id].ecc = ECC_NONE;
    if (ops[id].flip_base) begin
      ops[id].src = SRC_RF;
      ops[id].ecc = ECC_SINGLE;
      ops[id].flip_base = 1'b0;
      ops[id].after_single = 1'b0;
      return;
    end
    if (ops[id].base_tag == '0) begin
      ops[id].src = SRC_ZERO;
    end else begin
      roll = $urandom_range(0, 99);
      if (ops[id].after_single) ops[id].src = (roll < 80) ? SRC_RF : (roll < 90) ? SRC_R1 : SRC_R2;
      else ops[id].src = (roll < 50) ? SRC_RF : (roll < 75) ? SRC_R1 : SRC_R2;
      if (ops[id].src == SRC_R1 && !reserve_producer(
              ops[id].port, cycle + 1, ops[id].base_tag, ops[id].base
          )) begin
        ops[id].src = SRC_RF;
      end
      if (ops[id].src == SRC_R2 && !reserve_producer(
              ops[id].port, cycle, ops[id].base_tag, ops[id].base
          )) begin
        ops[id].src = SRC_RF;
      end
      if (ops[id].src == SRC_RF) begin
        roll = $urandom_range(0, 99);
        if (ops[id].after_single) begin
          // The scrub of the register may not have landed yet
          if (roll < 45) ops[id].ecc = ECC_SINGLE;
          else if (roll < 55) ops[id].ecc = ECC_DOUBLE;
        end else if (ops[id].err_on && ops[id].shadow != '0) begin
          // More flips under a shadow, so that squashed records meet them
          if (roll < 30) ops[id].ecc = ECC_SINGLE;
          else if (roll < 34) ops[id].ecc = ECC_DOUBLE;
        end else if (ops[id].err_on) begin
          if (roll < 6) ops[id].ecc = ECC_SINGLE;
          else if (roll < 8) ops[id].ecc = ECC_DOUBLE;
        end
      end
    end
    ops[id].after_single = 1'b0;
  endfunction

  // Port conditions as the partition reads them. A corrected load passes the budget in the
  // cycle after its replay in A+1, whose budget holds the slot for it.
  function automatic bit select_eligible(int p, int id, bit fix_only);
    bit is_load;
    is_load = ops[id].kind == KIND_LOAD;
    if (ops[id].ready_cycle > cycle) return 1'b0;
    if (ops[id].wait_for >= 0 && !(ops[ops[id].wait_for].state == OP_DONE &&
                                   ops[ops[id].wait_for].done_cycle < cycle)) begin
      return 1'b0;
    end
    // The partition grants no entry of a thread flushed in this cycle.
    if (op_flushed(id)) return 1'b0;
    // The partition may grant an entry killed in this cycle, and the port drops it in RR.
    if (br_killed(ops[id].mask, kill_now) && $urandom_range(0, 1) == 0) return 1'b0;
    // The cycle after a corrected grant takes only another corrected op
    if (fix_only && !ops[id].fix) return 1'b0;
    if (!is_load) return port_open[p].any_open;
    if (ops[id].fix) begin
      return (ops[id].due_cycle == cycle || kept_now(id) || port_open[p].load_budget_open) &&
          port_open[p].load_fix_pass;
    end
    if (ops[id].urgent) begin
      return (kept_now(id) || port_open[p].load_budget_open) && port_open[p].load_urgent_pass;
    end
    return port_open[p].load_open;
  endfunction

  // Loads ready now that the budget or a pending notice holds back
  function automatic void note_held_loads(int p, bit fix_only);
    for (int i = 0; i < waitq[p].size(); i++) begin
      int id;
      id = waitq[p][i];
      if (ops[id].kind != KIND_LOAD || ops[id].ready_cycle > cycle || op_flushed(id)) continue;
      if (ops[id].wait_for >= 0 && ops[ops[id].wait_for].state != OP_DONE) continue;
      if (fix_only && !ops[id].fix) continue;
      if (!ops[id].fix && ops[id].urgent && !fresh_now(id) && !port_open[p].load_budget_open) begin
        hit_cover("returned_needs_budget_after_window");
      end
      if (!m_pending[p]) continue;
      if (ops[id].fix && !port_open[p].load_fix_pass) begin
        hit_cover($sformatf("fix_hold_age%0d%s", m_notice_age[p],
                            m_a1_busy[p] == 3'b111 ? "_all_taken" : ""));
      end else if (!ops[id].fix && ops[id].urgent && !port_open[p].load_urgent_pass) begin
        hit_cover($sformatf("urgent_hold_age%0d%s", m_notice_age[p],
                            m_a1_busy[p][1:0] == 2'b11 ? "_both_taken" : ""));
      end
    end
  endfunction

  task automatic select_ops();
    for (int p = 0; p < NumPorts; p++) begin
      int pick;
      bit fix_only;
      fix_only = last_grant_fix[p];
      last_grant_fix[p] = 1'b0;
      prt_sel[p] = sel_t'({$urandom(), $urandom(), $urandom(), $urandom()});
      prt_sel[p].valid = 1'b0;
      pick = -1;
      if (in_reset) continue;
      if (p < 2) note_held_loads(p, fix_only);
      // Urgent entries (fix bits, or a read-epoch cancel since the last grant) go first.
      for (int pass = 0; pass < 2; pass++) begin
        for (int i = 0; i < waitq[p].size(); i++) begin
          int id;
          id = waitq[p][i];
          if (pass == 0 && !ops[id].fix && !ops[id].urgent) continue;
          if (!select_eligible(p, id, fix_only)) continue;
          pick = i;
          break;
        end
        if (pick >= 0) break;
      end
      if (pick >= 0) begin
        int id;
        bit is_load;
        int i;
        i = pick;
        id = waitq[p][i];
        is_load = ops[id].kind == KIND_LOAD;
        if (is_load && m_pending[p]) begin
          if (ops[id].fix) begin
            hit_cover($sformatf("fix_pass_age%0d%s", m_notice_age[p],
                                m_a1_busy[p] == 3'b111 ? "_all_taken" : ""));
          end else begin
            hit_cover($sformatf("urgent_pass_age%0d%s", m_notice_age[p],
                                m_a1_busy[p][1:0] == 2'b11 ? "_both_taken" : ""));
          end
        end
        if (is_load && !ops[id].fix && !ops[id].urgent && m_fresh[p]) begin
          hit_cover("plain_load_beside_fresh");
        end
        if (is_load && kept_now(id)) begin
          hit_cover("kept_load_granted");
          if (!port_open[p].load_budget_open) hit_cover("kept_load_past_budget");
        end
        // A fresh load granted on the threshold of one where alternation gives it two
        if (is_load && fresh_now(id) && !kept_now(id) && model_budget() == 1 &&
            (m_swap ? 1 : 0) != p) begin
          hit_cover("returned_granted_on_low_threshold");
        end
        if (is_load && !port_open[p].load_open) begin
          if (ops[id].fix && m_pending[p]) hit_cover("fix_load_past_notice");
          if (!ops[id].fix && m_pending[p]) hit_cover("urgent_load_past_notice");
          if (ops[id].due_cycle == cycle && !port_open[p].load_budget_open) begin
            hit_cover("due_load_past_budget");
          end
        end
        if (br_killed(ops[id].mask, kill_now)) begin
          hit_cover($sformatf("%s%s_granted_killed", path_prefix(id), op_kind(id)));
        end
        ops[id].shadow = ops[id].want_shadow ? pick_shadow(ops[id].thread) : '0;
        ops[id].want_shadow = 1'b0;
        if (ops[id].epoch_cycle >= 0) begin
          int back;
          back = cycle - 1 - ops[id].epoch_cycle;
          if (back < 0 || back >= epoch_hist.size()) begin
            fail($sformatf("op %0d selected where the epoch of cycle %0d is unknown", id,
                           ops[id].epoch_cycle));
          end else begin
            ops[id].shadow[SHADOW_W-1:EPOCH_LSB] = epoch_hist[epoch_hist.size()-1-back];
          end
          ops[id].epoch_cycle = -1;
        end
        if (ops[id].shadow != '0) hit_cover($sformatf("%sshadowed_select", path_prefix(id)));
        if (ops[id].fix && ops[id].replayed) hit_cover("fix_reissue_after_forward");
        if (fix_only) hit_cover("fix_back_to_back");
        ops[id].state = OP_PIPE;
        ops[id].sel_cycle = cycle;
        ops[id].urgent = 1'b0;
        ops[id].kept = 1'b0;
        ops[id].fresh_start = -1;
        ops[id].fresh_end = -1;
        ops[id].live = 1'b1;
        ops[id].sent = 1'b0;
        ops[id].has_slot = 1'b0;
        start_attempt(id);
        waitq[p].delete(i);
        active.push_back(id);
        prt_sel[p] = '0;
        prt_sel[p].valid = 1'b1;
        prt_sel[p].idx = ops[id].idx;
        prt_sel[p].src1_tag = ops[id].base_tag;
        prt_sel[p].src2_tag = '0;
        prt_sel[p].dest_tag = ops[id].dest_tag;
        prt_sel[p].rob_idx = ops[id].rob_idx;
        prt_sel[p].part = ops[id].kind == KIND_DATA;
        prt_sel[p].br_mask = ops[id].mask;
        prt_sel[p].shadow = ops[id].shadow;
        prt_sel[p].kind = '{is_load: is_load, is_mul: 1'b0, is_div: 1'b0, is_pc: 1'b0};
        prt_sel[p].fix = ops[id].fix;
        prt_sel[p].src_fix = {1'b0, ops[id].fix && ops[id].base_fix};
        ops[id].scrubbed_once = $urandom_range(0, 3) == 0;
        prt_sel[p].src_scrubbed_once = {2'b00, ops[id].scrubbed_once};
        prt_sel[p].thread = ops[id].thread;
        last_grant_fix[p] = ops[id].fix;
        if (is_load) begin
          int a1;
          int t;
          t = int'(thread_of(ops[id].thread));
          a1 = cycle + (ops[id].fix ? 4 : 3);
          load_a1[p][a1%HistWindow][t] = 1'b1;
          if (ops[id].fix) begin
            load_a1_fix[p][a1%HistWindow][t] = 1'b1;
            fix_loads_now[t]++;
            if (phase_name() == "fixstream" && p == 1) hit_cover("fixstream_fix_load");
          end else begin
            plain_loads_now[t]++;
          end
        end
        if (phase_name() == "starve0" && p == 1 && ops[id].create_cycle > PhaseStreamEnd + 8 ||
            phase_name() == "starve1" && p == 0 && ops[id].create_cycle > PhaseStarve0End + 8) begin
          int waited;
          waited = cycle - ops[id].create_cycle;
          if (waited > max_starve_wait[p]) max_starve_wait[p] = waited;
        end
      end
    end
  endtask

  // OPERANDS
  // Testbench results on the bypass write ports, with noise results on free cycles
  task automatic drive_producers();
    for (int w = 0; w < NumProducers; w++) begin
      int slot;
      slot = cycle % ProducerWindow;
      if (!(producers[w][slot].valid && producers[w][slot].exec_cycle == cycle) && $urandom_range(
              0, 2
          ) == 0) begin
        producers[w][slot] = '{
            valid: 1'b1,
            exec_cycle: cycle,
            tag: preg_t'($urandom_range(NoiseTagBase, NUM_PREGS - 1)),
            data: {$urandom(), $urandom()}
        };
        if (w == NumProducers - 1 && $urandom_range(0, 1) == 0) begin
          producers[w][slot].tag = fp_tag(tag_idx(producers[w][slot].tag));
        end
      end
      prod_ex[w] = '{valid: 1'b0, tag: preg_t'($urandom())};
      prod_r1[w] = '{valid: 1'b0, tag: preg_t'($urandom()), data: {$urandom(), $urandom()}};
      prod_r2[w] = '{valid: 1'b0, tag: preg_t'($urandom()), data: {$urandom(), $urandom()}};
      for (int stage = 0; stage < 3; stage++) begin
        producer_t prod;
        prod = producers[w][(cycle-stage)%ProducerWindow];
        if (!prod.valid || prod.exec_cycle != cycle - stage) continue;
        case (stage)
          0: prod_ex[w] = '{valid: 1'b1, tag: prod.tag};
          1: prod_r1[w] = '{valid: 1'b1, tag: prod.tag, data: prod.data};
          default: prod_r2[w] = '{valid: 1'b1, tag: prod.tag, data: prod.data};
        endcase
      end
    end
  endtask

  // A register-file word with the flips of its attempt, and the word after correction
  function automatic void drive_rf_read(int p, ecc_e ecc, xdata_t base);
    int bit_a;
    int bit_b;
    bit_a = $urandom_range(0, XLEN - 1);
    bit_b = (bit_a + $urandom_range(1, XLEN - 1)) % XLEN;
    prf_ecc[p] = '{single_bit: ecc == ECC_SINGLE, double_bit: ecc == ECC_DOUBLE};
    prf_raw[p] = base;
    if (ecc != ECC_NONE) prf_raw[p][bit_a] = !prf_raw[p][bit_a];
    if (ecc == ECC_DOUBLE) prf_raw[p][bit_b] = !prf_raw[p][bit_b];
    if (ecc != ECC_DOUBLE) prf_fixed[p] = base;
  endfunction

  // Register-file read results, one cycle after RR: EX of a plain op, RC of a corrected one.
  // An attempt squashed in RR still gets the flags of its read, which the port must ignore.
  // SCRUB NOTICES
  // A scrub write of a register in the revert cycle or the one before means the op read the
  // flip that the scrub corrected, so it reverts without its fix bit, unless its grant marked
  // the notice as spent. Notices name registers of active ops often, and other ones at times.
  function automatic bit notice_names(preg_t tag);
    scrub_notice_pair_t notice;
    notice = tag_is_fp(tag) ? fp_notice : int_notice;
    return (notice[0].valid && notice[0].tag == tag) || (notice[1].valid && notice[1].tag == tag);
  endfunction

  function automatic logic [MAX_SRC-1:0] revert_fix(int id);
    if (!ops[id].scrubbed_once && notice_names(ops[id].base_tag)) begin
      hit_cover("revert_drops_fix_after_scrub");
      return '0;
    end
    if (ops[id].scrubbed_once && notice_names(ops[id].base_tag)) hit_cover("revert_keeps_spent_fix");
    return MAX_SRC'(1);
  endfunction

  task automatic drive_notices();
    scrub_notice_t next;
    int_notice[1] = int_notice[0];
    fp_notice[1] = fp_notice[0];
    int_notice[0] = '0;
    fp_notice[0] = '0;
    next = '0;
    if (active.size() > 0 && $urandom_range(0, 2) == 0) begin
      int id;
      id = active[$urandom_range(0, active.size() - 1)];
      if (ops[id].base_tag != '0) next = '{valid: 1'b1, tag: ops[id].base_tag};
    end else if ($urandom_range(0, 5) == 0) begin
      next = '{valid: 1'b1, tag: preg_t'($urandom_range(1, NUM_PREGS - 1))};
      if ($urandom_range(0, 1) == 0) next.tag = fp_tag(tag_idx(next.tag));
    end
    if (next.valid && tag_is_fp(next.tag)) fp_notice[0] = next;
    else int_notice[0] = next;
  endtask

  task automatic drive_operands();
    drive_producers();
    for (int p = 0; p < NumPorts; p++) begin
      int id;
      pld_read_now[p] = 1'b0;
      pld_noise[p] = payload_t'({$urandom(), $urandom(), $urandom()});
      perr_noise[p] = $urandom_range(0, 1);
      foreach (active[i]) begin
        if (ops[active[i]].port == p && ops[active[i]].state == OP_PIPE && ops[active[i]].live &&
            ops[active[i]].sel_cycle == cycle - 1) begin
          pld_read_now[p] = 1'b1;
        end
      end
      id = -1;
      foreach (active[i]) begin
        if (ops[active[i]].port == p && ops[active[i]].state == OP_PIPE && ops[active[i]].live &&
            ops[active[i]].sel_cycle == cycle - 2) begin
          id = active[i];
        end
      end
      prf_syndrome[p] = ecc_t'($urandom());
      prf_raw[p] = {$urandom(), $urandom()};
      prf_fixed[p] = {$urandom(), $urandom()};
      prf_ecc[p] = ecc_flag_t'($urandom_range(0, 3));
      if (id >= 0) begin
        ops[id].syndrome = prf_syndrome[p];
        if (ops[id].src == SRC_RF) drive_rf_read(p, ops[id].ecc, ops[id].base);
      end else if (squashed_read[p].valid && squashed_read[p].src == SRC_RF) begin
        drive_rf_read(p, squashed_read[p].ecc, squashed_read[p].base);
      end

      // A store-data source of the FP file is read there, and the integer file's
      // outputs carry noise, and the other way round.
      if (p == PortStd) begin
        bit fp_read;
        fp_read = (id >= 0) ? tag_is_fp(ops[id].base_tag) :
            (squashed_read[p].valid && squashed_read[p].fp);
        fprf_syndrome = ecc_t'($urandom());
        fprf_raw = {$urandom(), $urandom()};
        fprf_fixed = {$urandom(), $urandom()};
        fprf_ecc = ecc_flag_t'($urandom_range(0, 3));
        if (fp_read) begin
          fprf_syndrome = prf_syndrome[p];
          fprf_raw = prf_raw[p];
          fprf_fixed = prf_fixed[p];
          fprf_ecc = prf_ecc[p];
          prf_syndrome[p] = ecc_t'($urandom());
          prf_raw[p] = {$urandom(), $urandom()};
          prf_fixed[p] = {$urandom(), $urandom()};
          prf_ecc[p] = ecc_flag_t'($urandom_range(0, 3));
          if (id >= 0) hit_cover("std_fp_source");
        end
      end
      squashed_read[p].valid = 1'b0;
    end
  endtask

  // MODEL CANCEL AND CONFIRM
  task automatic model_vectors();
    epoch_t due;
    m_cancel  = m_slot_cancel_next;
    m_confirm = m_slot_confirm_next;
    if (epoch_hist.size() >= 3) begin
      due = epoch_hist[epoch_hist.size()-3];
      if (alu_single_now) m_cancel[SHADOW_W-1:EPOCH_LSB] = due;
      else m_confirm[SHADOW_W-1:EPOCH_LSB] = due;
    end
  endtask

  // EXPECTED OUTPUTS, CHECK, AND STATE UPDATE
  function automatic void requeue(int id, int delay);
    ops[id].state = OP_WAIT;
    ops[id].live = 1'b0;
    ops[id].ready_cycle = cycle + 1 + delay;
    waitq[ops[id].port].push_back(id);
  endfunction

  // A missed load gave its entry and its operand register back at the miss.
  function automatic void retire(int id, op_state_e final_state);
    if (ops[id].state != OP_LSU) begin
      entry_busy[ops[id].port][ops[id].idx] = 1'b0;
      free_base_tag(id);
    end
    ops[id].state = final_state;
    ops[id].live  = 1'b0;
    ops[id].done_cycle = cycle;
  endfunction

  function automatic void check_struct(string name, int port, logic [511:0] got,
                                       logic [511:0] want);
    if (got !== want) begin
      fail($sformatf("port %0d %s: got %h want %h", port, name, got, want));
    end
  endfunction

  function automatic err_event_t error_event(int id, err_kind_e kind, bit std_port);
    err_event_t event_exp;
    event_exp = '0;
    event_exp.valid = 1'b1;
    event_exp.kind = kind;
    event_exp.part = part_idx_t'(std_port ? PART_STD : PART_AGU0 + ops[id].port);
    event_exp.idx = ops[id].idx;
    event_exp.tag = (kind == ERR_PARITY) ? '0 : ops[id].base_tag;
    event_exp.syndrome = (kind == ERR_PARITY) ? '0 : ops[id].syndrome;
    event_exp.rob_idx = ops[id].rob_idx;
    event_exp.replay = agu_replay(id);
    event_exp.single_valid[0] = agu_single_named(id);
    event_exp.single_tag[0] = ops[id].base_tag;
    event_exp.single_syndrome[0] = ops[id].syndrome;
    event_exp.thread = ops[id].thread;
    return event_exp;
  endfunction

  // Register and syndrome of a source are compared only where the source is named.
  function automatic err_event_t named_only(err_event_t event_in);
    err_event_t event_out;
    event_out = event_in.valid ? event_in : '0;
    for (int s = 0; s < 2; s++) begin
      if (!event_out.single_valid[s]) begin
        event_out.single_tag[s] = '0;
        event_out.single_syndrome[s] = '0;
      end
    end
    return event_out;
  endfunction

  function automatic string stage_name(int id, int age);
    if (age == 0) return "sc";
    if (age == 1) return "rr";
    if (ops[id].fix && age == 2) return "rc";
    if (age == ex_age(id)) return "ex";
    return $sformatf("age%0d", age);
  endfunction

  // SCRUB ORDER
  // Place of a register in the rotation, which starts just above the last register requested
  function automatic int rotation_rank(int tag);
    return (tag - scrub_last - 1 + 2 * NUM_PREGS) % NUM_PREGS;
  endfunction

  // A register found in cycle t enters the queue in t+1, and the pick loads it into the
  // request register for t+2 when the port is free. A shorter start may serve a register
  // found later, so only registers found by t-2 bind the order and the idle check.
  function automatic void scrub_order_step();
    int tag;
    int due;
    bit loaded;

    tag = int'(scrub_req.tag);
    loaded = scrub_req.valid === 1'b1 && !scrub_held;

    // Held request
    if (scrub_held && (scrub_req.valid !== 1'b1 || tag != scrub_held_tag)) begin
      fail($sformatf(
           "scrub request of register %0d changed to valid %b register %0d before it was taken",
           scrub_held_tag,
           scrub_req.valid,
           tag
           ));
    end

    // First register due in the rotation
    due = -1;
    foreach (scrub_pending[r]) begin
      if (scrub_pending[r] > cycle - 2) continue;
      if (due < 0 || rotation_rank(r) < rotation_rank(due)) due = r;
    end
    if (scrub_req.valid !== 1'b1 && due >= 0) begin
      fail($sformatf(
           "scrub request valid %b, expected 1 for register %0d found in cycle %0d",
           scrub_req.valid,
           due,
           scrub_pending[due]
           ));
    end

    // New request
    if (loaded) begin
      if (!scrub_pending.exists(tag) && !found_now.exists(tag)) begin
        fail($sformatf("scrub request of register %0d, which is not queued", tag));
      end else if (due >= 0 && rotation_rank(due) < rotation_rank(tag)) begin
        fail($sformatf("scrub of register %0d, expected %0d", tag, due));
      end
      if (tag > scrub_last && scrub_last >= 0 && tag / ScrubGroup == scrub_last / ScrubGroup) begin
        for (int r = (scrub_last / ScrubGroup) * ScrubGroup; r < scrub_last; r++) begin
          if (scrub_pending.exists(r)) begin
            hit_cover("scrub_order_past_lower");
            break;
          end
        end
      end
      if (cycle >= OrderStart && cycle <= OrderStart + 20) order_sends.push_back(tag);
      scrub_pending.delete(tag);
      scrub_last = tag;
    end
    if (scrub_req.valid === 1'b1 && scrub_held) hit_cover("scrub_request_held");
    if (rob_all_flush && (scrub_pending.num() != 0 || scrub_req.valid === 1'b1)) begin
      hit_cover("scrub_queue_in_flush");
    end

    // A register found while its own request is at the port is not queued again.
    foreach (found_now[r]) begin
      if (scrub_req.valid === 1'b1 && tag == r) begin
        if (!scrub_ready) hit_cover("scrub_found_while_requested");
        continue;
      end
      if (!scrub_pending.exists(r)) scrub_pending[r] = cycle;
    end

    scrub_held = scrub_req.valid === 1'b1 && !scrub_ready;
    scrub_held_tag = tag;
  endfunction

  task automatic check_and_update();
    expect_t     exp               [           2];
    std_expect_t sexp;
    bus_t        bus_next          [           2];
    bit          keep_r2           [           2];
    bit          slot_taken        [NUM_LD_TRACK];
    shadow_t     slot_cancel_next;
    shadow_t     slot_confirm_next;
    int          still_active      [           $];

    for (int p = 0; p < 2; p++) begin
      exp[p] = '{default: '0};
      exp[p].fill_ready = prf_init_done && m_fill_open[p] &&
          !thread_flushed(flush_req | rob_all_flush, thread_of(fill_notice[p].thread));
      bus_next[p] = '0;
      keep_r2[p] = 1'b0;
    end
    sexp = '{default: '0};
    slot_cancel_next = '0;
    slot_confirm_next = '0;

    // Cancel and confirm vectors
    // Epoch bits due in the first three cycles after reset belong to no select and go unchecked.
    begin
      shadow_t compared;
      compared = '1;
      if (epoch_hist.size() < 3) compared[SHADOW_W-1:EPOCH_LSB] = '0;
      if ((rpl_all_cancel & compared) !== m_cancel) begin
        fail($sformatf("cancel %h want %h", rpl_all_cancel, m_cancel));
      end
      if ((rpl_all_confirm & compared) !== m_confirm) begin
        fail($sformatf("confirm %h want %h", rpl_all_confirm, m_confirm));
      end
    end

    // Budget
    // A corrected load is charged in its select cycle and in the next one.
    // The port of the only partition with a fresh load needs one, the other port two.
    begin
      int budget;
      budget = model_budget();
      if (reserve_last != 0) hit_cover("budget_reserved");
      for (int p = 0; p < 2; p++) begin
        if (budget + kept_last >= threshold(p) && budget < threshold(p)) begin
          hit_cover("budget_closed_by_kept");
        end
      end
      if (budget < 0) begin
        hit_cover("budget_below_zero");
        budget = 0;
      end
      if (budget == 1 && m_fresh[0] != m_fresh[1] && low_port() != (m_swap ? 1 : 0)) begin
        hit_cover($sformatf("fresh_port%0d_decides", low_port()));
      end
      if (budget == 1 && m_fresh[0] && m_fresh[1]) hit_cover("fresh_both_alternates");
      for (int p = 0; p < 2; p++) begin
        if (rpl_agu_load_open[p] !== (budget >= threshold(p))) begin
          fail($sformatf(
               "load_open[%0d] %b, budget %0d threshold %0d, fresh %b%b",
               p,
               rpl_agu_load_open[p],
               budget,
               threshold(p),
               m_fresh[1],
               m_fresh[0]
               ));
        end
        if (port_open[p].load_open !== (rpl_agu_load_open[p] &&
                                        !(fill_notice[p].valid && !exp[p].fill_ready))) begin
          fail($sformatf("port %0d load_open with notice", p));
        end
        if (port_open[p].load_budget_open !== (budget >= threshold(p))) begin
          fail($sformatf("port %0d load_budget_open %b", p, port_open[p].load_budget_open));
        end
      end
      if (budget == 0) hit_cover("budget_empty");
    end

    // Write-slot table and the pass conditions of a pending notice
    for (int p = 0; p < 2; p++) begin
      bit fix_pass;
      bit urgent_pass;
      if (wbs_fill_open[p] !== m_fill_open[p]) begin
        fail($sformatf("port %0d fill open %b want %b", p, wbs_fill_open[p], m_fill_open[p]));
      end
      if (wbs_a1_busy[p] !== m_a1_busy[p]) begin
        fail($sformatf("port %0d A+1 look-ahead %b want %b", p, wbs_a1_busy[p], m_a1_busy[p]));
      end
      fix_pass = !m_pending[p] || m_notice_age[p] != 0 || m_a1_busy[p] != 3'b111;
      urgent_pass = !m_pending[p] || m_notice_age[p] != 1 || m_a1_busy[p][1:0] != 2'b11;
      if (port_open[p].load_fix_pass !== fix_pass) begin
        fail($sformatf("port %0d load_fix_pass %b want %b", p, port_open[p].load_fix_pass, fix_pass));
      end
      if (port_open[p].load_urgent_pass !== urgent_pass) begin
        fail($sformatf(
             "port %0d load_urgent_pass %b want %b", p, port_open[p].load_urgent_pass, urgent_pass
             ));
      end
      if (m_pending[p] && fix_pass) hit_cover("fix_pass_with_notice");
      if (m_pending[p] && !fix_pass) hit_cover("fix_pass_closed");
      if (m_pending[p] && urgent_pass) hit_cover("urgent_pass_with_notice");
      if (m_pending[p] && fix_pass && !urgent_pass) hit_cover("urgent_pass_closed_fix_open");
      if (m_pending[p] && notice_withdrawn_last[p] && !thread_flushed(
              flush_req | rob_all_flush, thread_of(fill_notice[p].thread)
          )) begin
        hit_cover($sformatf("notice_after_withdrawal%s",
                            m_a1_busy[p][1:0] == 2'b11 ? "_both_taken" : ""));
      end
    end

    // Loads and stores in the pipeline, port 0 first for slot order
    for (int p = 0; p < 2; p++) begin
      foreach (active[i]) begin
        int id;
        int age;
        int ex;
        bit killed;
        bit squashed;
        err_kind_e err;
        id = active[i];
        if (ops[id].port != p || ops[id].state != OP_PIPE) continue;
        age = cycle - ops[id].sel_cycle;
        ex = ex_age(id);
        killed = br_killed(ops[id].mask, kill_now);
        squashed = shadow_hit(ops[id].shadow, m_cancel);
        err = agu_error(id);

        if (ops[id].live) begin
          if (age == 1) begin
            exp[p].rd_req  = '{valid: 1'b1, tag: ops[id].base_tag};
            exp[p].pld_idx = ops[id].idx;
          end
          if (age == ex && !killed && !squashed && !op_flushed(id)) begin
            if (shadow_confirmed(ops[id].shadow, m_confirm) != '0) begin
              fail($sformatf("op %0d keeps shadow %h past EX", id, ops[id].shadow));
            end
            if (!is_mcheck(err) && !agu_replay(id)) begin
              exp[p].req = '{
                  valid: 1'b1,
                  is_load: ops[id].kind == KIND_LOAD,
                  rob_idx: ops[id].rob_idx,
                  dest_tag: ops[id].dest_tag,
                  br_mask: br_cleared(ops[id].mask, clear_now),
                  size: expected_size(ops[id].uop),
                  is_unsigned: expected_unsigned(ops[id].uop),
                  fp_single: ops[id].uop == UOP_FLW,
                  addr: address_of(id),
                  thread: ops[id].thread
              };
              ops[id].sent = 1'b1;
              if (ops[id].uop == UOP_FLW) hit_cover("load_fp_single");
              if (ops[id].uop == UOP_FLD) hit_cover("load_fp_double");
              hit_cover($sformatf("%ssrc_%s_%s", path_prefix(id), src_name(ops[id].src), op_kind(id)
                        ));
              if (ops[id].fix && ops[id].src == SRC_RF && ops[id].ecc == ECC_SINGLE) begin
                if (ops[id].base_fix) hit_cover($sformatf("fix_single_ignored_%s", op_kind(id)));
                else hit_cover($sformatf("fix_single_named_%s", op_kind(id)));
              end
            end
          end

          // A+1: the error event and the slot do not take the kill of this cycle.
          if (age == ex + 1) begin
            bit removed;
            removed = killed || op_flushed(id);
            if (err != ERR_NONE) begin
              exp[p].err = error_event(id, err, 1'b0);
              if (removed) hit_cover("error_event_when_removed");
              if (err == ERR_PARITY && agu_single_named(id)) hit_cover("parity_names_single");
            end
            if (ops[id].fix && err == ERR_ECC_DOUBLE)
              hit_cover($sformatf("fix_double_%s", op_kind(id)));
            if (ops[id].fix && err == ERR_PARITY)
              hit_cover($sformatf("fix_parity_%s", op_kind(id)));
            if (agu_replay(id)) begin
              if (!removed) exp[p].rev1 = '{valid: 1'b1, idx: ops[id].idx, fix: revert_fix(id)};
              if (ops[id].kind == KIND_LOAD && !op_flushed(id)) begin
                exp[p].reserve = 1'b1;
                reserve_now++;
                if (killed) hit_cover("reserve_when_killed");
              end
            end else if (ops[id].kind == KIND_STORE) begin
              if (!removed) begin
                exp[p].sta_cmp = '{
                    valid: 1'b1,
                    rob_idx: ops[id].rob_idx,
                    part: 1'b0,
                    mcheck: is_mcheck(err),
                    dest_tag: '0,
                    data: is_mcheck(err) ? '0 : address_of(id),
                    fflags: '0,
                    thread: ops[id].thread
                };
                exp[p].rel1 = '{valid: 1'b1, idx: ops[id].idx};
                if (ops[id].fix && !is_mcheck(err)) hit_cover("fix_store_complete");
              end
            end else if (!op_flushed(id)) begin
              int slot;
              exp[p].slot_req = 1'b1;
              if (killed) hit_cover("load_killed_takes_slot");
              slot = -1;
              for (int s = NUM_LD_TRACK - 1; s >= 0; s--) begin
                if (slot_hold_until[s] < cycle && !slot_taken[s]) slot = s;
              end
              if (slot < 0) begin
                fail($sformatf("port %0d load without a free slot", p));
              end else begin
                slot_taken[slot] = 1'b1;
                slot_owner[slot] = ops[id].thread;
                ops[id].has_slot = 1'b1;
                ops[id].slot = slot;
                if (ops[id].dest_tag != '0) begin
                  bus_next[p] = '{
                      valid: 1'b1,
                      tag: ops[id].dest_tag,
                      shadow: shadow_t'(1) << slot
                  };
                end
              end
            end
          end
          if (age == ex + 3 && !killed && !op_flushed(id)) begin
            if ((is_mcheck(err) || ops[id].outcome == LD_HIT) && ops[id].dest_tag != '0) begin
              exp[p].wb_ex = '{valid: 1'b1, tag: ops[id].dest_tag};
            end
          end

          // A+4: the write goes ahead under a kill or flush of this cycle, the rest does not.
          if (age == ex + 4) begin
            bit removed;
            removed = killed || op_flushed(id);
            if ((is_mcheck(err) || ops[id].outcome == LD_HIT) && ops[id].dest_tag != '0) begin
              exp[p].wb_r1 = '{
                  valid: 1'b1,
                  tag: ops[id].dest_tag,
                  data: is_mcheck(err) ? '0 : ops[id].data
              };
              keep_r2[p] = !removed;
              if (killed) hit_cover("load_write_when_killed");
              if (op_flushed(id)) hit_cover("load_write_when_flushed");
            end
            if (removed) begin
              if (ops[id].outcome == LD_HIT) hit_cover("load_hit_killed_at_write");
            end else if (is_mcheck(err) || ops[id].outcome == LD_HIT) begin
              exp[p].ld_cmp = '{
                  valid: 1'b1,
                  rob_idx: ops[id].rob_idx,
                  part: 1'b0,
                  mcheck: is_mcheck(err),
                  dest_tag: ops[id].dest_tag,
                  data: is_mcheck(err) ? '0 : ops[id].data,
                  fflags: '0,
                  thread: ops[id].thread
              };
              exp[p].rel0 = '{valid: 1'b1, idx: ops[id].idx};
              if (ops[id].fix) hit_cover(is_mcheck(err) ? "fix_load_mcheck" : "fix_load_hit");
            end else if (ops[id].outcome == LD_MISS) begin
              exp[p].rel0 = '{valid: 1'b1, idx: ops[id].idx};
              if (ops[id].fix) hit_cover("fix_load_miss");
            end else begin
              exp[p].rev0 = '{valid: 1'b1, idx: ops[id].idx, fix: 2'b00};
              if (ops[id].fix) hit_cover("fix_load_forward_replay");
            end
          end
        end

        // Slot resolve in A+3, whether or not the load is still alive. The kill of this cycle
        // does not reach the outcome.
        if (age == ex + 3 && ops[id].has_slot) begin
          ld_outcome_e outcome;
          outcome = (ops[id].live && !op_flushed(id) && ops[id].sent) ? ops[id].outcome : LD_HIT;
          if (killed && ops[id].live && outcome != LD_HIT) hit_cover("load_killed_at_outcome_miss");
          exp[p].resolve = '{valid: 1'b1, slot: ld_slot_t'(ops[id].slot), outcome: outcome};
          // The outcome of a flushed thread's load is dropped with its slot.
          if (!op_flushed(id)) begin
            if (outcome == LD_HIT) slot_confirm_next[ops[id].slot] = 1'b1;
            else slot_cancel_next[ops[id].slot] = 1'b1;
            if (one_thread_flush() && outcome != LD_HIT) hit_cover("miss_beside_flush");
          end
        end
      end
    end

    // Store data in the pipeline
    foreach (active[i]) begin
      int id;
      int age;
      int ex;
      bit killed;
      bit squashed;
      err_kind_e err;
      id = active[i];
      if (ops[id].port != PortStd || ops[id].state != OP_PIPE || !ops[id].live) continue;
      age = cycle - ops[id].sel_cycle;
      ex = ex_age(id);
      killed = br_killed(ops[id].mask, kill_now);
      squashed = shadow_hit(ops[id].shadow, m_cancel);
      err = std_error(id);
      if (age == 1) begin
        sexp.rd_req  = '{valid: 1'b1, tag: ops[id].base_tag};
        sexp.pld_idx = ops[id].idx;
      end
      if (age == ex && !killed && !squashed && !op_flushed(id)) begin
        if (shadow_confirmed(ops[id].shadow, m_confirm) != '0) begin
          fail($sformatf("op %0d keeps shadow %h past EX", id, ops[id].shadow));
        end
        if (!is_mcheck(err) && !agu_replay(id)) begin
          sexp.data = '{
              valid: 1'b1,
              rob_idx: ops[id].rob_idx,
              data: ops[id].base,
              thread: ops[id].thread
          };
          ops[id].data_sends++;
          hit_cover($sformatf("%ssrc_%s_data", path_prefix(id), src_name(ops[id].src)));
          if (ops[id].fix) hit_cover("fix_data_sent");
          if (ops[id].fix && ops[id].src == SRC_RF && ops[id].ecc == ECC_SINGLE) begin
            if (ops[id].base_fix) hit_cover("fix_single_ignored_data");
            else hit_cover("fix_single_named_data");
          end
        end
      end
      // The error is reported even when the op is removed in this cycle
      if (age == ex + 1 && err != ERR_NONE) begin
        sexp.err = error_event(id, err, 1'b1);
        sexp.err.replay = sexp.err.replay && !killed && !op_flushed(id);
      end
      if (age == ex + 1 && !killed && !op_flushed(id)) begin
        if (agu_replay(id)) begin
          sexp.rev = '{valid: 1'b1, idx: ops[id].idx, fix: revert_fix(id)};
          hit_cover("data_single_replay");
        end else begin
          sexp.cmp = '{
              valid: 1'b1,
              rob_idx: ops[id].rob_idx,
              part: 1'b1,
              mcheck: is_mcheck(err),
              dest_tag: '0,
              data: is_mcheck(err) ? '0 : ops[id].base,
              fflags: '0,
              thread: ops[id].thread
          };
          sexp.rel = '{valid: 1'b1, idx: ops[id].idx};
          if (ops[id].data_sends != (is_mcheck(err) ? 0 : 1)) begin
            fail($sformatf("store data %0d completes after %0d sends", id, ops[id].data_sends));
          end
          if (err == ERR_ECC_DOUBLE) hit_cover($sformatf("%sdouble_data", path_prefix(id)));
          if (err == ERR_PARITY) hit_cover($sformatf("%sparity_data", path_prefix(id)));
        end
      end
    end

    // Fills
    for (int p = 0; p < 2; p++) begin
      foreach (fills[i]) begin
        int id;
        int age;
        bit killed;
        id = fills[i];
        if (ops[id].port != p) continue;
        age = cycle - ops[id].take_cycle;
        killed = br_killed(ops[id].mask, kill_now);
        // The fill writes in Y+3 under a kill or flush of that cycle.
        if (age == 3 && ops[id].dest_tag != '0) begin
          exp[p].wb_r1 = '{valid: 1'b1, tag: ops[id].dest_tag, data: ops[id].data};
          keep_r2[p]   = !killed && !op_flushed(id);
          if (killed) hit_cover("fill_write_when_killed");
        end
        if (killed || op_flushed(id)) continue;
        if (age == 2 && ops[id].dest_tag != '0) begin
          exp[p].wb_ex = '{valid: 1'b1, tag: ops[id].dest_tag};
        end
        if (age == 3) begin
          exp[p].ld_cmp = '{
              valid: 1'b1,
              rob_idx: ops[id].rob_idx,
              part: 1'b0,
              mcheck: 1'b0,
              dest_tag: ops[id].dest_tag,
              data: ops[id].data,
              fflags: '0,
              thread: ops[id].thread
          };
          if (flush_req != '0) hit_cover("fill_result_in_flush_request");
          if (one_thread_flush()) hit_cover("fill_result_beside_flush");
          if (ops[id].fix) hit_cover("fix_miss_filled");
        end
      end
    end

    // Fill notices taken now
    for (int p = 0; p < 2; p++) begin
      if (agu_fill_ready[p] !== exp[p].fill_ready) begin
        fail($sformatf("port %0d fill ready %b want %b", p, agu_fill_ready[p], exp[p].fill_ready));
      end
      if (fill_notice[p].valid && !m_fill_open[p] && prf_init_done && !thread_flushed(
              flush_req | rob_all_flush, fill_notice[p].thread
          )) begin
        hit_cover("fill_blocked_by_load");
        if (load_a1_fix[p][cycle%HistWindow] != '0) hit_cover("fill_blocked_by_fix_load");
      end
      if (fill_notice[p].valid && thread_flushed(flush_req, fill_notice[p].thread)) begin
        hit_cover("fill_notice_in_flush");
      end
      if (fill_notice[p].valid && thread_flushed(rob_all_flush, fill_notice[p].thread)) begin
        hit_cover("fill_notice_after_flush");
      end
      // A notice is taken at most four cycles after it is first offered. Only refusals for a
      // load in A+1 count, because a flush of its thread withdraws it.
      if (fill_notice[p].valid && !exp[p].fill_ready && notice_id[p] == hold_id[p] &&
          notice_waits[p] > 0 && !m_fill_open[p] && prf_init_done && !thread_flushed(
          flush_req | rob_all_flush, fill_notice[p].thread)) begin
        notice_waits[p]++;
      end else if (fill_notice[p].valid && !exp[p].fill_ready && !m_fill_open[p] &&
                   prf_init_done && !thread_flushed(
          flush_req | rob_all_flush, fill_notice[p].thread)) begin
        notice_waits[p] = 1;
      end else begin
        notice_waits[p] = 0;
      end
      if (notice_waits[p] > 4) begin
        fail($sformatf("port %0d fill notice refused %0d cycles running", p, notice_waits[p]));
      end
      if (notice_waits[p] == 4) hit_cover("notice_refused_four");
      hold_id[p] = -1;
      if (fill_notice[p].valid && !exp[p].fill_ready && !thread_flushed(
              flush_req | rob_all_flush, fill_notice[p].thread
          ) && !br_killed(
              fill_notice[p].br_mask, kill_now
          )) begin
        hold_id[p] = notice_id[p];
      end
      if (fill_notice[p].valid && exp[p].fill_ready) begin
        int id;
        id = notice_id[p];
        if (id != lsu_owned[p][0]) hit_cover("fill_notice_past_flushed");
        foreach (lsu_owned[p][i]) begin
          if (lsu_owned[p][i] == id) begin
            lsu_owned[p].delete(i);
            break;
          end
        end
        if (flush_req != '0 || rob_all_flush != '0) hit_cover("fill_notice_beside_flush");
        if (br_killed(ops[id].mask, kill_now)) begin
          hit_cover("fill_killed_at_notice");
          ops[id].lsu_state = LSU_DROPPED;
        end else begin
          if (cycle == ops[id].miss_cycle) hit_cover("fill_min_latency");
          ops[id].lsu_state = LSU_FILLING;
          ops[id].take_cycle = cycle;
          fill_data_op[p][(cycle+2)%4] = id;
          fills.push_back(id);
          if (ops[id].dest_tag != '0) begin
            if (bus_next[p].valid) fail($sformatf("port %0d fill and load launch together", p));
            bus_next[p] = '{valid: 1'b1, tag: ops[id].dest_tag, shadow: '0};
          end
        end
      end
    end

    // Notice age, cleared when no notice is pending and when a flush of its thread or a kill
    // of its load withdraws it
    for (int p = 0; p < 2; p++) begin
      bit withdrawn;
      withdrawn = m_pending[p] && (thread_flushed(
          flush_req | rob_all_flush, thread_of(fill_notice[p].thread)
      ) || br_killed(fill_notice[p].br_mask, kill_now));
      if (!m_pending[p] || withdrawn) m_notice_age[p] = 0;
      else if (m_notice_age[p] < 2) m_notice_age[p]++;
      notice_withdrawn_last[p] = withdrawn;
    end

    // Compare
    for (int p = 0; p < 2; p++) begin
      check_struct("lsu_req", p, agu_lsu_req[p].valid ? agu_lsu_req[p] : '0, exp[p].req);
      check_struct("slot_req", p, agu_rpl_slot_req[p], exp[p].slot_req);
      check_struct("reserve", p, agu_rpl_reserve[p], exp[p].reserve);
      check_struct("resolve", p, agu_rpl_resolve[p].valid ? agu_rpl_resolve[p] : '0,
                   exp[p].resolve);
      check_struct("wb_ex", p, agu_wb_ex[p].valid ? agu_wb_ex[p] : '0, exp[p].wb_ex);
      check_struct("wb_r1", p, agu_wb_r1[p].valid ? agu_wb_r1[p] : '0, exp[p].wb_r1);
      check_struct("wb_r2", p, agu_wb_r2[p].valid ? agu_wb_r2[p] : '0, exp_r2[p]);
      check_struct("ld_cmp", p, agu_ld_cmp[p].valid ? agu_ld_cmp[p] : '0, exp[p].ld_cmp);
      check_struct("sta_cmp", p, agu_sta_cmp[p].valid ? agu_sta_cmp[p] : '0, exp[p].sta_cmp);
      check_struct("release0", p, port_release[p][0].valid ? port_release[p][0] : '0, exp[p].rel0);
      check_struct("release1", p, port_release[p][1].valid ? port_release[p][1] : '0, exp[p].rel1);
      check_struct("revert0", p, port_revert[p][0].valid ? port_revert[p][0] : '0, exp[p].rev0);
      check_struct("revert1", p, port_revert[p][1].valid ? port_revert[p][1] : '0, exp[p].rev1);
      check_struct("err", p, named_only(port_err[PART_AGU0+p]), named_only(exp[p].err));
      check_struct("bus", p, agu_bus[p].valid ? agu_bus[p] : '0, exp_bus[p]);
      check_struct("rd_req", p, prf_rd_req[p].valid ? prf_rd_req[p] : '0, exp[p].rd_req);
      if (exp[p].rd_req.valid) check_struct("pld_idx", p, pld_rd_idx[p], exp[p].pld_idx);
      if (port_open[p].any_open !== 1'b1) fail($sformatf("port %0d any_open low", p));
      check_struct("hold", p, agu_hold[p].valid ? agu_hold[p] : '0, '0);

      if (exp[p].ld_cmp.valid && exp[p].ld_cmp.mcheck) hit_cover("load_mcheck");
      if (exp[p].sta_cmp.valid && exp[p].sta_cmp.mcheck) hit_cover("store_mcheck");
      if (exp[p].sta_cmp.valid && !exp[p].sta_cmp.mcheck) hit_cover("store_complete");
      if (exp[p].rev1.valid) hit_cover("ecc_replay");
      if (exp[p].rev0.valid) hit_cover("forward_replay");
      if (exp[p].rel0.valid && !exp[p].ld_cmp.valid) hit_cover("miss_release");
      if (exp[p].ld_cmp.valid && !exp[p].ld_cmp.mcheck) hit_cover("load_complete");
      if (exp[p].err.valid && exp[p].err.kind == ERR_PARITY) hit_cover("parity_error");
      if (exp[p].err.valid && exp[p].err.kind == ERR_ECC_DOUBLE) hit_cover("double_error");
      exp_bus[p] = bus_next[p];
      exp_r2[p]  = keep_r2[p] ? exp[p].wb_r1 : '0;
    end

    check_struct("std_data", PortStd, std_lsu_data.valid ? std_lsu_data : '0, sexp.data);
    check_struct("std_cmp", PortStd, std_cmp.valid ? std_cmp : '0, sexp.cmp);
    check_struct("release0", PortStd,
                 port_release[PortStd][0].valid ? port_release[PortStd][0] : '0, sexp.rel);
    check_struct("revert0", PortStd, port_revert[PortStd][0].valid ? port_revert[PortStd][0] : '0,
                 sexp.rev);
    check_struct("release1", PortStd, port_release[PortStd][1].valid, 1'b0);
    check_struct("revert1", PortStd, port_revert[PortStd][1].valid, 1'b0);
    check_struct("err", PortStd, named_only(port_err[PART_STD]), named_only(sexp.err));
    check_struct("rd_req", PortStd, prf_rd_req[PortStd].valid ? prf_rd_req[PortStd] :
                 (std_fprf_rd_req.valid ? std_fprf_rd_req : '0), sexp.rd_req);
    if ((prf_rd_req[PortStd].valid && tag_is_fp(prf_rd_req[PortStd].tag)) ||
        (std_fprf_rd_req.valid && !tag_is_fp(std_fprf_rd_req.tag))) begin
      fail("store-data read sent to the file of the other class");
    end
    if (sexp.rd_req.valid) check_struct("pld_idx", PortStd, pld_rd_idx[PortStd], sexp.pld_idx);
    if (port_open[PortStd].any_open !== 1'b1) fail("store-data port any_open low");

    // LSU: outcome three cycles after each load request it sees
    for (int p = 0; p < 2; p++) begin
      rsp_op[p][cycle%4] = -1;
      fill_data_op[p][cycle%4] = -1;
      if (agu_lsu_req[p].valid && agu_lsu_req[p].is_load && !thread_flushed(
              flush_req, agu_lsu_req[p].thread
          )) begin
        int id;
        id = -1;
        foreach (active[i]) begin
          if (ops[active[i]].port == p && ops[active[i]].state == OP_PIPE &&
              cycle - ops[active[i]].sel_cycle == ex_age(
                  active[i]
              )) begin
            id = active[i];
          end
        end
        if (id < 0) begin
          fail($sformatf("port %0d request of no load", p));
        end else begin
          ops[id].req_cycle = cycle;
          rsp_op[p][(cycle+3)%4] = id;
        end
      end
    end

    // Scrub queue
    // A register found again while its scrub waits in the request register, or in the
    // cycle that scrub is sent, is not queued again.
    found_now.delete();
    for (int p = 0; p < NUM_PARTS; p++) begin
      for (int s = 0; s < 2; s++) begin
        if (port_err[p].valid && port_err[p].single_valid[s] &&
            tag_is_fp(port_err[p].single_tag[s])) begin
          fp_scrub_set[int'(tag_idx(port_err[p].single_tag[s]))] = 1;
          hit_cover("scrub_fp_register");
        end else if (port_err[p].valid && port_err[p].single_valid[s] &&
                     port_err[p].single_tag[s] != '0) begin
          found_now[int'(port_err[p].single_tag[s])] = 1;
          if (s == 1) hit_cover("scrub_second_register");
          if (port_err[p].kind != ERR_ECC_SINGLE) hit_cover("scrub_beside_uncorrectable");
        end
      end
    end
    foreach (found_now[tag]) scrub_set[tag] = 1;
    if (scrub_req.valid && scrub_ready) begin
      if (!scrub_set.exists(int'(scrub_req.tag))) begin
        fail($sformatf("scrub of register %0d that was not queued", scrub_req.tag));
      end else begin
        if (found_now.exists(int'(scrub_req.tag))) hit_cover("scrub_requeued");
        hit_cover("scrub_sent");
      end
      if (scrub_req.tag == RequeueTag && cycle >= DrainStart + 10 && cycle <= DrainStart + 20) begin
        requeue_sends++;
      end
    end
    if (scrub_req.valid && scrub_ready) scrub_set.delete(int'(scrub_req.tag));

    // The FP file's queue takes every FP register and nothing else. Its port is always ready.
    if (fp_scrub_req.valid) begin
      if (!tag_is_fp(fp_scrub_req.tag) || !fp_scrub_set.exists(int'(tag_idx(fp_scrub_req.tag)))) begin
        fail($sformatf("FP scrub of register %h that was not queued", fp_scrub_req.tag));
      end
      fp_scrub_set.delete(int'(tag_idx(fp_scrub_req.tag)));
    end
    scrub_order_step();

    // Advance every op to the end of the cycle
    foreach (active[i]) begin
      int id;
      int age;
      int ex;
      bit killed;
      bit squashed;
      id = active[i];
      killed = br_killed(ops[id].mask, kill_now);
      squashed = shadow_hit(ops[id].shadow, m_cancel);

      if (ops[id].state == OP_PIPE) begin
        age = cycle - ops[id].sel_cycle;
        ex  = ex_age(id);
        if (ops[id].live) begin
          if (one_thread_flush() && !op_flushed(id)) begin
            hit_cover($sformatf("%s%s_keep_%s", path_prefix(id), op_kind(id), stage_name(id, age)));
          end
          if (op_flushed(id)) begin
            ops[id].live = 1'b0;
            hit_cover($sformatf("%s%s_flush_%s", path_prefix(id), op_kind(id), stage_name(id, age)
                      ));
          end else if (killed) begin
            ops[id].live = 1'b0;
            hit_cover($sformatf("%s%s_kill_%s", path_prefix(id), op_kind(id), stage_name(id, age)));
          end else if (age <= ex && squashed) begin
            hit_cover($sformatf("%s%s_cancel_%s", path_prefix(id), op_kind(id), stage_name(id, age)
                      ));
            if (age == 1) begin
              squashed_read[ops[id].port] = '{
                  valid: 1'b1,
                  src: ops[id].src,
                  ecc: ops[id].ecc,
                  base: ops[id].base,
                  fp: tag_is_fp(ops[id].base_tag)
              };
            end
            // A plain address op squashed with a flipped register-file base sends, reverts,
            // holds and reports nothing.
            if (!ops[id].fix && ops[id].kind != KIND_DATA && ops[id].src == SRC_RF &&
                ops[id].ecc == ECC_SINGLE && (age == 1 || age == ex)) begin
              hit_cover($sformatf("%s_cancel_%s_flipped", op_kind(id), stage_name(id, age)));
            end
            if (one_thread_flush()) hit_cover("cancel_beside_flush");
            // The reissue of the erring op wakes its dependents three cycles after the epoch
            // cancel at the earliest. A load keeps the charge of the grant it lost.
            if ((ops[id].shadow[SHADOW_W-1:EPOCH_LSB] & m_cancel[SHADOW_W-1:EPOCH_LSB]) != '0) begin
              if (ops[id].kind == KIND_LOAD) begin
                mark_returned(id, 1'b1);
                hit_cover($sformatf("%sload_kept_%s", path_prefix(id), stage_name(id, age)));
              end else begin
                ops[id].urgent = 1'b1;
              end
              requeue(id, $urandom_range(2, 3));
              if (ops[id].return_ready >= 0) ops[id].ready_cycle = ops[id].return_ready;
              if (ops[id].return_wait >= 0) ops[id].wait_for = ops[id].return_wait;
            end else begin
              requeue(id, $urandom_range(0, 3));
            end
          end else if (age == ex + 1) begin
            if (agu_replay(id)) begin
              // Eligible again in the next cycle, on the corrected path
              ops[id].fix = 1'b1;
              ops[id].base_fix = 1'b1;
              ops[id].after_single = 1'b1;
              requeue(id, 0);
              ops[id].due_cycle = cycle + 1;
            end else if (ops[id].kind != KIND_LOAD) begin
              retire(id, OP_DONE);
            end
          end else if (age == ex + 4) begin
            if (is_mcheck(agu_error(id)) || ops[id].outcome == LD_HIT) begin
              retire(id, OP_DONE);
            end else if (ops[id].outcome == LD_MISS) begin
              entry_busy[ops[id].port][ops[id].idx] = 1'b0;
              free_base_tag(id);
              ops[id].state = OP_LSU;
              ops[id].live  = 1'b0;
              if (ops[id].lsu_state == LSU_NONE) fail($sformatf("op %0d missed unseen", id));
            end else begin
              ops[id].replayed = 1'b1;
              if (ops[id].retry_hit) begin
                ops[id].outcome = LD_HIT;
                requeue(id, 0);
                hit_cover("returned_base_forward_replay");
              end else begin
                ops[id].outcome = random_outcome(10, 10);
                requeue(id, $urandom_range(0, 3));
              end
            end
          end
        end
        if (ops[id].state == OP_PIPE) begin
          if (op_flushed(id)) ops[id].has_slot = 1'b0;
          if (!ops[id].live && !(ops[id].has_slot && age < ex + 3)) begin
            // Killed or flushed ops leave once their slot is resolved
            ops[id].state = OP_DEAD;
            entry_busy[ops[id].port][ops[id].idx] = 1'b0;
            free_base_tag(id);
          end
        end
      end

      ops[id].mask   = br_cleared(ops[id].mask, clear_now);
      ops[id].shadow = shadow_confirmed(ops[id].shadow, m_confirm);
      if (ops[id].state == OP_PIPE) still_active.push_back(id);
    end
    active = still_active;

    // Fill records apply kill and flush
    begin
      int keep[$];
      foreach (fills[i]) begin
        int id;
        int age;
        id  = fills[i];
        age = cycle - ops[id].take_cycle;
        if (op_flushed(id)) begin
          ops[id].lsu_state = LSU_DROPPED;
          hit_cover($sformatf("fill_flush_age%0d", age));
        end else if (one_thread_flush() && age < 3 && !br_killed(ops[id].mask, kill_now)) begin
          ops[id].mask = br_cleared(ops[id].mask, clear_now);
          keep.push_back(id);
          hit_cover($sformatf("fill_keep_age%0d", age));
        end else if (br_killed(ops[id].mask, kill_now)) begin
          ops[id].lsu_state = LSU_DROPPED;
          hit_cover($sformatf("fill_kill_age%0d", age));
        end else if (age == 3) begin
          ops[id].lsu_state = LSU_FILLED;
        end else begin
          ops[id].mask = br_cleared(ops[id].mask, clear_now);
          keep.push_back(id);
        end
      end
      fills = keep;
    end

    // A read-epoch cancel also stops the wakeup of some waiting loads, which become fresh and
    // wake three cycles later at the earliest.
    if (m_cancel[SHADOW_W-1:EPOCH_LSB] != '0 && phase_name() == "random") begin
      for (int p = 0; p < 2; p++) begin
        for (int i = 0; i < waitq[p].size(); i++) begin
          int id;
          id = waitq[p][i];
          if (ops[id].kind != KIND_LOAD || ops[id].ready_cycle <= cycle || op_flushed(id) ||
              br_killed(ops[id].mask, kill_now) || $urandom_range(0, 2) != 0) begin
            continue;
          end
          if (fresh_now(id)) hit_cover("fresh_restarted");
          mark_returned(id, 1'b0);
          if (ops[id].ready_cycle < cycle + 3) ops[id].ready_cycle = cycle + 3;
          hit_cover("returned_before_grant");
        end
      end
    end

    // Partition and LSU apply kill, clear and flush. The LSU drops its loads at the flush
    // request, or one cycle later.
    begin
      thread_vec_t lsu_drop;
      lsu_drop = (lsu_late_drop ? '0 : flush_req) | lsu_drop_pending;
      lsu_drop_pending = lsu_late_drop ? flush_req : '0;
      for (int p = 0; p < NumPorts; p++) begin
        int keep[$];
        for (int i = 0; i < waitq[p].size(); i++) begin
          int id;
          id = waitq[p][i];
          if (op_flushed(id) || br_killed(ops[id].mask, kill_now)) begin
            retire(id, OP_DEAD);
          end else begin
            ops[id].mask   = br_cleared(ops[id].mask, clear_now);
            ops[id].shadow = '0;
            keep.push_back(id);
          end
        end
        waitq[p] = keep;
        if (p == PortStd) continue;
        keep = {};
        for (int i = 0; i < lsu_owned[p].size(); i++) begin
          int id;
          id = lsu_owned[p][i];
          if (thread_flushed(lsu_drop, ops[id].thread) || br_killed(ops[id].mask, kill_now)) begin
            ops[id].lsu_state = LSU_DROPPED;
          end else begin
            ops[id].mask = br_cleared(ops[id].mask, clear_now);
            keep.push_back(id);
          end
        end
        lsu_owned[p] = keep;
      end
    end

    // Branch tags free again after a kill or clear
    for (int b = 0; b < BR_MASK_W; b++) begin
      if (kill_now[b] || clear_now[b]) tag_live[b] = 1'b0;
      else if (!tag_live[b] && $urandom_range(0, 7) == 0) tag_live[b] = 1'b1;
    end

    // Tracker, budget, write-slot table, epochs
    // A flush of a thread frees its slots and drops its charges and its loads in A+1.
    for (int s = 0; s < NUM_LD_TRACK; s++) begin
      if (slot_taken[s]) begin
        slot_hold_until[s] = cycle + 3;
      end else if (thread_flushed(rob_all_flush, slot_owner[s]) && slot_hold_until[s] > cycle) begin
        slot_hold_until[s] = -1;
        if (one_thread_flush()) hit_cover("slot_freed_by_flush");
      end else if (one_thread_flush() && slot_hold_until[s] > cycle) begin
        hit_cover("slot_kept_beside_flush");
      end
    end
    m_slot_cancel_next  = slot_cancel_next;
    m_slot_confirm_next = slot_confirm_next;
    reserve_last = reserve_now;
    reserve_now  = 0;
    kept_last = int'(kept_count[0]) + int'(kept_count[1]);
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (rob_all_flush[t]) begin
        charge_hist[t] = '{default: 0};
        fix_loads_last[t] = 0;
      end else begin
        charge_hist[t][2] = charge_hist[t][1];
        charge_hist[t][1] = charge_hist[t][0];
        charge_hist[t][0] = plain_loads_now[t] + fix_loads_now[t] + fix_loads_last[t];
        fix_loads_last[t] = fix_loads_now[t];
      end
      plain_loads_now[t] = 0;
      fix_loads_now[t]   = 0;
    end
    for (int p = 0; p < 2; p++) begin
      load_a1[p][cycle%HistWindow] = '0;
      load_a1_fix[p][cycle%HistWindow] = '0;
      for (int c = 0; c < HistWindow; c++) begin
        load_a1[p][c] = load_a1[p][c] & ~rob_all_flush;
        load_a1_fix[p][c] = load_a1_fix[p][c] & ~rob_all_flush;
      end
    end
    for (int w = 0; w < NumProducers; w++) begin
      if (producers[w][(cycle-2)%ProducerWindow].exec_cycle == cycle - 2) begin
        producers[w][(cycle-2)%ProducerWindow].valid = 1'b0;
      end
    end
    flush_copy_next = flush_req;
    m_swap = !m_swap;
    if (epoch_hist.size() > 0) begin
      epoch_t last;
      last = epoch_hist[epoch_hist.size()-1];
      if (rpl_prt_epoch !== {last[NUM_EPOCHS-2:0], last[NUM_EPOCHS-1]}) begin
        fail($sformatf("epoch %b after %b", rpl_prt_epoch, last));
      end
    end else if (!$onehot(rpl_prt_epoch)) begin
      fail($sformatf("epoch %b not one-hot", rpl_prt_epoch));
    end
    epoch_hist.push_back(rpl_prt_epoch);
    if (epoch_hist.size() > 8) void'(epoch_hist.pop_front());
  endtask

  // RESET OF THE MODEL
  task automatic model_reset();
    for (int i = 0; i < num_ops; i++) begin
      if (ops[i].state inside {OP_WAIT, OP_PIPE}) ops[i].state = OP_DEAD;
      if (ops[i].lsu_state inside {LSU_OWNED, LSU_FILLING}) ops[i].lsu_state = LSU_DROPPED;
    end
    active = {};
    fills  = {};
    for (int p = 0; p < NumPorts; p++) begin
      waitq[p] = {};
      last_grant_fix[p] = 1'b0;
      squashed_read[p].valid = 1'b0;
      for (int e = 0; e < MAX_ENTRIES; e++) entry_busy[p][e] = 1'b0;
    end
    for (int p = 0; p < 2; p++) begin
      lsu_owned[p] = {};
      exp_bus[p] = '0;
      exp_r2[p] = '0;
      for (int c = 0; c < 4; c++) begin
        rsp_op[p][c] = -1;
        fill_data_op[p][c] = -1;
      end
      for (int c = 0; c < HistWindow; c++) begin
        load_a1[p][c] = '0;
        load_a1_fix[p][c] = '0;
      end
      notice_id[p] = -1;
      hold_id[p]   = -1;
      notice_waits[p] = 0;
      m_notice_age[p] = 0;
      notice_withdrawn_last[p] = 1'b0;
      kept_extra[p] = 0;
      fresh_extra[p] = 1'b0;
      m_fresh[p] = 1'b0;
    end
    fresh_vec = '0;
    case_cancel_cycle = -1;
    case_kill_cycle = -1;
    case_kill = '0;
    for (int c = 0; c < HistWindow; c++) flush_hist[c] = '0;
    for (int w = 0; w < NumProducers; w++) begin
      for (int c = 0; c < ProducerWindow; c++) producers[w][c] = '{default: 0};
    end
    for (int t = 0; t < NUM_PREGS; t++) begin
      tag_busy[t] = 1'b0;
      tag_free_at[t] = 0;
    end
    for (int s = 0; s < NUM_LD_TRACK; s++) begin
      slot_hold_until[s] = -1;
      slot_owner[s] = 1'b0;
    end
    m_slot_cancel_next = '0;
    m_slot_confirm_next = '0;
    charge_hist = '{default: '{default: 0}};
    plain_loads_now = '{default: 0};
    fix_loads_now = '{default: 0};
    fix_loads_last = '{default: 0};
    reserve_now = 0;
    reserve_last = 0;
    kept_last = 0;
    kept_count = '0;
    case_flush_cycle = -1;
    case_flush = '0;
    flush_copy_next = '0;
    lsu_late_drop = 1'b0;
    lsu_drop_pending = '0;
    m_swap = 1'b0;
    epoch_hist = {};
    scrub_set.delete();
    fp_scrub_set.delete();
    scrub_pending.delete();
    scrub_held = 1'b0;
    scrub_held_tag = 0;
    scrub_last = -1;
    cycles_since_reset = 0;
  endtask

  // DIRECTED NOTICE CASES
  // Each case places loads with exact select cycles on one idle port around a fill notice
  // first offered in cycle f. The port is the one with a budget threshold of one in f, so
  // that the four slots of the min build take three loads and then an urgent one.
  // A load ready in the given cycle. A check cycle of -1 leaves its select unchecked.
  function automatic void directed_load(int port, bit fix, bit urgent, bit kept, thread_t thread,
                                        int ready_cycle, int select_cycle);
    int id;
    if (free_entry(port) < 0) begin
      fail($sformatf("directed case finds no free entry on port %0d", port));
      return;
    end
    create_op(port, KIND_LOAD, 1'b0, 0, 0, 1'b0, 1'b0, fix ? 100 : 0);
    id = num_ops - 1;
    ops[id].base_fix = fix;
    ops[id].after_single = 1'b0;
    ops[id].urgent = urgent;
    ops[id].kept = kept;
    ops[id].thread = thread;
    ops[id].ready_cycle = ready_cycle;
    // A kept charge lasts only while the load is fresh, so the cancel that returned it is
    // placed five cycles before its select, which falls in the last cycle of the window.
    if (kept) begin
      ops[id].fresh_start = select_cycle - 4;
      ops[id].fresh_end = select_cycle;
    end
    if (select_cycle >= 0) begin
      case_ops.push_back(id);
      case_cycles.push_back(select_cycle);
    end
  endfunction

  // A load that missed before the case, owned by the LSU, and the cycle its notice is taken
  function automatic void directed_notice(int port, thread_t thread, int offer_cycle,
                                          int take_cycle);
    int  id;
    op_t op;
    id = num_ops++;
    op = ops[id];
    op.state = OP_LSU;
    op.lsu_state = LSU_OWNED;
    op.port = port;
    op.kind = KIND_LOAD;
    op.uop = UOP_LD;
    op.dest_tag = preg_t'($urandom_range(1, NUM_PREGS - 1));
    op.rob_idx = rob_idx_t'(id);
    op.data = {$urandom(), $urandom()};
    op.mask = '0;
    op.fix = 1'b0;
    op.thread = thread;
    op.miss_cycle = -1;
    op.notice_cycle = offer_cycle;
    ops[id] = op;
    lsu_owned[port].push_back(id);
    if (take_cycle >= 0) begin
      case_ops.push_back(id);
      case_cycles.push_back(take_cycle);
    end
  endfunction

  function automatic bit port_idle(int port);
    if (waitq[port].size() != 0 || lsu_owned[port].size() != 0) return 1'b0;
    foreach (active[i]) if (ops[active[i]].port == port) return 1'b0;
    return 1'b1;
  endfunction

  // Urgent loads without a kept charge are past their fresh window, as when their base also
  // waits for a fill, so they hold no plain load back.
  // Case 0: three plain loads fill A+1 from f, an urgent load passes the first offer and
  // takes f+3, the next urgent load is held at age 1 and passes at age 2.
  // Case 1: four corrected loads fill A+1 from f, the fifth is held at age 0 and passes at
  // age 1. All five keep their charges, and the kept count of the port closes the budget to
  // a plain load on the other port.
  // Case 2: a notice refused for a flush of its thread is followed by a notice of the other
  // thread in the next cycle, whose age starts at zero. An urgent load passes it.
  // Case 3: case 0 on the other port.
  // No case holds a notice of age one or more with A+1 taken in each of the next three
  // cycles, which is where the corrected pass changed. Four cycles after the first offer is
  // one of them then, and the loads already selected always leave that cycle free.
  function automatic void directed_cases();
    int start;
    int k;
    int f;
    int p;
    int q;
    thread_t t;
    start = cycle - PhaseFixStreamEnd - 30;
    if (start < 0 || start % CaseSpacing != 0) return;
    k = start / CaseSpacing;
    if (k >= NumCases) return;
    // The swap bit in f, eight cycles on, is the one of this cycle.
    f = cycle + 8;
    p = m_swap ? 1 : 0;
    q = 1 - p;
    t = random_thread();
    if (!port_idle(p) || !port_idle(q)) return;
    case (k)
      0, 3: begin
        for (int n = 3; n >= 1; n--) directed_load(p, 1'b0, 1'b0, 1'b0, t, f - n, f - n);
        directed_load(p, 1'b0, 1'b1, 1'b0, t, f, f);
        directed_load(p, 1'b0, 1'b1, 1'b0, t, f + 1, f + 2);
        directed_notice(p, t, f, f + 4);
      end
      1: begin
        for (int n = 4; n >= 1; n--) directed_load(p, 1'b1, 1'b1, 1'b1, t, f - n, f - n);
        directed_load(p, 1'b1, 1'b1, 1'b1, t, f, f + 1);
        directed_load(q, 1'b0, 1'b0, 1'b0, t, f - 3, -1);
        kept_extra[p] = NUM_LD_TRACK;
        directed_notice(p, t, f, f + 4);
      end
      2: begin
        if (NUM_THREADS < 2) return;
        t = thread_t'(1);
        for (int n = 3; n >= 1; n--) directed_load(p, 1'b1, 1'b1, 1'b1, t, f - n, f - n);
        directed_load(p, 1'b0, 1'b1, 1'b1, t, f + 1, f + 1);
        directed_notice(p, thread_t'(0), f, -1);
        directed_notice(p, t, f + 1, f + 5);
        case_flush_cycle = f;
        case_flush = thread_vec_t'(1);
      end
      default: ;
    endcase
  endfunction

  // The extra kept charges of case 1 last until its notice is taken. Every case has ended
  // twenty cycles after its start.
  function automatic void directed_release();
    int start;
    start = cycle - PhaseFixStreamEnd - 30;
    if (start < 0) return;
    if (start % CaseSpacing == 14) kept_extra = '{0, 0};
    if (start % CaseSpacing != 20) return;
    foreach (case_ops[i]) begin
      int id;
      int seen;
      id = case_ops[i];
      seen = (ops[id].state == OP_LSU || ops[id].lsu_state != LSU_NONE) ? ops[id].take_cycle :
          ops[id].sel_cycle;
      if (seen != case_cycles[i]) begin
        fail($sformatf("directed case op %0d seen in cycle %0d, expected %0d", id, seen,
                       case_cycles[i]));
      end
    end
    if (case_ops.size() != 0) hit_cover("directed_notice_case");
    case_ops = {};
    case_cycles = {};
  endfunction

  // DIRECTED RETURNED-LOAD CASES
  // A read-epoch cancel in cycle x returns loads, which are fresh in x+1 to x+5. Loads that
  // the cancel hits after their grant are selected in x-2 or x-1 with the epoch of x-3 in
  // their shadow, so the port squashes them in RR or EX. Expected cycles follow from the
  // budget: four slots less the loads selected in the three cycles before, less the kept
  // charges of the cycle before.
  function automatic int returned_load(int port, int ready_cycle, int select_cycle);
    if (free_entry(port) < 0) begin
      fail($sformatf("returned case finds no free entry on port %0d", port));
      return -1;
    end
    create_op(port, KIND_LOAD, 1'b0, 0, 0, 1'b0, 1'b0, 0);
    ops[num_ops-1].after_single = 1'b0;
    ops[num_ops-1].ready_cycle = ready_cycle;
    case_ops.push_back(num_ops - 1);
    case_cycles.push_back(select_cycle);
    return num_ops - 1;
  endfunction

  // A store selected in the given cycle with the read epoch of another in its shadow. Its
  // first attempt reads a flipped base from the register file, and the cancel of that epoch
  // makes it ready again for the second select.
  function automatic void squashed_store(int port, int select_cycle, int epoch_cycle,
                                         int second_select);
    int id;
    if (free_entry(port) < 0) begin
      fail($sformatf("returned case finds no free entry on port %0d", port));
      return;
    end
    create_op(port, KIND_STORE, 1'b0, 0, 0, 1'b0, 1'b0, 0);
    id = num_ops - 1;
    for (int n = 0; n < 40 && ops[id].base_tag == '0; n++) ops[id].base_tag = alloc_base_tag();
    if (ops[id].base_tag == '0) begin
      fail("returned case finds no free base register");
      return;
    end
    ops[id].base = {$urandom(), $urandom()};
    ops[id].after_single = 1'b0;
    ops[id].ready_cycle = select_cycle;
    ops[id].epoch_cycle = epoch_cycle;
    ops[id].return_ready = second_select;
    ops[id].flip_base = 1'b1;
    case_ops.push_back(id);
    case_cycles.push_back(second_select);
  endfunction

  // A corrected store whose branch is killed in the cycle after its select, in RR
  function automatic void killed_store(int port, int select_cycle);
    int id;
    int b;
    if (free_entry(port) < 0) begin
      fail($sformatf("returned case finds no free entry on port %0d", port));
      return;
    end
    b = 0;
    while (b < BR_MASK_W && !tag_live[b]) b++;
    if (b == BR_MASK_W) begin
      fail("returned case finds no live branch tag");
      return;
    end
    create_op(port, KIND_STORE, 1'b0, 0, 0, 1'b0, 1'b0, 100);
    id = num_ops - 1;
    ops[id].ready_cycle = select_cycle;
    ops[id].mask = '0;
    ops[id].mask[b] = 1'b1;
    case_kill_cycle = select_cycle + 1;
    case_kill = ops[id].mask;
    case_ops.push_back(id);
    case_cycles.push_back(select_cycle);
  endfunction

  // A load whose wakeup the cancel in x stops: fresh, with the epoch flag, never charged
  function automatic void stopped_load(int id, int x);
    ops[id].urgent = 1'b1;
    ops[id].fresh_start = x + 1;
    ops[id].fresh_end = x + 5;
  endfunction

  // Cycle x after start+10 whose swap bit, k cycles on, names the given port as the low one
  function automatic int cancel_cycle(int k, int low);
    int x;
    x = cycle + 10;
    if ((m_swap ^ ((x + k - cycle) % 2 == 1)) != (low == 1)) x++;
    return x;
  endfunction

  // Case 0 and 1: a returned load L on port p becomes ready in x+3 while port q streams
  // plain loads. The plain load P2 of port p is selected in x+1 beside the fresh L, so the
  // fresh load holds no plain load back. With four slots the budget is one in x+2 to x+4,
  // L takes it in x+3 on the threshold of one that alternation would give port q, and the
  // plain loads of port q wait until x+5 and x+6. A corrected store of port q selected in
  // x-3 is killed in RR.
  // Case 2: both partitions hold a returned load ready in x+1 on a budget of one. The swap
  // bit picks the first, and the second, then alone fresh, takes the budget of one in x+3.
  // Case 3 and 4: a load squashed by the cancel keeps its charge until x+5 and wakes in x+6,
  // after its window. The budget of one is then port q's, and the load waits for x+7. A
  // store of port p with a flipped base from the register file is squashed in RR by the
  // same cancel and selected again in x+3, and one of port q in EX, selected again in x+2.
  // Case 5: four loads squashed by the cancel keep the four slots of the min build, and
  // their bases wait for R, a plain load of port 0 sent back by a forwarding replay in x.
  // With four slots the kept charges close the budget to R until x+6, the first cycle after
  // the window, whose budget still holds the charges of x+5, so R goes in x+7. With eight
  // slots R goes at once in x+1. The four loads follow its completion.
  function automatic void returned_cases();
    int start;
    int k;
    int x;
    int p;
    int q;
    int id;
    bit min_build;
    start = cycle - ReturnedStart;
    if (start < 0 || start % ReturnedSpacing != 0) return;
    k = start / ReturnedSpacing;
    if (k >= NumReturnedCases) return;
    if (!port_idle(0) || !port_idle(1)) begin
      fail($sformatf("returned case %0d finds its ports busy", k));
      return;
    end
    min_build = NUM_LD_TRACK == 4;
    p = k % 2;
    q = 1 - p;
    case (k)
      0, 1: begin
        x = cancel_cycle(3, q);
        void'(returned_load(p, x, x));
        void'(returned_load(p, x + 1, x + 1));
        void'(returned_load(q, x + 1, x + 1));
        void'(returned_load(q, x + 2, min_build ? x + 5 : x + 2));
        void'(returned_load(q, x + 3, min_build ? x + 6 : x + 3));
        id = returned_load(p, x + 3, x + 3);
        stopped_load(id, x);
        killed_store(q, x - 3);
      end
      2: begin
        int first;
        x = cycle + 10;
        first = (m_swap ^ ((x + 1 - cycle) % 2 == 1)) ? 1 : 0;
        void'(returned_load(0, x - 1, x - 1));
        void'(returned_load(0, x, x));
        void'(returned_load(1, x, x));
        for (int port = 0; port < 2; port++) begin
          id = returned_load(port, x + 1, (port == first || !min_build) ? x + 1 : x + 3);
          stopped_load(id, x);
        end
      end
      3, 4: begin
        x = cancel_cycle(6, q);
        id = returned_load(p, x - 2, min_build ? x + 7 : x + 6);
        ops[id].epoch_cycle = x - 3;
        ops[id].return_ready = x + 6;
        squashed_store(p, x - 1, x - 3, x + 3);
        squashed_store(q, x - 2, x - 3, x + 2);
        void'(returned_load(q, x + 3, x + 3));
        void'(returned_load(q, x + 3, x + 4));
        void'(returned_load(q, x + 3, min_build ? x + 6 : x + 5));
      end
      5: begin
        int base;
        int r_select;
        x = cycle + 10;
        r_select = min_build ? x + 7 : x + 1;
        base = returned_load(0, x - 6, r_select);
        ops[base].outcome = LD_REPLAY;
        ops[base].retry_hit = 1'b1;
        for (int n = 0; n < 4; n++) begin
          id = returned_load(n % 2, x - 2 + n / 2, r_select + 7 + n / 2);
          ops[id].epoch_cycle = x - 3;
          ops[id].return_wait = base;
        end
      end
      default: ;
    endcase
    case_cancel_cycle = x;
  endfunction

  function automatic void returned_release();
    int start;
    start = cycle - ReturnedStart;
    if (start < 0 || start % ReturnedSpacing != 40) return;
    foreach (case_ops[i]) begin
      if (ops[case_ops[i]].sel_cycle != case_cycles[i]) begin
        fail($sformatf("returned case %0d op %0d selected in cycle %0d, expected %0d",
                       start / ReturnedSpacing, case_ops[i], ops[case_ops[i]].sel_cycle,
                       case_cycles[i]));
      end
    end
    if (case_ops.size() != 0) hit_cover($sformatf("returned_case%0d", start / ReturnedSpacing));
    case_ops = {};
    case_cycles = {};
  endfunction

  // TRAFFIC
  function automatic kind_e agu_kind();
    return ($urandom_range(0, 3) != 0) ? KIND_LOAD : KIND_STORE;
  endfunction

  task automatic generate_traffic();
    string phase;
    phase = phase_name();
    if (in_reset) return;
    if (phase == "notice") begin
      directed_release();
      directed_cases();
    end
    if (phase == "returned") begin
      returned_release();
      returned_cases();
    end
    for (int p = 0; p < 2; p++) begin
      case (phase)
        "basic": begin
          if ($urandom_range(0, 3) == 0 && waitq[p].size() < 2) begin
            create_op(p, agu_kind(), 1'b1, 20, 15, 1'b0, 1'b0, 15);
          end
        end
        "stream": begin
          if (waitq[p].size() < 3) create_op(p, KIND_LOAD, 1'b0, 10, 5, 1'b0, 1'b0, 0);
        end
        "starve0": begin
          if (p == 0 && waitq[p].size() < 3) create_op(p, KIND_LOAD, 1'b0, 0, 0, 1'b0, 1'b0, 0);
          if (p == 1 && waitq[p].size() == 0 && $urandom_range(0, 2) == 0) begin
            create_op(p, KIND_LOAD, 1'b0, 0, 0, 1'b0, 1'b0, 0);
          end
        end
        "starve1": begin
          if (p == 1 && waitq[p].size() < 3) create_op(p, KIND_LOAD, 1'b0, 0, 0, 1'b0, 1'b0, 0);
          if (p == 0 && waitq[p].size() == 0 && $urandom_range(0, 2) == 0) begin
            create_op(p, KIND_LOAD, 1'b0, 0, 0, 1'b0, 1'b0, 0);
          end
        end
        // Plain loads stream on AGU0 while corrected loads issue on AGU1
        "notice": ;
        "fixstream": begin
          if (p == 0 && waitq[p].size() < 3) create_op(p, KIND_LOAD, 1'b0, 5, 0, 1'b0, 1'b0, 0);
          if (p == 1 && waitq[p].size() < 2) create_op(p, KIND_LOAD, 1'b1, 20, 15, 1'b0, 1'b0, 100);
        end
        "random": begin
          if ($urandom_range(0, 3) != 0 && waitq[p].size() < 4) begin
            create_op(p, agu_kind(), 1'b1, 20, 10, 1'b1, 1'b1, 20);
          end
        end
        default: ;
      endcase
    end
    case (phase)
      "basic": begin
        if ($urandom_range(0, 3) == 0 && waitq[PortStd].size() < 2) begin
          create_op(PortStd, KIND_DATA, 1'b1, 0, 0, 1'b0, 1'b0, 15);
        end
      end
      "fixstream": begin
        if ($urandom_range(0, 1) == 0 && waitq[PortStd].size() < 3) begin
          create_op(PortStd, KIND_DATA, 1'b1, 0, 0, 1'b0, 1'b0, 60);
        end
      end
      "random": begin
        if ($urandom_range(0, 1) == 0 && waitq[PortStd].size() < 4) begin
          create_op(PortStd, KIND_DATA, 1'b1, 0, 0, 1'b1, 1'b1, 20);
        end
      end
      default: ;
    endcase
  endtask

  // MAIN LOOP
  initial begin
    string required[$];
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    requeue_step = 0;
    requeue_sends = 0;
    num_ops = 0;
    cycle = 0;
    in_reset = 1'b1;
    max_starve_wait = '{0, 0};
    for (int b = 0; b < BR_MASK_W; b++) tag_live[b] = 1'b1;
    for (int p = 0; p < NumPorts; p++) begin
      for (int e = 0; e < MAX_ENTRIES; e++) begin
        pld_table[p][e]  = '0;
        perr_table[p][e] = 1'b0;
      end
    end
    model_reset();
    rst_n = 1'b0;
    flush_req = '0;
    rob_all_flush = '0;
    rcv_all_kill_mask = '0;
    rcv_all_clear_mask = '0;
    prt_sel = '0;
    tb_port_err = '0;
    lsu_rsp = '0;
    fill_notice = '0;
    fill_data = '0;
    prf_init_done = 1'b0;
    scrub_ready = 1'b0;
    prf_ecc = '0;
    prf_syndrome = '0;
    prf_fixed = '0;
    prf_raw = '0;
    fprf_ecc = '0;
    fprf_syndrome = '0;
    fprf_fixed = '0;
    fprf_raw = '0;
    pld_read_now = '0;
    pld_noise = '0;
    perr_noise = '0;
    prod_ex = '0;
    prod_r1 = '0;
    prod_r2 = '0;
    int_notice = '0;
    fp_notice = '0;

    forever begin
      @(posedge clk);
      cycle++;
      #1;
      if (cycle == 4 || cycle == ResetCycle + 4) begin
        rst_n = 1'b1;
        in_reset = 1'b0;
      end
      if (cycle == ResetCycle) begin
        rst_n = 1'b0;
        in_reset = 1'b1;
        hit_cover("reset_in_traffic");
      end
      if (in_reset) begin
        model_reset();
        prt_sel = '0;
        fill_notice = '0;
        lsu_rsp = '0;
        fill_data = '0;
        flush_req = '0;
        rob_all_flush = '0;
        rcv_all_kill_mask = '0;
        rcv_all_clear_mask = '0;
        tb_port_err = '0;
        prf_init_done = 1'b0;
        prod_ex = '0;
        prod_r1 = '0;
        prod_r2 = '0;
        int_notice = '0;
        fp_notice = '0;
        continue;
      end

      generate_traffic();
      drive_globals();
      #1;
      model_vectors();
      select_ops();
      drive_operands();
      drive_notices();
      #1;
      check_and_update();
      cycles_since_reset++;

      if (cycle >= EndCycle) break;
      if (cycle >= Watchdog) begin
        fail("watchdog");
        break;
      end
    end

    // End state: nothing left in flight
    for (int i = 0; i < num_ops; i++) begin
      if (ops[i].state inside {OP_WAIT, OP_PIPE} || ops[i].lsu_state inside {LSU_OWNED, LSU_FILLING}) begin
        fail($sformatf("op %0d left in state %s %s", i, ops[i].state.name(), ops[i].lsu_state.name()
             ));
        break;
      end
    end
    if (scrub_set.num() != 0) fail($sformatf("%0d registers never scrubbed", scrub_set.num()));
    if (fp_scrub_set.num() != 0) begin
      fail($sformatf("%0d FP registers never scrubbed", fp_scrub_set.num()));
    end
    if (scrub_req.valid) fail("scrub request left valid");
    if (requeue_step != 4 || requeue_sends != 1)
      fail($sformatf(
           "register found again while its scrub waits or is read: %0d scrubs, step %0d",
           requeue_sends,
           requeue_step
           ));
    if (order_sends != '{int'(OrderOther), int'(OrderMid), int'(OrderHigh), int'(OrderLow)}) begin
      fail($sformatf(
           "scrub order %p, expected %0d %0d %0d %0d",
           order_sends,
           OrderOther,
           OrderMid,
           OrderHigh,
           OrderLow
           ));
    end
    for (int p = 0; p < 2; p++) begin
      if (max_starve_wait[p] > 6) begin
        fail($sformatf("port %0d waited %0d cycles beside a load stream", p, max_starve_wait[p]));
      end
    end

    required = {
      "load_complete",
      "miss_release",
      "forward_replay",
      "fill_min_latency",
      "fill_blocked_by_load",
      "fill_blocked_by_fix_load",
      "store_complete",
      "ecc_replay",
      "load_mcheck",
      "store_mcheck",
      "parity_error",
      "double_error",
      "scrub_sent",
      "scrub_requeued",
      "scrub_second_register",
      "shadowed_select",
      "fix_shadowed_select",
      "fill_killed_at_notice",
      "fill_notice_in_flush",
      "fill_notice_after_flush",
      "fill_data_after_flush",
      "fill_result_in_flush_request",
      "reset_in_traffic",
      "scrub_requeue_directed",
      "scrub_request_held",
      "scrub_found_while_requested",
      "scrub_queue_in_flush",
      "scrub_beside_uncorrectable",
      "scrub_order_past_lower",
      "std_fp_source",
      "revert_drops_fix_after_scrub",
      "revert_keeps_spent_fix",
      "scrub_fp_register",
      "load_fp_single",
      "load_fp_double",
      "fill_kill_age1",
      "fill_kill_age2",
      "fill_kill_age3",
      "fill_flush_age2",
      "fill_flush_age3",
      // plain path
      "load_cancel_rr",
      "load_cancel_ex",
      "load_cancel_rr_flipped",
      "load_cancel_ex_flipped",
      "store_cancel_rr_flipped",
      "store_cancel_ex_flipped",
      "data_cancel_rr",
      "data_cancel_ex",
      "src_r1_load",
      "src_r2_load",
      "src_zero_load",
      "src_r1_store",
      "src_r2_store",
      "src_r1_data",
      "src_r2_data",
      "data_single_replay",
      // corrected path
      "fix_back_to_back",
      "fixstream_fix_load",
      "fix_load_hit",
      "fix_load_miss",
      "fix_miss_filled",
      "fix_load_forward_replay",
      "fix_reissue_after_forward",
      "fix_load_mcheck",
      "fix_store_complete",
      "fix_data_sent",
      "fix_single_ignored_load",
      "fix_single_ignored_store",
      "fix_single_ignored_data",
      "fix_double_load",
      "fix_parity_load",
      "fix_double_store",
      "fix_double_data",
      "fix_parity_data",
      "double_data",
      "parity_data",
      "fix_src_rf_load",
      "fix_src_r1_load",
      "fix_src_r2_load",
      "fix_src_zero_load",
      "fix_src_rf_store",
      "fix_src_r1_store",
      "fix_src_r2_store",
      "fix_src_rf_data",
      "fix_src_r1_data",
      "fix_src_r2_data",
      "fix_load_cancel_rr",
      "fix_load_cancel_rc",
      "fix_data_cancel_rr",
      "fix_data_cancel_rc",
      // kill and error cases of the port
      "load_granted_killed",
      "store_granted_killed",
      "fix_load_granted_killed",
      "load_kill_sc",
      "store_kill_sc",
      "fix_load_kill_sc",
      "load_killed_takes_slot",
      "load_killed_at_outcome_miss",
      "load_write_when_killed",
      "load_write_when_flushed",
      "fill_write_when_killed",
      "error_event_when_removed",
      "parity_names_single",
      "fix_single_named_load",
      "fix_single_named_store",
      "fix_single_named_data",
      // pending notices and kept charges
      "urgent_pass_age0_both_taken",
      "urgent_hold_age1_both_taken",
      "urgent_pass_age2",
      "fix_hold_age0_all_taken",
      "fix_pass_age1",
      "budget_closed_by_kept",
      "kept_count_mixed",
      "kept_load_granted",
      "kept_load_past_budget",
      "load_kept_rr",
      "load_kept_ex",
      "directed_notice_case",
      // returned loads
      "kept_dropped_at_window_end",
      "plain_load_beside_fresh",
      "returned_before_grant",
      "returned_base_forward_replay",
      "fresh_port0_decides",
      "fresh_port1_decides",
      "fresh_both_alternates"
    };
    for (int k = 0; k < NumReturnedCases; k++) required.push_back($sformatf("returned_case%0d", k));
    for (int a = 1; a <= 6; a++) begin
      string stage;
      stage = (a == 1) ? "rr" : (a == 2) ? "ex" : $sformatf("age%0d", a);
      required.push_back($sformatf("load_kill_%s", stage));
      required.push_back($sformatf("load_flush_%s", stage));
      if (a <= 3) begin
        required.push_back($sformatf("store_kill_%s", stage));
        required.push_back($sformatf("data_kill_%s", stage));
        required.push_back($sformatf("data_flush_%s", stage));
      end
    end
    for (int a = 1; a <= 7; a++) begin
      string stage;
      stage = (a == 1) ? "rr" : (a == 2) ? "rc" : (a == 3) ? "ex" : $sformatf("age%0d", a);
      required.push_back($sformatf("fix_load_kill_%s", stage));
      required.push_back($sformatf("fix_load_flush_%s", stage));
      if (a <= 4) begin
        required.push_back($sformatf("fix_store_kill_%s", stage));
        required.push_back($sformatf("fix_data_kill_%s", stage));
        required.push_back($sformatf("fix_data_flush_%s", stage));
      end
    end
    foreach (hits[name]) $display("cover %s %0d", name, hits[name]);
    $display("starvation wait: port 0 %0d, port 1 %0d cycles", max_starve_wait[0],
             max_starve_wait[1]);
    // Two threads: a flush of one thread beside the other thread's work in every stage
    if (NUM_THREADS > 1) begin
      required.push_back("fill_notice_beside_flush");
      required.push_back("fill_result_beside_flush");
      required.push_back("fill_keep_age1");
      required.push_back("fill_keep_age2");
      required.push_back("outcome_beside_flush");
      required.push_back("miss_beside_flush");
      required.push_back("cancel_beside_flush");
      required.push_back("slot_freed_by_flush");
      required.push_back("slot_kept_beside_flush");
      required.push_back("epoch_cancel_of_flushed_thread");
      required.push_back("epoch_cancel_beside_flush");
      required.push_back("notice_after_withdrawal_both_taken");
      for (int a = 1; a <= 6; a++) begin
        string stage;
        stage = (a == 1) ? "rr" : (a == 2) ? "ex" : $sformatf("age%0d", a);
        required.push_back($sformatf("load_keep_%s", stage));
        if (a <= 3) required.push_back($sformatf("store_keep_%s", stage));
      end
    end
    // With eight slots two ports can never empty the budget, and the returned-load cases
    // leave it open.
    if (NUM_LD_TRACK < 8) begin
      required.push_back("budget_empty");
      required.push_back("returned_granted_on_low_threshold");
      required.push_back("returned_needs_budget_after_window");
    end
    foreach (required[i]) begin
      if (!hits.exists(required[i])) fail($sformatf("case %s never reached", required[i]));
    end
    $display("%0d ops", num_ops);
    if (errors == 0) begin
      $display("RN_TEST PASS agu");
    end else begin
      $display("RN_TEST FAIL agu %0d errors", errors);
      $error("agu unit test failed");
    end
    $finish;
  end

endmodule
