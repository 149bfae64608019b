// Assertions on the write slots, broadcast timing and port conditions of the FP port.
module rn_fpu_chk
  import rn_pkg::*;
  import rn_fpu_pkg::*;
#(
    parameter int PIPE_STAGES = FP_EX_STAGES - 1
) (
    input logic clk,
    input logic rst_n,

    input thread_vec_t rob_all_flush,
    input br_mask_t    rcv_all_kill_mask,
    input shadow_t     rpl_all_cancel,

    input sel_t                        prt_fpu_sel,
    input logic        [WBS_SLOTS-1:0] wbs_fpu_slot_busy,
    input logic        [WBS_SLOTS-1:0] fpu_wbs_slot_free,
    input slot_claim_t                 fpu_wbs_div_claim,
    input port_open_t                  fpu_prt_open,
    input slot_claim_t                 exe_fpu_slot_held,
    input logic                        exe_fpu_div_busy,
    input bus_t                        fpu_all_bus,

    input logic                        rr_pipe,
    input logic                        rr_fix,
    input logic                        rr_dropped_pipe,
    input logic                        rc_pipe,
    input logic                        ex_pipe,
    input logic                        ex_pipe_start,
    input ent_idx_t                    ex_idx,
    input logic                        ex_fix,
    input logic      [PIPE_STAGES-1:0] pipe_valid_q,
    input logic      [PIPE_STAGES-1:0] pipe_live,
    input logic                        r1_valid_q,
    input thread_t                     rr_thread,
    input thread_t                     rc_thread,
    input thread_t                     ex_thread,
    input fpu_pipe_t [PIPE_STAGES-1:0] pipe_q,
    input thread_t                     div_thread,

    input logic [NUM_THREADS-1:0] thread_gone  // flush history of rn_fpu_issue_chk
);

  localparam int BcastStage = FP_BCAST_OFS - 3;
  localparam int DivBusyMax = 64;  // 32 cycles of a D divide, and the wait for a far slot

  logic [WBS_SLOTS-1:0] slot_owned;
  logic                 slot_shared;

  // WRITE-SLOT OWNERS
  // Every busy bit of the table belongs to exactly one pipelined op in flight,
  // the divider's claim or the op in R1. The port has one R1 record for both
  // of its write ports, so this is the uniqueness of both.
  always_comb begin
    slot_owned  = '0;
    slot_shared = 1'b0;
    if ((rr_pipe || rr_dropped_pipe) && !rr_fix) begin
      slot_shared = slot_shared || slot_owned[FP_SLOT_OFS-1];
      slot_owned[FP_SLOT_OFS-1] = 1'b1;
    end
    if ((rr_pipe || rr_dropped_pipe) && rr_fix) begin
      slot_shared = slot_shared || slot_owned[FP_FIX_SLOT_OFS-1];
      slot_owned[FP_FIX_SLOT_OFS-1] = 1'b1;
    end
    if (rc_pipe) begin
      slot_shared = slot_shared || slot_owned[FP_FIX_SLOT_OFS-2];
      slot_owned[FP_FIX_SLOT_OFS-2] = 1'b1;
    end
    if (ex_pipe) begin
      slot_shared = slot_shared || slot_owned[FP_SLOT_OFS-2];
      slot_owned[FP_SLOT_OFS-2] = 1'b1;
    end
    for (int stage = 0; stage < PIPE_STAGES; stage++) begin
      if (pipe_valid_q[stage]) begin
        slot_shared = slot_shared || slot_owned[FP_SLOT_OFS-3-stage];
        slot_owned[FP_SLOT_OFS-3-stage] = 1'b1;
      end
    end
    if (exe_fpu_slot_held.valid) begin
      slot_shared = slot_shared || slot_owned[exe_fpu_slot_held.offset];
      slot_owned[exe_fpu_slot_held.offset] = 1'b1;
    end
    if (r1_valid_q) begin
      slot_shared   = slot_shared || slot_owned[0];
      slot_owned[0] = 1'b1;
    end
  end

  a_slot_owned :
  assert property (@(posedge clk) disable iff (!rst_n) wbs_fpu_slot_busy == slot_owned);

  a_slot_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !slot_shared);

  // THREAD OF EVERY SLOT OWNER
  logic [NUM_THREADS-1:0][WBS_SLOTS-1:0] thread_owned;

  always_comb begin
    thread_owned = '0;
    if ((rr_pipe || rr_dropped_pipe) && !rr_fix) thread_owned[rr_thread][FP_SLOT_OFS-1] = 1'b1;
    if ((rr_pipe || rr_dropped_pipe) && rr_fix) thread_owned[rr_thread][FP_FIX_SLOT_OFS-1] = 1'b1;
    if (rc_pipe) thread_owned[rc_thread][FP_FIX_SLOT_OFS-2] = 1'b1;
    if (ex_pipe) thread_owned[ex_thread][FP_SLOT_OFS-2] = 1'b1;
    for (int stage = 0; stage < PIPE_STAGES; stage++) begin
      if (pipe_valid_q[stage]) thread_owned[pipe_q[stage].thread][FP_SLOT_OFS-3-stage] = 1'b1;
    end
    if (exe_fpu_slot_held.valid) thread_owned[div_thread][exe_fpu_slot_held.offset] = 1'b1;
  end

  for (genvar thread = 0; thread < NUM_THREADS; thread++) begin : g_thread
    logic gone_q;  // flushed, and no grant of this thread since

    assign gone_q = thread_gone[thread];

    a_other_thread_keeps_slots :
    assert property (@(posedge clk) disable iff (!rst_n)
      (rob_all_flush != '0) && !rob_all_flush[thread] |=>
          (($past(
        thread_owned[thread] & ~fpu_wbs_slot_free
    ) >> 1) & ~wbs_fpu_slot_busy) == '0);

    a_flushed_no_slot :
    assert property (@(posedge clk) disable iff (!rst_n) gone_q |-> thread_owned[thread] == '0);
  end

  // PORT CONDITIONS
  // A slot seven cycles ahead can only be the divider's, which a corrected op
  // takes back, so a corrected op never waits on its port.
  a_fix_open :
  assert property (@(posedge clk) disable iff (!rst_n) fpu_prt_open.mul_fix_open);

  a_fix_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    prt_fpu_sel.valid && prt_fpu_sel.fix && prt_fpu_sel.kind.is_mul |->
        !wbs_fpu_slot_busy[FP_FIX_SLOT_OFS] ||
        (exe_fpu_slot_held.valid &&
         (exe_fpu_slot_held.offset == WBS_OFS_W'(FP_FIX_SLOT_OFS))));

  // A plain pipelined op is held only by the divider's slot or a corrected
  // grant of the cycle before, never by another plain op, so short ops
  // never starve behind a stream of FMAs.
  a_plain_closed_by_div_or_fix :
  assert property (@(posedge clk) disable iff (!rst_n)
    !fpu_prt_open.mul_open |->
        (exe_fpu_slot_held.valid && (exe_fpu_slot_held.offset == WBS_OFS_W'(FP_SLOT_OFS))) ||
        $past(
      prt_fpu_sel.valid && prt_fpu_sel.fix && prt_fpu_sel.kind.is_mul
  ));

  // The divider opens again within its longest divide and a bounded wait for a slot.
  int unsigned div_busy_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) div_busy_cycles <= 0;
    else if (!exe_fpu_div_busy) div_busy_cycles <= 0;
    else div_busy_cycles <= div_busy_cycles + 1;
  end

  a_div_busy_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) div_busy_cycles <= DivBusyMax);

  a_div_open_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    prt_fpu_sel.valid && prt_fpu_sel.kind.is_div |-> !exe_fpu_div_busy);

  // BROADCAST OF A PIPELINED OP
  // The bus register loads FP_BCAST_OFS cycles after select, one more on the
  // corrected path, and the tag is on the bus in the cycle after.
  logic bus_from_pipe_q;
  logic [FP_BCAST_OFS+1:0] quiet_hist_q;  // no kill or flush, by cycles ago

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_from_pipe_q <= 1'b0;
      quiet_hist_q    <= '0;
    end else begin
      bus_from_pipe_q <= pipe_live[BcastStage];
      quiet_hist_q <= {
        quiet_hist_q[FP_BCAST_OFS:0],
        (rob_all_flush == '0) && (rcv_all_kill_mask == '0) && (rpl_all_cancel == '0)
      };
    end
  end

  a_bus_at_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
    fpu_all_bus.valid && bus_from_pipe_q |->
        ($past(
      prt_fpu_sel.valid && !prt_fpu_sel.fix && prt_fpu_sel.kind.is_mul, FP_BCAST_OFS + 1
  ) && ($past(
      prt_fpu_sel.dest_tag, FP_BCAST_OFS + 1
  ) == fpu_all_bus.tag)) || ($past(
      prt_fpu_sel.valid && prt_fpu_sel.fix && prt_fpu_sel.kind.is_mul, FP_BCAST_OFS + 2
  ) && ($past(
      prt_fpu_sel.dest_tag, FP_BCAST_OFS + 2
  ) == fpu_all_bus.tag)));

  // A plain op that started in EX1 and met no kill, flush or cancel is on the bus.
  a_bus_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      prt_fpu_sel.valid && !prt_fpu_sel.fix && prt_fpu_sel.kind.is_mul &&
          (prt_fpu_sel.dest_tag != '0),
      FP_BCAST_OFS + 1
  ) && $past(
      ex_pipe_start && !ex_fix, FP_BCAST_OFS - 1
  ) && ($past(
      ex_idx, FP_BCAST_OFS - 1
  ) == $past(
      prt_fpu_sel.idx, FP_BCAST_OFS + 1
  )) && (&quiet_hist_q[FP_BCAST_OFS:0]) |-> fpu_all_bus.valid && (fpu_all_bus.tag == $past(
      prt_fpu_sel.dest_tag, FP_BCAST_OFS + 1
  )));

  c_fix_take_back :
  cover property (@(posedge clk) disable iff (!rst_n)
    prt_fpu_sel.valid && prt_fpu_sel.mul_fix_kept && exe_fpu_slot_held.valid &&
        (exe_fpu_slot_held.offset == WBS_OFS_W'(FP_FIX_SLOT_OFS)));

  c_div_claim_near :
  cover property (@(posedge clk) disable iff (!rst_n)
    fpu_wbs_div_claim.valid && (fpu_wbs_div_claim.offset < WBS_OFS_W'(FP_SLOT_OFS)));

  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {fpu_prt_open.mul_open, fpu_prt_open.mul_fix_open, fpu_prt_open.div_open}
  ));

endmodule

// The slot owners sit in both halves of the port, so the bind reaches into them.
bind rn_fpu rn_fpu_chk u_fpu_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .rob_all_flush    (rob_all_flush),
    .rcv_all_kill_mask(rcv_all_kill_mask),
    .rpl_all_cancel   (rpl_all_cancel),
    .prt_fpu_sel      (prt_fpu_sel),
    .wbs_fpu_slot_busy(wbs_fpu_slot_busy),
    .fpu_wbs_slot_free(fpu_wbs_slot_free),
    .fpu_wbs_div_claim(fpu_wbs_div_claim),
    .fpu_prt_open     (fpu_prt_open),
    .exe_fpu_slot_held(exe_fpu_slot_held),
    .exe_fpu_div_busy (exe_fpu_div_busy),
    .fpu_all_bus      (fpu_all_bus),
    .rr_pipe          (u_issue.rr_pipe),
    .rr_fix           (u_issue.rr_fix),
    .rr_dropped_pipe  (u_issue.rr_dropped_pipe),
    .rc_pipe          (u_issue.rc_pipe),
    .ex_pipe          (u_issue.ex_valid_q && !u_issue.ex_is_div),
    .ex_pipe_start    (u_issue.pipe_start),
    .ex_idx           (u_issue.ex_ctl_q.idx),
    .ex_fix           (u_issue.ex_fix),
    .pipe_valid_q     (u_exec.pipe_valid_q),
    .pipe_live        (u_exec.pipe_live),
    .r1_valid_q       (u_exec.r1_valid_q),
    .rr_thread        (u_issue.rr_q.thread),
    .rc_thread        (u_issue.rc_q.thread),
    .ex_thread        (u_issue.ex_ctl_q.thread),
    .pipe_q           (u_exec.pipe_q),
    .thread_gone      (u_issue.u_fpu_issue_chk.thread_gone_q),
    .div_thread       (u_exec.div_thread)
);
