// Dispatch free-entry picks, DS2 write selects, reserve and claim, and the park register.
module rn_dispatch_pick
  import rn_pkg::*;
  import rn_dispatch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input thread_vec_t rob_all_flush,
    input br_mask_t    rcv_all_kill_mask,
    input br_mask_t    rcv_all_clear_mask,

    input logic       [NUM_PARTS-1:0][MAX_ENTRIES-1:0] prt_dsp_valid_vec,
    input logic       [NUM_PARTS-1:0][    ENT_IDX_W:0] prt_dsp_free_count,
    input ent_count_t [NUM_PARTS-1:0][NUM_THREADS-1:0] prt_dsp_thread_count,
    input reserve_t                                    rcv_dsp_reserve,

    input thread_t                                                             ds1_thread,
    input logic        [NUM_PARTS-1:0][DISPATCH_WIDTH-1:0]                     ds1_live_need,
    input logic        [NUM_PARTS-1:0][DISPATCH_WIDTH-1:0][DISPATCH_WIDTH-1:0] ds1_rank_sel,
    input dsp_check_t                                                          ds1_check,
    input dsp_choice_t                                                         ds1_choice,
    input logic                                                                park_possible,
    input dsp_group_t                                                          ds2_slot_d,

    output logic         [     NUM_PARTS-1:0][DISPATCH_WIDTH-1:0] reserve_covers,
    output dsp_promise_t [     NUM_PARTS-1:0]                     ds2_promise,
    output dsp_select_t  [     NUM_PARTS-1:0]                     ds2_select,
    output logic         [DISPATCH_WIDTH-1:0]                     ds2_pick_ok,

    output dsp_group_t                 park_q,
    output thread_t                    park_thread_q,
    output dsp_count_t [NUM_PARTS-1:0] park_need_q,
    output logic                       park_present,
    output logic                       park_here,
    output logic                       park_ready
);

  localparam int Width = DISPATCH_WIDTH;
  localparam bit TwoThreads = NUM_THREADS > 1;

  // DS2 PROMISES
  // The entries promised to the DS2 group are counted per partition as the group
  // leaves DS1, so that the credits start from flops. The count leaves out ops
  // killed on the way or flushed, and is void when the group did not move.
  // A DS2 group dropped by a flush of its thread keeps its promise and its picks
  // for that one cycle. This costs the other thread's DS1 group some credit but
  // keeps the flush off the pickers. The thermometer count is the pick-used
  // vector as it stands, and the binary count is two gate levels after it
  // instead of an adder after the steering.
  dsp_count_t [NUM_PARTS-1:0] ds2_promised_q;
  dsp_count_t [NUM_PARTS-1:0] ds2_promised_d;

  // Copies of the idle bit keep the fan-out of each small, one per partition
  // for its picks, its credits and its writes. The keep attribute stops
  // synthesis from merging the copies.
  (* keep *) logic [NUM_PARTS-1:0] ds2_idle_part_q;
  (* keep *) logic [NUM_PARTS-1:0] ds2_idle_credit_q;
  (* keep *) logic [NUM_PARTS-1:0] ds2_idle_write_q;

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      ds2_promised_d[p] = therm_count(ds1_live_need[p]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ds2_promised_q    <= '0;
      ds2_idle_part_q   <= '0;
      ds2_idle_credit_q <= '0;
    end else begin
      ds2_promised_q    <= ds2_promised_d;
      ds2_idle_part_q   <= {NUM_PARTS{ds1_check.fail_pick}};
      ds2_idle_credit_q <= {NUM_PARTS{ds1_check.fail_credit}};
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      ds2_promise[p].idle  = ds2_idle_credit_q[p];
      ds2_promise[p].count = ds2_promised_q[p];
    end
  end

  // RESERVE AND CLAIM
  // A thread holds its entries and what its DS2 group was promised. A group may
  // not take what the other thread's reserve still owes it, nor, while the other
  // thread's parked group would fit beside its own entries, what that group
  // needs. The parked group is let back into DS1 early when it would pass now.
  // Each floored difference is split into two plain compares, with the
  // partition counts on one side and the small dispatch terms on the other.
  // They are worked out for either thread in DS1 and chosen by a copy of the
  // turn flop at the end, so that no subtract chain or turn fan-out sits in
  // front of the steering or the choice of the next group.
  logic    [  NUM_PARTS-1:0]                           park_fits;
  logic    [NUM_THREADS-1:0][NUM_PARTS-1:0][Width-1:0] covers_by_turn;
  logic    [NUM_THREADS-1:0][NUM_PARTS-1:0]            fits_by_turn;
  (* keep *)thread_t                                             turn_credit_q;
  (* keep *)thread_t                                             ds2_thread_credit_q;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        int   free;
        int   reserve;
        int   promised;
        int   own_count;
        int   other_count;
        int   own_ds2;
        int   other_ds2;
        int   need;
        logic claim;

        free = int'(prt_dsp_free_count[p]);
        reserve = (int'(rcv_dsp_reserve) < part_reserve_max(p)) ? int'(rcv_dsp_reserve) :
            part_reserve_max(p);
        promised = ds2_idle_credit_q[p] ? 0 : int'(ds2_promised_q[p]);
        own_count = int'(prt_dsp_thread_count[p][t]);
        other_count = int'(count_pick(prt_dsp_thread_count[p], thread_of(!thread_t'(t))));
        own_ds2 = (ds2_thread_credit_q == thread_t'(t)) ? promised : 0;
        other_ds2 = (ds2_thread_credit_q == thread_of(!thread_t'(t))) ? promised : 0;
        need = int'(park_need_q[p]);

        // Partition inputs on the left, the small dispatch terms on the right. While
        // a group is parked, a DS2 group holding credit is of the turn's thread,
        // because the turn passes to the other thread only in a cycle that takes the
        // parked group or leaves DS2 without credit. The claim therefore leaves out
        // the other thread's DS2 entries.
        claim = park_here && (need > 0) && (other_count <= part_entries(p) - need) &&
            (own_count - other_count - reserve >= need - own_ds2 - part_entries(p));

        for (int n = 0; n < Width; n++) begin
          covers_by_turn[t][p][n] = free >= promised + n + 1;
          if (TwoThreads) begin
            covers_by_turn[t][p][n] = covers_by_turn[t][p][n]
                                      && (free + other_count - reserve
                                          >= promised - other_ds2 + n + 1)
                                      && (!claim || (free >= promised + need + n + 1));
          end
        end
        fits_by_turn[t][p] = (need == 0)
                             || ((free >= promised + need)
                                 && (free + own_count - reserve >= promised - own_ds2 + need));
      end
    end
  end

  always_comb begin
    reserve_covers = '0;
    park_fits = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (thread_of(turn_credit_q) == thread_t'(t)) begin
        reserve_covers = covers_by_turn[t];
        park_fits = fits_by_turn[t];
      end
    end
  end

  assign park_ready = &park_fits;

  thread_t turn_credit_d;

  assign turn_credit_d = (ds1_check.load_turn && ds1_choice.valid) ? ds1_choice.thread :
      turn_credit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_credit_q       <= 1'b0;
      ds2_thread_credit_q <= 1'b0;
    end else begin
      turn_credit_q       <= thread_of(turn_credit_d);
      ds2_thread_credit_q <= ds1_thread;
    end
  end

  // PARK REGISTER
  // The park register takes a failed DS1 group so that the other thread can
  // have DS1, and it only ever holds the thread not in DS1. When the other
  // thread may take DS1, the register is either empty or its group is the one
  // leaving, so it takes the DS1 group as data and keeps it if the check
  // fails. The needs of that group are kept for the claim.
  dsp_group_t                 park_d;
  thread_t                    park_thread_d;
  dsp_count_t [NUM_PARTS-1:0] park_need_d;

  assign park_present = TwoThreads && group_present(park_q);
  assign park_here = park_present && !thread_flushed(rob_all_flush, park_thread_q);

  always_comb begin
    if (park_possible) begin
      park_d        = ds2_slot_d;
      park_thread_d = ds1_thread;
      park_need_d   = ds2_promised_d;
      for (int i = 0; i < Width; i++) begin
        park_d[i].valid = ds2_slot_d[i].valid && ds1_check.fail_park;
      end
    end else begin
      park_d        = group_masked(park_q, rcv_all_kill_mask, rcv_all_clear_mask);
      park_thread_d = park_thread_q;
      park_need_d   = park_need_q;
      for (int i = 0; i < Width; i++) begin
        park_d[i].valid = park_d[i].valid && park_here
                          && !(ds1_check.load_turn && ds1_choice.valid && ds1_choice.park);
      end
    end
    if (!TwoThreads) begin
      for (int i = 0; i < Width; i++) park_d[i].valid = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_q        <= '0;
      park_thread_q <= 1'b0;
      park_need_q   <= '0;
    end else begin
      park_q        <= park_d;
      park_thread_q <= thread_of(park_thread_d);
      park_need_q   <= park_need_d;
    end
  end

  // DS1 FREE-ENTRY PICK
  // The picks are made one stage early, from the valid vectors at the start of
  // the cycle less the entries that the DS2 group writes at its end. Entries
  // freed at the end of this cycle are left to the next group, which the credit
  // check already assumes. A group that did not move writes nothing, so each
  // partition also picks from the valid vector alone, and the idle bit
  // chooses between the two at the end instead of gating every free bit.
  logic     [NUM_PARTS-1:0][      Width-1:0]                  part_pick_valid;
  ent_idx_t [NUM_PARTS-1:0][      Width-1:0]                  part_pick_idx;
  logic     [NUM_PARTS-1:0][      Width-1:0][MAX_ENTRIES-1:0] part_pick_onehot;
  logic     [NUM_PARTS-1:0][      Width-1:0]                  ds2_pick_valid_q;
  ent_idx_t [NUM_PARTS-1:0][      Width-1:0]                  ds2_pick_idx_q;
  logic     [NUM_PARTS-1:0][      Width-1:0][MAX_ENTRIES-1:0] ds2_pick_onehot_q;
  logic     [NUM_PARTS-1:0][      Width-1:0]                  ds2_pick_used_q;
  logic     [NUM_PARTS-1:0][MAX_ENTRIES-1:0]                  ds2_taken_moved;

  // A DS2 group that moved takes the first picks of each partition, as many as
  // it was promised there. The picks are kept one-hot and the promise as a
  // thermometer, so that the taken vector is one AND-OR level after flops.
  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      ds2_taken_moved[p] = '0;
      for (int k = 0; k < Width; k++) begin
        ds2_taken_moved[p] = ds2_taken_moved[p] |
            (ds2_pick_onehot_q[p][k] & {MAX_ENTRIES{ds2_pick_used_q[p][k]}});
      end
    end
  end

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_pick
    localparam int Entries = part_entries(p);

    logic [Entries-1:0] free_moved;
    logic [Entries-1:0] free_recirc;
    logic [Width-1:0] valid_moved;
    logic [Width-1:0] valid_recirc;
    ent_idx_t [Width-1:0] idx_moved;
    ent_idx_t [Width-1:0] idx_recirc;
    logic [Width-1:0][Entries-1:0] onehot_moved;
    logic [Width-1:0][Entries-1:0] onehot_recirc;

    assign free_moved  = ~prt_dsp_valid_vec[p][Entries-1:0] & ~ds2_taken_moved[p][Entries-1:0];
    assign free_recirc = ~prt_dsp_valid_vec[p][Entries-1:0];

    rn_prefix_pick #(
        .NUM_ENTRIES(Entries),
        .NUM_PICKS  (Width),
        .IDX_W      (ENT_IDX_W)
    ) u_pick (
        .free_vec   (free_moved),
        .pick_valid (valid_moved),
        .pick_onehot(onehot_moved),
        .pick_idx   (idx_moved)
    );

    rn_prefix_pick #(
        .NUM_ENTRIES(Entries),
        .NUM_PICKS  (Width),
        .IDX_W      (ENT_IDX_W)
    ) u_pick_recirc (
        .free_vec   (free_recirc),
        .pick_valid (valid_recirc),
        .pick_onehot(onehot_recirc),
        .pick_idx   (idx_recirc)
    );

    assign part_pick_valid[p] = ds2_idle_part_q[p] ? valid_recirc : valid_moved;
    assign part_pick_idx[p]   = ds2_idle_part_q[p] ? idx_recirc : idx_moved;

    for (genvar k = 0; k < Width; k++) begin : g_onehot
      logic [Entries-1:0] onehot;
      assign onehot = ds2_idle_part_q[p] ? onehot_recirc[k] : onehot_moved[k];
      if (Entries < MAX_ENTRIES) begin : g_pad
        assign part_pick_onehot[p][k] = {{(MAX_ENTRIES - Entries) {1'b0}}, onehot};
      end else begin : g_full
        assign part_pick_onehot[p][k] = onehot;
      end
    end
  end

  always_ff @(posedge clk) begin
    ds2_pick_valid_q  <= part_pick_valid;
    ds2_pick_idx_q    <= part_pick_idx;
    ds2_pick_onehot_q <= part_pick_onehot;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ds2_pick_used_q <= '0;
    end else begin
      ds2_pick_used_q <= ds1_live_need;
    end
  end

  // DS2 WRITE SELECTS
  // The rank of each op among the ops of its partition is registered one-hot,
  // one set of flops per partition. Each partition's write valid and index
  // then come from its own flops and not from the shared partition field,
  // whose fan-out to every write decoder was too slow. Each partition also
  // takes the thread of its writes from a copy of its own. The partition's
  // thread counts and age matrix decode it, and one flop for all of them was
  // too slow.
  logic [NUM_PARTS-1:0][Width-1:0][Width-1:0] ds2_rank_sel_q;  // partition, op, pick
  (* keep *) thread_t [NUM_PARTS-1:0] ds2_thread_part_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ds2_rank_sel_q    <= '0;
      ds2_idle_write_q  <= '0;
      ds2_thread_part_q <= '0;
    end else begin
      ds2_rank_sel_q    <= ds1_rank_sel;
      ds2_idle_write_q  <= {NUM_PARTS{ds1_check.fail_write}};
      ds2_thread_part_q <= {NUM_PARTS{ds1_thread}};
    end
  end

  always_comb begin
    ds2_pick_ok = '0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      ds2_select[p].thread = ds2_thread_part_q[p];
      for (int i = 0; i < Width; i++) begin
        ds2_select[p].write[i] = (|ds2_rank_sel_q[p][i]) && !ds2_idle_write_q[p] &&
            !thread_flushed(rob_all_flush, ds2_thread_part_q[p]);
        ds2_select[p].idx[i] = '0;
        for (int k = 0; k < Width; k++) begin
          if (ds2_rank_sel_q[p][i][k]) begin
            ds2_select[p].idx[i] = ds2_select[p].idx[i] | ds2_pick_idx_q[p][k];
            ds2_pick_ok[i] = ds2_pick_ok[i] | ds2_pick_valid_q[p][k];
          end
        end
      end
    end
  end

endmodule
