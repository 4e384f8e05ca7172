// Reference of the FPU unit benches (DPI-C): the host's IEEE 754 arithmetic under each
// rounding mode with the host's exception flags, and the rules the RISC-V F and D chapters
// add to IEEE 754-2008, written from those chapters.
//
// Host arithmetic: fesetround selects RNE, RTZ, RDN or RUP; feclearexcept and fetestexcept
// give the five flags. The operands are volatile so that the compiler neither folds nor
// contracts; the file is compiled with -ffp-contract=off -frounding-math -fno-fast-math.
// x86-64 SSE detects tininess after rounding, as RISC-V does (fpref_selftest checks it on
// a product that rounds up to the minimum normal number).
// RMM (round to nearest, ties away from zero) has no host mode: it equals RNE except when
// the exact result lies exactly halfway between the RDN and RUP results; then it is the
// one of larger magnitude, with the RNE flags (the tie cases of RNE and RMM have the same
// tininess, overflow and inexact outcome). The halfway test is exact: the midpoint has at
// most 54 significant bits and every product or sum needed is formed exactly in binary128
// (__float128; a sum through the exact two-sum).
// RISC-V rules: canonical NaN results, NaN-boxing of binary32 operands and results, NV for
// inf * 0 + qNaN, FMIN/FMAX of the 2.2 F chapter, compare signalling, FCLASS, conversion
// saturation values and flags, sign-extended 32-bit integer results.
#include <fenv.h>
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

// Encodings of wh_fpu_pkg (the bench passes the enum values).
enum { FMT_S = 0, FMT_D = 1 };
enum { RM_RNE = 0, RM_RTZ = 1, RM_RDN = 2, RM_RUP = 3, RM_RMM = 4 };
enum { FL_NX = 1, FL_UF = 2, FL_OF = 4, FL_DZ = 8, FL_NV = 16 };
enum { FMA_MADD, FMA_MSUB, FMA_NMSUB, FMA_NMADD, FMA_ADD, FMA_SUB, FMA_MUL };
enum { DS_DIV = 0, DS_SQRT = 1 };
enum {
  MISC_SGNJ, MISC_SGNJN, MISC_SGNJX, MISC_MIN, MISC_MAX, MISC_EQ, MISC_LT, MISC_LE,
  MISC_CLASS, MISC_MV_X_F, MISC_MV_F_X
};
enum { INT_W = 0, INT_WU = 1, INT_L = 2, INT_LU = 3 };
enum { CVT_F_F = 0, CVT_X_F = 1, CVT_F_X = 2 };

// The file is compiled as C++ by the simulator's build; the DPI-C entry points keep C names.
#ifdef __cplusplus
#define DPI_EXPORT extern "C"
#else
#define DPI_EXPORT
#endif

#define CANON_S 0x7FC00000u
#define CANON_D 0x7FF8000000000000ull
#define BOX 0xFFFFFFFF00000000ull

typedef __float128 quad;

// Kinds of host computation.
enum { K_FMA, K_ADD, K_MUL, K_DIV, K_SQRT, K_F2F, K_I2F };

// ---------------------------------------------------------------------------------------
// Bits, NaN-boxing, classes
// ---------------------------------------------------------------------------------------
static float f_of(uint32_t u) {
  float f;
  memcpy(&f, &u, 4);
  return f;
}
static uint32_t u_of_f(float f) {
  uint32_t u;
  memcpy(&u, &f, 4);
  return u;
}
static double d_of(uint64_t u) {
  double d;
  memcpy(&d, &u, 8);
  return d;
}
static uint64_t u_of_d(double d) {
  uint64_t u;
  memcpy(&u, &d, 8);
  return u;
}

// Binary32 operand of a 64-bit register: the low half when NaN-boxed, else the canonical NaN.
static uint32_t unbox(uint64_t r) {
  return ((r & BOX) == BOX) ? (uint32_t)r : CANON_S;
}
static uint64_t box(uint32_t s) { return BOX | s; }

static int is_nan_s(uint32_t s) { return (s & 0x7F800000u) == 0x7F800000u && (s & 0x7FFFFFu); }
static int is_nan_d(uint64_t d) {
  return (d & 0x7FF0000000000000ull) == 0x7FF0000000000000ull && (d & 0xFFFFFFFFFFFFFull);
}
static int is_snan_s(uint32_t s) { return is_nan_s(s) && !(s & 0x400000u); }
static int is_snan_d(uint64_t d) { return is_nan_d(d) && !(d & 0x8000000000000ull); }

// Operand value of format fmt as a double (binary32 values convert exactly); the register
// value is unboxed first. A signalling NaN stays signalling only in the native format, so
// callers that compute in binary32 use f_of(unbox()).
static int is_nan_f(int fmt, uint64_t r) { return fmt == FMT_S ? is_nan_s(unbox(r)) : is_nan_d(r); }
static int is_snan_f(int fmt, uint64_t r) {
  return fmt == FMT_S ? is_snan_s(unbox(r)) : is_snan_d(r);
}

// Value bits of a register in its format (binary32 unboxed, zero-extended).
static uint64_t val_bits(int fmt, uint64_t r) { return fmt == FMT_S ? unbox(r) : r; }

static int is_inf_bits(int fmt, uint64_t v) {
  return fmt == FMT_S ? (v & 0x7FFFFFFFu) == 0x7F800000u
                      : (v & 0x7FFFFFFFFFFFFFFFull) == 0x7FF0000000000000ull;
}
static int is_zero_bits(int fmt, uint64_t v) {
  return fmt == FMT_S ? (v & 0x7FFFFFFFu) == 0 : (v & 0x7FFFFFFFFFFFFFFFull) == 0;
}
static uint64_t neg_bits(int fmt, uint64_t v) {
  return fmt == FMT_S ? (v ^ 0x80000000u) : (v ^ 0x8000000000000000ull);
}
static int sign_bits(int fmt, uint64_t v) {
  return fmt == FMT_S ? (int)((v >> 31) & 1) : (int)(v >> 63);
}

static quad q_of(int fmt, uint64_t v) {
  return fmt == FMT_S ? (quad)f_of((uint32_t)v) : (quad)d_of(v);
}

// ---------------------------------------------------------------------------------------
// Host computation under a host rounding mode
// ---------------------------------------------------------------------------------------
static int host_mode(int rm) {
  switch (rm) {
    case RM_RTZ: return FE_TOWARDZERO;
    case RM_RDN: return FE_DOWNWARD;
    case RM_RUP: return FE_UPWARD;
    default: return FE_TONEAREST;
  }
}

static int host_flags(void) {
  int e = fetestexcept(FE_ALL_EXCEPT);
  int f = 0;
  if (e & FE_INVALID) f |= FL_NV;
  if (e & FE_DIVBYZERO) f |= FL_DZ;
  if (e & FE_OVERFLOW) f |= FL_OF;
  if (e & FE_UNDERFLOW) f |= FL_UF;
  if (e & FE_INEXACT) f |= FL_NX;
  return f;
}

// Operands of one computation: value bits in the operation's format (va, vb, vc), or the
// integer of K_I2F in ia with its signedness and width.
typedef struct {
  int kind;
  int fmt;  // result format (source format is the other one for K_F2F)
  uint64_t va, vb, vc;
  int64_t ia;
  int i_unsigned;
} comp_t;

// One computation with host rounding mode rm (RNE, RTZ, RDN, RUP); returns the value bits
// in the result format and the host flags.
static uint64_t host_compute(const comp_t *c, int rm, int *flags) {
  uint64_t r = 0;
  fesetround(host_mode(rm));
  feclearexcept(FE_ALL_EXCEPT);
  if (c->fmt == FMT_S) {
    volatile float a = f_of((uint32_t)c->va);
    volatile float b = f_of((uint32_t)c->vb);
    volatile float d = f_of((uint32_t)c->vc);
    volatile float x = 0.0f;
    switch (c->kind) {
      case K_FMA: x = fmaf(a, b, d); break;
      case K_ADD: x = a + b; break;
      case K_MUL: x = a * b; break;
      case K_DIV: x = a / b; break;
      case K_SQRT: x = sqrtf(a); break;
      case K_F2F: {
        volatile double s = d_of(c->va);
        x = (float)s;
        break;
      }
      case K_I2F:
        if (c->i_unsigned && c->ia < 0) {
          // 2^63 or more: halve with the lost bit kept as a sticky bit, convert, double.
          volatile int64_t h = (int64_t)(((uint64_t)c->ia >> 1) | ((uint64_t)c->ia & 1));
          volatile float t = (float)h;
          x = t + t;
        } else {
          volatile int64_t i = c->ia;
          x = (float)i;
        }
        break;
    }
    r = u_of_f(x);
  } else {
    volatile double a = d_of(c->va);
    volatile double b = d_of(c->vb);
    volatile double d = d_of(c->vc);
    volatile double x = 0.0;
    switch (c->kind) {
      case K_FMA: x = fma(a, b, d); break;
      case K_ADD: x = a + b; break;
      case K_MUL: x = a * b; break;
      case K_DIV: x = a / b; break;
      case K_SQRT: x = sqrt(a); break;
      case K_F2F: {
        volatile float s = f_of((uint32_t)c->va);
        x = (double)s;
        break;
      }
      case K_I2F:
        if (c->i_unsigned && c->ia < 0) {
          volatile int64_t h = (int64_t)(((uint64_t)c->ia >> 1) | ((uint64_t)c->ia & 1));
          volatile double t = (double)h;
          x = t + t;
        } else {
          volatile int64_t i = c->ia;
          x = (double)i;
        }
        break;
    }
    r = u_of_d(x);
  }
  *flags = host_flags();
  fesetround(FE_TONEAREST);
  return r;
}

// Exact two-sum in binary128 (round to nearest): s + e == x + y exactly.
static void two_sum(quad x, quad y, quad *s, quad *e) {
  volatile quad vs = x + y;
  volatile quad bv = vs - x;
  volatile quad av = vs - bv;
  *s = vs;
  *e = (x - av) + (y - bv);
}

// Whether the exact result of c equals m (a value of at most 54 significant bits).
static int exact_equals(const comp_t *c, quad m) {
  int sf = (c->kind == K_F2F) ? (c->fmt == FMT_S ? FMT_D : FMT_S) : c->fmt;
  quad a = q_of(sf, c->va);
  quad b = q_of(sf, c->vb);
  quad d = q_of(sf, c->vc);
  quad s, e;
  fesetround(FE_TONEAREST);
  switch (c->kind) {
    case K_FMA:
      two_sum(a * b, d, &s, &e);  // a * b is exact (at most 106 bits)
      return e == 0 && s == m;
    case K_ADD:
      two_sum(a, b, &s, &e);
      return e == 0 && s == m;
    case K_MUL: return a * b == m;
    case K_DIV: return m * b == a;  // m * b is exact (at most 107 bits)
    case K_SQRT: return m * m == a;
    case K_F2F: return a == m;
    case K_I2F:
      return (c->i_unsigned ? (quad)(uint64_t)c->ia : (quad)c->ia) == m;
  }
  return 0;
}

// The computation of c under any of the five rounding modes.
static uint64_t compute(const comp_t *c, int rm, int *flags) {
  uint64_t rn, rd, ru;
  int fn, fd, fu;
  quad qd, qu;
  if (rm != RM_RMM) return host_compute(c, rm, flags);
  rn = host_compute(c, RM_RNE, &fn);
  *flags = fn;
  if (!(fn & FL_NX)) return rn;
  rd = host_compute(c, RM_RDN, &fd);
  ru = host_compute(c, RM_RUP, &fu);
  // An overflowing neighbour: RNE already rounds away at that boundary (max finite is odd).
  if (is_inf_bits(c->fmt, rd) || is_inf_bits(c->fmt, ru)) return rn;
  qd = q_of(c->fmt, rd);
  qu = q_of(c->fmt, ru);
  fesetround(FE_TONEAREST);
  if (!exact_equals(c, (qd + qu) / 2)) return rn;
  return ((qu < 0 ? -qu : qu) > (qd < 0 ? -qd : qd)) ? ru : rd;
}

// NaN results become the canonical NaN; binary32 results are NaN-boxed.
static uint64_t fp_result(int fmt, uint64_t v) {
  if (fmt == FMT_S) return box(is_nan_s((uint32_t)v) ? CANON_S : (uint32_t)v);
  return is_nan_d(v) ? CANON_D : v;
}

// ---------------------------------------------------------------------------------------
// FMA pipe operations
// ---------------------------------------------------------------------------------------
DPI_EXPORT uint64_t fpref_fma(int op, int fmt, int rm, uint64_t a, uint64_t b, uint64_t c,
                              int *flags) {
  comp_t k;
  uint64_t r;
  int f;
  memset(&k, 0, sizeof k);
  k.fmt = fmt;
  k.va = val_bits(fmt, a);
  k.vb = val_bits(fmt, b);
  k.vc = val_bits(fmt, c);
  switch (op) {
    case FMA_ADD: k.kind = K_ADD; break;
    case FMA_SUB:
      k.kind = K_ADD;
      if (!is_nan_f(fmt, b)) k.vb = neg_bits(fmt, k.vb);
      break;
    case FMA_MUL: k.kind = K_MUL; break;
    default:
      k.kind = K_FMA;
      // Negation is a sign change of the exact product or addend (NaNs keep their bits, so
      // that a signalling NaN still signals; any NaN result is canonical).
      if ((op == FMA_NMSUB || op == FMA_NMADD) && !is_nan_f(fmt, a)) k.va = neg_bits(fmt, k.va);
      if ((op == FMA_MSUB || op == FMA_NMADD) && !is_nan_f(fmt, c)) k.vc = neg_bits(fmt, k.vc);
      break;
  }
  r = compute(&k, rm, &f);
  // The F chapter: inf * 0 + c is invalid even when c is a quiet NaN.
  if (k.kind == K_FMA && ((is_inf_bits(fmt, k.va) && is_zero_bits(fmt, k.vb)) ||
                          (is_zero_bits(fmt, k.va) && is_inf_bits(fmt, k.vb))))
    f |= FL_NV;
  *flags = f;
  return fp_result(fmt, r);
}

// ---------------------------------------------------------------------------------------
// Divide and square root
// ---------------------------------------------------------------------------------------
DPI_EXPORT uint64_t fpref_divsqrt(int op, int fmt, int rm, uint64_t a, uint64_t b, int *flags) {
  comp_t k;
  memset(&k, 0, sizeof k);
  k.kind = (op == DS_SQRT) ? K_SQRT : K_DIV;
  k.fmt = fmt;
  k.va = val_bits(fmt, a);
  k.vb = val_bits(fmt, b);
  return fp_result(fmt, compute(&k, rm, flags));
}

// ---------------------------------------------------------------------------------------
// Non-arithmetic operations
// ---------------------------------------------------------------------------------------
static uint64_t fclass(int fmt, uint64_t v) {
  int s = sign_bits(fmt, v);
  uint64_t e, m;
  int emax;
  if (fmt == FMT_S) {
    e = (v >> 23) & 0xFF;
    m = v & 0x7FFFFF;
    emax = 0xFF;
  } else {
    e = (v >> 52) & 0x7FF;
    m = v & 0xFFFFFFFFFFFFFull;
    emax = 0x7FF;
  }
  if (e == (uint64_t)emax) {
    if (m == 0) return s ? 1u << 0 : 1u << 7;
    return is_snan_f(fmt, fmt == FMT_S ? box((uint32_t)v) : v) ? 1u << 8 : 1u << 9;
  }
  if (e == 0) {
    if (m == 0) return s ? 1u << 3 : 1u << 4;
    return s ? 1u << 2 : 1u << 5;
  }
  return s ? 1u << 1 : 1u << 6;
}

// Ordering of two non-NaN values of format fmt (value bits): -1, 0, 1 (-0 == +0).
static int cmp_vals(int fmt, uint64_t x, uint64_t y) {
  volatile double dx = fmt == FMT_S ? (double)f_of((uint32_t)x) : d_of(x);
  volatile double dy = fmt == FMT_S ? (double)f_of((uint32_t)y) : d_of(y);
  return dx < dy ? -1 : (dx > dy ? 1 : 0);
}

DPI_EXPORT uint64_t fpref_misc(int op, int fmt, uint64_t a, uint64_t b, int *flags) {
  uint64_t va = val_bits(fmt, a);
  uint64_t vb = val_bits(fmt, b);
  uint64_t sbit = fmt == FMT_S ? 0x80000000ull : 0x8000000000000000ull;
  int na = is_nan_f(fmt, a), nb = is_nan_f(fmt, b);
  int sa = is_snan_f(fmt, a), sb = is_snan_f(fmt, b);
  uint64_t r = 0;
  *flags = 0;
  switch (op) {
    case MISC_SGNJ:
    case MISC_SGNJN:
    case MISC_SGNJX: {
      uint64_t s = vb & sbit;
      if (op == MISC_SGNJN) s ^= sbit;
      if (op == MISC_SGNJX) s ^= va & sbit;
      r = (va & ~sbit) | s;
      return fmt == FMT_S ? box((uint32_t)r) : r;
    }
    case MISC_MIN:
    case MISC_MAX: {
      if (sa || sb) *flags = FL_NV;
      if (na && nb) return fp_result(fmt, fmt == FMT_S ? CANON_S : CANON_D);
      if (na) r = vb;
      else if (nb) r = va;
      else {
        int c = cmp_vals(fmt, va, vb);
        int lt = c < 0 || (c == 0 && (va & sbit) && !(vb & sbit));  // -0 < +0
        r = (op == MISC_MIN) == lt ? va : vb;
      }
      return fp_result(fmt, r);
    }
    case MISC_EQ:
      if (sa || sb) *flags = FL_NV;
      return (!na && !nb && cmp_vals(fmt, va, vb) == 0) ? 1 : 0;
    case MISC_LT:
    case MISC_LE:
      if (na || nb) {
        *flags = FL_NV;
        return 0;
      }
      return op == MISC_LT ? cmp_vals(fmt, va, vb) < 0 : cmp_vals(fmt, va, vb) <= 0;
    case MISC_CLASS: return fclass(fmt, va);
    case MISC_MV_X_F: return fmt == FMT_S ? (uint64_t)(int64_t)(int32_t)(uint32_t)a : a;
    case MISC_MV_F_X: return fmt == FMT_S ? box((uint32_t)a) : a;
  }
  return 0;
}

// ---------------------------------------------------------------------------------------
// Conversions
// ---------------------------------------------------------------------------------------
// Floating point to integer: round in mode rm (RMM: C round(), which rounds halfway cases
// away from zero), then the F chapter's range rule: NaN and values above the range give the
// largest integer, values below it the smallest, with NV and without NX.
static uint64_t cvt_to_int(int fmt, int ifmt, int rm, uint64_t a, int *flags) {
  uint64_t v = val_bits(fmt, a);
  volatile double x = fmt == FMT_S ? (double)f_of((uint32_t)v) : d_of(v);
  volatile double r;
  double lo, hi_excl;
  int64_t imin;
  uint64_t imax;
  int fl;
  switch (ifmt) {
    case INT_W: lo = -2147483648.0; hi_excl = 2147483648.0; imin = INT32_MIN; imax = INT32_MAX;
      break;
    case INT_WU: lo = 0.0; hi_excl = 4294967296.0; imin = 0; imax = UINT32_MAX; break;
    case INT_L: lo = -9223372036854775808.0; hi_excl = 9223372036854775808.0; imin = INT64_MIN;
      imax = INT64_MAX; break;
    default: lo = 0.0; hi_excl = 18446744073709551616.0; imin = 0; imax = UINT64_MAX; break;
  }
  if (is_nan_f(fmt, a)) {
    *flags = FL_NV;
    r = 0;
    v = imax;
  } else {
    fesetround(host_mode(rm));
    feclearexcept(FE_ALL_EXCEPT);
    if (rm == RM_RMM) {
      r = round(x);
      fl = (r != x) ? FL_NX : 0;
    } else {
      r = rint(x);
      fl = host_flags();
    }
    fesetround(FE_TONEAREST);
    if (r < lo || r >= hi_excl) {
      *flags = FL_NV;
      v = (x < 0) ? (uint64_t)imin : imax;
    } else {
      *flags = fl & FL_NX;
      if (ifmt == INT_W || ifmt == INT_L) v = (uint64_t)(int64_t)r;
      else v = (uint64_t)r;
    }
  }
  // 32-bit results are sign-extended from bit 31 (FCVT.WU too).
  if (ifmt == INT_W || ifmt == INT_WU) v = (uint64_t)(int64_t)(int32_t)(uint32_t)v;
  return v;
}

DPI_EXPORT uint64_t fpref_cvt(int op, int fmt, int ifmt, int rm, uint64_t a, int *flags) {
  comp_t k;
  memset(&k, 0, sizeof k);
  k.fmt = fmt;
  switch (op) {
    case CVT_X_F: return cvt_to_int(fmt, ifmt, rm, a, flags);
    case CVT_F_F:
      k.kind = K_F2F;
      k.va = val_bits(fmt == FMT_S ? FMT_D : FMT_S, a);
      return fp_result(fmt, compute(&k, rm, flags));
    default:
      k.kind = K_I2F;
      switch (ifmt) {
        case INT_W: k.ia = (int32_t)(uint32_t)a; break;
        case INT_WU: k.ia = (uint32_t)a; break;
        case INT_L: k.ia = (int64_t)a; break;
        default: k.ia = (int64_t)a; k.i_unsigned = 1; break;
      }
      return fp_result(fmt, compute(&k, rm, flags));
  }
}

// ---------------------------------------------------------------------------------------
// Self-test with vectors computed by hand from IEEE 754-2008 and the RISC-V F and D chapters
// ---------------------------------------------------------------------------------------
typedef struct {
  const char *name;
  int unit;  // 0 FMA, 1 divide/sqrt, 2 misc, 3 conversion
  int op, fmt, ifmt, rm;
  uint64_t a, b, c;
  uint64_t res;
  int flags;
} vec_t;

#define S(x) (BOX | (uint64_t)(x))
#define U_FMA 0
#define U_DS 1
#define U_MISC 2
#define U_CVT 3
static const vec_t vecs[] = {
  {"fmadd.s 1*1+1", U_FMA, FMA_MADD, FMT_S, 0, RM_RNE, S(0x3F800000), S(0x3F800000),
   S(0x3F800000), S(0x40000000), 0},
  // 1 + 2^-24: halfway between 1 and 1 + 2^-23
  {"fadd.s tie RNE", U_FMA, FMA_ADD, FMT_S, 0, RM_RNE, S(0x3F800000), S(0x33800000), 0,
   S(0x3F800000), FL_NX},
  {"fadd.s tie RMM", U_FMA, FMA_ADD, FMT_S, 0, RM_RMM, S(0x3F800000), S(0x33800000), 0,
   S(0x3F800001), FL_NX},
  {"fadd.s tie RUP", U_FMA, FMA_ADD, FMT_S, 0, RM_RUP, S(0x3F800000), S(0x33800000), 0,
   S(0x3F800001), FL_NX},
  {"fadd.s tie RTZ", U_FMA, FMA_ADD, FMT_S, 0, RM_RTZ, S(0x3F800000), S(0x33800000), 0,
   S(0x3F800000), FL_NX},
  {"fsub.s -1-2^-24 RMM", U_FMA, FMA_SUB, FMT_S, 0, RM_RMM, S(0xBF800000), S(0x33800000), 0,
   S(0xBF800001), FL_NX},
  {"fsub.s -1-2^-24 RDN", U_FMA, FMA_SUB, FMT_S, 0, RM_RDN, S(0xBF800000), S(0x33800000), 0,
   S(0xBF800001), FL_NX},
  // (1 + 2^-23) + 2^-24: halfway, RNE to even 1 + 2^-22, RMM the same
  {"fadd.s odd tie RNE", U_FMA, FMA_ADD, FMT_S, 0, RM_RNE, S(0x3F800001), S(0x33800000), 0,
   S(0x3F800002), FL_NX},
  {"fadd.s odd tie RMM", U_FMA, FMA_ADD, FMT_S, 0, RM_RMM, S(0x3F800001), S(0x33800000), 0,
   S(0x3F800002), FL_NX},
  // not halfway: 1 + 2^-24 + 2^-48 in FMA (2^-24 * (1 + 2^-24) + 1)
  {"fmadd.s above half RMM", U_FMA, FMA_MADD, FMT_S, 0, RM_RMM, S(0x33800000), S(0x3F800001),
   S(0x3F800000), S(0x3F800001), FL_NX},
  {"fmadd.s above half RNE", U_FMA, FMA_MADD, FMT_S, 0, RM_RNE, S(0x33800000), S(0x3F800001),
   S(0x3F800000), S(0x3F800001), FL_NX},
  {"fadd.d tie RMM", U_FMA, FMA_ADD, FMT_D, 0, RM_RMM, 0x3FF0000000000000ull,
   0x3CA0000000000000ull, 0, 0x3FF0000000000001ull, FL_NX},
  {"fadd.d tie RNE", U_FMA, FMA_ADD, FMT_D, 0, RM_RNE, 0x3FF0000000000000ull,
   0x3CA0000000000000ull, 0, 0x3FF0000000000000ull, FL_NX},
  // Tininess after rounding: 18631 * 2^-100 * 1801 * 2^-51 = (2^25 - 1) * 2^-151
  // = 2^-126 (1 - 2^-25): rounds to the minimum normal, and with an unbounded exponent to
  // 2^-126 as well, so not tiny: NX without UF (tininess before rounding would give UF).
  {"fmul.s min normal, no UF (after rounding)", U_FMA, FMA_MUL, FMT_S, 0, RM_RNE,
   S(0x14918E00), S(0x2B612000), 0, S(0x00800000), FL_NX},
  {"fmul.s min normal RTZ", U_FMA, FMA_MUL, FMT_S, 0, RM_RTZ, S(0x14918E00), S(0x2B612000), 0,
   S(0x007FFFFF), FL_UF | FL_NX},
  {"fmul.s min normal RUP", U_FMA, FMA_MUL, FMT_S, 0, RM_RUP, S(0x14918E00), S(0x2B612000), 0,
   S(0x00800000), FL_NX},
  {"fmul.s min normal RMM", U_FMA, FMA_MUL, FMT_S, 0, RM_RMM, S(0x14918E00), S(0x2B612000), 0,
   S(0x00800000), FL_NX},
  // The same in binary64: 786429 * 2^-500 * 22906579627 * 2^-576 = 2^-1022 (1 - 2^-54)
  {"fmul.d min normal, no UF (after rounding)", U_FMA, FMA_MUL, FMT_D, 0, RM_RNE,
   0x21E7FFFA00000000ull, 0x1E15555AAAAC0000ull, 0, 0x0010000000000000ull, FL_NX},
  {"fmul.d min normal RTZ", U_FMA, FMA_MUL, FMT_D, 0, RM_RTZ, 0x21E7FFFA00000000ull,
   0x1E15555AAAAC0000ull, 0, 0x000FFFFFFFFFFFFFull, FL_UF | FL_NX},
  {"fmul.d half min subnormal RMM", U_FMA, FMA_MUL, FMT_D, 0, RM_RMM, 1, 0x3FE0000000000000ull,
   0, 1, FL_UF | FL_NX},
  {"fmul.d half min subnormal RNE", U_FMA, FMA_MUL, FMT_D, 0, RM_RNE, 1, 0x3FE0000000000000ull,
   0, 0, FL_UF | FL_NX},
  // (1 - 2^-24) * 2^-126 = 2^-126 - 2^-150: 24 bits, exact with an unbounded exponent, so
  // tiny; halfway between the largest subnormal and the minimum normal, RNE to the latter.
  {"fmul.s min normal with UF", U_FMA, FMA_MUL, FMT_S, 0, RM_RNE, S(0x3F7FFFFF), S(0x00800000),
   0, S(0x00800000), FL_UF | FL_NX},
  {"fmul.s min normal with UF RMM", U_FMA, FMA_MUL, FMT_S, 0, RM_RMM, S(0x3F7FFFFF),
   S(0x00800000), 0, S(0x00800000), FL_UF | FL_NX},
  {"fmul.s largest subnormal RTZ", U_FMA, FMA_MUL, FMT_S, 0, RM_RTZ, S(0x3F7FFFFF),
   S(0x00800000), 0, S(0x007FFFFF), FL_UF | FL_NX},
  // 2^-150: halfway between 0 and the smallest subnormal
  {"fmul.s half min subnormal RNE", U_FMA, FMA_MUL, FMT_S, 0, RM_RNE, S(0x00000001),
   S(0x3F000000), 0, S(0x00000000), FL_UF | FL_NX},
  {"fmul.s half min subnormal RMM", U_FMA, FMA_MUL, FMT_S, 0, RM_RMM, S(0x00000001),
   S(0x3F000000), 0, S(0x00000001), FL_UF | FL_NX},
  {"fmul.s -half min subnormal RMM", U_FMA, FMA_MUL, FMT_S, 0, RM_RMM, S(0x80000001),
   S(0x3F000000), 0, S(0x80000001), FL_UF | FL_NX},
  {"fmul.s exact subnormal", U_FMA, FMA_MUL, FMT_S, 0, RM_RNE, S(0x00000002), S(0x3F000000), 0,
   S(0x00000001), 0},
  // Overflow: max finite * 2
  {"fmul.s overflow RNE", U_FMA, FMA_MUL, FMT_S, 0, RM_RNE, S(0x7F7FFFFF), S(0x40000000), 0,
   S(0x7F800000), FL_OF | FL_NX},
  {"fmul.s overflow RTZ", U_FMA, FMA_MUL, FMT_S, 0, RM_RTZ, S(0x7F7FFFFF), S(0x40000000), 0,
   S(0x7F7FFFFF), FL_OF | FL_NX},
  {"fmul.s overflow RDN", U_FMA, FMA_MUL, FMT_S, 0, RM_RDN, S(0x7F7FFFFF), S(0x40000000), 0,
   S(0x7F7FFFFF), FL_OF | FL_NX},
  {"fmul.s overflow RUP", U_FMA, FMA_MUL, FMT_S, 0, RM_RUP, S(0x7F7FFFFF), S(0x40000000), 0,
   S(0x7F800000), FL_OF | FL_NX},
  {"fmul.s overflow RMM", U_FMA, FMA_MUL, FMT_S, 0, RM_RMM, S(0x7F7FFFFF), S(0x40000000), 0,
   S(0x7F800000), FL_OF | FL_NX},
  {"fmul.s -overflow RDN", U_FMA, FMA_MUL, FMT_S, 0, RM_RDN, S(0xFF7FFFFF), S(0x40000000), 0,
   S(0xFF800000), FL_OF | FL_NX},
  {"fmul.s -overflow RUP", U_FMA, FMA_MUL, FMT_S, 0, RM_RUP, S(0xFF7FFFFF), S(0x40000000), 0,
   S(0xFF7FFFFF), FL_OF | FL_NX},
  {"fmul.d overflow RTZ", U_FMA, FMA_MUL, FMT_D, 0, RM_RTZ, 0x7FEFFFFFFFFFFFFFull,
   0x4000000000000000ull, 0, 0x7FEFFFFFFFFFFFFFull, FL_OF | FL_NX},
  // max finite + half an ulp: RNE and RMM overflow; RTZ rounds to max finite without OF
  {"fadd.s max+half ulp RMM", U_FMA, FMA_ADD, FMT_S, 0, RM_RMM, S(0x7F7FFFFF), S(0x73000000),
   0, S(0x7F800000), FL_OF | FL_NX},
  {"fadd.s max+half ulp RTZ", U_FMA, FMA_ADD, FMT_S, 0, RM_RTZ, S(0x7F7FFFFF), S(0x73000000),
   0, S(0x7F7FFFFF), FL_NX},
  // Exact cancellation: +0 except in RDN
  {"fmadd.s 1*1-1 RNE", U_FMA, FMA_MADD, FMT_S, 0, RM_RNE, S(0x3F800000), S(0x3F800000),
   S(0xBF800000), S(0x00000000), 0},
  {"fmadd.s 1*1-1 RDN", U_FMA, FMA_MADD, FMT_S, 0, RM_RDN, S(0x3F800000), S(0x3F800000),
   S(0xBF800000), S(0x80000000), 0},
  {"fnmsub.d -(1*1)+1 RDN", U_FMA, FMA_NMSUB, FMT_D, 0, RM_RDN, 0x3FF0000000000000ull,
   0x3FF0000000000000ull, 0x3FF0000000000000ull, 0x8000000000000000ull, 0},
  {"fnmadd.s -(0*1)-0", U_FMA, FMA_NMADD, FMT_S, 0, RM_RNE, S(0x00000000), S(0x3F800000),
   S(0x00000000), S(0x80000000), 0},
  {"fmul.s 1*+0 RDN is +0", U_FMA, FMA_MUL, FMT_S, 0, RM_RDN, S(0x3F800000), S(0x00000000), 0,
   S(0x00000000), 0},
  {"fmul.d -1*+0 RDN is -0", U_FMA, FMA_MUL, FMT_D, 0, RM_RDN, 0xBFF0000000000000ull, 0, 0,
   0x8000000000000000ull, 0},
  {"fadd.s +0+-0 RDN", U_FMA, FMA_ADD, FMT_S, 0, RM_RDN, S(0x00000000), S(0x80000000), 0,
   S(0x80000000), 0},
  {"fadd.s +0+-0 RNE", U_FMA, FMA_ADD, FMT_S, 0, RM_RNE, S(0x00000000), S(0x80000000), 0,
   S(0x00000000), 0},
  // NaNs
  {"fmadd.s inf*0+qNaN", U_FMA, FMA_MADD, FMT_S, 0, RM_RNE, S(0x7F800000), S(0x00000000),
   S(0x7FC00001), S(CANON_S), FL_NV},
  {"fmadd.d 0*inf+qNaN", U_FMA, FMA_MADD, FMT_D, 0, RM_RNE, 0, 0xFFF0000000000000ull,
   0x7FF8000000000123ull, CANON_D, FL_NV},
  {"fmadd.s 1*1+qNaN", U_FMA, FMA_MADD, FMT_S, 0, RM_RNE, S(0x3F800000), S(0x3F800000),
   S(0xFFC00123), S(CANON_S), 0},
  {"fadd.s sNaN+1", U_FMA, FMA_ADD, FMT_S, 0, RM_RNE, S(0x7F800001), S(0x3F800000), 0,
   S(CANON_S), FL_NV},
  {"fadd.d inf-inf", U_FMA, FMA_SUB, FMT_D, 0, RM_RNE, 0x7FF0000000000000ull,
   0x7FF0000000000000ull, 0, CANON_D, FL_NV},
  {"fmsub.d inf*1-inf", U_FMA, FMA_MSUB, FMT_D, 0, RM_RNE, 0x7FF0000000000000ull,
   0x3FF0000000000000ull, 0x7FF0000000000000ull, CANON_D, FL_NV},
  {"fadd.s not boxed", U_FMA, FMA_ADD, FMT_S, 0, RM_RNE, 0x000000003F800000ull, S(0x3F800000),
   0, S(CANON_S), 0},
  {"fmul.s not boxed sNaN bits", U_FMA, FMA_MUL, FMT_S, 0, RM_RNE, 0x7FFFFFFF7F800001ull,
   S(0x3F800000), 0, S(CANON_S), 0},
  // Divide and square root
  {"fdiv.s 1/0", U_DS, DS_DIV, FMT_S, 0, RM_RNE, S(0x3F800000), S(0x00000000), 0,
   S(0x7F800000), FL_DZ},
  {"fdiv.d -1/+0", U_DS, DS_DIV, FMT_D, 0, RM_RNE, 0xBFF0000000000000ull, 0, 0,
   0xFFF0000000000000ull, FL_DZ},
  {"fdiv.s 0/0", U_DS, DS_DIV, FMT_S, 0, RM_RNE, S(0x00000000), S(0x00000000), 0, S(CANON_S),
   FL_NV},
  {"fdiv.d inf/inf", U_DS, DS_DIV, FMT_D, 0, RM_RNE, 0x7FF0000000000000ull,
   0xFFF0000000000000ull, 0, CANON_D, FL_NV},
  {"fdiv.s 1/3 RNE", U_DS, DS_DIV, FMT_S, 0, RM_RNE, S(0x3F800000), S(0x40400000), 0,
   S(0x3EAAAAAB), FL_NX},
  {"fdiv.s 1/3 RTZ", U_DS, DS_DIV, FMT_S, 0, RM_RTZ, S(0x3F800000), S(0x40400000), 0,
   S(0x3EAAAAAA), FL_NX},
  {"fdiv.s 1/3 RMM", U_DS, DS_DIV, FMT_S, 0, RM_RMM, S(0x3F800000), S(0x40400000), 0,
   S(0x3EAAAAAB), FL_NX},
  {"fdiv.d 1/3 RUP", U_DS, DS_DIV, FMT_D, 0, RM_RUP, 0x3FF0000000000000ull,
   0x4008000000000000ull, 0, 0x3FD5555555555556ull, FL_NX},
  {"fdiv.s min normal/2", U_DS, DS_DIV, FMT_S, 0, RM_RNE, S(0x00800000), S(0x40000000), 0,
   S(0x00400000), 0},
  {"fsqrt.s -1", U_DS, DS_SQRT, FMT_S, 0, RM_RNE, S(0xBF800000), 0, 0, S(CANON_S), FL_NV},
  {"fsqrt.d -0", U_DS, DS_SQRT, FMT_D, 0, RM_RNE, 0x8000000000000000ull, 0, 0,
   0x8000000000000000ull, 0},
  {"fsqrt.s 4", U_DS, DS_SQRT, FMT_S, 0, RM_RNE, S(0x40800000), 0, 0, S(0x40000000), 0},
  {"fsqrt.s 2 RNE", U_DS, DS_SQRT, FMT_S, 0, RM_RNE, S(0x40000000), 0, 0, S(0x3FB504F3), FL_NX},
  {"fsqrt.s 2 RUP", U_DS, DS_SQRT, FMT_S, 0, RM_RUP, S(0x40000000), 0, 0, S(0x3FB504F4), FL_NX},
  {"fsqrt.d +inf", U_DS, DS_SQRT, FMT_D, 0, RM_RNE, 0x7FF0000000000000ull, 0, 0,
   0x7FF0000000000000ull, 0},
  {"fsqrt.d sNaN", U_DS, DS_SQRT, FMT_D, 0, RM_RNE, 0x7FF0000000000001ull, 0, 0, CANON_D,
   FL_NV},
  // Non-arithmetic operations
  {"fsgnj.s", U_MISC, MISC_SGNJ, FMT_S, 0, 0, S(0x3F800000), S(0x80000000), 0, S(0xBF800000),
   0},
  {"fsgnjn.d", U_MISC, MISC_SGNJN, FMT_D, 0, 0, 0x3FF0000000000000ull, 0, 0,
   0xBFF0000000000000ull, 0},
  {"fsgnjx.s", U_MISC, MISC_SGNJX, FMT_S, 0, 0, S(0xBF800000), S(0x80000000), 0, S(0x3F800000),
   0},
  {"fsgnj.s sNaN keeps payload", U_MISC, MISC_SGNJ, FMT_S, 0, 0, S(0x7F800001), S(0x80000000),
   0, S(0xFF800001), 0},
  {"fsgnj.s a not boxed", U_MISC, MISC_SGNJ, FMT_S, 0, 0, 0x123456783F800000ull, S(0x80000000),
   0, S(0xFFC00000), 0},
  {"fsgnjn.s b not boxed", U_MISC, MISC_SGNJN, FMT_S, 0, 0, S(0x3F800000), 0x00000000BF800000ull,
   0, S(0xBF800000), 0},
  {"fmin.s -0,+0", U_MISC, MISC_MIN, FMT_S, 0, 0, S(0x00000000), S(0x80000000), 0, S(0x80000000),
   0},
  {"fmax.d -0,+0", U_MISC, MISC_MAX, FMT_D, 0, 0, 0x8000000000000000ull, 0, 0, 0, 0},
  {"fmin.s qNaN,1", U_MISC, MISC_MIN, FMT_S, 0, 0, S(0x7FC00000), S(0x3F800000), 0,
   S(0x3F800000), 0},
  {"fmax.s 1,sNaN", U_MISC, MISC_MAX, FMT_S, 0, 0, S(0x3F800000), S(0x7F800001), 0,
   S(0x3F800000), FL_NV},
  {"fmin.d NaN,NaN", U_MISC, MISC_MIN, FMT_D, 0, 0, 0x7FF8000000000001ull,
   0xFFF8000000000000ull, 0, CANON_D, 0},
  {"fmax.s not boxed,2", U_MISC, MISC_MAX, FMT_S, 0, 0, 0x3F800000ull, S(0x40000000), 0,
   S(0x40000000), 0},
  {"fmin.s -1,2", U_MISC, MISC_MIN, FMT_S, 0, 0, S(0xBF800000), S(0x40000000), 0, S(0xBF800000),
   0},
  {"feq.s qNaN", U_MISC, MISC_EQ, FMT_S, 0, 0, S(0x7FC00000), S(0x3F800000), 0, 0, 0},
  {"feq.s sNaN", U_MISC, MISC_EQ, FMT_S, 0, 0, S(0x7F800001), S(0x3F800000), 0, 0, FL_NV},
  {"feq.d -0,+0", U_MISC, MISC_EQ, FMT_D, 0, 0, 0x8000000000000000ull, 0, 0, 1, 0},
  {"flt.s qNaN", U_MISC, MISC_LT, FMT_S, 0, 0, S(0x3F800000), S(0x7FC00000), 0, 0, FL_NV},
  {"flt.s -0,+0", U_MISC, MISC_LT, FMT_S, 0, 0, S(0x80000000), S(0x00000000), 0, 0, 0},
  {"fle.s -0,+0", U_MISC, MISC_LE, FMT_S, 0, 0, S(0x80000000), S(0x00000000), 0, 1, 0},
  {"flt.d -inf,max", U_MISC, MISC_LT, FMT_D, 0, 0, 0xFFF0000000000000ull,
   0x7FEFFFFFFFFFFFFFull, 0, 1, 0},
  {"fclass.s -inf", U_MISC, MISC_CLASS, FMT_S, 0, 0, S(0xFF800000), 0, 0, 1, 0},
  {"fclass.s -normal", U_MISC, MISC_CLASS, FMT_S, 0, 0, S(0xBF800000), 0, 0, 2, 0},
  {"fclass.d -subnormal", U_MISC, MISC_CLASS, FMT_D, 0, 0, 0x8000000000000001ull, 0, 0, 4, 0},
  {"fclass.s -0", U_MISC, MISC_CLASS, FMT_S, 0, 0, S(0x80000000), 0, 0, 8, 0},
  {"fclass.d +0", U_MISC, MISC_CLASS, FMT_D, 0, 0, 0, 0, 0, 16, 0},
  {"fclass.s +subnormal", U_MISC, MISC_CLASS, FMT_S, 0, 0, S(0x007FFFFF), 0, 0, 32, 0},
  {"fclass.d +normal", U_MISC, MISC_CLASS, FMT_D, 0, 0, 0x0010000000000000ull, 0, 0, 64, 0},
  {"fclass.s +inf", U_MISC, MISC_CLASS, FMT_S, 0, 0, S(0x7F800000), 0, 0, 128, 0},
  {"fclass.s sNaN", U_MISC, MISC_CLASS, FMT_S, 0, 0, S(0xFF800001), 0, 0, 256, 0},
  {"fclass.d qNaN", U_MISC, MISC_CLASS, FMT_D, 0, 0, 0x7FF8000000000000ull, 0, 0, 512, 0},
  {"fclass.s not boxed", U_MISC, MISC_CLASS, FMT_S, 0, 0, 0xFFFFFFFE00000000ull, 0, 0, 512, 0},
  {"fmv.x.w negative", U_MISC, MISC_MV_X_F, FMT_S, 0, 0, 0x12345678BF800000ull, 0, 0,
   0xFFFFFFFFBF800000ull, 0},
  {"fmv.x.w positive", U_MISC, MISC_MV_X_F, FMT_S, 0, 0, 0xFFFFFFFF7F800001ull, 0, 0,
   0x000000007F800001ull, 0},
  {"fmv.x.d", U_MISC, MISC_MV_X_F, FMT_D, 0, 0, 0x7FF0000000000001ull, 0, 0,
   0x7FF0000000000001ull, 0},
  {"fmv.w.x", U_MISC, MISC_MV_F_X, FMT_S, 0, 0, 0x0123456789ABCDEFull, 0, 0, S(0x89ABCDEF), 0},
  {"fmv.d.x", U_MISC, MISC_MV_F_X, FMT_D, 0, 0, 0x0123456789ABCDEFull, 0, 0,
   0x0123456789ABCDEFull, 0},
  // Conversions to integers at the range edges
  {"fcvt.w.s 2^31", U_CVT, CVT_X_F, FMT_S, INT_W, RM_RNE, S(0x4F000000), 0, 0, 0x7FFFFFFFull,
   FL_NV},
  {"fcvt.wu.s 2^31", U_CVT, CVT_X_F, FMT_S, INT_WU, RM_RNE, S(0x4F000000), 0, 0,
   0xFFFFFFFF80000000ull, 0},
  {"fcvt.w.s -2^31", U_CVT, CVT_X_F, FMT_S, INT_W, RM_RNE, S(0xCF000000), 0, 0,
   0xFFFFFFFF80000000ull, 0},
  {"fcvt.w.d -2^31-1", U_CVT, CVT_X_F, FMT_D, INT_W, RM_RNE, 0xC1E0000000200000ull, 0, 0,
   0xFFFFFFFF80000000ull, FL_NV},
  {"fcvt.w.d -2^31-0.5 RTZ", U_CVT, CVT_X_F, FMT_D, INT_W, RM_RTZ, 0xC1E0000000100000ull, 0, 0,
   0xFFFFFFFF80000000ull, FL_NX},
  {"fcvt.w.d -2^31-0.5 RNE", U_CVT, CVT_X_F, FMT_D, INT_W, RM_RNE, 0xC1E0000000100000ull, 0, 0,
   0xFFFFFFFF80000000ull, FL_NX},
  {"fcvt.w.d -2^31-0.5 RMM", U_CVT, CVT_X_F, FMT_D, INT_W, RM_RMM, 0xC1E0000000100000ull, 0, 0,
   0xFFFFFFFF80000000ull, FL_NV},
  {"fcvt.w.d 2^31-0.5 RUP", U_CVT, CVT_X_F, FMT_D, INT_W, RM_RUP, 0x41DFFFFFFFE00000ull, 0, 0,
   0x7FFFFFFFull, FL_NV},
  {"fcvt.w.d 2^31-0.5 RDN", U_CVT, CVT_X_F, FMT_D, INT_W, RM_RDN, 0x41DFFFFFFFE00000ull, 0, 0,
   0x7FFFFFFFull, FL_NX},
  {"fcvt.l.d 2^63", U_CVT, CVT_X_F, FMT_D, INT_L, RM_RNE, 0x43E0000000000000ull, 0, 0,
   0x7FFFFFFFFFFFFFFFull, FL_NV},
  {"fcvt.lu.d 2^63", U_CVT, CVT_X_F, FMT_D, INT_LU, RM_RNE, 0x43E0000000000000ull, 0, 0,
   0x8000000000000000ull, 0},
  {"fcvt.l.d -2^63", U_CVT, CVT_X_F, FMT_D, INT_L, RM_RNE, 0xC3E0000000000000ull, 0, 0,
   0x8000000000000000ull, 0},
  {"fcvt.l.d below -2^63", U_CVT, CVT_X_F, FMT_D, INT_L, RM_RNE, 0xC3E0000000000001ull, 0, 0,
   0x8000000000000000ull, FL_NV},
  {"fcvt.lu.s 2^64", U_CVT, CVT_X_F, FMT_S, INT_LU, RM_RNE, S(0x5F800000), 0, 0,
   0xFFFFFFFFFFFFFFFFull, FL_NV},
  {"fcvt.lu.d -1", U_CVT, CVT_X_F, FMT_D, INT_LU, RM_RNE, 0xBFF0000000000000ull, 0, 0, 0, FL_NV},
  {"fcvt.w.s NaN", U_CVT, CVT_X_F, FMT_S, INT_W, RM_RNE, S(0xFFC00000), 0, 0, 0x7FFFFFFFull,
   FL_NV},
  {"fcvt.wu.s NaN", U_CVT, CVT_X_F, FMT_S, INT_WU, RM_RNE, S(0x7FC00000), 0, 0,
   0xFFFFFFFFFFFFFFFFull, FL_NV},
  {"fcvt.l.d -inf", U_CVT, CVT_X_F, FMT_D, INT_L, RM_RNE, 0xFFF0000000000000ull, 0, 0,
   0x8000000000000000ull, FL_NV},
  {"fcvt.lu.d -inf", U_CVT, CVT_X_F, FMT_D, INT_LU, RM_RNE, 0xFFF0000000000000ull, 0, 0, 0,
   FL_NV},
  {"fcvt.lu.d NaN", U_CVT, CVT_X_F, FMT_D, INT_LU, RM_RNE, 0x7FF8000000000000ull, 0, 0,
   0xFFFFFFFFFFFFFFFFull, FL_NV},
  {"fcvt.w.s not boxed", U_CVT, CVT_X_F, FMT_S, INT_W, RM_RNE, 0x3F800000ull, 0, 0,
   0x7FFFFFFFull, FL_NV},
  {"fcvt.w.s 0.5 RNE", U_CVT, CVT_X_F, FMT_S, INT_W, RM_RNE, S(0x3F000000), 0, 0, 0, FL_NX},
  {"fcvt.w.s 0.5 RMM", U_CVT, CVT_X_F, FMT_S, INT_W, RM_RMM, S(0x3F000000), 0, 0, 1, FL_NX},
  {"fcvt.w.s 0.5 RUP", U_CVT, CVT_X_F, FMT_S, INT_W, RM_RUP, S(0x3F000000), 0, 0, 1, FL_NX},
  {"fcvt.w.s 1.5 RNE", U_CVT, CVT_X_F, FMT_S, INT_W, RM_RNE, S(0x3FC00000), 0, 0, 2, FL_NX},
  {"fcvt.w.s 2.5 RNE", U_CVT, CVT_X_F, FMT_S, INT_W, RM_RNE, S(0x40200000), 0, 0, 2, FL_NX},
  {"fcvt.w.s 2.5 RMM", U_CVT, CVT_X_F, FMT_S, INT_W, RM_RMM, S(0x40200000), 0, 0, 3, FL_NX},
  {"fcvt.w.s -0.5 RDN", U_CVT, CVT_X_F, FMT_S, INT_W, RM_RDN, S(0xBF000000), 0, 0, ~0ull, FL_NX},
  {"fcvt.w.s -0.5 RMM", U_CVT, CVT_X_F, FMT_S, INT_W, RM_RMM, S(0xBF000000), 0, 0, ~0ull, FL_NX},
  {"fcvt.wu.s -0.5 RTZ", U_CVT, CVT_X_F, FMT_S, INT_WU, RM_RTZ, S(0xBF000000), 0, 0, 0, FL_NX},
  {"fcvt.wu.s -0.5 RNE", U_CVT, CVT_X_F, FMT_S, INT_WU, RM_RNE, S(0xBF000000), 0, 0, 0, FL_NX},
  {"fcvt.wu.s -0.5 RUP", U_CVT, CVT_X_F, FMT_S, INT_WU, RM_RUP, S(0xBF000000), 0, 0, 0, FL_NX},
  {"fcvt.wu.s -0.5 RDN", U_CVT, CVT_X_F, FMT_S, INT_WU, RM_RDN, S(0xBF000000), 0, 0, 0, FL_NV},
  {"fcvt.wu.s -0.5 RMM", U_CVT, CVT_X_F, FMT_S, INT_WU, RM_RMM, S(0xBF000000), 0, 0, 0, FL_NV},
  {"fcvt.lu.d -0", U_CVT, CVT_X_F, FMT_D, INT_LU, RM_RNE, 0x8000000000000000ull, 0, 0, 0, 0},
  {"fcvt.wu.d 2^32-1", U_CVT, CVT_X_F, FMT_D, INT_WU, RM_RNE, 0x41EFFFFFFFE00000ull, 0, 0,
   0xFFFFFFFFFFFFFFFFull, 0},
  {"fcvt.wu.d 2^32", U_CVT, CVT_X_F, FMT_D, INT_WU, RM_RNE, 0x41F0000000000000ull, 0, 0,
   0xFFFFFFFFFFFFFFFFull, FL_NV},
  // Conversions from integers
  {"fcvt.s.lu 2^64-1 RNE", U_CVT, CVT_F_X, FMT_S, INT_LU, RM_RNE, ~0ull, 0, 0, S(0x5F800000),
   FL_NX},
  {"fcvt.s.lu 2^64-1 RTZ", U_CVT, CVT_F_X, FMT_S, INT_LU, RM_RTZ, ~0ull, 0, 0, S(0x5F7FFFFF),
   FL_NX},
  {"fcvt.d.lu 2^64-1 RDN", U_CVT, CVT_F_X, FMT_D, INT_LU, RM_RDN, ~0ull, 0, 0,
   0x43EFFFFFFFFFFFFFull, FL_NX},
  {"fcvt.d.lu 2^63+1024 RNE", U_CVT, CVT_F_X, FMT_D, INT_LU, RM_RNE, 0x8000000000000400ull, 0,
   0, 0x43E0000000000000ull, FL_NX},
  {"fcvt.d.lu 2^63+1024 RMM", U_CVT, CVT_F_X, FMT_D, INT_LU, RM_RMM, 0x8000000000000400ull, 0,
   0, 0x43E0000000000001ull, FL_NX},
  {"fcvt.d.lu 2^63+1025 RNE", U_CVT, CVT_F_X, FMT_D, INT_LU, RM_RNE, 0x8000000000000401ull, 0,
   0, 0x43E0000000000001ull, FL_NX},
  {"fcvt.s.w -1", U_CVT, CVT_F_X, FMT_S, INT_W, RM_RNE, 0x00000000FFFFFFFFull, 0, 0,
   S(0xBF800000), 0},
  {"fcvt.s.wu 2^32-1", U_CVT, CVT_F_X, FMT_S, INT_WU, RM_RNE, 0x12345678FFFFFFFFull, 0, 0,
   S(0x4F800000), FL_NX},
  {"fcvt.d.w -2^31", U_CVT, CVT_F_X, FMT_D, INT_W, RM_RNE, 0x0000000080000000ull, 0, 0,
   0xC1E0000000000000ull, 0},
  {"fcvt.s.l 2^24+1 RMM", U_CVT, CVT_F_X, FMT_S, INT_L, RM_RMM, 0x1000001ull, 0, 0,
   S(0x4B800001), FL_NX},
  {"fcvt.s.l 2^24+1 RNE", U_CVT, CVT_F_X, FMT_S, INT_L, RM_RNE, 0x1000001ull, 0, 0,
   S(0x4B800000), FL_NX},
  {"fcvt.s.l -(2^24+1) RMM", U_CVT, CVT_F_X, FMT_S, INT_L, RM_RMM, (uint64_t)-0x1000001ll, 0, 0,
   S(0xCB800001), FL_NX},
  {"fcvt.d.l 0", U_CVT, CVT_F_X, FMT_D, INT_L, RM_RDN, 0, 0, 0, 0, 0},
  // Between the formats
  {"fcvt.s.d 1+2^-24 RNE", U_CVT, CVT_F_F, FMT_S, 0, RM_RNE, 0x3FF0000010000000ull, 0, 0,
   S(0x3F800000), FL_NX},
  {"fcvt.s.d 1+2^-24 RMM", U_CVT, CVT_F_F, FMT_S, 0, RM_RMM, 0x3FF0000010000000ull, 0, 0,
   S(0x3F800001), FL_NX},
  {"fcvt.s.d above half RMM", U_CVT, CVT_F_F, FMT_S, 0, RM_RMM, 0x3FF0000010001000ull, 0, 0,
   S(0x3F800001), FL_NX},
  {"fcvt.s.d above half RTZ", U_CVT, CVT_F_F, FMT_S, 0, RM_RTZ, 0x3FF0000010001000ull, 0, 0,
   S(0x3F800000), FL_NX},
  {"fcvt.s.d max double RTZ", U_CVT, CVT_F_F, FMT_S, 0, RM_RTZ, 0x7FEFFFFFFFFFFFFFull, 0, 0,
   S(0x7F7FFFFF), FL_OF | FL_NX},
  {"fcvt.s.d 2^-150 RMM", U_CVT, CVT_F_F, FMT_S, 0, RM_RMM, 0x3690000000000000ull, 0, 0,
   S(0x00000001), FL_UF | FL_NX},
  {"fcvt.s.d 2^-150 RNE", U_CVT, CVT_F_F, FMT_S, 0, RM_RNE, 0x3690000000000000ull, 0, 0,
   S(0x00000000), FL_UF | FL_NX},
  {"fcvt.s.d sNaN", U_CVT, CVT_F_F, FMT_S, 0, RM_RNE, 0x7FF0000000000001ull, 0, 0, S(CANON_S),
   FL_NV},
  {"fcvt.d.s sNaN", U_CVT, CVT_F_F, FMT_D, 0, RM_RNE, S(0x7F800001), 0, 0, CANON_D, FL_NV},
  {"fcvt.d.s not boxed", U_CVT, CVT_F_F, FMT_D, 0, RM_RNE, 0x3F800000ull, 0, 0, CANON_D, 0},
  {"fcvt.d.s subnormal", U_CVT, CVT_F_F, FMT_D, 0, RM_RNE, S(0x00000001), 0, 0,
   0x36A0000000000000ull, 0},
};

// Runs the vectors; prints each mismatch; returns the number of mismatches.
DPI_EXPORT int fpref_selftest(void) {
  int fails = 0;
  unsigned i;
  for (i = 0; i < sizeof vecs / sizeof vecs[0]; i++) {
    const vec_t *v = &vecs[i];
    int f = 0;
    uint64_t r = 0;
    switch (v->unit) {
      case U_FMA: r = fpref_fma(v->op, v->fmt, v->rm, v->a, v->b, v->c, &f); break;
      case U_DS: r = fpref_divsqrt(v->op, v->fmt, v->rm, v->a, v->b, &f); break;
      case U_MISC: r = fpref_misc(v->op, v->fmt, v->a, v->b, &f); break;
      default: r = fpref_cvt(v->op, v->fmt, v->ifmt, v->rm, v->a, &f); break;
    }
    if (r != v->res || f != v->flags) {
      printf("reference self-test %s: got %016llx flags %02x, expected %016llx flags %02x\n",
             v->name, (unsigned long long)r, f, (unsigned long long)v->res, v->flags);
      fails++;
    }
  }
  printf("reference self-test: %u hand-computed vectors, %d mismatches\n",
         (unsigned)(sizeof vecs / sizeof vecs[0]), fails);
  fflush(stdout);
  return fails;
}
