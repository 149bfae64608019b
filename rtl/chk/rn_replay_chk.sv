// Assertions on the load tracker and the epochs.
module rn_replay_chk
  import rn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input thread_vec_t rob_all_flush,

    input sel_t           [          1:0] prt_rpl_agu_sel,
    input logic           [          1:0] agu_rpl_reserve,
    input ent_count_t     [          1:0] prt_rpl_kept_count,
    input logic           [          1:0] prt_rpl_fresh,
    input logic           [          1:0] rpl_agu_load_open,
    input logic           [          1:0] agu_rpl_slot_req,
    input thread_t        [          1:0] agu_rpl_slot_thread,
    input ld_slot_grant_t [          1:0] rpl_agu_slot_grant,
    input ld_resolve_t    [          1:0] agu_rpl_resolve,
    input epoch_t                         rpl_prt_epoch,
    input err_event_t     [NUM_PARTS-1:0] port_rpl_err,
    input shadow_t                        rpl_all_cancel,
    input shadow_t                        rpl_all_confirm,

    input logic [NUM_LD_TRACK-1:0]                   slot_granted,
    input logic [             2:0][NUM_LD_TRACK-1:0] slot_held
);

  typedef logic [NUM_LD_TRACK-1:0] slot_vec_t;

  // SLOT THREADS
  // Kept here from the grants, apart from the tracker's own copy
  thread_t   [NUM_LD_TRACK-1:0] owner_q;
  slot_vec_t                    owner_flushed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q <= '0;
    end else begin
      for (int s = 0; s < NUM_LD_TRACK; s++) begin
        if (rpl_agu_slot_grant[0].valid && agu_rpl_slot_req[0] && rpl_agu_slot_grant[0].slot == s) begin
          owner_q[s] <= thread_of(agu_rpl_slot_thread[0]);
        end
        if (rpl_agu_slot_grant[1].valid && agu_rpl_slot_req[1] && rpl_agu_slot_grant[1].slot == s) begin
          owner_q[s] <= thread_of(agu_rpl_slot_thread[1]);
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_LD_TRACK; s++)
    owner_flushed[s] = thread_flushed(rob_all_flush, owner_q[s]);
  end

  // LOAD WINDOW
  // Counted per thread, and a flush of a thread drops only that thread's loads. A corrected
  // load counts in the cycle after its select, where its slot is placed. Selects of a
  // flushed thread in its flush cycle are dropped in RR and count nothing.
  logic      [NUM_THREADS-1:0][1:0] plain_now;
  logic      [NUM_THREADS-1:0][1:0] fix_now;
  logic      [NUM_THREADS-1:0][1:0] fix_q;
  logic      [NUM_THREADS-1:0][2:0] loads_now;
  logic      [NUM_THREADS-1:0][2:0] loads_q     [3];
  logic      [NUM_THREADS-1:0][1:0] req_now;
  logic      [NUM_THREADS-1:0][1:0] req_q       [3];
  slot_vec_t                        alloc_q     [3];
  logic      [            1:0]      age_q;
  int                               loads_total;
  int                               req_total;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      plain_now[t] = '0;
      fix_now[t]   = '0;
      req_now[t]   = '0;
      for (int g = 0; g < 2; g++) begin
        if (prt_rpl_agu_sel[g].valid && prt_rpl_agu_sel[g].kind.is_load && thread_of(
                prt_rpl_agu_sel[g].thread
            ) == thread_t'(t)) begin
          if (prt_rpl_agu_sel[g].fix) fix_now[t] = fix_now[t] + 2'd1;
          else plain_now[t] = plain_now[t] + 2'd1;
        end
        if (agu_rpl_slot_req[g] && thread_of(agu_rpl_slot_thread[g]) == thread_t'(t)) begin
          req_now[t] = req_now[t] + 2'd1;
        end
      end
      loads_now[t] = rob_all_flush[t] ? 3'd0 : 3'(plain_now[t]) + 3'(fix_q[t]);
    end
  end

  always_comb begin
    loads_total = 0;
    req_total   = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      loads_total += 32'(loads_now[t]) + 32'(loads_q[0][t]) + 32'(loads_q[1][t]) + 32'(loads_q[2][t]);
      req_total += 32'(req_now[t]) + 32'(req_q[0][t]) + 32'(req_q[1][t]) + 32'(req_q[2][t]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_q   <= '0;
      loads_q <= '{default: '0};
      req_q   <= '{default: '0};
      alloc_q <= '{default: '0};
      age_q   <= '0;
    end else begin
      if (age_q != 2'd3) begin
        age_q <= age_q + 2'd1;
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        fix_q[t]      <= rob_all_flush[t] ? '0 : fix_now[t];
        loads_q[0][t] <= rob_all_flush[t] ? '0 : loads_now[t];
        loads_q[1][t] <= rob_all_flush[t] ? '0 : loads_q[0][t];
        loads_q[2][t] <= rob_all_flush[t] ? '0 : loads_q[1][t];
        req_q[0][t]   <= rob_all_flush[t] ? '0 : req_now[t];
        req_q[1][t]   <= rob_all_flush[t] ? '0 : req_q[0][t];
        req_q[2][t]   <= rob_all_flush[t] ? '0 : req_q[1][t];
      end
      alloc_q[0] <= slot_granted;
      alloc_q[1] <= alloc_q[0] & ~owner_flushed;
      alloc_q[2] <= alloc_q[1] & ~owner_flushed;
    end
  end

  // SLOTS
  a_loads_within_slots :
  assert property (@(posedge clk) disable iff (!rst_n) loads_total <= NUM_LD_TRACK);

  // Loads in A+1 to A+4 hold slots, and no more of them than there are slots.
  a_holders_within_slots :
  assert property (@(posedge clk) disable iff (!rst_n) req_total <= NUM_LD_TRACK);

  for (genvar g = 0; g < 2; g++) begin : g_port
    a_no_flushed_request :
    assert property (@(posedge clk) disable iff (!rst_n) agu_rpl_slot_req[g] |-> !thread_flushed(
        rob_all_flush, agu_rpl_slot_thread[g]
    ));
  end

  // Slots of a flushed thread are free after the flush cycle, and the other thread keeps its own.
  a_flushed_slots_freed :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 ($past(
      (slot_held[0] | slot_held[1] | slot_held[2]) & owner_flushed
  ) & (slot_held[0] | slot_held[1] | slot_held[2])) == '0);

  a_other_slots_kept :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (($past(
      slot_held[0] & ~owner_flushed
  ) & ~slot_held[1]) == '0) && (($past(
      slot_held[1] & ~owner_flushed
  ) & ~slot_held[2]) == '0));

  a_request_granted_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      agu_rpl_slot_req[0] |-> rpl_agu_slot_grant[0].valid);

  a_request_granted_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      agu_rpl_slot_req[1] |-> rpl_agu_slot_grant[1].valid);

  a_grants_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      rpl_agu_slot_grant[0].valid && rpl_agu_slot_grant[1].valid |->
      rpl_agu_slot_grant[0].slot != rpl_agu_slot_grant[1].slot);

  a_resolve_when_owed_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      agu_rpl_resolve[0].valid |-> slot_held[1][agu_rpl_resolve[0].slot]);

  a_resolve_when_owed_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      agu_rpl_resolve[1].valid |-> slot_held[1][agu_rpl_resolve[1].slot]);

  // A slot granted in A+1 is confirmed or cancelled in A+4, and no other is.
  a_slot_resolved :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rpl_all_cancel[NUM_LD_TRACK-1:0] | rpl_all_confirm[NUM_LD_TRACK-1:0]) == alloc_q[2]);

  a_cancel_confirm_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (rpl_all_cancel & rpl_all_confirm) == '0);

  // LOAD BUDGET
  // Charges per thread and cycle: every load selected, and a corrected load once more in the
  // next cycle. The budget is the slots less the charges of the last three cycles and the
  // reservations and kept charges of the last cycle. A flush of a thread drops its charges.
  logic [NUM_THREADS-1:0][2:0] charge_q                                    [3];
  int                          reserve_q;
  int                          kept_q;
  int                          budget;
  logic                        phase_q;  // port 1 has the threshold of one
  logic                        port1_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_q  <= '{default: '0};
      reserve_q <= 0;
      kept_q    <= 0;
      phase_q   <= 1'b0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        charge_q[0][t] <= rob_all_flush[t] ? '0 : 3'(plain_now[t]) + 3'(fix_now[t]) + 3'(fix_q[t]);
        charge_q[1][t] <= rob_all_flush[t] ? '0 : charge_q[0][t];
        charge_q[2][t] <= rob_all_flush[t] ? '0 : charge_q[1][t];
      end
      reserve_q <= int'(agu_rpl_reserve[0]) + int'(agu_rpl_reserve[1]);
      kept_q    <= int'(prt_rpl_kept_count[0]) + int'(prt_rpl_kept_count[1]);
      phase_q   <= !phase_q;
    end
  end

  always_comb begin
    budget = NUM_LD_TRACK - reserve_q - kept_q;
    for (int t = 0; t < NUM_THREADS; t++) begin
      budget -= int'(charge_q[0][t]) + int'(charge_q[1][t]) + int'(charge_q[2][t]);
    end
  end

  // The port of the only partition holding a fresh load needs a budget of one, and the other
  // port two. Otherwise the port that needs one alternates.
  assign port1_first = (prt_rpl_fresh == 2'b10) || (prt_rpl_fresh != 2'b01 && phase_q);

  a_load_open_port0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rpl_agu_load_open[0] == (budget >= (port1_first ? 2 : 1)));

  a_load_open_port1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rpl_agu_load_open[1] == (budget >= (port1_first ? 1 : 2)));

  // EPOCHS
  a_epoch_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(rpl_prt_epoch));

  a_epoch_resolved :
  assert property (@(posedge clk) disable iff (!rst_n)
      age_q == 2'd3 |->
      (rpl_all_cancel[SHADOW_W-1:EPOCH_LSB] | rpl_all_confirm[SHADOW_W-1:EPOCH_LSB]) ==
      $past(
      rpl_prt_epoch, 3
  ));

  // The epoch of a select cycle is cancelled three cycles later, so never the current
  // one. A plain ALU grant adds the current epoch to its shadow, and its port does not
  // test that shadow against the cancel of the select cycle.
  a_cancel_not_current :
  assert property (@(posedge clk) disable iff (!rst_n) (rpl_all_cancel[SHADOW_W-1:EPOCH_LSB] &
                                                        rpl_prt_epoch) == '0);

  // EPOCH CANCEL
  // An error seen by an op of a thread flushed on its own cancels no epoch.
  logic alu_replay;

  always_comb begin
    alu_replay = 1'b0;
    for (int a = 0; a < NUM_ALU; a++) begin
      alu_replay |= port_rpl_err[a].valid && port_rpl_err[a].replay &&
          !(thread_flushed(rob_all_flush, port_rpl_err[a].thread) && !all_flushed(rob_all_flush));
    end
  end

  a_epoch_cancel_on_replay :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rpl_all_cancel[SHADOW_W-1:EPOCH_LSB] != '0) == alu_replay);

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_event
    a_replay_is_single :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_rpl_err[p].valid && port_rpl_err[p].replay |->
        port_rpl_err[p].kind == ERR_ECC_SINGLE && port_rpl_err[p].single_valid != '0);
  end

endmodule

bind rn_replay rn_replay_chk u_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .rob_all_flush      (rob_all_flush),
    .prt_rpl_agu_sel    (prt_rpl_agu_sel),
    .agu_rpl_reserve    (agu_rpl_reserve),
    .prt_rpl_kept_count (prt_rpl_kept_count),
    .prt_rpl_fresh      (prt_rpl_fresh),
    .rpl_agu_load_open  (rpl_agu_load_open),
    .agu_rpl_slot_req   (agu_rpl_slot_req),
    .agu_rpl_slot_thread(agu_rpl_slot_thread),
    .rpl_agu_slot_grant (rpl_agu_slot_grant),
    .agu_rpl_resolve    (agu_rpl_resolve),
    .rpl_prt_epoch      (rpl_prt_epoch),
    .port_rpl_err       (port_rpl_err),
    .rpl_all_cancel     (rpl_all_cancel),
    .rpl_all_confirm    (rpl_all_confirm),
    .slot_granted       (grant_vec0 | grant_vec1),
    .slot_held          (held_q)
);
