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

int rn_fp_ref_selftest(void) {
  int failures = check_known();
  printf("rn_fp_ref self-test: %u known cases, %d failures\n", (unsigned)(sizeof known / sizeof known[0]),
         failures);
  return failures;
}

#ifdef __cplusplus
}
#endif
