// Assertions on the register read and operand check of the FP port.
module rn_fpu_issue_chk
  import rn_pkg::*;
  import rn_fpu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input thread_vec_t rob_all_flush,
    input shadow_t     rpl_all_cancel,

    input sel_t                             prt_fpu_sel,
    input rd_req_t                          fpu_prf_rd_req,
    input rd_req_t            [MAX_SRC-1:0] fpu_fprf_rd_req,
    input logic                             rr_valid_q,
    input logic                             rr_plain,
    input logic                             rr_pipe,
    input logic                             rr_dropped,
    input logic                             rc_valid_q,
    input logic                             ex_valid_q,
    input logic                             ex_fix,
    input logic                             ex_replay,
    input logic                             ex_mcheck,
    input logic               [MAX_SRC-1:0] ex_src_single,
    input logic               [MAX_SRC-1:0] ex_src_fix,
    input err_event_t                       err_d,
    input thread_t                          rr_thread,
    input thread_t                          rc_thread,
    input thread_t                          ex_thread,
    input thread_t                          revert_thread,
    input preg_t              [MAX_SRC-1:0] revert_src_tag,
    input ent_revert_t        [        1:0] fpu_prt_revert,
    input err_event_t                       fpu_all_err,
    input scrub_notice_pair_t               prf_fpu_scrub_notice,
    input scrub_notice_pair_t               fprf_fpu_scrub_notice,

    input logic                    check_valid_q,
    input logic                    ex_check_mode,
    input logic                    ex_check,
    input logic      [MAX_SRC-1:0] check_single,
    input logic                    ex_live,
    input logic                    ex_killed,
    input logic                    ex_flushed,
    input fpu_ex_t                 iss_exe_op_ex,
    input ent_hold_t               fpu_prt_hold,
    input ent_idx_t                rr_idx,
    input shadow_t                 rr_shadow,
    input shadow_t                 ex_shadow,
    input logic      [MAX_SRC-1:0] ex_src_spec,
    input preg_t     [MAX_SRC-1:0] ex_src_tag
);

  // GRANT
  a_grant_not_squashed :
  assert property (@(posedge clk) disable iff (!rst_n) prt_fpu_sel.valid |-> !thread_flushed(
      rob_all_flush, thread_of(prt_fpu_sel.thread)
  ) && !shadow_hit(
      prt_fpu_sel.shadow, rpl_all_cancel
  ));

  a_grant_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    prt_fpu_sel.valid |-> prt_fpu_sel.kind.is_mul != prt_fpu_sel.kind.is_div);

  // Only source 0 may name an integer register other than zero.
  a_grant_source_class :
  assert property (@(posedge clk) disable iff (!rst_n) prt_fpu_sel.valid |-> (tag_is_fp(
      prt_fpu_sel.src2_tag
  ) || prt_fpu_sel.src2_tag == '0) && (tag_is_fp(
      prt_fpu_sel.src3_tag
  ) || prt_fpu_sel.src3_tag == '0));

  a_dropped_grant_reads_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
    rr_dropped |-> !rr_valid_q && !rr_plain && !rr_pipe);

  // READS BY FILE
  // Each source reads exactly the file its class names.
  a_integer_read_class :
  assert property (@(posedge clk) disable iff (!rst_n) fpu_prf_rd_req.valid |-> !tag_is_fp(
      fpu_prf_rd_req.tag
  ) && rr_valid_q);

  for (genvar s = 0; s < MAX_SRC; s++) begin : g_read
    a_fp_read_class :
    assert property (@(posedge clk) disable iff (!rst_n) fpu_fprf_rd_req[s].valid |-> tag_is_fp(
        fpu_fprf_rd_req[s].tag
    ) && rr_valid_q);

    if (s == 0) begin : g_first
      a_source_read_once :
      assert property (@(posedge clk) disable iff (!rst_n)
        rr_valid_q |-> fpu_fprf_rd_req[0].valid != fpu_prf_rd_req.valid);
    end
  end

  // FLUSHED THREAD
  // The port's one flush history, which rn_fpu_chk reads as well
  logic [NUM_THREADS-1:0] thread_gone_q;  // flushed, and no grant of the thread since

  for (genvar thread = 0; thread < NUM_THREADS; thread++) begin : g_thread
    logic gone_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) thread_gone_q[thread] <= 1'b0;
      else if (rob_all_flush[thread]) thread_gone_q[thread] <= 1'b1;
      else if (prt_fpu_sel.valid && thread_of(prt_fpu_sel.thread) == thread_t'(thread))
        thread_gone_q[thread] <= 1'b0;
    end

    assign gone_q = thread_gone_q[thread];

    a_flushed_no_record :
    assert property (@(posedge clk) disable iff (!rst_n)
      gone_q |-> !(rr_valid_q && rr_thread == thread_t'(thread)) &&
          !(rc_valid_q && rc_thread == thread_t'(thread)) &&
          !(ex_valid_q && ex_thread == thread_t'(thread)));

    a_flushed_no_output :
    assert property (@(posedge clk) disable iff (!rst_n)
      gone_q |-> !(fpu_prt_revert[0].valid && revert_thread == thread_t'(thread)) &&
          !(fpu_all_err.valid && fpu_all_err.thread == thread_t'(thread)));
  end

  // CORRECTED PATH
  a_one_op_into_ex :
  assert property (@(posedge clk) disable iff (!rst_n) !(rr_plain && rc_valid_q));

  a_fix_never_replays :
  assert property (@(posedge clk) disable iff (!rst_n)
    ex_valid_q && ex_fix |-> !ex_replay && (ex_src_single == '0));

  a_fix_no_replay_event :
  assert property (@(posedge clk) disable iff (!rst_n) err_d.valid && ex_fix |-> !err_d.replay);

  a_fix_source_named_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    err_d.valid && ex_fix |-> (err_d.single_valid & ex_src_fix) == '0);

  a_single_event_names_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    err_d.valid && err_d.kind == ERR_ECC_SINGLE |-> err_d.single_valid != '0);

  a_replay_only_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    err_d.valid && err_d.replay |-> err_d.kind == ERR_ECC_SINGLE);

  // A register read by several sources is named once.
  for (genvar s = 1; s < MAX_SRC; s++) begin : g_named_once
    for (genvar t = 0; t < s; t++) begin : g_earlier
      a_register_named_once :
      assert property (@(posedge clk) disable iff (!rst_n)
        err_d.valid && err_d.single_valid[s] && err_d.single_valid[t] |->
            err_d.single_tag[s] != err_d.single_tag[t]);
    end
  end

  a_mcheck_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    ex_live && ex_mcheck && !ex_check_mode |-> err_d.valid && !err_d.replay &&
        (err_d.kind inside {ERR_ECC_DOUBLE, ERR_PARITY}));

  // REVERT
  // A revert sets the fix bit of each source found flipped in EX, except a source whose
  // register the scrub of its file wrote in the revert cycle or the one before and whose
  // notice the grant did not mark as spent.
  localparam int NumIdx = 1 << ENT_IDX_W;

  logic [NumIdx-1:0][MAX_SRC-1:0] grant_once_q;
  logic [MAX_SRC-1:0] revert_once;
  logic [MAX_SRC-1:0] revert_scrubbed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) grant_once_q <= '0;
    else if (prt_fpu_sel.valid) grant_once_q[prt_fpu_sel.idx] <= prt_fpu_sel.src_scrubbed_once;
  end

  assign revert_once = grant_once_q[fpu_prt_revert[0].idx];

  for (genvar s = 0; s < MAX_SRC; s++) begin : g_scrubbed
    scrub_notice_pair_t notice;

    assign notice = tag_is_fp(revert_src_tag[s]) ? fprf_fpu_scrub_notice : prf_fpu_scrub_notice;
    assign revert_scrubbed[s] = ((notice[0].valid && tag_idx(
        notice[0].tag
    ) == tag_idx(
        revert_src_tag[s]
    )) || (notice[1].valid && tag_idx(
        notice[1].tag
    ) == tag_idx(
        revert_src_tag[s]
    ))) && !revert_once[s];
  end

  logic [MAX_SRC-1:0] revert_found;

  assign revert_found = ex_check_mode ? check_single : ex_src_single;

  a_revert_fix :
  assert property (@(posedge clk) disable iff (!rst_n) fpu_prt_revert[0].valid |-> $past(
      revert_found
  ) != '0 && fpu_prt_revert[0].fix == ($past(
      revert_found
  ) & ~revert_scrubbed));

  a_revert_once_keeps_fix :
  assert property (@(posedge clk) disable iff (!rst_n) fpu_prt_revert[0].valid |-> ($past(
      revert_found
  ) & revert_once & ~fpu_prt_revert[0].fix) == '0);

  a_revert_live_or_held :
  assert property (@(posedge clk) disable iff (!rst_n) fpu_prt_revert[0].valid |-> $past(
      ex_live && ex_replay
  ) || (fpu_prt_hold.valid && (fpu_prt_hold.idx == fpu_prt_revert[0].idx)));

  // The units see only their own ops and a defined rounding mode, whatever
  // the payload held.
  a_unit_op_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    iss_exe_op_ex.valid |-> (iss_exe_op_ex.op.rm <= RM_RMM) && (iss_exe_op_ex.is_div ?
        (iss_exe_op_ex.op.uop inside {UOP_FDIV, UOP_FSQRT}) :
        (uop_is_fp(
      iss_exe_op_ex.op.uop
  ) && !uop_is_fp_long(
      iss_exe_op_ex.op.uop
  ))) && (iss_exe_op_ex.unit == fpu_unit_of(
      iss_exe_op_ex.op.uop
  )));

  // CHECK OF A SQUASHED OP
  a_check_nothing_executed :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_valid_q |-> !iss_exe_op_ex.valid && !iss_exe_op_ex.pipe_start &&
        !iss_exe_op_ex.div_start);

  // The check looks at final sources only. A removed op has a speculative
  // source, so it finds at most two of the three.
  a_check_final_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    ex_check |-> (check_single & ex_src_spec) == '0);

  a_check_leaves_one :
  assert property (@(posedge clk) disable iff (!rst_n)
    ex_check |-> (~ex_src_spec & {
      ex_src_tag[2] != '0, ex_src_tag[1] != '0, ex_src_tag[0] != '0
    }) != 3'b111);

  // A hold follows an op removed by a cancel in EX one cycle before, or in
  // RR two cycles before, and never a corrected-path op.
  a_hold_after_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) fpu_prt_hold.valid |-> $past(
      ex_valid_q && shadow_hit(ex_shadow, rpl_all_cancel)
  ) || $past(
      rr_valid_q && rr_plain && shadow_hit(rr_shadow, rpl_all_cancel), 2
  ));

  a_hold_plain_only :
  assert property (@(posedge clk) disable iff (!rst_n) fpu_prt_hold.valid |-> !$past(ex_fix));

  a_hold_not_killed :
  assert property (@(posedge clk) disable iff (!rst_n)
    ex_check_mode && (ex_killed || ex_flushed) |=> !fpu_prt_hold.valid);

  a_hold_with_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    fpu_prt_hold.valid |-> fpu_all_err.valid && (fpu_all_err.idx == fpu_prt_hold.idx) &&
        (fpu_all_err.kind == ERR_ECC_SINGLE) && !fpu_all_err.replay &&
        (fpu_all_err.single_valid != '0) && ((fpu_all_err.single_valid & $past(
      ex_src_spec
  )) == '0));

  a_hold_not_in_rr :
  assert property (@(posedge clk) disable iff (!rst_n)
    fpu_prt_hold.valid |-> !(rr_valid_q && (rr_idx == fpu_prt_hold.idx)));

  a_hold_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    fpu_prt_hold.valid |=> !(fpu_prt_hold.valid && (fpu_prt_hold.idx == $past(
      fpu_prt_hold.idx
  ))));

  c_check_from_rr :
  cover property (@(posedge clk) disable iff (!rst_n) check_valid_q ##1 fpu_prt_hold.valid);

  c_check_from_ex :
  cover property (@(posedge clk) disable iff (!rst_n)
    ex_valid_q && ex_check ##1 fpu_prt_hold.valid);

  c_three_sources_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) fpu_prt_revert[0].valid &&
      (fpu_prt_revert[0].fix == '1));

  a_revert_channel_one_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !fpu_prt_revert[1].valid);

  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {fpu_prt_revert[0].valid, fpu_prt_hold.valid, fpu_all_err.valid}
  ));

endmodule

bind rn_fpu_issue rn_fpu_issue_chk u_fpu_issue_chk (
    .*,
    .rr_thread     (rr_q.thread),
    .rc_thread     (rc_q.thread),
    .ex_thread     (ex_ctl_q.thread),
    .revert_thread (revert_q.thread),
    .revert_src_tag(revert_q.src_tag),
    .rr_idx        (rr_q.idx),
    .rr_shadow     (rr_q.shadow),
    .ex_shadow     (ex_ctl_q.shadow),
    .ex_src_spec   (ex_ctl_q.src_spec),
    .ex_src_tag    (ex_ctl_q.src_tag)
);
