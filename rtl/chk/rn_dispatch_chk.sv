// Bound checker of dispatch: handshake, whole-group moves, threads, park return, reserve and writes.
module rn_dispatch_chk
  import rn_pkg::*;
  import rn_dispatch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        ren_dsp_valid,
    input dsp_group_t  ren_dsp_group,
    input thread_vec_t dsp_ren_ready,
    input logic        prf_dsp_init_done,
    input thread_vec_t rob_all_flush,
    input br_mask_t    rcv_all_kill_mask,
    input br_mask_t    rcv_all_clear_mask,

    input logic       [NUM_PARTS-1:0][MAX_ENTRIES-1:0] prt_dsp_valid_vec,
    input logic       [NUM_PARTS-1:0][    ENT_IDX_W:0] prt_dsp_free_count,
    input ent_count_t [NUM_PARTS-1:0][NUM_THREADS-1:0] prt_dsp_thread_count,
    input reserve_t                                    rcv_dsp_reserve,

    input ent_write_t [NUM_PARTS-1:0][DISPATCH_WIDTH-1:0] dsp_prt_write,
    input pld_write_t [NUM_PARTS-1:0][DISPATCH_WIDTH-1:0] dsp_pld_write,

    input dsp_group_t   [   NUM_THREADS-1:0]      hold_q,
    input dsp_group_t                             park_q,
    input thread_t                                park_thread_q,
    input dsp_count_t   [     NUM_PARTS-1:0]      park_need_q,
    input logic                                   park_ready,
    input thread_t                                turn_q,
    input dsp_group_t                             ds1_slot_q,
    input dsp_group_t                             ds1_group,
    input dsp_group_t                             ds2_group,
    input part_idx_t    [DISPATCH_WIDTH-1:0]      ds2_part_q,
    input logic         [DISPATCH_WIDTH-1:0]      ds2_write,
    input logic         [DISPATCH_WIDTH-1:0]      ds2_pick_ok,
    input dsp_select_t  [     NUM_PARTS-1:0]      ds2_select,
    input logic                                   ds2_idle_q,
    input part_idx_t    [DISPATCH_WIDTH-1:0]      ds1_part,
    input dsp_promise_t [     NUM_PARTS-1:0]      ds2_promise,
    input thread_t                                ds2_slot_thread_q,
    input logic         [DISPATCH_WIDTH-1:0][1:0] ds2_src3_port_q,
    input preg_t        [               1:0]      dsp_rgs_ds2_src3_tag,
    input dsp_kind_t    [DISPATCH_WIDTH-1:0]      ds1_kind
);

  localparam int Width = DISPATCH_WIDTH;

  // Thread of a group, from the thread bits of its valid slots
  function automatic thread_t group_thread(dsp_group_t group);
    thread_t thread;
    thread = 1'b0;
    for (int i = 0; i < Width; i++) begin
      thread = thread | (group[i].valid && thread_of(group[i].thread));
    end
    return thread;
  endfunction

  logic [Width-1:0] ds1_valid;
  logic [Width-1:0] ds1_survivor;
  logic [Width-1:0] ds2_valid;

  always_comb begin
    for (int i = 0; i < Width; i++) begin
      ds1_valid[i] = ds1_group[i].valid;
      ds1_survivor[i] = ds1_group[i].valid && !br_killed(ds1_group[i].br_mask, rcv_all_kill_mask);
      ds2_valid[i] = ds2_group[i].valid;
    end
  end

  thread_t ds1_thread;
  logic    ds1_flushed;

  assign ds1_thread  = thread_of(turn_q);
  assign ds1_flushed = thread_flushed(rob_all_flush, ds1_thread);

  logic [NUM_THREADS-1:0] hold_present;
  logic                   park_present;
  logic                   ds1_occupied;
  logic                   ds2_occupied;
  logic [      Width-1:0] park_valid_vec;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) hold_present[t] = group_present(hold_q[t]);
  end

  assign park_present = group_present(park_q);

  always_comb begin
    for (int i = 0; i < Width; i++) park_valid_vec[i] = park_q[i].valid;
  end
  assign ds1_occupied = ds1_valid != '0;
  assign ds2_occupied = ds2_valid != '0;

  // THREADS
  // Rename sends one thread per group, and every register keeps that thread.
  a_input_one_thread :
  assert property (@(posedge clk) disable iff (!rst_n) ren_dsp_valid |-> group_of_thread(
      ren_dsp_group, group_thread(ren_dsp_group)
  ));

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_hold_thread
    a_hold_one_thread :
    assert property (@(posedge clk) disable iff (!rst_n) group_of_thread(hold_q[t], thread_t'(t)));
  end

  a_ds1_one_thread :
  assert property (@(posedge clk) disable iff (!rst_n) group_of_thread(ds1_group, ds1_thread));

  a_ds2_one_thread :
  assert property (@(posedge clk) disable iff (!rst_n) group_of_thread(
      ds2_group, ds2_slot_thread_q
  ));

  // THIRD SOURCES
  // A group carries at most two ops with a third source, a rule of rename that
  // gives each of them one of the two read ports in DS2.
  function automatic int src3_count(dsp_group_t group);
    int count;
    count = 0;
    for (int i = 0; i < Width; i++) count += int'(group[i].valid && (group[i].src3_tag != '0));
    return count;
  endfunction

  a_src3_offered :
  assert property (@(posedge clk) disable iff (!rst_n) ren_dsp_valid |-> src3_count(
      ren_dsp_group
  ) <= 2)
  else $error("rename offers a group with %0d third sources", src3_count(ren_dsp_group));

  a_src3_ds1 :
  assert property (@(posedge clk) disable iff (!rst_n) src3_count(ds1_group) <= 2)
  else $error("DS1 group with %0d third sources", src3_count(ds1_group));

  for (genvar i = 0; i < Width; i++) begin : g_src3
    a_src3_port :
    assert property (@(posedge clk) disable iff (!rst_n)
        ds2_valid[i] && (ds2_group[i].src3_tag != '0) |->
        $onehot(
        ds2_src3_port_q[i]
    ) && ((ds2_src3_port_q[i][0] && dsp_rgs_ds2_src3_tag[0] == ds2_group[i].src3_tag) ||
          (ds2_src3_port_q[i][1] && dsp_rgs_ds2_src3_tag[1] == ds2_group[i].src3_tag)))
    else $error("DS2 op %0d reads its third source on no port or another tag", i);
  end

  // The steering class kept beside the group matches its op
  for (genvar i = 0; i < Width; i++) begin : g_kind
    a_kind_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        ds1_group[i].valid |-> ds1_kind[i] == steer_kind(
        ds1_group[i].uop
    ))
    else $error("DS1 op %0d steers with a class that is not its op's", i);
  end

  c_src3_two :
  cover property (@(posedge clk) disable iff (!rst_n) src3_count(ds2_group) == 2);

  // HANDSHAKE
  // Each ready bit is a function of flops: the init and registered flush inputs
  // and the thread's own holding register.
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_ready
    a_ready_from_flops :
    assert property (@(posedge clk) disable iff (!rst_n)
      dsp_ren_ready[t] == (prf_dsp_init_done && (rob_all_flush == '0) && !hold_present[t]));
  end

  // A group taken from rename lands in exactly one register, the DS1 slot or
  // its thread's holding register, so at most one group enters in a cycle.
  logic       ren_taken;
  thread_t    ren_thread;
  dsp_group_t ren_masked;

  assign ren_thread = group_thread(ren_dsp_group);
  assign ren_taken  = ren_dsp_valid && dsp_ren_ready[ren_thread];

  always_comb begin
    ren_masked = ren_dsp_group;
    for (int i = 0; i < Width; i++) begin
      ren_masked[i].valid = ren_dsp_group[i].valid &&
          !br_killed(ren_dsp_group[i].br_mask, rcv_all_kill_mask);
      ren_masked[i].br_mask = br_cleared(ren_dsp_group[i].br_mask, rcv_all_clear_mask);
    end
  end

  a_taken_lands_once :
  assert property (@(posedge clk) disable iff (!rst_n) ren_taken && group_present(
      ren_masked
  ) |=> (ds1_slot_q == $past(
      ren_masked
  )) != (hold_q[$past(
      ren_thread
  )] == $past(
      ren_masked
  )));

  // WHOLE-GROUP MOVE
  // A group that does not move stays in DS1 or parks, whole.
  a_all_or_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
    ds1_occupied && !ds1_flushed
    |=> (ds2_valid == $past(
      ds1_survivor
  )) || (!ds2_occupied && ((ds1_valid == $past(
      ds1_survivor
  )) || (park_valid_vec == $past(
      ds1_survivor
  )))));

  // ORDER
  // The ROB index of each thread's writes rises from group to group, whatever
  // path the groups took through the park and holding registers. A kill frees
  // ROB indices for the groups after it, so the order starts again after one.
  logic     [NUM_THREADS-1:0] order_seen_q;
  rob_idx_t [NUM_THREADS-1:0] order_last_q;
  rob_idx_t                   write_first;
  rob_idx_t                   write_last;
  logic                       write_any;

  always_comb begin
    write_any   = 1'b0;
    write_first = '0;
    write_last  = '0;
    for (int i = Width - 1; i >= 0; i--) begin
      if (ds2_write[i]) begin
        if (!write_any) write_last = ds2_group[i].rob_idx;
        write_any   = 1'b1;
        write_first = ds2_group[i].rob_idx;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_seen_q <= '0;
      order_last_q <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (rob_all_flush[t] || (rcv_all_kill_mask != '0)) begin
          order_seen_q[t] <= 1'b0;
        end else if (write_any && (thread_of(ds2_slot_thread_q) == thread_t'(t))) begin
          order_seen_q[t] <= 1'b1;
          order_last_q[t] <= write_last;
        end
      end
    end
  end

  rob_idx_t order_step;

  assign order_step = write_first - order_last_q[ds2_slot_thread_q];

  a_thread_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_any && order_seen_q[ds2_slot_thread_q]
    |-> (order_step != '0) && !order_step[ROB_IDX_W-1]);

  // FLUSH OF ONE THREAD
  // Every group of a flushed thread is gone after the registered flush cycle,
  // so none is valid in DS1 at F+2. A group taken later cannot reach DS2 within
  // two cycles, so no write of that thread may appear in the flush cycle or the
  // two after it.
  logic [NUM_THREADS-1:0] thread_written;

  always_comb begin
    thread_written = '0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      for (int i = 0; i < Width; i++) begin
        if (dsp_prt_write[p][i].valid) begin
          thread_written[thread_of(dsp_prt_write[p][i].ent.thread)] = 1'b1;
        end
      end
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    a_flush_empties :
    assert property (@(posedge clk) disable iff (!rst_n) thread_flushed(
        rob_all_flush, thread_t'(t)
    ) |=> !hold_present[t] && !(park_present && park_thread_q == thread_t'(t)) &&
        !(ds1_occupied && ds1_thread == thread_t'(t)) &&
        !(ds2_occupied && ds2_slot_thread_q == thread_t'(t)));

    a_flush_no_write :
    assert property (@(posedge clk) disable iff (!rst_n) thread_flushed(
        rob_all_flush, thread_t'(t)
    ) |-> !thread_written[t] ##1 !thread_written[t] ##1 !thread_written[t]);
  end

  a_flush_no_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) thread_flushed(
      rob_all_flush, ds2_slot_thread_q
  ) |-> (ds2_write == '0));

  // Every entry written carries the thread of the DS2 group.
  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_write_thread
    for (genvar i = 0; i < Width; i++) begin : g_slot
      a_write_thread :
      assert property (@(posedge clk) disable iff (!rst_n)
        dsp_prt_write[p][i].valid |-> dsp_prt_write[p][i].ent.thread == group_thread(
          ds2_group
      ));
    end
  end

  // RESERVE AND CLAIM
  // Recomputed from the ports, the steering result and the DS2 group. A thread
  // holds its entries and its DS2 group. A group that would leave fewer free
  // entries than the other thread's reserve still owes it, or than the parked
  // group claims, does not move.
  logic reserve_ok;
  logic claim_ok;
  logic park_fits_now;

  always_comb begin
    reserve_ok = 1'b1;
    claim_ok = 1'b1;
    park_fits_now = 1'b1;
    for (int p = 0; p < NUM_PARTS; p++) begin
      int need;
      int credit;
      int reserve;
      int held[2];
      int park_need;
      int park_held;
      int own_keep;
      int other_keep;
      need = 0;
      credit = int'(prt_dsp_free_count[p]);
      held[0] = int'(prt_dsp_thread_count[p][0]);
      held[1] = (NUM_THREADS > 1) ? int'(prt_dsp_thread_count[p][NUM_THREADS-1]) : 0;
      for (int i = 0; i < Width; i++) begin
        need += int'(ds1_valid[i] && (ds1_part[i] == part_idx_t'(p)));
        credit -= int'(ds2_valid[i] && (ds2_part_q[i] == part_idx_t'(p)));
        held[ds2_slot_thread_q] += int'(ds2_valid[i] && (ds2_part_q[i] == part_idx_t'(p)));
      end
      reserve = int'(rcv_dsp_reserve);
      if (reserve > part_entries(p) / 2) reserve = part_entries(p) / 2;
      if (reserve > part_entries(p) - Width) reserve = part_entries(p) - Width;
      if (NUM_THREADS == 1) reserve = 0;
      own_keep   = reserve - held[ds1_thread];
      other_keep = reserve - held[!ds1_thread];
      if (own_keep < 0) own_keep = 0;
      if (other_keep < 0) other_keep = 0;
      if ((need > 0) && (credit - need < other_keep)) reserve_ok = 1'b0;

      park_need = int'(park_need_q[p]);
      park_held = held[!ds1_thread];
      if (park_present && !thread_flushed(
              rob_all_flush, park_thread_q
          ) && (park_need > 0) && (part_entries(
              p
          ) - park_held - park_need >= own_keep) && (need > 0) && (credit - need < park_need)) begin
        claim_ok = 1'b0;
      end
      if ((park_need > 0) && (credit - park_need < own_keep)) park_fits_now = 1'b0;
    end
  end

  a_reserve_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    ds1_occupied && !ds1_flushed && !reserve_ok |=> ds2_idle_q);

  a_claim_honoured :
  assert property (@(posedge clk) disable iff (!rst_n)
    ds1_occupied && !ds1_flushed && !claim_ok |=> ds2_idle_q);

  // A parked group that would pass now enters DS1 in the next cycle, unless its
  // thread is flushed. Its ops may have been killed on the way.
  a_park_prediction :
  assert property (@(posedge clk) disable iff (!rst_n) park_ready == park_fits_now);

  a_park_returns :
  assert property (@(posedge clk) disable iff (!rst_n) park_present && !thread_flushed(
      rob_all_flush, park_thread_q
  ) && park_fits_now |=> (turn_q == $past(
      park_thread_q
  )) && !(park_present && (park_thread_q == $past(
      park_thread_q
  ))));

  // Every op that DS2 writes found a free entry, because credit was checked.
  for (genvar i = 0; i < Width; i++) begin : g_slot
    a_pick_found :
    assert property (@(posedge clk) disable iff (!rst_n) ds2_write[i] |-> ds2_pick_ok[i]);
  end

  // ENTRY WRITES
  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_part
    int promised;

    always_comb begin
      promised = 0;
      for (int i = 0; i < Width; i++) begin
        promised += int'(ds2_valid[i] && (ds2_part_q[i] == part_idx_t'(p)));
      end
    end

    // The free count never falls below what the group in DS2 was promised.
    a_promise_kept :
    assert property (@(posedge clk) disable iff (!rst_n) promised <= int'(prt_dsp_free_count[p]));

    // The promise counts the ops of the DS2 group that survived to DS2.
    a_promise_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
      !ds2_idle_q |-> int'(ds2_promise[p].count) == promised);

    // Valid entries of both threads and free entries make up the partition.
    int held_total;

    always_comb begin
      held_total = 0;
      for (int t = 0; t < NUM_THREADS; t++) held_total += int'(prt_dsp_thread_count[p][t]);
    end

    a_counts_add_up :
    assert property (@(posedge clk) disable iff (!rst_n)
      held_total + int'(prt_dsp_free_count[p]) == part_entries(
        p
    ));

    for (genvar i = 0; i < Width; i++) begin : g_write
      a_entry_free :
      assert property (@(posedge clk) disable iff (!rst_n)
        dsp_prt_write[p][i].valid |-> !prt_dsp_valid_vec[p][dsp_prt_write[p][i].idx]);

      a_entry_in_range :
      assert property (@(posedge clk) disable iff (!rst_n)
        dsp_prt_write[p][i].valid |-> (32'(dsp_prt_write[p][i].idx) < part_entries(
          p
      )));

      a_write_selected :
      assert property (@(posedge clk) disable iff (!rst_n)
        (dsp_prt_write[p][i].valid == ds2_select[p].write[i])
        && (!dsp_prt_write[p][i].valid || (dsp_prt_write[p][i].idx == ds2_select[p].idx[i])));

      a_payload_with_entry :
      assert property (@(posedge clk) disable iff (!rst_n)
        (dsp_pld_write[p][i].valid == dsp_prt_write[p][i].valid)
        && (!dsp_prt_write[p][i].valid || (dsp_pld_write[p][i].idx == dsp_prt_write[p][i].idx)));

      a_class_matches :
      assert property (@(posedge clk) disable iff (!rst_n) dsp_pld_write[p][i].valid |-> uop_class(
          dsp_pld_write[p][i].data.uop
      ) == part_class(
          p
      ));

      if (p >= NUM_BR_ALU) begin : g_no_pc
        a_pc_op_on_branch_alu :
        assert property (@(posedge clk) disable iff (!rst_n)
          !(dsp_prt_write[p][i].valid && dsp_prt_write[p][i].ent.kind.is_pc));
      end

      for (genvar j = i + 1; j < Width; j++) begin : g_pair
        a_one_write_per_entry :
        assert property (@(posedge clk) disable iff (!rst_n)
          !(dsp_prt_write[p][i].valid && dsp_prt_write[p][j].valid
            && (dsp_prt_write[p][i].idx == dsp_prt_write[p][j].idx)));
      end
    end
  end

endmodule

bind rn_dispatch rn_dispatch_chk u_dispatch_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ren_dsp_valid       (ren_dsp_valid),
    .ren_dsp_group       (ren_dsp_group),
    .dsp_ren_ready       (dsp_ren_ready),
    .prf_dsp_init_done   (prf_dsp_init_done),
    .rob_all_flush       (rob_all_flush),
    .rcv_all_kill_mask   (rcv_all_kill_mask),
    .rcv_all_clear_mask  (rcv_all_clear_mask),
    .prt_dsp_valid_vec   (prt_dsp_valid_vec),
    .prt_dsp_free_count  (prt_dsp_free_count),
    .prt_dsp_thread_count(prt_dsp_thread_count),
    .rcv_dsp_reserve     (rcv_dsp_reserve),
    .dsp_prt_write       (dsp_prt_write),
    .dsp_pld_write       (dsp_pld_write),
    .hold_q              (hold_q),
    .park_q              (park_q),
    .park_thread_q       (park_thread_q),
    .park_need_q         (park_need_q),
    .park_ready          (park_ready),
    .turn_q              (turn_q),
    .ds1_slot_q          (ds1_slot_q),
    .ds1_group           (ds1_group),
    .ds2_group           (ds2_group),
    .ds2_part_q          (ds2_part_q),
    .ds2_write           (ds2_write),
    .ds2_pick_ok         (ds2_pick_ok),
    .ds2_select          (ds2_select),
    .ds2_idle_q          (ds2_idle_q),
    .ds1_part            (ds1_part),
    .ds2_promise         (ds2_promise),
    .ds2_slot_thread_q   (ds2_slot_thread_q),
    .ds2_src3_port_q     (ds2_src3_port_q),
    .dsp_rgs_ds2_src3_tag(dsp_rgs_ds2_src3_tag),
    .ds1_kind            (ds1_kind)
);
