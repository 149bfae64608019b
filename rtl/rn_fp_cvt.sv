// Conversions of the FP port between integers, singles and doubles.
module rn_fp_cvt
  import rn_pkg::*;
  import rn_fp_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       ex1_valid,
    input  fp_op_t     ex1_op,
    input  xdata_t     ex1_operand,  // rs1: FP word or integer source
    output fp_result_t ex4_result
);

  // The result is formed in EX4 and held to the last EX stage.
  localparam int ResultStage = 4;
  localparam int ExpW = 12;  // signed, covers every biased exponent before packing
  localparam int ShiftW = 7;
  localparam int AlignW = 2 * XLEN;
  localparam int SumW = XLEN + 2;  // rounded integer with its sign and a carry
  localparam int SigW = D_MAN_W + 1;
  localparam int IntFracW = XLEN;  // fraction bits below an integer result

  // Right-shift limits beyond which every bit lands in the sticky bit
  localparam logic [ShiftW-1:0] IntShiftMax = ShiftW'(XLEN + 1);
  localparam logic [ShiftW-1:0] NarrowShiftMax = ShiftW'(S_MAN_W + 3);

  if (FP_EX_STAGES < ResultStage) begin : g_bad_stages
    $error("rn_fp_cvt: FP_EX_STAGES must be at least %0d", ResultStage);
  end

  typedef logic signed [ExpW-1:0] exp_t;

  // Result format of the rounding step
  typedef enum logic [1:0] {
    OUT_INT,
    OUT_SINGLE,
    OUT_DOUBLE
  } out_fmt_e;

  typedef struct packed {
    logic           to_int;        // FP to integer
    logic           narrow;        // D to S
    out_fmt_e       out_fmt;
    logic           int_long;      // L and LU forms
    logic           int_unsigned;
    fp_rm_e         rm;
    logic           sign;
    logic           nan;
    logic           snan;
    logic infinite;
    logic           zero;          // zero source of a left-aligned result
    logic           too_large;     // FP to integer beyond 2^63 before rounding
    logic           tiny;          // D to S below the single normal range
    logic           tiny_edge;     // D to S just below the normal range, tiny unless it rounds up
  } ctl_t;

  // RECORDS
  typedef struct packed {
    ctl_t              ctl;
    logic              left;      // normalize to the left, otherwise shift right by shift
    xdata_t            value;
    logic [ShiftW-1:0] shift;
    exp_t              exp_base;  // biased result exponent minus one, before normalizing
  } ex2_rec_t;

  typedef struct packed {
    ctl_t              ctl;
    logic [AlignW-1:0] aligned;        // the kept bits from the top, then round and sticky bits
    logic [ShiftW-1:0] leading_zeros;
    exp_t              exp_base;
  } ex3_rec_t;

  typedef struct packed {
    ctl_t            ctl;
    logic [SumW-1:0] sum;       // rounded significand, or signed rounded integer
    logic            inexact;
    logic            tiny;
    exp_t            exp_base;
  } ex4_rec_t;

  ex2_rec_t ex2_rec_ex1;
  ex2_rec_t ex2_rec_q;
  ex3_rec_t ex3_rec_ex2;
  ex3_rec_t ex3_rec_q;
  ex4_rec_t ex4_rec_ex3;
  ex4_rec_t ex4_rec_q;

  // Round-up decision of a positive significand or the magnitude of a negative one
  function automatic logic round_up(fp_rm_e rm, logic sign, logic lsb, logic round, logic sticky);
    case (rm)
      RM_RNE:  return round && (sticky || lsb);
      RM_RDN:  return sign && (round || sticky);
      RM_RUP:  return !sign && (round || sticky);
      RM_RMM:  return round;
      default: return 1'b0;
    endcase
  endfunction

  // Leading zeros of a 64-bit word, 64 for zero, in two levels of bytes
  function automatic logic [ShiftW-1:0] leading_zeros(xdata_t value);
    logic [XLEN/8-1:0] byte_zero;
    logic [XLEN/8-1:0][2:0] byte_count;
    logic [ShiftW-1:0] count;

    for (int index = 0; index < XLEN / 8; index++) begin
      byte_zero[index]  = ~|value[8*index+:8];
      byte_count[index] = 3'd7;
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        if (value[8*index+bit_index]) byte_count[index] = 3'(7 - bit_index);
      end
    end

    count = ShiftW'(XLEN);
    for (int index = 0; index < XLEN / 8; index++) begin
      if (!byte_zero[index]) count = {1'b0, 3'(XLEN / 8 - 1 - index), byte_count[index]};
    end
    return count;
  endfunction

  // VALID PIPE
  // valid_q[stage] is set while an op is in that EX stage.
  logic [FP_EX_STAGES-1:2] valid_q;

  for (genvar stage = 2; stage < FP_EX_STAGES; stage++) begin : g_valid
    logic valid_d;

    if (stage == 2) begin : g_first
      assign valid_d = ex1_valid;
    end else begin : g_next
      assign valid_d = valid_q[stage-1];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) valid_q[stage] <= 1'b0;
      else valid_q[stage] <= valid_d;
    end
  end

  // EX1 DECODE
  logic to_int_ex1;
  logic from_int_ex1;
  logic narrow_ex1;
  logic source_single_ex1;
  logic int_long_ex1;
  logic int_unsigned_ex1;

  assign to_int_ex1 = ex1_op.uop inside {UOP_FCVT_W_F, UOP_FCVT_WU_F, UOP_FCVT_L_F, UOP_FCVT_LU_F};
  assign from_int_ex1 = ex1_op.uop inside {UOP_FCVT_F_W, UOP_FCVT_F_WU, UOP_FCVT_F_L,
                                           UOP_FCVT_F_LU};
  assign narrow_ex1 = !to_int_ex1 && !from_int_ex1 && ex1_op.fmt == FMT_S;
  assign source_single_ex1 = to_int_ex1 ? ex1_op.fmt == FMT_S : !from_int_ex1 && !narrow_ex1;
  assign int_long_ex1 = ex1_op.uop inside {UOP_FCVT_L_F, UOP_FCVT_LU_F, UOP_FCVT_F_L,
                                           UOP_FCVT_F_LU};
  assign int_unsigned_ex1 = ex1_op.uop inside {UOP_FCVT_WU_F, UOP_FCVT_LU_F, UOP_FCVT_F_WU,
                                               UOP_FCVT_F_LU};

  // EX1 FP SOURCE
  // A single source is unpacked into the double layout, its exponent kept
  // with the single bias.
  logic [31:0] single_ex1;
  logic fp_sign_ex1;
  logic [D_EXP_W-1:0] fp_exp_ex1;  // biased, a subnormal's taken as one
  logic [D_MAN_W-1:0] fp_man_ex1;
  logic exp_ones_ex1;
  logic exp_zero_ex1;
  logic man_zero_ex1;
  logic quiet_ex1;
  xdata_t significand_ex1;

  assign single_ex1 = unbox_s(ex1_operand);

  always_comb begin
    if (source_single_ex1) begin
      fp_sign_ex1  = single_ex1[31];
      exp_ones_ex1 = &single_ex1[S_MAN_W+:S_EXP_W];
      exp_zero_ex1 = ~|single_ex1[S_MAN_W+:S_EXP_W];
      fp_exp_ex1   = D_EXP_W'(single_ex1[S_MAN_W+:S_EXP_W]);
      fp_man_ex1   = {single_ex1[S_MAN_W-1:0], (D_MAN_W - S_MAN_W)'(0)};
    end else begin
      fp_sign_ex1  = ex1_operand[XLEN-1];
      exp_ones_ex1 = &ex1_operand[D_MAN_W+:D_EXP_W];
      exp_zero_ex1 = ~|ex1_operand[D_MAN_W+:D_EXP_W];
      fp_exp_ex1   = ex1_operand[D_MAN_W+:D_EXP_W];
      fp_man_ex1   = ex1_operand[D_MAN_W-1:0];
    end
    if (exp_zero_ex1) fp_exp_ex1 = D_EXP_W'(1);
  end

  assign man_zero_ex1 = ~|fp_man_ex1;
  assign quiet_ex1 = fp_man_ex1[D_MAN_W-1];
  assign significand_ex1 = {!exp_zero_ex1, fp_man_ex1, (XLEN - SigW)'(0)};

  // Shift that puts the integer part of an FP source in the top word:
  // 63 minus the unbiased exponent.
  exp_t int_shift_ex1;
  logic [ShiftW-1:0] int_shift_clamped_ex1;

  assign int_shift_ex1 = (source_single_ex1 ? exp_t'(XLEN - 1 + S_BIAS) : exp_t'(XLEN - 1 + D_BIAS))
      - exp_t'(fp_exp_ex1);
  assign int_shift_clamped_ex1 = (int_shift_ex1 > exp_t'(IntShiftMax)) ? IntShiftMax :
      int_shift_ex1[ShiftW-1:0];

  // Single exponent of a double source, biased: es = e - 896
  localparam int RebiasDown = D_BIAS - S_BIAS;
  exp_t narrow_exp_ex1;
  exp_t narrow_shift_ex1;
  logic [ShiftW-1:0] narrow_shift_clamped_ex1;

  assign narrow_exp_ex1   = exp_t'(fp_exp_ex1) - exp_t'(RebiasDown);
  assign narrow_shift_ex1 = exp_t'(1) - narrow_exp_ex1;
  always_comb begin
    if (narrow_shift_ex1 <= 0) narrow_shift_clamped_ex1 = '0;
    else if (narrow_shift_ex1 > exp_t'(NarrowShiftMax)) narrow_shift_clamped_ex1 = NarrowShiftMax;
    else narrow_shift_clamped_ex1 = narrow_shift_ex1[ShiftW-1:0];
  end

  // EX1 INTEGER SOURCE
  xdata_t int_value_ex1;
  logic   int_negative_ex1;
  xdata_t int_magnitude_ex1;

  always_comb begin
    if (int_long_ex1) int_value_ex1 = ex1_operand;
    else if (int_unsigned_ex1) int_value_ex1 = {32'd0, ex1_operand[31:0]};
    else int_value_ex1 = {{32{ex1_operand[31]}}, ex1_operand[31:0]};
  end

  assign int_negative_ex1 = !int_unsigned_ex1 && int_value_ex1[XLEN-1];

  // Magnitude as the complement plus one of a negative source
  logic unused_negate_carry;

  rn_adder #(
      .WIDTH(XLEN)
  ) u_negate (
      .a(int_value_ex1 ^ {XLEN{int_negative_ex1}}),
      .b('0),
      .carry_in(int_negative_ex1),
      .sum(int_magnitude_ex1),
      .carry_out(unused_negate_carry)
  );

  // EX1 RECORD
  ctl_t ctl_ex1;

  always_comb begin
    ctl_ex1 = '0;
    ctl_ex1.to_int = to_int_ex1;
    ctl_ex1.narrow = narrow_ex1;
    ctl_ex1.int_long = int_long_ex1;
    ctl_ex1.int_unsigned = int_unsigned_ex1;
    ctl_ex1.rm = ex1_op.rm;
    if (to_int_ex1) ctl_ex1.out_fmt = OUT_INT;
    else if (ex1_op.fmt == FMT_S) ctl_ex1.out_fmt = OUT_SINGLE;
    else ctl_ex1.out_fmt = OUT_DOUBLE;

    if (from_int_ex1) begin
      ctl_ex1.sign = int_negative_ex1;
      ctl_ex1.zero = int_value_ex1 == '0;
    end else begin
      ctl_ex1.sign = fp_sign_ex1;
      ctl_ex1.nan = exp_ones_ex1 && !man_zero_ex1;
      ctl_ex1.snan = exp_ones_ex1 && !man_zero_ex1 && !quiet_ex1;
      ctl_ex1.infinite = exp_ones_ex1 && man_zero_ex1;
      ctl_ex1.zero = exp_zero_ex1 && man_zero_ex1;
      ctl_ex1.too_large = int_shift_ex1 < 0;
      ctl_ex1.tiny = narrow_exp_ex1 < 0;
      ctl_ex1.tiny_edge = narrow_exp_ex1 == 0;
    end
  end

  always_comb begin
    ex2_rec_ex1 = '0;
    ex2_rec_ex1.ctl = ctl_ex1;
    ex2_rec_ex1.left = !to_int_ex1 && !narrow_ex1;
    ex2_rec_ex1.value = from_int_ex1 ? int_magnitude_ex1 : significand_ex1;
    if (to_int_ex1) ex2_rec_ex1.shift = int_shift_clamped_ex1;
    else if (narrow_ex1) ex2_rec_ex1.shift = narrow_shift_clamped_ex1;

    // Biased result exponent minus one, of the top bit of value
    if (from_int_ex1) begin
      ex2_rec_ex1.exp_base = (ex1_op.fmt == FMT_S) ? exp_t'(XLEN - 2 + S_BIAS) :
          exp_t'(XLEN - 2 + D_BIAS);
    end else if (narrow_ex1) begin
      ex2_rec_ex1.exp_base = (narrow_exp_ex1 > 0) ? narrow_exp_ex1 - exp_t'(1) : '0;
    end else begin
      ex2_rec_ex1.exp_base = exp_t'(fp_exp_ex1) + exp_t'(RebiasDown - 1);
    end
  end

  always_ff @(posedge clk) begin
    if (ex1_valid) ex2_rec_q <= ex2_rec_ex1;
  end

  // EX2 ALIGN
  // Integer and widening sources are normalized to the left; FP to integer
  // and narrowing shift right to put the rounding point at a fixed place.
  logic [ShiftW-1:0] leading_zeros_ex2;
  xdata_t normalized_ex2;
  logic [AlignW-1:0] shifted_ex2;

  assign leading_zeros_ex2 = leading_zeros(ex2_rec_q.value);
  assign normalized_ex2 = ex2_rec_q.value << leading_zeros_ex2[ShiftW-2:0];
  assign shifted_ex2 = {ex2_rec_q.value, IntFracW'(0)} >> ex2_rec_q.shift;

  always_comb begin
    ex3_rec_ex2 = '0;
    ex3_rec_ex2.ctl = ex2_rec_q.ctl;
    ex3_rec_ex2.exp_base = ex2_rec_q.exp_base;
    if (ex2_rec_q.left) begin
      ex3_rec_ex2.aligned = {normalized_ex2, IntFracW'(0)};
      ex3_rec_ex2.leading_zeros = leading_zeros_ex2;
    end else begin
      ex3_rec_ex2.aligned = shifted_ex2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[2]) ex3_rec_q <= ex3_rec_ex2;
  end

  // EX3 ROUND
  localparam int SingleRound = AlignW - S_MAN_W - 2;
  localparam int DoubleRound = AlignW - D_MAN_W - 2;
  localparam int IntRound = AlignW - XLEN - 1;

  ctl_t ctl_ex3;
  logic [AlignW-1:0] aligned_ex3;
  xdata_t kept_ex3;
  logic round_ex3;
  logic sticky_ex3;
  logic increment_ex3;
  logic negate_ex3;
  logic carry_normal_ex3;

  assign ctl_ex3 = ex3_rec_q.ctl;
  assign aligned_ex3 = ex3_rec_q.aligned;

  always_comb begin
    case (ctl_ex3.out_fmt)
      OUT_SINGLE: begin
        kept_ex3   = XLEN'(aligned_ex3[AlignW-1:SingleRound+1]);
        round_ex3  = aligned_ex3[SingleRound];
        sticky_ex3 = |aligned_ex3[SingleRound-1:0];
      end
      OUT_DOUBLE: begin
        kept_ex3   = XLEN'(aligned_ex3[AlignW-1:DoubleRound+1]);
        round_ex3  = aligned_ex3[DoubleRound];
        sticky_ex3 = |aligned_ex3[DoubleRound-1:0];
      end
      default: begin
        kept_ex3   = aligned_ex3[AlignW-1:IntRound+1];
        round_ex3  = aligned_ex3[IntRound];
        sticky_ex3 = |aligned_ex3[IntRound-1:0];
      end
    endcase
  end

  assign increment_ex3 = round_up(ctl_ex3.rm, ctl_ex3.sign, kept_ex3[0], round_ex3, sticky_ex3);
  assign negate_ex3 = ctl_ex3.to_int && ctl_ex3.sign;

  // A negative integer is formed as the complement of the magnitude plus one
  // minus the increment, which keeps one carry chain. Its plus one is added
  // ahead and chosen late, because the increment waits for the sticky bit.
  logic [SumW-1:0] sum_base_ex3;
  logic [SumW-1:0] sum_plus_one_ex3;
  logic unused_sum_carry;

  assign sum_base_ex3 = {2'b00, kept_ex3} ^ {SumW{negate_ex3}};

  rn_adder #(
      .WIDTH(SumW)
  ) u_round (
      .a(sum_base_ex3),
      .b('0),
      .carry_in(1'b1),
      .sum(sum_plus_one_ex3),
      .carry_out(unused_sum_carry)
  );

  assign ex4_rec_ex3.sum = (increment_ex3 ^ negate_ex3) ? sum_plus_one_ex3 : sum_base_ex3;
  assign ex4_rec_ex3.inexact = round_ex3 || sticky_ex3;
  assign ex4_rec_ex3.ctl = ctl_ex3;
  assign ex4_rec_ex3.exp_base = ex3_rec_q.exp_base - exp_t'(ex3_rec_q.leading_zeros);

  // Tininess is judged after rounding with an unbounded exponent. A narrowed
  // value one binade below the normal range is tiny unless its 24-bit rounding
  // reaches the smallest normal.
  assign carry_normal_ex3 = &aligned_ex3[AlignW-2:SingleRound] && round_up(
      ctl_ex3.rm,
      ctl_ex3.sign,
      aligned_ex3[SingleRound],
      aligned_ex3[SingleRound-1],
      |aligned_ex3[SingleRound-2:0]
  );
  assign ex4_rec_ex3.tiny = ctl_ex3.tiny || (ctl_ex3.tiny_edge && !carry_normal_ex3);

  always_ff @(posedge clk) begin
    if (valid_q[3]) ex4_rec_q <= ex4_rec_ex3;
  end

  // EX4 INTEGER RESULT
  ctl_t ctl_ex4;
  logic [SumW-1:0] sum_ex4;
  logic int_range_ex4;
  logic int_invalid_ex4;
  xdata_t int_max_ex4;
  xdata_t int_min_ex4;
  xdata_t int_data_ex4;

  assign ctl_ex4 = ex4_rec_q.ctl;
  assign sum_ex4 = ex4_rec_q.sum;

  // Tininess was settled in EX3.
  logic unused_tiny;

  assign unused_tiny = ^{ctl_ex4.tiny, ctl_ex4.tiny_edge};

  always_comb begin
    case ({
      ctl_ex4.int_long, ctl_ex4.int_unsigned
    })
      2'b11: begin
        int_range_ex4 = !(sum_ex4[SumW-1] || sum_ex4[SumW-2]);
        int_max_ex4   = '1;
        int_min_ex4   = '0;
      end
      2'b10: begin
        int_range_ex4 = (&sum_ex4[SumW-1:XLEN-1]) || (~|sum_ex4[SumW-1:XLEN-1]);
        int_max_ex4   = {1'b0, {(XLEN - 1) {1'b1}}};
        int_min_ex4   = {1'b1, {(XLEN - 1) {1'b0}}};
      end
      2'b01: begin
        int_range_ex4 = ~|sum_ex4[SumW-1:32];
        int_max_ex4   = '1;
        int_min_ex4   = '0;
      end
      default: begin
        int_range_ex4 = (&sum_ex4[SumW-1:31]) || (~|sum_ex4[SumW-1:31]);
        int_max_ex4   = {33'd0, {31{1'b1}}};
        int_min_ex4   = {{33{1'b1}}, 31'd0};
      end
    endcase
  end

  assign int_invalid_ex4 = ctl_ex4.nan || ctl_ex4.infinite || ctl_ex4.too_large || !int_range_ex4;

  always_comb begin
    if (ctl_ex4.nan || (int_invalid_ex4 && !ctl_ex4.sign)) int_data_ex4 = int_max_ex4;
    else if (int_invalid_ex4) int_data_ex4 = int_min_ex4;
    else if (ctl_ex4.int_long) int_data_ex4 = sum_ex4[XLEN-1:0];
    else int_data_ex4 = {{32{sum_ex4[31]}}, sum_ex4[31:0]};
  end

  // EX4 FP RESULT
  // The exponent base plus the two bits at and above the hidden bit gives the
  // exponent field, which also absorbs a carry out of the rounding.
  exp_t   fp_exp_ex4;
  logic   overflow_ex4;
  logic   overflow_to_inf_ex4;
  xdata_t fp_data_ex4;

  always_comb begin
    if (ctl_ex4.out_fmt == OUT_SINGLE) begin
      fp_exp_ex4 = ex4_rec_q.exp_base + exp_t'(sum_ex4[S_MAN_W+:2]);
    end else begin
      fp_exp_ex4 = ex4_rec_q.exp_base + exp_t'(sum_ex4[D_MAN_W+:2]);
    end
  end

  assign overflow_ex4 = ctl_ex4.narrow && !ctl_ex4.nan && !ctl_ex4.infinite &&
      fp_exp_ex4 >= exp_t'((1 << S_EXP_W) - 1);

  always_comb begin
    case (ctl_ex4.rm)
      RM_RTZ:  overflow_to_inf_ex4 = 1'b0;
      RM_RDN:  overflow_to_inf_ex4 = ctl_ex4.sign;
      RM_RUP:  overflow_to_inf_ex4 = !ctl_ex4.sign;
      default: overflow_to_inf_ex4 = 1'b1;
    endcase
  end

  always_comb begin
    if (ctl_ex4.out_fmt == OUT_SINGLE) begin
      if (ctl_ex4.nan) begin
        fp_data_ex4 = QNAN_S;
      end else if (ctl_ex4.infinite || (overflow_ex4 && overflow_to_inf_ex4)) begin
        fp_data_ex4 = box_s({ctl_ex4.sign, {S_EXP_W{1'b1}}, S_MAN_W'(0)});
      end else if (overflow_ex4) begin
        fp_data_ex4 = box_s({ctl_ex4.sign, {(S_EXP_W - 1) {1'b1}}, 1'b0, {S_MAN_W{1'b1}}});
      end else if (ctl_ex4.zero) begin
        fp_data_ex4 = box_s({ctl_ex4.sign, 31'd0});
      end else begin
        fp_data_ex4 = box_s({ctl_ex4.sign, fp_exp_ex4[S_EXP_W-1:0], sum_ex4[S_MAN_W-1:0]});
      end
    end else begin
      if (ctl_ex4.nan) fp_data_ex4 = QNAN_D;
      else if (ctl_ex4.infinite) fp_data_ex4 = {ctl_ex4.sign, {D_EXP_W{1'b1}}, D_MAN_W'(0)};
      else if (ctl_ex4.zero) fp_data_ex4 = {ctl_ex4.sign, (XLEN - 1)'(0)};
      else fp_data_ex4 = {ctl_ex4.sign, fp_exp_ex4[D_EXP_W-1:0], sum_ex4[D_MAN_W-1:0]};
    end
  end

  // EX4 RESULT AND FLAGS
  fp_result_t result_ex4;

  always_comb begin
    result_ex4 = '0;
    if (ctl_ex4.to_int) begin
      result_ex4.data = int_data_ex4;
      if (int_invalid_ex4) result_ex4.flags[FFLAG_NV] = 1'b1;
      else result_ex4.flags[FFLAG_NX] = ex4_rec_q.inexact;
    end else begin
      result_ex4.data = fp_data_ex4;
      if (ctl_ex4.nan) begin
        result_ex4.flags[FFLAG_NV] = ctl_ex4.snan;
      end else if (!ctl_ex4.infinite) begin
        result_ex4.flags[FFLAG_OF] = overflow_ex4;
        result_ex4.flags[FFLAG_UF] = ctl_ex4.narrow && ex4_rec_q.tiny && ex4_rec_q.inexact;
        result_ex4.flags[FFLAG_NX] = ex4_rec_q.inexact || overflow_ex4;
      end
    end
  end

  // HOLD
  // result_q[stage] belongs to the op in that EX stage.
  if (FP_EX_STAGES == ResultStage) begin : g_no_hold
    assign ex4_result = result_ex4;
  end else begin : g_hold
    fp_result_t [FP_EX_STAGES:ResultStage+1] result_q;

    for (genvar stage = ResultStage + 1; stage <= FP_EX_STAGES; stage++) begin : g_stage
      if (stage == ResultStage + 1) begin : g_first
        always_ff @(posedge clk) begin
          if (valid_q[stage-1]) result_q[stage] <= result_ex4;
        end
      end else begin : g_next
        always_ff @(posedge clk) begin
          if (valid_q[stage-1]) result_q[stage] <= result_q[stage-1];
        end
      end
    end

    assign ex4_result = result_q[FP_EX_STAGES];
  end

endmodule
