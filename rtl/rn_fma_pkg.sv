// Widths and stage records of the fused multiply-add pipeline.
package rn_fma_pkg;
  import rn_pkg::*;

  // DATAPATH WIDTHS
  // Singles run through the double datapath. Their significand sits at the top
  // of the 53-bit field and their exponent is rebiased to the double's bias.
  localparam int SIG_W = 53;
  localparam int EXP_W = 14;  // signed, double bias, wide enough for a raw product
  localparam int DIGITS = 27;  // radix-4 Booth digits of an unsigned 53-bit multiplier
  localparam int SUM_W = 166;  // sum window with its sign bit
  localparam int MAG_W = SUM_W - 1;
  localparam int SHIFT_W = 8;
  localparam int PROD_OFS = 3;  // product LSB above the window's LSB
  localparam int ADDEND_TOP_OFS = 111;  // addend LSB when the addend dominates

  // Double-biased exponent limits per format
  localparam int S_REBIAS = 896;  // 1023 - 127
  localparam int D_EMIN = 1;
  localparam int D_EMAX = 2046;
  localparam int S_EMIN = 1 + S_REBIAS;
  localparam int S_EMAX = 254 + S_REBIAS;

  typedef logic [SIG_W-1:0] sig_t;
  typedef logic signed [EXP_W-1:0] exp_t;
  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [MAG_W-1:0] mag_t;
  typedef logic [SHIFT_W-1:0] shift_t;

  // Result decided in EX1 without the datapath
  typedef struct packed {
    logic valid;
    logic nan;  // canonical NaN, else an infinity
    logic sign;  // of the infinity
    logic invalid;
  } special_t;

  // EX1 TO EX2
  typedef struct packed {
    fp_fmt_e fmt;
    fp_rm_e rm;
    special_t special;
    logic product_sign;
    logic subtract;  // product and addend of opposite sign
    sig_t multiplicand;
    logic [DIGITS-1:0] booth_one;
    logic [DIGITS-1:0] booth_two;
    logic [DIGITS-1:0] booth_neg;
    sig_t addend;
    shift_t align_shift;  // addend right shift from its top place
    exp_t exp_top;  // exponent of window bit MAG_W-1
  } fma_ex2_t;

  // EX2 TO EX3
  typedef struct packed {
    fp_fmt_e fmt;
    fp_rm_e rm;
    special_t special;
    logic product_sign;
    logic subtract;
    logic addend_sticky;  // addend bits shifted below the window
    sum_t sum_row;
    sum_t carry_row;
    shift_t norm_limit;  // largest left shift that keeps the exponent at or above the minimum
    exp_t exp_top;
  } fma_ex3_t;

  // SUM TO NORMALIZE COUNT
  typedef struct packed {
    fp_fmt_e fmt;
    fp_rm_e rm;
    special_t special;
    logic sign;  // of a result other than an exact zero
    logic zero_sign;  // of an exact zero
    logic sticky;
    mag_t total;  // the sum, its magnitude when not negative
    mag_t total_plus_one;
    logic negative;  // the magnitude is the inverted total
    logic plus_one;  // the magnitude is the total plus one
    shift_t norm_limit;
    exp_t exp_top;
  } fma_sum_t;

  // EX3 TO EX4
  typedef struct packed {
    fp_fmt_e fmt;
    fp_rm_e rm;
    special_t special;
    logic sign;  // of the result, exact zero included
    logic sticky;
    mag_t magnitude;
    shift_t norm_shift;
    exp_t exp_top;
  } fma_ex4_t;

endpackage
