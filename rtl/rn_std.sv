// Store-data port.
module rn_std
  import rn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input thread_vec_t rob_all_flush,
    input br_mask_t    rcv_all_kill_mask,
    input br_mask_t rcv_all_clear_mask,
    input shadow_t  rpl_all_cancel,
    input shadow_t  rpl_all_confirm,

    input  sel_t     prt_std_sel,
    output ent_idx_t std_pld_rd_idx,
    input  payload_t pld_std_rd_data,
    input  logic     pld_std_rd_perr,

    output rd_req_t            std_prf_rd_req,
    output rd_req_t            std_fprf_rd_req,
    input  xdata_t             byp_std_operand,
    input  logic               byp_std_use_rf,
    input  ecc_flag_t          prf_std_ecc,
    input  ecc_t               prf_std_syndrome,
    input  xdata_t             prf_std_fixed_data,
    input  scrub_notice_pair_t prf_std_scrub_notice,
    input  ecc_flag_t          fprf_std_ecc,
    input  ecc_t               fprf_std_syndrome,
    input  xdata_t             fprf_std_fixed_data,
    input  scrub_notice_pair_t fprf_std_scrub_notice,

    output std_data_t std_lsu_data,
    output cmp_t      std_rob_cmp,

    output port_open_t         std_prt_open,
    output ent_release_t [1:0] std_prt_release,
    output ent_revert_t  [1:0] std_prt_revert,
    output ent_hold_t          std_prt_hold,
    output err_event_t         std_all_err
);

  // Store-data record carried from RR to EX, closed by the branch mask and shadow
  typedef struct packed {
    ent_idx_t idx;
    preg_t    src_tag;
    rob_idx_t rob_idx;
    logic     part;
    logic     fix;                // corrected path, through RC
    logic     src_fix;            // the flip that sent it there, already counted
    logic     src_scrubbed_once;  // keeps its fix bit past a scrub
    thread_t  thread;
    br_mask_t br_mask;
    shadow_t  shadow;
  } std_rec_t;

  // The same past EX, where the path no longer matters
  typedef struct packed {
    ent_idx_t idx;
    preg_t    src_tag;
    logic     src_scrubbed_once;
    rob_idx_t rob_idx;
    logic     part;
    thread_t  thread;
    br_mask_t br_mask;
    shadow_t  shadow;
  } std_r1_rec_t;

  // Operand of a corrected op and its flags, registered at the end of RC
  typedef struct packed {
    logic   ecc_single;
    logic   ecc_double;
    ecc_t   syndrome;
    xdata_t data;
  } std_fixed_t;

  typedef struct packed {
    logic   perr;
    logic   ecc_single;  // plain op, reverts unless worse
    logic   ecc_named;   // single-bit register to count and scrub
    logic   ecc_double;
    ecc_t   syndrome;
    xdata_t data;
  } std_result_t;

  localparam logic [MAX_SRC-1:0] FixSrc1 = MAX_SRC'(1);

  std_rec_t    rec_sc;
  logic        load_rr;
  logic        load_rc;
  logic        load_ex;
  logic        valid_rr_q;
  std_rec_t    rec_rr_q;
  logic        valid_rc_q;
  std_rec_t    rec_rc_q;
  logic        perr_rc_q;
  std_fixed_t  fixed_rc;
  logic        valid_to_ex;
  std_rec_t    rec_to_ex;
  logic        valid_ex_q;
  std_rec_t    rec_ex_q;
  std_r1_rec_t rec_to_r1;
  logic        load_r1;
  logic        valid_r1_q;
  std_r1_rec_t rec_r1_q;
  logic        perr_ex_q;
  std_fixed_t  fixed_ex_q;
  std_result_t res_r1_q;
  std_result_t res_r1_d;

  // SC TO RR
  assign rec_sc = '{
          idx: prt_std_sel.idx,
          src_tag: prt_std_sel.src1_tag,
          rob_idx: prt_std_sel.rob_idx,
          part: prt_std_sel.part,
          fix: prt_std_sel.fix,
          src_fix: prt_std_sel.fix && prt_std_sel.src_fix[0],
          src_scrubbed_once: prt_std_sel.src_scrubbed_once[0],
          thread: thread_of(prt_std_sel.thread),
          br_mask: prt_std_sel.br_mask,
          shadow: prt_std_sel.shadow
      };

  // Store data has one source and no destination, and keeps no check of a squashed read
  logic [3*PREG_W+$bits(op_kind_t)+3*MAX_SRC-2:0] sel_unused;
  assign sel_unused = {
    prt_std_sel.src2_tag,
    prt_std_sel.src3_tag,
    prt_std_sel.dest_tag,
    prt_std_sel.kind,
    prt_std_sel.src_fix[MAX_SRC-1:1],
    prt_std_sel.src_scrubbed_once[MAX_SRC-1:1],
    prt_std_sel.src_spec,
    prt_std_sel.mul_fix_kept
  };

  // A grant killed in its own select cycle is dropped here one cycle later. The
  // record loads every cycle, which keeps the grant off its enables, and is read
  // only while the stage is valid.
  rn_port_stage #(
      .REC_W      ($bits(std_rec_t)),
      .LATE_KILL  (1'b1),
      .LOAD_ALWAYS(1'b1)
  ) u_rr_stage (
      .clk               (clk),
      .rst_n             (rst_n),
      .rob_all_flush     (rob_all_flush),
      .rcv_all_kill_mask (rcv_all_kill_mask),
      .rcv_all_clear_mask(rcv_all_clear_mask),
      .rpl_all_cancel    (rpl_all_cancel),
      .rpl_all_confirm   (rpl_all_confirm),
      .prev_valid        (prt_std_sel.valid),
      .prev_thread       (rec_sc.thread),
      .prev_rec          (rec_sc),
      .stage_load        (load_rr),
      .stage_valid_q     (valid_rr_q),
      .stage_rec_q       (rec_rr_q)
  );

  // RR READS
  // The source is read from the file its class names, and the flags of the
  // next cycle are taken from that file.
  logic rd_fp_q;

  assign std_pld_rd_idx        = rec_rr_q.idx;
  assign std_prf_rd_req.valid  = valid_rr_q && !tag_is_fp(rec_rr_q.src_tag);
  assign std_prf_rd_req.tag    = rec_rr_q.src_tag;
  assign std_fprf_rd_req.valid = valid_rr_q && tag_is_fp(rec_rr_q.src_tag);
  assign std_fprf_rd_req.tag   = rec_rr_q.src_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_fp_q <= 1'b0;
    else rd_fp_q <= tag_is_fp(rec_rr_q.src_tag);
  end

  // Only the parity of the payload matters here
  payload_t payload_unused;
  assign payload_unused = pld_std_rd_data;

  // RR TO RC
  rn_port_stage #(
      .REC_W($bits(std_rec_t))
  ) u_rc_stage (
      .clk               (clk),
      .rst_n             (rst_n),
      .rob_all_flush     (rob_all_flush),
      .rcv_all_kill_mask (rcv_all_kill_mask),
      .rcv_all_clear_mask(rcv_all_clear_mask),
      .rpl_all_cancel    (rpl_all_cancel),
      .rpl_all_confirm   (rpl_all_confirm),
      .prev_valid        (valid_rr_q && rec_rr_q.fix),
      .prev_thread       (rec_rr_q.thread),
      .prev_rec          (rec_rr_q),
      .stage_load        (load_rc),
      .stage_valid_q     (valid_rc_q),
      .stage_rec_q       (rec_rc_q)
  );

  always_ff @(posedge clk) begin
    if (valid_rr_q && rec_rr_q.fix) perr_rc_q <= pld_std_rd_perr;
  end

  // RR OR RC TO EX
  // No plain op is granted in the cycle after a corrected one, so RR and RC never hand
  // over to EX in the same cycle.
  assign valid_to_ex = valid_rc_q || (valid_rr_q && !rec_rr_q.fix);
  assign rec_to_ex   = valid_rc_q ? rec_rc_q : rec_rr_q;

  rn_port_stage #(
      .REC_W($bits(std_rec_t))
  ) u_ex_stage (
      .clk               (clk),
      .rst_n             (rst_n),
      .rob_all_flush     (rob_all_flush),
      .rcv_all_kill_mask (rcv_all_kill_mask),
      .rcv_all_clear_mask(rcv_all_clear_mask),
      .rpl_all_cancel    (rpl_all_cancel),
      .rpl_all_confirm   (rpl_all_confirm),
      .prev_valid        (valid_to_ex),
      .prev_thread       (rec_to_ex.thread),
      .prev_rec          (rec_to_ex),
      .stage_load        (load_ex),
      .stage_valid_q     (valid_ex_q),
      .stage_rec_q       (rec_ex_q)
  );

  always_ff @(posedge clk) begin
    if (valid_to_ex) perr_ex_q <= valid_rc_q ? perr_rc_q : pld_std_rd_perr;
    if (valid_rc_q) fixed_ex_q <= fixed_rc;
  end

  // EX SEND
  // The read flags belong to the cycle after RR, which is EX for a plain op and RC for a
  // corrected one.
  logic   rf_single_ex;
  logic   rf_double_ex;
  logic   single_ex;
  logic   named_ex;
  logic   double_ex;
  ecc_t   syndrome_ex;
  xdata_t data_ex;

  assign rec_to_r1 = '{
          idx: rec_ex_q.idx,
          src_tag: rec_ex_q.src_tag,
          src_scrubbed_once: rec_ex_q.src_scrubbed_once,
          rob_idx: rec_ex_q.rob_idx,
          part: rec_ex_q.part,
          thread: rec_ex_q.thread,
          br_mask: rec_ex_q.br_mask,
          shadow: rec_ex_q.shadow
      };

  rn_port_stage #(
      .REC_W($bits(std_r1_rec_t))
  ) u_r1_stage (
      .clk               (clk),
      .rst_n             (rst_n),
      .rob_all_flush     (rob_all_flush),
      .rcv_all_kill_mask (rcv_all_kill_mask),
      .rcv_all_clear_mask(rcv_all_clear_mask),
      .rpl_all_cancel    (rpl_all_cancel),
      .rpl_all_confirm   (rpl_all_confirm),
      .prev_valid        (valid_ex_q),
      .prev_thread       (rec_to_r1.thread),
      .prev_rec          (rec_to_r1),
      .stage_load        (load_r1),
      .stage_valid_q     (valid_r1_q),
      .stage_rec_q       (rec_r1_q)
  );

  ecc_flag_t rf_ecc;
  ecc_t      rf_syndrome;
  xdata_t    rf_fixed_data;

  assign rf_ecc        = rd_fp_q ? fprf_std_ecc : prf_std_ecc;
  assign rf_syndrome   = rd_fp_q ? fprf_std_syndrome : prf_std_syndrome;
  assign rf_fixed_data = rd_fp_q ? fprf_std_fixed_data : prf_std_fixed_data;

  assign rf_single_ex  = byp_std_use_rf && rf_ecc.single_bit;
  assign rf_double_ex  = byp_std_use_rf && rf_ecc.double_bit;

  always_comb begin
    fixed_rc.ecc_single = rf_single_ex;
    fixed_rc.ecc_double = rf_double_ex;
    fixed_rc.syndrome   = rf_syndrome;
    fixed_rc.data       = byp_std_use_rf ? rf_fixed_data : byp_std_operand;
  end

  // A corrected op sends the word registered in RC and does not replay on a
  // single-bit error. It names the register only if that flip is a new one.
  assign single_ex   = !rec_ex_q.fix && rf_single_ex;
  assign double_ex   = rec_ex_q.fix ? fixed_ex_q.ecc_double : rf_double_ex;
  assign named_ex    = rec_ex_q.fix ? fixed_ex_q.ecc_single && !rec_ex_q.src_fix : rf_single_ex;
  assign syndrome_ex = rec_ex_q.fix ? fixed_ex_q.syndrome : rf_syndrome;
  assign data_ex     = rec_ex_q.fix ? fixed_ex_q.data : byp_std_operand;

  always_comb begin
    std_lsu_data.valid   = load_r1 && !perr_ex_q && !single_ex && !double_ex;
    std_lsu_data.rob_idx = rec_ex_q.rob_idx;
    std_lsu_data.data    = data_ex;
    std_lsu_data.thread  = rec_ex_q.thread;
  end

  always_comb begin
    res_r1_d.perr       = perr_ex_q;
    res_r1_d.ecc_single = single_ex;
    res_r1_d.ecc_named  = named_ex && !double_ex;
    res_r1_d.ecc_double = double_ex;
    res_r1_d.syndrome   = syndrome_ex;
    res_r1_d.data       = data_ex;
  end

  always_ff @(posedge clk) begin
    if (valid_ex_q) res_r1_q <= res_r1_d;
  end

  // R1 COMPLETE OR REVERT
  logic      live_r1;
  logic      mcheck_r1;
  logic      replay_r1;
  err_kind_e err_kind_r1;

  assign live_r1 = valid_r1_q && !thread_flushed(
      rob_all_flush, rec_r1_q.thread
  ) && !br_killed(
      rec_r1_q.br_mask, rcv_all_kill_mask
  ) && !shadow_hit(
      rec_r1_q.shadow, rpl_all_cancel
  );
  assign mcheck_r1 = res_r1_q.perr || res_r1_q.ecc_double;
  assign replay_r1 = !mcheck_r1 && res_r1_q.ecc_single;

  always_comb begin
    if (res_r1_q.perr) err_kind_r1 = ERR_PARITY;
    else if (res_r1_q.ecc_double) err_kind_r1 = ERR_ECC_DOUBLE;
    else err_kind_r1 = ERR_ECC_SINGLE;
  end

  always_comb begin
    std_rob_cmp.valid    = live_r1 && !replay_r1;
    std_rob_cmp.rob_idx  = rec_r1_q.rob_idx;
    std_rob_cmp.part     = rec_r1_q.part;
    std_rob_cmp.mcheck   = mcheck_r1;
    std_rob_cmp.dest_tag = '0;
    std_rob_cmp.data     = mcheck_r1 ? '0 : res_r1_q.data;
    std_rob_cmp.fflags   = '0;
    std_rob_cmp.thread   = rec_r1_q.thread;
  end

  // A flip read in the two cycles before the scrub's write of its register is the one that
  // the scrub corrected, so the op reissues on the normal path. A source whose notice was
  // spent keeps its fix bit, because a bit that flips back would bring the op here again.
  logic scrub_drop_r1;

  // Notice tags carry their class, so each file's notice matches only its own registers.
  assign scrub_drop_r1 = !rec_r1_q.src_scrubbed_once && (scrub_wrote(
      prf_std_scrub_notice, rec_r1_q.src_tag
  ) || scrub_wrote(
      fprf_std_scrub_notice, rec_r1_q.src_tag
  ));

  always_comb begin
    std_prt_release = '0;
    std_prt_release[0].valid = live_r1 && !replay_r1;
    std_prt_release[0].idx = rec_r1_q.idx;

    std_prt_revert = '0;
    std_prt_revert[0].valid = live_r1 && replay_r1;
    std_prt_revert[0].idx = rec_r1_q.idx;
    std_prt_revert[0].fix = scrub_drop_r1 ? '0 : FixSrc1;
  end

  // ERROR EVENT
  always_comb begin
    std_all_err                    = '0;
    std_all_err.valid              = valid_r1_q && (mcheck_r1 || replay_r1 || res_r1_q.ecc_named);
    std_all_err.kind               = err_kind_r1;
    std_all_err.replay             = replay_r1 && live_r1;
    std_all_err.part               = part_idx_t'(PART_STD);
    std_all_err.idx                = rec_r1_q.idx;
    std_all_err.tag                = res_r1_q.perr ? '0 : rec_r1_q.src_tag;
    std_all_err.syndrome           = res_r1_q.perr ? '0 : res_r1_q.syndrome;
    std_all_err.rob_idx            = rec_r1_q.rob_idx;
    std_all_err.single_valid[0]    = res_r1_q.ecc_named;
    std_all_err.single_tag[0]      = rec_r1_q.src_tag;
    std_all_err.single_syndrome[0] = res_r1_q.syndrome;
    std_all_err.thread             = rec_r1_q.thread;
  end

  // PORT CONDITIONS
  always_comb begin
    std_prt_open          = '0;
    std_prt_open.any_open = 1'b1;
  end

  // A squashed record's one source is bypassed or not yet written, so none is held
  assign std_prt_hold = '0;

endmodule
