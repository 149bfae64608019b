// RV64I result datapath of one ALU.
module rn_alu_exec
  import rn_pkg::*;
(
    input  logic   clk,
    input  logic   op_load,   // the op entering EX
    input  uop_e   uop_next,
    input  xdata_t src1_ex,
    input  xdata_t src2_ex,
    input  xdata_t pc_ex,
    input  xdata_t imm_ex,
    output xdata_t result_ex
);

  localparam int WordW = 32;
  localparam int ShamtW = $clog2(XLEN);
  localparam int ShamtWordW = $clog2(WordW);
  localparam int Slices = 4;
  localparam int SliceW = XLEN / Slices;

  // One-hot result select, decoded before EX
  typedef struct packed {
    logic subtract;
    logic add;
    logic add_word;
    logic set_less;
    logic set_less_unsigned;
    logic op_xor;
    logic op_or;
    logic op_and;
    logic shift_left;
    logic shift_right;
    logic shift_arith;
    logic shift_left_word;
    logic shift_right_word;
    logic shift_arith_word;
    logic pc_offset;
    logic link;
  } op_sel_t;

  function automatic op_sel_t op_decode(uop_e uop);
    op_sel_t sel;
    sel                   = '0;
    sel.subtract          = uop inside {UOP_SUB, UOP_SUBW, UOP_SLT, UOP_SLTU};
    sel.add               = uop inside {UOP_ADD, UOP_SUB};
    sel.add_word          = uop inside {UOP_ADDW, UOP_SUBW};
    sel.set_less          = uop == UOP_SLT;
    sel.set_less_unsigned = uop == UOP_SLTU;
    sel.op_xor            = uop == UOP_XOR;
    sel.op_or             = uop == UOP_OR;
    sel.op_and            = uop == UOP_AND;
    sel.shift_left        = uop == UOP_SLL;
    sel.shift_right       = uop == UOP_SRL;
    sel.shift_arith       = uop == UOP_SRA;
    sel.shift_left_word   = uop == UOP_SLLW;
    sel.shift_right_word  = uop == UOP_SRLW;
    sel.shift_arith_word  = uop == UOP_SRAW;
    sel.pc_offset         = uop == UOP_AUIPC;
    sel.link              = uop inside {UOP_JAL, UOP_JALR};
    return sel;
  endfunction

  // Each 16-bit slice of the result has its own copy of the select, so that no
  // select flop drives the whole word. keep stops synthesis from joining the copies.
  (* keep *) op_sel_t [Slices-1:0] sel_q;

  xdata_t                          addend;
  xdata_t                          sum;
  logic                            carry;
  logic           [    ShamtW-1:0] shamt;
  logic           [ShamtWordW-1:0] shamt_word;
  logic           [     WordW-1:0] src1_word;
  logic           [     WordW-1:0] shift_left_word;
  logic           [     WordW-1:0] shift_right_word;
  logic           [     WordW-1:0] shift_arith_word;
  xdata_t                          shift_left;
  xdata_t                          shift_right;
  xdata_t                          shift_arith;
  logic                            less_signed;
  logic                            less_unsigned;
  xdata_t                          link;
  xdata_t                          pc_offset;
  logic           [           1:0] unused_carry;

  // SELECT FLOPS
  always_ff @(posedge clk) begin
    if (op_load) begin
      for (int s = 0; s < Slices; s++) begin
        sel_q[s] <= op_decode(uop_next);
      end
    end
  end

  // SHARED ADDER
  // The compares take the borrow of the subtract. The addend is inverted slice
  // by slice below.
  rn_adder #(
      .WIDTH(XLEN)
  ) u_sum (
      .a        (src1_ex),
      .b        (addend),
      .carry_in (sel_q[0].subtract),
      .sum      (sum),
      .carry_out(carry)
  );

  // SHIFTS
  assign shamt            = src2_ex[ShamtW-1:0];
  assign shamt_word       = src2_ex[ShamtWordW-1:0];
  assign src1_word        = src1_ex[WordW-1:0];
  assign shift_left       = src1_ex << shamt;
  assign shift_right      = src1_ex >> shamt;
  assign shift_arith      = XLEN'($signed(src1_ex) >>> shamt);
  assign shift_left_word  = src1_word << shamt_word;
  assign shift_right_word = src1_word >> shamt_word;
  assign shift_arith_word = WordW'($signed(src1_word) >>> shamt_word);

  // COMPARES
  assign less_unsigned    = !carry;
  assign less_signed      = (src1_ex[XLEN-1] != src2_ex[XLEN-1]) ? src1_ex[XLEN-1] : sum[XLEN-1];

  // PC-RELATIVE
  rn_adder #(
      .WIDTH(XLEN)
  ) u_link (
      .a        (pc_ex),
      .b        (XLEN'(4)),
      .carry_in (1'b0),
      .sum      (link),
      .carry_out(unused_carry[0])
  );

  rn_adder #(
      .WIDTH(XLEN)
  ) u_pc_offset (
      .a        (pc_ex),
      .b        (imm_ex),
      .carry_in (1'b0),
      .sum      (pc_offset),
      .carry_out(unused_carry[1])
  );

  // RESULT SELECT
  // An AND-OR of the one-hot select, slice by slice. A word op takes its upper
  // half from bit 31 of its word result.
  for (genvar s = 0; s < Slices; s++) begin : g_result
    localparam int Low = s * SliceW;
    op_sel_t                sel;
    logic    [SliceW-1:0]   word_sum;
    logic    [SliceW-1:0]   word_left;
    logic    [SliceW-1:0]   word_right;
    logic    [SliceW-1:0]   word_arith;
    logic    [SliceW-1:0]   set_bits;

    assign sel = sel_q[s];
    assign addend[Low+:SliceW] = src2_ex[Low+:SliceW] ^ {SliceW{sel.subtract}};

    if (Low < WordW) begin : g_low
      assign word_sum   = sum[Low+:SliceW];
      assign word_left  = shift_left_word[Low+:SliceW];
      assign word_right = shift_right_word[Low+:SliceW];
      assign word_arith = shift_arith_word[Low+:SliceW];
    end else begin : g_high
      assign word_sum   = {SliceW{sum[WordW-1]}};
      assign word_left  = {SliceW{shift_left_word[WordW-1]}};
      assign word_right = {SliceW{shift_right_word[WordW-1]}};
      assign word_arith = {SliceW{shift_arith_word[WordW-1]}};
    end

    // Only bit 0 of a set-less-than result can be one.
    assign set_bits = (s == 0) ? SliceW'((sel.set_less && less_signed) ||
                                         (sel.set_less_unsigned && less_unsigned)) : '0;

    assign result_ex[Low+:SliceW] =
        ({SliceW{sel.add}} & sum[Low+:SliceW]) |
        ({SliceW{sel.add_word}} & word_sum) |
        ({SliceW{sel.op_xor}} & (src1_ex[Low+:SliceW] ^ src2_ex[Low+:SliceW])) |
        ({SliceW{sel.op_or}} & (src1_ex[Low+:SliceW] | src2_ex[Low+:SliceW])) |
        ({SliceW{sel.op_and}} & (src1_ex[Low+:SliceW] & src2_ex[Low+:SliceW])) |
        ({SliceW{sel.shift_left}} & shift_left[Low+:SliceW]) |
        ({SliceW{sel.shift_right}} & shift_right[Low+:SliceW]) |
        ({SliceW{sel.shift_arith}} & shift_arith[Low+:SliceW]) |
        ({SliceW{sel.shift_left_word}} & word_left) |
        ({SliceW{sel.shift_right_word}} & word_right) |
        ({SliceW{sel.shift_arith_word}} & word_arith) |
        ({SliceW{sel.pc_offset}} & pc_offset[Low+:SliceW]) |
        ({SliceW{sel.link}} & link[Low+:SliceW]) |
        set_bits;
  end

endmodule
