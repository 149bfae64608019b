// Assertions on the store-data port.
module rn_std_chk
  import rn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input thread_vec_t              rob_all_flush,
    input br_mask_t                 rcv_all_kill_mask,
    input shadow_t                  rpl_all_cancel,
    input sel_t                     prt_std_sel,
    input logic                     pld_std_rd_perr,
    input xdata_t                   byp_std_operand,
    input logic                     byp_std_use_rf,
    input rd_req_t                  std_prf_rd_req,
    input rd_req_t                  std_fprf_rd_req,
    input ecc_flag_t                prf_std_ecc,
    input xdata_t                   prf_std_fixed_data,
    input ecc_flag_t                fprf_std_ecc,
    input xdata_t                   fprf_std_fixed_data,
    input std_data_t                std_lsu_data,
    input cmp_t                     std_rob_cmp,
    input ent_release_t       [1:0] std_prt_release,
    input ent_revert_t        [1:0] std_prt_revert,
    input err_event_t               std_all_err,
    input scrub_notice_pair_t       prf_std_scrub_notice,
    input scrub_notice_pair_t       fprf_std_scrub_notice,

    input logic     valid_rr,
    input logic     fix_rr,
    input logic     valid_rc,
    input logic     fix_rc,
    input logic     fix_ex,
    input logic     load_r1,
    input br_mask_t br_mask_r1,
    input preg_t    src_tag_r1,
    input thread_t  thread_r1,
    input thread_t  thread_rr,
    input thread_t  thread_rc,
    input logic     valid_ex,
    input thread_t  thread_ex,
    input shadow_t  shadow_rr,
    input shadow_t  shadow_ex
);

  // READ OF EITHER FILE
  // The source is read from one file, and the flags of the next cycle are that file's.
  logic      read_fp_q;
  ecc_flag_t read_ecc;
  xdata_t    read_fixed;

  a_one_file :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(std_prf_rd_req.valid && std_fprf_rd_req.valid));
  a_file_by_class :
  assert property (@(posedge clk) disable iff (!rst_n) (!std_prf_rd_req.valid || !tag_is_fp(
      std_prf_rd_req.tag
  )) && (!std_fprf_rd_req.valid || tag_is_fp(
      std_fprf_rd_req.tag
  )));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_fp_q <= 1'b0;
    else read_fp_q <= std_fprf_rd_req.valid;
  end

  assign read_ecc   = read_fp_q ? fprf_std_ecc : prf_std_ecc;
  assign read_fixed = read_fp_q ? fprf_std_fixed_data : prf_std_fixed_data;

  // Data from a register with an error never leaves. A plain op reads its flags in EX and
  // its parity in RR, a corrected op its flags in RC and its parity two cycles before EX.
  a_no_send_on_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    std_lsu_data.valid && !fix_ex |->
      !(byp_std_use_rf && (read_ecc.single_bit || read_ecc.double_bit)) &&
      !$past(
      pld_std_rd_perr
  ));
  a_fix_send_clean :
  assert property (@(posedge clk) disable iff (!rst_n) std_lsu_data.valid && fix_ex |-> !$past(
      byp_std_use_rf && read_ecc.double_bit
  ) && !$past(
      pld_std_rd_perr, 2
  ));

  // A corrected op sends the word corrected in RC and ignores a single-bit error
  a_fix_send_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    std_lsu_data.valid && fix_ex |->
      std_lsu_data.data == $past(
      byp_std_use_rf ? read_fixed : byp_std_operand
  ));
  a_fix_sent :
  assert property (@(posedge clk) disable iff (!rst_n) load_r1 && fix_ex && !$past(
      byp_std_use_rf && read_ecc.double_bit
  ) && !$past(
      pld_std_rd_perr, 2
  ) |-> std_lsu_data.valid);
  a_no_fix_replay :
  assert property (@(posedge clk) disable iff (!rst_n)
    std_prt_revert[0].valid || (std_all_err.valid && std_all_err.replay) |-> !$past(
      fix_ex
  ));

  // Data is sent once, because the op completes in the next cycle unless killed or flushed
  a_send_completes :
  assert property (@(posedge clk) disable iff (!rst_n)
    std_lsu_data.valid |=> std_rob_cmp.valid && !std_rob_cmp.mcheck ||
      thread_flushed(
      rob_all_flush, thread_r1
  ) || br_killed(
      br_mask_r1, rcv_all_kill_mask
  ));

  // RC holds corrected ops only, and one op at most enters EX
  a_grant_after_fix :
  assert property (@(posedge clk) disable iff (!rst_n)
    prt_std_sel.valid && prt_std_sel.fix |=> !prt_std_sel.valid || prt_std_sel.fix);
  a_rc_only_fix :
  assert property (@(posedge clk) disable iff (!rst_n) valid_rc |-> fix_rc && $past(
      valid_rr && fix_rr
  ));
  a_one_into_ex :
  assert property (@(posedge clk) disable iff (!rst_n) !(valid_rc && valid_rr && !fix_rr));

  // An entry is either released with its completion or reverted, never both
  a_release_with_cmp :
  assert property (@(posedge clk) disable iff (!rst_n)
    std_rob_cmp.valid == std_prt_release[0].valid);
  a_release_or_revert :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(std_prt_release[0].valid && std_prt_revert[0].valid));

  // A revert is always an ECC replay of source 1 and reports its error. Source 1 gets no
  // fix bit when the scrub wrote its register in the revert cycle or the one before,
  // because the op read the flip that the scrub corrected and reissues on the normal path.
  // A grant that marked the notice of its source as spent keeps the fix bit. No grant of
  // an entry comes between its grant and its revert, so the last grant of each is kept.
  localparam int NumIdx = 1 << ENT_IDX_W;

  logic [NumIdx-1:0] grant_once_q;
  logic src_scrubbed_r1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) grant_once_q <= '0;
    else if (prt_std_sel.valid) grant_once_q[prt_std_sel.idx] <= prt_std_sel.src_scrubbed_once[0];
  end

  assign src_scrubbed_r1 =
      ((prf_std_scrub_notice[0].valid && prf_std_scrub_notice[0].tag == src_tag_r1) ||
      (prf_std_scrub_notice[1].valid && prf_std_scrub_notice[1].tag == src_tag_r1) ||
      (fprf_std_scrub_notice[0].valid && fprf_std_scrub_notice[0].tag == src_tag_r1) ||
      (fprf_std_scrub_notice[1].valid && fprf_std_scrub_notice[1].tag == src_tag_r1)) &&
      !grant_once_q[std_prt_revert[0].idx];

  a_revert_once_keeps_fix :
  assert property (@(posedge clk) disable iff (!rst_n)
    std_prt_revert[0].valid && grant_once_q[std_prt_revert[0].idx] |->
      std_prt_revert[0].fix == MAX_SRC'(1));

  a_revert_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
    std_prt_revert[0].valid |-> std_prt_revert[0].fix == (src_scrubbed_r1 ? '0 : MAX_SRC'(1)) &&
      std_all_err.valid && std_all_err.kind == ERR_ECC_SINGLE && std_all_err.replay &&
      std_all_err.single_valid == MAX_SRC'(1) && std_all_err.single_tag[0] == src_tag_r1);
  a_replay_reverts :
  assert property (@(posedge clk) disable iff (!rst_n)
    std_all_err.valid && std_all_err.replay |-> std_prt_revert[0].valid);

  // One source, so one register at most, and a parity event logs none
  a_one_register :
  assert property (@(posedge clk) disable iff (!rst_n)
    std_all_err.valid |-> !std_all_err.single_valid[1] &&
      (std_all_err.kind != ERR_ECC_SINGLE || std_all_err.single_valid[0]));
  a_parity_logs_no_register :
  assert property (@(posedge clk) disable iff (!rst_n)
    std_all_err.valid && std_all_err.kind == ERR_PARITY |->
      std_all_err.tag == '0 && std_all_err.syndrome == '0);
  a_mcheck_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
    std_rob_cmp.valid && std_rob_cmp.mcheck |-> std_all_err.valid);

  // Flush wins over a completion, release or revert in its cycle
  a_nothing_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) thread_flushed(
      rob_all_flush, thread_r1
  ) |-> !std_rob_cmp.valid && !std_prt_release[0].valid && !std_prt_revert[0].valid);

  // A flushed thread sends and completes nothing after the cycle of its
  // flush, until the partition grants that thread again.
  for (genvar thread = 0; thread < NUM_THREADS; thread++) begin : g_thread
    logic gone_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) gone_q <= 1'b0;
      else if (rob_all_flush[thread]) gone_q <= 1'b1;
      else if (prt_std_sel.valid && thread_of(prt_std_sel.thread) == thread_t'(thread))
        gone_q <= 1'b0;
    end

    a_flushed_no_send :
    assert property (@(posedge clk) disable iff (!rst_n)
      gone_q |-> !(std_lsu_data.valid && std_lsu_data.thread == thread_t'(thread)) &&
          !(std_rob_cmp.valid && std_rob_cmp.thread == thread_t'(thread)) &&
          !(std_prt_revert[0].valid && thread_r1 == thread_t'(thread)));

    a_flushed_no_record :
    assert property (@(posedge clk) disable iff (!rst_n)
      gone_q |-> !(valid_rr && thread_rr == thread_t'(thread)) &&
          !(valid_rc && thread_rc == thread_t'(thread)) &&
          !(valid_ex && thread_ex == thread_t'(thread)));
  end

  // SQUASHED READS
  // The one source of a record that a cancel squashes after its read is the speculative
  // one. It takes the register-file choice when its producer dropped its write, and the
  // word it reads is then a dead one, so the port keeps no check of it.
  c_rr_cancel_rf_read :
  cover property (@(posedge clk) disable iff (!rst_n) valid_rr && shadow_hit(
      shadow_rr, rpl_all_cancel
  ) ##1 byp_std_use_rf);
  c_ex_cancel_rf_read :
  cover property (@(posedge clk) disable iff (!rst_n) valid_ex && !fix_ex && shadow_hit(
      shadow_ex, rpl_all_cancel
  ) && byp_std_use_rf);

  // Channel 1 is never used
  a_channel_one_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !std_prt_release[1].valid && !std_prt_revert[1].valid);

endmodule

bind rn_std rn_std_chk u_std_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .rob_all_flush        (rob_all_flush),
    .rcv_all_kill_mask    (rcv_all_kill_mask),
    .rpl_all_cancel       (rpl_all_cancel),
    .prt_std_sel          (prt_std_sel),
    .pld_std_rd_perr      (pld_std_rd_perr),
    .byp_std_operand      (byp_std_operand),
    .byp_std_use_rf       (byp_std_use_rf),
    .std_prf_rd_req       (std_prf_rd_req),
    .std_fprf_rd_req      (std_fprf_rd_req),
    .prf_std_ecc          (prf_std_ecc),
    .prf_std_fixed_data   (prf_std_fixed_data),
    .fprf_std_ecc         (fprf_std_ecc),
    .fprf_std_fixed_data  (fprf_std_fixed_data),
    .std_lsu_data         (std_lsu_data),
    .std_rob_cmp          (std_rob_cmp),
    .std_prt_release      (std_prt_release),
    .std_prt_revert       (std_prt_revert),
    .std_all_err          (std_all_err),
    .prf_std_scrub_notice (prf_std_scrub_notice),
    .fprf_std_scrub_notice(fprf_std_scrub_notice),
    .valid_rr             (valid_rr_q),
    .fix_rr               (rec_rr_q.fix),
    .valid_rc             (valid_rc_q),
    .fix_rc               (rec_rc_q.fix),
    .fix_ex               (rec_ex_q.fix),
    .load_r1              (load_r1),
    .br_mask_r1           (rec_r1_q.br_mask),
    .src_tag_r1           (rec_r1_q.src_tag),
    .thread_r1            (rec_r1_q.thread),
    .thread_rr            (rec_rr_q.thread),
    .thread_rc            (rec_rc_q.thread),
    .valid_ex             (valid_ex_q),
    .thread_ex            (rec_ex_q.thread),
    .shadow_rr            (rec_rr_q.shadow),
    .shadow_ex            (rec_ex_q.shadow)
);
