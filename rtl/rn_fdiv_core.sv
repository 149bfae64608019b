// Radix-4 digit-recurrence datapath for FP divide and square root.
module rn_fdiv_core
  import rn_pkg::*;
  import rn_fp_pkg::*;
#(
    parameter int StepW = 5
) (
    input logic clk,

    input logic   ctl_core_load_ex,   // EX1 op loads the operand flops
    input fp_op_t ctl_core_op_ex,
    input xdata_t ctl_core_src1_ex,
    input xdata_t ctl_core_src2_ex,
    input logic   ctl_core_mcheck_ex,

    input logic ctl_core_prep,
    input logic ctl_core_iter,
    input logic ctl_core_round,

    output logic       [StepW-1:0] core_ctl_steps_prep,  // iterations after PREP, zero when special
    output fp_result_t             core_ctl_result
);

  localparam int MantW = 53;  // normalized significand, leading one at the top
  localparam int FracW = 52;
  localparam int ExpW = 13;  // unbiased exponent, signed
  localparam int LeadW = 6;
  localparam int RemW = 58;  // partial remainder in 2^-54 units, four integer bits
  localparam int EstLsb = 48;  // estimate of four times the remainder, 1/16 units
  localparam int EstW = 8;
  localparam int RootW = 54;  // significand before rounding, round bit of a double at 0
  localparam int FirstPos = 52;  // weight of the first digit
  localparam int RoundPosW = 6;
  localparam int WordW = 63;  // result without its sign
  localparam int StepsD = 26;
  localparam int StepsS = 12;
  localparam int RoundBaseS = 29;
  localparam int SingleShift = 29;  // single fraction left-aligned in a double's field

  typedef logic signed [ExpW-1:0] exp_t;
  typedef logic [RemW-1:0] rem_t;
  typedef logic signed [2:0] digit_t;

  typedef struct packed {
    logic sign;
    logic zero;
    logic infinity;
    logic nan;
    logic snan;
    exp_t exp;
    logic [MantW-1:0] mant;
  } operand_t;

  typedef struct packed {
    logic [WordW-1:0] word;
    logic [WordW-1:0] word_up;
    logic             round_bit;
    logic             low_sticky;
    logic             lsb;
    logic             all_ones;     // every significand bit set, for tininess
    logic             full_lsb;
    logic             full_round;
    logic             full_sticky;
  } candidate_t;

  // UNPACK
  function automatic logic [LeadW-1:0] leading_zeros(logic [FracW-1:0] frac);
    logic [LeadW-1:0] count;
    count = LeadW'(FracW);
    for (int bit_idx = 0; bit_idx < FracW; bit_idx++) begin
      if (frac[bit_idx]) count = LeadW'(FracW - 1 - bit_idx);
    end
    return count;
  endfunction

  function automatic operand_t unpack(xdata_t word, logic is_double);
    operand_t             result;
    logic     [     31:0] single;
    logic     [     10:0] exp_field;
    logic     [FracW-1:0] frac;
    logic                 exp_ones;
    logic                 exp_zero;
    logic     [LeadW-1:0] lead;
    logic     [FracW-1:0] frac_norm;
    single = unbox_s(word);
    if (is_double) begin
      result.sign = word[63];
      exp_field   = word[62:52];
      frac        = word[FracW-1:0];
      exp_ones    = &word[62:52];
    end else begin
      result.sign = single[31];
      exp_field   = {3'b000, single[30:23]};
      frac        = {single[22:0], {SingleShift{1'b0}}};
      exp_ones    = &single[30:23];
    end
    exp_zero = exp_field == '0;
    lead = leading_zeros(frac);
    frac_norm = frac << lead;
    result.zero = exp_zero && (frac == '0);
    result.infinity = exp_ones && (frac == '0);
    result.nan = exp_ones && (frac != '0);
    result.snan = exp_ones && (frac != '0) && !frac[FracW-1];
    result.mant = exp_zero ? {frac_norm, 1'b0} : {1'b1, frac};
    result.exp    = exp_zero ? -exp_t'(is_double ? D_BIAS : S_BIAS) - exp_t'(lead) :
        exp_t'(exp_field) - exp_t'(is_double ? D_BIAS : S_BIAS);
    return result;
  endfunction

  // DIGIT SELECTION
  // Thresholds in 1/16 on the estimate of four times the remainder, one row
  // per eighth of the divisor in [1, 2). The rows also hold for the square
  // root with the divisor replaced by twice the partial root, from the second
  // digit on, which is why some thresholds sit off the middle of their range.
  function automatic digit_t select_digit(logic signed [EstW-1:0] estimate, logic [2:0] row);
    logic signed [EstW-1:0] above_two;
    logic signed [EstW-1:0] above_one;
    logic signed [EstW-1:0] above_zero;
    logic signed [EstW-1:0] above_minus_one;
    unique case (row)
      3'd0: {above_two, above_one, above_zero, above_minus_one} = {8'sd25, 8'sd8, -8'sd8, -8'sd25};
      3'd1: {above_two, above_one, above_zero, above_minus_one} = {8'sd28, 8'sd8, -8'sd9, -8'sd28};
      3'd2:
      {above_two, above_one, above_zero, above_minus_one} = {8'sd31, 8'sd10, -8'sd10, -8'sd32};
      3'd3:
      {above_two, above_one, above_zero, above_minus_one} = {8'sd34, 8'sd11, -8'sd11, -8'sd34};
      3'd4:
      {above_two, above_one, above_zero, above_minus_one} = {8'sd37, 8'sd12, -8'sd12, -8'sd36};
      3'd5:
      {above_two, above_one, above_zero, above_minus_one} = {8'sd40, 8'sd13, -8'sd13, -8'sd40};
      3'd6:
      {above_two, above_one, above_zero, above_minus_one} = {8'sd43, 8'sd14, -8'sd14, -8'sd43};
      default: begin
        {above_two, above_one, above_zero, above_minus_one} = {8'sd46, 8'sd15, -8'sd15, -8'sd46};
      end
    endcase
    if (estimate >= above_two) return 3'sd2;
    if (estimate >= above_one) return 3'sd1;
    if (estimate >= above_zero) return 3'sd0;
    if (estimate >= above_minus_one) return -3'sd1;
    return -3'sd2;
  endfunction

  // ROUNDING
  function automatic logic round_up(fp_rm_e rm, logic sign, logic lsb, logic round_bit,
                                    logic sticky);
    unique case (rm)
      RM_RNE:  return round_bit && (sticky || lsb);
      RM_RTZ:  return 1'b0;
      RM_RDN:  return sign && (round_bit || sticky);
      RM_RUP:  return !sign && (round_bit || sticky);
      default: return round_bit;
    endcase
  endfunction

  operand_t                    src1_ex;
  operand_t                    src2_ex;
  operand_t                    src1_q;
  operand_t                    src2_q;
  fp_op_t                      op_q;
  logic                        mcheck_q;

  logic                        is_sqrt;
  logic                        is_double;
  logic                        prescale;
  logic                        exp_odd;
  logic        [      MantW:0] dividend;
  logic        [      MantW:0] radicand;
  rem_t                        divisor;
  rem_t                        sum_init;
  rem_t                        carry_init;
  rem_t                        root_init;
  rem_t                        root_less_init;
  digit_t                      sqrt_first;

  logic                        special;
  logic                        special_nv;
  logic                        special_dz;
  logic                        special_nan;
  logic                        special_inf;
  logic                        special_zero;
  logic                        result_sign;
  xdata_t                      special_data;

  rem_t                        sum_q;
  rem_t                        carry_q;
  rem_t                        root_q;  // quotient or root, digits enter at the position bit
  rem_t                        root_less_q;  // the same less one unit of the last digit
  rem_t                        pos_q;
  logic                        prescale_q;
  logic                        special_q;
  xdata_t                      special_data_q;
  fflags_t                     special_flags_q;
  logic                        sign_q;

  rem_t                        step_sum;
  rem_t                        step_carry;
  rem_t                        step_root;
  rem_t                        step_root_less;
  rem_t                        step_pos;
  logic        [          2:0] step_row;
  logic signed [     EstW-1:0] estimate;
  logic                        unused_estimate_carry;
  logic        [     RemW-2:0] majority;
  digit_t                      digit;
  rem_t                        multiple;
  logic                        multiple_carry;
  rem_t                        shifted_sum;
  rem_t                        shifted_carry;
  rem_t                        next_sum;
  rem_t                        next_carry;
  logic        [          1:0] digit_bits;
  logic        [          1:0] digit_less_bits;
  rem_t                        next_root;
  rem_t                        next_root_less;

  exp_t                        exp_result;
  exp_t                        exp_min;
  exp_t                        exp_max;
  exp_t                        exp_bias;
  exp_t                        exp_shift;
  exp_t                        round_pos_full;
  logic                        result_normal;
  logic        [RoundPosW-1:0] round_pos;
  logic        [RoundPosW-1:0] round_pos_q;
  logic        [         10:0] exp_field_q;
  logic                        overflow_q;
  logic                        tiny_deep_q;
  logic                        tiny_edge_q;

  rem_t                        remainder;
  logic                        unused_remainder_carry;
  logic                        remainder_neg;
  logic                        remainder_nonzero;
  candidate_t                  cand_root;
  candidate_t                  cand_less;
  candidate_t                  cand;
  logic                        cand_sticky;
  logic                        cand_up;
  logic                        cand_full_up;
  logic                        inexact;
  logic                        tiny;
  logic        [    WordW-1:0] word;
  logic                        overflow_round;
  xdata_t                      overflow_data;
  xdata_t                      rounded_data;
  fp_result_t                  result_d;
  fp_result_t                  result_q;

  // EX1: UNPACK AND NORMALIZE
  assign src1_ex = unpack(ctl_core_src1_ex, ctl_core_op_ex.fmt == FMT_D);
  assign src2_ex = unpack(ctl_core_src2_ex, ctl_core_op_ex.fmt == FMT_D);

  always_ff @(posedge clk) begin
    if (ctl_core_load_ex) begin
      src1_q   <= src1_ex;
      src2_q   <= src2_ex;
      op_q     <= ctl_core_op_ex;
      mcheck_q <= ctl_core_mcheck_ex;
    end
  end

  assign is_sqrt   = op_q.uop == UOP_FSQRT;
  assign is_double = op_q.fmt == FMT_D;

  // PREP: SPECIAL OPERANDS
  always_comb begin
    special_nv   = 1'b0;
    special_dz   = 1'b0;
    special_nan  = 1'b0;
    special_inf  = 1'b0;
    special_zero = 1'b0;
    result_sign  = src1_q.sign ^ src2_q.sign;
    if (is_sqrt) begin
      result_sign = src1_q.sign;
      special_nv  = src1_q.snan || (src1_q.sign && !src1_q.zero && !src1_q.nan);
      if (src1_q.nan || special_nv) special_nan = 1'b1;
      else if (src1_q.zero) special_zero = 1'b1;
      else if (src1_q.infinity) special_inf = 1'b1;
    end else begin
      special_nv = src1_q.snan || src2_q.snan || (src1_q.zero && src2_q.zero) ||
          (src1_q.infinity && src2_q.infinity);
      if (src1_q.nan || src2_q.nan || special_nv) special_nan = 1'b1;
      else if (src1_q.infinity) special_inf = 1'b1;
      else if (src2_q.zero) begin
        special_inf = 1'b1;
        special_dz  = 1'b1;
      end else if (src1_q.zero || src2_q.infinity) special_zero = 1'b1;
    end
  end

  assign special = special_nan || special_inf || special_zero || mcheck_q;

  always_comb begin
    special_data = '0;
    if (special_nan) begin
      special_data = canonical_nan(op_q.fmt);
    end else if (is_double) begin
      special_data = {result_sign, {11{special_inf}}, 52'd0};
    end else begin
      special_data = box_s({result_sign, {8{special_inf}}, 23'd0});
    end
  end

  assign core_ctl_steps_prep = special ? '0 : StepW'(is_double ? StepsD : StepsS);

  // PREP: FIRST REMAINDER
  // A quotient below one is avoided by doubling the dividend, so every
  // quotient lies in [1, 2) and the recurrence starts from (x - d) / 2 in
  // carry-save form. The square root starts from x - 1 with the radicand
  // scaled into [1/4, 1) and a root of one.
  assign prescale = src1_q.mant < src2_q.mant;
  assign dividend = prescale ? {src1_q.mant, 1'b0} : {1'b0, src1_q.mant};
  assign exp_odd = src1_q.exp[0];
  assign radicand = exp_odd ? {src1_q.mant, 1'b0} : {1'b0, src1_q.mant};
  assign divisor = {3'b000, src2_q.mant, 2'b00};

  always_comb begin
    if (is_sqrt) begin
      sum_init       = RemW'(radicand);
      carry_init     = {4'b1111, 54'd0};
      root_init      = {4'b0001, 54'd0};
      root_less_init = '0;
    end else begin
      sum_init       = {3'b000, dividend, 1'b1};
      carry_init     = ~{4'b0000, src2_q.mant, 1'b0};
      root_init      = '0;
      root_less_init = {4'b1111, 54'd0};
    end
  end

  // The first root digit comes from the radicand alone, because the table
  // needs a partial root closer than one to its final value.
  always_comb begin
    if (radicand[MantW:MantW-3] < 4'd6) sqrt_first = -3'sd2;
    else if (radicand[MantW:MantW-3] < 4'd12) sqrt_first = -3'sd1;
    else sqrt_first = 3'sd0;
  end

  // ONE RADIX-4 STEP
  // PREP runs the first step on the start values, every ITER cycle the next.
  assign step_sum       = ctl_core_prep ? sum_init : sum_q;
  assign step_carry     = ctl_core_prep ? carry_init : carry_q;
  assign step_root      = ctl_core_prep ? root_init : root_q;
  assign step_root_less = ctl_core_prep ? root_less_init : root_less_q;
  assign step_pos       = ctl_core_prep ? RemW'(1) << FirstPos : pos_q;

  always_comb begin
    if (!is_sqrt) step_row = src2_q.mant[MantW-2-:3];
    else if (step_root[RemW-1:RemW-4] != '0) step_row = 3'd7;
    else if (!step_root[RemW-5]) step_row = 3'd0;
    else step_row = step_root[RemW-6-:3];
  end

  rn_adder #(
      .WIDTH(EstW)
  ) u_estimate (
      .a        (step_sum[EstLsb+:EstW]),
      .b        (step_carry[EstLsb+:EstW]),
      .carry_in (1'b0),
      .sum      (estimate),
      .carry_out(unused_estimate_carry)
  );

  assign digit = (ctl_core_prep && is_sqrt) ? sqrt_first : select_digit(estimate, step_row);

  // Multiple of the divisor, or for the root 2Sq + q^2 4^-(j+1) with the
  // digit's bits set below the shifted partial root.
  always_comb begin
    multiple       = '0;
    multiple_carry = 1'b0;
    if (is_sqrt) begin
      unique case (digit)
        3'sd1: begin
          multiple       = ~((step_root << 1) | step_pos);
          multiple_carry = 1'b1;
        end
        3'sd2: begin
          multiple       = ~((step_root << 2) | (step_pos << 2));
          multiple_carry = 1'b1;
        end
        -3'sd1:  multiple = (step_root_less << 1) | (step_pos << 2) | (step_pos << 1) | step_pos;
        -3'sd2:  multiple = (step_root_less << 2) | (step_pos << 3) | (step_pos << 2);
        default: ;
      endcase
    end else begin
      unique case (digit)
        3'sd1: begin
          multiple       = ~divisor;
          multiple_carry = 1'b1;
        end
        3'sd2: begin
          multiple       = ~(divisor << 1);
          multiple_carry = 1'b1;
        end
        -3'sd1:  multiple = divisor;
        -3'sd2:  multiple = divisor << 1;
        default: ;
      endcase
    end
  end

  assign shifted_sum = step_sum << 2;
  assign shifted_carry = step_carry << 2;
  assign next_sum = shifted_sum ^ shifted_carry ^ multiple;
  assign majority = (shifted_sum[RemW-2:0] & shifted_carry[RemW-2:0]) |
      (shifted_sum[RemW-2:0] & multiple[RemW-2:0]) | (shifted_carry[RemW-2:0] & multiple[RemW-2:0]);
  assign next_carry = {majority, multiple_carry};

  // On-the-fly conversion of the signed digits
  assign digit_bits = digit[1:0];
  assign digit_less_bits = 2'(digit - 3'sd1);

  always_comb begin
    next_root = (digit >= 0) ? step_root : step_root_less;
    if (digit_bits[1]) next_root = next_root | (step_pos << 1);
    if (digit_bits[0]) next_root = next_root | step_pos;
    next_root_less = (digit > 0) ? step_root : step_root_less;
    if (digit_less_bits[1]) next_root_less = next_root_less | (step_pos << 1);
    if (digit_less_bits[0]) next_root_less = next_root_less | step_pos;
  end

  always_ff @(posedge clk) begin
    if (ctl_core_prep || ctl_core_iter) begin
      sum_q       <= next_sum;
      carry_q     <= next_carry;
      root_q      <= next_root;
      root_less_q <= next_root_less;
      pos_q       <= step_pos >> 2;
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_core_prep) begin
      prescale_q      <= prescale && !is_sqrt;
      special_q       <= special;
      special_data_q  <= mcheck_q ? '0 : special_data;
      special_flags_q <= mcheck_q ? '0 : {special_nv, special_dz, 3'b000};
      sign_q          <= result_sign;
    end
  end

  // ITER: EXPONENT AND ROUND POSITION
  // These depend on flops only, so they are registered every iteration and
  // settle long before ROUND.
  assign exp_min = is_double ? exp_t'(1 - D_BIAS) : exp_t'(1 - S_BIAS);
  assign exp_max = is_double ? exp_t'(D_BIAS) : exp_t'(S_BIAS);
  assign exp_bias = is_double ? exp_t'(D_BIAS) : exp_t'(S_BIAS);
  assign exp_result = is_sqrt ? (src1_q.exp >>> 1) : (src1_q.exp - src2_q.exp - exp_t'(prescale_q));
  assign result_normal = exp_result >= exp_min;
  assign exp_shift = exp_min - exp_result;

  assign round_pos_full = exp_shift + exp_t'(is_double ? 0 : RoundBaseS);

  always_comb begin
    round_pos = RoundPosW'(is_double ? 0 : RoundBaseS);
    if (!result_normal) begin
      if (round_pos_full > exp_t'(2 ** RoundPosW - 1)) round_pos = '1;
      else round_pos = RoundPosW'(round_pos_full);
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_core_iter) begin
      round_pos_q <= round_pos;
      exp_field_q <= result_normal ? 11'(exp_result + exp_bias) : '0;
      overflow_q  <= exp_result > exp_max;
      tiny_deep_q <= exp_result < exp_min - exp_t'(1);
      tiny_edge_q <= exp_result == exp_min - exp_t'(1);
    end
  end

  // ROUND
  // The final remainder picks the quotient or the quotient less one unit,
  // and every other part of the rounding is formed for both beside it.
  rn_adder #(
      .WIDTH(RemW)
  ) u_remainder (
      .a        (sum_q),
      .b        (carry_q),
      .carry_in (1'b0),
      .sum      (remainder),
      .carry_out(unused_remainder_carry)
  );

  assign remainder_neg     = remainder[RemW-1];
  assign remainder_nonzero = remainder != '0;

  function automatic candidate_t form_candidate(logic [RootW-1:0] root, logic is_sqrt_op,
                                                logic is_double_op, logic [RoundPosW-1:0] pos,
                                                logic [10:0] exp_field);
    candidate_t             result;
    logic       [RootW-1:0] mant;
    logic       [RootW-1:0] low_mask;
    logic       [FracW-1:0] shifted;
    logic       [WordW-1:0] word_up;
    mant = is_sqrt_op ? root : {1'b1, root[RootW-2:0]};
    low_mask = ~({RootW{1'b1}} << pos);
    shifted = FracW'(mant >> ({1'b0, pos} + 7'd1));
    result.round_bit = (pos < RoundPosW'(RootW)) ? mant[pos] : 1'b0;
    result.low_sticky = (mant & low_mask) != '0;
    result.lsb = shifted[0];
    if (is_double_op) begin
      result.word        = {exp_field, shifted[FracW-1:0]};
      result.all_ones    = &mant[RootW-1:1];
      result.full_lsb    = mant[1];
      result.full_round  = mant[0];
      result.full_sticky = 1'b0;
    end else begin
      result.word        = WordW'({exp_field[7:0], shifted[22:0]});
      result.all_ones    = &mant[RootW-1:RoundBaseS+1];
      result.full_lsb    = mant[RoundBaseS+1];
      result.full_round  = mant[RoundBaseS];
      result.full_sticky = mant[RoundBaseS-1:0] != '0;
    end
    word_up = result.word + WordW'(1);
    result.word_up = word_up;
    return result;
  endfunction

  assign cand_root = form_candidate(
      root_q[RootW-1:0], is_sqrt, is_double, round_pos_q, exp_field_q
  );
  assign cand_less = form_candidate(
      root_less_q[RootW-1:0], is_sqrt, is_double, round_pos_q, exp_field_q
  );

  // Below zero the true remainder is positive after the correction, so the
  // lesser candidate is always inexact.
  assign cand = remainder_neg ? cand_less : cand_root;
  assign cand_sticky = cand.low_sticky || remainder_nonzero;
  assign cand_up = round_up(op_q.rm, sign_q, cand.lsb, cand.round_bit, cand_sticky);
  assign cand_full_up = cand.all_ones && round_up(
      op_q.rm, sign_q, cand.full_lsb, cand.full_round, cand.full_sticky || remainder_nonzero
  );

  assign inexact = cand.round_bit || cand_sticky;
  assign tiny = tiny_deep_q || (tiny_edge_q && !cand_full_up);
  assign word = cand_up ? cand.word_up : cand.word;
  assign overflow_round = is_double ? (&word[62:52]) : (&word[30:23]);

  always_comb begin
    if (op_q.rm == RM_RTZ || (op_q.rm == RM_RDN && !sign_q) || (op_q.rm == RM_RUP && sign_q)) begin
      overflow_data = is_double ? {sign_q, 63'h7fef_ffff_ffff_ffff} :
          box_s({sign_q, 31'h7f7f_ffff});
    end else begin
      overflow_data = is_double ? {sign_q, 63'h7ff0_0000_0000_0000} :
          box_s({sign_q, 31'h7f80_0000});
    end
  end

  assign rounded_data = is_double ? {sign_q, word} : box_s({sign_q, word[30:0]});

  always_comb begin
    if (special_q) begin
      result_d.data  = special_data_q;
      result_d.flags = special_flags_q;
    end else if (overflow_q) begin
      result_d.data  = overflow_data;
      result_d.flags = 5'b00101;
    end else begin
      result_d.data  = rounded_data;
      result_d.flags = {2'b00, overflow_round, tiny && inexact, inexact || overflow_round};
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_core_round) result_q <= result_d;
  end

  assign core_ctl_result = result_q;

endmodule
