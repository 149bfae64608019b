// Assertions on the MDU port.
module rn_mdu_chk
  import rn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input thread_vec_t rob_all_flush,
    input br_mask_t    rcv_all_kill_mask,
    input shadow_t     rpl_all_cancel,

    input sel_t                        prt_mdu_sel,
    input logic        [WBS_SLOTS-1:0] wbs_mdu_slot_busy,
    input logic        [WBS_SLOTS-1:0] mdu_wbs_slot_free,
    input logic                        rr_valid_q,
    input logic                        rr_plain,
    input logic                        rr_mul,
    input logic                        rr_fix,
    input logic                        rr_dropped,
    input logic                        rr_dropped_mul,
    input logic                        rc_valid_q,
    input logic                        rc_mul,
    input logic                        ex_valid_q,
    input logic                        ex_is_mul,
    input logic                        ex_fix,
    input logic                        ex_replay,
    input logic        [          1:0] ex_src_single,
    input logic        [          1:0] ex_src_fix,
    input logic                        ex_killed,
    input err_event_t                  err_d,
    input logic        [          2:0] mul_valid_q,
    input logic                        r1_valid_q,
    input logic                        r1_killed,
    input slot_claim_t                 div_slot_held,
    input logic                        div_slot_taken,

    input logic               [2:0] mul_live,
    input thread_t                  div_thread,
    input thread_t                  rr_thread,
    input thread_t                  rc_thread,
    input thread_t                  ex_thread,
    input thread_t            [2:0] mul_thread,
    input thread_t                  r1_thread,
    input thread_t                  revert_thread,
    input logic                     div_last,
    input logic                     div_launch,
    input logic                     div_busy,
    input logic                     div_start,
    input bus_t                     mdu_all_bus,
    input tag_valid_t               mdu_all_wb_ex,
    input wb_t                      mdu_all_wb_r1,
    input wb_t                      mdu_all_wb_r2,
    input cmp_t                     mdu_rob_cmp,
    input ent_release_t       [1:0] mdu_prt_release,
    input ent_revert_t        [1:0] mdu_prt_revert,
    input port_open_t               mdu_prt_open,
    input err_event_t               mdu_all_err,
    input scrub_notice_pair_t       prf_mdu_scrub_notice,
    input preg_t              [1:0] revert_src_tag
);

  logic quiet;
  logic [WBS_SLOTS-1:0] slot_owned;
  logic slot_shared;

  assign quiet = (rob_all_flush == '0) && (rcv_all_kill_mask == '0);

  // WRITE-SLOT OWNERS
  // Every busy bit of the table belongs to exactly one multiply in flight,
  // the divider's claim or the op in R1, and every one of those holds its bit.
  always_comb begin
    slot_owned  = '0;
    slot_shared = 1'b0;
    // A grant dropped by the late kill holds its slot until the end of RR
    if ((rr_mul || rr_dropped_mul) && !rr_fix) begin
      slot_shared = slot_shared || slot_owned[MUL_SLOT_OFS-1];
      slot_owned[MUL_SLOT_OFS-1] = 1'b1;
    end
    if ((rr_mul || rr_dropped_mul) && rr_fix) begin
      slot_shared = slot_shared || slot_owned[MUL_FIX_SLOT_OFS-1];
      slot_owned[MUL_FIX_SLOT_OFS-1] = 1'b1;
    end
    if (rc_mul) begin
      slot_shared = slot_shared || slot_owned[MUL_FIX_SLOT_OFS-2];
      slot_owned[MUL_FIX_SLOT_OFS-2] = 1'b1;
    end
    if (ex_valid_q && ex_is_mul) begin
      slot_shared = slot_shared || slot_owned[MUL_SLOT_OFS-2];
      slot_owned[MUL_SLOT_OFS-2] = 1'b1;
    end
    for (int stage = 0; stage < 3; stage++) begin
      if (mul_valid_q[stage]) begin
        slot_shared = slot_shared || slot_owned[MUL_SLOT_OFS-3-stage];
        slot_owned[MUL_SLOT_OFS-3-stage] = 1'b1;
      end
    end
    if (div_slot_held.valid) begin
      slot_shared = slot_shared || slot_owned[div_slot_held.offset];
      slot_owned[div_slot_held.offset] = 1'b1;
    end
    if (r1_valid_q) begin
      slot_shared   = slot_shared || slot_owned[0];
      slot_owned[0] = 1'b1;
    end
  end

  // THREAD OF EVERY SLOT OWNER
  // A one-thread flush gives back only its own thread's slots, so every slot
  // of the other thread that is not given back for another reason moves on.
  logic [NUM_THREADS-1:0][WBS_SLOTS-1:0] thread_owned;

  always_comb begin
    thread_owned = '0;
    if ((rr_mul || rr_dropped_mul) && !rr_fix) thread_owned[rr_thread][MUL_SLOT_OFS-1] = 1'b1;
    if ((rr_mul || rr_dropped_mul) && rr_fix) thread_owned[rr_thread][MUL_FIX_SLOT_OFS-1] = 1'b1;
    if (rc_mul) thread_owned[rc_thread][MUL_FIX_SLOT_OFS-2] = 1'b1;
    if (ex_valid_q && ex_is_mul) thread_owned[ex_thread][MUL_SLOT_OFS-2] = 1'b1;
    for (int stage = 0; stage < 3; stage++) begin
      if (mul_valid_q[stage]) thread_owned[mul_thread[stage]][MUL_SLOT_OFS-3-stage] = 1'b1;
    end
    if (div_slot_held.valid) thread_owned[div_thread][div_slot_held.offset] = 1'b1;
  end

  // Thread of the tag on the bus, launched in the cycle before
  thread_t bus_thread_q;
  thread_t wb_ex_thread;

  always_ff @(posedge clk) begin
    bus_thread_q <= mul_valid_q[0] ? mul_thread[0] : div_thread;
  end

  assign wb_ex_thread = mul_valid_q[2] ? mul_thread[2] : div_thread;

  for (genvar thread = 0; thread < NUM_THREADS; thread++) begin : g_thread
    logic gone_q;  // flushed, and no grant of this thread since

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) gone_q <= 1'b0;
      else if (rob_all_flush[thread]) gone_q <= 1'b1;
      else if (prt_mdu_sel.valid && thread_of(prt_mdu_sel.thread) == thread_t'(thread))
        gone_q <= 1'b0;
    end

    a_other_thread_keeps_slots :
    assert property (@(posedge clk) disable iff (!rst_n)
      (rob_all_flush != '0) && !rob_all_flush[thread] |=>
          (($past(
        thread_owned[thread] & ~mdu_wbs_slot_free
    ) >> 1) & ~wbs_mdu_slot_busy) == '0);

    // Nothing of a flushed thread is left after the cycle of the flush
    a_flushed_no_record :
    assert property (@(posedge clk) disable iff (!rst_n)
      gone_q |-> thread_owned[thread] == '0 &&
          !(rr_valid_q && rr_thread == thread_t'(thread)) &&
          !(rc_valid_q && rc_thread == thread_t'(thread)) &&
          !(ex_valid_q && ex_thread == thread_t'(thread)) &&
          !(div_busy && div_thread == thread_t'(thread)) &&
          !(r1_valid_q && r1_thread == thread_t'(thread)));

    a_flushed_no_output :
    assert property (@(posedge clk) disable iff (!rst_n)
      gone_q |-> !(mdu_rob_cmp.valid && mdu_rob_cmp.thread == thread_t'(thread)) &&
          !(mdu_all_wb_r1.valid && r1_thread == thread_t'(thread)) &&
          !(mdu_prt_revert[0].valid && revert_thread == thread_t'(thread)) &&
          !(mdu_all_err.valid && mdu_all_err.thread == thread_t'(thread)));

    a_flushed_no_broadcast :
    assert property (@(posedge clk) disable iff (!rst_n)
      gone_q |-> !(mdu_all_bus.valid && bus_thread_q == thread_t'(thread)) &&
          !(mdu_all_wb_ex.valid && wb_ex_thread == thread_t'(thread)));
  end

  a_slot_owned :
  assert property (@(posedge clk) disable iff (!rst_n) wbs_mdu_slot_busy == slot_owned);

  a_slot_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !slot_shared);

  a_fix_multiply_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    prt_mdu_sel.valid && prt_mdu_sel.fix && prt_mdu_sel.kind.is_mul |->
        !wbs_mdu_slot_busy[MUL_FIX_SLOT_OFS] ||
        (div_slot_held.valid && (div_slot_held.offset == WBS_OFS_W'(MUL_FIX_SLOT_OFS))));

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

  // KILL AND FLUSH INSIDE THEIR CYCLE
  // Both clear valid bits and completions and leave the register-file write alone.
  a_killed_r1_still_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
    r1_valid_q && (mdu_all_wb_r1.tag != '0) |-> mdu_all_wb_r1.valid);

  a_killed_r1_no_completion :
  assert property (@(posedge clk) disable iff (!rst_n) r1_killed |-> !mdu_rob_cmp.valid);

  a_killed_r1_no_later_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    r1_valid_q && r1_killed |=> !mdu_all_wb_r2.valid);

  a_dropped_grant_reads_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
    rr_dropped |-> !rr_valid_q && !rr_plain && !rr_mul);

  a_killed_ex_no_launch :
  assert property (@(posedge clk) disable iff (!rst_n) ex_killed |=> !mul_valid_q[0]);

  // ONE WRITER PER R1 SLOT
  a_single_r1_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(mul_valid_q[2] && div_last));

  // DIVIDER TIMING
  // A launch needs a divide that entered the divider in an earlier cycle,
  // which puts it no earlier than S+3.
  a_divide_launch_late :
  assert property (@(posedge clk) disable iff (!rst_n) div_launch |-> div_busy);

  a_divide_start_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) div_start |-> !div_busy);

  // BROADCAST AHEAD OF THE WRITE
  a_write_follows_bus :
  assert property (@(posedge clk) disable iff (!rst_n) mdu_all_wb_r1.valid |-> $past(
      mdu_all_bus.valid, 2
  ) && ($past(
      mdu_all_bus.tag, 2
  ) == mdu_all_wb_r1.tag));

  a_bus_reaches_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mdu_all_bus.valid && quiet) ##1 quiet ##1 quiet |->
        mdu_all_wb_r1.valid && (mdu_all_wb_r1.tag == $past(
      mdu_all_bus.tag, 2
  )));

  a_wb_ex_before_write :
  assert property (@(posedge clk) disable iff (!rst_n) mdu_all_wb_r1.valid |-> $past(
      mdu_all_wb_ex.valid
  ) && ($past(
      mdu_all_wb_ex.tag
  ) == mdu_all_wb_r1.tag));

  a_bus_shadow_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    mdu_all_bus.valid |-> mdu_all_bus.shadow == '0);

  // COMPLETION
  a_release_with_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
    mdu_prt_release[0].valid == mdu_rob_cmp.valid);

  a_channel_one_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !mdu_prt_release[1].valid && !mdu_prt_revert[1].valid);

  // A revert sets the fix bit of each source found flipped in EX, except a source whose
  // register the scrub wrote in the revert cycle or the one before.
  logic [1:0] revert_scrubbed;

  for (genvar s = 0; s < 2; s++) begin : g_scrubbed
    assign revert_scrubbed[s] = (prf_mdu_scrub_notice[0].valid &&
                                 prf_mdu_scrub_notice[0].tag == revert_src_tag[s]) ||
        (prf_mdu_scrub_notice[1].valid && prf_mdu_scrub_notice[1].tag == revert_src_tag[s]);
  end

  a_revert_fix :
  assert property (@(posedge clk) disable iff (!rst_n) mdu_prt_revert[0].valid |-> $past(
      ex_src_single
  ) != 2'b00 && mdu_prt_revert[0].fix == ($past(
      ex_src_single
  ) & ~revert_scrubbed));

  a_mcheck_writes_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    mdu_rob_cmp.valid && mdu_rob_cmp.mcheck |-> mdu_rob_cmp.data == '0);

  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        mdu_rob_cmp.valid,
        mdu_all_wb_r1.valid,
        mdu_all_bus.valid,
        mdu_all_wb_ex.valid,
        mdu_prt_revert[0].valid,
        mdu_prt_open.mul_open,
        mdu_prt_open.div_open
      }
  ));

endmodule

bind rn_mdu rn_mdu_chk u_mdu_chk (
    .*,
    .rr_thread     (rr_q.thread),
    .rc_thread     (rc_q.thread),
    .ex_thread     (ex_ctl_q.thread),
    .mul_thread    ({mul_q[2].thread, mul_q[1].thread, mul_q[0].thread}),
    .r1_thread     (r1_q.thread),
    .revert_thread (revert_q.thread),
    .revert_src_tag(revert_q.src_tag)
);
