// FMA normalize, round, exception flags and result pack.
module rn_fma_round
  import rn_pkg::*;
  import rn_fp_pkg::*;
  import rn_fma_pkg::*;
(
    input  fma_ex4_t   stage_ex4,
    output fp_result_t result_ex4
);

  localparam int SPrec = S_MAN_W + 1;
  localparam int DPrec = D_MAN_W + 1;
  localparam int STop = MAG_W - SPrec;  // bit of a single's LSB after the normalize
  localparam int DTop = MAG_W - DPrec;

  // Round away from zero, given the LSB, the guard bit and the sticky bit
  function automatic logic round_up(fp_rm_e rm, logic sign, logic lsb, logic guard, logic sticky);
    case (rm)
      RM_RNE:  return guard && (sticky || lsb);
      RM_RDN:  return sign && (guard || sticky);
      RM_RUP:  return !sign && (guard || sticky);
      RM_RMM:  return guard;
      default: return 1'b0;
    endcase
  endfunction

  // Magnitude bit that the normalize shift leaves at or below a given bit
  function automatic logic below_after_shift(shift_t shift, int bit_index, int limit);
    return (bit_index <= limit) && (int'(shift) <= limit - bit_index);
  endfunction

  mag_t normalized;
  mag_t below_s;
  mag_t below_d;
  mag_t below_tiny_s;
  mag_t below_tiny_d;
  logic round_s;
  logic round_d;
  exp_t exp_normal;
  logic sign;
  fp_rm_e rm;

  logic [SPrec-1:0] keep_s;
  logic guard_s;
  logic sticky_s;
  logic [SPrec:0] rounded_s;
  logic tiny_s;
  logic [DPrec-1:0] keep_d;
  logic guard_d;
  logic sticky_d;
  logic [DPrec:0] rounded_d;
  logic tiny_d;

  logic single;
  logic carry;
  logic hidden;
  logic inexact;
  logic tiny;
  logic overflow;
  logic over_kept;
  logic over_carried;
  logic to_inf;
  exp_t exp_final;
  logic [D_EXP_W-1:0] exp_field_d;
  logic [S_EXP_W-1:0] exp_field_s;
  xdata_t finite_d;
  xdata_t finite_s;
  xdata_t overflow_d;
  xdata_t overflow_s;

  // NORMALIZE
  // Only the bits down to the round bit below a double's LSB are used after
  // the shift. The sticky bits under them come from the magnitude before the
  // shift, by masks that the shift amount decodes beside the shifter.
  assign normalized = stage_ex4.magnitude << stage_ex4.norm_shift;

  for (genvar bit_index = 0; bit_index < MAG_W; bit_index++) begin : g_below
    assign below_s[bit_index] = below_after_shift(stage_ex4.norm_shift, bit_index, STop - 2);
    assign below_d[bit_index] = below_after_shift(stage_ex4.norm_shift, bit_index, DTop - 2);
    assign below_tiny_s[bit_index] = below_after_shift(stage_ex4.norm_shift, bit_index, STop - 3);
    assign below_tiny_d[bit_index] = below_after_shift(stage_ex4.norm_shift, bit_index, DTop - 3);
  end
  assign exp_normal = stage_ex4.exp_top - exp_t'({1'b0, stage_ex4.norm_shift});
  assign sign = stage_ex4.sign;
  assign rm = stage_ex4.rm;
  assign single = stage_ex4.fmt == FMT_S;

  // ROUND
  assign keep_s = normalized[MAG_W-1-:SPrec];
  assign guard_s = normalized[STop-1];
  assign sticky_s = |(stage_ex4.magnitude & below_s) || stage_ex4.sticky;
  assign round_s = round_up(rm, sign, keep_s[0], guard_s, sticky_s);
  assign rounded_s = round_s ? {1'b0, keep_s} + 1'b1 : {1'b0, keep_s};

  assign keep_d = normalized[MAG_W-1-:DPrec];
  assign guard_d = normalized[DTop-1];
  assign sticky_d = |(stage_ex4.magnitude & below_d) || stage_ex4.sticky;
  assign round_d = round_up(rm, sign, keep_d[0], guard_d, sticky_d);
  assign rounded_d = round_d ? {1'b0, keep_d} + 1'b1 : {1'b0, keep_d};

  // TININESS AFTER ROUNDING
  // A denormal result is tiny unless rounding it at full precision, one bit
  // lower than the denormal LSB, would carry into the smallest normal.
  assign tiny_s = !normalized[MAG_W-1] && !(&normalized[MAG_W-2-:SPrec] && round_up(
      rm, sign, 1'b1, normalized[STop-2], |(stage_ex4.magnitude & below_tiny_s) || stage_ex4.sticky
  ));
  assign tiny_d = !normalized[MAG_W-1] && !(&normalized[MAG_W-2-:DPrec] && round_up(
      rm, sign, 1'b1, normalized[DTop-2], |(stage_ex4.magnitude & below_tiny_d) || stage_ex4.sticky
  ));

  // FORMAT SELECT
  assign carry = single ? rounded_s[SPrec] : rounded_d[DPrec];
  assign hidden = single ? rounded_s[SPrec-1] : rounded_d[DPrec-1];
  assign inexact = single ? (guard_s || sticky_s) : (guard_d || sticky_d);
  assign tiny = single ? tiny_s : tiny_d;

  // OVERFLOW
  // Both outcomes of the rounding carry are compared ahead of it.
  assign over_kept = exp_normal > exp_t'(single ? S_EMAX : D_EMAX);
  assign over_carried = exp_normal >= exp_t'(single ? S_EMAX : D_EMAX);
  assign overflow = carry ? over_carried : over_kept;
  assign to_inf = (rm == RM_RNE) || (rm == RM_RMM) || ((rm == RM_RUP) && !sign) ||
      ((rm == RM_RDN) && sign);

  // PACK
  assign exp_final = exp_normal + exp_t'(carry);
  assign exp_field_d = (carry || hidden) ? exp_final[D_EXP_W-1:0] : '0;
  assign exp_field_s = (carry || hidden) ? S_EXP_W'(exp_final - exp_t'(S_REBIAS)) : '0;

  assign finite_d = {sign, exp_field_d, rounded_d[D_MAN_W-1:0]};
  assign finite_s = box_s({sign, exp_field_s, rounded_s[S_MAN_W-1:0]});
  assign overflow_d = to_inf ? {sign, {D_EXP_W{1'b1}}, {D_MAN_W{1'b0}}} :
      {sign, {(D_EXP_W - 1) {1'b1}}, 1'b0, {D_MAN_W{1'b1}}};
  assign overflow_s = box_s(
      to_inf ? {sign, {S_EXP_W{1'b1}}, {S_MAN_W{1'b0}}} :
                                     {sign, {(S_EXP_W - 1) {1'b1}}, 1'b0, {S_MAN_W{1'b1}}}
  );

  // RESULT
  always_comb begin
    result_ex4.flags = '0;
    if (stage_ex4.special.valid) begin
      if (stage_ex4.special.nan) begin
        result_ex4.data = canonical_nan(stage_ex4.fmt);
      end else if (single) begin
        result_ex4.data = box_s({stage_ex4.special.sign, {S_EXP_W{1'b1}}, {S_MAN_W{1'b0}}});
      end else begin
        result_ex4.data = {stage_ex4.special.sign, {D_EXP_W{1'b1}}, {D_MAN_W{1'b0}}};
      end
      result_ex4.flags[FFLAG_NV] = stage_ex4.special.invalid;
    end else if (overflow) begin
      result_ex4.data = single ? overflow_s : overflow_d;
      result_ex4.flags[FFLAG_OF] = 1'b1;
      result_ex4.flags[FFLAG_NX] = 1'b1;
    end else begin
      result_ex4.data = single ? finite_s : finite_d;
      result_ex4.flags[FFLAG_UF] = tiny && inexact;
      result_ex4.flags[FFLAG_NX] = inexact;
    end
  end

endmodule
