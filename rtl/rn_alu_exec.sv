// RV64I result datapath of one ALU.
module rn_alu_exec
  import rn_pkg::*;
(
    input  uop_e   uop_ex,
    input  xdata_t src1_ex,
    input  xdata_t src2_ex,
    input  xdata_t pc_ex,
    input  xdata_t imm_ex,
    output xdata_t result_ex
);

  localparam int WordW = 32;
  localparam int ShamtW = $clog2(XLEN);
  localparam int ShamtWordW = $clog2(WordW);

  logic                    subtract;
  xdata_t                  addend;
  xdata_t                  sum;
  logic   [    ShamtW-1:0] shamt;
  logic   [ShamtWordW-1:0] shamt_word;
  logic   [     WordW-1:0] src1_word;
  logic   [     WordW-1:0] shift_left_word;
  logic   [     WordW-1:0] shift_right_word;
  logic   [     WordW-1:0] shift_arith_word;
  logic                    less_signed;
  logic                    less_unsigned;
  xdata_t                  link;
  xdata_t                  pc_offset;

  // SHARED ADDER
  assign subtract         = uop_ex inside {UOP_SUB, UOP_SUBW};
  assign addend           = subtract ? ~src2_ex : src2_ex;
  assign sum              = src1_ex + addend + XLEN'(subtract);

  // SHIFTS
  assign shamt            = src2_ex[ShamtW-1:0];
  assign shamt_word       = src2_ex[ShamtWordW-1:0];
  assign src1_word        = src1_ex[WordW-1:0];
  assign shift_left_word  = src1_word << shamt_word;
  assign shift_right_word = src1_word >> shamt_word;
  assign shift_arith_word = WordW'($signed(src1_word) >>> shamt_word);

  // COMPARES
  assign less_signed      = $signed(src1_ex) < $signed(src2_ex);
  assign less_unsigned    = src1_ex < src2_ex;

  // PC-RELATIVE
  assign link             = pc_ex + XLEN'(4);
  assign pc_offset        = pc_ex + imm_ex;

  // RESULT SELECT
  always_comb begin
    unique case (uop_ex)
      UOP_ADD, UOP_SUB: result_ex = sum;
      UOP_SLL: result_ex = src1_ex << shamt;
      UOP_SLT: result_ex = XLEN'(less_signed);
      UOP_SLTU: result_ex = XLEN'(less_unsigned);
      UOP_XOR: result_ex = src1_ex ^ src2_ex;
      UOP_SRL: result_ex = src1_ex >> shamt;
      UOP_SRA: result_ex = XLEN'($signed(src1_ex) >>> shamt);
      UOP_OR: result_ex = src1_ex | src2_ex;
      UOP_AND: result_ex = src1_ex & src2_ex;
      UOP_ADDW, UOP_SUBW: result_ex = {{(XLEN - WordW) {sum[WordW-1]}}, sum[WordW-1:0]};
      UOP_SLLW: result_ex = {{(XLEN - WordW) {shift_left_word[WordW-1]}}, shift_left_word};
      UOP_SRLW: result_ex = {{(XLEN - WordW) {shift_right_word[WordW-1]}}, shift_right_word};
      UOP_SRAW: result_ex = {{(XLEN - WordW) {shift_arith_word[WordW-1]}}, shift_arith_word};
      UOP_AUIPC: result_ex = pc_offset;
      UOP_JAL, UOP_JALR: result_ex = link;
      default: result_ex = '0;
    endcase
  end

endmodule
