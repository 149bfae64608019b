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

  logic [LeafW-1:0] padded;
  shift_t zero_count;
  logic magnitude_zero;

  // LEADING-ZERO TREE
  // Node pairs merge from the LSB side up, and a node's count covers only the
  // bits below its top. The padding below the magnitude is never counted,
  // because a zero magnitude is taken from the top node's flag.
  assign padded = {sum_ex3.magnitude, {(LeafW - MAG_W) {1'b0}}};

  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int Nodes = LeafW >> level;
    logic [Nodes-1:0] zero;

    if (level == 0) begin : g_leaf
      assign zero = ~padded;
    end else begin : g_node
      logic [Nodes-1:0][level-1:0] count;

      for (genvar node = 0; node < Nodes; node++) begin : g_merge
        logic upper_zero;

        assign upper_zero = g_level[level-1].zero[2*node+1];
        assign zero[node] = upper_zero && g_level[level-1].zero[2*node];
        if (level == 1) begin : g_first
          assign count[node] = upper_zero;
        end else begin : g_later
          assign count[node] = upper_zero ? {1'b1, g_level[level-1].g_node.count[2*node]} :
              {1'b0, g_level[level-1].g_node.count[2*node+1]};
        end
      end
    end
  end

  assign zero_count = g_level[Levels].g_node.count[0];
  assign magnitude_zero = g_level[Levels].zero[0];

  // SHIFT AMOUNT
  assign norm_ex3.norm_shift = (zero_count < sum_ex3.norm_limit) ? zero_count : sum_ex3.norm_limit;

  // RECORD
  assign norm_ex3.fmt = sum_ex3.fmt;
  assign norm_ex3.rm = sum_ex3.rm;
  assign norm_ex3.special = sum_ex3.special;
  assign norm_ex3.sign = (magnitude_zero && !sum_ex3.sticky) ? sum_ex3.zero_sign : sum_ex3.sign;
  assign norm_ex3.sticky = sum_ex3.sticky;
  assign norm_ex3.magnitude = sum_ex3.magnitude;
  assign norm_ex3.exp_top = sum_ex3.exp_top;

endmodule
