#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

void rn_fp_ref(int uop, int fmt, int rm, unsigned long long a, unsigned long long b, unsigned long long c,
               unsigned long long *result, int *flags);

enum {
  FMADD = 64, FMSUB, FNMSUB, FNMADD, FADD, FSUB, FMUL, FDIV, FSQRT, FSGNJ, FSGNJN, FSGNJX, FMIN, FMAX,
  FEQ, FLT, FLE, FCLASS, FMV_X_F, FMV_F_X, FCVT_W_F, FCVT_WU_F, FCVT_L_F, FCVT_LU_F, FCVT_F_W, FCVT_F_WU,
  FCVT_F_L, FCVT_F_LU, FCVT_F_F
};
enum { S = 0, D = 1 };
enum { RNE = 0, RTZ = 1, RDN = 2, RUP = 3, RMM = 4 };
#define RANDOM_CASES 4000

enum { NV = 16, DZ = 8, OF = 4, UF = 2, NX = 1 };

typedef struct {
  int uop, fmt, rm;
  uint64_t a, b, c;
  uint64_t result;
  int flags;
} known_t;

#define BS(x) (0xffffffff00000000ull | (x))
#define QS BS(0x7fc00000ull)
#define QD 0x7ff8000000000000ull

/* KNOWN RESULTS */
static const known_t known[] = {
  /* boxing */
  {FADD, S, RNE, 0x000000003f800000ull, BS(0x3f800000), 0, QS, 0},
  {FADD, S, RNE, BS(0x3f800000), BS(0x3f800000), 0, BS(0x40000000), 0},
  {FSGNJ, S, RNE, 0x000000003f800000ull, BS(0xbf800000), 0, BS(0xffc00000), 0},
  {FSGNJN, D, RNE, 0x3ff0000000000000ull, 0x3ff0000000000000ull, 0, 0xbff0000000000000ull, 0},
  {FSGNJX, S, RNE, BS(0x7f800001), BS(0xc0000000), 0, BS(0xff800001), 0},
  {FMV_X_F, S, RNE, 0x1234567889abcdefull, 0, 0, 0xffffffff89abcdefull, 0},
  {FMV_X_F, S, RNE, BS(0x7fc00001), 0, 0, 0x000000007fc00001ull, 0},
  {FMV_X_F, D, RNE, 0x7ff0000000000001ull, 0, 0, 0x7ff0000000000001ull, 0},
  {FMV_F_X, S, RNE, 0x123456783f800000ull, 0, 0, BS(0x3f800000), 0},
  {FCLASS, S, RNE, 0x000000003f800000ull, 0, 0, 0x200, 0},
  {FCLASS, S, RNE, BS(0x80000000), 0, 0, 0x008, 0},
  {FCLASS, S, RNE, BS(0x7f800001), 0, 0, 0x100, 0},
  {FCLASS, D, RNE, 0x0000000000000001ull, 0, 0, 0x020, 0},
  {FCLASS, D, RNE, 0xfff0000000000000ull, 0, 0, 0x001, 0},
  {FCLASS, D, RNE, 0x800fffffffffffffull, 0, 0, 0x004, 0},
  {FCVT_F_F, D, RNE, 0x000000003f800000ull, 0, 0, QD, 0},
  {FCVT_F_F, D, RNE, BS(0x3f800000), 0, 0, 0x3ff0000000000000ull, 0},

  /* canonical NaN */
  {FADD, D, RNE, 0x7ff0000000000001ull, 0x3ff0000000000000ull, 0, QD, NV},
  {FMUL, D, RNE, 0xfff8000000000123ull, 0x4000000000000000ull, 0, QD, 0},
  {FSUB, D, RNE, 0x7ff0000000000000ull, 0x7ff0000000000000ull, 0, QD, NV},
  {FSQRT, S, RNE, BS(0xbf800000), 0, 0, QS, NV},
  {FSQRT, D, RNE, 0x8000000000000000ull, 0, 0, 0x8000000000000000ull, 0},
  {FDIV, S, RNE, BS(0x00000000), BS(0x00000000), 0, QS, NV},
  {FDIV, D, RNE, 0x3ff0000000000000ull, 0x8000000000000000ull, 0, 0xfff0000000000000ull, DZ},
  {FMADD, D, RNE, 0x7ff0000000000000ull, 0, QD, QD, NV},
  {FMADD, S, RNE, BS(0x00000000), BS(0xff800000), BS(0x7fc00000), QS, NV},
  {FMADD, D, RNE, 0x3ff0000000000000ull, 0x3ff0000000000000ull, 0x7ff0000000000001ull, QD, NV},
  {FNMADD, D, RNE, 0x7ff0000000000000ull, 0x3ff0000000000000ull, 0x7ff0000000000000ull, 0xfff0000000000000ull, 0},
  {FMSUB, D, RNE, 0x7ff0000000000000ull, 0x3ff0000000000000ull, 0x7ff0000000000000ull, QD, NV},
  {FCVT_F_F, D, RNE, BS(0x7f800001), 0, 0, QD, NV},
  {FCVT_F_F, S, RNE, 0x7ff0000000000001ull, 0, 0, QS, NV},
  {FCVT_F_F, S, RNE, 0x7ff8000000000000ull, 0, 0, QS, 0},

  /* fused sign forms */
  {FMSUB, D, RNE, 0x4000000000000000ull, 0x4008000000000000ull, 0x3ff0000000000000ull, 0x4014000000000000ull, 0},
  {FNMSUB, D, RNE, 0x4000000000000000ull, 0x4008000000000000ull, 0x3ff0000000000000ull, 0xc014000000000000ull, 0},
  {FNMADD, D, RNE, 0x4000000000000000ull, 0x4008000000000000ull, 0x3ff0000000000000ull, 0xc01c000000000000ull, 0},
  {FNMADD, S, RNE, BS(0x00000000), BS(0x3f800000), BS(0x00000000), BS(0x80000000), 0},
  {FMADD, S, RDN, BS(0x3f800000), BS(0x3f800000), BS(0xbf800000), BS(0x80000000), 0},
  {FMADD, S, RNE, BS(0x3f800000), BS(0x3f800000), BS(0xbf800000), BS(0x00000000), 0},

  /* FMIN, FMAX */
  {FMIN, S, RNE, BS(0x00000000), BS(0x80000000), 0, BS(0x80000000), 0},
  {FMAX, S, RNE, BS(0x00000000), BS(0x80000000), 0, BS(0x00000000), 0},
  {FMIN, D, RNE, 0x0000000000000000ull, 0x8000000000000000ull, 0, 0x8000000000000000ull, 0},
  {FMAX, D, RNE, 0x8000000000000000ull, 0x0000000000000000ull, 0, 0x0000000000000000ull, 0},
  {FMIN, D, RNE, QD, 0x3ff0000000000000ull, 0, 0x3ff0000000000000ull, 0},
  {FMAX, D, RNE, 0x7ff4000000000000ull, 0xc008000000000000ull, 0, 0xc008000000000000ull, NV},
  {FMIN, S, RNE, BS(0x7fc00001), BS(0xff800001), 0, QS, NV},
  {FMIN, S, RNE, 0x0000000040000000ull, BS(0x40a00000), 0, BS(0x40a00000), 0},
  {FMAX, D, RNE, 0xbff0000000000000ull, 0xc000000000000000ull, 0, 0xbff0000000000000ull, 0},

  /* compares */
  {FEQ, D, RNE, QD, 0x3ff0000000000000ull, 0, 0, 0},
  {FEQ, D, RNE, 0x7ff0000000000001ull, 0x3ff0000000000000ull, 0, 0, NV},
  {FLT, D, RNE, QD, 0x3ff0000000000000ull, 0, 0, NV},
  {FLE, S, RNE, BS(0x80000000), BS(0x00000000), 0, 1, 0},
  {FEQ, S, RNE, BS(0x00000000), BS(0x80000000), 0, 1, 0},
  {FLT, D, RNE, 0x8000000000000000ull, 0x0000000000000000ull, 0, 0, 0},
  {FEQ, S, RNE, 0x000000003f800000ull, 0x000000003f800000ull, 0, 0, 0},
  {FLE, S, RNE, 0x000000003f800000ull, BS(0x3f800000), 0, 0, NV},

  /* conversions to integer saturate */
  {FCVT_W_F, D, RTZ, 0x41e65a0bc0000000ull, 0, 0, 0x000000007fffffffull, NV},
  {FCVT_W_F, D, RTZ, 0xc1e65a0bc0000000ull, 0, 0, 0xffffffff80000000ull, NV},
  {FCVT_W_F, S, RNE, QS, 0, 0, 0x000000007fffffffull, NV},
  {FCVT_W_F, S, RNE, BS(0xff800000), 0, 0, 0xffffffff80000000ull, NV},
  {FCVT_WU_F, D, RNE, QD, 0, 0, 0xffffffffffffffffull, NV},
  {FCVT_WU_F, D, RNE, 0xbff0000000000000ull, 0, 0, 0, NV},
  {FCVT_WU_F, D, RTZ, 0xbfe0000000000000ull, 0, 0, 0, NX},
  {FCVT_WU_F, D, RNE, 0xbfe0000000000000ull, 0, 0, 0, NX},
  {FCVT_WU_F, D, RMM, 0xbfe0000000000000ull, 0, 0, 0, NV},
  {FCVT_WU_F, D, RDN, 0xbfe0000000000000ull, 0, 0, 0, NV},
  {FCVT_WU_F, S, RNE, BS(0x4f32d05e), 0, 0, 0xffffffffb2d05e00ull, 0},
  {FCVT_L_F, D, RNE, 0x43e0000000000000ull, 0, 0, 0x7fffffffffffffffull, NV},
  {FCVT_L_F, D, RNE, 0xc3e0000000000000ull, 0, 0, 0x8000000000000000ull, 0},
  {FCVT_LU_F, D, RNE, 0x43f0000000000000ull, 0, 0, 0xffffffffffffffffull, NV},
  {FCVT_LU_F, D, RNE, 0x43efffffffffffffull, 0, 0, 0xfffffffffffff800ull, 0},
  {FCVT_LU_F, S, RNE, BS(0xff800000), 0, 0, 0, NV},
  {FCVT_W_F, D, RNE, 0x41dfffffffe00000ull, 0, 0, 0x000000007fffffffull, NV},
  {FCVT_W_F, D, RTZ, 0x41dfffffffe00000ull, 0, 0, 0x000000007fffffffull, NX},
  {FCVT_W_F, D, RMM, 0x4004000000000000ull, 0, 0, 3, NX},
  {FCVT_W_F, D, RNE, 0x4004000000000000ull, 0, 0, 2, NX},
  {FCVT_L_F, S, RUP, BS(0xbfc00000), 0, 0, 0xffffffffffffffffull, NX},

  /* conversions from integer */
  {FCVT_F_W, D, RNE, 0x00000000ffffffffull, 0, 0, 0xbff0000000000000ull, 0},
  {FCVT_F_WU, D, RNE, 0xffffffffffffffffull, 0, 0, 0x41efffffffe00000ull, 0},
  {FCVT_F_LU, D, RNE, 0xffffffffffffffffull, 0, 0, 0x43f0000000000000ull, NX},
  {FCVT_F_LU, D, RTZ, 0xffffffffffffffffull, 0, 0, 0x43efffffffffffffull, NX},
  {FCVT_F_L, S, RNE, 0x0000000001000001ull, 0, 0, BS(0x4b800000), NX},

  /* ties away from zero */
  {FADD, S, RNE, BS(0x3f800000), BS(0x33800000), 0, BS(0x3f800000), NX},
  {FADD, S, RMM, BS(0x3f800000), BS(0x33800000), 0, BS(0x3f800001), NX},
  {FADD, S, RMM, BS(0xbf800000), BS(0xb3800000), 0, BS(0xbf800001), NX},
  {FADD, D, RMM, 0x3ff0000000000000ull, 0x3ca0000000000000ull, 0, 0x3ff0000000000001ull, NX},
  {FADD, D, RMM, 0x3ff0000000000001ull, 0x3ca0000000000000ull, 0, 0x3ff0000000000002ull, NX},
  {FCVT_F_L, S, RMM, 0x0000000001000001ull, 0, 0, BS(0x4b800001), NX},
  {FCVT_F_L, D, RMM, 0x0020000000000001ull, 0, 0, 0x4340000000000001ull, NX},
  {FCVT_F_L, D, RNE, 0x0020000000000001ull, 0, 0, 0x4340000000000000ull, NX},
  {FMUL, S, RNE, BS(0x3f800003), BS(0x3fc00000), 0, BS(0x3fc00004), NX},
  {FMUL, S, RMM, BS(0x3f800003), BS(0x3fc00000), 0, BS(0x3fc00005), NX},
  {FDIV, S, RNE, BS(0x00000005), BS(0x40000000), 0, BS(0x00000002), UF | NX},
  {FDIV, S, RMM, BS(0x00000005), BS(0x40000000), 0, BS(0x00000003), UF | NX},
  {FMADD, D, RMM, 0x0000000000000005ull, 0x3fe0000000000000ull, 0, 0x0000000000000003ull, UF | NX},
  {FMADD, D, RNE, 0x0000000000000005ull, 0x3fe0000000000000ull, 0, 0x0000000000000002ull, UF | NX},
  {FCVT_F_F, S, RMM, 0x3ff0000010000000ull, 0, 0, BS(0x3f800001), NX},
  {FCVT_F_F, S, RNE, 0x3ff0000010000000ull, 0, 0, BS(0x3f800000), NX},
  {FMUL, D, RMM, 0x0000000000000001ull, 0x3fe0000000000000ull, 0, 0x0000000000000001ull, UF | NX},
  {FMUL, D, RNE, 0x0000000000000001ull, 0x3fe0000000000000ull, 0, 0x0000000000000000ull, UF | NX},

  /* tininess after rounding: these results round up to the smallest normal */
  {FMADD, D, RNE, 0x9e50000000000000ull, 0x1e50000000000000ull, 0x0010000000000000ull, 0x0010000000000000ull, NX},
  {FMADD, D, RMM, 0x9e50000000000000ull, 0x1e50000000000000ull, 0x0010000000000000ull, 0x0010000000000000ull, NX},
  {FMADD, D, RUP, 0x9e50000000000000ull, 0x1e50000000000000ull, 0x0010000000000000ull, 0x0010000000000000ull, NX},
  {FMADD, D, RTZ, 0x9e50000000000000ull, 0x1e50000000000000ull, 0x0010000000000000ull, 0x000fffffffffffffull, UF | NX},
  {FMADD, D, RDN, 0x9e50000000000000ull, 0x1e50000000000000ull, 0x0010000000000000ull, 0x000fffffffffffffull, UF | NX},
  {FMUL, S, RNE, BS(0x21fffffe), BS(0x1e000001), 0, BS(0x00800000), NX},
  {FMUL, S, RTZ, BS(0x21fffffe), BS(0x1e000001), 0, BS(0x007fffff), UF | NX},
  {FMUL, D, RNE, 0x20bffffffffffffeull, 0x1f40000000000001ull, 0, 0x0010000000000000ull, NX},
  {FMUL, D, RMM, 0x20bffffffffffffeull, 0x1f40000000000001ull, 0, 0x0010000000000000ull, NX},
  {FMUL, D, RTZ, 0x20bffffffffffffeull, 0x1f40000000000001ull, 0, 0x000fffffffffffffull, UF | NX},
  {FMADD, S, RNE, BS(0x99800000), BS(0x19800000), BS(0x00800000), BS(0x00800000), NX},
  {FMADD, S, RTZ, BS(0x99800000), BS(0x19800000), BS(0x00800000), BS(0x007fffff), UF | NX},
  /* an exact subnormal result raises no underflow */
  {FMUL, D, RNE, 0x0000000000000002ull, 0x3fe0000000000000ull, 0, 0x0000000000000001ull, 0},

  /* overflow */
  {FMUL, D, RNE, 0x7fefffffffffffffull, 0x4000000000000000ull, 0, 0x7ff0000000000000ull, OF | NX},
  {FMUL, D, RTZ, 0x7fefffffffffffffull, 0x4000000000000000ull, 0, 0x7fefffffffffffffull, OF | NX},
  {FMUL, D, RDN, 0x7fefffffffffffffull, 0x4000000000000000ull, 0, 0x7fefffffffffffffull, OF | NX},
  {FMUL, D, RMM, 0xffefffffffffffffull, 0x4000000000000000ull, 0, 0xfff0000000000000ull, OF | NX},
  {FADD, S, RUP, BS(0x7f7fffff), BS(0x73800000), 0, BS(0x7f800000), OF | NX},
  {FADD, S, RMM, BS(0x7f7fffff), BS(0x72800000), 0, BS(0x7f7fffff), NX},
  {FADD, S, RMM, BS(0x7f7fffff), BS(0x73000000), 0, BS(0x7f800000), OF | NX},
  {FADD, S, RTZ, BS(0x7f7fffff), BS(0x73000000), 0, BS(0x7f7fffff), NX},
};

static int check_known(void) {
  int failures = 0;
  size_t i;
  for (i = 0; i < sizeof known / sizeof known[0]; i++) {
    const known_t *k = &known[i];
    unsigned long long result;
    int flags;
    rn_fp_ref(k->uop, k->fmt, k->rm, k->a, k->b, k->c, &result, &flags);
    if (result != k->result || flags != k->flags) {
      printf("rn_fp_ref self-test: case %u uop %d fmt %d rm %d a %016llx b %016llx c %016llx: "
             "expected %016llx/%02x, model %016llx/%02x\n",
             (unsigned)i, k->uop, k->fmt, k->rm, (unsigned long long)k->a, (unsigned long long)k->b,
             (unsigned long long)k->c, (unsigned long long)k->result, k->flags, result, flags);
      failures++;
    }
  }
  return failures;
}

/* SECOND METHOD */
/* Results and flags rounded by integer code in every mode, from a value that
   is exact in a wider format (double for singles, binary128 for doubles). A
   quotient or root in the wider format is not exact, but it lies far closer
   to the exact value than any number or midpoint of the narrow format that
   the exact value does not equal, so it rounds the same way. */
typedef struct {
  int negative;
  unsigned __int128 mag;
  int exp;
} wide_t;

static uint64_t rng_state = 0x9e3779b97f4a7c15ull;

static uint64_t next_random(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return rng_state;
}

static int random_below(int n) { return (int)(next_random() % (uint64_t)n); }

/* Keep the top bits of mag above 2^shift, rounded in mode rm. Sets inexact. */
static unsigned __int128 shift_round(wide_t v, int shift, int rm, int *inexact) {
  unsigned __int128 kept, rest, half;
  int above, at;
  if (shift <= 0) {
    *inexact = 0;
    return v.mag << -shift;
  }
  if (shift > 128) {
    kept = 0;
    above = 0;
    at = 0;
  } else if (shift == 128) {
    kept = 0;
    half = (unsigned __int128)1 << 127;
    above = v.mag > half;
    at = v.mag == half;
  } else {
    kept = v.mag >> shift;
    rest = v.mag & (((unsigned __int128)1 << shift) - 1);
    half = (unsigned __int128)1 << (shift - 1);
    above = rest > half;
    at = rest == half;
  }
  *inexact = shift > 128 || kept << shift != v.mag;
  if (!*inexact) return kept;
  switch (rm) {
    case RNE: return kept + (above || (at && (kept & 1)));
    case RMM: return kept + (above || at);
    case RDN: return kept + v.negative;
    case RUP: return kept + !v.negative;
    default: return kept;
  }
}

static uint64_t narrow_round(int fmt, int rm, wide_t v, int *flags) {
  int precision = fmt == D ? 53 : 24;
  int emin = fmt == D ? -1022 : -126;
  int bias = fmt == D ? 1023 : 127;
  int max_field = fmt == D ? 2047 : 255;
  uint64_t sign = v.negative ? (fmt == D ? 1ull << 63 : 1ull << 31) : 0;
  uint64_t max_finite = ((uint64_t)(max_field - 1) << (precision - 1)) | ((1ull << (precision - 1)) - 1);
  unsigned __int128 m, unbounded;
  int top, lead, lsb, field, inexact, tiny;

  *flags = 0;
  if (v.mag == 0) return sign;
  for (top = 127; !((v.mag >> top) & 1); top--) {
  }
  lead = top + v.exp;

  /* tininess from the result rounded with an unbounded exponent */
  unbounded = shift_round(v, top - precision + 1, rm, &inexact);
  tiny = lead < emin && !(lead == emin - 1 && (unbounded >> precision));

  lsb = (lead < emin ? emin : lead) - precision + 1;
  m = shift_round(v, lsb - v.exp, rm, &inexact);
  if (m >> precision) {
    m >>= 1;
    lsb++;
  }
  if (inexact) *flags |= NX;
  if (tiny && inexact) *flags |= UF;
  if (!(m >> (precision - 1))) return sign | (uint64_t)m;

  field = lsb + precision - 1 + bias;
  if (field >= max_field) {
    int to_max = rm == RTZ || (rm == RDN && !v.negative) || (rm == RUP && v.negative);
    *flags |= OF | NX;
    return sign | (to_max ? max_finite : (uint64_t)max_field << (precision - 1));
  }
  return sign | ((uint64_t)field << (precision - 1)) | ((uint64_t)m & ((1ull << (precision - 1)) - 1));
}

static wide_t wide_of_double(double d) {
  wide_t v;
  uint64_t bits, field;
  memcpy(&bits, &d, 8);
  field = (bits >> 52) & 0x7ff;
  v.negative = (int)(bits >> 63);
  v.mag = bits & ((1ull << 52) - 1);
  if (field) v.mag |= 1ull << 52;
  v.exp = (field ? (int)field : 1) - 1075;
  return v;
}

static wide_t wide_of_quad(__float128 q) {
  wide_t v;
  unsigned __int128 bits;
  int field;
  memcpy(&bits, &q, 16);
  field = (int)((bits >> 112) & 0x7fff);
  v.negative = (int)(bits >> 127);
  v.mag = bits & (((unsigned __int128)1 << 112) - 1);
  if (field) v.mag |= (unsigned __int128)1 << 112;
  v.exp = (field ? field : 1) - 16383 - 112;
  return v;
}

static double double_of(uint64_t bits) {
  double d;
  memcpy(&d, &bits, 8);
  return d;
}

static float float_of(uint64_t bits) {
  uint32_t w = (uint32_t)bits;
  float f;
  memcpy(&f, &w, 4);
  return f;
}

/* A finite operand with exponent in [low, high] whose significand often
   ends in a run of zeros, so that results land on midpoints */
static uint64_t random_operand(int fmt, int low, int high) {
  int man = fmt == D ? 52 : 23;
  int bias = fmt == D ? 1023 : 127;
  int exp = low + random_below(high - low + 1);
  int zeros = random_below(man + 1);
  uint64_t frac = (next_random() & ((1ull << man) - 1)) >> zeros << zeros;
  uint64_t field = (uint64_t)(exp + bias);
  if (exp + bias <= 0) field = 0;
  return ((uint64_t)random_below(2) << (fmt == D ? 63 : 31)) | (field << man) | frac;
}

static int exponent_of(int fmt, uint64_t v) {
  int man = fmt == D ? 52 : 23;
  int bias = fmt == D ? 1023 : 127;
  int field = (int)((v >> man) & (fmt == D ? 0x7ff : 0xff));
  return (field ? field : 1) - bias;
}

/* Exact or faithful wide value of one op, the fused forms included */
static wide_t wide_result(int uop, int fmt, uint64_t a, uint64_t b, uint64_t c) {
  if (fmt == S) {
    volatile double x = float_of(a), y = float_of(b), z = float_of(c), r = 0;
    if (uop == FNMSUB || uop == FNMADD) x = -x;
    if (uop == FMSUB || uop == FNMADD) z = -z;
    switch (uop) {
      case FADD: r = x + y; break;
      case FSUB: r = x - y; break;
      case FMUL: r = x * y; break;
      case FDIV: r = x / y; break;
      case FSQRT: r = sqrt(x); break;
      default: r = x * y; r = r + z; break;
    }
    return wide_of_double(r);
  } else {
    volatile __float128 x = double_of(a), y = double_of(b), z = double_of(c), r = 0;
    if (uop == FNMSUB || uop == FNMADD) x = -x;
    if (uop == FMSUB || uop == FNMADD) z = -z;
    switch (uop) {
      case FADD: r = x + y; break;
      case FSUB: r = x - y; break;
      case FMUL: r = x * y; break;
      case FDIV: r = x / y; break;
      default: r = x * y; r = r + z; break;
    }
    return wide_of_quad(r);
  }
}

/* Sign of an exact zero: a sum of two zeros of one sign keeps it, and any
   other sum that cancels is +0, or -0 when rounding down */
static int zero_sign(int uop, int fmt, int rm, uint64_t a, uint64_t b, uint64_t c) {
  uint64_t sign = fmt == D ? 1ull << 63 : 1ull << 31;
  uint64_t magnitude = sign - 1;
  int first_zero, second_zero, first_negative, second_negative;
  if (uop == FMUL || uop == FDIV) return ((a ^ b) & sign) != 0;
  if (uop == FSQRT) return (a & sign) != 0;
  if (uop == FADD || uop == FSUB) {
    first_zero = (a & magnitude) == 0;
    first_negative = (a & sign) != 0;
    second_zero = (b & magnitude) == 0;
    second_negative = ((b & sign) != 0) != (uop == FSUB);
  } else {
    first_zero = (a & magnitude) == 0 || (b & magnitude) == 0;
    first_negative = (((a ^ b) & sign) != 0) != (uop == FNMSUB || uop == FNMADD);
    second_zero = (c & magnitude) == 0;
    second_negative = ((c & sign) != 0) != (uop == FMSUB || uop == FNMADD);
  }
  if (first_zero && second_zero && first_negative == second_negative) return first_negative;
  return rm == RDN;
}

/* Operands of one random case, drawn so that the wide result is exact for
   the sums and products */
static void random_case(int uop, int fmt, uint64_t *a, uint64_t *b, uint64_t *c) {
  int man = fmt == D ? 52 : 23;
  int low = fmt == D ? -1074 : -149;
  int span = fmt == D ? 55 : 28;
  int half = fmt == D ? -540 : -75;
  *b = 0;
  *c = 0;
  switch (uop) {
    case FADD:
    case FSUB:
      *a = random_operand(fmt, low + man, 40);
      *b = random_operand(fmt, exponent_of(fmt, *a) - span, exponent_of(fmt, *a));
      break;
    case FMUL:
      *a = random_operand(fmt, half, 20);
      *b = random_operand(fmt, half, 20);
      break;
    case FDIV:
      /* Quotients meet midpoints only below the normal range */
      *a = random_operand(fmt, low, low + man + 4) ^ (next_random() & 3);
      *b = random_operand(fmt, 1, 3) & ~((1ull << (man - 1)) - 1);
      break;
    case FSQRT:
      *a = random_operand(fmt, low + man, 60) & ~(fmt == D ? 1ull << 63 : 1ull << 31);
      break;
    default:
      *a = random_operand(fmt, half, 20);
      *b = random_operand(fmt, half, 20);
      *c = random_operand(fmt, exponent_of(fmt, *a) + exponent_of(fmt, *b) - span,
                          exponent_of(fmt, *a) + exponent_of(fmt, *b) + 2);
      break;
  }
}

static wide_t wide_of_integer(int uop, uint64_t a) {
  wide_t v;
  int64_t value = uop == FCVT_F_W ? (int64_t)(int32_t)(uint32_t)a : (int64_t)a;
  uint64_t word = uop == FCVT_F_WU ? (a & 0xffffffffull) : a;
  v.negative = (uop == FCVT_F_W || uop == FCVT_F_L) && value < 0;
  v.mag = v.negative ? (uint64_t)0 - (uint64_t)value : uop == FCVT_F_W ? (uint64_t)value : word;
  v.exp = 0;
  return v;
}

/* Integers with a random count of significant bits, half of them one bit
   past the precision of the result */
static uint64_t random_integer(int width, int precision) {
  int bits = 1 + random_below(width);
  int zeros = random_below(bits);
  uint64_t value;
  if (width > precision + 1 && random_below(2)) {
    bits = precision + 2 + random_below(width - precision - 1);
    zeros = bits - precision - 1;
  }
  value = next_random() >> (64 - bits) >> zeros << zeros;
  return random_below(4) ? value : (uint64_t)0 - value;
}

static int check_second_method(int cases) {
  static const int uops[] = {FADD,  FSUB,   FMUL,   FDIV,     FSQRT,     FMADD,    FMSUB,    FNMSUB,
                             FNMADD, FCVT_F_F, FCVT_F_W, FCVT_F_WU, FCVT_F_L, FCVT_F_LU};
  int failures = 0;
  int fmt, u, i;
  for (fmt = S; fmt <= D; fmt++) {
    for (u = 0; u < (int)(sizeof uops / sizeof uops[0]); u++) {
      int uop = uops[u];
      int away = 0;
      int integer = uop >= FCVT_F_W && uop <= FCVT_F_LU;
      if ((uop == FSQRT || uop == FCVT_F_F) && fmt == D) continue;
      for (i = 0; i < cases; i++) {
        uint64_t a, b, c, expected;
        unsigned long long model, away_result = 0;
        int rm, expected_flags, model_flags, away_flags = 0;
        wide_t exact;
        if (integer) {
          a = random_integer(uop == FCVT_F_W || uop == FCVT_F_WU ? 32 : 64, fmt == D ? 53 : 24);
          b = c = 0;
          exact = wide_of_integer(uop, a);
        } else if (uop == FCVT_F_F) {
          a = random_operand(D, -160, 130);
          b = c = 0;
          exact = wide_of_double(double_of(a));
        } else {
          random_case(uop, fmt, &a, &b, &c);
          exact = wide_result(uop, fmt, a, b, c);
          if (fmt == S) {
            a |= 0xffffffff00000000ull;
            b |= 0xffffffff00000000ull;
            c |= 0xffffffff00000000ull;
          }
        }
        for (rm = RNE; rm <= RMM; rm++) {
          if (exact.mag == 0 && !integer && uop != FCVT_F_F) exact.negative = zero_sign(uop, fmt, rm, a, b, c);
          expected = narrow_round(fmt, rm, exact, &expected_flags);
          if (fmt == S) expected |= 0xffffffff00000000ull;
          rn_fp_ref(uop, fmt, rm, a, b, c, &model, &model_flags);
          if (rm == RMM) {
            away_result = model;
            away_flags = model_flags;
          }
          if (model != expected || model_flags != expected_flags) {
            if (failures < 10)
              printf("rn_fp_ref self-test: uop %d fmt %d rm %d a %016llx b %016llx c %016llx: "
                     "second method %016llx/%02x, model %016llx/%02x\n",
                     uop, fmt, rm, (unsigned long long)a, (unsigned long long)b, (unsigned long long)c,
                     (unsigned long long)expected, expected_flags, model, model_flags);
            failures++;
          }
        }
        rn_fp_ref(uop, fmt, RNE, a, b, c, &model, &model_flags);
        away += away_result != model;
        if (away_flags != model_flags) failures++;
      }
      /* Every op that can meet a tie must meet some, or the check proves little */
      if (uop != FSQRT && !(fmt == D && (uop == FCVT_F_W || uop == FCVT_F_WU)) && away < cases / 200) {
        printf("rn_fp_ref self-test: uop %d fmt %d met only %d ties in %d cases\n", uop, fmt, away, cases);
        failures++;
      }
    }
  }
  return failures;
}

int rn_fp_ref_selftest(void) {
  int known_failures = check_known();
  int method_failures = check_second_method(RANDOM_CASES);
  printf("rn_fp_ref self-test: %u known cases, %d failures; %d random cases an op in five modes against a "
         "second method, %d failures\n",
         (unsigned)(sizeof known / sizeof known[0]), known_failures, RANDOM_CASES, method_failures);
  return known_failures + method_failures;
}

#ifdef __cplusplus
}
#endif
