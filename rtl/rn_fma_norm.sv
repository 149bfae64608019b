// FMA leading-zero count and normalize shift amount.
module rn_fma_norm
  import rn_pkg::*;
  import rn_fma_pkg::*;
(
    input  fma_sum_t sum_ex3,
    output fma_ex4_t norm_ex3
);

  localparam int Levels = SHIFT_W;
  localparam int LeafW = 1 << Levels;

  mag_t limit_marker;
  logic [LeafW-1:1] padded;  // the lowest bit would feed nothing
  logic magnitude_zero;

  // LIMIT MARKER
  // A one at the normalize limit stops the count there, which saves a compare
  // after the count. It goes into the count alone, never into the magnitude.
  for (genvar bit_index = 0; bit_index < MAG_W; bit_index++) begin : g_marker
    assign limit_marker[bit_index] = sum_ex3.norm_limit == shift_t'(MAG_W - 1 - bit_index);
  end

  // LEADING-ZERO TREE
  // Node pairs merge from the LSB side up, and a node's count covers only the
  // bits below its top. The padding below the magnitude is never counted,
  // because a zero magnitude is taken from its own flag.
  assign padded = {sum_ex3.magnitude | limit_marker, {(LeafW - 1 - MAG_W) {1'b0}}};
  assign magnitude_zero = sum_ex3.magnitude == '0;

  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int Nodes = LeafW >> level;

    // All-zero flag of every node below the top. No count reads the flag of
    // the lowest node of a level, so it is left out.
    if (level < Levels) begin : g_flag
      logic [Nodes-1:1] zero;

      if (level == 0) begin : g_leaf
        assign zero = ~padded;
      end else begin : g_merge
        for (genvar node = 1; node < Nodes; node++) begin : g_node
          assign zero[node] = g_level[level-1].g_flag.zero[2*node+1] &&
              g_level[level-1].g_flag.zero[2*node];
        end
      end
    end

    // Count below the top of every node above the leaves
    if (level > 0) begin : g_count
      logic [Nodes-1:0][level-1:0] count;

      for (genvar node = 0; node < Nodes; node++) begin : g_node
        logic upper_zero;

        assign upper_zero = g_level[level-1].g_flag.zero[2*node+1];
        if (level == 1) begin : g_first
          assign count[node] = upper_zero;
        end else begin : g_later
          assign count[node] = upper_zero ? {1'b1, g_level[level-1].g_count.count[2*node]} :
              {1'b0, g_level[level-1].g_count.count[2*node+1]};
        end
      end
    end
  end

  // SHIFT AMOUNT
  // A zero magnitude comes from exact cancellation of a finite product, so
  // the shift of 255 it may take leaves its exponent below overflow.
  assign norm_ex3.norm_shift = g_level[Levels].g_count.count[0];

  // RECORD
  assign norm_ex3.fmt = sum_ex3.fmt;
  assign norm_ex3.rm = sum_ex3.rm;
  assign norm_ex3.special = sum_ex3.special;
  assign norm_ex3.sign = (magnitude_zero && !sum_ex3.sticky) ? sum_ex3.zero_sign : sum_ex3.sign;
  assign norm_ex3.sticky = sum_ex3.sticky;
  assign norm_ex3.magnitude = sum_ex3.magnitude;
  assign norm_ex3.exp_top = sum_ex3.exp_top;

endmodule
