// FORMAT FIELDS
function automatic int man_width(fp_fmt_e fmt);
  return (fmt == FMT_D) ? 52 : 23;
endfunction

function automatic int exp_max(fp_fmt_e fmt);
  return (fmt == FMT_D) ? 2047 : 255;
endfunction

function automatic int bias_of(fp_fmt_e fmt);
  return (fmt == FMT_D) ? 1023 : 127;
endfunction

function automatic logic [63:0] random64();
  return {$urandom, $urandom};
endfunction

function automatic logic [63:0] pack(fp_fmt_e fmt, bit sign, int field, logic [63:0] man);
  logic [63:0] mask = (64'd1 << man_width(fmt)) - 1;
  return (64'(sign) << (man_width(fmt) + ((fmt == FMT_D) ? 11 : 8))) |
      (64'(field) << man_width(fmt)) | (man & mask);
endfunction

// A significand that often ends in a run of zeros, so that sums and
// products land on midpoints
function automatic logic [63:0] random_man(fp_fmt_e fmt);
  int zeros = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(0, man_width(fmt));
  return (random64() >> zeros) << zeros;
endfunction

// Value with unbiased exponent exp, normal or subnormal as it falls
function automatic logic [63:0] scaled(fp_fmt_e fmt, bit sign, int exp, logic [63:0] man);
  int field = exp + bias_of(fmt);
  if (field >= exp_max(fmt)) return pack(fmt, sign, exp_max(fmt), 0);
  if (field <= 0) begin
    logic [63:0] full = man | (64'd1 << man_width(fmt));
    int shift = 1 - field;
    return pack(fmt, sign, 0, (shift > 63) ? 0 : full >> shift);
  end
  return pack(fmt, sign, field, man);
endfunction

// OPERAND CLASSES
typedef enum int {
  CL_ZERO,
  CL_SUBNORMAL,
  CL_LOW_NORMAL,
  CL_HIGH_NORMAL,
  CL_ONE,
  CL_NEAR_ONE,
  CL_MODERATE,
  CL_ANY_NORMAL,
  CL_INF,
  CL_QNAN,
  CL_SNAN,
  CL_INT_LIMIT,
  CL_HALVES
} fp_class_e;

// Raw value of a class, in the low bits for a single
function automatic logic [63:0] class_value(fp_fmt_e fmt, fp_class_e cls);
  bit sign = $urandom_range(0, 1);
  int mw = man_width(fmt);
  int bias = bias_of(fmt);
  logic [63:0] all_ones = (64'd1 << mw) - 1;
  unique case (cls)
    CL_ZERO: return pack(fmt, sign, 0, 0);
    CL_SUBNORMAL: begin
      int pick = $urandom_range(0, 3);
      if (pick == 0) return pack(fmt, sign, 0, 1);
      if (pick == 1) return pack(fmt, sign, 0, all_ones);
      if (pick == 2) return pack(fmt, sign, 0, random_man(fmt) >> $urandom_range(0, mw - 1));
      return pack(fmt, sign, 0, random_man(fmt) | 1);
    end
    CL_LOW_NORMAL: return pack(fmt, sign, $urandom_range(1, 3), random_man(fmt));
    CL_HIGH_NORMAL:
    return pack(fmt, sign, exp_max(fmt) - $urandom_range(1, 3),
                ($urandom_range(0, 3) == 0) ? all_ones : random_man(fmt));
    CL_ONE: return pack(fmt, sign, bias - 1 + $urandom_range(0, 2), 0);
    CL_NEAR_ONE: return pack(fmt, sign, bias - 2 + $urandom_range(0, 4), random_man(fmt));
    CL_MODERATE: return pack(fmt, sign, bias - 40 + $urandom_range(0, 80), random_man(fmt));
    CL_ANY_NORMAL: return pack(fmt, sign, $urandom_range(1, exp_max(fmt) - 1), random64());
    CL_INF: return pack(fmt, sign, exp_max(fmt), 0);
    CL_QNAN: begin
      logic [63:0] quiet = 64'd1 << (mw - 1);
      return pack(fmt, sign, exp_max(fmt), ($urandom_range(0, 2) == 0) ? quiet : quiet | random64());
    end
    CL_SNAN: begin
      logic [63:0] payload = random64() & (all_ones >> 1);
      if (payload == 0) payload = 1;
      return pack(fmt, sign, exp_max(fmt), payload);
    end
    CL_INT_LIMIT: begin
      // Around 2^31, 2^32, 2^63 and 2^64, just below or at the power
      int powers[6] = '{30, 31, 32, 62, 63, 64};
      int exp = powers[$urandom_range(0, 5)];
      logic [63:0] man;
      unique case ($urandom_range(0, 3))
        0: man = 0;
        1: man = all_ones;
        2: man = all_ones - $urandom_range(0, 3);
        default: man = 64'($urandom_range(0, 7));
      endcase
      return pack(fmt, sign, exp + bias, man);
    end
    default: begin
      // Small values with a half, for the integer rounding ties
      int exp = $urandom_range(0, 4);
      logic [63:0] man = (64'($urandom_range(0, 31)) << (mw - 5)) | (64'd1 << (mw - exp - 1));
      return pack(fmt, sign, exp + bias - 1, man);
    end
  endcase
endfunction

function automatic fp_class_e random_class();
  int pick = $urandom_range(0, 99);
  if (pick < 5) return CL_ZERO;
  if (pick < 13) return CL_SUBNORMAL;
  if (pick < 19) return CL_LOW_NORMAL;
  if (pick < 25) return CL_HIGH_NORMAL;
  if (pick < 30) return CL_ONE;
  if (pick < 45) return CL_NEAR_ONE;
  if (pick < 65) return CL_MODERATE;
  if (pick < 75) return CL_ANY_NORMAL;
  if (pick < 79) return CL_INF;
  if (pick < 83) return CL_QNAN;
  if (pick < 87) return CL_SNAN;
  if (pick < 93) return CL_INT_LIMIT;
  return CL_HALVES;
endfunction

// Register word of a value: a single is boxed, and now and then badly boxed
function automatic xdata_t word_of(fp_fmt_e fmt, logic [63:0] value);
  if (fmt == FMT_D) return value;
  if ($urandom_range(0, 39) == 0) begin
    logic [31:0] high = $urandom;
    if (high == '1) high = 32'h7fff_ffff;
    return {high, value[31:0]};
  end
  return {32'hffff_ffff, value[31:0]};
endfunction

function automatic xdata_t random_fp(fp_fmt_e fmt);
  return word_of(fmt, class_value(fmt, random_class()));
endfunction

// Exponent of a register word's value, unbiased
function automatic int exp_of(fp_fmt_e fmt, xdata_t word);
  int field = (fmt == FMT_D) ? int'(word[62:52]) : int'(word[30:23]);
  return ((field == 0) ? 1 : field) - bias_of(fmt);
endfunction

function automatic xdata_t negate(fp_fmt_e fmt, xdata_t word);
  return (fmt == FMT_D) ? word ^ (64'd1 << 63) : word ^ (64'd1 << 31);
endfunction

// A second operand related to the first: equal, negated, one unit apart, or
// half a unit in the last place of it
function automatic xdata_t related_fp(fp_fmt_e fmt, xdata_t first);
  unique case ($urandom_range(0, 4))
    0: return first;
    1: return negate(fmt, first);
    2: return first + 1;
    3: return first - 1;
    default:
    return word_of(fmt, scaled(fmt, $urandom_range(0, 1), exp_of(fmt, first) - man_width(fmt) - 1,
                               random_man(fmt) & ((64'd1 << man_width(fmt)) - 1)));
  endcase
endfunction

// INTEGER OPERANDS
function automatic xdata_t random_integer(int precision);
  xdata_t value;
  int bits;
  unique case ($urandom_range(0, 7))
    0: value = 64'($urandom_range(0, 40));
    1: value = (64'd1 << 31) - 64'($urandom_range(0, 4)) + 64'($urandom_range(0, 4));
    2: value = (64'd1 << 32) - 64'($urandom_range(0, 4)) + 64'($urandom_range(0, 4));
    3: value = (64'd1 << 63) - 64'($urandom_range(0, 4)) + 64'($urandom_range(0, 4));
    4: value = 64'd0 - 64'($urandom_range(1, 4));
    5: begin
      // One bit past the precision of the result, for ties
      bits = precision + 1 + $urandom_range(1, 64 - precision - 1);
      value = (random64() >> (64 - bits)) >> (bits - precision - 1) << (bits - precision - 1);
    end
    6: value = random64() >> $urandom_range(0, 63);
    default: value = random64();
  endcase
  return ($urandom_range(0, 3) == 0) ? 64'd0 - value : value;
endfunction

// MODEL AND REPORTING
import "DPI-C" function void rn_fp_ref(
  input int uop,
  input int fmt,
  input int rm,
  input longint unsigned a,
  input longint unsigned b,
  input longint unsigned c,
  output longint unsigned result,
  output int flags
);
import "DPI-C" function int rn_fp_ref_selftest();

typedef struct {
  bit      valid;
  fp_op_t  op;
  xdata_t  a, b, c;
  xdata_t  data;
  fflags_t flags;
} expect_t;

function automatic void note(string key);
  seen[key] = seen.exists(key) ? seen[key] + 1 : 1;
endfunction

function automatic string op_text(fp_op_t op);
  return $sformatf("%s %s %s", op.uop.name(), (op.fmt == FMT_D) ? "D" : "S", op.rm.name());
endfunction

task automatic fail(string what);
  errors++;
  if (errors <= 20) $display("cycle %0d seed %0d: %s", cycle, seed, what);
endtask

// An unknown op or mode makes the model return flags that no unit can match
function automatic expect_t model(fp_op_t op, xdata_t a, xdata_t b, xdata_t c);
  expect_t result;
  longint unsigned data;
  int flags;
  rn_fp_ref(op.uop, op.fmt, op.rm, a, b, c, data, flags);
  result.valid = 1'b1;
  result.op = op;
  result.a = a;
  result.b = b;
  result.c = c;
  result.data = data;
  result.flags = fflags_t'(flags);
  if (flags < 0 || flags > 31) result.flags = 'x;
  return result;
endfunction

function automatic fp_op_t random_op(uop_e uops[$]);
  fp_op_t op;
  op.uop = uops[$urandom_range(0, uops.size() - 1)];
  op.fmt = fp_fmt_e'($urandom_range(0, 1));
  op.rm = fp_rm_e'($urandom_range(0, 4));
  return op;
endfunction

// Coverage of what the model says: each op in each format and mode, each
// flag, and ties that round away from zero
task automatic count(string unit, fp_op_t op, xdata_t a, xdata_t b, xdata_t c, fflags_t flags);
  note($sformatf("%s %s", unit, op_text(op)));
  for (int bit_index = 0; bit_index < 5; bit_index++)
  if (flags[bit_index]) note($sformatf("%s flag %0d", unit, bit_index));
  if (op.rm == RM_RMM) begin
    longint unsigned away, even;
    int away_flags, even_flags;
    rn_fp_ref(op.uop, op.fmt, RM_RMM, a, b, c, away, away_flags);
    rn_fp_ref(op.uop, op.fmt, RM_RNE, a, b, c, even, even_flags);
    if (away != even) note($sformatf("%s tie away", unit));
  end
endtask

// Every op of a unit drawn in both formats and all five modes
task automatic check_drawn(string unit, uop_e uops[$]);
  foreach (uops[i]) begin
    for (int fmt = 0; fmt < 2; fmt++) begin
      for (int rm = 0; rm < 5; rm++) begin
        automatic fp_rm_e mode = fp_rm_e'(rm);
        automatic string key = $sformatf("%s %s %s %s", unit, uops[i].name(), fmt ? "D" : "S", mode.name());
        if (!seen.exists(key)) fail({"never drawn: ", key});
      end
    end
  end
endtask

task automatic check_reached(string cases[$]);
  foreach (cases[i]) begin
    if (!seen.exists(cases[i])) fail({"case not reached: ", cases[i]});
    else $display("  %s: %0d", cases[i], seen[cases[i]]);
  end
endtask
