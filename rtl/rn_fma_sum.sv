// FMA wide add of the carry-save sum, with its magnitude and sign.
module rn_fma_sum
  import rn_pkg::*;
  import rn_fma_pkg::*;
(
    input  fma_ex3_t stage_ex3,
    output fma_sum_t sum_ex3
);

  localparam int Levels = $clog2(SUM_W);

  // The sum and the sum plus one share one Kogge-Stone carry network,
  // written out as gates like the integer adder's.
  logic [Levels:0][SUM_W-1:0] generate_term;
  logic [Levels:0][SUM_W-1:0] propagate_term;
  sum_t half_sum;
  sum_t carry_plain;
  mag_t carry_plus_one;
  sum_t total;
  mag_t total_plus_one;
  logic negative;
  logic exact_zero_sign;

  // BIT GENERATE AND PROPAGATE
  assign half_sum = stage_ex3.sum_row ^ stage_ex3.carry_row;
  assign generate_term[0] = stage_ex3.sum_row & stage_ex3.carry_row;
  assign propagate_term[0] = half_sum;

  // PREFIX LEVELS
  for (genvar l = 0; l < Levels; l++) begin : g_level
    localparam int Span = 1 << l;
    for (genvar i = 0; i < SUM_W; i++) begin : g_bit
      if (i >= Span) begin : g_merge
        assign generate_term[l+1][i] = generate_term[l][i] |
            (propagate_term[l][i] & generate_term[l][i-Span]);
        assign propagate_term[l+1][i] = propagate_term[l][i] & propagate_term[l][i-Span];
      end else begin : g_pass
        assign generate_term[l+1][i]  = generate_term[l][i];
        assign propagate_term[l+1][i] = propagate_term[l][i];
      end
    end
  end

  // SUMS
  assign carry_plain = {generate_term[Levels][SUM_W-2:0], 1'b0};
  assign carry_plus_one = {
    generate_term[Levels][MAG_W-2:0] | propagate_term[Levels][MAG_W-2:0], 1'b1
  };
  assign total = half_sum ^ carry_plain;
  assign total_plus_one = half_sum[MAG_W-1:0] ^ carry_plus_one;

  // MAGNITUDE
  // With the addend inverted the total is product minus addend minus one. A
  // negative total inverts to the exact difference. A positive one takes the
  // missing one unless addend bits below the window already borrowed it. The
  // select itself is made beside the leading-zero count.
  assign negative = stage_ex3.subtract && total[SUM_W-1];

  // SIGNS
  // An exact zero from opposite signs is +0, or -0 when rounding down.
  assign exact_zero_sign = stage_ex3.subtract ? (stage_ex3.rm == RM_RDN) : stage_ex3.product_sign;

  // RECORD
  assign sum_ex3.fmt = stage_ex3.fmt;
  assign sum_ex3.rm = stage_ex3.rm;
  assign sum_ex3.special = stage_ex3.special;
  assign sum_ex3.sign = stage_ex3.product_sign ^ negative;
  assign sum_ex3.zero_sign = exact_zero_sign;
  assign sum_ex3.sticky = stage_ex3.addend_sticky;
  assign sum_ex3.total = total[MAG_W-1:0];
  assign sum_ex3.total_plus_one = total_plus_one;
  assign sum_ex3.negative = negative;
  assign sum_ex3.plus_one = stage_ex3.subtract && !stage_ex3.addend_sticky;
  assign sum_ex3.norm_limit = stage_ex3.norm_limit;
  assign sum_ex3.exp_top = stage_ex3.exp_top;

endmodule
