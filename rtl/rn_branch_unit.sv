// Branch and jump resolution of a branch ALU.
module rn_branch_unit
  import rn_pkg::*;
(
    input  uop_e   uop_ex,
    input  xdata_t src1_ex,
    input  xdata_t src2_ex,
    input  xdata_t pc_ex,
    input  xdata_t imm_ex,
    input  xdata_t pred_next_pc_ex,
    output logic   taken_ex,
    output xdata_t next_pc_ex,
    output logic   mispredict_ex
);

  logic         equal;
  logic         less_signed;
  logic         less_unsigned;
  xdata_t       difference;
  logic         no_borrow;
  xdata_t       jump_base;
  xdata_t       jump_sum;
  xdata_t       target;
  xdata_t       fall_through;
  logic   [1:0] unused_carry;

  // CONDITION
  // The compares take the borrow of a subtract, built as a fast adder.
  rn_adder #(
      .WIDTH(XLEN)
  ) u_compare (
      .a        (src1_ex),
      .b        (~src2_ex),
      .carry_in (1'b1),
      .sum      (difference),
      .carry_out(no_borrow)
  );

  assign equal         = src1_ex == src2_ex;
  assign less_unsigned = !no_borrow;
  assign less_signed   = (src1_ex[XLEN-1] != src2_ex[XLEN-1]) ? src1_ex[XLEN-1] : difference[XLEN-1];

  always_comb begin
    unique case (uop_ex)
      UOP_BEQ:           taken_ex = equal;
      UOP_BNE:           taken_ex = !equal;
      UOP_BLT:           taken_ex = less_signed;
      UOP_BGE:           taken_ex = !less_signed;
      UOP_BLTU:          taken_ex = less_unsigned;
      UOP_BGEU:          taken_ex = !less_unsigned;
      UOP_JAL, UOP_JALR: taken_ex = 1'b1;
      default:           taken_ex = 1'b0;
    endcase
  end

  // TARGETS
  assign jump_base = (uop_ex == UOP_JALR) ? src1_ex : pc_ex;
  rn_adder #(
      .WIDTH(XLEN)
  ) u_target (
      .a        (jump_base),
      .b        (imm_ex),
      .carry_in (1'b0),
      .sum      (jump_sum),
      .carry_out(unused_carry[0])
  );

  rn_adder #(
      .WIDTH(XLEN)
  ) u_fall_through (
      .a        (pc_ex),
      .b        (XLEN'(4)),
      .carry_in (1'b0),
      .sum      (fall_through),
      .carry_out(unused_carry[1])
  );

  assign target = (uop_ex == UOP_JALR) ? (jump_sum & ~XLEN'(1)) : jump_sum;

  // Both compares run beside the condition so that only a 2:1 select
  // follows the slowest compare.
  assign next_pc_ex = taken_ex ? target : fall_through;
  assign mispredict_ex = taken_ex ? (target != pred_next_pc_ex) : (fall_through != pred_next_pc_ex);

endmodule
