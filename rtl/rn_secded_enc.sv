// Hsiao (72,64) check-bit encoder.
module rn_secded_enc
  import rn_pkg::*;
  import rn_secded_pkg::*;
(
    input  xdata_t data,
    output ecc_t   check
);

  always_comb begin
    check = '0;
    for (int bit_idx = 0; bit_idx < XLEN; bit_idx++) begin
      if (data[bit_idx]) check = check ^ SECDED_COLUMN[bit_idx];
    end
  end

endmodule
