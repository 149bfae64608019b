// Floating-point formats and operand helpers shared by the FP execute units.
package rn_fp_pkg;
  import rn_pkg::*;

  // FORMATS
  localparam int S_EXP_W = 8;
  localparam int S_MAN_W = 23;
  localparam int D_EXP_W = 11;
  localparam int D_MAN_W = 52;
  localparam int S_BIAS = 127;
  localparam int D_BIAS = 1023;

  // Canonical quiet NaNs, the single one boxed
  localparam xdata_t QNAN_D = 64'h7ff8_0000_0000_0000;
  localparam xdata_t QNAN_S = 64'hffff_ffff_7fc0_0000;

  // FCLASS result bits
  localparam int CLASS_NEG_INF = 0;
  localparam int CLASS_NEG_NORMAL = 1;
  localparam int CLASS_NEG_SUBNORMAL = 2;
  localparam int CLASS_NEG_ZERO = 3;
  localparam int CLASS_POS_ZERO = 4;
  localparam int CLASS_POS_SUBNORMAL = 5;
  localparam int CLASS_POS_NORMAL = 6;
  localparam int CLASS_POS_INF = 7;
  localparam int CLASS_SNAN = 8;
  localparam int CLASS_QNAN = 9;

  // OPERANDS
  // A single that is not properly boxed reads as the canonical NaN
  function automatic logic [31:0] unbox_s(xdata_t word);
    return (&word[63:32]) ? word[31:0] : QNAN_S[31:0];
  endfunction

  function automatic xdata_t box_s(logic [31:0] value);
    return {32'hffff_ffff, value};
  endfunction

  function automatic xdata_t canonical_nan(fp_fmt_e fmt);
    return (fmt == FMT_D) ? QNAN_D : QNAN_S;
  endfunction

endpackage
