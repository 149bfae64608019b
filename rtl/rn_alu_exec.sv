// RV64I result datapath of one ALU.
module rn_alu_exec
  import rn_pkg::*;
(
    input  logic         clk,
    input  logic         op_load,         // the op entering EX
    input  uop_e         uop_next,
    input  logic         use_imm_next,
    input  logic   [5:0] shamt_imm_next,
    input  xdata_t       src1_ex,
    input  xdata_t       src2_ex,         // register operand, replaced by the immediate here
    input  xdata_t       pc_ex,
    input  xdata_t       link_ex,         // PC plus 4, formed before EX
    input  xdata_t       imm_ex,
    output xdata_t       result_ex
);

  localparam int WordW = 32;
  localparam int ShamtW = $clog2(XLEN);
  localparam int ShamtWordW = $clog2(WordW);
  localparam int Slices = 8;
  localparam int SliceW = XLEN / Slices;
  localparam int ShiftRadix = 4;
  localparam int ShiftLevels = ShamtW / 2;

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
    logic use_imm;
    logic shift_by_register;  // a copy of !use_imm for the amount decode
    logic shift_in_right;  // SRL, SRA
    logic shift_in_left;  // SLL
    logic shift_in_word;  // SRLW, SRAW
    logic shift_in_left_word;  // SLLW
    logic shift_fill_high;  // SRA
    logic shift_fill_word;  // SRAW
    logic shift_word;
    logic shift_right;  // SRL, SRA
    logic shift_left;  // SLL
    logic shift_right_word;  // SRLW, SRAW
    logic shift_left_word;  // SLLW
    logic pc_offset;
    logic link;
    logic [ShiftLevels-1:0][ShiftRadix-1:0] imm_step;  // shift by an immediate amount
  } op_sel_t;

  function automatic op_sel_t op_decode(uop_e uop, logic use_imm, logic [ShamtW-1:0] amount);
    op_sel_t sel;
    logic [ShamtW-1:0] imm_amount;
    sel                    = '0;
    sel.use_imm            = use_imm;
    sel.shift_by_register  = !use_imm;
    sel.subtract           = uop inside {UOP_SUB, UOP_SUBW, UOP_SLT, UOP_SLTU};
    sel.add                = uop inside {UOP_ADD, UOP_SUB};
    sel.add_word           = uop inside {UOP_ADDW, UOP_SUBW};
    sel.set_less           = uop == UOP_SLT;
    sel.set_less_unsigned  = uop == UOP_SLTU;
    sel.op_xor             = uop == UOP_XOR;
    sel.op_or              = uop == UOP_OR;
    sel.op_and             = uop == UOP_AND;
    sel.shift_in_right     = uop inside {UOP_SRL, UOP_SRA};
    sel.shift_in_left      = uop == UOP_SLL;
    sel.shift_in_word      = uop inside {UOP_SRLW, UOP_SRAW};
    sel.shift_in_left_word = uop == UOP_SLLW;
    sel.shift_fill_high    = uop == UOP_SRA;
    sel.shift_fill_word    = uop == UOP_SRAW;
    sel.shift_word         = uop inside {UOP_SLLW, UOP_SRLW, UOP_SRAW};
    sel.shift_right        = uop inside {UOP_SRL, UOP_SRA};
    sel.shift_left         = uop == UOP_SLL;
    sel.shift_right_word   = uop inside {UOP_SRLW, UOP_SRAW};
    sel.shift_left_word    = uop == UOP_SLLW;
    sel.pc_offset          = uop == UOP_AUIPC;
    sel.link               = uop inside {UOP_JAL, UOP_JALR};
    imm_amount             = {amount[ShamtW-1] && !sel.shift_word, amount[ShamtW-2:0]};
    for (int l = 0; l < ShiftLevels; l++) begin
      for (int j = 0; j < ShiftRadix; j++) begin
        sel.imm_step[l][j] = use_imm && (imm_amount[2*l+:2] == 2'(j));
      end
    end
    return sel;
  endfunction

  // Each 8-bit slice of the result has its own copy of the select, so that no
  // select flop drives the whole word. keep stops synthesis from joining the copies.
  (* keep *)op_sel_t [   Slices-1:0]                                  sel_q;

  xdata_t                                                   operand2;
  xdata_t                                                   addend;
  xdata_t                                                   sum;
  logic                                                     carry;
  xdata_t                                                   shift_in;
  logic    [   Slices-1:0]                                  shift_fill;
  // The decoded amount is kept once per slice, so that no decode gate drives
  // the whole word.
  (* keep *)logic    [   Slices-1:0][ShiftLevels-1:0][ShiftRadix-1:0] shift_step;
  xdata_t  [ShiftLevels:0]                                  shift_level;
  xdata_t                                                   shift_out;
  logic    [    WordW-1:0]                                  shift_out_left_word;
  xdata_t                                                   shift_out_left;
  logic                                                     less_signed;
  logic                                                     less_unsigned;
  xdata_t                                                   pc_offset;
  logic                                                     unused_carry;

  // SELECT FLOPS
  always_ff @(posedge clk) begin
    if (op_load) begin
      for (int s = 0; s < Slices; s++) begin
        sel_q[s] <= op_decode(uop_next, use_imm_next, shamt_imm_next);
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

  // SHIFTER
  // One right shifter serves every shift, so that the shift amount and each
  // operand bit drive one shifter instead of six. A left shift enters and
  // leaves it bit-reversed, and a word shift enters with its word extended.
  // Each level shifts by one of four distances, chosen by a one-hot pair of
  // amount bits and decoded once per slice below. The operand bits of the
  // amount then drive only the decode, and the adder that shares them sees
  // a light load. An immediate amount comes decoded from the select flops.
  assign shift_level[0] = shift_in;
  for (genvar l = 0; l < ShiftLevels; l++) begin : g_shift_level
    localparam int Unit = 1 << (2 * l);
    for (genvar i = 0; i < XLEN; i++) begin : g_bit
      logic [ShiftRadix-1:0] term;
      for (genvar j = 0; j < ShiftRadix; j++) begin : g_distance
        if (i + j * Unit < XLEN) begin : g_inside
          assign term[j] = shift_step[i/SliceW][l][j] && shift_level[l][i+j*Unit];
        end else begin : g_fill
          assign term[j] = shift_step[i/SliceW][l][j] && shift_fill[i/SliceW];
        end
      end
      assign shift_level[l+1][i] = |term;
    end
  end

  assign shift_out = shift_level[ShiftLevels];

  for (genvar i = 0; i < XLEN; i++) begin : g_reverse
    assign shift_out_left[i] = shift_out[XLEN-1-i];
  end

  for (genvar i = 0; i < WordW; i++) begin : g_reverse_word
    assign shift_out_left_word[i] = shift_out[WordW-1-i];
  end

  // COMPARES
  assign less_unsigned = !carry;
  assign less_signed   = (src1_ex[XLEN-1] != operand2[XLEN-1]) ? src1_ex[XLEN-1] : sum[XLEN-1];

  // PC-RELATIVE
  rn_adder #(
      .WIDTH(XLEN)
  ) u_pc_offset (
      .a        (pc_ex),
      .b        (imm_ex),
      .carry_in (1'b0),
      .sum      (pc_offset),
      .carry_out(unused_carry)
  );

  // RESULT SELECT
  // An AND-OR of the one-hot select, slice by slice. A word op takes its upper
  // half from bit 31 of its word result.
  for (genvar s = 0; s < Slices; s++) begin : g_result
    localparam int Low = s * SliceW;
    op_sel_t              sel;
    logic    [SliceW-1:0] word_sum;
    logic    [SliceW-1:0] word_left;
    logic    [SliceW-1:0] word_right;
    logic    [SliceW-1:0] set_bits;

    assign sel = sel_q[s];
    assign operand2[Low+:SliceW] = sel.use_imm ? imm_ex[Low+:SliceW] : src2_ex[Low+:SliceW];
    assign addend[Low+:SliceW] = operand2[Low+:SliceW] ^ {SliceW{sel.subtract}};

    // Shift amount and fill
    logic [ShamtW-1:0] amount;
    assign amount = {src2_ex[ShamtW-1] && !sel.shift_word, src2_ex[ShamtWordW-1:0]};
    assign shift_fill[s] = (sel.shift_fill_high && src1_ex[XLEN-1]) ||
        (sel.shift_fill_word && src1_ex[WordW-1]);
    for (genvar l = 0; l < ShiftLevels; l++) begin : g_step
      for (genvar j = 0; j < ShiftRadix; j++) begin : g_distance
        assign shift_step[s][l][j] = sel.imm_step[l][j] ||
            (sel.shift_by_register && (amount[2*l+:2] == 2'(j)));
      end
    end

    // Shifter input
    for (genvar i = Low; i < Low + SliceW; i++) begin : g_shift_in
      logic word_bit;
      logic left_word_bit;
      if (i < WordW) begin : g_low_bit
        assign word_bit      = src1_ex[i];
        assign left_word_bit = src1_ex[WordW-1-i];
      end else begin : g_high_bit
        assign word_bit      = sel.shift_fill_word && src1_ex[WordW-1];
        assign left_word_bit = 1'b0;
      end
      assign shift_in[i] = (sel.shift_in_right && src1_ex[i]) ||
          (sel.shift_in_left && src1_ex[XLEN-1-i]) || (sel.shift_in_word && word_bit) ||
          (sel.shift_in_left_word && left_word_bit);
    end

    if (Low < WordW) begin : g_low
      assign word_sum   = sum[Low+:SliceW];
      assign word_left  = shift_out_left_word[Low+:SliceW];
      assign word_right = shift_out[Low+:SliceW];
    end else begin : g_high
      assign word_sum   = {SliceW{sum[WordW-1]}};
      assign word_left  = {SliceW{shift_out_left_word[WordW-1]}};
      assign word_right = {SliceW{shift_out[WordW-1]}};
    end

    // Only bit 0 of a set-less-than result can be one.
    assign set_bits = (s == 0) ? SliceW'((sel.set_less && less_signed) ||
                                         (sel.set_less_unsigned && less_unsigned)) : '0;

    assign result_ex[Low+:SliceW] =
        ({SliceW{sel.add}} & sum[Low+:SliceW]) |
        ({SliceW{sel.add_word}} & word_sum) |
        ({SliceW{sel.op_xor}} & (src1_ex[Low+:SliceW] ^ operand2[Low+:SliceW])) |
        ({SliceW{sel.op_or}} & (src1_ex[Low+:SliceW] | operand2[Low+:SliceW])) |
        ({SliceW{sel.op_and}} & (src1_ex[Low+:SliceW] & operand2[Low+:SliceW])) |
        ({SliceW{sel.shift_right}} & shift_out[Low+:SliceW]) |
        ({SliceW{sel.shift_left}} & shift_out_left[Low+:SliceW]) |
        ({SliceW{sel.shift_right_word}} & word_right) |
        ({SliceW{sel.shift_left_word}} & word_left) |
        ({SliceW{sel.pc_offset}} & pc_offset[Low+:SliceW]) |
        ({SliceW{sel.link}} & link_ex[Low+:SliceW]) |
        set_bits;
  end

endmodule
