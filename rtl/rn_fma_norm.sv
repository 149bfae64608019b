// FMA magnitude select, leading-zero count and normalize shift amount.
module rn_fma_norm
  import rn_pkg::*;
  import rn_fma_pkg::*;
(
    input  fma_sum_t sum_ex3,
    output fma_ex4_t norm_ex3
);

  localparam int LeafW = 1 << SHIFT_W;

  // Leading-zero tree. Node pairs merge from the LSB side up, and a node's
  // count covers only the bits below its top. Each level overwrites the
  // nodes below the ones it still reads. An all-zero value counts into the
  // padding, so a zero is taken from its own flag.
  function automatic shift_t leading_zeros(mag_t value);
    logic [LeafW-1:0] zero;
    shift_t [LeafW-1:0] count;
    logic upper_zero;

    zero  = ~{value, {(LeafW - MAG_W) {1'b0}}};
    count = '0;
    for (int level = 1; level <= SHIFT_W; level++) begin
      for (int node = 0; node < (LeafW >> level); node++) begin
        upper_zero  = zero[2*node+1];
        count[node] = upper_zero ? (count[2*node] | shift_t'(1 << (level - 1))) : count[2*node+1];
        zero[node]  = upper_zero && zero[2*node];
      end
    end
    return count[0];
  endfunction

  mag_t   limit_marker;
  shift_t count_plain;
  shift_t count_plus_one;
  shift_t count_negative;
  logic   magnitude_zero;

  // LIMIT MARKER
  // A one at the normalize limit stops the count there, which saves a compare
  // after the count. It goes into the count alone, never into the magnitude.
  for (genvar bit_index = 0; bit_index < MAG_W; bit_index++) begin : g_marker
    assign limit_marker[bit_index] = sum_ex3.norm_limit == shift_t'(MAG_W - 1 - bit_index);
  end

  // LEADING ZEROS
  // Each candidate magnitude is counted on its own, so the wide select that
  // waits on the sum's sign stays off the count.
  assign count_plain = leading_zeros(sum_ex3.total | limit_marker);
  assign count_plus_one = leading_zeros(sum_ex3.total_plus_one | limit_marker);
  assign count_negative = leading_zeros(~sum_ex3.total | limit_marker);

  // SHIFT AMOUNT
  // A zero magnitude comes from exact cancellation of a finite product, so
  // the shift of 255 it may take leaves its exponent below overflow.
  always_comb begin
    if (sum_ex3.negative) begin
      norm_ex3.norm_shift = count_negative;
      norm_ex3.magnitude = ~sum_ex3.total;
      magnitude_zero = &sum_ex3.total;
    end else if (sum_ex3.plus_one) begin
      norm_ex3.norm_shift = count_plus_one;
      norm_ex3.magnitude = sum_ex3.total_plus_one;
      magnitude_zero = sum_ex3.total_plus_one == '0;
    end else begin
      norm_ex3.norm_shift = count_plain;
      norm_ex3.magnitude = sum_ex3.total;
      magnitude_zero = sum_ex3.total == '0;
    end
  end

  // RECORD
  assign norm_ex3.fmt = sum_ex3.fmt;
  assign norm_ex3.rm = sum_ex3.rm;
  assign norm_ex3.special = sum_ex3.special;
  assign norm_ex3.sign = (magnitude_zero && !sum_ex3.sticky) ? sum_ex3.zero_sign : sum_ex3.sign;
  assign norm_ex3.sticky = sum_ex3.sticky;
  assign norm_ex3.exp_top = sum_ex3.exp_top;

endmodule
