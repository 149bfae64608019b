#include <fenv.h>
#include <math.h>
#include <stdint.h>
#include <string.h>

/* The simulator compiles this file with its own options, so the file asks
   for exact rounding-mode semantics itself. Every operation also goes through
   volatile operands, so no compiler can fold it or move it across fesetround. */
#pragma GCC optimize("-frounding-math", "-fsignaling-nans", "-ffp-contract=off")

#ifdef __cplusplus
extern "C" {
#endif

/* UOP CODES */
enum {
  UOP_FMADD = 64,
  UOP_FMSUB = 65,
  UOP_FNMSUB = 66,
  UOP_FNMADD = 67,
  UOP_FADD = 68,
  UOP_FSUB = 69,
  UOP_FMUL = 70,
  UOP_FDIV = 71,
  UOP_FSQRT = 72,
  UOP_FSGNJ = 73,
  UOP_FSGNJN = 74,
  UOP_FSGNJX = 75,
  UOP_FMIN = 76,
  UOP_FMAX = 77,
  UOP_FEQ = 78,
  UOP_FLT = 79,
  UOP_FLE = 80,
  UOP_FCLASS = 81,
  UOP_FMV_X_F = 82,
  UOP_FMV_F_X = 83,
  UOP_FCVT_W_F = 84,
  UOP_FCVT_WU_F = 85,
  UOP_FCVT_L_F = 86,
  UOP_FCVT_LU_F = 87,
  UOP_FCVT_F_W = 88,
  UOP_FCVT_F_WU = 89,
  UOP_FCVT_F_L = 90,
  UOP_FCVT_F_LU = 91,
  UOP_FCVT_F_F = 92
};

enum { FMT_S = 0, FMT_D = 1 };
enum { RM_RNE = 0, RM_RTZ = 1, RM_RDN = 2, RM_RUP = 3, RM_RMM = 4 };

/* fflags bits */
enum { FLAG_NV = 16, FLAG_DZ = 8, FLAG_OF = 4, FLAG_UF = 2, FLAG_NX = 1 };

#define QNAN_S 0x7fc00000ull
#define QNAN_D 0x7ff8000000000000ull
#define BOX_S 0xffffffff00000000ull

typedef struct {
  uint64_t bits;
  int flags;
} fp_out_t;

/* FORMAT FIELDS */
static uint64_t sign_bit(int fmt) { return fmt == FMT_D ? 1ull << 63 : 1ull << 31; }
static int man_width(int fmt) { return fmt == FMT_D ? 52 : 23; }
static int exp_width(int fmt) { return fmt == FMT_D ? 11 : 8; }
static uint64_t man_mask(int fmt) { return (1ull << man_width(fmt)) - 1; }
static uint64_t exp_mask(int fmt) { return ((1ull << exp_width(fmt)) - 1) << man_width(fmt); }
static uint64_t canonical_nan(int fmt) { return fmt == FMT_D ? QNAN_D : QNAN_S; }

static int is_nan(int fmt, uint64_t v) {
  return (v & exp_mask(fmt)) == exp_mask(fmt) && (v & man_mask(fmt)) != 0;
}
static int is_snan(int fmt, uint64_t v) {
  return is_nan(fmt, v) && !(v & (1ull << (man_width(fmt) - 1)));
}
static int is_inf(int fmt, uint64_t v) {
  return (v & exp_mask(fmt)) == exp_mask(fmt) && (v & man_mask(fmt)) == 0;
}
static int is_zero(int fmt, uint64_t v) { return (v & ~sign_bit(fmt)) == 0; }
static int is_negative(int fmt, uint64_t v) { return (v & sign_bit(fmt)) != 0; }

/* A single that is not properly boxed reads as the canonical NaN */
static uint64_t operand(int fmt, uint64_t word) {
  if (fmt == FMT_D) return word;
  return (word >> 32) == 0xffffffffull ? (word & 0xffffffffull) : QNAN_S;
}

static uint64_t dest_word(int fmt, uint64_t v) { return fmt == FMT_D ? v : (BOX_S | (v & 0xffffffffull)); }
static uint64_t sext32(uint64_t v) { return (uint64_t)(int64_t)(int32_t)(uint32_t)v; }

static float float_of(uint64_t v) {
  uint32_t w = (uint32_t)v;
  float f;
  memcpy(&f, &w, 4);
  return f;
}
static uint64_t bits_of_float(float f) {
  uint32_t w;
  memcpy(&w, &f, 4);
  return w;
}
static double double_of(uint64_t v) {
  double d;
  memcpy(&d, &v, 8);
  return d;
}
static uint64_t bits_of_double(double d) {
  uint64_t w;
  memcpy(&w, &d, 8);
  return w;
}

/* value of a finite operand as a double, exact for both formats */
static double value_of(int fmt, uint64_t v) { return fmt == FMT_D ? double_of(v) : (double)float_of(v); }

static int host_flags(void) {
  int raised = fetestexcept(FE_ALL_EXCEPT);
  return ((raised & FE_INVALID) ? FLAG_NV : 0) | ((raised & FE_DIVBYZERO) ? FLAG_DZ : 0) |
         ((raised & FE_OVERFLOW) ? FLAG_OF : 0) | ((raised & FE_UNDERFLOW) ? FLAG_UF : 0) |
         ((raised & FE_INEXACT) ? FLAG_NX : 0);
}

static const int host_mode[4] = {FE_TONEAREST, FE_TOWARDZERO, FE_DOWNWARD, FE_UPWARD};

/* OP GROUPS */
static int is_fma(int uop) { return uop >= UOP_FMADD && uop <= UOP_FNMADD; }
static int is_int_to_fp(int uop) { return uop >= UOP_FCVT_F_W && uop <= UOP_FCVT_F_LU; }
static int is_fp_to_int(int uop) { return uop >= UOP_FCVT_W_F && uop <= UOP_FCVT_LU_F; }
static int is_rounded(int uop) {
  return (uop >= UOP_FMADD && uop <= UOP_FSQRT) || is_int_to_fp(uop) || uop == UOP_FCVT_F_F;
}

/* Source format of an op: FCVT_F_F reads the other format */
static int source_fmt(int uop, int fmt) { return uop == UOP_FCVT_F_F ? !fmt : fmt; }

/* Sign changes of the fused forms, applied to the operand bits */
static void fma_signs(int uop, int fmt, uint64_t *a, uint64_t *c) {
  if (uop == UOP_FNMSUB || uop == UOP_FNMADD) *a ^= sign_bit(fmt);
  if (uop == UOP_FMSUB || uop == UOP_FNMADD) *c ^= sign_bit(fmt);
}

static uint64_t int_source(int uop, uint64_t a, int *negative) {
  int64_t value;
  *negative = 0;
  switch (uop) {
    case UOP_FCVT_F_W:
      value = (int32_t)(uint32_t)a;
      break;
    case UOP_FCVT_F_WU:
      return a & 0xffffffffull;
    case UOP_FCVT_F_L:
      value = (int64_t)a;
      break;
    default:
      return a;
  }
  *negative = value < 0;
  return value < 0 ? (uint64_t)0 - (uint64_t)value : (uint64_t)value;
}

/* ROUNDED OPS ON THE HOST */
/* Operands are unboxed values, NaN inputs already handled. */
static fp_out_t host_single(int uop, int mode, uint64_t a, uint64_t b, uint64_t c) {
  volatile float x = float_of(a), y = float_of(b), z = float_of(c);
  volatile double wide = double_of(a);
  volatile int32_t i32 = (int32_t)(uint32_t)a;
  volatile uint32_t u32 = (uint32_t)a;
  volatile int64_t i64 = (int64_t)a;
  volatile uint64_t u64 = a;
  volatile float r = 0.0f;
  fp_out_t out;

  fesetround(mode);
  feclearexcept(FE_ALL_EXCEPT);
  switch (uop) {
    case UOP_FADD: r = x + y; break;
    case UOP_FSUB: r = x - y; break;
    case UOP_FMUL: r = x * y; break;
    case UOP_FDIV: r = x / y; break;
    case UOP_FSQRT: r = sqrtf(x); break;
    case UOP_FCVT_F_F: r = (float)wide; break;
    case UOP_FCVT_F_W: r = (float)i32; break;
    case UOP_FCVT_F_WU: r = (float)u32; break;
    case UOP_FCVT_F_L: r = (float)i64; break;
    case UOP_FCVT_F_LU: r = (float)u64; break;
    default: r = fmaf(x, y, z); break;
  }
  out.flags = host_flags();
  fesetround(FE_TONEAREST);
  out.bits = bits_of_float(r);
  return out;
}

static fp_out_t host_double(int uop, int mode, uint64_t a, uint64_t b, uint64_t c) {
  volatile double x = double_of(a), y = double_of(b), z = double_of(c);
  volatile float narrow = float_of(a);
  volatile int32_t i32 = (int32_t)(uint32_t)a;
  volatile uint32_t u32 = (uint32_t)a;
  volatile int64_t i64 = (int64_t)a;
  volatile uint64_t u64 = a;
  volatile double r = 0.0;
  fp_out_t out;

  fesetround(mode);
  feclearexcept(FE_ALL_EXCEPT);
  switch (uop) {
    case UOP_FADD: r = x + y; break;
    case UOP_FSUB: r = x - y; break;
    case UOP_FMUL: r = x * y; break;
    case UOP_FDIV: r = x / y; break;
    case UOP_FSQRT: r = sqrt(x); break;
    case UOP_FCVT_F_F: r = (double)narrow; break;
    case UOP_FCVT_F_W: r = (double)i32; break;
    case UOP_FCVT_F_WU: r = (double)u32; break;
    case UOP_FCVT_F_L: r = (double)i64; break;
    case UOP_FCVT_F_LU: r = (double)u64; break;
    default: r = fma(x, y, z); break;
  }
  out.flags = host_flags();
  fesetround(FE_TONEAREST);
  out.bits = bits_of_double(r);
  return out;
}

/* EXACT TIE CHECK */
/* A value mag * 2^exp with its sign. Every term of a tie check is an operand,
   a product of two operands or the candidate midpoint, so 128 bits hold it. */
typedef struct {
  int negative;
  unsigned __int128 mag;
  int exp;
} term_t;

/* Terms are summed in two's complement, scaled by 2^BIG_BASE so that the
   smallest product (a midpoint squared, 2^-2150) lands on an integer. */
#define BIG_WORDS 72
#define BIG_BASE 2304

static term_t term_of(int fmt, uint64_t v) {
  term_t t;
  uint64_t field = (v & exp_mask(fmt)) >> man_width(fmt);
  int bias = fmt == FMT_D ? 1023 : 127;
  t.negative = is_negative(fmt, v);
  t.mag = v & man_mask(fmt);
  if (field) t.mag |= (unsigned __int128)1 << man_width(fmt);
  t.exp = (field ? (int)field : 1) - bias - man_width(fmt);
  return t;
}

static term_t term_product(term_t x, term_t y) {
  term_t t;
  t.negative = x.negative ^ y.negative;
  t.mag = x.mag * y.mag;
  t.exp = x.exp + y.exp;
  return t;
}

static term_t term_negate(term_t x) {
  x.negative = !x.negative;
  return x;
}

/* Midpoint between a truncated result and its neighbour away from zero */
static term_t midpoint_of(int fmt, uint64_t truncated) {
  term_t t = term_of(fmt, truncated);
  t.mag = 2 * t.mag + 1;
  t.exp -= 1;
  return t;
}

static void big_accumulate(uint64_t *big, term_t t) {
  int shift, word, bit, i;
  uint64_t lo, hi, part[3];
  if (t.mag == 0) return;
  shift = t.exp + BIG_BASE;
  word = shift / 64;
  bit = shift % 64;
  lo = (uint64_t)t.mag;
  hi = (uint64_t)(t.mag >> 64);
  part[0] = lo << bit;
  part[1] = (hi << bit) | (bit ? lo >> (64 - bit) : 0);
  part[2] = bit ? hi >> (64 - bit) : 0;

  if (!t.negative) {
    unsigned carry = 0;
    for (i = word; i < BIG_WORDS; i++) {
      uint64_t add = i - word < 3 ? part[i - word] : 0;
      uint64_t sum = big[i] + add;
      unsigned next = sum < add;
      sum += carry;
      next |= carry && sum == 0;
      big[i] = sum;
      carry = next;
      if (i - word >= 2 && !carry) break;
    }
  } else {
    unsigned borrow = 0;
    for (i = word; i < BIG_WORDS; i++) {
      uint64_t sub = i - word < 3 ? part[i - word] : 0;
      uint64_t old = big[i];
      uint64_t diff = old - sub;
      unsigned next = old < sub;
      next |= borrow && diff == 0;
      diff -= borrow;
      big[i] = diff;
      borrow = next;
      if (i - word >= 2 && !borrow) break;
    }
  }
}

static int terms_cancel(const term_t *terms, int count) {
  uint64_t big[BIG_WORDS];
  int i;
  memset(big, 0, sizeof big);
  for (i = 0; i < count; i++) big_accumulate(big, terms[i]);
  for (i = 0; i < BIG_WORDS; i++)
    if (big[i]) return 0;
  return 1;
}

/* Whether the exact result equals the midpoint above the truncated result.
   Operands are finite here, because an infinite or NaN operand gives an
   exact result. */
static int exact_tie(int uop, int fmt, uint64_t a, uint64_t b, uint64_t c, uint64_t truncated) {
  int src = source_fmt(uop, fmt);
  term_t terms[3];
  term_t mid = midpoint_of(fmt, truncated);
  int count = 0;

  if (is_int_to_fp(uop)) {
    int negative;
    terms[0].mag = int_source(uop, a, &negative);
    terms[0].negative = negative;
    terms[0].exp = 0;
    terms[1] = term_negate(mid);
    return terms_cancel(terms, 2);
  }

  switch (uop) {
    case UOP_FADD:
    case UOP_FSUB:
      terms[0] = term_of(fmt, a);
      terms[1] = term_of(fmt, b);
      if (uop == UOP_FSUB) terms[1] = term_negate(terms[1]);
      terms[2] = term_negate(mid);
      count = 3;
      break;
    case UOP_FMUL:
      terms[0] = term_product(term_of(fmt, a), term_of(fmt, b));
      terms[1] = term_negate(mid);
      count = 2;
      break;
    case UOP_FDIV:
      terms[0] = term_of(fmt, a);
      terms[1] = term_negate(term_product(mid, term_of(fmt, b)));
      count = 2;
      break;
    case UOP_FSQRT:
      terms[0] = term_of(fmt, a);
      terms[1] = term_negate(term_product(mid, mid));
      count = 2;
      break;
    case UOP_FCVT_F_F:
      terms[0] = term_of(src, a);
      terms[1] = term_negate(mid);
      count = 2;
      break;
    default:
      fma_signs(uop, fmt, &a, &c);
      terms[0] = term_product(term_of(fmt, a), term_of(fmt, b));
      terms[1] = term_of(fmt, c);
      terms[2] = term_negate(mid);
      count = 3;
      break;
  }
  return terms_cancel(terms, count);
}

/* ROUNDED OPS */
static fp_out_t host_op(int uop, int fmt, int mode, uint64_t a, uint64_t b, uint64_t c) {
  if (is_fma(uop)) fma_signs(uop, fmt, &a, &c);
  return fmt == FMT_D ? host_double(uop, mode, a, b, c) : host_single(uop, mode, a, b, c);
}

/* Round to nearest, ties away from zero. It differs from ties to even only
   where the exact result is a tie that ties to even takes toward zero, and
   its flags equal those of ties to even in every case: both overflow from
   the same midpoint, and before 2^emin the tie goes up in both, so
   tininess after rounding agrees. */
static fp_out_t nearest_max_magnitude(int uop, int fmt, uint64_t a, uint64_t b, uint64_t c) {
  fp_out_t even = host_op(uop, fmt, FE_TONEAREST, a, b, c);
  fp_out_t truncated;
  if (!(even.flags & FLAG_NX)) return even;
  truncated = host_op(uop, fmt, FE_TOWARDZERO, a, b, c);
  if (truncated.bits != even.bits) return even;
  if (exact_tie(uop, fmt, a, b, c, truncated.bits)) even.bits = truncated.bits + 1;
  return even;
}

static fp_out_t rounded_op(int uop, int fmt, int rm, uint64_t a, uint64_t b, uint64_t c) {
  int src = source_fmt(uop, fmt);
  fp_out_t out;
  int nan_in = 0, snan_in = 0;

  /* NaN inputs */
  if (!is_int_to_fp(uop)) {
    int sources = is_fma(uop) ? 3 : (uop == UOP_FSQRT || uop == UOP_FCVT_F_F) ? 1 : 2;
    uint64_t in[3];
    int i;
    in[0] = a;
    in[1] = b;
    in[2] = c;
    for (i = 0; i < sources; i++) {
      nan_in |= is_nan(src, in[i]);
      snan_in |= is_snan(src, in[i]);
    }
  }

  /* Infinity times zero is invalid even with a quiet NaN addend */
  if (is_fma(uop) && ((is_inf(fmt, a) && is_zero(fmt, b)) || (is_zero(fmt, a) && is_inf(fmt, b)))) {
    out.bits = canonical_nan(fmt);
    out.flags = FLAG_NV;
    return out;
  }
  if (nan_in) {
    out.bits = canonical_nan(fmt);
    out.flags = snan_in ? FLAG_NV : 0;
    return out;
  }

  out = rm == RM_RMM ? nearest_max_magnitude(uop, fmt, a, b, c) : host_op(uop, fmt, host_mode[rm], a, b, c);
  if (is_nan(fmt, out.bits)) out.bits = canonical_nan(fmt);
  return out;
}

/* CONVERSION TO INTEGER */
static fp_out_t to_integer(int uop, int fmt, int rm, uint64_t a) {
  fp_out_t out;
  volatile double x, r;
  double low, high;
  int is_unsigned = uop == UOP_FCVT_WU_F || uop == UOP_FCVT_LU_F;
  int is_word = uop == UOP_FCVT_W_F || uop == UOP_FCVT_WU_F;
  uint64_t max_word, min_word;

  if (is_word) {
    low = is_unsigned ? 0.0 : -2147483648.0;
    high = is_unsigned ? 4294967296.0 : 2147483648.0;
    max_word = is_unsigned ? 0xffffffffull : 0x7fffffffull;
    min_word = is_unsigned ? 0 : 0x80000000ull;
  } else {
    low = is_unsigned ? 0.0 : -9223372036854775808.0;
    high = is_unsigned ? 18446744073709551616.0 : 9223372036854775808.0;
    max_word = is_unsigned ? ~0ull : 0x7fffffffffffffffull;
    min_word = is_unsigned ? 0 : 0x8000000000000000ull;
  }

  out.flags = 0;
  if (is_nan(fmt, a)) {
    out.bits = max_word;
    out.flags = FLAG_NV;
  } else {
    x = value_of(fmt, a);
    if (rm == RM_RMM) {
      r = round(x);
    } else {
      fesetround(host_mode[rm]);
      r = nearbyint(x);
      fesetround(FE_TONEAREST);
    }
    if (r < low) {
      out.bits = min_word;
      out.flags = FLAG_NV;
    } else if (r >= high) {
      out.bits = max_word;
      out.flags = FLAG_NV;
    } else {
      if (is_unsigned)
        out.bits = (uint64_t)r;
      else
        out.bits = (uint64_t)(int64_t)r;
      if (r != x) out.flags = FLAG_NX;
    }
  }
  if (is_word) out.bits = sext32(out.bits);
  return out;
}

/* NON-ARITHMETIC OPS */
static int less_than(int fmt, uint64_t a, uint64_t b) { return value_of(fmt, a) < value_of(fmt, b); }

static fp_out_t min_max(int uop, int fmt, uint64_t a, uint64_t b) {
  fp_out_t out;
  int a_nan = is_nan(fmt, a), b_nan = is_nan(fmt, b);
  out.flags = (is_snan(fmt, a) || is_snan(fmt, b)) ? FLAG_NV : 0;
  if (a_nan && b_nan)
    out.bits = canonical_nan(fmt);
  else if (a_nan)
    out.bits = b;
  else if (b_nan)
    out.bits = a;
  else if (is_zero(fmt, a) && is_zero(fmt, b))
    out.bits = (uop == UOP_FMIN) == (is_negative(fmt, a) != 0) ? a : b;
  else
    out.bits = (uop == UOP_FMIN) == (less_than(fmt, a, b) != 0) ? a : b;
  out.bits = dest_word(fmt, out.bits);
  return out;
}

static fp_out_t compare(int uop, int fmt, uint64_t a, uint64_t b) {
  fp_out_t out;
  double x, y;
  out.flags = 0;
  out.bits = 0;
  if (is_nan(fmt, a) || is_nan(fmt, b)) {
    if (uop != UOP_FEQ || is_snan(fmt, a) || is_snan(fmt, b)) out.flags = FLAG_NV;
    return out;
  }
  x = value_of(fmt, a);
  y = value_of(fmt, b);
  if (uop == UOP_FEQ) out.bits = x == y;
  if (uop == UOP_FLT) out.bits = x < y;
  if (uop == UOP_FLE) out.bits = x <= y;
  return out;
}

static uint64_t classify(int fmt, uint64_t v) {
  int negative = is_negative(fmt, v);
  uint64_t field = v & exp_mask(fmt);
  if (is_nan(fmt, v)) return is_snan(fmt, v) ? 1u << 8 : 1u << 9;
  if (is_inf(fmt, v)) return negative ? 1u << 0 : 1u << 7;
  if (is_zero(fmt, v)) return negative ? 1u << 3 : 1u << 4;
  if (field == 0) return negative ? 1u << 2 : 1u << 5;
  return negative ? 1u << 1 : 1u << 6;
}

static uint64_t sign_inject(int uop, int fmt, uint64_t a, uint64_t b) {
  uint64_t sign = sign_bit(fmt);
  uint64_t chosen = b & sign;
  if (uop == UOP_FSGNJN) chosen = ~b & sign;
  if (uop == UOP_FSGNJX) chosen = (a ^ b) & sign;
  return dest_word(fmt, (a & ~sign) | chosen);
}

/* ENTRY POINT */
void rn_fp_ref(int uop, int fmt, int rm, unsigned long long a, unsigned long long b, unsigned long long c,
               unsigned long long *result, int *flags) {
  fenv_t saved;
  fp_out_t out;
  int src = source_fmt(uop, fmt & 1);
  uint64_t x, y, z;

  fmt &= 1;
  x = is_int_to_fp(uop) || uop == UOP_FMV_F_X || uop == UOP_FMV_X_F ? a : operand(src, a);
  y = operand(fmt, b);
  z = operand(fmt, c);

  /* Start from the default environment (all traps masked, no flush to zero)
     whatever mode the simulator runs in, and give that mode back. */
  fegetenv(&saved);
  fesetenv(FE_DFL_ENV);

  /* An unknown op or mode gives flags that no op can raise, so any check fails */
  out.flags = 0;
  if (rm < RM_RNE || rm > RM_RMM) {
    out.bits = 0;
    out.flags = -1;
  } else if (is_rounded(uop)) {
    out = rounded_op(uop, fmt, rm, x, y, z);
    out.bits = dest_word(fmt, out.bits);
  } else if (is_fp_to_int(uop)) {
    out = to_integer(uop, fmt, rm, x);
  } else {
    switch (uop) {
      case UOP_FSGNJ:
      case UOP_FSGNJN:
      case UOP_FSGNJX:
        out.bits = sign_inject(uop, fmt, x, y);
        break;
      case UOP_FMIN:
      case UOP_FMAX:
        out = min_max(uop, fmt, x, y);
        break;
      case UOP_FEQ:
      case UOP_FLT:
      case UOP_FLE:
        out = compare(uop, fmt, x, y);
        break;
      case UOP_FCLASS:
        out.bits = classify(fmt, x);
        break;
      case UOP_FMV_X_F:
        out.bits = fmt == FMT_D ? a : sext32(a);
        break;
      case UOP_FMV_F_X:
        out.bits = dest_word(fmt, a);
        break;
      default:
        out.bits = 0;
        out.flags = -1;
        break;
    }
  }

  fesetenv(&saved);
  *result = out.bits;
  *flags = out.flags;
}

#ifdef __cplusplus
}
#endif
