// Assertions on the write slots and port conditions of the MDU port.
module rn_mdu_chk
  import rn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input thread_vec_t rob_all_flush,

    input sel_t                        prt_mdu_sel,
    input logic        [WBS_SLOTS-1:0] wbs_mdu_slot_busy,
    input logic        [WBS_SLOTS-1:0] mdu_wbs_slot_free,
    input port_open_t                  mdu_prt_open,
    input slot_claim_t                 exe_mdu_slot_held,

    input logic          rr_mul,
    input logic          rr_fix,
    input logic          rr_dropped_mul,
    input logic          rc_mul,
    input logic          ex_mul,
    input logic    [2:0] mul_valid_q,
    input logic          r1_valid_q,
    input thread_t       rr_thread,
    input thread_t       rc_thread,
    input thread_t       ex_thread,
    input thread_t [2:0] mul_thread,
    input thread_t       div_thread,

    input logic [NUM_THREADS-1:0] thread_gone  // flush history of rn_mdu_issue_chk
);

  logic [WBS_SLOTS-1:0] slot_owned;
  logic slot_shared;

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
    if (ex_mul) begin
      slot_shared = slot_shared || slot_owned[MUL_SLOT_OFS-2];
      slot_owned[MUL_SLOT_OFS-2] = 1'b1;
    end
    for (int stage = 0; stage < 3; stage++) begin
      if (mul_valid_q[stage]) begin
        slot_shared = slot_shared || slot_owned[MUL_SLOT_OFS-3-stage];
        slot_owned[MUL_SLOT_OFS-3-stage] = 1'b1;
      end
    end
    if (exe_mdu_slot_held.valid) begin
      slot_shared = slot_shared || slot_owned[exe_mdu_slot_held.offset];
      slot_owned[exe_mdu_slot_held.offset] = 1'b1;
    end
    if (r1_valid_q) begin
      slot_shared   = slot_shared || slot_owned[0];
      slot_owned[0] = 1'b1;
    end
  end

  a_slot_owned :
  assert property (@(posedge clk) disable iff (!rst_n) wbs_mdu_slot_busy == slot_owned);

  a_slot_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !slot_shared);

  // THREAD OF EVERY SLOT OWNER
  // A one-thread flush gives back only its own thread's slots, so every slot
  // of the other thread that is not given back for another reason moves on.
  logic [NUM_THREADS-1:0][WBS_SLOTS-1:0] thread_owned;

  always_comb begin
    thread_owned = '0;
    if ((rr_mul || rr_dropped_mul) && !rr_fix) thread_owned[rr_thread][MUL_SLOT_OFS-1] = 1'b1;
    if ((rr_mul || rr_dropped_mul) && rr_fix) thread_owned[rr_thread][MUL_FIX_SLOT_OFS-1] = 1'b1;
    if (rc_mul) thread_owned[rc_thread][MUL_FIX_SLOT_OFS-2] = 1'b1;
    if (ex_mul) thread_owned[ex_thread][MUL_SLOT_OFS-2] = 1'b1;
    for (int stage = 0; stage < 3; stage++) begin
      if (mul_valid_q[stage]) thread_owned[mul_thread[stage]][MUL_SLOT_OFS-3-stage] = 1'b1;
    end
    if (exe_mdu_slot_held.valid) thread_owned[div_thread][exe_mdu_slot_held.offset] = 1'b1;
  end

  for (genvar thread = 0; thread < NUM_THREADS; thread++) begin : g_thread
    logic gone_q;  // flushed, and no grant of this thread since

    assign gone_q = thread_gone[thread];

    a_other_thread_keeps_slots :
    assert property (@(posedge clk) disable iff (!rst_n)
      (rob_all_flush != '0) && !rob_all_flush[thread] |=>
          (($past(
        thread_owned[thread] & ~mdu_wbs_slot_free
    ) >> 1) & ~wbs_mdu_slot_busy) == '0);

    a_flushed_no_slot :
    assert property (@(posedge clk) disable iff (!rst_n) gone_q |-> thread_owned[thread] == '0);
  end

  // PORT CONDITIONS
  a_fix_multiply_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    prt_mdu_sel.valid && prt_mdu_sel.fix && prt_mdu_sel.kind.is_mul |->
        !wbs_mdu_slot_busy[MUL_FIX_SLOT_OFS] ||
        (exe_mdu_slot_held.valid &&
         (exe_mdu_slot_held.offset == WBS_OFS_W'(MUL_FIX_SLOT_OFS))));

  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {mdu_prt_open.mul_open, mdu_prt_open.mul_fix_open, mdu_prt_open.div_open}
  ));

endmodule

// The slot owners sit in both halves of the port, so the bind reaches into them.
bind rn_mdu rn_mdu_chk u_mdu_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .rob_all_flush    (rob_all_flush),
    .prt_mdu_sel      (prt_mdu_sel),
    .wbs_mdu_slot_busy(wbs_mdu_slot_busy),
    .mdu_wbs_slot_free(mdu_wbs_slot_free),
    .mdu_prt_open     (mdu_prt_open),
    .exe_mdu_slot_held(exe_mdu_slot_held),
    .rr_mul           (u_issue.rr_mul),
    .rr_fix           (u_issue.rr_fix),
    .rr_dropped_mul   (u_issue.rr_dropped_mul),
    .rc_mul           (u_issue.rc_mul),
    .ex_mul           (u_issue.ex_valid_q && u_issue.ex_is_mul),
    .mul_valid_q      (u_exec.mul_valid_q),
    .r1_valid_q       (u_exec.r1_valid_q),
    .rr_thread        (u_issue.rr_q.thread),
    .rc_thread        (u_issue.rc_q.thread),
    .ex_thread        (u_issue.ex_ctl_q.thread),
    .mul_thread       ({u_exec.mul_q[2].thread, u_exec.mul_q[1].thread, u_exec.mul_q[0].thread}),
    .div_thread       (u_exec.div_thread),
    .thread_gone      (u_issue.u_mdu_issue_chk.thread_gone_q)
);
