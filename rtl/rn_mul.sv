// Four-stage radix-4 Booth multiplier datapath, 64 by 64 bits to 128.
module rn_mul
  import rn_pkg::*;
(
    input logic clk,

    input logic   ex1_valid,
    input xdata_t src1_ex1,
    input xdata_t src2_ex1,
    input logic   src1_signed_ex1,
    input logic   src2_signed_ex1,

    input logic ex2_valid,
    input logic ex3_valid,

    output logic [2*XLEN-1:0] product_ex4
);

  localparam int ProductW = 2 * XLEN;
  localparam int OperandW = XLEN + 2;  // one sign bit and one more for an even digit count
  localparam int Digits = OperandW / 2;
  localparam int PartialW = OperandW + 1;  // holds twice the multiplicand
  localparam int TreeRows = Digits + 2;  // partial products, negate bits, sign constant
  localparam int Ex2Levels = 4;
  localparam int Ex2Rows = 8;
  localparam int Ex3Levels = 4;
  localparam int Ex3Rows = 2;

  typedef logic [ProductW-1:0] product_t;

  // The partial products are added with their sign bit inverted and this
  // constant folded in, which takes the place of full sign extension.
  function automatic product_t sign_constant();
    product_t total;
    total = '0;
    for (int digit = 0; digit < Digits; digit++) begin
      total = total - (product_t'(1) << (PartialW - 1 + 2 * digit));
    end
    return total;
  endfunction

  localparam product_t SignConstant = sign_constant();

  logic [OperandW-1:0] multiplicand_ex1;
  logic [OperandW:0] multiplier_ex1;  // bit 0 is the implied zero below the LSB
  logic [Digits-1:0] one_ex1;
  logic [Digits-1:0] two_ex1;
  logic [Digits-1:0] neg_ex1;

  logic [OperandW-1:0] multiplicand_q;
  logic [Digits-1:0] one_q;
  logic [Digits-1:0] two_q;
  logic [Digits-1:0] neg_q;

  product_t [TreeRows-1:0] rows_ex2;
  product_t [Ex2Rows-1:0] rows_reduced_ex2;
  product_t [Ex2Rows-1:0] rows_q;
  product_t [Ex3Rows-1:0] rows_reduced_ex3;
  product_t [Ex3Rows-1:0] pair_q;

  // EX1 BOOTH ENCODE
  assign multiplicand_ex1 = {{2{src1_signed_ex1 && src1_ex1[XLEN-1]}}, src1_ex1};
  assign multiplier_ex1   = {{2{src2_signed_ex1 && src2_ex1[XLEN-1]}}, src2_ex1, 1'b0};

  for (genvar digit = 0; digit < Digits; digit++) begin : g_encode
    logic [2:0] triple;

    assign triple         = multiplier_ex1[2*digit+:3];
    assign one_ex1[digit] = triple[1] ^ triple[0];
    assign two_ex1[digit] = (triple == 3'b100) || (triple == 3'b011);
    assign neg_ex1[digit] = triple[2] && (triple != 3'b111);
  end

  always_ff @(posedge clk) begin
    if (ex1_valid) begin
      multiplicand_q <= multiplicand_ex1;
      one_q          <= one_ex1;
      two_q          <= two_ex1;
      neg_q          <= neg_ex1;
    end
  end

  // EX2 PARTIAL PRODUCTS AND FIRST TREE HALF
  for (genvar digit = 0; digit < Digits; digit++) begin : g_partial
    logic [PartialW-1:0] magnitude;
    logic [PartialW-1:0] partial;

    assign magnitude = one_q[digit] ? {multiplicand_q[OperandW-1], multiplicand_q} :
        (two_q[digit] ? {multiplicand_q, 1'b0} : '0);
    assign partial = magnitude ^ {PartialW{neg_q[digit]}};
    assign rows_ex2[digit] = product_t'({~partial[PartialW-1], partial[PartialW-2:0]}) << (2 * digit);
  end

  always_comb begin
    rows_ex2[Digits] = '0;
    for (int digit = 0; digit < Digits; digit++) rows_ex2[Digits][2*digit] = neg_q[digit];
  end

  assign rows_ex2[Digits+1] = SignConstant;

  rn_csa_tree #(
      .ROWS_IN (TreeRows),
      .LEVELS  (Ex2Levels),
      .ROWS_OUT(Ex2Rows),
      .WIDTH   (ProductW)
  ) u_tree_ex2 (
      .rows_in (rows_ex2),
      .rows_out(rows_reduced_ex2)
  );

  always_ff @(posedge clk) begin
    if (ex2_valid) rows_q <= rows_reduced_ex2;
  end

  // EX3 SECOND TREE HALF
  rn_csa_tree #(
      .ROWS_IN (Ex2Rows),
      .LEVELS  (Ex3Levels),
      .ROWS_OUT(Ex3Rows),
      .WIDTH   (ProductW)
  ) u_tree_ex3 (
      .rows_in (rows_q),
      .rows_out(rows_reduced_ex3)
  );

  always_ff @(posedge clk) begin
    if (ex3_valid) pair_q <= rows_reduced_ex3;
  end

  // EX4 FINAL ADD
  assign product_ex4 = pair_q[0] + pair_q[1];

endmodule
