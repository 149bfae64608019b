// Sign injection, min and max, compares, classify and moves of the FP port.
module rn_fp_short
  import rn_pkg::*;
  import rn_fp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ex1_valid,  // a short op in EX1; loads the stage flops
    input fp_op_t ex1_op,
    input xdata_t [1:0] ex1_operand,  // rs1, rs2; an integer source comes in rs1
    output fp_result_t ex4_result  // end of the last EX stage, registered into R1 by the port
);

  // The result is formed in EX2 and held to the last EX stage.
  localparam int ResultStage = 2;

  if (FP_EX_STAGES <= ResultStage) begin : g_bad_stages
    $error("rn_fp_short: FP_EX_STAGES must exceed %0d", ResultStage);
  end

  typedef struct packed {
    logic sign;
    logic infinite;
    logic zero;
    logic subnormal;
    logic snan;
    logic qnan;
  } operand_class_t;

  typedef struct packed {
    uop_e                 uop;
    fp_fmt_e              fmt;
    xdata_t [1:0]         word;  // canonical operands; for a move, its result in word 0
    operand_class_t [1:0] kind;
  } ex2_rec_t;

  ex2_rec_t ex2_rec_ex1;
  ex2_rec_t ex2_rec_q;

  // EX1 UNBOX AND CLASSIFY
  logic is_double_ex1;
  xdata_t move_ex1;

  assign is_double_ex1 = ex1_op.fmt == FMT_D;

  // FMV.X.W takes the low word as it is, so it skips the unboxing.
  always_comb begin
    if (ex1_op.uop == UOP_FMV_X_F) begin
      move_ex1 = is_double_ex1 ? ex1_operand[0] : {{32{ex1_operand[0][31]}}, ex1_operand[0][31:0]};
    end else begin
      move_ex1 = is_double_ex1 ? ex1_operand[0] : box_s(ex1_operand[0][31:0]);
    end
  end

  for (genvar src = 0; src < 2; src++) begin : g_operand
    xdata_t word;
    logic   exp_ones;
    logic   exp_zero;
    logic   man_zero;
    logic   quiet;

    assign word = is_double_ex1 ? ex1_operand[src] : box_s(unbox_s(ex1_operand[src]));

    always_comb begin
      if (is_double_ex1) begin
        exp_ones = &word[D_MAN_W+:D_EXP_W];
        exp_zero = ~|word[D_MAN_W+:D_EXP_W];
        man_zero = ~|word[D_MAN_W-1:0];
        quiet    = word[D_MAN_W-1];
      end else begin
        exp_ones = &word[S_MAN_W+:S_EXP_W];
        exp_zero = ~|word[S_MAN_W+:S_EXP_W];
        man_zero = ~|word[S_MAN_W-1:0];
        quiet    = word[S_MAN_W-1];
      end
    end

    assign ex2_rec_ex1.kind[src].sign = is_double_ex1 ? word[63] : word[31];
    assign ex2_rec_ex1.kind[src].infinite = exp_ones && man_zero;
    assign ex2_rec_ex1.kind[src].zero = exp_zero && man_zero;
    assign ex2_rec_ex1.kind[src].subnormal = exp_zero && !man_zero;
    assign ex2_rec_ex1.kind[src].snan = exp_ones && !man_zero && !quiet;
    assign ex2_rec_ex1.kind[src].qnan = exp_ones && quiet;

    if (src == 0) begin : g_move
      assign ex2_rec_ex1.word[src] =
          (ex1_op.uop inside {UOP_FMV_X_F, UOP_FMV_F_X}) ? move_ex1 : word;
    end else begin : g_plain
      assign ex2_rec_ex1.word[src] = word;
    end
  end

  assign ex2_rec_ex1.uop = ex1_op.uop;
  assign ex2_rec_ex1.fmt = ex1_op.fmt;

  // The short ops do not round.
  logic unused_rm;

  assign unused_rm = ^ex1_op.rm;

  always_ff @(posedge clk) begin
    if (ex1_valid) ex2_rec_q <= ex2_rec_ex1;
  end

  // EX2 COMPARE
  logic is_double_ex2;
  logic [1:0][XLEN-2:0] magnitude_ex2;
  operand_class_t a_ex2;
  operand_class_t b_ex2;
  logic a_nan_ex2;
  logic b_nan_ex2;
  logic any_snan_ex2;
  logic magnitude_lt_ex2;
  logic magnitude_eq_ex2;
  logic a_lt_b_ex2;  // -0 below +0
  logic equal_ex2;
  logic less_ex2;

  assign is_double_ex2 = ex2_rec_q.fmt == FMT_D;

  for (genvar src = 0; src < 2; src++) begin : g_magnitude
    assign magnitude_ex2[src] =
        is_double_ex2 ? ex2_rec_q.word[src][XLEN-2:0] : {ex2_rec_q.word[src][30:0], 32'd0};
  end

  assign a_ex2 = ex2_rec_q.kind[0];
  assign b_ex2 = ex2_rec_q.kind[1];
  assign a_nan_ex2 = a_ex2.snan || a_ex2.qnan;
  assign b_nan_ex2 = b_ex2.snan || b_ex2.qnan;
  assign any_snan_ex2 = a_ex2.snan || b_ex2.snan;

  // Only the first operand is classified.
  logic unused_b_class;

  assign unused_b_class = ^{b_ex2.infinite, b_ex2.subnormal};

  // a - b, whose carry out tells a >= b
  logic [XLEN-2:0] difference_ex2;
  logic magnitude_ge_ex2;

  rn_adder #(
      .WIDTH(XLEN - 1)
  ) u_compare (
      .a(magnitude_ex2[0]),
      .b(~magnitude_ex2[1]),
      .carry_in(1'b1),
      .sum(difference_ex2),
      .carry_out(magnitude_ge_ex2)
  );

  assign magnitude_lt_ex2 = !magnitude_ge_ex2;
  assign magnitude_eq_ex2 = magnitude_ex2[0] == magnitude_ex2[1];

  // Only the carry out of the subtraction is used.
  logic unused_difference;

  assign unused_difference = ^difference_ex2;

  always_comb begin
    if (a_ex2.sign != b_ex2.sign) a_lt_b_ex2 = a_ex2.sign;
    else if (a_ex2.sign) a_lt_b_ex2 = !magnitude_lt_ex2 && !magnitude_eq_ex2;
    else a_lt_b_ex2 = magnitude_lt_ex2;
  end

  // Compares see -0 equal to +0.
  assign equal_ex2 = (a_ex2.zero && b_ex2.zero) || (a_ex2.sign == b_ex2.sign && magnitude_eq_ex2);
  assign less_ex2  = a_lt_b_ex2 && !(a_ex2.zero && b_ex2.zero);

  // EX2 RESULT
  fp_result_t result_ex2;
  logic       sign_ex2;
  xdata_t     sign_inject_ex2;
  xdata_t     class_ex2;
  logic       a_normal_ex2;

  always_comb begin
    case (ex2_rec_q.uop)
      UOP_FSGNJN: sign_ex2 = !b_ex2.sign;
      UOP_FSGNJX: sign_ex2 = a_ex2.sign ^ b_ex2.sign;
      default:    sign_ex2 = b_ex2.sign;
    endcase
  end

  always_comb begin
    sign_inject_ex2 = ex2_rec_q.word[0];
    if (is_double_ex2) sign_inject_ex2[63] = sign_ex2;
    else sign_inject_ex2[31] = sign_ex2;
  end

  assign a_normal_ex2 = !(a_ex2.infinite || a_ex2.zero || a_ex2.subnormal || a_ex2.snan || a_ex2.qnan);

  always_comb begin
    class_ex2 = '0;
    class_ex2[CLASS_NEG_INF] = a_ex2.sign && a_ex2.infinite;
    class_ex2[CLASS_NEG_NORMAL] = a_ex2.sign && a_normal_ex2;
    class_ex2[CLASS_NEG_SUBNORMAL] = a_ex2.sign && a_ex2.subnormal;
    class_ex2[CLASS_NEG_ZERO] = a_ex2.sign && a_ex2.zero;
    class_ex2[CLASS_POS_ZERO] = !a_ex2.sign && a_ex2.zero;
    class_ex2[CLASS_POS_SUBNORMAL] = !a_ex2.sign && a_ex2.subnormal;
    class_ex2[CLASS_POS_NORMAL] = !a_ex2.sign && a_normal_ex2;
    class_ex2[CLASS_POS_INF] = !a_ex2.sign && a_ex2.infinite;
    class_ex2[CLASS_SNAN] = a_ex2.snan;
    class_ex2[CLASS_QNAN] = a_ex2.qnan;
  end

  always_comb begin
    result_ex2 = '0;
    case (ex2_rec_q.uop)
      UOP_FSGNJ, UOP_FSGNJN, UOP_FSGNJX: result_ex2.data = sign_inject_ex2;
      UOP_FMIN, UOP_FMAX: begin
        if (a_nan_ex2 && b_nan_ex2) result_ex2.data = canonical_nan(ex2_rec_q.fmt);
        else if (a_nan_ex2) result_ex2.data = ex2_rec_q.word[1];
        else if (b_nan_ex2) result_ex2.data = ex2_rec_q.word[0];
        else if (a_lt_b_ex2 == (ex2_rec_q.uop == UOP_FMIN)) result_ex2.data = ex2_rec_q.word[0];
        else result_ex2.data = ex2_rec_q.word[1];
        result_ex2.flags[FFLAG_NV] = any_snan_ex2;
      end
      UOP_FEQ: begin
        result_ex2.data[0] = !a_nan_ex2 && !b_nan_ex2 && equal_ex2;
        result_ex2.flags[FFLAG_NV] = any_snan_ex2;
      end
      UOP_FLT: begin
        result_ex2.data[0] = !a_nan_ex2 && !b_nan_ex2 && less_ex2;
        result_ex2.flags[FFLAG_NV] = a_nan_ex2 || b_nan_ex2;
      end
      UOP_FLE: begin
        result_ex2.data[0] = !a_nan_ex2 && !b_nan_ex2 && (less_ex2 || equal_ex2);
        result_ex2.flags[FFLAG_NV] = a_nan_ex2 || b_nan_ex2;
      end
      UOP_FCLASS: result_ex2.data = class_ex2;
      default: result_ex2.data = ex2_rec_q.word[0];
    endcase
  end

  // HOLD TO THE LAST EX STAGE
  // valid_q[stage] and result_q[stage] belong to the op in that EX stage.
  logic       [FP_EX_STAGES-1:ResultStage] valid_q;
  fp_result_t [FP_EX_STAGES:ResultStage+1] result_q;

  for (genvar stage = ResultStage; stage < FP_EX_STAGES; stage++) begin : g_valid
    logic valid_d;

    if (stage == ResultStage) begin : g_first
      assign valid_d = ex1_valid;
    end else begin : g_next
      assign valid_d = valid_q[stage-1];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) valid_q[stage] <= 1'b0;
      else valid_q[stage] <= valid_d;
    end
  end

  for (genvar stage = ResultStage + 1; stage <= FP_EX_STAGES; stage++) begin : g_hold
    if (stage == ResultStage + 1) begin : g_first
      always_ff @(posedge clk) begin
        if (valid_q[stage-1]) result_q[stage] <= result_ex2;
      end
    end else begin : g_next
      always_ff @(posedge clk) begin
        if (valid_q[stage-1]) result_q[stage] <= result_q[stage-1];
      end
    end
  end

  assign ex4_result = result_q[FP_EX_STAGES];

endmodule
