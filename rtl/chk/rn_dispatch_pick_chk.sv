// Bound checker of the dispatch picks: free entries, promises, write selects and the park register.
module rn_dispatch_pick_chk
  import rn_pkg::*;
  import rn_dispatch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input thread_vec_t                                  rob_all_flush,
    input logic        [NUM_PARTS-1:0][MAX_ENTRIES-1:0] prt_dsp_valid_vec,
    input thread_t                                      ds1_thread,

    input dsp_group_t                                                       park_q,
    input thread_t                                                          park_thread_q,
    input logic                                                             park_here,
    input dsp_count_t  [NUM_PARTS-1:0]                                      ds2_promised_q,
    input logic        [NUM_PARTS-1:0]                                      ds2_idle_part_q,
    input logic        [NUM_PARTS-1:0]                                      ds2_idle_credit_q,
    input thread_t                                                          ds2_thread_credit_q,
    input thread_t                                                          turn_credit_q,
    input logic        [NUM_PARTS-1:0][DISPATCH_WIDTH-1:0]                  ds2_pick_used_q,
    input logic        [NUM_PARTS-1:0][DISPATCH_WIDTH-1:0][MAX_ENTRIES-1:0] part_pick_onehot,
    input logic        [NUM_PARTS-1:0][   MAX_ENTRIES-1:0]                  ds2_taken_moved,
    input dsp_select_t [NUM_PARTS-1:0]                                      ds2_select,
    input thread_t     [NUM_PARTS-1:0]                                      ds2_thread_part_q
);

  localparam int Width = DISPATCH_WIDTH;

  // PARK REGISTER
  // The park register holds one thread, never the thread in DS1, and stays
  // empty with one thread.
  logic park_present;

  assign park_present = group_present(park_q);

  a_park_one_thread :
  assert property (@(posedge clk) disable iff (!rst_n) group_of_thread(park_q, park_thread_q));

  if (NUM_THREADS > 1) begin : g_park_thread
    a_park_other_thread :
    assert property (@(posedge clk) disable iff (!rst_n)
      park_present |-> park_thread_q != ds1_thread);
  end else begin : g_park_unused
    a_park_empty :
    assert property (@(posedge clk) disable iff (!rst_n) !park_present);
  end

  // While a group is parked, a DS2 group holding credit is of the turn's
  // thread, which the claim test relies on.
  if (NUM_THREADS > 1) begin : g_claim_credit
    for (genvar p = 0; p < NUM_PARTS; p++) begin : g_part
      a_claim_credit_own :
      assert property (@(posedge clk) disable iff (!rst_n)
        park_here && !ds2_idle_credit_q[p] && ds2_promised_q[p] != '0 |->
          ds2_thread_credit_q == turn_credit_q);
    end
  end

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_part
    // Entries that the DS2 group writes, as the pick sees them
    logic [MAX_ENTRIES-1:0] ds2_taken;

    assign ds2_taken = ds2_idle_part_q[p] ? '0 : ds2_taken_moved[p];

    // PROMISES
    // The picks that the DS2 group takes are its first picks.
    a_promise_picks :
    assert property (@(posedge clk) disable iff (!rst_n)
      ds2_pick_used_q[p] == Width'((1 << int'(ds2_promised_q[p])) - 1));

    // WRITE SELECTS
    // The entries kept from the next pick are exactly those the DS2 group
    // writes.
    logic [MAX_ENTRIES-1:0] selected_entries;

    always_comb begin
      selected_entries = '0;
      for (int i = 0; i < Width; i++) begin
        if (ds2_select[p].write[i]) selected_entries[ds2_select[p].idx[i]] = 1'b1;
      end
    end

    a_taken_selected :
    assert property (@(posedge clk) disable iff (!rst_n) !thread_flushed(
        rob_all_flush, ds2_thread_part_q[p]
    ) |-> ds2_taken == selected_entries);

    // PICKS
    // The picks of one partition are free entries and distinct.
    for (genvar k = 0; k < Width; k++) begin : g_pick
      a_pick_free :
      assert property (@(posedge clk) disable iff (!rst_n)
        (part_pick_onehot[p][k] & prt_dsp_valid_vec[p]) == '0);

      a_pick_not_taken :
      assert property (@(posedge clk) disable iff (!rst_n)
        (part_pick_onehot[p][k] & ds2_taken) == '0);

      a_pick_onehot :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(part_pick_onehot[p][k]));

      for (genvar m = k + 1; m < Width; m++) begin : g_pair
        a_picks_distinct :
        assert property (@(posedge clk) disable iff (!rst_n)
          (part_pick_onehot[p][k] & part_pick_onehot[p][m]) == '0);
      end
    end
  end

endmodule

bind rn_dispatch_pick rn_dispatch_pick_chk u_dispatch_pick_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .rob_all_flush      (rob_all_flush),
    .prt_dsp_valid_vec  (prt_dsp_valid_vec),
    .ds1_thread         (ds1_thread),
    .park_q             (park_q),
    .park_thread_q      (park_thread_q),
    .park_here          (park_here),
    .ds2_promised_q     (ds2_promised_q),
    .ds2_idle_part_q    (ds2_idle_part_q),
    .ds2_idle_credit_q  (ds2_idle_credit_q),
    .ds2_thread_credit_q(ds2_thread_credit_q),
    .turn_credit_q      (turn_credit_q),
    .ds2_pick_used_q    (ds2_pick_used_q),
    .part_pick_onehot   (part_pick_onehot),
    .ds2_taken_moved    (ds2_taken_moved),
    .ds2_select         (ds2_select),
    .ds2_thread_part_q  (ds2_thread_part_q)
);
