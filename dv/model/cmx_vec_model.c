/* ==========================================================================
 * cmx_vec_model.c : vector unit transaction-level reference model
 * ========================================================================== */
#include "cmx_vec_model.h"

#include <math.h>
#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

__extension__ typedef __int128 i128;
__extension__ typedef unsigned __int128 u128;

/* ==========================================================================
 * Constants
 * ========================================================================== */
#define SPAD_BEATS     SPAD_IMAGE_BEATS
#define BEAT_BYTES     SPAD_IMAGE_BEAT_BYTES
#define RING_SLOTS     64
#define LANES          16
#define ACC_FRACTION   40
#define RISE_LIMIT     63

#define MAX_ROWS       65536u
#define MAX_LEN_SOFT   65536u
#define MAX_LEN_NORM   8192u

#define BAD_PORT_A     1
#define BAD_PORT_B     2

enum {
  OP_SOFTMAX   = 1,
  OP_LAYERNORM = 2,
  OP_RMSNORM   = 3
};

enum {
  FMT_FP32 = 0,
  FMT_BF16 = 1,
  FMT_E4M3 = 2
};

enum {
  ST_OK              = 0x00,
  ST_READ_ERROR      = 0x01,
  ST_DESC_READ_ERROR = 0x02,
  ST_BAD_OPCODE      = 0x10,
  ST_BAD_FORMAT      = 0x11,
  ST_BAD_RESERVED    = 0x12,
  ST_BAD_DIM         = 0x13,
  ST_BAD_REGION      = 0x14,
  ST_BAD_OVERLAP     = 0x15,
  ST_BAD_FIELD       = 0x16
};

enum {
  FLAG_NAN_ZEROED = 1u << 0,
  FLAG_NAN_OUT    = 1u << 1,
  FLAG_SATURATED  = 1u << 2,
  FLAG_SUPPRESSED = 1u << 3,
  FLAG_EMPTY_ROW  = 1u << 4
};

enum {
  BEAT_NONE     = 0,
  BEAT_EXPECTED = 1,
  BEAT_WRITTEN  = 2,
  BEAT_DROPPED  = 3
};

/* Element classes after the statistics pass */
enum {
  CLS_MASKED      = 0,
  CLS_FINITE      = 1,
  CLS_NAN         = 2,
  CLS_WEIGHT_ZERO = 3,
  CLS_UNREAD      = 4
};

/* Reserved bits, word 0 first */
static const uint32_t reserved_common[8] = {
  0x00003000u, 0xFFFE0000u, 0xFFFE0000u, 0x00000000u,
  0x00000000u, 0xFFFF0000u, 0x00000000u, 0x00000000u};
static const uint32_t reserved_softmax[8] = {
  0x00000000u, 0x00000000u, 0x00000000u, 0x00000000u,
  0x00000000u, 0x0000FFFFu, 0x00000000u, 0xFFFFFFFFu};
static const uint32_t reserved_norm[8] = {
  0xFFFFC800u, 0x00000000u, 0x00000000u, 0x00000000u,
  0x00000000u, 0x00000000u, 0xFFFFFFFFu, 0x00000000u};
static const uint32_t reserved_no_causal[8] = {
  0xFFFFC000u, 0x00000000u, 0x00000000u, 0x00000000u,
  0x00000000u, 0x00000000u, 0x00000000u, 0x00000000u};

/* Messages go to stdout and are flushed to keep them in order with $display. */
static void note(const char *format, ...)
{
  va_list args;

  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  fflush(stdout);
}

/* ==========================================================================
 * Integer helpers
 * ========================================================================== */
static int msb128(u128 value)
{
  uint64_t high = (uint64_t)(value >> 64);

  if (high != 0)
    return 127 - __builtin_clzll(high);
  return 63 - __builtin_clzll((uint64_t)value);
}

static u128 round_even(u128 magnitude, int shift)
{
  u128 quotient;
  u128 remainder;
  u128 half;

  if (shift <= 0)
    return magnitude;
  if (shift >= 127)
    return 0;
  quotient  = magnitude >> shift;
  remainder = magnitude & ((((u128)1) << shift) - 1);
  half      = ((u128)1) << (shift - 1);
  if (remainder > half || (remainder == half && (quotient & 1)))
    quotient += 1;
  return quotient;
}

/* floor(value / 2^shift) for either sign */
static i128 floor_shift(i128 value, int shift)
{
  u128 magnitude;

  if (shift <= 0)
    return value;
  if (value >= 0)
    return shift >= 127 ? 0 : value >> shift;
  if (shift >= 127)
    return -1;
  magnitude = (u128)0 - (u128)value;
  return -(i128)((magnitude + ((((u128)1) << shift) - 1)) >> shift);
}

static uint64_t ceil_div(uint64_t value, uint64_t divisor)
{
  return (value + divisor - 1) / divisor;
}

/* ==========================================================================
 * Internal float
 * ========================================================================== */
#define VF_BIAS     511
#define VF_EXP_MAX  511
#define VF_EXP_MIN  (-510)
#define VF_HIDDEN   (1u << 23)

enum {
  VF_ZERO   = 0,
  VF_NORMAL = 1,
  VF_INF    = 2,
  VF_NAN    = 3
};

typedef struct {
  int      sign;
  int      kind;
  int      exp;
  uint32_t sig;
} vf_t;

static vf_t vf_make(int sign, int kind, int exp, uint32_t sig)
{
  vf_t value;

  value.sign = sign;
  value.kind = kind;
  value.exp  = exp;
  value.sig  = sig;
  return value;
}

static vf_t vf_zero(int sign)
{
  return vf_make(sign, VF_ZERO, 0, 0);
}

static vf_t vf_inf(int sign)
{
  return vf_make(sign, VF_INF, 0, 0);
}

static vf_t vf_nan(void)
{
  return vf_make(0, VF_NAN, 0, 0);
}

static vf_t vf_neg(vf_t value)
{
  if (value.kind != VF_NAN)
    value.sign ^= 1;
  return value;
}

static uint64_t vf_pack(vf_t value)
{
  uint64_t sign = (uint64_t)value.sign << 33;

  switch (value.kind) {
  case VF_ZERO:
    return sign;
  case VF_INF:
    return sign | (1023ull << 23);
  case VF_NAN:
    return (1023ull << 23) | 0x400000ull;
  default:
    return sign | ((uint64_t)(value.exp + VF_BIAS) << 23) | (value.sig - VF_HIDDEN);
  }
}

static vf_t vf_unpack(uint64_t bits)
{
  int      sign = (int)((bits >> 33) & 1);
  int      biased = (int)((bits >> 23) & 0x3FF);
  uint32_t fraction = (uint32_t)(bits & 0x7FFFFF);

  if (biased == 0)
    return vf_zero(sign);
  if (biased == 1023)
    return fraction ? vf_nan() : vf_inf(sign);
  return vf_make(sign, VF_NORMAL, biased - VF_BIAS, VF_HIDDEN | fraction);
}

/* Nearest 24-bit significand, ties to even, for (-1)^sign magnitude 2^scale */
static vf_t vf_round(int sign, u128 magnitude, int scale)
{
  int  msb;
  int  shift;
  long exp;
  u128 sig;

  if (magnitude == 0)
    return vf_zero(sign);
  msb   = msb128(magnitude);
  shift = msb - 23;
  sig   = shift > 0 ? round_even(magnitude, shift) : magnitude << -shift;
  exp   = (long)msb + scale;
  if (sig >> 24) {
    sig >>= 1;
    exp += 1;
  }
  if (exp > VF_EXP_MAX)
    return vf_inf(sign);
  if (exp < VF_EXP_MIN)
    return vf_zero(sign);
  return vf_make(sign, VF_NORMAL, (int)exp, (uint32_t)sig);
}

static vf_t vf_from_int(uint64_t value)
{
  return vf_round(0, value, 0);
}

/* Exact compare of finite values: -1, 0 or 1 */
static int vf_compare(vf_t a, vf_t b)
{
  int a_zero = a.kind == VF_ZERO;
  int b_zero = b.kind == VF_ZERO;
  int magnitude;

  if (a_zero && b_zero)
    return 0;
  if (a_zero)
    return b.sign ? 1 : -1;
  if (b_zero)
    return a.sign ? -1 : 1;
  if (a.sign != b.sign)
    return a.sign ? -1 : 1;
  if (a.exp != b.exp)
    magnitude = a.exp > b.exp ? 1 : -1;
  else if (a.sig != b.sig)
    magnitude = a.sig > b.sig ? 1 : -1;
  else
    magnitude = 0;
  return a.sign ? -magnitude : magnitude;
}

/* ---- Add and multiply ----------------------------------------------------- */
static vf_t vf_add(vf_t a, vf_t b)
{
  vf_t high;
  vf_t low;
  int  diff;
  u128 high_mag;
  u128 low_mag;
  int  scale;

  if (a.kind == VF_NAN || b.kind == VF_NAN)
    return vf_nan();
  if (a.kind == VF_INF && b.kind == VF_INF)
    return a.sign == b.sign ? a : vf_nan();
  if (a.kind == VF_INF)
    return a;
  if (b.kind == VF_INF)
    return b;
  if (a.kind == VF_ZERO && b.kind == VF_ZERO)
    return vf_zero(a.sign && b.sign);
  if (a.kind == VF_ZERO)
    return b;
  if (b.kind == VF_ZERO)
    return a;

  /* align to the smaller exponent */
  high = a.exp >= b.exp ? a : b;
  low  = a.exp >= b.exp ? b : a;
  diff = high.exp - low.exp;
  if (diff <= 100) {
    high_mag = (u128)high.sig << diff;
    low_mag  = low.sig;
    scale    = low.exp - 23;
  } else {
    /* The far operand is below a quarter ULP of any result, so a unit at
       2^-64 of the larger operand rounds the same way as its exact value. */
    high_mag = (u128)high.sig << 64;
    low_mag  = 1;
    scale    = high.exp - 23 - 64;
  }

  if (high.sign == low.sign)
    return vf_round(high.sign, high_mag + low_mag, scale);
  if (high_mag == low_mag)
    return vf_zero(0);
  if (high_mag > low_mag)
    return vf_round(high.sign, high_mag - low_mag, scale);
  return vf_round(low.sign, low_mag - high_mag, scale);
}

static vf_t vf_sub(vf_t a, vf_t b)
{
  return vf_add(a, vf_neg(b));
}

static vf_t vf_mul(vf_t a, vf_t b)
{
  int sign = a.sign ^ b.sign;

  if (a.kind == VF_NAN || b.kind == VF_NAN)
    return vf_nan();
  if (a.kind == VF_ZERO || b.kind == VF_ZERO)
    return vf_zero(sign);
  if (a.kind == VF_INF || b.kind == VF_INF)
    return vf_inf(sign);
  return vf_round(sign, (u128)a.sig * b.sig, a.exp + b.exp - 46);
}

/* ---- Tables --------------------------------------------------------------- */
static uint32_t table_exp[64];
static uint32_t table_recip[256];
static uint32_t table_rsqrt[512];
static int      tables_ready;

static void tables_build(void)
{
  int i;

  if (tables_ready)
    return;

  /* TE[i] = round(2^(i / 64) 2^31). No entry is within 10^-6 of a tie, so
     the long double result rounds as the exact value does. */
  for (i = 0; i < 64; i++) {
    long double value = exp2l((long double)i / 64.0L) * 2147483648.0L;
    long double whole = floorl(value);
    long double fraction = value - whole;

    if (fabsl(fraction - 0.5L) < 1e-6L)
      note("cmx_vec_model: TE[%d] is too close to a tie\n", i);
    table_exp[i] = (uint32_t)whole + (fraction > 0.5L ? 1u : 0u);
  }

  /* TR[i] = round(2^25 / (256 + i + 0.5)) = round(2^26 / (513 + 2 i)) */
  for (i = 0; i < 256; i++) {
    uint64_t divisor = 513u + 2u * (unsigned)i;

    table_recip[i] = (uint32_t)(((1ull << 27) + divisor) / (2 * divisor));
  }

  /* TS[i] = round(2^17 / sqrt((i + 0.5) / 128)) = round(2^21 / sqrt(2 i + 1)) */
  for (i = 128; i < 512; i++) {
    uint64_t odd = 2u * (unsigned)i + 1u;
    uint64_t root = (uint64_t)sqrtl((long double)(1ull << 42) / (long double)odd);

    while (root * root * odd > (1ull << 42))
      root--;
    while ((root + 1) * (root + 1) * odd <= (1ull << 42))
      root++;
    if ((u128)(2 * root + 1) * (2 * root + 1) * odd < ((u128)1 << 44))
      root++;
    table_rsqrt[i] = (uint32_t)root;
  }
  tables_ready = 1;
}

/* ---- exp2 ----------------------------------------------------------------- */
static const uint64_t exp_c1 = 2977044472u;
static const uint64_t exp_c2 = 1031764991u;
static const uint64_t exp_c3 = 238388332u;

static vf_t vf_exp2(vf_t d)
{
  int64_t  scaled;
  int64_t  n;
  uint64_t f;
  uint64_t index;
  uint64_t r;
  uint64_t q1;
  uint64_t q2;
  uint64_t q3;
  u128     z;
  u128     sig;
  int      shift;

  tables_build();
  if (d.kind == VF_NAN)
    return vf_nan();
  if (d.kind == VF_INF)
    return d.sign ? vf_zero(0) : vf_inf(0);
  if (d.kind == VF_ZERO)
    return vf_make(0, VF_NORMAL, 0, VF_HIDDEN);
  if (d.exp >= 10)
    return d.sign ? vf_zero(0) : vf_inf(0);

  /* D = floor(d 2^30) */
  shift = d.exp + 7;
  if (shift >= 0) {
    scaled = (int64_t)((uint64_t)d.sig << shift);
    if (d.sign)
      scaled = -scaled;
  } else if (!d.sign) {
    scaled = -shift >= 63 ? 0 : (int64_t)((uint64_t)d.sig >> -shift);
  } else {
    scaled = -shift >= 63 ? -1
                          : -(int64_t)(((uint64_t)d.sig + (1ull << -shift) - 1) >> -shift);
  }
  if (scaled >= (int64_t)512 << 30)
    return vf_inf(0);
  if (scaled < -((int64_t)510 << 30))
    return vf_zero(0);

  /* n, f, i and R */
  n     = (int64_t)floor_shift(scaled, 30);
  f     = (uint64_t)(scaled - n * ((int64_t)1 << 30));
  index = f >> 24;
  r     = f & 0xFFFFFFu;

  /* polynomial */
  q3 = (exp_c3 * r) >> 30;
  q2 = ((exp_c2 + q3) * r) >> 30;
  q1 = ((exp_c1 + q2) * r) >> 30;
  z  = (u128)table_exp[index] * ((1ull << 32) + q1);
  if (msb128(z) != 63)
    note("cmx_vec_model: exp2 product outside [2^63, 2^64)\n");

  sig = round_even(z, 40);
  if (sig >> 24) {
    sig >>= 1;
    n += 1;
  }
  if (n > VF_EXP_MAX)
    return vf_inf(0);
  if (n < VF_EXP_MIN)
    return vf_zero(0);
  return vf_make(0, VF_NORMAL, (int)n, (uint32_t)sig);
}

/* Significand and exponent from a quotient in (2^31, 2^32] with its
   exponent for the case below 2^32 */
static vf_t vf_from_quotient(int sign, u128 quotient, long exp_below)
{
  u128 sig;
  long exp;

  if (quotient <= ((u128)1 << 31) || quotient > ((u128)1 << 32))
    note("cmx_vec_model: iteration result outside (2^31, 2^32]\n");
  if (quotient >= ((u128)1 << 32)) {
    sig = round_even(quotient, msb128(quotient) - 23);
    exp = exp_below + 1 + (msb128(quotient) - 32);
  } else {
    sig = round_even(quotient, 8);
    exp = exp_below;
  }
  if (sig >> 24) {
    sig >>= 1;
    exp += 1;
  }
  if (exp > VF_EXP_MAX)
    return vf_inf(sign);
  if (exp < VF_EXP_MIN)
    return vf_zero(sign);
  return vf_make(sign, VF_NORMAL, (int)exp, (uint32_t)sig);
}

/* ---- Reciprocal ----------------------------------------------------------- */
static vf_t vf_recip(vf_t v)
{
  i128 m;
  i128 y0;
  i128 e1;
  i128 y1;
  i128 e2;
  i128 y2;

  tables_build();
  if (v.kind == VF_NAN)
    return vf_nan();
  if (v.kind == VF_ZERO)
    return vf_inf(v.sign);
  if (v.kind == VF_INF)
    return vf_zero(v.sign);

  m  = v.sig;
  y0 = table_recip[(v.sig >> 15) & 0xFF];
  e1 = ((i128)1 << 41) - m * y0;
  y1 = floor_shift(y0 * e1, 27);
  e2 = floor_shift(((i128)1 << 54) - m * y1, 22);
  y2 = floor_shift(y1 * e2, 29);
  if (y2 <= 0) {
    note("cmx_vec_model: reciprocal iteration not positive\n");
    return vf_nan();
  }
  return vf_from_quotient(v.sign, (u128)y2, -(long)v.exp - 1);
}

/* ---- Reciprocal square root ----------------------------------------------- */
static vf_t vf_rsqrt(vf_t v)
{
  i128 x;
  long h;
  i128 y0;
  i128 h0;
  i128 y1;
  i128 h1;
  i128 y2;

  tables_build();
  if (v.kind == VF_NAN)
    return vf_nan();
  if (v.kind == VF_ZERO)
    return vf_inf(0);
  if (v.sign)
    return vf_nan();
  if (v.kind == VF_INF)
    return vf_zero(0);

  if ((v.exp & 1) == 0) {
    x = v.sig;
    h = v.exp;
  } else {
    x = (i128)v.sig << 1;
    h = v.exp - 1;
  }
  y0 = table_rsqrt[(int)(x >> 16)];
  h0 = ((i128)3 << 30) - floor_shift(x * y0 * y0, 27);
  y1 = floor_shift(y0 * h0, 17);
  h1 = ((i128)3 << 32) - floor_shift(x * floor_shift(y1 * y1, 30), 23);
  y2 = floor_shift(y1 * h1, 32);
  if (y2 <= 0) {
    note("cmx_vec_model: reciprocal square root iteration not positive\n");
    return vf_nan();
  }
  return vf_from_quotient(0, (u128)y2, -h / 2 - 1);
}

/* ---- ceil(t) as an integer-valued internal float -------------------------- */
static vf_t vf_ceil(vf_t t)
{
  uint32_t whole;
  uint32_t rest;
  int      drop;

  if (t.kind == VF_ZERO)
    return vf_zero(0);
  if (t.exp >= 23)
    return t;
  if (t.exp < 0)
    return t.sign ? vf_zero(0) : vf_from_int(1);
  drop  = 23 - t.exp;
  whole = t.sig >> drop;
  rest  = t.sig & ((1u << drop) - 1);
  if (!t.sign)
    return vf_from_int(whole + (rest ? 1u : 0u));
  return whole ? vf_neg(vf_from_int(whole)) : vf_zero(0);
}

/* min(a - b, 63) for integer-valued a >= b. The difference is an exact
   integer, and any difference that rounds is far above 63. */
static int vf_rise(vf_t a, vf_t b)
{
  vf_t diff = vf_sub(a, b);

  if (diff.kind == VF_ZERO)
    return 0;
  if (diff.kind != VF_NORMAL || diff.sign)
    note("cmx_vec_model: scale rise is not a positive integer\n");
  if (diff.exp >= 6)
    return RISE_LIMIT;
  return (int)(diff.sig >> (23 - diff.exp));
}

/* ---- Input decode --------------------------------------------------------- */
static vf_t vf_decode(int fmt, uint32_t bits, int *subnormal)
{
  int      sign;
  int      exponent;
  uint32_t mantissa;

  *subnormal = 0;
  if (fmt == FMT_E4M3) {
    sign     = (bits >> 7) & 1;
    exponent = (bits >> 3) & 0xF;
    mantissa = bits & 7;
    if ((bits & 0x7F) == 0x7F)
      return vf_nan();
    if (exponent == 0) {
      if (mantissa == 0)
        return vf_zero(sign);
      *subnormal = 1;
      return vf_round(sign, mantissa, -9);
    }
    return vf_make(sign, VF_NORMAL, exponent - 7, (8u | mantissa) << 20);
  }

  if (fmt == FMT_BF16)
    bits <<= 16;
  sign     = (int)(bits >> 31);
  exponent = (int)((bits >> 23) & 0xFF);
  mantissa = bits & 0x7FFFFF;
  if (exponent == 255)
    return mantissa ? vf_nan() : vf_inf(sign);
  if (exponent == 0) {
    if (mantissa != 0)
      *subnormal = 1;
    return vf_zero(sign);
  }
  return vf_make(sign, VF_NORMAL, exponent - 127, VF_HIDDEN | mantissa);
}

/* FP32 field taken at its exact value, subnormals included */
static vf_t vf_decode_exact(uint32_t bits)
{
  int      sign = (int)(bits >> 31);
  int      exponent = (int)((bits >> 23) & 0xFF);
  uint32_t mantissa = bits & 0x7FFFFF;

  if (exponent == 255)
    return mantissa ? vf_nan() : vf_inf(sign);
  if (exponent == 0)
    return vf_round(sign, mantissa, -149);
  return vf_make(sign, VF_NORMAL, exponent - 127, VF_HIDDEN | mantissa);
}

/* ---- Output encode -------------------------------------------------------- */
typedef struct {
  int      bytes;
  int      precision;
  int      exp_min;
  int      exp_max;
  int      bias;
  uint32_t max_sig;
  uint32_t sign_bit;
  uint32_t quiet_nan;
} out_format_t;

static const out_format_t out_formats[3] = {
    /* bytes p    emin  emax  bias  max_sig      sign         quiet NaN */
    {4,    24, -126,  127,  127,  0xFFFFFFu,   0x80000000u, 0x7FC00000u},
    {2,     8, -126,  127,  127,  0xFFu,       0x8000u,     0x7FC0u},
    {1,     4,   -6,    8,    7,  0xEu,        0x80u,       0x7Fu}};

static uint32_t format_max(const out_format_t *format)
{
  uint32_t hidden = 1u << (format->precision - 1);

  return ((uint32_t)(format->exp_max + format->bias) << (format->precision - 1)) |
         (format->max_sig - hidden);
}

static uint32_t vf_encode(int fmt, vf_t value, int *saturated, int *is_nan)
{
  const out_format_t *format = &out_formats[fmt];
  uint32_t            sign = value.sign ? format->sign_bit : 0;
  uint32_t            hidden = 1u << (format->precision - 1);
  int                 exponent;
  int                 quantum;
  int                 shift;
  u128                sig;

  *saturated = 0;
  *is_nan = 0;
  if (value.kind == VF_NAN) {
    *is_nan = 1;
    return format->quiet_nan;
  }
  if (value.kind == VF_ZERO)
    return sign;
  if (value.kind == VF_INF) {
    *saturated = 1;
    return sign | format_max(format);
  }

  exponent = value.exp < format->exp_min ? format->exp_min : value.exp;
  quantum  = exponent - (format->precision - 1);
  shift    = quantum - (value.exp - 23);
  sig      = round_even(value.sig, shift);
  if (sig == 0)
    return sign;
  if (sig >> format->precision) {
    sig >>= 1;
    quantum += 1;
  }
  if (sig < hidden)
    return sign | (uint32_t)sig;

  exponent = quantum + format->precision - 1;
  if (exponent > format->exp_max || (exponent == format->exp_max && sig > format->max_sig)) {
    *saturated = 1;
    return sign | format_max(format);
  }
  return sign | ((uint32_t)(exponent + format->bias) << (format->precision - 1)) |
         ((uint32_t)sig - hidden);
}

/* ---- Self-test access ----------------------------------------------------- */
uint64_t cmx_vf_add(uint64_t a, uint64_t b)
{
  return vf_pack(vf_add(vf_unpack(a), vf_unpack(b)));
}

uint64_t cmx_vf_mul(uint64_t a, uint64_t b)
{
  return vf_pack(vf_mul(vf_unpack(a), vf_unpack(b)));
}

uint64_t cmx_vf_exp2(uint64_t d)
{
  return vf_pack(vf_exp2(vf_unpack(d)));
}

uint64_t cmx_vf_recip(uint64_t v)
{
  return vf_pack(vf_recip(vf_unpack(v)));
}

uint64_t cmx_vf_rsqrt(uint64_t v)
{
  return vf_pack(vf_rsqrt(vf_unpack(v)));
}

uint64_t cmx_vf_decode(int fmt, uint32_t bits, int *subnormal)
{
  return vf_pack(vf_decode(fmt, bits, subnormal));
}

uint32_t cmx_vf_encode(int fmt, uint64_t v, int *saturated)
{
  int is_nan;

  return vf_encode(fmt, vf_unpack(v), saturated, &is_nan);
}

uint32_t cmx_vf_table(int table, int index)
{
  tables_build();
  if (table == 0)
    return table_exp[index & 63];
  if (table == 1)
    return table_recip[index & 255];
  return table_rsqrt[index & 511];
}

/* ==========================================================================
 * Scaled accumulators
 * ========================================================================== */
typedef struct {
  int  taken;
  int  k;
  i128 a;
} acc_t;

/* Norm term with scale ev + 1 */
static void acc_add(acc_t *acc, vf_t v)
{
  int  kv;
  int  k_new;
  int  rise;
  int  shift;
  i128 term;

  if (v.kind == VF_ZERO)
    return;
  if (v.kind != VF_NORMAL) {
    note("cmx_vec_model: accumulator term is not finite\n");
    return;
  }
  kv = v.exp + 1;
  if (!acc->taken) {
    k_new = kv;
    rise  = 0;
  } else {
    k_new = acc->k > kv ? acc->k : kv;
    rise  = k_new - acc->k > RISE_LIMIT ? RISE_LIMIT : k_new - acc->k;
  }
  shift = v.exp - 23 + ACC_FRACTION - k_new;
  term  = shift >= 0 ? (i128)v.sig << shift
                     : (-shift >= 64 ? 0 : (i128)((uint64_t)v.sig >> -shift));
  if (v.sign)
    term = -term;
  acc->a     = floor_shift(acc->a, rise) + term;
  acc->k     = k_new;
  acc->taken = 1;
}

/* Exact lane combine, rounded once */
static vf_t acc_combine(const acc_t *lanes, int count)
{
  int  big_k = 0;
  int  any = 0;
  i128 sum = 0;
  int  l;

  for (l = 0; l < count; l++) {
    if (!lanes[l].taken)
      continue;
    if (!any || lanes[l].k > big_k)
      big_k = lanes[l].k;
    any = 1;
  }
  if (!any)
    return vf_zero(0);
  for (l = 0; l < count; l++) {
    int drop;

    if (!lanes[l].taken)
      continue;
    drop = big_k - lanes[l].k > RISE_LIMIT ? RISE_LIMIT : big_k - lanes[l].k;
    sum += floor_shift(lanes[l].a, drop);
  }
  if (sum < 0)
    return vf_round(1, (u128)0 - (u128)sum, big_k - ACC_FRACTION);
  return vf_round(0, (u128)sum, big_k - ACC_FRACTION);
}

/* SOFTMAX lane: running ceiling and exp2 terms */
typedef struct {
  int  taken;
  vf_t k;
  i128 a;
} soft_lane_t;

static void soft_add(soft_lane_t *lane, vf_t t)
{
  vf_t ceiling = vf_ceil(t);
  vf_t k_new;
  vf_t weight;
  int  rise;
  int  shift;
  i128 term;

  if (!lane->taken) {
    k_new = ceiling;
    rise  = 0;
  } else {
    k_new = vf_compare(ceiling, lane->k) > 0 ? ceiling : lane->k;
    rise  = vf_rise(k_new, lane->k);
  }
  weight = vf_exp2(vf_sub(t, k_new));
  if (weight.kind == VF_ZERO)
    return;

  /* T = floor(e 2^40) */
  shift = weight.exp - 23 + ACC_FRACTION;
  term  = shift >= 0 ? (i128)weight.sig << shift
                     : (-shift >= 64 ? 0 : (i128)((uint64_t)weight.sig >> -shift));
  lane->a     = floor_shift(lane->a, rise) + term;
  lane->k     = k_new;
  lane->taken = 1;
}

/* S without the factor 2^K, and K */
static int soft_combine(const soft_lane_t *lanes, int count, vf_t *sum_out, vf_t *big_k)
{
  int  any = 0;
  i128 sum = 0;
  int  l;

  *big_k = vf_zero(0);
  for (l = 0; l < count; l++) {
    if (!lanes[l].taken)
      continue;
    if (!any || vf_compare(lanes[l].k, *big_k) > 0)
      *big_k = lanes[l].k;
    any = 1;
  }
  if (!any) {
    *sum_out = vf_zero(0);
    return 0;
  }
  for (l = 0; l < count; l++)
    if (lanes[l].taken)
      sum += floor_shift(lanes[l].a, vf_rise(*big_k, lanes[l].k));
  *sum_out = vf_round(0, (u128)sum, -ACC_FRACTION);
  return 1;
}

/* ==========================================================================
 * Descriptor decode and validation
 * ========================================================================== */
typedef struct {
  uint32_t word[8];
  unsigned opcode;
  unsigned in_fmt;
  unsigned out_fmt;
  unsigned nan_policy;
  unsigned in_place;
  unsigned irq_en;
  unsigned causal;
  int      mask_offset;
  unsigned rows;
  unsigned len;
  unsigned x_base;
  unsigned x_stride;
  unsigned y_base;
  unsigned y_stride;
  unsigned p_base;
  uint32_t scale;
  uint32_t eps;
  unsigned in_bytes;
  unsigned out_bytes;
  uint64_t x_row_beats;
  uint64_t y_row_beats;
  uint64_t p_beats;
} vdesc_t;

typedef struct {
  uint64_t lo;
  uint64_t hi;
} region_t;

typedef struct {
  region_t x;
  region_t y;
  region_t p;
  region_t ring;
  int      has_p;
} vregions_t;

static unsigned field(uint32_t word, int low, int bits)
{
  return (word >> low) & (bits >= 32 ? 0xFFFFFFFFu : ((1u << bits) - 1));
}

static unsigned format_bytes(unsigned fmt)
{
  return fmt == FMT_FP32 ? 4 : fmt == FMT_BF16 ? 2 : 1;
}

static void vdesc_decode(const uint8_t *beat, vdesc_t *desc)
{
  uint32_t *w = desc->word;
  int       i;

  memset(desc, 0, sizeof *desc);
  for (i = 0; i < 8; i++)
    w[i] = (uint32_t)beat[4 * i] | ((uint32_t)beat[4 * i + 1] << 8) |
           ((uint32_t)beat[4 * i + 2] << 16) | ((uint32_t)beat[4 * i + 3] << 24);
  desc->opcode      = field(w[0], 0, 4);
  desc->in_fmt      = field(w[0], 4, 2);
  desc->out_fmt     = field(w[0], 6, 2);
  desc->nan_policy  = field(w[0], 8, 1);
  desc->in_place    = field(w[0], 9, 1);
  desc->irq_en      = field(w[0], 10, 1);
  desc->causal      = field(w[0], 11, 1);
  desc->mask_offset = (int)field(w[0], 14, 18) - ((w[0] >> 31) ? (1 << 18) : 0);
  desc->rows        = field(w[1], 0, 17);
  desc->len         = field(w[2], 0, 17);
  desc->x_base      = field(w[3], 0, 16);
  desc->x_stride    = field(w[3], 16, 16);
  desc->y_base      = field(w[4], 0, 16);
  desc->y_stride    = field(w[4], 16, 16);
  desc->p_base      = field(w[5], 0, 16);
  desc->scale       = w[6];
  desc->eps         = w[7];
  desc->in_bytes    = format_bytes(desc->in_fmt);
  desc->out_bytes   = format_bytes(desc->out_fmt);
  desc->x_row_beats = ceil_div((uint64_t)desc->len * desc->in_bytes, BEAT_BYTES);
  desc->y_row_beats = ceil_div((uint64_t)desc->len * desc->out_bytes, BEAT_BYTES);
  desc->p_beats     = ceil_div(desc->len, LANES);
}

static region_t make_region(uint64_t base, uint64_t rows, uint64_t stride, uint64_t row_beats)
{
  region_t region;

  region.lo = base;
  region.hi = base + (rows - 1) * stride + row_beats;
  return region;
}

static int regions_meet(region_t first, region_t second)
{
  return first.lo < second.hi && second.lo < first.hi;
}

static int vdesc_validate(const vdesc_t *desc, unsigned ring_base, vregions_t *regions)
{
  const uint32_t *extra;
  int             softmax = desc->opcode == OP_SOFTMAX;
  unsigned        max_len = softmax ? MAX_LEN_SOFT : MAX_LEN_NORM;
  int             i;

  /* opcode and formats */
  if (desc->opcode < OP_SOFTMAX || desc->opcode > OP_RMSNORM)
    return ST_BAD_OPCODE;
  if (desc->in_fmt == 3 || desc->out_fmt == 3)
    return ST_BAD_FORMAT;

  /* reserved bits */
  extra = softmax ? reserved_softmax : reserved_norm;
  for (i = 0; i < 8; i++) {
    uint32_t mask = reserved_common[i] | extra[i];

    if (softmax && !desc->causal)
      mask |= reserved_no_causal[i];
    if (desc->word[i] & mask)
      return ST_BAD_RESERVED;
  }

  /* dimensions */
  if (desc->rows == 0 || desc->rows > MAX_ROWS || desc->len == 0 || desc->len > max_len)
    return ST_BAD_DIM;

  /* value fields */
  if (softmax) {
    unsigned biased = field(desc->scale, 23, 8);

    if (biased == 0 || biased == 255)
      return ST_BAD_FIELD;
  } else {
    if ((desc->eps >> 31) || field(desc->eps, 23, 8) == 255)
      return ST_BAD_FIELD;
  }

  /* regions */
  memset(regions, 0, sizeof *regions);
  regions->x = make_region(desc->x_base, desc->rows, desc->x_stride, desc->x_row_beats);
  regions->y = make_region(desc->y_base, desc->rows, desc->y_stride, desc->y_row_beats);
  regions->ring.lo = ring_base;
  regions->ring.hi = (uint64_t)ring_base + RING_SLOTS;
  regions->has_p = !softmax;
  if (!softmax) {
    regions->p.lo = desc->p_base;
    regions->p.hi = desc->p_base + desc->p_beats * (desc->opcode == OP_LAYERNORM ? 2 : 1);
  }
  if (regions->x.hi > SPAD_BEATS || regions->y.hi > SPAD_BEATS ||
      (regions->has_p && regions->p.hi > SPAD_BEATS))
    return ST_BAD_REGION;
  if (desc->rows > 1 &&
      (desc->x_stride < desc->x_row_beats || desc->y_stride < desc->y_row_beats))
    return ST_BAD_REGION;

  /* overlap */
  if (regions->has_p && regions_meet(regions->y, regions->p))
    return ST_BAD_OVERLAP;
  if (regions_meet(regions->y, regions->ring))
    return ST_BAD_OVERLAP;
  if (regions_meet(regions->y, regions->x)) {
    int in_place = desc->in_place && desc->y_base == desc->x_base &&
                   desc->y_stride == desc->x_stride && desc->out_bytes <= desc->in_bytes;

    if (!in_place)
      return ST_BAD_OVERLAP;
  }
  return ST_OK;
}

/* ==========================================================================
 * Slot records
 * ========================================================================== */
typedef struct {
  int       valid;
  int       has_data;
  int       code;
  uint32_t  word[8];
  uint32_t  entry[4];
  uint64_t  y_lo;
  uint64_t  y_hi;
  uint32_t *strobe;
  uint8_t  *state;
  uint8_t  *x_rows;
  uint8_t  *params;
  uint64_t  x_bytes;
  uint64_t  p_lo;
  uint64_t  p_hi;
} vslot_t;

static vslot_t vslots[RING_SLOTS];
static FILE   *vtrace;
static int     vtrace_declared = -1;

static void vslot_clear(vslot_t *record)
{
  free(record->strobe);
  free(record->state);
  free(record->x_rows);
  free(record->params);
  memset(record, 0, sizeof *record);
}

void cmx_vec_model_spad_reset(void)
{
  int slot;

  for (slot = 0; slot < RING_SLOTS; slot++)
    vslot_clear(&vslots[slot]);
}

/* ==========================================================================
 * Command execution
 * ========================================================================== */
typedef struct {
  uint64_t nan_count;
  uint64_t subnormal_count;
  uint64_t sat_count;
  uint64_t suppressed;
  int      nan_zeroed;
  int      nan_out;
  int      empty_row;
} vcounts_t;

typedef struct {
  vf_t    *x;
  vf_t    *t;
  vf_t    *y;
  uint8_t *cls;
  uint8_t *drop;
} row_work_t;

static uint32_t read_element(const uint8_t *row, unsigned j, unsigned bytes)
{
  uint32_t value = 0;
  unsigned y;

  for (y = 0; y < bytes; y++)
    value |= (uint32_t)row[j * bytes + y] << (8 * y);
  return value;
}

static uint64_t kept_length(const vdesc_t *desc, uint64_t row)
{
  int64_t kept;

  if (desc->opcode != OP_SOFTMAX || !desc->causal)
    return desc->len;
  kept = (int64_t)row + desc->mask_offset + 1;
  if (kept < 0)
    return 0;
  return (uint64_t)kept > desc->len ? desc->len : (uint64_t)kept;
}

/* Statistics pass classes and counts. Returns 1 for a NaN row. */
static int classify_row(const vdesc_t *desc, const uint8_t *row, uint64_t row_beat,
                        uint64_t kept, vf_t scale, row_work_t *work, vcounts_t *counts,
                        int *stats_error)
{
  unsigned per_beat = BEAT_BYTES / desc->in_bytes;
  int      softmax = desc->opcode == OP_SOFTMAX;
  int      zero_policy = desc->nan_policy == 1;
  int      nan_row = 0;
  uint64_t j;

  *stats_error = 0;
  for (j = 0; j < desc->len; j++) {
    uint64_t beat = row_beat + j / per_beat;
    int      subnormal;
    int      nan_class;
    vf_t     x;

    work->x[j] = vf_zero(0);
    work->t[j] = vf_zero(0);
    if (j >= kept) {
      work->cls[j] = CLS_MASKED;
      continue;
    }
    if (cmx_spad_bad[beat & (SPAD_BEATS - 1)] & BAD_PORT_A) {
      work->cls[j] = CLS_UNREAD;
      *stats_error = 1;
      continue;
    }

    x = vf_decode((int)desc->in_fmt, read_element(row, (unsigned)j, desc->in_bytes),
                  &subnormal);
    if (subnormal)
      counts->subnormal_count++;
    if (softmax) {
      vf_t t = vf_mul(x, scale);

      nan_class = x.kind == VF_NAN || (t.kind == VF_INF && !t.sign);
      work->x[j] = x;
      work->t[j] = t;
      if (nan_class)
        work->cls[j] = zero_policy ? CLS_WEIGHT_ZERO : CLS_NAN;
      else if (t.kind == VF_INF)
        work->cls[j] = CLS_WEIGHT_ZERO;
      else
        work->cls[j] = CLS_FINITE;
    } else {
      nan_class = x.kind == VF_NAN || x.kind == VF_INF;
      if (nan_class && zero_policy) {
        work->x[j] = vf_zero(0);
        work->cls[j] = CLS_FINITE;
      } else {
        work->x[j] = x;
        work->cls[j] = nan_class ? CLS_NAN : CLS_FINITE;
      }
    }
    if (nan_class) {
      counts->nan_count++;
      if (zero_policy)
        counts->nan_zeroed = 1;
      else
        nan_row = 1;
    }
  }
  return nan_row;
}

/* Values of one row, before the encode. Returns 1 for an empty SOFTMAX row. */
static int row_values(const vdesc_t *desc, row_work_t *work, uint64_t kept, vf_t inv_len,
                      vf_t eps, const vf_t *gamma, const vf_t *beta)
{
  int      lanes = desc->in_fmt == FMT_FP32 ? 8 : LANES;
  uint64_t j;

  if (desc->opcode == OP_SOFTMAX) {
    soft_lane_t soft[LANES];
    vf_t        sum;
    vf_t        big_k;
    vf_t        inv_sum;

    memset(soft, 0, sizeof soft);
    for (j = 0; j < kept; j++)
      if (work->cls[j] == CLS_FINITE)
        soft_add(&soft[j % (uint64_t)lanes], work->t[j]);
    if (!soft_combine(soft, lanes, &sum, &big_k)) {
      for (j = 0; j < desc->len; j++)
        work->y[j] = vf_zero(0);
      return 1;
    }
    inv_sum = vf_recip(sum);
    for (j = 0; j < desc->len; j++) {
      if (j < kept && work->cls[j] == CLS_FINITE)
        work->y[j] = vf_mul(vf_exp2(vf_sub(work->t[j], big_k)), inv_sum);
      else
        work->y[j] = vf_zero(0);
    }
    return 0;
  }

  if (desc->opcode == OP_LAYERNORM) {
    acc_t first[LANES];
    acc_t second[LANES];
    vf_t  x0 = work->x[0];
    vf_t  m1;
    vf_t  m2;
    vf_t  mean;
    vf_t  var;
    vf_t  r;

    memset(first, 0, sizeof first);
    memset(second, 0, sizeof second);
    for (j = 0; j < desc->len; j++) {
      vf_t d = vf_sub(work->x[j], x0);

      acc_add(&first[j % (uint64_t)lanes], d);
      acc_add(&second[j % (uint64_t)lanes], vf_mul(d, d));
    }
    m1   = vf_mul(acc_combine(first, lanes), inv_len);
    mean = vf_add(x0, m1);
    m2   = vf_mul(acc_combine(second, lanes), inv_len);
    var  = vf_sub(m2, vf_mul(m1, m1));
    if (var.kind == VF_ZERO || var.sign)
      var = vf_zero(0);
    r = vf_rsqrt(vf_add(var, eps));
    for (j = 0; j < desc->len; j++) {
      vf_t u = vf_sub(work->x[j], mean);
      vf_t v = vf_mul(u, r);
      vf_t w = vf_mul(v, gamma[j]);

      work->y[j] = vf_add(w, beta[j]);
    }
    return 0;
  }

  {
    acc_t squares[LANES];
    vf_t  r;

    memset(squares, 0, sizeof squares);
    for (j = 0; j < desc->len; j++)
      acc_add(&squares[j % (uint64_t)lanes], vf_mul(work->x[j], work->x[j]));
    r = vf_rsqrt(vf_add(vf_mul(acc_combine(squares, lanes), inv_len), eps));
    for (j = 0; j < desc->len; j++)
      work->y[j] = vf_mul(vf_mul(work->x[j], r), gamma[j]);
  }
  return 0;
}

static int execute(const vdesc_t *desc, vslot_t *record, vcounts_t *counts)
{
  unsigned   in_per_beat = BEAT_BYTES / desc->in_bytes;
  unsigned   out_per_beat = BEAT_BYTES / desc->out_bytes;
  int        softmax = desc->opcode == OP_SOFTMAX;
  vf_t       scale = vf_decode_exact(desc->scale);
  vf_t       eps = vf_decode_exact(desc->eps);
  vf_t       inv_len = vf_recip(vf_from_int(desc->len));
  vf_t      *gamma = NULL;
  vf_t      *beta = NULL;
  int        param_error = 0;
  row_work_t work;
  uint64_t   row;
  uint64_t   j;
  uint64_t   i;
  int        ok;

  /* working storage */
  memset(&work, 0, sizeof work);
  work.x    = (vf_t *)calloc(desc->len, sizeof(vf_t));
  work.t    = (vf_t *)calloc(desc->len, sizeof(vf_t));
  work.y    = (vf_t *)calloc(desc->len, sizeof(vf_t));
  work.cls  = (uint8_t *)calloc(desc->len, 1);
  work.drop = (uint8_t *)calloc(desc->y_row_beats, 1);
  gamma     = (vf_t *)calloc(desc->len, sizeof(vf_t));
  beta      = (vf_t *)calloc(desc->len, sizeof(vf_t));
  ok = work.x && work.t && work.y && work.cls && work.drop && gamma && beta;
  if (!ok) {
    note("cmx_vec_model: out of memory for R %u L %u\n", desc->rows, desc->len);
    goto done;
  }

  /* parameter load */
  for (j = 0; j < desc->len; j++) {
    gamma[j] = vf_make(0, VF_NORMAL, 0, VF_HIDDEN);
    beta[j]  = vf_zero(0);
  }
  if (!softmax) {
    int      subnormal;
    uint64_t beats = desc->p_beats * (desc->opcode == OP_LAYERNORM ? 2 : 1);

    for (i = 0; i < beats; i++)
      if (cmx_spad_bad[(desc->p_base + i) & (SPAD_BEATS - 1)] & BAD_PORT_B)
        param_error = 1;
    for (j = 0; j < desc->len; j++) {
      gamma[j] = vf_decode(FMT_BF16, read_element(record->params, (unsigned)j, 2), &subnormal);
      if (desc->opcode == OP_LAYERNORM)
        beta[j] = vf_decode(FMT_BF16,
                            read_element(record->params + desc->p_beats * BEAT_BYTES,
                                         (unsigned)j, 2),
                            &subnormal);
    }
  }

  for (row = 0; row < desc->rows; row++) {
    const uint8_t *x_row = record->x_rows + row * desc->x_row_beats * BEAT_BYTES;
    uint64_t       x_beat = desc->x_base + row * desc->x_stride;
    uint64_t       y_beat = desc->y_base + row * desc->y_stride;
    uint64_t       y_index = y_beat - record->y_lo;
    uint64_t       kept = kept_length(desc, row);
    uint64_t       read_beats = ceil_div(kept * desc->in_bytes, BEAT_BYTES);
    uint8_t       *y_bytes = &cmx_spad_golden[(y_beat & (SPAD_BEATS - 1)) * BEAT_BYTES];
    int            stats_error;
    int            nan_row;
    int            empty = 0;
    int            dropped = 0;
    uint64_t       b;

    /* statistics pass */
    nan_row = classify_row(desc, x_row, x_beat, kept, scale, &work, counts, &stats_error);
    if (stats_error || param_error) {
      for (b = 0; b < desc->y_row_beats; b++)
        record->state[y_index + b] = BEAT_DROPPED;
      counts->suppressed++;
      continue;
    }

    /* values */
    if (nan_row) {
      for (j = 0; j < desc->len; j++)
        work.y[j] = j < kept ? vf_nan() : vf_zero(0);
    } else {
      empty = row_values(desc, &work, kept, inv_len, eps, gamma, beta);
    }

    /* output pass reads */
    memset(work.drop, 0, desc->y_row_beats);
    for (b = 0; b < read_beats; b++) {
      uint64_t first;
      uint64_t last;

      if (!(cmx_spad_bad[(x_beat + b) & (SPAD_BEATS - 1)] & BAD_PORT_B))
        continue;
      first = b * in_per_beat;
      last  = (b + 1) * in_per_beat - 1;
      if (last >= desc->len)
        last = desc->len - 1;
      for (j = first / out_per_beat; j <= last / out_per_beat; j++)
        work.drop[j] = 1;
      dropped = 1;
    }
    if (dropped)
      counts->suppressed++;
    else if (empty)
      counts->empty_row = 1;

    /* writes */
    for (b = 0; b < desc->y_row_beats; b++) {
      uint32_t strobe = 0;

      if (work.drop[b]) {
        record->state[y_index + b] = BEAT_DROPPED;
        continue;
      }
      for (j = b * out_per_beat; j < (b + 1) * out_per_beat && j < desc->len; j++) {
        int      saturated;
        int      is_nan;
        uint32_t code = vf_encode((int)desc->out_fmt, work.y[j], &saturated, &is_nan);
        unsigned y;

        counts->sat_count += (uint64_t)saturated;
        if (is_nan)
          counts->nan_out = 1;
        for (y = 0; y < desc->out_bytes; y++) {
          unsigned offset = (unsigned)(j * desc->out_bytes) + y;

          y_bytes[offset] = (uint8_t)(code >> (8 * y));
          strobe |= 1u << (offset % BEAT_BYTES);
        }
      }
      record->state[y_index + b]  = BEAT_EXPECTED;
      record->strobe[y_index + b] = strobe;
    }
  }

done:
  free(work.x);
  free(work.t);
  free(work.y);
  free(work.cls);
  free(work.drop);
  free(gamma);
  free(beta);
  return ok;
}

static uint32_t saturate32(uint64_t value)
{
  return value > 0xFFFFFFFFu ? 0xFFFFFFFFu : (uint32_t)value;
}

static void fill_entry(uint32_t *entry, int code, const vcounts_t *counts)
{
  uint32_t flags = 0;
  uint64_t suppressed = counts->suppressed > 0xFFFF ? 0xFFFF : counts->suppressed;

  if (counts->nan_zeroed)
    flags |= FLAG_NAN_ZEROED;
  if (counts->nan_out)
    flags |= FLAG_NAN_OUT;
  if (counts->sat_count)
    flags |= FLAG_SATURATED;
  if (counts->suppressed)
    flags |= FLAG_SUPPRESSED;
  if (counts->empty_row)
    flags |= FLAG_EMPTY_ROW;
  entry[0] = (uint32_t)code | (flags << 8) | ((uint32_t)suppressed << 16);
  entry[1] = saturate32(counts->nan_count);
  entry[2] = saturate32(counts->subnormal_count);
  entry[3] = saturate32(counts->sat_count);
}

/* Inputs as the command reads them, taken before any of its writes */
static int snapshot(const vdesc_t *desc, const vregions_t *regions, vslot_t *record)
{
  uint64_t row_bytes = desc->x_row_beats * BEAT_BYTES;
  uint64_t row;

  record->x_bytes = desc->rows * row_bytes;
  record->x_rows  = (uint8_t *)malloc(record->x_bytes);
  record->p_lo    = regions->has_p ? regions->p.lo : 0;
  record->p_hi    = regions->has_p ? regions->p.hi : 0;
  record->params  = (uint8_t *)calloc((record->p_hi - record->p_lo) * BEAT_BYTES + 1, 1);
  record->y_lo    = regions->y.lo;
  record->y_hi    = regions->y.hi;
  record->strobe  = (uint32_t *)calloc(record->y_hi - record->y_lo, sizeof(uint32_t));
  record->state   = (uint8_t *)calloc(record->y_hi - record->y_lo, 1);
  if (!record->x_rows || !record->params || !record->strobe || !record->state)
    return 0;
  for (row = 0; row < desc->rows; row++)
    memcpy(record->x_rows + row * row_bytes,
           &cmx_spad_golden[(desc->x_base + row * desc->x_stride) * BEAT_BYTES], row_bytes);
  if (record->p_hi > record->p_lo)
    memcpy(record->params, &cmx_spad_golden[record->p_lo * BEAT_BYTES],
           (record->p_hi - record->p_lo) * BEAT_BYTES);
  return 1;
}

int cmx_vec_model_exec(int ring_base, int slot, svBitVecVal *entry)
{
  vslot_t   *record;
  unsigned   base = (unsigned)ring_base & 0xFFC0u;
  unsigned   desc_beat;
  vdesc_t    desc;
  vregions_t regions;
  vcounts_t  counts;
  int        code;
  int        w;

  slot &= RING_SLOTS - 1;
  record = &vslots[slot];
  vslot_clear(record);
  memset(&counts, 0, sizeof counts);
  desc_beat = (base + (unsigned)slot) & (SPAD_BEATS - 1);
  vdesc_decode(&cmx_spad_golden[desc_beat * BEAT_BYTES], &desc);
  memcpy(record->word, desc.word, sizeof record->word);
  record->valid = 1;

  /* descriptor read and validation */
  if (cmx_spad_bad[desc_beat] & BAD_PORT_A)
    code = ST_DESC_READ_ERROR;
  else
    code = vdesc_validate(&desc, base, &regions);

  /* data path */
  if (code == ST_OK) {
    record->has_data = 1;
    if (!snapshot(&desc, &regions, record) || !execute(&desc, record, &counts)) {
      note("cmx_vec_model: slot %d could not be run\n", slot);
      record->code = -1;
      memset(&counts, 0, sizeof counts);
      fill_entry(record->entry, 0xFF, &counts);
      for (w = 0; w < 4; w++)
        entry[w] = record->entry[w];
      return -1;
    }
    code = counts.suppressed ? ST_READ_ERROR : ST_OK;
  }

  record->code = code;
  fill_entry(record->entry, code, &counts);
  for (w = 0; w < 4; w++)
    entry[w] = record->entry[w];
  return code;
}

/* ==========================================================================
 * Checks against the DUT image
 * ========================================================================== */
int cmx_vec_model_check_write(int slot, int beat, const svBitVecVal *strb)
{
  vslot_t *record = &vslots[slot & (RING_SLOTS - 1)];
  uint64_t index;
  uint8_t *state;

  beat &= SPAD_BEATS - 1;
  if (!record->has_data || (uint64_t)beat < record->y_lo || (uint64_t)beat >= record->y_hi) {
    note("cmx_vec_model: slot %d write to beat 0x%04x is outside its Y region\n", slot, beat);
    return 1;
  }
  index = (uint64_t)beat - record->y_lo;
  state = &record->state[index];
  switch (*state) {
  case BEAT_NONE:
    note("cmx_vec_model: slot %d write to beat 0x%04x is not a beat of a Y row\n", slot, beat);
    return 1;
  case BEAT_DROPPED:
    note("cmx_vec_model: slot %d write to beat 0x%04x of a dropped or suppressed beat\n", slot,
         beat);
    return 1;
  case BEAT_WRITTEN:
    note("cmx_vec_model: slot %d beat 0x%04x written twice\n", slot, beat);
    return 1;
  default:
    break;
  }
  if (strb[0] != record->strobe[index]) {
    note("cmx_vec_model: slot %d beat 0x%04x strobe %08x, expected %08x\n", slot, beat,
         (unsigned)strb[0], (unsigned)record->strobe[index]);
    return 1;
  }
  *state = BEAT_WRITTEN;
  return 0;
}

int cmx_vec_model_check_complete(int slot)
{
  vslot_t *record = &vslots[slot & (RING_SLOTS - 1)];
  uint64_t index;
  int      missing = 0;

  if (!record->has_data)
    return 0;
  for (index = 0; index < record->y_hi - record->y_lo; index++) {
    if (record->state[index] != BEAT_EXPECTED)
      continue;
    if (missing == 0)
      note("cmx_vec_model: slot %d beat 0x%04lx never written\n", slot,
           (unsigned long)(record->y_lo + index));
    missing++;
  }
  return missing;
}

int cmx_vec_model_compare(int lo_beat, int hi_beat)
{
  long lo = lo_beat < 0 ? 0 : lo_beat;
  long hi = hi_beat > SPAD_BEATS ? SPAD_BEATS : hi_beat;
  long offset;
  int  mismatches = 0;

  for (offset = lo * BEAT_BYTES; offset < hi * BEAT_BYTES; offset++) {
    if (cmx_spad_dut[offset] == cmx_spad_golden[offset])
      continue;
    if (mismatches < 8)
      note("cmx_vec_model: beat 0x%04lx byte %2ld expected 0x%02x seen 0x%02x\n",
           offset / BEAT_BYTES, offset % BEAT_BYTES, cmx_spad_golden[offset],
           cmx_spad_dut[offset]);
    mismatches++;
  }
  return mismatches;
}

void cmx_vec_model_take_dut(int lo_beat, int hi_beat)
{
  long lo = lo_beat < 0 ? 0 : lo_beat;
  long hi = hi_beat > SPAD_BEATS ? SPAD_BEATS : hi_beat;

  if (hi > lo)
    memcpy(&cmx_spad_golden[lo * BEAT_BYTES], &cmx_spad_dut[lo * BEAT_BYTES],
           (size_t)(hi - lo) * BEAT_BYTES);
}

void cmx_vec_model_region(int slot, int *lo_beat, int *hi_beat)
{
  const vslot_t *record = &vslots[slot & (RING_SLOTS - 1)];

  *lo_beat = record->has_data ? (int)record->y_lo : 0;
  *hi_beat = record->has_data ? (int)record->y_hi : 0;
}

/* ==========================================================================
 * Trace
 * ========================================================================== */
static void trace_beats(const char *name, const uint8_t *bytes, uint64_t beats)
{
  static const char hex[] = "0123456789abcdef";
  char              line[2 * BEAT_BYTES + 2];
  uint64_t          beat;
  int               y;

  fprintf(vtrace, "%s %llu\n", name, (unsigned long long)beats);
  for (beat = 0; beat < beats; beat++) {
    for (y = 0; y < BEAT_BYTES; y++) {
      line[2 * y]     = hex[bytes[beat * BEAT_BYTES + y] >> 4];
      line[2 * y + 1] = hex[bytes[beat * BEAT_BYTES + y] & 0xF];
    }
    line[2 * BEAT_BYTES]     = '\n';
    line[2 * BEAT_BYTES + 1] = '\0';
    fputs(line, vtrace);
  }
}

void cmx_vec_trace_open(const char *path)
{
  if (vtrace)
    fclose(vtrace);
  vtrace = fopen(path, "w");
  if (!vtrace) {
    note("cmx_vec_model: cannot open trace %s\n", path);
    return;
  }
  if (vtrace_declared >= 0)
    fprintf(vtrace, "declare %d\n", vtrace_declared);
  vtrace_declared = -1;
}

void cmx_vec_trace_close(void)
{
  if (vtrace)
    fclose(vtrace);
  vtrace = NULL;
}

void cmx_vec_trace_declare(int commands)
{
  if (!vtrace) {
    vtrace_declared = commands;
    return;
  }
  fprintf(vtrace, "declare %d\n", commands);
  fflush(vtrace);
}

/* Descriptor, inputs as the model read them and the DUT image of the Y rows */
void cmx_vec_trace_retire(int slot, int code)
{
  const vslot_t *record = &vslots[slot & (RING_SLOTS - 1)];
  vdesc_t        desc;
  uint8_t        beat[BEAT_BYTES];
  uint8_t       *y_rows;
  uint64_t       row_bytes;
  uint64_t       row;
  int            w;

  if (!vtrace)
    return;
  slot &= RING_SLOTS - 1;
  fprintf(vtrace, "retire %d %d %d\n", slot, code, record->valid ? record->code : -1);
  if (!record->valid) {
    fprintf(vtrace, "endretire\n");
    fflush(vtrace);
    return;
  }
  fprintf(vtrace, "desc");
  for (w = 0; w < 8; w++)
    fprintf(vtrace, " %08x", record->word[w]);
  fprintf(vtrace, "\nentry %08x %08x %08x %08x\n", record->entry[0], record->entry[1],
          record->entry[2], record->entry[3]);

  if (record->has_data) {
    for (w = 0; w < 8; w++) {
      beat[4 * w]     = (uint8_t)record->word[w];
      beat[4 * w + 1] = (uint8_t)(record->word[w] >> 8);
      beat[4 * w + 2] = (uint8_t)(record->word[w] >> 16);
      beat[4 * w + 3] = (uint8_t)(record->word[w] >> 24);
    }
    vdesc_decode(beat, &desc);
    trace_beats("x", record->x_rows, record->x_bytes / BEAT_BYTES);
    trace_beats("p", record->params, record->p_hi - record->p_lo);

    row_bytes = desc.y_row_beats * BEAT_BYTES;
    y_rows = (uint8_t *)malloc(desc.rows * row_bytes);
    if (y_rows) {
      for (row = 0; row < desc.rows; row++)
        memcpy(y_rows + row * row_bytes,
               &cmx_spad_dut[(desc.y_base + row * desc.y_stride) * BEAT_BYTES], row_bytes);
      trace_beats("y", y_rows, desc.rows * desc.y_row_beats);
      free(y_rows);
    }
  }
  fprintf(vtrace, "endretire\n");
  fflush(vtrace);
}
