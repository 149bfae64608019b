// FMA operand unpack, special results, addend alignment and Booth encode.
module rn_fma_unpack
  import rn_pkg::*;
  import rn_fp_pkg::*;
  import rn_fma_pkg::*;
(
    input  fp_op_t         op_ex1,
    input  xdata_t   [2:0] operand_ex1,
    output fma_ex2_t       stage_ex1
);

  // Addend shift for equal product and addend exponents, and the exponent
  // of the window's top bit above the product's and above the addend's
  localparam int AlignBias = ADDEND_TOP_OFS - PROD_OFS - (SIG_W - 1);
  localparam int ProductTopOfs = MAG_W - 1 - PROD_OFS - 2 * (SIG_W - 1);
  localparam int AddendTopOfs = MAG_W - 1 - ADDEND_TOP_OFS - (SIG_W - 1);
  localparam int DigitBits = 2 * DIGITS;  // top bit index of the padded multiplier

  typedef struct packed {
    logic sign;
    exp_t exponent;
    sig_t significand;
    logic zero;
    logic infinite;
    logic nan;
    logic snan;
  } unpacked_t;

  localparam unpacked_t One = '{
      sign: 1'b0,
      exponent: exp_t'(D_BIAS),
      significand: sig_t'(1) << (SIG_W - 1),
      zero: 1'b0,
      infinite : 1'b0,
      nan: 1'b0,
      snan: 1'b0
  };

  function automatic unpacked_t unpack(xdata_t word, fp_fmt_e fmt);
    unpacked_t result;
    logic [31:0] single;
    logic [S_EXP_W-1:0] exponent_s;
    logic [D_EXP_W-1:0] exponent_d;
    logic exp_zero;
    logic exp_ones;
    logic man_zero;
    logic quiet;

    single = unbox_s(word);
    if (fmt == FMT_S) begin
      exp_zero = single[30:23] == '0;
      exp_ones = &single[30:23];
      man_zero = single[22:0] == '0;
      quiet = single[22];
      result.sign = single[31];
      exponent_s = exp_zero ? S_EXP_W'(1) : single[30:23];
      result.exponent = {{(EXP_W - S_EXP_W) {1'b0}}, exponent_s} + exp_t'(S_REBIAS);
      result.significand = {!exp_zero, single[22:0], {(SIG_W - 1 - S_MAN_W) {1'b0}}};
    end else begin
      exp_zero = word[62:52] == '0;
      exp_ones = &word[62:52];
      man_zero = word[51:0] == '0;
      quiet = word[51];
      result.sign = word[63];
      exponent_d = exp_zero ? D_EXP_W'(1) : word[62:52];
      result.exponent = {{(EXP_W - D_EXP_W) {1'b0}}, exponent_d};
      result.significand = {!exp_zero, word[51:0]};
    end
    result.zero = exp_zero && man_zero;
    result.infinite = exp_ones && man_zero;
    result.nan = exp_ones && !man_zero;
    result.snan = exp_ones && !man_zero && !quiet;
    return result;
  endfunction

  unpacked_t [2:0] source;
  unpacked_t mul_a;
  unpacked_t mul_b;
  unpacked_t addend;
  logic is_add;
  logic is_mul;
  logic negate_product;
  logic negate_addend;
  logic product_sign;
  logic addend_sign;
  logic subtract;
  logic product_zero;
  logic product_inf;
  logic mul_invalid;
  logic add_invalid;
  logic any_nan;
  logic any_snan;
  exp_t exp_product;
  exp_t shift_raw;
  logic [DigitBits:0] multiplier;

  // UNPACK
  for (genvar i = 0; i < 3; i++) begin : g_source
    assign source[i] = unpack(operand_ex1[i], op_ex1.fmt);
  end

  // OPERAND ROLES
  // The addend of FMUL is a zero of the product's sign, so that an exact zero
  // product keeps its sign in every rounding mode.
  assign is_add = (op_ex1.uop == UOP_FADD) || (op_ex1.uop == UOP_FSUB);
  assign is_mul = op_ex1.uop == UOP_FMUL;
  assign negate_product = (op_ex1.uop == UOP_FNMSUB) || (op_ex1.uop == UOP_FNMADD);
  assign negate_addend = (op_ex1.uop == UOP_FMSUB) || (op_ex1.uop == UOP_FNMADD) ||
      (op_ex1.uop == UOP_FSUB);

  assign mul_a = source[0];
  assign mul_b = is_add ? One : source[1];
  assign product_sign = mul_a.sign ^ mul_b.sign ^ negate_product;

  always_comb begin
    addend = is_add ? source[1] : source[2];
    addend_sign = addend.sign ^ negate_addend;
    if (is_mul) begin
      addend = '{
          sign: product_sign,
          exponent: exp_t'(D_EMIN),
          significand: '0,
          zero: 1'b1,
          infinite : 1'b0,
          nan: 1'b0,
          snan: 1'b0
      };
      addend_sign = product_sign;
    end
  end

  assign subtract = product_sign ^ addend_sign;

  // SPECIAL RESULTS
  assign any_nan = mul_a.nan || mul_b.nan || addend.nan;
  assign any_snan = mul_a.snan || mul_b.snan || addend.snan;
  assign mul_invalid = (mul_a.infinite && mul_b.zero) || (mul_a.zero && mul_b.infinite);
  assign product_inf = mul_a.infinite || mul_b.infinite;
  // A NaN multiplicand makes the product a NaN, so inf - inf is not reached
  assign add_invalid = product_inf && addend.infinite && subtract && !any_nan;
  assign product_zero = mul_a.zero || mul_b.zero;

  assign stage_ex1.special.valid = any_nan || product_inf || addend.infinite;
  assign stage_ex1.special.nan = any_nan || mul_invalid || add_invalid;
  assign stage_ex1.special.sign = product_inf ? product_sign : addend_sign;
  assign stage_ex1.special.invalid = any_snan || mul_invalid || add_invalid;

  // ALIGNMENT
  // The addend starts at the top of the window and shifts right. A zero
  // product leaves it there, and a zero addend shifts out completely.
  assign exp_product = mul_a.exponent + mul_b.exponent - exp_t'(D_BIAS);
  assign shift_raw = exp_product - addend.exponent + exp_t'(AlignBias);

  always_comb begin
    if (product_zero || (!addend.zero && shift_raw < 0)) begin
      stage_ex1.align_shift = '0;
      stage_ex1.exp_top = addend.exponent + exp_t'(AddendTopOfs);
    end else begin
      stage_ex1.align_shift = (addend.zero || shift_raw > exp_t'({SHIFT_W{1'b1}})) ?
          '1 : shift_t'(shift_raw);
      stage_ex1.exp_top = exp_product + exp_t'(ProductTopOfs);
    end
  end

  // BOOTH ENCODE
  assign multiplier = {1'b0, mul_b.significand, 1'b0};

  for (genvar digit = 0; digit < DIGITS; digit++) begin : g_encode
    logic [2:0] triple;

    assign triple = multiplier[2*digit+:3];
    assign stage_ex1.booth_one[digit] = triple[1] ^ triple[0];
    assign stage_ex1.booth_two[digit] = (triple == 3'b100) || (triple == 3'b011);
    assign stage_ex1.booth_neg[digit] = triple[2] && (triple != 3'b111);
  end

  // RECORD
  assign stage_ex1.fmt = op_ex1.fmt;
  assign stage_ex1.rm = op_ex1.rm;
  assign stage_ex1.product_sign = product_sign;
  assign stage_ex1.subtract = subtract;
  assign stage_ex1.multiplicand = mul_a.significand;
  assign stage_ex1.addend = addend.significand;

endmodule
