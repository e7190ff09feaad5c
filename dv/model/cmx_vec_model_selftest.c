/* ==========================================================================
 * cmx_vec_model_selftest.c : checks of the vector unit reference model
 * ========================================================================== */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cmx_vec_model.h"

#define RING   0x0000u
#define X_BASE 0x0100u
#define Y_BASE 0x0400u
#define P_BASE 0x0800u

enum {
  FP32 = 0,
  BF16 = 1,
  E4M3 = 2
};

enum {
  SOFTMAX   = 1,
  LAYERNORM = 2,
  RMSNORM   = 3
};

static int passed;
static int failed;

/* TE[i] = round(2^(i / 64) 2^31), from a 60-digit decimal evaluation */
static const uint32_t te_expected[64] = {
    2147483648u, 2170868212u, 2194507417u, 2218404036u, 2242560872u, 2266980759u,
    2291666561u, 2316621173u, 2341847524u, 2367348571u, 2393127307u, 2419186755u,
    2445529972u, 2472160047u, 2499080105u, 2526293303u, 2553802834u, 2581611923u,
    2609723834u, 2638141863u, 2666869345u, 2695909648u, 2725266179u, 2754942382u,
    2784941738u, 2815267765u, 2845924021u, 2876914102u, 2908241642u, 2939910317u,
    2971923842u, 3004285971u, 3037000500u, 3070071267u, 3103502151u, 3137297074u,
    3171459999u, 3205994934u, 3240905930u, 3276197082u, 3311872529u, 3347936457u,
    3384393094u, 3421246719u, 3458501653u, 3496162267u, 3534232978u, 3572718252u,
    3611622603u, 3650950594u, 3690706840u, 3730896002u, 3771522796u, 3812591987u,
    3854108391u, 3896076880u, 3938502376u, 3981389855u, 4024744348u, 4068570940u,
    4112874773u, 4157661043u, 4202935003u, 4248701965u};

/* ==========================================================================
 * Helpers
 * ========================================================================== */
static void check(const char *name, long long seen, long long expected)
{
  if (seen == expected) {
    passed++;
    return;
  }
  failed++;
  printf("FAIL %s: expected 0x%llx seen 0x%llx\n", name, expected, seen);
}

static void check_true(const char *name, int condition)
{
  if (condition) {
    passed++;
    return;
  }
  failed++;
  printf("FAIL %s\n", name);
}

static uint64_t rng_state = 0x9E3779B97F4A7C15ull;

static uint64_t rng(void)
{
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return rng_state;
}

/* Internal float from sign, unbiased exponent and 24-bit significand */
static uint64_t vf(int sign, int exp, uint32_t sig)
{
  return ((uint64_t)sign << 33) | ((uint64_t)(exp + 511) << 23) | (sig & 0x7FFFFFu);
}

static uint64_t vf_of_float(float value)
{
  int      exp;
  uint32_t sig;
  float    fraction;

  if (value == 0.0f)
    return signbit(value) ? (1ull << 33) : 0;
  fraction = frexpf(fabsf(value), &exp);
  sig = (uint32_t)ldexpf(fraction, 24);
  return vf(value < 0, exp - 1, sig);
}

static long double vf_value(uint64_t bits)
{
  int      sign = (int)((bits >> 33) & 1);
  int      biased = (int)((bits >> 23) & 0x3FF);
  uint32_t sig = (uint32_t)(bits & 0x7FFFFF) | 0x800000u;
  long double value;

  if (biased == 0)
    return sign ? -0.0L : 0.0L;
  if (biased == 1023)
    return (bits & 0x7FFFFF) ? NAN : (sign ? -INFINITY : INFINITY);
  value = ldexpl((long double)sig, biased - 511 - 23);
  return sign ? -value : value;
}

/* Error in units of the last place of the 24-bit significand of the exact value */
static long double ulp_error(uint64_t seen, long double exact)
{
  int exp;

  frexpl(fabsl(exact), &exp);
  return fabsl(vf_value(seen) - exact) / ldexpl(1.0L, exp - 24);
}

static void poke_words(unsigned beat, const uint32_t *words)
{
  svBitVecVal data[8];
  int         w;

  for (w = 0; w < 8; w++)
    data[w] = words[w];
  cmx_spad_poke((int)beat, data);
}

static void poke_bytes(unsigned beat, const uint8_t *bytes, unsigned count)
{
  svBitVecVal data[8];
  unsigned    y;

  while (count) {
    unsigned chunk = count > 32 ? 32 : count;

    cmx_spad_peek_golden((int)beat, data);
    for (y = 0; y < chunk; y++) {
      data[y / 4] &= ~(0xFFu << (8 * (y % 4)));
      data[y / 4] |= (svBitVecVal)bytes[y] << (8 * (y % 4));
    }
    cmx_spad_poke((int)beat, data);
    bytes += chunk;
    count -= chunk;
    beat++;
  }
}

static uint32_t golden_element(unsigned beat, unsigned index, unsigned bytes)
{
  svBitVecVal data[8];
  uint32_t    value = 0;
  unsigned    y;

  for (y = 0; y < bytes; y++) {
    unsigned offset = index * bytes + y;

    cmx_spad_peek_golden((int)(beat + offset / 32), data);
    value |= ((data[(offset % 32) / 4] >> (8 * (offset % 4))) & 0xFFu) << (8 * y);
  }
  return value;
}

typedef struct {
  unsigned opcode;
  unsigned in_fmt;
  unsigned out_fmt;
  unsigned policy;
  unsigned in_place;
  unsigned causal;
  int      offset;
  unsigned rows;
  unsigned len;
  unsigned x_base;
  unsigned x_stride;
  unsigned y_base;
  unsigned y_stride;
  unsigned p_base;
  uint32_t scale;
  uint32_t eps;
} cmd_t;

static void cmd_words(const cmd_t *cmd, uint32_t *w)
{
  w[0] = cmd->opcode | (cmd->in_fmt << 4) | (cmd->out_fmt << 6) | (cmd->policy << 8) |
         (cmd->in_place << 9) | (cmd->causal << 11) |
         (((uint32_t)cmd->offset & 0x3FFFFu) << 14);
  w[1] = cmd->rows;
  w[2] = cmd->len;
  w[3] = cmd->x_base | (cmd->x_stride << 16);
  w[4] = cmd->y_base | (cmd->y_stride << 16);
  w[5] = cmd->p_base;
  w[6] = cmd->scale;
  w[7] = cmd->eps;
}

static cmd_t cmd_default(unsigned opcode, unsigned rows, unsigned len)
{
  cmd_t cmd;

  memset(&cmd, 0, sizeof cmd);
  cmd.opcode   = opcode;
  cmd.in_fmt   = BF16;
  cmd.out_fmt  = BF16;
  cmd.rows     = rows;
  cmd.len      = len;
  cmd.x_base   = X_BASE;
  cmd.x_stride = (len * 4 + 31) / 32;
  cmd.y_base   = Y_BASE;
  cmd.y_stride = (len * 4 + 31) / 32;
  cmd.p_base   = opcode == SOFTMAX ? 0 : P_BASE;
  cmd.scale    = opcode == SOFTMAX ? 0x3F800000u : 0;
  return cmd;
}

static uint32_t run_words(const uint32_t *words, int slot, uint32_t *entry)
{
  svBitVecVal out[4];
  int         code;
  int         w;

  poke_words(RING + (unsigned)slot, words);
  code = cmx_vec_model_exec((int)RING, slot, out);
  check("exec returns the code", code, out[0] & 0xFF);
  for (w = 0; w < 4; w++)
    entry[w] = out[w];
  return out[0] & 0xFF;
}

static uint32_t run(const cmd_t *cmd, int slot, uint32_t *entry)
{
  uint32_t words[8];

  cmd_words(cmd, words);
  return run_words(words, slot, entry);
}

/* ==========================================================================
 * Tables
 * ========================================================================== */
static void test_tables(void)
{
  int errors = 0;
  int i;

  for (i = 0; i < 64; i++)
    errors += cmx_vf_table(0, i) != te_expected[i];
  check("TE table", errors, 0);

  errors = 0;
  for (i = 0; i < 256; i++) {
    double exact = 33554432.0 / (256.0 + i + 0.5);

    errors += cmx_vf_table(1, i) != (uint32_t)floor(exact + 0.5);
  }
  check("TR table", errors, 0);

  errors = 0;
  for (i = 128; i < 512; i++) {
    long double exact = 131072.0L / sqrtl(((long double)i + 0.5L) / 128.0L);

    errors += cmx_vf_table(2, i) != (uint32_t)floorl(exact + 0.5L);
  }
  check("TS table", errors, 0);
}

/* ==========================================================================
 * Arithmetic units against exact arithmetic
 * ========================================================================== */
static void test_add_mul(void)
{
  int errors = 0;
  int n;

  /* Operands within 38 binary places sum exactly in a long double, and the
     float conversion then rounds to nearest even at 24 bits. Products below
     the FP32 normal range would round twice and are skipped. */
  for (n = 0; n < 200000; n++) {
    int      ea = (int)(rng() % 100) - 50;
    int      eb = ea - (int)(rng() % 39);
    uint64_t a = vf((int)(rng() & 1), ea, (uint32_t)rng() | 0x800000u);
    uint64_t b = vf((int)(rng() & 1), eb, (uint32_t)rng() | 0x800000u);
    float    sum = (float)(vf_value(a) + vf_value(b));
    float    product = (float)(vf_value(a) * vf_value(b));

    if (n & 1) {
      uint64_t swap = a;

      a = b;
      b = swap;
    }
    if (sum == 0.0f)
      sum = 0.0f;
    errors += cmx_vf_add(a, b) != vf_of_float(sum);
    if (fabsf(product) >= ldexpf(1.0f, -126))
      errors += cmx_vf_mul(a, b) != vf_of_float(product);
  }
  check("add and multiply round to nearest even", errors, 0);

  /* special operands */
  {
    uint64_t pos_inf = 1023ull << 23;
    uint64_t neg_inf = pos_inf | (1ull << 33);
    uint64_t nan = pos_inf | 0x400000u;
    uint64_t neg_zero = 1ull << 33;
    uint64_t one = vf(0, 0, 0x800000u);

    check("inf + -inf", cmx_vf_add(pos_inf, neg_inf), nan);
    check("inf + 1", cmx_vf_add(pos_inf, one), pos_inf);
    check("-0 + -0", cmx_vf_add(neg_zero, neg_zero), neg_zero);
    check("-0 + +0", cmx_vf_add(neg_zero, 0), 0);
    check("1 - 1", cmx_vf_add(one, one | (1ull << 33)), 0);
    check("0 x inf", cmx_vf_mul(0, pos_inf), 0);
    check("-0 x inf", cmx_vf_mul(neg_zero, pos_inf), neg_zero);
    check("-1 x inf", cmx_vf_mul(one | (1ull << 33), pos_inf), neg_inf);
    check("NaN x 0", cmx_vf_mul(nan, 0), nan);
    check("overflow", cmx_vf_mul(vf(0, 300, 0x800000u), vf(0, 212, 0x800000u)), pos_inf);
    check("largest", cmx_vf_mul(vf(0, 300, 0xFFFFFFu), vf(0, 211, 0x800000u)),
          vf(0, 511, 0xFFFFFFu));
    check("underflow", cmx_vf_mul(vf(1, -300, 0x800000u), vf(0, -211, 0x800000u)), neg_zero);
    check("smallest", cmx_vf_mul(vf(0, -300, 0x800000u), vf(0, -210, 0x800000u)),
          vf(0, -510, 0x800000u));
    check("far operand", cmx_vf_add(vf(0, 200, 0x800000u), vf(1, -200, 0x800000u)),
          vf(0, 200, 0x800000u));
    check("far operand below a power of two",
          cmx_vf_add(vf(0, 200, 0x800001u), vf(1, -200, 0x800000u)), vf(0, 200, 0x800001u));
  }
}

static void test_exp2_bound(void)
{
  /* the worst arguments found by a search over small negative d */
  static const uint64_t known[2] = {0x2F7F4E205ull, 0x2F330000Dull};
  long double           worst = 0;
  long double           worst_exact_floor = 0;
  int                   n;

  for (n = 0; n < 400000 + 2; n++) {
    int         exp = (int)(rng() % 40) - 30;
    uint64_t    d = n < 2 ? known[n] : vf(1, exp, (uint32_t)rng() | 0x800000u);
    long double exact = exp2l(vf_value(d));
    long double error;

    if (vf_value(d) < -510.0L)
      continue;
    error = ulp_error(cmx_vf_exp2(d), exact);
    if (error > worst)
      worst = error;

    /* d a multiple of 2^-30, so that the floor of d 2^30 is exact */
    if ((int)((d >> 23) & 0x3FF) - 511 >= -7) {
      error = ulp_error(cmx_vf_exp2(d), exact);
      if (error > worst_exact_floor)
        worst_exact_floor = error;
    }
  }
  for (n = -509; n <= 0; n++) {
    uint64_t d = n == 0 ? 0 : vf(1, 31 - __builtin_clz((unsigned)-n),
                                 (uint32_t)-n << (23 - (31 - __builtin_clz((unsigned)-n))));
    long double error = ulp_error(cmx_vf_exp2(d), exp2l((long double)n));

    if (error > worst)
      worst = error;
  }
  printf("exp2 worst error %.4Lf ULP, %.4Lf ULP where d 2^30 is an integer\n", worst,
         worst_exact_floor);
  check_true("exp2 within 0.53 ULP", worst <= 0.53L);
  check_true("exp2 within 0.515 ULP for an exact floor", worst_exact_floor <= 0.515L);
}

static void test_exp2_special(void)
{
  check("exp2(0)", cmx_vf_exp2(0), vf(0, 0, 0x800000u));
  check("exp2(-inf)", cmx_vf_exp2((1023ull << 23) | (1ull << 33)), 0);
  check("exp2(-511)", cmx_vf_exp2(vf(1, 8, 511u << 15)), 0);
  check("exp2(-510)", cmx_vf_exp2(vf(1, 8, 510u << 15)), vf(0, -510, 0x800000u));
  check("exp2(512)", cmx_vf_exp2(vf(0, 9, 0x800000u)), 1023ull << 23);
}

static void test_recip_rsqrt(void)
{
  long double worst_recip = 0;
  long double worst_rsqrt = 0;
  uint32_t    sig;

  /* every significand, and both exponent parities for the square root */
  for (sig = 0x800000u; sig < 0x1000000u; sig++) {
    uint64_t    even = vf(0, 0, sig);
    uint64_t    odd = vf(0, 1, sig);
    long double value = ldexpl((long double)sig, -23);
    long double error;

    error = ulp_error(cmx_vf_recip(even), 1.0L / value);
    if (error > worst_recip)
      worst_recip = error;
    error = ulp_error(cmx_vf_rsqrt(even), 1.0L / sqrtl(value));
    if (error > worst_rsqrt)
      worst_rsqrt = error;
    error = ulp_error(cmx_vf_rsqrt(odd), 1.0L / sqrtl(2.0L * value));
    if (error > worst_rsqrt)
      worst_rsqrt = error;
  }
  printf("recip worst error %.4Lf ULP, rsqrt worst error %.4Lf ULP\n", worst_recip,
         worst_rsqrt);
  check_true("recip within 0.52 ULP", worst_recip <= 0.52L);
  check_true("rsqrt within 0.51 ULP", worst_rsqrt <= 0.51L);

  check("recip(-2)", cmx_vf_recip(vf(1, 1, 0x800000u)), vf(1, -1, 0x800000u));
  check("recip(+0)", cmx_vf_recip(0), 1023ull << 23);
  check("recip(-inf)", cmx_vf_recip((1023ull << 23) | (1ull << 33)), 1ull << 33);
  check("recip(2^-100)", cmx_vf_recip(vf(0, -100, 0x800000u)), vf(0, 100, 0x800000u));
  check("rsqrt(4)", cmx_vf_rsqrt(vf(0, 2, 0x800000u)), vf(0, -1, 0x800000u));
  check("rsqrt(2^-101)", cmx_vf_rsqrt(vf(0, -101, 0x800000u)),
        cmx_vf_mul(vf(0, 51, 0x800000u), cmx_vf_rsqrt(vf(0, 1, 0x800000u))));
  check("rsqrt(-0)", cmx_vf_rsqrt(1ull << 33), 1023ull << 23);
  check("rsqrt(-1)", cmx_vf_rsqrt(vf(1, 0, 0x800000u)), (1023ull << 23) | 0x400000u);
  check("rsqrt(+inf)", cmx_vf_rsqrt(1023ull << 23), 0);
}

/* ==========================================================================
 * Decode and encode
 * ========================================================================== */
static const long double e4m3_values[8] = {0, 0.125L, 0.25L, 0.375L, 0.5L, 0.625L, 0.75L,
                                           0.875L};

static long double e4m3_value(uint32_t code)
{
  int         exponent = (code >> 3) & 0xF;
  long double value;

  if (exponent == 0)
    value = ldexpl(e4m3_values[code & 7], -6);
  else
    value = ldexpl(1.0L + (code & 7) / 8.0L, exponent - 7);
  return (code & 0x80) ? -value : value;
}

static void test_decode(void)
{
  int      errors = 0;
  int      counted = 0;
  uint32_t code;

  for (code = 0; code < 65536; code++) {
    uint32_t bits = code << 16;
    float    value;
    int      subnormal;
    uint64_t seen = cmx_vf_decode(BF16, code, &subnormal);

    memcpy(&value, &bits, 4);
    if (isnan(value)) {
      errors += seen != ((1023ull << 23) | 0x400000u);
      continue;
    }
    if (fpclassify(value) == FP_SUBNORMAL) {
      counted += subnormal;
      errors += seen != ((uint64_t)(code >> 15) << 33);
      continue;
    }
    errors += subnormal;
    if (isinf(value))
      errors += seen != ((uint64_t)(code >> 15) << 33 | (1023ull << 23));
    else
      errors += seen != vf_of_float(value);
  }
  check("BF16 decode", errors, 0);
  check("BF16 subnormals counted", counted, 2 * 127);

  errors = 0;
  counted = 0;
  for (code = 0; code < 256; code++) {
    int      subnormal;
    uint64_t seen = cmx_vf_decode(E4M3, code, &subnormal);

    counted += subnormal;
    if ((code & 0x7F) == 0x7F)
      errors += seen != ((1023ull << 23) | 0x400000u);
    else if ((code & 0x7F) == 0)
      errors += seen != ((uint64_t)(code >> 7) << 33);
    else
      errors += vf_value(seen) != e4m3_value(code);
  }
  check("E4M3 decode", errors, 0);
  check("E4M3 subnormals counted", counted, 14);

  {
    int subnormal;

    check("FP32 subnormal flushed", cmx_vf_decode(FP32, 0x80000001u, &subnormal), 1ull << 33);
    check("FP32 subnormal counted", subnormal, 1);
    check("FP32 largest", cmx_vf_decode(FP32, 0x7F7FFFFFu, &subnormal), vf(0, 127, 0xFFFFFFu));
  }
}

/* Nearest E4M3 code by search, ties to the even code */
static uint32_t e4m3_nearest(long double value, int *saturated)
{
  uint32_t    best = 0;
  long double best_error = INFINITY;
  uint32_t    code;

  *saturated = 0;
  if (fabsl(value) >= 464.0L) {
    *saturated = fabsl(value) > 464.0L;
    return (value < 0 ? 0x80u : 0) | 0x7Eu;
  }
  for (code = 0; code < 0x7F; code++) {
    long double error = fabsl(fabsl(value) - e4m3_value(code));

    if (error < best_error || (error == best_error && !(code & 1))) {
      best = code;
      best_error = error;
    }
  }
  return (value < 0 || (value == 0 && signbit(value)) ? 0x80u : 0) | best;
}

static void test_encode(void)
{
  int errors = 0;
  int n;

  for (n = 0; n < 200000; n++) {
    int         exp = (int)(rng() % 300) - 150;
    uint64_t    v = vf((int)(rng() & 1), exp, (uint32_t)rng() | 0x800000u);
    long double value = vf_value(v);
    float       single = (float)value;
    uint32_t    single_bits;
    int         saturated;
    uint32_t    seen;

    /* FP32 through the float conversion, saturating at the largest value */
    seen = cmx_vf_encode(FP32, v, &saturated);
    memcpy(&single_bits, &single, 4);
    if (isinf(single))
      errors += seen != ((single_bits & 0x80000000u) | 0x7F7FFFFFu) || !saturated;
    else
      errors += seen != single_bits || saturated;

    /* BF16 by rounding the exact value on its own grid */
    {
      int         e;
      long double quantum;
      long double rounded;
      float       bf_float;
      uint32_t    expected;

      frexpl(fabsl(value), &e);
      e = e - 1 < -126 ? -126 : e - 1;
      quantum = ldexpl(1.0L, e - 7);
      rounded = rintl(value / quantum) * quantum;
      if (fabsl(rounded) > ldexpl(255.0L, 120)) {
        expected = (value < 0 ? 0x8000u : 0) | 0x7F7Fu;
        errors += cmx_vf_encode(BF16, v, &saturated) != expected || !saturated;
      } else {
        bf_float = (float)rounded;
        memcpy(&expected, &bf_float, 4);
        errors += cmx_vf_encode(BF16, v, &saturated) != (expected >> 16) || saturated;
      }
    }

    /* E4M3 by search over its codes */
    if (exp > -15 && exp < 12) {
      int      expect_sat;
      uint32_t expected = e4m3_nearest(value, &expect_sat);

      errors += cmx_vf_encode(E4M3, v, &saturated) != expected || saturated != expect_sat;
    }
  }
  check("encode rounds to nearest even with saturation", errors, 0);

  {
    int saturated;

    check("NaN to BF16", cmx_vf_encode(BF16, (1023ull << 23) | 0x400000u, &saturated), 0x7FC0);
    check("-inf to E4M3", cmx_vf_encode(E4M3, (1023ull << 23) | (1ull << 33), &saturated), 0xFE);
    check("-inf saturates", saturated, 1);
    check("-0 to FP32", cmx_vf_encode(FP32, 1ull << 33, &saturated), 0x80000000u);
    check("464 to E4M3", cmx_vf_encode(E4M3, vf(0, 8, 0xE80000u), &saturated), 0x7E);
    check("464 does not saturate", saturated, 0);
  }
}

/* ==========================================================================
 * Validation
 * ========================================================================== */
static void test_validation(void)
{
  uint32_t entry[4];
  uint32_t words[8];
  cmd_t    base = cmd_default(SOFTMAX, 4, 16);
  cmd_t    cmd;

  cmx_spad_reset(32);
  check("valid SOFTMAX", run(&base, 0, entry), 0x00);

  cmd = base;
  cmd.opcode = 4;
  cmd.in_fmt = 3;
  check("opcode before format", run(&cmd, 1, entry), 0x10);
  check("failed entry has no counts", entry[0] >> 8 | entry[1] | entry[2] | entry[3], 0);

  cmd = base;
  cmd.out_fmt = 3;
  cmd_words(&cmd, words);
  words[0] |= 1u << 12;
  check("format before reserved", run_words(words, 2, entry), 0x11);

  cmd = base;
  cmd.rows = 0;
  cmd_words(&cmd, words);
  words[0] |= 1u << 13;
  check("reserved before dimension", run_words(words, 3, entry), 0x12);

  cmd = base;
  cmd.offset = 5;
  check("mask offset without causal", run(&cmd, 4, entry), 0x12);
  cmd.causal = 1;
  check("mask offset with causal", run(&cmd, 4, entry), 0x00);

  cmd = base;
  cmd.eps = 1;
  check("eps in SOFTMAX", run(&cmd, 5, entry), 0x12);
  cmd = base;
  cmd.p_base = 1;
  check("p_base in SOFTMAX", run(&cmd, 5, entry), 0x12);

  cmd = cmd_default(RMSNORM, 4, 16);
  cmd.scale = 0x3F800000u;
  check("scale in a norm", run(&cmd, 6, entry), 0x12);
  cmd = cmd_default(LAYERNORM, 4, 16);
  cmd.causal = 1;
  check("causal in a norm", run(&cmd, 6, entry), 0x12);

  cmd = base;
  cmd.len = 0;
  cmd.scale = 0;
  check("dimension before field", run(&cmd, 7, entry), 0x13);
  cmd = cmd_default(LAYERNORM, 1, 8193);
  check("norm length limit", run(&cmd, 7, entry), 0x13);
  cmd = base;
  cmd.rows = 65537;
  check("row limit", run(&cmd, 7, entry), 0x13);

  cmd = base;
  cmd.scale = 0x00000001u;
  check("subnormal scale", run(&cmd, 8, entry), 0x16);
  cmd.scale = 0xFF800000u;
  check("infinite scale", run(&cmd, 8, entry), 0x16);
  cmd.scale = 0xBF800000u;
  check("negative scale", run(&cmd, 8, entry), 0x00);
  cmd = cmd_default(RMSNORM, 4, 16);
  cmd.eps = 0x80000000u;
  check("negative zero eps", run(&cmd, 9, entry), 0x16);
  cmd.eps = 0x00000001u;
  check("subnormal eps", run(&cmd, 9, entry), 0x00);
  cmd.eps = 0;
  check("zero eps", run(&cmd, 9, entry), 0x00);
  cmd.eps = 0x7F800001u;
  cmd.x_base = 0xFFFF;
  check("field before region", run(&cmd, 9, entry), 0x16);

  cmd = base;
  cmd.x_base = 0xFFFD;
  check("X past the end", run(&cmd, 10, entry), 0x14);
  cmd = base;
  cmd.x_stride = 0;
  check("X stride below the row", run(&cmd, 10, entry), 0x14);
  cmd.rows = 1;
  check("stride ignored for one row", run(&cmd, 10, entry), 0x00);
  cmd = base;
  cmd.rows = 1;
  cmd.y_base = 0xFFFF;
  check("Y ends at the limit", run(&cmd, 10, entry), 0x00);
  cmd = cmd_default(LAYERNORM, 1, 16);
  cmd.p_base = 0xFFFF;
  check("P of LAYERNORM past the end", run(&cmd, 10, entry), 0x14);
  cmd.opcode = RMSNORM;
  check("P of RMSNORM at the end", run(&cmd, 10, entry), 0x00);

  cmd = base;
  cmd.y_base = X_BASE + 2;
  check("Y overlaps X", run(&cmd, 11, entry), 0x15);
  cmd = base;
  cmd.y_base = X_BASE + 7;
  check("Y touches X", run(&cmd, 11, entry), 0x00);
  cmd = base;
  cmd.y_base = X_BASE;
  cmd.in_place = 1;
  check("in place BF16 to BF16", run(&cmd, 11, entry), 0x00);
  cmd.out_fmt = FP32;
  check("in place to a wider output", run(&cmd, 11, entry), 0x15);
  cmd.out_fmt = E4M3;
  cmd.y_stride = 3;
  check("in place with another stride", run(&cmd, 11, entry), 0x15);
  cmd = base;
  cmd.y_base = RING + 63;
  check("Y overlaps the ring", run(&cmd, 12, entry), 0x15);
  cmd = cmd_default(LAYERNORM, 2, 16);
  cmd.y_base = P_BASE + 1;
  check("Y overlaps beta", run(&cmd, 12, entry), 0x15);
  cmd.x_base = P_BASE;
  cmd.y_base = Y_BASE;
  check("X overlaps P", run(&cmd, 12, entry), 0x00);

  cmx_spad_set_bad_port(RING + 13, 2);
  check("descriptor error on port B only", run(&base, 13, entry), 0x00);
  cmx_spad_set_bad_port(RING + 13, 1);
  check("descriptor read error", run(&base, 13, entry), 0x02);
}

/* ==========================================================================
 * Whole commands
 * ========================================================================== */
static void put_bf16(unsigned beat, const uint16_t *values, unsigned count)
{
  uint8_t  bytes[512];
  unsigned i;

  for (i = 0; i < count; i++) {
    bytes[2 * i] = (uint8_t)values[i];
    bytes[2 * i + 1] = (uint8_t)(values[i] >> 8);
  }
  poke_bytes(beat, bytes, 2 * count);
}

static void test_softmax(void)
{
  uint32_t entry[4];
  cmd_t    cmd = cmd_default(SOFTMAX, 1, 2);
  uint16_t x[16] = {0x3F80, 0x0000};
  uint16_t ones[16];
  int      i;

  /* t = (1, 0): S = 1.5 and y = (2/3, 1/3) */
  cmx_spad_reset(32);
  put_bf16(X_BASE, x, 2);
  check("softmax code", run(&cmd, 0, entry), 0x00);
  check("softmax y0", golden_element(Y_BASE, 0, 2), 0x3F2B);
  check("softmax y1", golden_element(Y_BASE, 1, 2), 0x3EAB);
  check("softmax past L untouched", golden_element(Y_BASE, 2, 2), 0);

  /* causal rows of two ones, offset 0: (1, 0) then (1/2, 1/2) */
  for (i = 0; i < 16; i++)
    ones[i] = 0x3F80;
  cmx_spad_reset(32);
  put_bf16(X_BASE, ones, 2);
  put_bf16(X_BASE + 1, ones, 2);
  cmd = cmd_default(SOFTMAX, 2, 2);
  cmd.x_stride = 1;
  cmd.y_stride = 1;
  cmd.causal = 1;
  check("causal code", run(&cmd, 0, entry), 0x00);
  check("causal row 0 kept", golden_element(Y_BASE, 0, 2), 0x3F80);
  check("causal row 0 masked", golden_element(Y_BASE, 1, 2), 0x0000);
  check("causal row 1", golden_element(Y_BASE + 1, 0, 2), 0x3F00);

  /* offset -1 masks all of row 0, an empty row */
  cmd.offset = -1;
  check("empty row code", run(&cmd, 1, entry), 0x00);
  check("empty row flag", (entry[0] >> 12) & 1, 1);
  check("empty row zeros", golden_element(Y_BASE + 1, 0, 2), 0x3F80);

  /* NaN under each policy */
  cmx_spad_reset(32);
  x[0] = 0x7FC1;
  x[1] = 0x3F80;
  x[2] = 0x0001;
  put_bf16(X_BASE, x, 3);
  cmd = cmd_default(SOFTMAX, 1, 3);
  check("NaN propagate code", run(&cmd, 0, entry), 0x00);
  check("NaN propagate y1", golden_element(Y_BASE, 1, 2), 0x7FC0);
  check("NaN propagate flags", (entry[0] >> 8) & 0xFF, 0x02);
  check("NaN count", entry[1], 1);
  check("subnormal count", entry[2], 1);
  cmd.policy = 1;
  run(&cmd, 1, entry);
  check("NaN zero y0", golden_element(Y_BASE, 0, 2), 0x0000);
  check("NaN zero y1", golden_element(Y_BASE, 1, 2), 0x3F2B);
  check("NaN zero flags", (entry[0] >> 8) & 0xFF, 0x01);

  /* negative scale turns +inf into weight zero */
  x[0] = 0x7F80;
  x[1] = 0x0000;
  x[2] = 0x0000;
  put_bf16(X_BASE, x, 3);
  cmd.policy = 0;
  cmd.scale = 0xBF800000u;
  run(&cmd, 2, entry);
  check("-inf t written as zero", golden_element(Y_BASE, 0, 2), 0x0000);
  check("-inf t not counted", entry[1], 0);
  check("-inf t others", golden_element(Y_BASE, 1, 2), 0x3F00);
}

static void test_norms(void)
{
  uint32_t entry[4];
  uint16_t x[16] = {0x3F80, 0x4040};
  uint16_t gamma[16] = {0x3F80, 0x3F80};
  uint16_t beta[16] = {0x0000, 0x0000};
  cmd_t    cmd;

  /* LAYERNORM of (1, 3): mean 2, variance 1 */
  cmx_spad_reset(32);
  put_bf16(X_BASE, x, 2);
  put_bf16(P_BASE, gamma, 2);
  put_bf16(P_BASE + 1, beta, 2);
  cmd = cmd_default(LAYERNORM, 1, 2);
  check("layernorm code", run(&cmd, 0, entry), 0x00);
  check("layernorm y0", golden_element(Y_BASE, 0, 2), 0xBF80);
  check("layernorm y1", golden_element(Y_BASE, 1, 2), 0x3F80);

  /* zero variance with eps 0 gives beta where x equals the mean */
  x[1] = 0x3F80;
  beta[0] = 0x4000;
  beta[1] = 0xC000;
  put_bf16(X_BASE, x, 2);
  put_bf16(P_BASE + 1, beta, 2);
  run(&cmd, 1, entry);
  check("zero variance y0", golden_element(Y_BASE, 0, 2), 0x4000);
  check("zero variance y1", golden_element(Y_BASE, 1, 2), 0xC000);

  /* RMSNORM of (3, 4) with gamma (1, 2): r = 1 / sqrt(12.5) */
  x[0] = 0x4040;
  x[1] = 0x4080;
  gamma[1] = 0x4000;
  put_bf16(X_BASE, x, 2);
  put_bf16(P_BASE, gamma, 2);
  cmd = cmd_default(RMSNORM, 1, 2);
  check("rmsnorm code", run(&cmd, 2, entry), 0x00);
  check("rmsnorm y0", golden_element(Y_BASE, 0, 2), 0x3F59);
  check("rmsnorm y1", golden_element(Y_BASE, 1, 2), 0x4011);

  /* saturation at the E4M3 output with a large gamma */
  gamma[0] = 0x4480;
  put_bf16(P_BASE, gamma, 2);
  cmd.out_fmt = E4M3;
  run(&cmd, 3, entry);
  check("saturated element", golden_element(Y_BASE, 0, 1), 0x7E);
  check("saturation count", entry[3], 1);
  check("saturated flag", (entry[0] >> 10) & 1, 1);
}

static void test_read_errors(void)
{
  uint32_t    entry[4];
  svBitVecVal strobe;
  int         lo;
  int         hi;
  cmd_t       cmd = cmd_default(SOFTMAX, 3, 32);
  uint16_t    x[32];
  int         i;

  cmx_spad_reset(32);
  for (i = 0; i < 32; i++)
    x[i] = 0x3F80;
  cmd.x_stride = 2;
  cmd.y_stride = 2;
  put_bf16(X_BASE, x, 32);
  put_bf16(X_BASE + 2, x, 32);
  put_bf16(X_BASE + 4, x, 32);

  /* statistics pass error on row 0, output pass error on the last beat of row 2 */
  cmx_spad_set_bad_port(X_BASE + 1, 1);
  cmx_spad_set_bad_port(X_BASE + 5, 2);
  check("read error code", run(&cmd, 0, entry), 0x01);
  check("suppressed rows", entry[0] >> 16, 2);
  check("suppressed flag", (entry[0] >> 11) & 1, 1);
  cmx_vec_model_region(0, &lo, &hi);
  check("region lo", lo, Y_BASE);
  check("region hi", hi, Y_BASE + 6);

  /* writes the DUT should make */
  strobe = 0xFFFFFFFFu;
  check("row 0 suppressed", cmx_vec_model_check_write(0, Y_BASE, &strobe) != 0, 1);
  check("row 1 beat 0", cmx_vec_model_check_write(0, Y_BASE + 2, &strobe), 0);
  check("row 1 beat 0 twice", cmx_vec_model_check_write(0, Y_BASE + 2, &strobe) != 0, 1);
  check("row 0 beat 1 suppressed", cmx_vec_model_check_write(0, Y_BASE + 1, &strobe) != 0, 1);
  check("incomplete", cmx_vec_model_check_complete(0), 2);
  check("row 1 beat 1", cmx_vec_model_check_write(0, Y_BASE + 3, &strobe), 0);
  check("row 2 beat 0", cmx_vec_model_check_write(0, Y_BASE + 4, &strobe), 0);
  check("row 2 beat 1 dropped", cmx_vec_model_check_write(0, Y_BASE + 5, &strobe) != 0, 1);
  check("complete", cmx_vec_model_check_complete(0), 0);

  /* strobe of a row tail */
  cmx_spad_set_bad_port(X_BASE + 1, 0);
  cmx_spad_set_bad_port(X_BASE + 5, 0);
  cmd.len = 20;
  cmd.out_fmt = FP32;
  cmd.y_stride = 3;
  run(&cmd, 1, entry);
  strobe = 0x0000FFFFu;
  check("tail strobe", cmx_vec_model_check_write(1, Y_BASE + 2, &strobe), 0);
  strobe = 0x0000FFFEu;
  check("wrong strobe", cmx_vec_model_check_write(1, Y_BASE + 5, &strobe) != 0, 1);

  /* parameter error suppresses every row */
  {
    cmd_t norm = cmd_default(RMSNORM, 3, 32);

    norm.x_stride = 2;
    norm.y_stride = 2;
    cmx_spad_set_bad_port(P_BASE + 1, 2);
    check("parameter error", run(&norm, 2, entry), 0x01);
    check("parameter error rows", entry[0] >> 16, 3);
    cmx_spad_set_bad_port(P_BASE + 1, 1);
    check("parameter beat bad on port A only", run(&norm, 3, entry), 0x00);
  }

  /* compare and take */
  check("images differ", cmx_vec_model_compare(Y_BASE, Y_BASE + 9) != 0, 1);
  cmx_vec_model_take_dut(Y_BASE, Y_BASE + 9);
  check("images agree", cmx_vec_model_compare(Y_BASE, Y_BASE + 9), 0);
}

/* ==========================================================================
 * Random commands for the NumPy checker
 * ========================================================================== */
static uint32_t random_element(unsigned fmt, int range, int full_range)
{
  unsigned pick = (unsigned)(rng() % 64);
  uint32_t sign = (uint32_t)(rng() & 1);
  int      exp = (int)(rng() % (unsigned)(2 * range + 1)) - range;
  uint32_t mantissa = (uint32_t)rng();

  if (fmt == E4M3) {
    if (pick == 0)
      return 0x7F | (sign << 7);
    if (pick == 1)
      return (mantissa & 7) | (sign << 7);
    exp = exp > 8 ? 8 : exp < -6 ? -6 : exp;
    return (sign << 7) | ((uint32_t)(exp + 7) << 3) | (mantissa & (exp == 8 ? 5 : 7));
  }
  if (pick == 0)
    return fmt == FP32 ? 0x7FC00001u : 0x7FC1u;
  if (pick == 1)
    return fmt == FP32 ? (sign << 31) | 0x7F800000u : (sign << 15) | 0x7F80u;
  if (pick == 2)
    return fmt == FP32 ? (sign << 31) | (mantissa & 0x7FFFFF) : (sign << 15) | (mantissa & 0x7F);
  if (pick == 3 && full_range)
    exp = (int)(rng() % 254) - 126;
  if (fmt == FP32)
    return (sign << 31) | ((uint32_t)(exp + 127) << 23) | (mantissa & 0x7FFFFF);
  return (sign << 15) | ((uint32_t)(exp + 127) << 7) | (mantissa & 0x7F);
}

static void put_element(uint8_t *row, unsigned j, unsigned bytes, uint32_t value)
{
  unsigned y;

  for (y = 0; y < bytes; y++)
    row[j * bytes + y] = (uint8_t)(value >> (8 * y));
}

/* The model's results stand in for the DUT's, so that the NumPy checker
   tests the model against the error bounds. The wide set is SOFTMAX alone
   with products c x far from zero. The others keep |c x| below 2^11. */
static int random_commands(int count, int wide)
{
  static const unsigned widths[3] = {4, 2, 1};
  static uint8_t row[20000 * 4];
  int      checked = 0;
  int      n;

  cmx_spad_reset(32);
  for (n = 0; n < count; n++) {
    cmd_t       cmd;
    uint32_t    entry[4];
    svBitVecVal data[8];
    svBitVecVal strobe = 0xFFFFFFFFu;
    unsigned    mode = (unsigned)n % 4;
    unsigned    opcode = wide ? SOFTMAX : 1 + (unsigned)(rng() % 3);
    int         narrow = opcode == SOFTMAX && !wide;
    unsigned    rows = 1 + (unsigned)(rng() % 6);
    unsigned    len = 1 + (unsigned)(rng() % (rng() % 4 ? 80 : 700));
    int         range = narrow ? 6 : mode == 2 ? 127 : rng() % 4 ? 6 : 60;
    int         centre = (int)(rng() % 200) - 100;
    unsigned    r;
    unsigned    j;
    int         lo;
    int         hi;
    int         beat;

    /* long rows */
    if (mode == 3) {
      rows = 1 + (unsigned)(rng() % 2);
      len = 1 + (unsigned)(rng() % (opcode == SOFTMAX ? 20000 : 8192));
    }

    if (narrow)
      centre %= 7;

    cmd = cmd_default(opcode, rows, len);
    cmd.in_fmt = (unsigned)(rng() % 3);
    cmd.out_fmt = (unsigned)(rng() % 3);
    cmd.policy = (unsigned)(rng() & 1);
    cmd.x_stride = (len * 4 + 31) / 32 + (unsigned)(rng() % 2);
    cmd.y_stride = cmd.x_stride;
    cmd.y_base = X_BASE + rows * cmd.x_stride + 4;
    if (opcode == SOFTMAX) {
      int scale_exp = mode == 2 && wide ? (int)(rng() % 241) - 120 : (int)(rng() % 9) - 4;

      cmd.scale = ((uint32_t)(rng() & 1) << 31) | ((uint32_t)(127 + scale_exp) << 23) |
                  ((uint32_t)rng() & 0x7FFFFF);
      cmd.causal = (unsigned)(rng() & 1);
      cmd.offset = cmd.causal ? (int)(rng() % 40) - 20 : 0;
    } else {
      cmd.p_base = cmd.y_base + rows * cmd.y_stride + 4;
      cmd.eps = rng() % 4 ? 0x3727C5ACu : (uint32_t)(rng() % 3 == 0 ? 0 : rng() & 0x7FFFFF);
    }

    for (r = 0; r < rows; r++) {
      memset(row, 0, sizeof row);
      for (j = 0; j < len; j++) {
        uint32_t value = random_element(cmd.in_fmt, rng() % 8 ? range : 2, !narrow);

        /* values close to one centre, for the cancellation of LAYERNORM */
        if (mode == 1 && cmd.in_fmt == FP32)
          value = (value & 0x80003FFFu) | ((uint32_t)(127 + centre) << 23) | 0x200000u;
        else if (mode == 1 && cmd.in_fmt == BF16)
          value = (value & 0x8003u) | ((uint32_t)(127 + centre) << 7) | 0x40u;
        put_element(row, j, widths[cmd.in_fmt], value);
      }
      poke_bytes(cmd.x_base + r * cmd.x_stride, row, len * widths[cmd.in_fmt]);
    }
    memset(row, 0, sizeof row);
    for (j = 0; j < 2 * ((len + 15) / 16) * 16; j++)
      put_element(row, j, 2, random_element(BF16, 3, 1));
    poke_bytes(cmd.p_base ? cmd.p_base : P_BASE, row, 2 * 2 * ((len + 15) / 16) * 16);

    if (run(&cmd, n % 64, entry) != 0) {
      printf("FAIL random command %d: code 0x%02x\n", n, entry[0] & 0xFF);
      failed++;
      continue;
    }
    cmx_vec_model_region(n % 64, &lo, &hi);
    for (beat = lo; beat < hi; beat++) {
      cmx_spad_peek_golden(beat, data);
      cmx_spad_write(beat, data, &strobe);
    }
    cmx_vec_trace_retire(n % 64, 0);
    checked++;
  }
  return checked;
}

/* Two FP32 elements whose products c x lie 12.7 apart near 2^27, where the
   rounding of t moves them 8 apart, then random wide commands */
static int wide_commands(int count)
{
  static const uint32_t x[2] = {0xCEA03C06u, 0xCEA03C07u};
  uint8_t               row[8];
  uint32_t              entry[4];
  svBitVecVal           data[8];
  svBitVecVal           strobe = 0xFFFFFFFFu;
  cmd_t                 cmd = cmd_default(SOFTMAX, 1, 2);
  int                   traced;

  traced = random_commands(count, 1);
  cmd.in_fmt = FP32;
  cmd.out_fmt = FP32;
  cmd.scale = 0xBDCAABBBu;
  put_element(row, 0, 4, x[0]);
  put_element(row, 1, 4, x[1]);
  poke_bytes(X_BASE, row, 8);
  check("wide pair code", run(&cmd, 0, entry), 0x00);
  check("wide pair y0", golden_element(Y_BASE, 0, 4), 0x3B7F00FF);
  cmx_spad_peek_golden((int)Y_BASE, data);
  cmx_spad_write((int)Y_BASE, data, &strobe);
  cmx_vec_trace_retire(0, 0);
  return traced + 1;
}

/* Groups: units, exp2 (its bound alone), commands TRACE and wide TRACE. No
   group runs the first four without a trace. */
int main(int argc, char **argv)
{
  const char *group = argc > 1 ? argv[1] : "all";
  const char *trace = argc > 2 ? argv[2] : NULL;
  int         all = strcmp(group, "all") == 0;
  int         traced = 0;

  if (all || strcmp(group, "units") == 0) {
    test_tables();
    test_add_mul();
    test_exp2_special();
    test_recip_rsqrt();
    test_decode();
    test_encode();
  }
  if (all || strcmp(group, "exp2") == 0)
    test_exp2_bound();
  if (all || strcmp(group, "commands") == 0) {
    test_validation();
    test_softmax();
    test_norms();
    test_read_errors();
    if (trace) {
      cmx_vec_trace_open(trace);
      traced = random_commands(400, 0);
    }
  }
  if (strcmp(group, "wide") == 0 && trace) {
    cmx_vec_trace_open(trace);
    traced = wide_commands(200);
  }
  if (traced) {
    cmx_vec_trace_declare(traced);
    cmx_vec_trace_close();
    printf("%d commands traced\n", traced);
  }
  printf("%d passed, %d failed\n", passed, failed);
  return failed || (passed == 0 && !trace) ? 1 : 0;
}
