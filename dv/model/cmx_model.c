/* ==========================================================================
 * cmx_model.c : Coot-MXE transaction-level reference model
 * ========================================================================== */
#include "cmx_model.h"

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
#define SPAD_BEATS      SPAD_IMAGE_BEATS
#define BEAT_BYTES      SPAD_IMAGE_BEAT_BYTES
#define RING_SLOTS      64
#define PARAM_BYTES     8

#define MAX_MN          4096
#define MAX_K           65536
#define MAX_IMAGE       4096
#define MAX_KERNEL      7
#define MAX_CONV_STEP   4

#define MODEL_MAX_ELEMS (1u << 27)

enum {
  OP_GEMM = 1,
  OP_CONV = 2
};

enum {
  IN_I8_I8 = 0,
  IN_I8_I4 = 1,
  IN_E4_E4 = 2
};

enum {
  OUT_I8   = 0,
  OUT_E4M3 = 1,
  OUT_BF16 = 2,
  OUT_FP32 = 3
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
  ST_BAD_OVERLAP     = 0x15
};

enum {
  FLAG_NAN_ZEROED = 1u << 0,
  FLAG_NAN_OUT    = 1u << 1,
  FLAG_SATURATED  = 1u << 2,
  FLAG_SUPPRESSED = 1u << 3
};

enum {
  BYTE_OUTSIDE    = 0,
  BYTE_ALLOWED    = 1,
  BYTE_WRITTEN    = 2,
  BYTE_SUPPRESSED = 3
};

enum {
  ELEM_NAN       = 1u << 0,
  ELEM_SUBNORMAL = 1u << 1
};

static const uint32_t reserved_gemm[8] = {
  0xF000E000u, 0xE000E000u, 0xFFFE0000u, 0xFFFFFFFFu,
  0x00000000u, 0x00000000u, 0xF000F000u, 0x00000000u};
static const uint32_t reserved_conv[8] = {
  0xF000E000u, 0x00000000u, 0xE000E000u, 0x00000000u,
  0x00000000u, 0x00000000u, 0x80008000u, 0x00000000u};

/* ==========================================================================
 * Model state
 * ========================================================================== */
typedef struct {
  int      valid;
  int      lo;
  int      hi;
  uint8_t *byte_state;
} slot_record_t;

static uint8_t *const dut_image    = cmx_spad_dut;
static uint8_t *const golden_image = cmx_spad_golden;
static uint8_t *const bad_beats    = cmx_spad_bad;
static slot_record_t slot_records[RING_SLOTS];
static FILE         *trace_file;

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
 * Output stage
 * ========================================================================== */
typedef struct {
  int      precision;
  int      exp_min;
  int      exp_max;
  int      bias;
  uint32_t max_sig;
  uint32_t sign_bit;
  uint32_t quiet_nan;
} float_format_t;

static const float_format_t float_formats[4] = {
    /* p    emin  emax  bias  max_sig      sign         quiet NaN */
    {0,     0,    0,    0,    0,           0,           0},
    {4,    -6,    8,    7,    0xEu,        0x80u,       0x7Fu},
    {8,  -126,  127,  127,    0xFFu,       0x8000u,     0x7FC0u},
    {24, -126,  127,  127,    0xFFFFFFu,   0x80000000u, 0x7FC00000u}};

static int msb128(u128 value)
{
  uint64_t high = (uint64_t)(value >> 64);

  if (high != 0)
    return 127 - __builtin_clzll(high);
  return 63 - __builtin_clzll((uint64_t)value);
}

static u128 round_even_unsigned(u128 magnitude, int shift)
{
  u128 quotient;
  u128 remainder;
  u128 half;

  if (shift == 0)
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

/* Ties to even is symmetric, which lets the magnitude be rounded alone. */
static i128 round_even_signed(i128 value, int shift)
{
  if (value < 0)
    return -(i128)round_even_unsigned((u128)0 - (u128)value, shift);
  return (i128)round_even_unsigned((u128)value, shift);
}

static uint32_t float_max_finite(const float_format_t *format)
{
  uint32_t hidden = 1u << (format->precision - 1);

  return ((uint32_t)(format->exp_max + format->bias) << (format->precision - 1)) |
         (format->max_sig - hidden);
}

/* Signed value rounded once to the format */
static uint32_t float_encode(const float_format_t *format, int negative, u128 magnitude,
                             int scale_exp, int *sat)
{
  uint32_t sign = negative ? format->sign_bit : 0;
  uint32_t hidden = 1u << (format->precision - 1);
  int      exponent;
  int      quantum;
  int      shift;
  u128     sig;

  if (magnitude == 0)
    return 0;

  /* quantum of the result */
  exponent = msb128(magnitude) - scale_exp;
  if (exponent < format->exp_min)
    exponent = format->exp_min;
  quantum = exponent - (format->precision - 1);

  /* round once */
  shift = quantum + scale_exp;
  if (shift >= 0)
    sig = round_even_unsigned(magnitude, shift);
  else
    sig = magnitude << -shift;
  if (sig == 0)
    return sign;
  if (sig >> format->precision) {
    sig >>= 1;
    quantum += 1;
  }

  /* subnormal */
  if (sig < hidden)
    return sign | (uint32_t)sig;

  /* normal or saturated */
  exponent = quantum + format->precision - 1;
  if (exponent > format->exp_max || (exponent == format->exp_max && sig > format->max_sig)) {
    *sat = 1;
    return sign | float_max_finite(format);
  }
  return sign | ((uint32_t)(exponent + format->bias) << (format->precision - 1)) |
         ((uint32_t)sig - hidden);
}

/* Exact compare with a bound */
static int scaled_below(i128 numerator, int scale_exp, i128 bound)
{
  return numerator < bound * (((i128)1) << scale_exp);
}

static int scaled_above(i128 numerator, int scale_exp, i128 bound)
{
  return numerator > bound * (((i128)1) << scale_exp);
}

int cmx_ref_post(long long acc, int nan, int bias, int scale, int shift, int in_fmt,
                 int out_fmt, int clamp_lo_en, int clamp_lo, int clamp_hi_en, int clamp_hi,
                 int *sat)
{
  const float_format_t *format;
  int                   shift_bits = shift & 0x3F;
  int                   lsb_exp = (in_fmt == IN_E4_E4) ? 18 : 0;
  i128                  bound_lo = (int16_t)(clamp_lo & 0xFFFF);
  i128                  bound_hi = (int16_t)(clamp_hi & 0xFFFF);
  i128                  sum;
  i128                  product;
  i128                  numerator;
  int                   scale_exp;

  out_fmt &= 3;
  format = &float_formats[out_fmt];
  *sat = 0;

  /* NaN sticky */
  if (nan)
    return out_fmt == OUT_I8 ? 0 : (int)format->quiet_nan;

  /* bias and scale */
  sum     = (i128)acc + (i128)(int32_t)bias;
  product = sum * (i128)(int16_t)(scale & 0xFFFF);

  /* INT8 output */
  if (out_fmt == OUT_I8) {
    i128 result = round_even_signed(product, shift_bits);

    if (clamp_lo_en && result < bound_lo)
      result = bound_lo;
    if (clamp_hi_en && result > bound_hi)
      result = bound_hi;
    if (result > 127) {
      *sat   = 1;
      result = 127;
    } else if (result < -128) {
      *sat   = 1;
      result = -128;
    }
    return (int)(result & 0xFF);
  }

  /* float output, value numerator x 2^-scale_exp. The bounds compare with V
     in accumulator LSB units, ahead of the LSB scaling, as the stage order has it. */
  numerator = product;
  scale_exp = shift_bits + lsb_exp;
  if (clamp_lo_en && scaled_below(numerator, shift_bits, bound_lo)) {
    numerator = bound_lo;
    scale_exp = lsb_exp;
  }
  if (clamp_hi_en && scaled_above(numerator, scale_exp - lsb_exp, bound_hi)) {
    numerator = bound_hi;
    scale_exp = lsb_exp;
  }

  if (numerator < 0)
    return (int)float_encode(format, 1, (u128)0 - (u128)numerator, scale_exp, sat);
  return (int)float_encode(format, 0, (u128)numerator, scale_exp, sat);
}

/* ==========================================================================
 * Slot records
 * ========================================================================== */
static void slot_record_clear(slot_record_t *record)
{
  free(record->byte_state);
  record->byte_state = NULL;
  record->valid = 0;
  record->lo = 0;
  record->hi = 0;
}

void cmx_model_spad_reset(void)
{
  int slot;

  for (slot = 0; slot < RING_SLOTS; slot++)
    slot_record_clear(&slot_records[slot]);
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
  unsigned clamp_lo_en;
  unsigned clamp_hi_en;
  unsigned c_stride;
  unsigned m;
  unsigned conv_stride;
  unsigned n;
  unsigned dilation;
  unsigned k;
  unsigned ch;
  unsigned ow;
  unsigned height;
  unsigned pad_top;
  unsigned width;
  unsigned pad_left;
  unsigned a_base;
  unsigned b_base;
  unsigned c_base;
  unsigned p_base;
  unsigned a_stride;
  unsigned kh;
  unsigned b_stride;
  unsigned kw;
  int      clamp_lo;
  int      clamp_hi;
  uint64_t k_total;
} desc_t;

typedef struct {
  uint64_t lo;
  uint64_t hi;
} region_t;

typedef struct {
  region_t a;
  region_t b;
  region_t c;
  region_t p;
} regions_t;

static unsigned field(uint32_t word, int low, int bits)
{
  return (word >> low) & ((1u << bits) - 1);
}

static void desc_decode(const uint8_t *beat, desc_t *desc)
{
  const uint32_t *w = desc->word;
  int             i;

  memset(desc, 0, sizeof *desc);
  for (i = 0; i < 8; i++)
    desc->word[i] = (uint32_t)beat[4 * i] | ((uint32_t)beat[4 * i + 1] << 8) |
                    ((uint32_t)beat[4 * i + 2] << 16) | ((uint32_t)beat[4 * i + 3] << 24);

  /* word 0 */
  desc->opcode      = field(w[0], 0, 4);
  desc->in_fmt      = field(w[0], 4, 2);
  desc->out_fmt     = field(w[0], 6, 2);
  desc->nan_policy  = field(w[0], 8, 1);
  desc->in_place    = field(w[0], 9, 1);
  desc->irq_en      = field(w[0], 10, 1);
  desc->clamp_lo_en = field(w[0], 11, 1);
  desc->clamp_hi_en = field(w[0], 12, 1);
  desc->c_stride    = field(w[0], 16, 12);

  /* words 1 to 3 */
  desc->m           = field(w[1], 0, 13);
  desc->conv_stride = field(w[1], 13, 3);
  desc->n           = field(w[1], 16, 13);
  desc->dilation    = field(w[1], 29, 3);
  desc->k           = field(w[2], 0, 17);
  desc->ch          = field(w[2], 0, 13);
  desc->ow          = field(w[2], 16, 13);
  desc->height      = field(w[3], 0, 13);
  desc->pad_top     = field(w[3], 13, 3);
  desc->width       = field(w[3], 16, 13);
  desc->pad_left    = field(w[3], 29, 3);

  /* words 4 to 7 */
  desc->a_base   = field(w[4], 0, 16);
  desc->b_base   = field(w[4], 16, 16);
  desc->c_base   = field(w[5], 0, 16);
  desc->p_base   = field(w[5], 16, 16);
  desc->a_stride = field(w[6], 0, 12);
  desc->kh       = field(w[6], 12, 3);
  desc->b_stride = field(w[6], 16, 12);
  desc->kw       = field(w[6], 28, 3);
  desc->clamp_lo = (int16_t)field(w[7], 0, 16);
  desc->clamp_hi = (int16_t)field(w[7], 16, 16);

  if (desc->opcode == OP_CONV)
    desc->k_total = (uint64_t)desc->kh * desc->kw * desc->ch;
  else
    desc->k_total = desc->k;
}

static int out_bytes_of(unsigned out_fmt)
{
  static const int bytes[4] = {1, 1, 2, 4};

  return bytes[out_fmt & 3];
}

static int in_range(uint64_t value, uint64_t low, uint64_t high)
{
  return value >= low && value <= high;
}

static uint64_t ceil_div(uint64_t value, uint64_t divisor)
{
  return (value + divisor - 1) / divisor;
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

static int dims_ok(const desc_t *desc)
{
  if (!in_range(desc->m, 1, MAX_MN) || !in_range(desc->n, 1, MAX_MN))
    return 0;
  if (desc->opcode == OP_GEMM)
    return in_range(desc->k, 1, MAX_K);

  return in_range(desc->height, 1, MAX_IMAGE) && in_range(desc->width, 1, MAX_IMAGE) &&
         in_range(desc->ow, 1, MAX_IMAGE) && in_range(desc->ch, 1, MAX_IMAGE) &&
         in_range(desc->kh, 1, MAX_KERNEL) && in_range(desc->kw, 1, MAX_KERNEL) &&
         in_range(desc->conv_stride, 1, MAX_CONV_STEP) &&
         in_range(desc->dilation, 1, MAX_CONV_STEP) && desc->k_total <= MAX_K;
}

static void desc_regions(const desc_t *desc, regions_t *regions)
{
  uint64_t b_bits = desc->in_fmt == IN_I8_I4 ? 4 : 8;
  uint64_t c_row = ceil_div((uint64_t)desc->n * out_bytes_of(desc->out_fmt), BEAT_BYTES);

  if (desc->opcode == OP_GEMM)
    regions->a = make_region(desc->a_base, desc->m, desc->a_stride, ceil_div(desc->k, 32));
  else
    regions->a = make_region(desc->a_base, (uint64_t)desc->height * desc->width, desc->a_stride,
                             ceil_div(desc->ch, 32));
  regions->b = make_region(desc->b_base, desc->k_total, desc->b_stride,
                           ceil_div((uint64_t)desc->n * b_bits, 256));
  regions->c = make_region(desc->c_base, desc->m, desc->c_stride, c_row);
  regions->p = make_region(desc->p_base, 1, 0, ceil_div(desc->n, 4));
}

static int desc_validate(const desc_t *desc, unsigned ring_base, int dim, regions_t *regions)
{
  const uint32_t *reserved;
  region_t        ring;
  uint64_t        c_row;
  int             i;

  /* opcode, format, reserved bits */
  if (desc->opcode != OP_GEMM && desc->opcode != OP_CONV)
    return ST_BAD_OPCODE;
  if (desc->in_fmt == 3)
    return ST_BAD_FORMAT;
  reserved = desc->opcode == OP_GEMM ? reserved_gemm : reserved_conv;
  for (i = 0; i < 8; i++)
    if (desc->word[i] & reserved[i])
      return ST_BAD_RESERVED;

  /* dimensions */
  if (!dims_ok(desc))
    return ST_BAD_DIM;

  /* regions */
  desc_regions(desc, regions);
  c_row = ceil_div((uint64_t)desc->n * out_bytes_of(desc->out_fmt), BEAT_BYTES);
  if (regions->a.hi > SPAD_BEATS || regions->b.hi > SPAD_BEATS || regions->c.hi > SPAD_BEATS ||
      regions->p.hi > SPAD_BEATS)
    return ST_BAD_REGION;
  if (desc->c_stride < c_row)
    return ST_BAD_REGION;
  if (desc->opcode == OP_CONV && desc->a_stride < ceil_div(desc->ch, 32))
    return ST_BAD_REGION;

  /* overlap */
  ring.lo = ring_base;
  ring.hi = (uint64_t)ring_base + RING_SLOTS;
  if (regions_meet(regions->c, regions->b) || regions_meet(regions->c, regions->p) ||
      regions_meet(regions->c, ring))
    return ST_BAD_OVERLAP;
  if (regions_meet(regions->c, regions->a)) {
    int in_place_ok = desc->opcode == OP_GEMM && desc->in_place && desc->n <= (unsigned)dim &&
                      desc->c_base == desc->a_base && desc->c_stride == desc->a_stride;
    if (!in_place_ok)
      return ST_BAD_OVERLAP;
  }
  return ST_OK;
}

/* ==========================================================================
 * Element decode
 * ========================================================================== */

/* Values are in units of 2^-9 to make every product an integer in units of 2^-18. */
static int32_t e4m3_value(uint8_t byte)
{
  int     exponent = (byte >> 3) & 0xF;
  int     mantissa = byte & 0x7;
  int32_t magnitude = exponent ? (8 + mantissa) << (exponent - 1) : mantissa;

  return (byte & 0x80) ? -magnitude : magnitude;
}

static uint8_t e4m3_class(uint8_t byte)
{
  if ((byte & 0x7F) == 0x7F)
    return ELEM_NAN;
  if ((byte & 0x78) == 0 && (byte & 0x07) != 0)
    return ELEM_SUBNORMAL;
  return 0;
}

static void decode_8bit(uint8_t byte, int e4m3, int32_t *value, uint8_t *flags)
{
  if (e4m3) {
    *flags = e4m3_class(byte);
    *value = (*flags & ELEM_NAN) ? 0 : e4m3_value(byte);
  } else {
    *flags = 0;
    *value = (int8_t)byte;
  }
}

/* ==========================================================================
 * Trace
 * ========================================================================== */
static void trace_region(const char *name, const uint8_t *image, uint64_t lo, uint64_t hi)
{
  static const char hex[] = "0123456789abcdef";
  char              line[2 * BEAT_BYTES + 2];
  uint64_t          beat;
  int               y;

  fprintf(trace_file, "region %s %llu %llu\n", name, (unsigned long long)lo,
          (unsigned long long)hi);
  for (beat = lo; beat < hi; beat++) {
    const uint8_t *bytes = &image[beat * BEAT_BYTES];

    for (y = 0; y < BEAT_BYTES; y++) {
      line[2 * y]     = hex[bytes[y] >> 4];
      line[2 * y + 1] = hex[bytes[y] & 0xF];
    }
    line[2 * BEAT_BYTES]     = '\n';
    line[2 * BEAT_BYTES + 1] = '\0';
    fputs(line, trace_file);
  }
}

static void trace_exec_begin(int slot, const desc_t *desc, const regions_t *regions)
{
  int i;

  if (!trace_file)
    return;
  fprintf(trace_file, "exec %d %d\n", slot, cmx_spad_dim());
  fprintf(trace_file, "desc");
  for (i = 0; i < 8; i++)
    fprintf(trace_file, " %08x", desc->word[i]);
  fprintf(trace_file, "\n");
  if (regions) {
    trace_region("A", golden_image, regions->a.lo, regions->a.hi);
    trace_region("B", golden_image, regions->b.lo, regions->b.hi);
    trace_region("P", golden_image, regions->p.lo, regions->p.hi);
    trace_region("C", golden_image, regions->c.lo, regions->c.hi);
  }
}

static void trace_exec_end(int code)
{
  if (!trace_file)
    return;
  fprintf(trace_file, "code %d\nendexec\n", code);
}

void cmx_trace_open(const char *path)
{
  if (trace_file)
    fclose(trace_file);
  trace_file = fopen(path, "w");
  if (!trace_file)
    note("cmx_model: cannot open trace %s\n", path);
}

void cmx_trace_close(void)
{
  if (trace_file)
    fclose(trace_file);
  trace_file = NULL;
}

void cmx_trace_retire_code(int slot, int code)
{
  const slot_record_t *record = &slot_records[slot & (RING_SLOTS - 1)];

  if (!trace_file)
    return;
  fprintf(trace_file, "retire %d %d\n", slot & (RING_SLOTS - 1), code);
  if (record->valid && record->hi > record->lo)
    trace_region("C", dut_image, (uint64_t)record->lo, (uint64_t)record->hi);
  fprintf(trace_file, "endretire\n");
  fflush(trace_file);
}

void cmx_trace_retire(int slot)
{
  cmx_trace_retire_code(slot, -1);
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
} counts_t;

typedef struct {
  int      rows;
  int      cols;
  int32_t *value;
  uint8_t *flags;
  uint8_t *read_ok;
} matrix_t;

static int matrix_alloc(matrix_t *matrix, uint64_t rows, uint64_t cols)
{
  uint64_t count = rows * cols;

  matrix->rows = (int)rows;
  matrix->cols = (int)cols;
  if (count > MODEL_MAX_ELEMS)
    return 0;
  matrix->value   = (int32_t *)calloc(count ? count : 1, sizeof(int32_t));
  matrix->flags   = (uint8_t *)calloc(count ? count : 1, 1);
  matrix->read_ok = (uint8_t *)calloc(count ? count : 1, 1);
  return matrix->value && matrix->flags && matrix->read_ok;
}

static void matrix_free(matrix_t *matrix)
{
  free(matrix->value);
  free(matrix->flags);
  free(matrix->read_ok);
  memset(matrix, 0, sizeof *matrix);
}

static uint8_t golden_byte(uint64_t beat, uint64_t offset)
{
  return golden_image[(beat & (SPAD_BEATS - 1)) * BEAT_BYTES + offset];
}

static int golden_bad(uint64_t beat)
{
  return bad_beats[beat & (SPAD_BEATS - 1)];
}

/* A as M x K */
static void load_a(const desc_t *desc, matrix_t *a, uint8_t *row_bad)
{
  int      e4m3 = desc->in_fmt == IN_E4_E4;
  uint64_t m;
  uint64_t k;

  for (m = 0; m < desc->m; m++) {
    if (desc->opcode == OP_GEMM) {
      for (k = 0; k < desc->k; k++) {
        uint64_t beat = desc->a_base + m * desc->a_stride + k / 32;
        uint64_t index = m * desc->k + k;

        if (golden_bad(beat)) {
          row_bad[m] = 1;
          continue;
        }
        decode_8bit(golden_byte(beat, k % 32), e4m3, &a->value[index], &a->flags[index]);
        a->read_ok[index] = 1;
      }
    } else {
      int64_t  out_y = (int64_t)(m / desc->ow);
      int64_t  out_x = (int64_t)(m % desc->ow);
      unsigned kh;
      unsigned kw;
      uint64_t c;

      for (kh = 0; kh < desc->kh; kh++) {
        for (kw = 0; kw < desc->kw; kw++) {
          int64_t y = out_y * desc->conv_stride - desc->pad_top + (int64_t)kh * desc->dilation;
          int64_t x = out_x * desc->conv_stride - desc->pad_left + (int64_t)kw * desc->dilation;

          if (y < 0 || y >= desc->height || x < 0 || x >= desc->width)
            continue;
          for (c = 0; c < desc->ch; c++) {
            uint64_t pixel = (uint64_t)y * desc->width + (uint64_t)x;
            uint64_t beat = desc->a_base + pixel * desc->a_stride + c / 32;
            uint64_t index = m * desc->k_total + ((uint64_t)kh * desc->kw + kw) * desc->ch + c;

            if (golden_bad(beat)) {
              row_bad[m] = 1;
              continue;
            }
            decode_8bit(golden_byte(beat, c % 32), e4m3, &a->value[index], &a->flags[index]);
            a->read_ok[index] = 1;
          }
        }
      }
    }
  }
}

/* B as K x N */
static void load_b(const desc_t *desc, int dim, matrix_t *b, uint8_t *tile_bad)
{
  int      e4m3 = desc->in_fmt == IN_E4_E4;
  int      int4 = desc->in_fmt == IN_I8_I4;
  uint64_t k;
  uint64_t n;

  for (k = 0; k < desc->k_total; k++) {
    for (n = 0; n < desc->n; n++) {
      uint64_t row = desc->b_base + k * desc->b_stride;
      uint64_t beat = row + (int4 ? n / 64 : n / 32);
      uint64_t index = k * desc->n + n;

      if (golden_bad(beat)) {
        tile_bad[n / dim] = 1;
        continue;
      }
      if (int4) {
        uint8_t byte = golden_byte(beat, (n % 64) / 2);
        int     nibble = (n & 1) ? byte >> 4 : byte & 0xF;

        b->value[index] = nibble >= 8 ? nibble - 16 : nibble;
      } else {
        decode_8bit(golden_byte(beat, n % 32), e4m3, &b->value[index], &b->flags[index]);
      }
      b->read_ok[index] = 1;
    }
  }
}

/* Screen counts and NaN policy */
static void screen(matrix_t *matrix, int nan_zero, uint64_t repeat, counts_t *counts,
                   uint8_t *line_nan, int by_row)
{
  uint64_t count = (uint64_t)matrix->rows * matrix->cols;
  uint64_t nans = 0;
  uint64_t subnormals = 0;
  uint64_t index;

  for (index = 0; index < count; index++) {
    if (!matrix->read_ok[index])
      continue;
    if (matrix->flags[index] & ELEM_SUBNORMAL)
      subnormals++;
    if (matrix->flags[index] & ELEM_NAN) {
      nans++;
      if (!nan_zero)
        line_nan[by_row ? index / matrix->cols : index % matrix->cols] = 1;
    }
  }
  counts->nan_count += nans * repeat;
  counts->subnormal_count += subnormals * repeat;
  if (nan_zero && nans)
    counts->nan_zeroed = 1;
}

static uint32_t saturate32(uint64_t value)
{
  return value > 0xFFFFFFFFu ? 0xFFFFFFFFu : (uint32_t)value;
}

static void fill_entry(svBitVecVal *entry, int code, const counts_t *counts)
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
  entry[0] = (uint32_t)code | (flags << 8) | ((uint32_t)suppressed << 16);
  entry[1] = saturate32(counts->nan_count);
  entry[2] = saturate32(counts->subnormal_count);
  entry[3] = saturate32(counts->sat_count);
}

static int execute(const desc_t *desc, const regions_t *regions, int dim, slot_record_t *record,
                   counts_t *counts)
{
  uint64_t  m_count = desc->m;
  uint64_t  n_count = desc->n;
  uint64_t  k_count = desc->k_total;
  uint64_t  tiles_m = ceil_div(m_count, dim);
  uint64_t  tiles_n = ceil_div(n_count, dim);
  int       out_bytes = out_bytes_of(desc->out_fmt);
  int       nan_zero = desc->nan_policy == 1;
  matrix_t  a;
  matrix_t  b;
  uint8_t  *row_bad = NULL;
  uint8_t  *b_tile_bad = NULL;
  uint8_t  *p_tile_bad = NULL;
  uint8_t  *row_nan = NULL;
  uint8_t  *col_nan = NULL;
  int64_t  *acc = NULL;
  uint32_t *result = NULL;
  uint64_t  m;
  uint64_t  n;
  uint64_t  k;
  uint64_t  tm;
  uint64_t  tn;
  int       ok;

  /* working storage */
  memset(&a, 0, sizeof a);
  memset(&b, 0, sizeof b);
  ok = m_count * n_count <= MODEL_MAX_ELEMS && matrix_alloc(&a, m_count, k_count) &&
       matrix_alloc(&b, k_count, n_count);
  if (ok) {
    row_bad    = (uint8_t *)calloc(m_count, 1);
    row_nan    = (uint8_t *)calloc(m_count, 1);
    col_nan    = (uint8_t *)calloc(n_count, 1);
    b_tile_bad = (uint8_t *)calloc(tiles_n, 1);
    p_tile_bad = (uint8_t *)calloc(tiles_n, 1);
    acc        = (int64_t *)calloc(m_count * n_count, sizeof(int64_t));
    result     = (uint32_t *)calloc(m_count * n_count, sizeof(uint32_t));
    ok = row_bad && row_nan && col_nan && b_tile_bad && p_tile_bad && acc && result;
  }
  if (!ok) {
    note("cmx_model: command too large for the model (M %llu N %llu K %llu)\n",
         (unsigned long long)m_count, (unsigned long long)n_count, (unsigned long long)k_count);
    goto done;
  }

  /* operands and read errors */
  load_a(desc, &a, row_bad);
  load_b(desc, dim, &b, b_tile_bad);
  for (tn = 0; tn < tiles_n; tn++) {
    uint64_t n0 = tn * dim;
    uint64_t cols = n_count - n0 < (uint64_t)dim ? n_count - n0 : (uint64_t)dim;
    uint64_t i;

    for (i = 0; i < ceil_div(cols, 4); i++)
      if (golden_bad(desc->p_base + n0 / 4 + i))
        p_tile_bad[tn] = 1;
  }

  /* An A element is screened once per n tile and a B element once per m tile. */
  if (desc->in_fmt == IN_E4_E4) {
    screen(&a, nan_zero, tiles_n, counts, row_nan, 1);
    screen(&b, nan_zero, tiles_m, counts, col_nan, 0);
  }

  /* exact accumulation */
  for (m = 0; m < m_count; m++) {
    int64_t *acc_row = &acc[m * n_count];

    for (k = 0; k < k_count; k++) {
      int64_t        a_value = a.value[m * k_count + k];
      const int32_t *b_row = &b.value[k * n_count];

      if (a_value == 0)
        continue;
      for (n = 0; n < n_count; n++)
        acc_row[n] += a_value * b_row[n];
    }
  }

  /* output stage per tile, n tiles outer */
  for (tn = 0; tn < tiles_n; tn++) {
    for (tm = 0; tm < tiles_m; tm++) {
      uint64_t m0 = tm * dim;
      uint64_t n0 = tn * dim;
      uint64_t m_end = m0 + dim < m_count ? m0 + dim : m_count;
      uint64_t n_end = n0 + dim < n_count ? n0 + dim : n_count;
      int      poisoned = b_tile_bad[tn] || p_tile_bad[tn];

      for (m = m0; m < m_end; m++)
        poisoned |= row_bad[m];
      if (poisoned)
        counts->suppressed++;

      for (m = m0; m < m_end; m++) {
        for (n = n0; n < n_end; n++) {
          uint64_t byte_lo = (desc->c_base + m * desc->c_stride - regions->c.lo) * BEAT_BYTES +
                             n * out_bytes;
          uint64_t param = (uint64_t)desc->p_base * BEAT_BYTES + n * PARAM_BYTES;
          int32_t  bias = (int32_t)((uint32_t)golden_image[param] |
                                   ((uint32_t)golden_image[param + 1] << 8) |
                                   ((uint32_t)golden_image[param + 2] << 16) |
                                   ((uint32_t)golden_image[param + 3] << 24));
          int      scale = (int16_t)(golden_image[param + 4] | (golden_image[param + 5] << 8));
          int      shift = golden_image[param + 6] & 0x3F;
          int      nan = row_nan[m] || col_nan[n];
          int      sat = 0;
          int      y;

          for (y = 0; y < out_bytes; y++)
            record->byte_state[byte_lo + y] = poisoned ? BYTE_SUPPRESSED : BYTE_ALLOWED;
          if (poisoned)
            continue;

          result[m * n_count + n] = (uint32_t)cmx_ref_post(
              acc[m * n_count + n], nan, bias, scale, shift, (int)desc->in_fmt,
              (int)desc->out_fmt, (int)desc->clamp_lo_en, desc->clamp_lo,
              (int)desc->clamp_hi_en, desc->clamp_hi, &sat);
          counts->sat_count += (uint64_t)sat;
          if (nan)
            counts->nan_out = 1;
        }
      }
    }
  }

  /* Results go out only after every operand is taken, which keeps in-place GEMMs exact. */
  for (m = 0; m < m_count; m++) {
    for (n = 0; n < n_count; n++) {
      uint64_t offset = (desc->c_base + m * desc->c_stride - regions->c.lo) * BEAT_BYTES +
                        n * out_bytes;
      int      y;

      if (record->byte_state[offset] != BYTE_ALLOWED)
        continue;
      for (y = 0; y < out_bytes; y++)
        golden_image[regions->c.lo * BEAT_BYTES + offset + y] =
            (uint8_t)(result[m * n_count + n] >> (8 * y));
    }
  }

done:
  matrix_free(&a);
  matrix_free(&b);
  free(row_bad);
  free(row_nan);
  free(col_nan);
  free(b_tile_bad);
  free(p_tile_bad);
  free(acc);
  free(result);
  return ok;
}

int cmx_model_exec(int ring_base, int slot, svBitVecVal *entry)
{
  slot_record_t *record;
  unsigned       base = (unsigned)ring_base & 0xFFC0u;
  unsigned       desc_beat;
  desc_t         desc;
  regions_t      regions;
  counts_t       counts;
  int            code;

  slot &= RING_SLOTS - 1;
  record = &slot_records[slot];
  slot_record_clear(record);
  memset(&counts, 0, sizeof counts);
  memset(&regions, 0, sizeof regions);
  desc_beat = base + (unsigned)slot;
  desc_decode(&golden_image[desc_beat * BEAT_BYTES], &desc);

  /* descriptor read and validation */
  if (bad_beats[desc_beat]) {
    code = ST_DESC_READ_ERROR;
  } else {
    code = desc_validate(&desc, base, cmx_spad_dim(), &regions);
  }
  if (code != ST_OK) {
    trace_exec_begin(slot, &desc, NULL);
    trace_exec_end(code);
    fill_entry(entry, code, &counts);
    return code;
  }

  /* data path */
  record->valid = 1;
  record->lo = (int)regions.c.lo;
  record->hi = (int)regions.c.hi;
  record->byte_state = (uint8_t *)calloc((regions.c.hi - regions.c.lo) * BEAT_BYTES, 1);
  trace_exec_begin(slot, &desc, &regions);
  if (!record->byte_state || !execute(&desc, &regions, cmx_spad_dim(), record, &counts)) {
    code = -1;
    memset(&counts, 0, sizeof counts);
    trace_exec_end(code);
    fill_entry(entry, 0xFF, &counts);
    return code;
  }
  code = counts.suppressed ? ST_READ_ERROR : ST_OK;
  trace_exec_end(code);
  fill_entry(entry, code, &counts);
  return code;
}

/* ==========================================================================
 * Checks against the DUT image
 * ========================================================================== */
int cmx_model_check_write(int slot, int beat, const svBitVecVal *strb)
{
  slot_record_t *record = &slot_records[slot & (RING_SLOTS - 1)];
  uint32_t       mask = strb[0];
  int            errors = 0;
  int            y;

  beat &= SPAD_BEATS - 1;
  if (mask == 0) {
    note("cmx_model: slot %d write to beat 0x%04x has an empty strobe\n", slot, beat);
    return 1;
  }
  for (y = 0; y < BEAT_BYTES; y++) {
    const char *problem = NULL;
    uint8_t    *state;

    if (!((mask >> y) & 1u))
      continue;
    if (!record->valid || beat < record->lo || beat >= record->hi) {
      problem = "outside the C region";
    } else {
      state = &record->byte_state[(beat - record->lo) * BEAT_BYTES + y];
      if (*state == BYTE_OUTSIDE)
        problem = "not a valid element of C";
      else if (*state == BYTE_SUPPRESSED)
        problem = "in a suppressed tile";
      else if (*state == BYTE_WRITTEN)
        problem = "written twice";
      else
        *state = BYTE_WRITTEN;
    }
    if (problem) {
      if (errors == 0)
        note("cmx_model: slot %d write beat 0x%04x byte %d %s\n", slot, beat, y,
                problem);
      errors++;
    }
  }
  return errors;
}

int cmx_model_check_complete(int slot)
{
  slot_record_t *record = &slot_records[slot & (RING_SLOTS - 1)];
  long           bytes = (long)(record->hi - record->lo) * BEAT_BYTES;
  long           offset;
  int            missing = 0;

  if (!record->valid)
    return 0;
  for (offset = 0; offset < bytes; offset++) {
    if (record->byte_state[offset] != BYTE_ALLOWED)
      continue;
    if (missing == 0)
      note("cmx_model: slot %d byte %d of beat 0x%04lx never written\n", slot,
              (int)(offset % BEAT_BYTES), (long)record->lo + offset / BEAT_BYTES);
    missing++;
  }
  return missing;
}

int cmx_model_compare(int lo_beat, int hi_beat)
{
  long lo = lo_beat < 0 ? 0 : lo_beat;
  long hi = hi_beat > SPAD_BEATS ? SPAD_BEATS : hi_beat;
  long offset;
  int  mismatches = 0;

  for (offset = lo * BEAT_BYTES; offset < hi * BEAT_BYTES; offset++) {
    if (dut_image[offset] == golden_image[offset])
      continue;
    if (mismatches < 8)
      note("cmx_model: beat 0x%04lx byte %2ld expected 0x%02x seen 0x%02x\n",
              offset / BEAT_BYTES, offset % BEAT_BYTES, golden_image[offset], dut_image[offset]);
    mismatches++;
  }
  return mismatches;
}

void cmx_model_take_dut(int lo_beat, int hi_beat)
{
  long lo = lo_beat < 0 ? 0 : lo_beat;
  long hi = hi_beat > SPAD_BEATS ? SPAD_BEATS : hi_beat;

  if (hi > lo)
    memcpy(&golden_image[lo * BEAT_BYTES], &dut_image[lo * BEAT_BYTES],
           (size_t)(hi - lo) * BEAT_BYTES);
}

void cmx_model_region(int slot, int *lo_beat, int *hi_beat)
{
  const slot_record_t *record = &slot_records[slot & (RING_SLOTS - 1)];

  *lo_beat = record->valid ? record->lo : 0;
  *hi_beat = record->valid ? record->hi : 0;
}
