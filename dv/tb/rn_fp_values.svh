// FP OPERANDS BY CLASS
typedef enum int {
  FPV_ZERO,
  FPV_SUBNORMAL,
  FPV_LOW_NORMAL,   // exponent near the bottom of the range
  FPV_HIGH_NORMAL,  // exponent near the top, where products overflow
  FPV_NORMAL,
  FPV_UNIT,         // near one, with few mantissa bits set
  FPV_INFINITY,
  FPV_QUIET_NAN,
  FPV_SIGNALING_NAN,
  FPV_BAD_BOX       // a single whose upper half is not all ones
} fp_value_kind_e;

localparam int NUM_FPV_KINDS = 10;

class rn_fp_values;
  static function int exp_width(fp_fmt_e fmt);
    return fmt == FMT_D ? 11 : 8;
  endfunction

  static function int man_width(fp_fmt_e fmt);
    return fmt == FMT_D ? 52 : 23;
  endfunction

  static function int bias(fp_fmt_e fmt);
    return fmt == FMT_D ? 1023 : 127;
  endfunction

  static function xdata_t random_bits();
    return {$urandom(), $urandom()};
  endfunction

  // Sign, biased exponent and mantissa into a register word, singles boxed
  static function xdata_t pack(fp_fmt_e fmt, bit sign, int unsigned exponent, xdata_t mantissa);
    if (fmt == FMT_D) return {sign, exponent[10:0], mantissa[51:0]};
    return {32'hffff_ffff, sign, exponent[7:0], mantissa[22:0]};
  endfunction

  static function int unsigned exponent_of(fp_fmt_e fmt, xdata_t word);
    return fmt == FMT_D ? int'(word[62:52]) : int'(word[30:23]);
  endfunction

  static function xdata_t draw(fp_fmt_e fmt, fp_value_kind_e kind);
    int unsigned top = (1 << exp_width(fmt)) - 1;
    xdata_t mantissa = random_bits() & ((xdata_t'(1) << man_width(fmt)) - 1);
    bit sign = $urandom_range(1);
    case (kind)
      FPV_ZERO: return pack(fmt, sign, 0, '0);
      FPV_SUBNORMAL: begin
        if ($urandom_range(1)) mantissa = mantissa >> $urandom_range(man_width(fmt) - 1);
        if (mantissa == '0) mantissa = 1;
        return pack(fmt, sign, 0, mantissa);
      end
      FPV_LOW_NORMAL: return pack(fmt, sign, $urandom_range(3, 1), mantissa);
      FPV_HIGH_NORMAL: return pack(fmt, sign, $urandom_range(top - 1, top - 3), mantissa);
      FPV_UNIT: begin
        mantissa = mantissa & ~((xdata_t'(1) << (man_width(fmt) - 4)) - 1);
        return pack(fmt, sign, bias(fmt) + $urandom_range(2) - 1, mantissa);
      end
      FPV_INFINITY: return pack(fmt, sign, top, '0);
      FPV_QUIET_NAN: return pack(fmt, sign, top, mantissa | (xdata_t'(1) << (man_width(fmt) - 1)));
      FPV_SIGNALING_NAN: begin
        mantissa &= ~(xdata_t'(1) << (man_width(fmt) - 1));
        if (mantissa == '0) mantissa = 1;
        return pack(fmt, sign, top, mantissa);
      end
      FPV_BAD_BOX: begin
        xdata_t word = draw(FMT_S, fp_value_kind_e'($urandom_range(FPV_SIGNALING_NAN)));
        logic [31:0] upper = $urandom();
        if (upper == '1) upper = '0;
        return {upper, word[31:0]};
      end
      default:
      return pack(fmt, sign, bias(fmt) + $urandom_range(2 * bias(fmt) / 8) - bias(fmt) / 8,
                  mantissa);
    endcase
  endfunction

  // Mostly normal values, the other classes at a tenth each of the rest
  static function xdata_t draw_any(fp_fmt_e fmt);
    fp_value_kind_e kind;
    if ($urandom_range(99) < 45) kind = FPV_NORMAL;
    else kind = fp_value_kind_e'($urandom_range(NUM_FPV_KINDS - 1));
    if (kind == FPV_BAD_BOX && fmt == FMT_D) kind = FPV_NORMAL;
    return draw(fmt, kind);
  endfunction

  // An addend that cancels the rounded product a * b
  static function xdata_t cancelling_addend(fp_fmt_e fmt, xdata_t a, xdata_t b);
    longint unsigned product;
    int flags;
    rn_fp_ref(int'(UOP_FMUL), int'(fmt), int'(RM_RNE), a, b, '0, product, flags);
    return fmt == FMT_D ? product ^ 64'h8000_0000_0000_0000 : product ^ 64'h0000_0000_8000_0000;
  endfunction

  // Half a unit in the last place of a normal value, so that their sum lies
  // exactly between two neighbours
  static function xdata_t half_ulp(fp_fmt_e fmt, xdata_t value, bit sign);
    int exponent = int'(exponent_of(fmt, value)) - man_width(fmt) - 1;
    if (exponent < 1) return pack(fmt, sign, 0, xdata_t'(1) << (man_width(fmt) + exponent - 1));
    return pack(fmt, sign, exponent, '0);
  endfunction
endclass
