// Parallel-prefix picker of the lowest free entries, in index order.
module rn_prefix_pick #(
    parameter int NUM_ENTRIES = 24,
    parameter int NUM_PICKS   = 6,
    parameter int IDX_W       = 5
) (
    input  logic [NUM_ENTRIES-1:0]                  free_vec,
    output logic [  NUM_PICKS-1:0]                  pick_valid,
    output logic [  NUM_PICKS-1:0][NUM_ENTRIES-1:0] pick_onehot,
    output logic [  NUM_PICKS-1:0][      IDX_W-1:0] pick_idx
);

  // Counts are thermometer codes that saturate one above the last pick, which
  // is all a pick needs to see. Bit j of a count is set when the count exceeds
  // j. Adding two of them is one AND-OR level per bit, so each prefix level
  // costs two gates where a binary count would need a carry chain.
  localparam int CountW = NUM_PICKS + 1;
  localparam int Levels = $clog2(NUM_ENTRIES);

  typedef logic [CountW-1:0] count_t;

  function automatic count_t count_add(count_t left, count_t right);
    count_t sum;
    for (int j = 0; j < CountW; j++) begin
      sum[j] = left[j] | right[j];
      for (int i = 0; i < j; i++) begin
        sum[j] = sum[j] | (left[i] & right[j-1-i]);
      end
    end
    return sum;
  endfunction

  // INCLUSIVE PREFIX COUNT
  // Kogge-Stone levels, so the depth grows with log2 of the entry count.
  count_t [NUM_ENTRIES-1:0] free_prefix;

  always_comb begin
    count_t [Levels:0][NUM_ENTRIES-1:0] level_sum;
    level_sum = '0;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      level_sum[0][i] = count_t'(free_vec[i]);
    end
    for (int level = 0; level < Levels; level++) begin
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        if (i >= (1 << level)) begin
          level_sum[level+1][i] = count_add(level_sum[level][i], level_sum[level][i-(1<<level)]);
        end else begin
          level_sum[level+1][i] = level_sum[level][i];
        end
      end
    end
    free_prefix = level_sum[Levels];
  end

  // PICKS
  // Pick k is the free entry whose inclusive count is exactly k + 1.
  always_comb begin
    for (int k = 0; k < NUM_PICKS; k++) begin
      pick_idx[k] = '0;
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        pick_onehot[k][i] = free_vec[i] && free_prefix[i][k] && !free_prefix[i][k+1];
        if (pick_onehot[k][i]) begin
          pick_idx[k] = pick_idx[k] | IDX_W'(i);
        end
      end
      pick_valid[k] = |pick_onehot[k];
    end
  end

endmodule
