/* ==========================================================================
 * cmx_fp_ref.c : reference arithmetic of the vector unit internal float
 * ========================================================================== */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>

__extension__ typedef __int128 i128;
__extension__ typedef unsigned __int128 u128;

/* Verilator compiles this file as C++, and the imports bind to C names */
#ifdef __cplusplus
extern "C" {
#endif

/* ==========================================================================
 * Internal float fields
 * ========================================================================== */
#define VF_MAN_BITS 23
#define VF_EXP_MAX  1023
#define VF_BIAS     511
#define VF_NAN      ((1023ull << 23) | 0x400000ull)

/* Error statistics, one slot per checked operation */
enum { ERR_ADD, ERR_MUL, ERR_EXP2, ERR_RECIP, ERR_RSQRT, ERR_SLOTS };

static double max_ulp_error[ERR_SLOTS];
static long range_faults;

typedef struct {
  int sign;
  int exp; /* biased */
  uint32_t man;
} vf_t;

static vf_t vf_split(uint64_t bits) {
  vf_t v;
  v.sign = (int)((bits >> 33) & 1);
  v.exp = (int)((bits >> 23) & 0x3FF);
  v.man = (uint32_t)(bits & 0x7FFFFF);
  return v;
}

static uint64_t vf_join(int sign, int exp, uint32_t man) {
  return ((uint64_t)(sign & 1) << 33) | ((uint64_t)exp << 23) | man;
}

static int vf_is_nan(vf_t v) { return v.exp == VF_EXP_MAX && v.man != 0; }
static int vf_is_inf(vf_t v) { return v.exp == VF_EXP_MAX && v.man == 0; }
static int vf_is_zero(vf_t v) { return v.exp == 0; }
static uint64_t vf_sig(vf_t v) { return (1ull << 23) | v.man; }

/* Value of a finite internal float; every one is exact in long double */
static long double vf_value(vf_t v) {
  if (v.exp == 0) return v.sign ? -0.0L : 0.0L;
  long double x = ldexpl((long double)vf_sig(v), v.exp - VF_BIAS - 23);
  return v.sign ? -x : x;
}

/* ==========================================================================
 * round(): magnitude x 2^scale to the internal float
 * ========================================================================== */
static int msb128(u128 x) {
  int n = -1;
  while (x) {
    x >>= 1;
    n++;
  }
  return n;
}

static uint64_t vf_round(int sign, u128 magnitude, int scale) {
  if (magnitude == 0) return vf_join(sign, 0, 0);
  int top = msb128(magnitude);
  u128 sig;
  if (top > 23) {
    int drop = top - 23;
    sig = magnitude >> drop;
    u128 rest = magnitude - (sig << drop);
    u128 half = (u128)1 << (drop - 1);
    if (rest > half || (rest == half && (sig & 1))) sig++;
    if (sig >> 24) {
      sig >>= 1;
      top++;
    }
  } else {
    sig = magnitude << (23 - top);
  }
  long exponent = (long)top + scale + VF_BIAS;
  if (exponent >= VF_EXP_MAX) return vf_join(sign, VF_EXP_MAX, 0);
  if (exponent <= 0) return vf_join(sign, 0, 0);
  return vf_join(sign, (int)exponent, (uint32_t)(sig & 0x7FFFFF));
}

/* Internal float from a long double that the format holds exactly */
static uint64_t vf_from_exact(long double x) {
  int sign = signbit(x) ? 1 : 0;
  long double magnitude = fabsl(x);
  if (magnitude == 0.0L) return vf_join(sign, 0, 0);
  int exponent;
  long double fraction = frexpl(magnitude, &exponent);
  u128 sig = (u128)ldexpl(fraction, 64);
  return vf_round(sign, sig, exponent - 64);
}

/* Error in units of the last place of the 24-bit significand of exact */
static double ulp_error(uint64_t bits, long double exact) {
  vf_t r = vf_split(bits);
  if (exact == 0.0L) return vf_is_zero(r) ? 0.0 : 1e9;
  int exponent;
  frexpl(fabsl(exact), &exponent);
  long double ulp = ldexpl(1.0L, exponent - 1 - 23);
  return (double)(fabsl(vf_value(r) - exact) / ulp);
}

static void note_error(int slot, double error) {
  if (error > max_ulp_error[slot]) max_ulp_error[slot] = error;
}

/* ==========================================================================
 * Add and multiply
 * ========================================================================== */
uint64_t cmx_fp_ref_add(uint64_t a_bits, uint64_t b_bits) {
  vf_t a = vf_split(a_bits);
  vf_t b = vf_split(b_bits);
  if (vf_is_nan(a) || vf_is_nan(b)) return VF_NAN;
  if (vf_is_inf(a) && vf_is_inf(b) && a.sign != b.sign) return VF_NAN;
  if (vf_is_inf(a)) return vf_join(a.sign, VF_EXP_MAX, 0);
  if (vf_is_inf(b)) return vf_join(b.sign, VF_EXP_MAX, 0);
  if (vf_is_zero(a) && vf_is_zero(b)) return vf_join(a.sign & b.sign, 0, 0);
  if (vf_is_zero(a)) return vf_join(b.sign, b.exp, b.man);
  if (vf_is_zero(b)) return vf_join(a.sign, a.exp, a.man);

  /* Exact sum at the scale of the smaller exponent. An operand more than
     100 binades below the other only decides the sticky bit, so it is
     replaced by one unit at a scale 100 binades below. */
  vf_t hi = a.exp >= b.exp ? a : b;
  vf_t lo = a.exp >= b.exp ? b : a;
  int gap = hi.exp - lo.exp;
  i128 hi_term, lo_term;
  int scale;
  if (gap <= 100) {
    hi_term = (i128)vf_sig(hi) << gap;
    lo_term = (i128)vf_sig(lo);
    scale = lo.exp - VF_BIAS - 23;
  } else {
    hi_term = (i128)vf_sig(hi) << 100;
    lo_term = 1;
    scale = hi.exp - VF_BIAS - 23 - 100;
  }
  if (hi.sign) hi_term = -hi_term;
  if (lo.sign) lo_term = -lo_term;
  i128 total = hi_term + lo_term;
  if (total == 0) return vf_join(0, 0, 0);
  uint64_t result = vf_round(total < 0, (u128)(total < 0 ? -total : total), scale);

  vf_t r = vf_split(result);
  if (gap <= 40 && r.exp != 0 && r.exp != VF_EXP_MAX)
    note_error(ERR_ADD, ulp_error(result, vf_value(a) + vf_value(b)));
  return result;
}

uint64_t cmx_fp_ref_mul(uint64_t a_bits, uint64_t b_bits) {
  vf_t a = vf_split(a_bits);
  vf_t b = vf_split(b_bits);
  int sign = a.sign ^ b.sign;
  if (vf_is_nan(a) || vf_is_nan(b)) return VF_NAN;
  if (vf_is_zero(a) || vf_is_zero(b)) return vf_join(sign, 0, 0);
  if (vf_is_inf(a) || vf_is_inf(b)) return vf_join(sign, VF_EXP_MAX, 0);
  u128 product = (u128)vf_sig(a) * vf_sig(b);
  uint64_t result = vf_round(sign, product, a.exp + b.exp - 2 * VF_BIAS - 46);
  vf_t r = vf_split(result);
  if (r.exp != 0 && r.exp != VF_EXP_MAX)
    note_error(ERR_MUL, ulp_error(result, vf_value(a) * vf_value(b)));
  return result;
}

/* ==========================================================================
 * exp2
 * ========================================================================== */
static const uint64_t exp2_c1 = 2977044472ull;
static const uint64_t exp2_c2 = 1031764991ull;
static const uint64_t exp2_c3 = 238388332ull;

static uint64_t exp2_table(int index) {
  return (uint64_t)llroundl(exp2l(31.0L + index / 64.0L));
}

uint64_t cmx_fp_ref_exp2(uint64_t d_bits) {
  vf_t d = vf_split(d_bits);
  if (vf_is_nan(d)) return VF_NAN;
  if (vf_is_inf(d)) return d.sign ? vf_join(0, 0, 0) : vf_join(0, VF_EXP_MAX, 0);
  if (vf_is_zero(d)) return vf_join(0, VF_BIAS, 0);
  long double x = vf_value(d);
  if (x >= 512.0L) return vf_join(0, VF_EXP_MAX, 0);
  if (x < -510.0L) return vf_join(0, 0, 0);

  int64_t fixed = (int64_t)floorl(ldexpl(x, 30));
  int64_t whole = fixed >= 0 ? fixed / (1ll << 30) : -((-fixed + (1ll << 30) - 1) / (1ll << 30));
  uint64_t fraction = (uint64_t)(fixed - whole * (1ll << 30));
  int index = (int)(fraction >> 24);
  u128 rem = fraction & 0xFFFFFF;
  u128 q3 = (exp2_c3 * rem) >> 30;
  u128 q2 = ((exp2_c2 + q3) * rem) >> 30;
  u128 q1 = ((exp2_c1 + q2) * rem) >> 30;
  u128 z = (u128)exp2_table(index) * (((u128)1 << 32) + q1);
  if (z < ((u128)1 << 63) || z >= ((u128)1 << 64)) range_faults++;
  uint64_t result = vf_round(0, z, (int)whole - 63);

  vf_t r = vf_split(result);
  if (r.exp != 0 && r.exp != VF_EXP_MAX) note_error(ERR_EXP2, ulp_error(result, exp2l(x)));
  return result;
}

/* ==========================================================================
 * Reciprocal and reciprocal square root
 * ========================================================================== */
uint64_t cmx_fp_ref_recip(uint64_t v_bits) {
  vf_t v = vf_split(v_bits);
  if (vf_is_nan(v)) return VF_NAN;
  if (vf_is_zero(v)) return vf_join(v.sign, VF_EXP_MAX, 0);
  if (vf_is_inf(v)) return vf_join(v.sign, 0, 0);
  i128 m = (i128)vf_sig(v);
  int e = v.exp - VF_BIAS;
  int index = (int)((m >> 15) & 0xFF);
  i128 y0 = llroundl(ldexpl(1.0L, 25) / (256.5L + index));
  i128 e1 = ((i128)1 << 41) - m * y0;
  i128 y1 = (y0 * e1) >> 27;
  i128 e2 = (((i128)1 << 54) - m * y1) >> 22;
  i128 y2 = (y1 * e2) >> 29;
  if (e1 <= 0 || e2 <= 0 || y2 <= ((i128)1 << 31) || y2 > ((i128)1 << 32)) range_faults++;
  uint64_t result = vf_round(v.sign, (u128)y2, -e - 32);

  vf_t r = vf_split(result);
  if (r.exp != 0 && r.exp != VF_EXP_MAX) note_error(ERR_RECIP, ulp_error(result, 1.0L / vf_value(v)));
  return result;
}

uint64_t cmx_fp_ref_rsqrt(uint64_t v_bits) {
  vf_t v = vf_split(v_bits);
  if (vf_is_nan(v)) return VF_NAN;
  if (vf_is_zero(v)) return vf_join(0, VF_EXP_MAX, 0);
  if (v.sign) return VF_NAN;
  if (vf_is_inf(v)) return vf_join(0, 0, 0);
  int e = v.exp - VF_BIAS;
  int odd = e & 1;
  i128 x = (i128)vf_sig(v) << odd;
  int h = e - odd;
  int index = (int)(x >> 16);
  i128 y0 = llroundl(ldexpl(1.0L, 17) / sqrtl((index + 0.5L) / 128.0L));
  i128 h0 = 3 * ((i128)1 << 30) - ((x * y0 * y0) >> 27);
  i128 y1 = (y0 * h0) >> 17;
  i128 h1 = 3 * ((i128)1 << 32) - ((x * ((y1 * y1) >> 30)) >> 23);
  i128 y2 = (y1 * h1) >> 32;
  if (h0 <= 0 || h1 <= 0 || y2 <= ((i128)1 << 31) || y2 > ((i128)1 << 32)) range_faults++;
  uint64_t result = vf_round(0, (u128)y2, -h / 2 - 32);

  note_error(ERR_RSQRT, ulp_error(result, 1.0L / sqrtl(vf_value(v))));
  return result;
}

/* ==========================================================================
 * Decode and encode
 * ========================================================================== */
enum { FMT_FP32 = 0, FMT_BF16 = 1, FMT_E4M3 = 2 };

uint64_t cmx_fp_ref_decode(int fmt, uint32_t raw, int flush, int *is_nan, int *is_inf,
                           int *is_subnormal) {
  long double value;
  int sign;
  *is_nan = 0;
  *is_inf = 0;
  *is_subnormal = 0;
  if (fmt == FMT_E4M3) {
    sign = (raw >> 7) & 1;
    int e = (raw >> 3) & 0xF;
    int f = raw & 7;
    if (e == 15 && f == 7) {
      *is_nan = 1;
      return VF_NAN;
    }
    *is_subnormal = e == 0 && f != 0;
    value = e == 0 ? ldexpl(f, -9) : ldexpl(8 + f, e - 10);
  } else {
    union {
      uint32_t u;
      float f;
    } bits;
    bits.u = fmt == FMT_FP32 ? raw : (raw & 0xFFFF) << 16;
    sign = (int)(bits.u >> 31);
    if (isnan(bits.f)) {
      *is_nan = 1;
      return VF_NAN;
    }
    if (isinf(bits.f)) {
      *is_inf = 1;
      return vf_join(sign, VF_EXP_MAX, 0);
    }
    *is_subnormal = fpclassify(bits.f) == FP_SUBNORMAL;
    value = (*is_subnormal && flush) ? 0.0L : (long double)fabsf(bits.f);
  }
  return vf_from_exact(sign ? -value : value);
}

/* Format limits: fraction bits, smallest normal exponent, largest finite */
static void format_limits(int fmt, int *fraction_bits, int *min_exp, long double *largest) {
  if (fmt == FMT_FP32) {
    *fraction_bits = 23;
    *min_exp = -126;
    *largest = ldexpl(2.0L - ldexpl(1.0L, -23), 127);
  } else if (fmt == FMT_BF16) {
    *fraction_bits = 7;
    *min_exp = -126;
    *largest = ldexpl(2.0L - ldexpl(1.0L, -7), 127);
  } else {
    *fraction_bits = 3;
    *min_exp = -6;
    *largest = 448.0L;
  }
}

uint32_t cmx_fp_ref_encode(int fmt, uint64_t value_bits, int *saturated) {
  vf_t v = vf_split(value_bits);
  int fraction_bits, min_exp;
  long double largest;
  format_limits(fmt, &fraction_bits, &min_exp, &largest);
  int width = fmt == FMT_FP32 ? 32 : fmt == FMT_BF16 ? 16 : 8;
  uint32_t sign_bit = (uint32_t)v.sign << (width - 1);
  int bias = fmt == FMT_E4M3 ? 7 : 127;
  *saturated = 0;

  if (vf_is_nan(v)) return fmt == FMT_FP32 ? 0x7FC00000u : fmt == FMT_BF16 ? 0x7FC0u : 0x7Fu;

  long double magnitude = vf_is_inf(v) ? INFINITY : fabsl(vf_value(v));
  long double rounded = 0.0L;
  if (magnitude != 0.0L && !isinf(magnitude)) {
    int exponent;
    frexpl(magnitude, &exponent);
    int unit_exp = (exponent - 1 < min_exp ? min_exp : exponent - 1) - fraction_bits;
    /* the quotient holds at most 24 significant bits, so rintl is exact
       rounding to nearest even */
    rounded = ldexpl(rintl(ldexpl(magnitude, -unit_exp)), unit_exp);
  }
  if (isinf(magnitude) || rounded > largest) {
    *saturated = 1;
    rounded = largest;
  }
  if (rounded == 0.0L) return sign_bit;

  int exponent;
  frexpl(rounded, &exponent);
  uint32_t code;
  if (exponent - 1 < min_exp) {
    code = (uint32_t)ldexpl(rounded, fraction_bits - min_exp);
  } else {
    uint32_t fraction = (uint32_t)(ldexpl(rounded, fraction_bits - (exponent - 1)) -
                                   ldexpl(1.0L, fraction_bits));
    code = ((uint32_t)(exponent - 1 + bias) << fraction_bits) | fraction;
  }
  return sign_bit | code;
}

/* ==========================================================================
 * Ceiling and fixed point
 * ========================================================================== */
uint64_t cmx_fp_ref_ceil(uint64_t t_bits) {
  vf_t t = vf_split(t_bits);
  if (vf_is_nan(t)) return VF_NAN;
  if (vf_is_inf(t)) return vf_join(t.sign, VF_EXP_MAX, 0);
  if (vf_is_zero(t)) return 0;
  long double c = ceill(vf_value(t));
  if (c == 0.0L) return 0;
  return vf_from_exact(c);
}

int64_t cmx_fp_ref_to_fixed(uint64_t v_bits, int scale) {
  vf_t v = vf_split(v_bits);
  if (vf_is_zero(v)) return 0;
  long double magnitude = floorl(ldexpl(fabsl(vf_value(v)), 40 - scale));
  int64_t term = (int64_t)magnitude;
  return v.sign ? -term : term;
}

uint64_t cmx_fp_ref_from_fixed(int64_t sum, int scale) {
  if (sum == 0) return 0;
  u128 magnitude = sum < 0 ? (u128)(-(i128)sum) : (u128)sum;
  return vf_round(sum < 0, magnitude, scale - 40);
}

/* ==========================================================================
 * Statistics
 * ========================================================================== */
double cmx_fp_ref_max_error(int slot) {
  return slot >= 0 && slot < ERR_SLOTS ? max_ulp_error[slot] : -1.0;
}

int cmx_fp_ref_range_faults(void) { return (int)range_faults; }

#ifdef __cplusplus
}
#endif
