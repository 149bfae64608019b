// FMA partial products, carry-save product tree and addend alignment shift.
module rn_fma_tree
  import rn_pkg::*;
  import rn_fma_pkg::*;
(
    input  fma_ex2_t stage_ex2,
    output fma_ex3_t tree_ex2
);

  localparam int PartialW = SIG_W + 2;  // twice the multiplicand and a sign
  localparam int TreeRows = DIGITS + 2;  // partial products, negate bits, sign constant
  localparam int TreeLevels = 8;

  // Each partial product enters with its sign bit inverted and this constant
  // folded in, which takes the place of sign extension across the window.
  function automatic sum_t sign_constant();
    sum_t total;
    total = '0;
    for (int digit = 0; digit < DIGITS; digit++) begin
      total = total - (sum_t'(1) << (PartialW - 1 + 2 * digit + PROD_OFS));
    end
    return total;
  endfunction

  localparam sum_t SignConstant = sign_constant();

  sum_t [TreeRows-1:0] rows;
  sum_t [1:0] product_rows;
  sum_t [2:0] final_rows;
  sum_t [1:0] sum_rows;
  mag_t addend_placed;
  mag_t addend_window;
  sum_t addend_row;
  sig_t addend_below;
  exp_t limit;

  // PARTIAL PRODUCTS
  for (genvar digit = 0; digit < DIGITS; digit++) begin : g_partial
    logic [PartialW-1:0] magnitude;
    logic [PartialW-1:0] partial;

    assign magnitude = stage_ex2.booth_one[digit] ? {2'b00, stage_ex2.multiplicand} :
        (stage_ex2.booth_two[digit] ? {1'b0, stage_ex2.multiplicand, 1'b0} : '0);
    assign partial = magnitude ^ {PartialW{stage_ex2.booth_neg[digit]}};
    assign rows[digit] = sum_t'({~partial[PartialW-1], partial[PartialW-2:0]}) <<
        (2 * digit + PROD_OFS);
  end

  always_comb begin
    rows[DIGITS] = '0;
    for (int digit = 0; digit < DIGITS; digit++) begin
      rows[DIGITS][2*digit+PROD_OFS] = stage_ex2.booth_neg[digit];
    end
  end

  assign rows[DIGITS+1] = SignConstant;

  rn_csa_tree #(
      .ROWS_IN (TreeRows),
      .LEVELS  (TreeLevels),
      .ROWS_OUT(2),
      .WIDTH   (SUM_W)
  ) u_product_tree (
      .rows_in (rows),
      .rows_out(product_rows)
  );

  // ADDEND ALIGNMENT
  // An effective subtraction adds the inverted addend here. The missing one
  // is added in EX3, or dropped there when addend bits left the window.
  assign addend_placed = mag_t'(stage_ex2.addend) << ADDEND_TOP_OFS;
  assign addend_window = addend_placed >> stage_ex2.align_shift;
  assign addend_row = {1'b0, addend_window} ^ {SUM_W{stage_ex2.subtract}};

  for (genvar bit_index = 0; bit_index < SIG_W; bit_index++) begin : g_below
    assign addend_below[bit_index] = stage_ex2.align_shift > shift_t'(ADDEND_TOP_OFS + bit_index);
  end

  // PRODUCT PLUS ADDEND
  assign final_rows = {addend_row, product_rows};

  rn_csa_tree #(
      .ROWS_IN (3),
      .LEVELS  (1),
      .ROWS_OUT(2),
      .WIDTH   (SUM_W)
  ) u_addend_tree (
      .rows_in (final_rows),
      .rows_out(sum_rows)
  );

  // NORMALIZE LIMIT
  // A result below the smallest normal keeps the minimum exponent and stays
  // denormal, so the left shift stops there.
  assign limit = stage_ex2.exp_top - exp_t'((stage_ex2.fmt == FMT_S) ? S_EMIN : D_EMIN);

  always_comb begin
    if (limit < 0) begin
      tree_ex2.norm_limit = '0;
    end else if (limit > exp_t'({SHIFT_W{1'b1}})) begin
      tree_ex2.norm_limit = '1;
    end else begin
      tree_ex2.norm_limit = shift_t'(limit);
    end
  end

  // RECORD
  assign tree_ex2.fmt = stage_ex2.fmt;
  assign tree_ex2.rm = stage_ex2.rm;
  assign tree_ex2.special = stage_ex2.special;
  assign tree_ex2.product_sign = stage_ex2.product_sign;
  assign tree_ex2.subtract = stage_ex2.subtract;
  assign tree_ex2.addend_sticky = |(stage_ex2.addend & addend_below);
  assign tree_ex2.sum_row = sum_rows[0];
  assign tree_ex2.carry_row = sum_rows[1];
  assign tree_ex2.exp_top = stage_ex2.exp_top;

endmodule
