// Hsiao (72,64) syndrome check and single-bit correction.
module rn_secded_dec
  import rn_pkg::*;
  import rn_secded_pkg::*;
(
    input xdata_t data,
    input ecc_t   check,

    output ecc_t   syndrome,
    output logic   err_single,
    output logic   err_double,
    output xdata_t data_fixed,
    output ecc_t   check_fixed
);

  ecc_t            recomputed;
  logic [XLEN-1:0] data_flip;
  logic            data_error;
  logic            check_error;

  rn_secded_enc u_enc (
      .data (data),
      .check(recomputed)
  );

  assign syndrome = recomputed ^ check;

  // COLUMN MATCH
  always_comb begin
    for (int bit_idx = 0; bit_idx < XLEN; bit_idx++) begin
      data_flip[bit_idx] = (syndrome == SECDED_COLUMN[bit_idx]);
    end
  end

  assign data_error  = |data_flip;
  assign check_error = $onehot(syndrome);

  // CLASSIFY
  assign err_single  = data_error | check_error;
  assign err_double  = (syndrome != '0) & ~err_single;

  // CORRECT
  assign data_fixed  = data ^ data_flip;
  assign check_fixed = check_error ? check ^ syndrome : check;

endmodule
