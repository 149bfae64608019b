// Assertions on one ALU port.
module rn_alu_chk
  import rn_pkg::*;
#(
    parameter logic HAS_BRANCH    = 1'b1,
    parameter int   NUM_R1_COPIES = NUM_ALU + 2
) (
    input logic clk,
    input logic rst_n,

    input thread_vec_t rob_all_flush,
    input br_mask_t rcv_all_kill_mask,
    input br_mask_t rcv_all_clear_mask,
    input shadow_t rpl_all_cancel,
    input shadow_t rpl_all_confirm,

    input sel_t                     prt_alu_sel,
    input rd_req_t            [1:0] alu_prf_rd_req,
    input logic               [1:0] alu_byp_fix,
    input pc_req_t                  alu_fe_pc_req,
    input tag_valid_t               alu_all_wb_ex,
    input wb_t                      alu_all_wb_r1,
    input cmp_t                     alu_rob_cmp,
    input br_result_t               alu_rcv_result,
    input ent_release_t       [1:0] alu_prt_release,
    input ent_revert_t        [1:0] alu_prt_revert,
    input ent_hold_t                alu_prt_hold,
    input err_event_t               alu_all_err,
    input scrub_notice_pair_t       prf_alu_scrub_notice,
    input preg_t              [1:0] r1_src_tag,

    input wb_t [NUM_R1_COPIES-1:0] alu_byp_r1_copy,

    // Read flags and sources of the EX record, for the check of a removed op
    input logic      [1:0] byp_alu_use_rf,
    input ecc_flag_t [1:0] prf_alu_ecc,
    input preg_t           ex_src1_tag,
    input preg_t           ex_src2_tag,
    input logic            ex_use_imm,

    input logic ex_from_rr,
    input logic ex_from_rc,
    input logic rc_valid_q,
    input logic ex_live,
    input logic ex_fix,
    input logic ex_br_owner,
    input logic ex_perr,
    input logic [1:0] ex_double,

    // Stage records, each as valid, thread, branch mask and shadow
    input logic     rr_valid_q,
    input thread_t  rr_thread,
    input br_mask_t rr_br_mask,
    input shadow_t  rr_shadow,
    input thread_t  rc_thread,
    input br_mask_t rc_br_mask,
    input shadow_t  rc_shadow,
    input logic     ex_valid_q,
    input thread_t  ex_thread,
    input br_mask_t ex_br_mask,
    input shadow_t  ex_shadow,
    input logic     r1_valid_q,
    input thread_t  r1_thread,
    input br_mask_t r1_br_mask,
    input shadow_t  r1_shadow
);

  // GRANT TRACKING
  // Each grant is followed on its own, RR, RC for a corrected grant, EX and
  // R1, with every kill, clear, cancel, confirm and flush applied, to know
  // whether it must reach R1. A grant moves on after it dies, with valid low,
  // so that a flush of its thread is still known in the later stages.
  typedef struct packed {
    logic       present;            // granted, live or not
    logic       valid;
    logic       gone;               // its thread was flushed while it was in flight
    logic       check;              // check-only: plain, removed by a cancel after its read
    ent_idx_t   idx;
    logic       fix;
    logic [1:0] src_fix;
    logic [1:0] src_spec;
    logic [1:0] src_scrubbed_once;
    thread_t    thread;
    br_mask_t   mask;
    shadow_t    shadow;
  } track_t;

  track_t track_rr_q;
  track_t track_rc_q;
  track_t track_ex_q;
  track_t track_r1_q;
  track_t track_rr_in;
  track_t track_rc_in;
  track_t track_ex_in;
  logic   r1_live;

  // Written apart from the package function, so that the checker does not
  // share a slip of the design.
  function automatic logic own_flush(thread_t thread);
    return (rob_all_flush & (thread_vec_t'(1) << ((NUM_THREADS > 1) ? thread : 1'b0))) != '0;
  endfunction

  function automatic logic track_dies(track_t rec);
    return own_flush(rec.thread) || (|(rec.mask & rcv_all_kill_mask)) ||
        (|(rec.shadow & rpl_all_cancel));
  endfunction

  function automatic track_t track_next(track_t rec);
    track_t next;
    next        = rec;
    next.valid  = rec.valid && !track_dies(rec);
    next.gone   = rec.gone || (rec.present && own_flush(rec.thread));
    next.mask   = rec.mask & ~rcv_all_clear_mask;
    next.shadow = rec.shadow & ~rpl_all_confirm;
    return next;
  endfunction

  // A plain record in RR or EX that a cancel removes, and no kill or flush,
  // goes on as a check-only record, and so does one already checking.
  function automatic logic turns_check(track_t rec);
    return rec.present && !rec.fix && (rec.check || (rec.valid && (|(rec.shadow & rpl_all_cancel)))) &&
        !own_flush(rec.thread) && !(|(rec.mask & rcv_all_kill_mask));
  endfunction

  // Single-bit findings of the EX check on sources final at the grant, from
  // the read flags of the port
  logic [1:0] ex_rf_source;
  logic [1:0] ex_found;  // single-bit alone on a register-file source
  logic       ex_found_single;
  logic [1:0] r1_found_q;
  logic [1:0] r1_check_found_q;

  assign ex_rf_source[0] = byp_alu_use_rf[0] && (ex_src1_tag != '0);
  assign ex_rf_source[1] = byp_alu_use_rf[1] && (ex_src2_tag != '0) && !ex_use_imm;
  assign ex_found = ex_rf_source & {prf_alu_ecc[1].single_bit, prf_alu_ecc[0].single_bit} &
      ~{prf_alu_ecc[1].double_bit, prf_alu_ecc[0].double_bit};
  assign ex_found_single = |(ex_found & ~track_ex_q.src_spec);

  always_ff @(posedge clk) begin
    r1_found_q       <= ex_found;
    r1_check_found_q <= ex_found & ~track_ex_q.src_spec;
  end

  always_comb begin
    track_rr_in = '{
        present: prt_alu_sel.valid,
        valid: prt_alu_sel.valid,
        gone: 1'b0,
        check: 1'b0,
        idx: prt_alu_sel.idx,
        fix: prt_alu_sel.fix,
        src_fix: prt_alu_sel.fix ? prt_alu_sel.src_fix : 2'b00,
        src_spec: prt_alu_sel.src_spec,
        src_scrubbed_once: prt_alu_sel.src_scrubbed_once,
        thread: thread_of(prt_alu_sel.thread),
        mask: prt_alu_sel.br_mask,
        shadow: prt_alu_sel.shadow
    };
    track_rc_in = track_rr_q;
    track_rc_in.present = track_rr_q.present && track_rr_q.fix;
    track_rc_in.check = 1'b0;
    track_rc_in.valid = track_rr_q.valid && track_rr_q.fix;
    track_ex_in = track_rc_q.present ? track_rc_q : track_rr_q;
    track_ex_in.present = track_rc_q.present || (track_rr_q.present && !track_rr_q.fix);
    track_ex_in.valid = track_ex_in.present && track_ex_in.valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_rr_q <= '0;
      track_rc_q <= '0;
      track_ex_q <= '0;
      track_r1_q <= '0;
    end else begin
      track_rr_q       <= track_next(track_rr_in);
      track_rc_q       <= track_next(track_rc_in);
      track_ex_q       <= track_next(track_ex_in);
      track_ex_q.check <= turns_check(track_ex_in);
      track_r1_q       <= track_next(track_ex_q);
      track_r1_q.check <= turns_check(track_ex_q) && ex_found_single;
    end
  end

  assign r1_live = track_r1_q.valid && !track_dies(track_r1_q);

  // ONE COMPLETION PER GRANT
  a_grant_completes :
  assert property (@(posedge clk) disable iff (!rst_n)
    r1_live |-> (alu_rob_cmp.valid || alu_prt_revert[0].valid));

  a_no_completion_without_grant :
  assert property (@(posedge clk) disable iff (!rst_n) alu_rob_cmp.valid |-> r1_live);

  a_complete_or_revert :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(alu_rob_cmp.valid && alu_prt_revert[0].valid));

  a_revert_has_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_prt_revert[0].valid |-> track_r1_q.valid);

  a_revert_after_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_prt_revert[0].valid |-> alu_all_err.valid && alu_all_err.replay);

  // ERROR EVENTS
  // A replay is a single-bit error alone, and it reverts the op unless the
  // op is killed or flushed.
  a_replay_is_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_all_err.valid && alu_all_err.replay |->
      alu_all_err.kind == ERR_ECC_SINGLE && alu_all_err.single_valid != 2'b00);

  logic replay_due;

  assign replay_due = alu_all_err.valid && alu_all_err.replay && !own_flush(
      track_r1_q.thread
  ) && !(|(track_r1_q.mask & rcv_all_kill_mask));

  a_replay_reverts :
  assert property (@(posedge clk) disable iff (!rst_n) replay_due |-> alu_prt_revert[0].valid);

  a_single_kind_names :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_all_err.valid && alu_all_err.kind == ERR_ECC_SINGLE |-> alu_all_err.single_valid != 2'b00);

  a_parity_logs_no_register :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_all_err.valid && alu_all_err.kind == ERR_PARITY |->
      alu_all_err.tag == '0 && alu_all_err.syndrome == '0);

  a_event_has_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_all_err.valid |-> track_r1_q.valid || track_r1_q.check);

  // SQUASHED CHECK
  // A check-only record in R1 that found a single-bit error holds its entry,
  // reverts it with fix bits on channel 1 unless it is killed or flushed, and
  // reports the registers without a replay. All three drop when RR holds a
  // new grant of the same entry.
  logic r1_regrant;
  logic r1_check_due;

  assign r1_regrant   = track_rr_q.present && (track_rr_q.idx == track_r1_q.idx);
  assign r1_check_due = track_r1_q.check && !r1_regrant;

  a_check_holds :
  assert property (@(posedge clk) disable iff (!rst_n) alu_prt_hold.valid == r1_check_due);

  a_check_hold_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_prt_hold.valid |-> alu_prt_hold.idx == track_r1_q.idx);

  a_check_reverts :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_prt_revert[1].valid == (r1_check_due && !own_flush(
      track_r1_q.thread
  ) && !(|(track_r1_q.mask & rcv_all_kill_mask))));

  a_check_revert_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_prt_revert[1].valid |-> alu_prt_revert[1].idx == track_r1_q.idx);

  a_check_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    r1_check_due |-> alu_all_err.valid && !alu_all_err.replay &&
      alu_all_err.kind == ERR_ECC_SINGLE && alu_all_err.single_valid != 2'b00 &&
      alu_all_err.idx == track_r1_q.idx);

  // A check names no source that was woken under an unresolved shadow.
  a_check_final_sources :
  assert property (@(posedge clk) disable iff (!rst_n)
    r1_check_due |-> (alu_prt_revert[1].fix & track_r1_q.src_spec) == 2'b00 &&
      (alu_all_err.single_valid & track_r1_q.src_spec) == 2'b00);

  a_check_regrant_drops :
  assert property (@(posedge clk) disable iff (!rst_n)
    track_r1_q.check && r1_regrant |-> !alu_all_err.valid && !alu_prt_revert[1].valid);

  // A check-only record executes nothing.
  a_check_no_early_tag :
  assert property (@(posedge clk) disable iff (!rst_n) track_ex_q.check |-> !alu_all_wb_ex.valid);

  a_check_no_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    track_r1_q.check |-> !alu_all_wb_r1.valid && !alu_rob_cmp.valid && !alu_rcv_result.valid &&
      !alu_prt_release[0].valid && !alu_prt_revert[0].valid);

  // A corrected op takes no check record.
  a_check_plain_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_prt_hold.valid || alu_prt_revert[1].valid |-> !track_r1_q.fix);

  // CORRECTED PATH
  // RC holds only corrected grants, and EX takes at most one op per cycle.
  a_rc_only_fix :
  assert property (@(posedge clk) disable iff (!rst_n) rc_valid_q |-> track_rc_q.valid);

  a_fix_takes_rc :
  assert property (@(posedge clk) disable iff (!rst_n) track_rc_q.valid |-> rc_valid_q);

  a_one_into_ex :
  assert property (@(posedge clk) disable iff (!rst_n) !(ex_from_rr && ex_from_rc));

  a_bypass_told_fix :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_prf_rd_req[0].valid |-> alu_byp_fix == {2{track_rr_q.fix}});

  // A corrected op neither reverts nor reports a single-bit error.
  a_fix_no_revert :
  assert property (@(posedge clk) disable iff (!rst_n) alu_prt_revert[0].valid |-> !track_r1_q.fix);

  // A flip that sent the op to the corrected path is not named again.
  a_fix_no_replay :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_all_err.valid && track_r1_q.fix |-> !alu_all_err.replay &&
      (alu_all_err.single_valid & track_r1_q.src_fix) == 2'b00);

  // A revert names a flipped source, but sets no fix bit on a source whose register the
  // scrub wrote in the revert cycle or the one before, unless the grant said that the
  // notice of that source was spent. Such a source always keeps its fix bit.
  logic [1:0] r1_scrubbed;

  for (genvar s = 0; s < 2; s++) begin : g_scrubbed
    assign r1_scrubbed[s] = ((prf_alu_scrub_notice[0].valid &&
                              prf_alu_scrub_notice[0].tag == r1_src_tag[s]) ||
        (prf_alu_scrub_notice[1].valid && prf_alu_scrub_notice[1].tag == r1_src_tag[s])) &&
        !track_r1_q.src_scrubbed_once[s];
  end

  a_revert_fix_found :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_prt_revert[0].valid |-> alu_prt_revert[0].fix == (r1_found_q & ~r1_scrubbed));

  a_check_revert_fix_found :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_prt_revert[1].valid |-> alu_prt_revert[1].fix == (r1_check_found_q & ~r1_scrubbed));

  a_revert_once_keeps_fix :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_prt_revert[0].valid |->
      (r1_found_q & track_r1_q.src_scrubbed_once & ~alu_prt_revert[0].fix) == 2'b00);

  a_check_revert_once_keeps_fix :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_prt_revert[1].valid |->
      (r1_check_found_q & track_r1_q.src_scrubbed_once & ~alu_prt_revert[1].fix) == 2'b00);

  c_revert_once_in_scrub_window :
  cover property (@(posedge clk) disable iff (!rst_n)
    alu_prt_revert[0].valid && (alu_prt_revert[0].fix & track_r1_q.src_scrubbed_once) != 2'b00 &&
      (prf_alu_scrub_notice[0].valid || prf_alu_scrub_notice[1].valid));

  a_revert_names_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_prt_revert[0].valid |-> (alu_prt_revert[0].fix | r1_scrubbed) != 2'b00);

  a_revert_not_scrubbed :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_prt_revert[0].valid |-> (alu_prt_revert[0].fix & r1_scrubbed) == 2'b00);

  a_check_revert_names_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_prt_revert[1].valid |-> (alu_prt_revert[1].fix | r1_scrubbed) != 2'b00);

  a_check_revert_not_scrubbed :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_prt_revert[1].valid |-> (alu_prt_revert[1].fix & r1_scrubbed) == 2'b00);

  // RELEASE AND WRITE FOLLOW COMPLETION
  a_release_with_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_prt_release[0].valid == alu_rob_cmp.valid);

  // A write goes with a completion, except that an op killed or flushed in
  // R1 still writes. No op writes after the cycle it is removed in.
  a_write_with_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_rob_cmp.valid && alu_rob_cmp.dest_tag != '0 |->
      alu_all_wb_r1.valid && alu_all_wb_r1.tag == alu_rob_cmp.dest_tag);

  a_write_has_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_all_wb_r1.valid |-> track_r1_q.valid && !(|(track_r1_q.shadow & rpl_all_cancel)) &&
      alu_all_wb_r1.tag != '0 && !alu_prt_revert[0].valid);

  a_release_channel_one_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !alu_prt_release[1].valid);

  a_mcheck_writes_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_rob_cmp.valid && alu_rob_cmp.mcheck |-> alu_rob_cmp.data == '0);

  // R1 COPIES
  // Every copy equals the write record from the first EX record on, when the
  // data flops of both have loaded.
  logic r1_loaded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) r1_loaded_q <= 1'b0;
    else if (ex_valid_q) r1_loaded_q <= 1'b1;
  end

  for (genvar k = 0; k < NUM_R1_COPIES; k++) begin : g_r1_copy
    a_copy_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
      alu_byp_r1_copy[k].valid == alu_all_wb_r1.valid);

    a_copy_fields :
    assert property (@(posedge clk) disable iff (!rst_n)
      r1_loaded_q |-> alu_byp_r1_copy[k].tag == alu_all_wb_r1.tag &&
        alu_byp_r1_copy[k].data == alu_all_wb_r1.data);
  end

  // BRANCH RESULTS
  if (!HAS_BRANCH) begin : g_no_branch
    a_branch_only_on_branch_alu :
    assert property (@(posedge clk) disable iff (!rst_n) !alu_rcv_result.valid);
  end else begin : g_branch
    // A corrected branch resolves unless it saw a double-bit or parity error.
    a_fix_resolves_clean :
    assert property (@(posedge clk) disable iff (!rst_n)
      ex_live && ex_fix && ex_br_owner |=> alu_rcv_result.valid == !$past(
        ex_perr || (|ex_double)
    ));
  end

  a_branch_has_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_rcv_result.valid |-> track_r1_q.valid &&
      (!alu_all_err.valid || alu_all_err.kind == ERR_ECC_SINGLE && !alu_all_err.replay));

  // THREAD OF EVERY RECORD THAT LEAVES
  a_thread_of_pc_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_fe_pc_req.valid |-> alu_fe_pc_req.thread == track_rr_in.thread);

  a_thread_of_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_rob_cmp.valid |-> alu_rob_cmp.thread == track_r1_q.thread);

  a_thread_of_resolution :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_rcv_result.valid |-> alu_rcv_result.thread == track_r1_q.thread);

  a_thread_of_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_all_err.valid |-> alu_all_err.thread == track_r1_q.thread);

  // NOTHING OF A FLUSHED THREAD AFTER ITS FLUSH
  // The flush is the registered copy, so gone covers every cycle after f+1.
  // An op in R1 in the flush cycle itself still writes, and its R2 copy is
  // not checked because the register file already holds that value.
  a_flushed_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) alu_all_wb_r1.valid |-> !track_r1_q.gone);

  a_flushed_no_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_rob_cmp.valid || alu_prt_release[0].valid || alu_prt_revert[0].valid ||
      alu_prt_revert[1].valid || alu_prt_hold.valid |-> !track_r1_q.gone);

  a_flushed_no_resolution :
  assert property (@(posedge clk) disable iff (!rst_n) alu_rcv_result.valid |-> !track_r1_q.gone);

  a_flushed_no_error :
  assert property (@(posedge clk) disable iff (!rst_n) alu_all_err.valid |-> !track_r1_q.gone);

  a_flushed_no_early_tag :
  assert property (@(posedge clk) disable iff (!rst_n) alu_all_wb_ex.valid |-> !track_ex_q.gone);

  a_flushed_no_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_prf_rd_req[0].valid || alu_prf_rd_req[1].valid |-> !track_rr_q.gone);

  // THE OTHER THREAD KEEPS ITS RECORDS
  // After a flush every stage holds exactly the live grants of the tracker,
  // which drops only the flushed thread's, with the same kill, clear, cancel
  // and confirm as any other cycle.
  function automatic logic stage_matches(logic valid, thread_t thread, br_mask_t mask,
                                         shadow_t shadow, track_t rec);
    return valid == rec.valid &&
        (!valid || (thread == rec.thread && mask == rec.mask && shadow == rec.shadow));
  endfunction

  logic rr_matches;
  logic rc_matches;
  logic ex_matches;
  logic r1_matches;
  logic flush_q;

  assign rr_matches = stage_matches(rr_valid_q, rr_thread, rr_br_mask, rr_shadow, track_rr_q);
  assign rc_matches = stage_matches(rc_valid_q, rc_thread, rc_br_mask, rc_shadow, track_rc_q);
  assign ex_matches = stage_matches(ex_valid_q, ex_thread, ex_br_mask, ex_shadow, track_ex_q);
  assign r1_matches = stage_matches(r1_valid_q, r1_thread, r1_br_mask, r1_shadow, track_r1_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) flush_q <= 1'b0;
    else flush_q <= |rob_all_flush;
  end

  a_flush_keeps_other_rr :
  assert property (@(posedge clk) disable iff (!rst_n) flush_q |-> rr_matches);

  a_flush_keeps_other_rc :
  assert property (@(posedge clk) disable iff (!rst_n) flush_q |-> rc_matches);

  a_flush_keeps_other_ex :
  assert property (@(posedge clk) disable iff (!rst_n) flush_q |-> ex_matches);

  a_flush_keeps_other_r1 :
  assert property (@(posedge clk) disable iff (!rst_n) flush_q |-> r1_matches);

  // KNOWN CONTROL
  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        alu_rob_cmp.valid,
        alu_all_wb_r1.valid,
        alu_rcv_result.valid,
        alu_all_err.valid,
        alu_prt_release[0].valid,
        alu_prt_revert[0].valid,
        alu_prt_revert[1].valid,
        alu_prt_hold.valid,
        alu_byp_fix
      }
  ));

endmodule

bind rn_alu rn_alu_chk #(
    .HAS_BRANCH   (HAS_BRANCH),
    .NUM_R1_COPIES(NUM_R1_COPIES)
) u_alu_chk (
    .*,
    .ex_fix     (ex_ctl_q.fix),
    .ex_src1_tag(ex_ctl_q.src1_tag),
    .ex_src2_tag(ex_ctl_q.src2_tag),
    .ex_use_imm (ex_q.payload.use_imm),
    .r1_src_tag (r1_q.src_tag),
    .ex_br_owner(ex_q.payload.br_owner),
    .ex_perr    (ex_q.perr),
    .ex_double  (ex_q.double_bit),
    .rr_thread  (rr_q.thread),
    .rr_br_mask (rr_q.br_mask),
    .rr_shadow  (rr_q.shadow),
    .rc_thread  (rc_ctl_q.thread),
    .rc_br_mask (rc_ctl_q.br_mask),
    .rc_shadow  (rc_ctl_q.shadow),
    .ex_thread  (ex_ctl_q.thread),
    .ex_br_mask (ex_ctl_q.br_mask),
    .ex_shadow  (ex_ctl_q.shadow),
    .r1_thread  (r1_ctl_q.thread),
    .r1_br_mask (r1_ctl_q.br_mask),
    .r1_shadow  (r1_ctl_q.shadow)
);
