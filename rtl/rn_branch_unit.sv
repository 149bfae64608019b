// Branch and jump resolution of a branch ALU.
module rn_branch_unit
  import rn_pkg::*;
(
    input  logic   clk,
    input  logic   op_load,          // the op entering EX
    input  uop_e   uop_next,
    input  xdata_t src1_ex,
    input  xdata_t src2_ex,
    input  xdata_t pc_ex,
    input  xdata_t fall_through_ex,  // PC plus 4, formed before EX
    input  xdata_t imm_ex,
    input  xdata_t pred_next_pc_ex,
    output logic   taken_ex,
    output xdata_t next_pc_ex,
    output logic   mispredict_ex
);

  localparam int Slices = 4;
  localparam int SliceW = XLEN / Slices;

  // Condition and target select, decoded before EX
  typedef struct packed {
    logic if_equal;
    logic if_not_equal;
    logic if_less;
    logic if_not_less;
    logic if_less_unsigned;
    logic if_not_less_unsigned;
    logic always_taken;  // JAL, JALR
  } cond_sel_t;

  function automatic cond_sel_t cond_decode(uop_e uop);
    cond_sel_t sel;
    sel.if_equal             = uop == UOP_BEQ;
    sel.if_not_equal         = uop == UOP_BNE;
    sel.if_less              = uop == UOP_BLT;
    sel.if_not_less          = uop == UOP_BGE;
    sel.if_less_unsigned     = uop == UOP_BLTU;
    sel.if_not_less_unsigned = uop == UOP_BGEU;
    sel.always_taken         = uop inside {UOP_JAL, UOP_JALR};
    return sel;
  endfunction

  // The register-based jump select drives a whole word, so each 16-bit slice
  // has its own copy. keep stops synthesis from joining the copies.
  cond_sel_t              cond_q;
  (* keep *)logic      [Slices-1:0] register_jump_q;

  logic                   equal;
  logic                   less_signed;
  logic                   less_unsigned;
  xdata_t                 difference;
  logic                   no_borrow;
  xdata_t                 jump_base;
  xdata_t                 jump_sum;
  xdata_t                 target;
  logic                   unused_carry;

  // SELECT FLOPS
  always_ff @(posedge clk) begin
    if (op_load) begin
      cond_q          <= cond_decode(uop_next);
      register_jump_q <= {Slices{uop_next == UOP_JALR}};
    end
  end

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

  assign equal = src1_ex == src2_ex;
  assign less_unsigned = !no_borrow;
  assign less_signed = (src1_ex[XLEN-1] != src2_ex[XLEN-1]) ? src1_ex[XLEN-1] : difference[XLEN-1];

  assign taken_ex = (cond_q.if_equal && equal) || (cond_q.if_not_equal && !equal) ||
      (cond_q.if_less && less_signed) || (cond_q.if_not_less && !less_signed) ||
      (cond_q.if_less_unsigned && less_unsigned) ||
      (cond_q.if_not_less_unsigned && !less_unsigned) || cond_q.always_taken;

  // TARGETS
  for (genvar s = 0; s < Slices; s++) begin : g_base
    localparam int Low = s * SliceW;
    assign jump_base[Low+:SliceW] = register_jump_q[s] ? src1_ex[Low+:SliceW] : pc_ex[Low+:SliceW];
  end

  rn_adder #(
      .WIDTH(XLEN)
  ) u_target (
      .a        (jump_base),
      .b        (imm_ex),
      .carry_in (1'b0),
      .sum      (jump_sum),
      .carry_out(unused_carry)
  );

  assign target = {jump_sum[XLEN-1:1], jump_sum[0] && !register_jump_q[0]};

  // Both compares run beside the condition so that only a 2:1 select
  // follows the slowest compare.
  assign next_pc_ex = taken_ex ? target : fall_through_ex;
  assign mispredict_ex = taken_ex ? (target != pred_next_pc_ex) : (fall_through_ex != pred_next_pc_ex);

endmodule
