// Assertions on the register read and operand check of the MDU port.
module rn_mdu_issue_chk
  import rn_pkg::*;
  import rn_mdu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input thread_vec_t rob_all_flush,
    input shadow_t     rpl_all_cancel,

    input sel_t                     prt_mdu_sel,
    input logic                     rr_valid_q,
    input logic                     rr_plain,
    input logic                     rr_mul,
    input logic                     rr_dropped,
    input logic                     rc_valid_q,
    input logic                     ex_valid_q,
    input logic                     ex_fix,
    input logic                     ex_replay,
    input logic               [1:0] ex_src_single,
    input logic               [1:0] ex_src_fix,
    input err_event_t               err_d,
    input thread_t                  rr_thread,
    input thread_t                  rc_thread,
    input thread_t                  ex_thread,
    input thread_t                  revert_thread,
    input preg_t              [1:0] revert_src_tag,
    input ent_revert_t        [1:0] mdu_prt_revert,
    input err_event_t               mdu_all_err,
    input scrub_notice_pair_t       prf_mdu_scrub_notice,

    input logic            check_valid_q,
    input logic            ex_check_mode,
    input logic            ex_check,
    input logic      [1:0] check_single,
    input logic            ex_live,
    input logic            ex_killed,
    input logic            ex_flushed,
    input mdu_ex_t         iss_exe_op_ex,
    input ent_hold_t       mdu_prt_hold,
    input ent_idx_t        rr_idx,
    input shadow_t         rr_shadow,
    input shadow_t         ex_shadow,
    input logic      [1:0] ex_src_spec,
    input preg_t     [1:0] ex_src_tag
);

  // GRANT
  // The partition tests the flush and the cancel beside its pick, so the port
  // takes every grant into RR without a squash of its own.
  a_grant_not_squashed :
  assert property (@(posedge clk) disable iff (!rst_n) prt_mdu_sel.valid |-> !thread_flushed(
      rob_all_flush, thread_of(prt_mdu_sel.thread)
  ) && !shadow_hit(
      prt_mdu_sel.shadow, rpl_all_cancel
  ));

  a_grant_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    prt_mdu_sel.valid |-> prt_mdu_sel.kind.is_mul != prt_mdu_sel.kind.is_div);

  a_dropped_grant_reads_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
    rr_dropped |-> !rr_valid_q && !rr_plain && !rr_mul);

  // FLUSHED THREAD
  // Nothing of a flushed thread is left after the cycle of the flush.
  // The port's one flush history, which rn_mdu_chk reads as well
  logic [NUM_THREADS-1:0] thread_gone_q;  // flushed, and no grant of the thread since

  for (genvar thread = 0; thread < NUM_THREADS; thread++) begin : g_thread
    logic gone_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) thread_gone_q[thread] <= 1'b0;
      else if (rob_all_flush[thread]) thread_gone_q[thread] <= 1'b1;
      else if (prt_mdu_sel.valid && thread_of(prt_mdu_sel.thread) == thread_t'(thread))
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
      gone_q |-> !(mdu_prt_revert[0].valid && revert_thread == thread_t'(thread)) &&
          !(mdu_all_err.valid && mdu_all_err.thread == thread_t'(thread)));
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

  // REVERT
  // A revert sets the fix bit of each source found flipped in EX, except a source whose
  // register the scrub wrote in the revert cycle or the one before and whose notice the
  // grant did not mark as spent. No grant of an entry comes between the grant that a
  // revert belongs to and the revert, so the last grant of each entry is kept here.
  localparam int NumIdx = 1 << ENT_IDX_W;

  logic [NumIdx-1:0][1:0] grant_once_q;
  logic [1:0] revert_once;
  logic [1:0] revert_scrubbed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) grant_once_q <= '0;
    else if (prt_mdu_sel.valid) grant_once_q[prt_mdu_sel.idx] <= prt_mdu_sel.src_scrubbed_once[1:0];
  end

  assign revert_once = grant_once_q[mdu_prt_revert[0].idx];

  for (genvar s = 0; s < 2; s++) begin : g_scrubbed
    assign revert_scrubbed[s] = ((prf_mdu_scrub_notice[0].valid &&
                                  prf_mdu_scrub_notice[0].tag == revert_src_tag[s]) ||
        (prf_mdu_scrub_notice[1].valid && prf_mdu_scrub_notice[1].tag == revert_src_tag[s])) &&
        !revert_once[s];
  end

  logic [1:0] revert_found;

  assign revert_found = ex_check_mode ? check_single : ex_src_single;

  a_revert_fix :
  assert property (@(posedge clk) disable iff (!rst_n) mdu_prt_revert[0].valid |-> $past(
      revert_found
  ) != 2'b00 && mdu_prt_revert[0].fix == ($past(
      revert_found
  ) & ~revert_scrubbed));

  a_revert_once_keeps_fix :
  assert property (@(posedge clk) disable iff (!rst_n) mdu_prt_revert[0].valid |-> ($past(
      revert_found
  ) & revert_once & ~mdu_prt_revert[0].fix) == 2'b00);

  // Every revert is the replay of the op in EX a cycle before, or the revert
  // of a squashed check beside the hold of its entry.
  a_revert_live_or_held :
  assert property (@(posedge clk) disable iff (!rst_n) mdu_prt_revert[0].valid |-> $past(
      ex_live && ex_replay
  ) || (mdu_prt_hold.valid && (mdu_prt_hold.idx == mdu_prt_revert[0].idx)));

  // CHECK OF A SQUASHED OP
  // A check-only record executes nothing.
  a_check_nothing_executed :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_valid_q |-> !iss_exe_op_ex.valid && !iss_exe_op_ex.mul_start &&
        !iss_exe_op_ex.div_start);

  // A removed op always has a speculative source, and the check looks at the
  // final ones only, so it finds at most one register.
  a_check_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) ex_check |-> $onehot0(
      ~ex_src_spec & {ex_src_tag[1] != '0, ex_src_tag[0] != '0}
  ));

  // A hold follows an op removed by a cancel in EX one cycle before, or in
  // RR two cycles before, and never a corrected-path op.
  a_hold_after_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) mdu_prt_hold.valid |-> $past(
      ex_valid_q && shadow_hit(ex_shadow, rpl_all_cancel)
  ) || $past(
      rr_valid_q && rr_plain && shadow_hit(rr_shadow, rpl_all_cancel), 2
  ));

  a_hold_plain_only :
  assert property (@(posedge clk) disable iff (!rst_n) mdu_prt_hold.valid |-> !$past(ex_fix));

  a_hold_not_killed :
  assert property (@(posedge clk) disable iff (!rst_n)
    ex_check_mode && (ex_killed || ex_flushed) |=> !mdu_prt_hold.valid);

  // The event of a check names only final sources and cancels no epoch.
  a_hold_with_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    mdu_prt_hold.valid |-> mdu_all_err.valid && (mdu_all_err.idx == mdu_prt_hold.idx) &&
        (mdu_all_err.kind == ERR_ECC_SINGLE) && !mdu_all_err.replay &&
        (mdu_all_err.single_valid != 2'b00) && ((mdu_all_err.single_valid & $past(
      ex_src_spec
  )) == 2'b00));

  // A reissue granted in the cycle after an RR squash finds the flip itself,
  // so no hold names the entry that RR holds now.
  a_hold_not_in_rr :
  assert property (@(posedge clk) disable iff (!rst_n)
    mdu_prt_hold.valid |-> !(rr_valid_q && (rr_idx == mdu_prt_hold.idx)));

  a_hold_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    mdu_prt_hold.valid |=> !(mdu_prt_hold.valid && (mdu_prt_hold.idx == $past(
      mdu_prt_hold.idx
  ))));

  c_check_from_rr :
  cover property (@(posedge clk) disable iff (!rst_n) check_valid_q ##1 mdu_prt_hold.valid);

  c_check_from_ex :
  cover property (@(posedge clk) disable iff (!rst_n)
    ex_valid_q && ex_check ##1 mdu_prt_hold.valid);

  a_revert_channel_one_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !mdu_prt_revert[1].valid);

  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {mdu_prt_revert[0].valid, mdu_prt_hold.valid, mdu_all_err.valid}
  ));

endmodule

bind rn_mdu_issue rn_mdu_issue_chk u_mdu_issue_chk (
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
    .ex_src_tag    ({ex_ctl_q.src2_tag, ex_ctl_q.src1_tag})
);
