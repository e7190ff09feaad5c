// ============================================================================
// cmx_vec_stats_ref.c : statistics pass reference for the unit testbench
// ============================================================================
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

typedef unsigned __int128 u128;
typedef __int128 i128;

// ============================================================================
// Internal float: sign, 10-bit biased exponent, 23-bit fraction
// ============================================================================
#define VF_BIAS 511
#define VF_EXP_MAX 1023
#define SUM_FRAC 40
#define RISE_MAX 63

typedef struct {
  int sign;
  int exp;
  uint32_t man;
} vf_t;

static uint64_t vf_bits(vf_t v) {
  return ((uint64_t)v.sign << 33) | ((uint64_t)v.exp << 23) | v.man;
}

static vf_t vf_make(int sign, int exp, uint32_t man) {
  vf_t v = {sign, exp, man};
  return v;
}

static vf_t vf_zero(int sign) { return vf_make(sign, 0, 0); }
static vf_t vf_inf(int sign) { return vf_make(sign, VF_EXP_MAX, 0); }
static vf_t vf_nan(void) { return vf_make(0, VF_EXP_MAX, 0x400000); }
static int vf_is_zero(vf_t v) { return v.exp == 0; }
static int vf_is_inf(vf_t v) { return v.exp == VF_EXP_MAX && v.man == 0; }
static int vf_is_nan(vf_t v) { return v.exp == VF_EXP_MAX && v.man != 0; }
static uint32_t vf_sig(vf_t v) { return (1u << 23) | v.man; }
static int vf_unbiased(vf_t v) { return v.exp - VF_BIAS; }
static vf_t vf_neg(vf_t v) { v.sign = !v.sign; return v; }

static int msb128(u128 x) {
  int p = -1;
  while (x) {
    x >>= 1;
    p++;
  }
  return p;
}

// round(mag 2^scale) to a 24-bit significand, ties to even, then the range
static vf_t vf_round(int sign, u128 mag, int scale) {
  if (mag == 0) return vf_zero(sign);
  int p = msb128(mag);
  u128 sig;
  if (p > 23) {
    int shift = p - 23;
    sig = mag >> shift;
    u128 rem = mag & (((u128)1 << shift) - 1);
    u128 half = (u128)1 << (shift - 1);
    if (rem > half || (rem == half && (sig & 1))) sig++;
    if (sig == ((u128)1 << 24)) {
      sig >>= 1;
      p++;
    }
  } else {
    sig = mag << (23 - p);
  }
  int biased = p + scale + VF_BIAS;
  if (biased >= VF_EXP_MAX) return vf_inf(sign);
  if (biased <= 0) return vf_zero(sign);
  return vf_make(sign, biased, (uint32_t)sig & 0x7FFFFF);
}

static double vf_to_double(vf_t v) {
  if (vf_is_zero(v)) return v.sign ? -0.0 : 0.0;
  double d = ldexp((double)vf_sig(v), vf_unbiased(v) - 23);
  return v.sign ? -d : d;
}

// ============================================================================
// Add and multiply
// ============================================================================
static vf_t vf_mul(vf_t a, vf_t b) {
  int sign = a.sign ^ b.sign;
  if (vf_is_nan(a) || vf_is_nan(b)) return vf_nan();
  if (vf_is_inf(a) || vf_is_inf(b)) {
    if (vf_is_zero(a) || vf_is_zero(b)) return vf_zero(sign);
    return vf_inf(sign);
  }
  if (vf_is_zero(a) || vf_is_zero(b)) return vf_zero(sign);
  u128 prod = (u128)vf_sig(a) * vf_sig(b);
  return vf_round(sign, prod, vf_unbiased(a) + vf_unbiased(b) - 46);
}

static vf_t vf_add(vf_t a, vf_t b) {
  if (vf_is_nan(a) || vf_is_nan(b)) return vf_nan();
  if (vf_is_inf(a) && vf_is_inf(b)) return a.sign == b.sign ? a : vf_nan();
  if (vf_is_inf(a)) return a;
  if (vf_is_inf(b)) return b;
  if (vf_is_zero(a) && vf_is_zero(b)) return vf_zero(a.sign && b.sign);
  if (vf_is_zero(a)) return b;
  if (vf_is_zero(b)) return a;
  vf_t hi = a, lo = b;
  if (vf_unbiased(b) > vf_unbiased(a)) {
    hi = b;
    lo = a;
  }
  int diff = vf_unbiased(hi) - vf_unbiased(lo);
  i128 x, y;
  int scale;
  if (diff <= 100) {
    x = (i128)vf_sig(hi) << diff;
    y = (i128)vf_sig(lo);
    scale = vf_unbiased(lo) - 23;
  } else {
    // The small operand only decides the direction past the last bit
    x = (i128)vf_sig(hi) << 60;
    y = 1;
    scale = vf_unbiased(hi) - 23 - 60;
  }
  if (hi.sign) x = -x;
  if (lo.sign) y = -y;
  i128 sum = x + y;
  if (sum == 0) return vf_zero(0);
  return sum < 0 ? vf_round(1, (u128)(-sum), scale) : vf_round(0, (u128)sum, scale);
}

static vf_t vf_sub(vf_t a, vf_t b) { return vf_add(a, vf_neg(b)); }

// Least integer at or above t, -0 as +0
static vf_t vf_ceil(vf_t t) {
  if (vf_is_nan(t) || vf_is_inf(t)) return t;
  if (vf_is_zero(t)) return vf_zero(0);
  int e = vf_unbiased(t);
  if (e >= 23) return t;
  if (e < 0) return t.sign ? vf_zero(0) : vf_make(0, VF_BIAS, 0);
  uint32_t sig = vf_sig(t);
  uint32_t mask = (1u << (23 - e)) - 1;
  if ((sig & mask) == 0) return t;
  uint32_t truncated = sig & ~mask;
  if (t.sign) return vf_round(1, truncated, e - 23);
  return vf_round(0, (u128)truncated + (mask + 1), e - 23);
}

// ============================================================================
// exp2, reciprocal and reciprocal square root
// ============================================================================
static int64_t floor_div_pow2(i128 x, int k) {
  if (k > 120) return x < 0 ? -1 : 0;
  if (x >= 0) return (int64_t)(x >> k);
  return -(int64_t)(((-x) + (((i128)1 << k) - 1)) >> k);
}

static uint64_t table_exp2[64];
static uint64_t table_recip[256];
static uint64_t table_rsqrt[512];

static void build_tables(void) {
  for (int i = 0; i < 64; i++) {
    long double v = ldexpl(exp2l((long double)i / 64.0L), 31);
    long double r = floorl(v + 0.5L);
    if (fabsl(v - floorl(v) - 0.5L) < 1e-6L) {
      fprintf(stderr, "FAIL cmx_vec_stats_ref: exp2 table entry %d near a tie\n", i);
      exit(1);
    }
    table_exp2[i] = (uint64_t)r;
  }
  for (int i = 0; i < 256; i++) {
    // 2^25 / (256 + i + 0.5) = 2^26 / q, rounded; q is odd so no tie
    uint64_t q = 513 + 2 * (uint64_t)i;
    table_recip[i] = (((uint64_t)1 << 27) + q) / (2 * q);
  }
  for (int i = 128; i < 512; i++) {
    // 2^17 / sqrt((i + 0.5) / 128) = 2^21 / sqrt(q), rounded
    uint64_t q = 2 * (uint64_t)i + 1;
    uint64_t y = (uint64_t)floorl(ldexpl(1.0L, 21) / sqrtl((long double)q) + 0.5L);
    for (int step = 0; step < 4; step++) {
      u128 lower = (u128)(2 * y - 1) * (2 * y - 1) * q;
      u128 upper = (u128)(2 * y + 1) * (2 * y + 1) * q;
      u128 target = (u128)1 << 44;
      if (lower > target) y--;
      else if (upper <= target) y++;
    }
    table_rsqrt[i] = y;
  }
}

static vf_t vf_exp2(vf_t d) {
  static const uint64_t c1 = 2977044472u, c2 = 1031764991u, c3 = 238388332u;
  if (vf_is_nan(d)) return vf_nan();
  if (vf_is_inf(d)) return d.sign ? vf_zero(0) : vf_inf(0);
  if (vf_is_zero(d)) return vf_make(0, VF_BIAS, 0);
  double value = vf_to_double(d);
  if (value >= 512.0) return vf_inf(0);
  if (value < -510.0) return vf_zero(0);
  int shift = vf_unbiased(d) + 7;
  i128 big = d.sign ? -(i128)vf_sig(d) : (i128)vf_sig(d);
  int64_t fixed = shift >= 0 ? (int64_t)(big << shift) : floor_div_pow2(big, -shift);
  int64_t n = floor_div_pow2(fixed, 30);
  uint64_t f = (uint64_t)(fixed - n * ((int64_t)1 << 30));
  uint64_t index = f >> 24;
  uint64_t rem = f & 0xFFFFFF;
  uint64_t q3 = (c3 * rem) >> 30;
  uint64_t q2 = ((c2 + q3) * rem) >> 30;
  uint64_t q1 = ((c1 + q2) * rem) >> 30;
  u128 z = (u128)table_exp2[index] * (((uint64_t)1 << 32) + q1);
  u128 sig = z >> 40;
  u128 low = z & (((u128)1 << 40) - 1);
  u128 half = (u128)1 << 39;
  if (low > half || (low == half && (sig & 1))) sig++;
  if (sig == ((u128)1 << 24)) {
    sig = (u128)1 << 23;
    n++;
  }
  if (n >= 512) return vf_inf(0);
  if (n < -510) return vf_zero(0);
  return vf_make(0, (int)n + VF_BIAS, (uint32_t)sig & 0x7FFFFF);
}

// Step 4 of the reciprocal: Y2 in (2^31, 2^32] to a significand
static vf_t newton_round(int sign, uint64_t y2, int exp_if_top, int exp_otherwise) {
  int shift = y2 >= ((uint64_t)1 << 32) ? 9 : 8;
  int exp = y2 >= ((uint64_t)1 << 32) ? exp_if_top : exp_otherwise;
  uint64_t sig = y2 >> shift;
  uint64_t low = y2 & ((1u << shift) - 1);
  uint64_t half = 1u << (shift - 1);
  if (low > half || (low == half && (sig & 1))) sig++;
  if (sig == ((uint64_t)1 << 24)) {
    sig >>= 1;
    exp++;
  }
  int biased = exp + VF_BIAS;
  if (biased >= VF_EXP_MAX) return vf_inf(sign);
  if (biased <= 0) return vf_zero(sign);
  return vf_make(sign, biased, (uint32_t)sig & 0x7FFFFF);
}

static vf_t vf_recip(vf_t v) {
  if (vf_is_nan(v)) return vf_nan();
  if (vf_is_zero(v)) return vf_inf(v.sign);
  if (vf_is_inf(v)) return vf_zero(v.sign);
  i128 m = vf_sig(v);
  int e = vf_unbiased(v);
  i128 y0 = (i128)table_recip[(m >> 15) & 255];
  i128 e1 = ((i128)1 << 41) - m * y0;
  i128 y1 = floor_div_pow2(y0 * e1, 27);
  i128 e2 = floor_div_pow2(((i128)1 << 54) - m * y1, 22);
  i128 y2 = floor_div_pow2(y1 * e2, 29);
  return newton_round(v.sign, (uint64_t)y2, -e, -e - 1);
}

static vf_t vf_rsqrt(vf_t v) {
  if (vf_is_nan(v)) return vf_nan();
  if (vf_is_zero(v)) return vf_inf(0);
  if (v.sign) return vf_nan();
  if (vf_is_inf(v)) return vf_zero(0);
  int e = vf_unbiased(v);
  i128 x = vf_sig(v);
  int h = e;
  if (e & 1) {
    x *= 2;
    h = e - 1;
  }
  i128 y0 = (i128)table_rsqrt[x >> 16];
  i128 h0 = ((i128)3 << 30) - floor_div_pow2(x * y0 * y0, 27);
  i128 y1 = floor_div_pow2(y0 * h0, 17);
  i128 h1 = ((i128)3 << 32) - floor_div_pow2(x * floor_div_pow2(y1 * y1, 30), 23);
  i128 y2 = floor_div_pow2(y1 * h1, 32);
  return newton_round(0, (uint64_t)y2, -h / 2, -h / 2 - 1);
}

// ============================================================================
// Fixed point
// ============================================================================
// sign(v) floor(|v| 2^(40 - scale))
static int64_t vf_term(vf_t v, int scale) {
  if (vf_is_zero(v)) return 0;
  int shift = vf_unbiased(v) - 23 + SUM_FRAC - scale;
  u128 mag = vf_sig(v);
  if (shift >= 0) mag <<= shift;
  else mag = (-shift >= 64) ? 0 : mag >> -shift;
  return v.sign ? -(int64_t)mag : (int64_t)mag;
}

static int64_t shift_floor(int64_t a, int rise) {
  if (rise >= 63) return a < 0 ? -1 : 0;
  return floor_div_pow2(a, rise);
}

// ============================================================================
// Decode
// ============================================================================
enum { FMT_FP32 = 0, FMT_BF16 = 1, FMT_E4M3 = 2 };
enum { CLS_NUM, CLS_NAN, CLS_WZERO };

typedef struct {
  vf_t value;
  int nan;
  int inf;
  int subnormal;
} decoded_t;

static decoded_t decode(int fmt, uint32_t raw, int flush) {
  decoded_t out = {vf_zero(0), 0, 0, 0};
  if (fmt == FMT_BF16) raw <<= 16;
  if (fmt == FMT_FP32 || fmt == FMT_BF16) {
    int sign = raw >> 31;
    int exp = (raw >> 23) & 0xFF;
    uint32_t man = raw & 0x7FFFFF;
    if (exp == 0xFF) {
      out.nan = man != 0;
      out.inf = man == 0;
      out.value = man ? vf_nan() : vf_inf(sign);
    } else if (exp == 0) {
      out.subnormal = man != 0;
      out.value = (flush || man == 0) ? vf_zero(sign) : vf_round(sign, man, -149);
    } else {
      out.value = vf_make(sign, exp - 127 + VF_BIAS, man);
    }
  } else {
    int sign = (raw >> 7) & 1;
    int exp = (raw >> 3) & 0xF;
    uint32_t man = raw & 7;
    if (exp == 0xF && man == 7) {
      out.nan = 1;
      out.value = vf_nan();
    } else if (exp == 0) {
      out.subnormal = man != 0;
      out.value = vf_round(sign, man, -9);
    } else {
      out.value = vf_make(sign, exp - 7 + VF_BIAS, man << 20);
    }
  }
  return out;
}

// ============================================================================
// Command and row state
// ============================================================================
enum { OP_SOFTMAX = 1, OP_LAYERNORM = 2, OP_RMSNORM = 3 };

#define LANES 16

typedef struct {
  int took;
  double k;  // SOFTMAX ceiling, an integer held exactly
  int scale;  // norm scale
  int64_t sum;
} acc_t;

static struct {
  int op;
  int fmt;
  int zero_policy;
  vf_t scale;
  vf_t eps;
  vf_t inv_len;
  int lanes;
} cmd;

static struct {
  int index;
  int err;
  int nan_row;
  int nans;
  int subnormals;
  int zeroed;
  vf_t x0;
  acc_t acc[2][LANES];
} row;

static int tables_built;

void stats_ref_command(int op, int fmt, int nan_policy, int scale_bits, int eps_bits, int len) {
  if (!tables_built) {
    build_tables();
    tables_built = 1;
  }
  cmd.op = op;
  cmd.fmt = fmt;
  cmd.zero_policy = nan_policy;
  cmd.scale = decode(FMT_FP32, (uint32_t)scale_bits, 0).value;
  cmd.eps = decode(FMT_FP32, (uint32_t)eps_bits, 0).value;
  cmd.inv_len = vf_recip(vf_round(0, (u128)len, 0));
  cmd.lanes = fmt == FMT_FP32 ? 8 : 16;
}

void stats_ref_row_start(void) {
  memset(&row, 0, sizeof(row));
}

// An integer-valued double, held exactly, to the internal float
static vf_t vf_from_integer(double k) {
  int exp;
  if (k == 0) return vf_zero(0);
  double frac = frexp(fabs(k), &exp);
  return vf_round(k < 0, (u128)ldexp(frac, 53), exp - 53);
}

// A rise between two integer ceilings, exact below 63
static int ceiling_rise(double high, double low) {
  double gap = high - low;
  return gap >= RISE_MAX ? RISE_MAX : (int)gap;
}

static void add_norm_term(acc_t *acc, vf_t v) {
  if (vf_is_zero(v)) return;
  int kv = vf_unbiased(v) + 1;
  int rise = 0;
  if (!acc->took) {
    acc->scale = kv;
    acc->sum = 0;
  } else if (kv > acc->scale) {
    rise = kv - acc->scale > RISE_MAX ? RISE_MAX : kv - acc->scale;
    acc->scale = kv;
  }
  acc->sum = shift_floor(acc->sum, rise) + vf_term(v, acc->scale);
  acc->took = 1;
}

// Element j of the row, in increasing j. err marks an element of a beat
// read with an error.
void stats_ref_element(int j, int raw, int err) {
  if (err) {
    row.err = 1;
    return;
  }
  decoded_t in = decode(cmd.fmt, (uint32_t)raw, 1);
  vf_t x = in.value;
  int softmax = cmd.op == OP_SOFTMAX;
  int nan_class = in.nan || (in.inf && (!softmax || in.value.sign == cmd.scale.sign));
  int cls = CLS_NUM;
  row.subnormals += in.subnormal;
  if (nan_class) {
    row.nans++;
    if (cmd.zero_policy) {
      row.zeroed = 1;
      if (softmax) cls = CLS_WZERO;
      else x = vf_zero(0);
    } else {
      cls = CLS_NAN;
      row.nan_row = 1;
    }
  } else if (in.inf) {
    cls = CLS_WZERO;
  }
  if (j == 0) row.x0 = x;
  if (cls != CLS_NUM) return;

  int lane = j % cmd.lanes;
  if (softmax) {
    acc_t *acc = &row.acc[0][lane];
    vf_t t = vf_mul(x, cmd.scale);
    double ceiling = vf_to_double(vf_ceil(t));
    int rise = 0;
    if (!acc->took) {
      acc->k = ceiling;
      acc->sum = 0;
    } else if (ceiling > acc->k) {
      rise = ceiling_rise(ceiling, acc->k);
      acc->k = ceiling;
    }
    vf_t e = vf_exp2(vf_sub(t, vf_from_integer(acc->k)));
    acc->sum = shift_floor(acc->sum, rise) + vf_term(e, 0);
    acc->took = 1;
  } else {
    vf_t d = cmd.op == OP_LAYERNORM ? vf_sub(x, row.x0) : x;
    if (cmd.op == OP_LAYERNORM) add_norm_term(&row.acc[0][lane], d);
    add_norm_term(&row.acc[1][lane], vf_mul(d, d));
  }
}

// Exact lane combine of one accumulator
static vf_t combine(int channel, double *k_out, int *any) {
  int softmax = cmd.op == OP_SOFTMAX;
  double k_max = 0;
  int scale_max = 0;
  *any = 0;
  for (int l = 0; l < LANES; l++) {
    acc_t *acc = &row.acc[channel][l];
    if (!acc->took) continue;
    if (!*any || (softmax ? acc->k > k_max : acc->scale > scale_max)) {
      k_max = acc->k;
      scale_max = acc->scale;
    }
    *any = 1;
  }
  i128 total = 0;
  for (int l = 0; l < LANES; l++) {
    acc_t *acc = &row.acc[channel][l];
    if (!acc->took) continue;
    int rise = softmax ? ceiling_rise(k_max, acc->k)
                       : (scale_max - acc->scale > RISE_MAX ? RISE_MAX : scale_max - acc->scale);
    total += shift_floor(acc->sum, rise);
  }
  *k_out = k_max;
  if (!*any) return vf_zero(0);
  int scale = softmax ? 0 : scale_max;
  return total < 0 ? vf_round(1, (u128)(-total), scale - SUM_FRAC)
                   : vf_round(0, (u128)total, scale - SUM_FRAC);
}

// Row statistics as the statistics FIFO holds them
void stats_ref_row_end(int *err, int *nan_row, int *empty, long long *a, long long *b, int *nans,
                       int *subnormals, int *zeroed) {
  double k;
  int any;
  *err = row.err;
  *nan_row = row.nan_row;
  *nans = row.nans;
  *subnormals = row.subnormals;
  *zeroed = row.zeroed;
  *empty = 0;
  if (cmd.op == OP_SOFTMAX) {
    vf_t s = combine(0, &k, &any);

    vf_t k_vf = any ? vf_from_integer(k) : vf_zero(0);
    *empty = !any && !row.nan_row && !row.err;
    *a = (long long)vf_bits(k_vf);
    *b = (long long)vf_bits(vf_recip(s));
    return;
  }
  int any_second;
  double unused;
  vf_t s1 = cmd.op == OP_LAYERNORM ? combine(0, &unused, &any) : vf_zero(0);
  vf_t s2 = combine(1, &unused, &any_second);
  vf_t m1 = vf_mul(s1, cmd.inv_len);
  vf_t mean = vf_add(row.x0, m1);
  vf_t m2 = vf_mul(s2, cmd.inv_len);
  vf_t var;
  if (cmd.op == OP_LAYERNORM) {
    var = vf_sub(m2, vf_mul(m1, m1));
    if (var.sign || vf_is_zero(var)) var = vf_zero(0);
  } else {
    var = m2;
  }
  vf_t r = vf_rsqrt(vf_add(var, cmd.eps));
  *a = (long long)vf_bits(cmd.op == OP_LAYERNORM ? mean : vf_zero(0));
  *b = (long long)vf_bits(r);
}

#ifdef __cplusplus
}
#endif
