/* ==========================================================================
 * cmx_model_selftest.c : hand-worked checks of the reference model
 * ========================================================================== */
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "cmx_model.h"
#include "cmx_regs.h"

#define RING   0x0000u
#define A_BASE 0x0100u
#define B_BASE 0x0200u
#define C_BASE 0x0300u
#define P_BASE 0x0400u

static int passed;
static int failed;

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

static void poke_byte(unsigned beat, unsigned offset, uint8_t value)
{
  svBitVecVal words[8];

  cmx_spad_peek_golden((int)beat, words);
  words[offset / 4] &= ~(0xFFu << (8 * (offset % 4)));
  words[offset / 4] |= (svBitVecVal)value << (8 * (offset % 4));
  cmx_spad_poke((int)beat, words);
}

static uint8_t golden_byte(unsigned beat, unsigned offset)
{
  svBitVecVal words[8];

  cmx_spad_peek_golden((int)beat, words);
  return (uint8_t)(words[offset / 4] >> (8 * (offset % 4)));
}

static void poke_param(unsigned channel, int32_t bias, int16_t scale, uint8_t shift)
{
  unsigned byte = CMX_PARAM_BYTES * channel;
  unsigned beat = P_BASE + byte / 32;
  unsigned offset = byte % 32;
  int      i;

  for (i = 0; i < 4; i++)
    poke_byte(beat, offset + i, (uint8_t)((uint32_t)bias >> (8 * i)));
  poke_byte(beat, offset + 4, (uint8_t)scale);
  poke_byte(beat, offset + 5, (uint8_t)((uint16_t)scale >> 8));
  poke_byte(beat, offset + 6, shift);
}

static void unit_params(unsigned channels)
{
  unsigned n;

  for (n = 0; n < channels; n++)
    poke_param(n, 0, 1, 0);
}

static cmx_desc_t gemm(unsigned m, unsigned n, unsigned k, unsigned in_fmt, unsigned out_fmt)
{
  static const unsigned out_bytes[4] = {1, 1, 2, 4};
  unsigned              b_bits = in_fmt == CMX_IN_I8_I4 ? 4 : 8;
  cmx_desc_t            desc;

  memset(&desc, 0, sizeof desc);
  desc.w[0] = CMX_D0_OPCODE(CMX_OP_GEMM) | CMX_D0_IN_FMT(in_fmt) | CMX_D0_OUT_FMT(out_fmt) |
              CMX_D0_C_STRIDE((n * out_bytes[out_fmt] + 31) / 32);
  desc.w[1] = CMX_D1_M(m) | CMX_D1_N(n);
  desc.w[2] = CMX_D2_K(k);
  desc.w[4] = CMX_D4_A_BASE(A_BASE) | CMX_D4_B_BASE(B_BASE);
  desc.w[5] = CMX_D5_C_BASE(C_BASE) | CMX_D5_P_BASE(P_BASE);
  desc.w[6] = CMX_D6_A_STRIDE((k + 31) / 32) | CMX_D6_B_STRIDE((n * b_bits + 255) / 256);
  return desc;
}

static cmx_desc_t conv(unsigned height, unsigned width, unsigned ch, unsigned kh, unsigned kw,
                       unsigned ow, unsigned m, unsigned n)
{
  cmx_desc_t desc;

  memset(&desc, 0, sizeof desc);
  desc.w[0] = CMX_D0_OPCODE(CMX_OP_CONV) | CMX_D0_C_STRIDE((n + 31) / 32);
  desc.w[1] = CMX_D1_M(m) | CMX_D1_N(n) | CMX_D1_CONV_STRIDE(1) | CMX_D1_DILATION(1);
  desc.w[2] = CMX_D2_CH(ch) | CMX_D2_OW(ow);
  desc.w[3] = CMX_D3_HEIGHT(height) | CMX_D3_WIDTH(width);
  desc.w[4] = CMX_D4_A_BASE(A_BASE) | CMX_D4_B_BASE(B_BASE);
  desc.w[5] = CMX_D5_C_BASE(C_BASE) | CMX_D5_P_BASE(P_BASE);
  desc.w[6] = CMX_D6_A_STRIDE((ch + 31) / 32) | CMX_D6_KH(kh) | CMX_D6_B_STRIDE((n + 31) / 32) |
              CMX_D6_KW(kw);
  return desc;
}

static int run(unsigned slot, const cmx_desc_t *desc, svBitVecVal *entry)
{
  svBitVecVal words[8];

  memcpy(words, desc->w, sizeof words);
  cmx_spad_poke((int)(RING + slot), words);
  return cmx_model_exec((int)RING, (int)slot, entry);
}

static int code_of(const cmx_desc_t *desc)
{
  svBitVecVal entry[4];

  return run(0, desc, entry);
}

static int post(long long acc, int nan, int bias, int scale, int shift, int in_fmt,
                int out_fmt, int *sat)
{
  return cmx_ref_post(acc, nan, bias, scale, shift, in_fmt, out_fmt, 0, 0, 0, 0, sat);
}

/* ==========================================================================
 * Validation codes and precedence
 * ========================================================================== */
static void test_validation(void)
{
  cmx_desc_t base;
  cmx_desc_t desc;

  cmx_spad_reset(8);
  base = gemm(2, 2, 2, CMX_IN_I8_I8, CMX_OUT_I8);
  check("valid GEMM", code_of(&base), CMX_ST_OK);

  /* opcode */
  desc = base;
  desc.w[0] = (desc.w[0] & ~0xFu) | 0x3u;
  check("opcode 3", code_of(&desc), CMX_ST_BAD_OPCODE);
  desc.w[0] |= CMX_D0_IN_FMT(3);
  check("opcode before format", code_of(&desc), CMX_ST_BAD_OPCODE);

  /* format */
  desc = base;
  desc.w[0] |= CMX_D0_IN_FMT(3);
  check("in_fmt 3", code_of(&desc), CMX_ST_BAD_FORMAT);
  desc.w[3] = 1;
  check("format before reserved", code_of(&desc), CMX_ST_BAD_FORMAT);

  /* reserved bits */
  desc = base;
  desc.w[0] |= 1u << 13;
  check("reserved word 0", code_of(&desc), CMX_ST_BAD_RESERVED);
  desc = base;
  desc.w[6] |= CMX_D6_KH(1);
  check("kh in a GEMM", code_of(&desc), CMX_ST_BAD_RESERVED);
  desc.w[1] &= ~CMX_D1_M(0x1FFF);
  check("reserved before dimension", code_of(&desc), CMX_ST_BAD_RESERVED);

  /* dimensions */
  desc = base;
  desc.w[1] = CMX_D1_M(0) | CMX_D1_N(2);
  check("M zero", code_of(&desc), CMX_ST_BAD_DIM);
  desc.w[4] = CMX_D4_A_BASE(0xFFFF) | CMX_D4_B_BASE(B_BASE);
  check("dimension before region", code_of(&desc), CMX_ST_BAD_DIM);
  desc = base;
  desc.w[1] = CMX_D1_M(2) | CMX_D1_N(4097);
  check("N 4097", code_of(&desc), CMX_ST_BAD_DIM);
  desc = base;
  desc.w[2] = CMX_D2_K(65537);
  check("K 65537", code_of(&desc), CMX_ST_BAD_DIM);

  /* regions */
  desc = base;
  desc.w[2] = CMX_D2_K(64);
  desc.w[4] = CMX_D4_A_BASE(0xFFFC) | CMX_D4_B_BASE(B_BASE);
  desc.w[6] = CMX_D6_A_STRIDE(2) | CMX_D6_B_STRIDE(1);
  check("A ends at the scratchpad end", code_of(&desc), CMX_ST_OK);
  desc.w[4] = CMX_D4_A_BASE(0xFFFD) | CMX_D4_B_BASE(B_BASE);
  check("A one beat past the end", code_of(&desc), CMX_ST_BAD_REGION);
  desc = gemm(2, 64, 2, CMX_IN_I8_I8, CMX_OUT_I8);
  desc.w[0] = (desc.w[0] & 0xFFFFu) | CMX_D0_C_STRIDE(1);
  check("C stride below row", code_of(&desc), CMX_ST_BAD_REGION);
  desc.w[5] = CMX_D5_C_BASE(B_BASE) | CMX_D5_P_BASE(P_BASE);
  check("region before overlap", code_of(&desc), CMX_ST_BAD_REGION);

  /* overlap */
  desc = base;
  desc.w[5] = CMX_D5_C_BASE(B_BASE) | CMX_D5_P_BASE(P_BASE);
  check("C on B", code_of(&desc), CMX_ST_BAD_OVERLAP);
  desc.w[5] = CMX_D5_C_BASE(P_BASE) | CMX_D5_P_BASE(P_BASE);
  check("C on P", code_of(&desc), CMX_ST_BAD_OVERLAP);
  desc.w[5] = CMX_D5_C_BASE(RING + 63) | CMX_D5_P_BASE(P_BASE);
  check("C on the ring", code_of(&desc), CMX_ST_BAD_OVERLAP);
  desc.w[5] = CMX_D5_C_BASE(A_BASE + 1) | CMX_D5_P_BASE(P_BASE);
  check("C on A", code_of(&desc), CMX_ST_BAD_OVERLAP);
  desc.w[5] = CMX_D5_C_BASE(A_BASE) | CMX_D5_P_BASE(P_BASE);
  desc.w[0] |= CMX_D0_IN_PLACE(1);
  check("in place", code_of(&desc), CMX_ST_OK);
  desc.w[0] = (desc.w[0] & 0xFFFFu) | CMX_D0_C_STRIDE(2);
  check("in place with another stride", code_of(&desc), CMX_ST_BAD_OVERLAP);
  desc = gemm(2, 9, 2, CMX_IN_I8_I8, CMX_OUT_I8);
  desc.w[0] |= CMX_D0_IN_PLACE(1);
  desc.w[5] = CMX_D5_C_BASE(A_BASE) | CMX_D5_P_BASE(P_BASE);
  check("in place with N above DIM", code_of(&desc), CMX_ST_BAD_OVERLAP);

  /* CONV fields */
  base = conv(3, 3, 1, 3, 3, 3, 9, 1);
  check("valid CONV", code_of(&base), CMX_ST_OK);
  desc = base;
  desc.w[6] &= ~CMX_D6_KH(7);
  check("CONV kh zero", code_of(&desc), CMX_ST_BAD_DIM);
  desc = base;
  desc.w[1] = (desc.w[1] & ~CMX_D1_CONV_STRIDE(7)) | CMX_D1_CONV_STRIDE(5);
  check("CONV stride 5", code_of(&desc), CMX_ST_BAD_DIM);
  desc = conv(3, 3, 4096, 7, 7, 3, 9, 1);
  check("CONV derived K", code_of(&desc), CMX_ST_BAD_DIM);
  desc = base;
  desc.w[6] |= 1u << 15;
  check("CONV reserved word 6", code_of(&desc), CMX_ST_BAD_RESERVED);
  desc = conv(3, 3, 33, 1, 1, 3, 9, 1);
  desc.w[6] = (desc.w[6] & ~CMX_D6_A_STRIDE(0xFFF)) | CMX_D6_A_STRIDE(1);
  check("CONV pixel stride", code_of(&desc), CMX_ST_BAD_REGION);
  desc = base;
  desc.w[0] |= CMX_D0_IN_PLACE(1);
  desc.w[5] = CMX_D5_C_BASE(A_BASE) | CMX_D5_P_BASE(P_BASE);
  check("CONV in place", code_of(&desc), CMX_ST_BAD_OVERLAP);
}

/* ==========================================================================
 * Output stage
 * ========================================================================== */
static void test_post(void)
{
  int sat;

  /* ties to even on the shift */
  check("5 >> 1", post(5, 0, 0, 1, 1, 0, CMX_OUT_I8, &sat), 2);
  check("7 >> 1", post(7, 0, 0, 1, 1, 0, CMX_OUT_I8, &sat), 4);
  check("-5 >> 1", post(-5, 0, 0, 1, 1, 0, CMX_OUT_I8, &sat), 0xFE);
  check("-7 >> 1", post(-7, 0, 0, 1, 1, 0, CMX_OUT_I8, &sat), 0xFC);
  check("1 >> 1", post(1, 0, 0, 1, 1, 0, CMX_OUT_I8, &sat), 0);
  check("6 >> 2", post(6, 0, 0, 1, 2, 0, CMX_OUT_I8, &sat), 2);
  check("10 >> 2", post(10, 0, 0, 1, 2, 0, CMX_OUT_I8, &sat), 2);
  check("11 >> 2", post(11, 0, 0, 1, 2, 0, CMX_OUT_I8, &sat), 3);
  check("bias and scale", post(19, 0, 1, 3, 1, 0, CMX_OUT_I8, &sat), 30);

  /* INT8 saturation and clamps */
  check("127", post(127, 0, 0, 1, 0, 0, CMX_OUT_I8, &sat), 127);
  check("127 sat", sat, 0);
  check("128", post(128, 0, 0, 1, 0, 0, CMX_OUT_I8, &sat), 127);
  check("128 sat", sat, 1);
  check("-129", post(-129, 0, 0, 1, 0, 0, CMX_OUT_I8, &sat), 0x80);
  check("-129 sat", sat, 1);
  check("ReLU", cmx_ref_post(-5, 0, 0, 1, 0, 0, CMX_OUT_I8, 1, 0, 0, 0, &sat), 0);
  check("clamp high", cmx_ref_post(100, 0, 0, 1, 0, 0, CMX_OUT_I8, 0, 0, 1, 6, &sat), 6);
  check("clamp high sat", sat, 0);

  /* E4M3 output */
  check("448", post(448, 0, 0, 1, 0, 0, CMX_OUT_E4M3, &sat), 0x7E);
  check("448 sat", sat, 0);
  check("464 ties down", post(464, 0, 0, 1, 0, 0, CMX_OUT_E4M3, &sat), 0x7E);
  check("464 sat", sat, 0);
  check("465", post(465, 0, 0, 1, 0, 0, CMX_OUT_E4M3, &sat), 0x7E);
  check("465 sat", sat, 1);
  check("-500", post(-500, 0, 0, 1, 0, 0, CMX_OUT_E4M3, &sat), 0xFE);
  check("-500 sat", sat, 1);
  check("1.0", post(1, 0, 0, 1, 0, 0, CMX_OUT_E4M3, &sat), 0x38);
  check("1.0 from E4M3", post(1 << 18, 0, 0, 1, 0, 2, CMX_OUT_E4M3, &sat), 0x38);
  check("2^-9", post(1 << 9, 0, 0, 1, 0, 2, CMX_OUT_E4M3, &sat), 0x01);
  check("2^-10 ties to zero", post(1 << 8, 0, 0, 1, 0, 2, CMX_OUT_E4M3, &sat), 0x00);
  check("-2^-18 to -0", post(-1, 0, 0, 1, 0, 2, CMX_OUT_E4M3, &sat), 0x80);
  check("1.5 x 2^-9", post(3 << 8, 0, 0, 1, 0, 2, CMX_OUT_E4M3, &sat), 0x02);
  check("exact zero", post(-7, 0, 7, 1, 0, 2, CMX_OUT_E4M3, &sat), 0x00);

  /* BF16 and FP32 output */
  check("BF16 1.0", post(1, 0, 0, 1, 0, 0, CMX_OUT_BF16, &sat), 0x3F80);
  check("BF16 257", post(257, 0, 0, 1, 0, 0, CMX_OUT_BF16, &sat), 0x4380);
  check("BF16 259", post(259, 0, 0, 1, 0, 0, CMX_OUT_BF16, &sat), 0x4382);
  check("FP32 -3", post(-3, 0, 0, 1, 0, 0, CMX_OUT_FP32, &sat), (int)0xC0400000u);
  check("FP32 2^24+1", post(16777217, 0, 0, 1, 0, 0, CMX_OUT_FP32, &sat), 0x4B800000);
  check("FP32 0.5", post(1, 0, 0, 1, 1, 0, CMX_OUT_FP32, &sat), 0x3F000000);

  /* NaN sticky */
  check("NaN INT8", post(5, 1, 0, 1, 0, 2, CMX_OUT_I8, &sat), 0);
  check("NaN E4M3", post(5, 1, 0, 1, 0, 2, CMX_OUT_E4M3, &sat), 0x7F);
  check("NaN BF16", post(5, 1, 0, 1, 0, 2, CMX_OUT_BF16, &sat), 0x7FC0);
  check("NaN FP32", post(5, 1, 0, 1, 0, 2, CMX_OUT_FP32, &sat), 0x7FC00000);
  check("NaN sat", sat, 0);
}

/* ==========================================================================
 * GEMM and write checks
 * ========================================================================== */
static void test_gemm_2x2(void)
{
  static const int8_t  a[2][2] = {{1, 2}, {3, 4}};
  static const int8_t  b[2][2] = {{5, 6}, {7, 8}};
  svBitVecVal          entry[4];
  svBitVecVal          data[8];
  svBitVecVal          strb;
  cmx_desc_t           desc;
  int                  lo;
  int                  hi;
  int                  i;
  int                  j;

  cmx_spad_reset(8);
  for (i = 0; i < 2; i++)
    for (j = 0; j < 2; j++) {
      poke_byte(A_BASE + (unsigned)i, (unsigned)j, (uint8_t)a[i][j]);
      poke_byte(B_BASE + (unsigned)i, (unsigned)j, (uint8_t)b[i][j]);
    }
  poke_param(0, 1, 2, 1);
  poke_param(1, -2, 3, 2);

  /* (19 + 1) x 2 / 2, (22 - 2) x 3 / 4, (43 + 1) x 2 / 2, (50 - 2) x 3 / 4 */
  desc = gemm(2, 2, 2, CMX_IN_I8_I8, CMX_OUT_I8);
  check("2x2 code", run(0, &desc, entry), CMX_ST_OK);
  check("2x2 entry word 0", entry[0], 0);
  check("2x2 entry word 3", entry[3], 0);
  check("C(0,0)", golden_byte(C_BASE, 0), 20);
  check("C(0,1)", golden_byte(C_BASE, 1), 15);
  check("C(1,0)", golden_byte(C_BASE + 1, 0), 44);
  check("C(1,1)", golden_byte(C_BASE + 1, 1), 36);
  check("C past N untouched", golden_byte(C_BASE, 2), 0);
  cmx_model_region(0, &lo, &hi);
  check("region lo", lo, C_BASE);
  check("region hi", hi, C_BASE + 2);

  /* a DUT that writes the right bytes once */
  check("compare before writes", cmx_model_compare(C_BASE, C_BASE + 2), 4);
  check("incomplete", cmx_model_check_complete(0), 4);
  memset(data, 0, sizeof data);
  data[0] = 20 | (15 << 8);
  strb = 0x3;
  check("write row 0", cmx_model_check_write(0, C_BASE, &strb), 0);
  cmx_spad_write(C_BASE, data, &strb);
  data[0] = 44 | (36 << 8);
  check("write row 1", cmx_model_check_write(0, C_BASE + 1, &strb), 0);
  cmx_spad_write(C_BASE + 1, data, &strb);
  check("compare after writes", cmx_model_compare(C_BASE, C_BASE + 2), 0);
  check("complete", cmx_model_check_complete(0), 0);

  /* writes the checks must refuse */
  check("second write", cmx_model_check_write(0, C_BASE, &strb) != 0, 1);
  strb = 0x4;
  check("byte past N", cmx_model_check_write(0, C_BASE, &strb) != 0, 1);
  strb = 0x1;
  check("beat past C", cmx_model_check_write(0, C_BASE + 2, &strb) != 0, 1);
  strb = 0;
  check("empty strobe", cmx_model_check_write(0, C_BASE + 1, &strb) != 0, 1);

  /* FP32 output places 4 bytes per element */
  cmx_spad_reset(8);
  poke_byte(A_BASE, 0, 3);
  poke_byte(B_BASE, 1, 0xFF);
  unit_params(2);
  desc = gemm(1, 2, 1, CMX_IN_I8_I8, CMX_OUT_FP32);
  check("FP32 code", run(0, &desc, entry), CMX_ST_OK);
  check("FP32 C(0,0) is +0", golden_byte(C_BASE, 3), 0x00);
  check("FP32 C(0,1) byte 2", golden_byte(C_BASE, 6), 0x40);
  check("FP32 C(0,1) byte 3", golden_byte(C_BASE, 7), 0xC0);
}

static void test_int4(void)
{
  static const int expected[4] = {-3, -7, 15, -8};
  svBitVecVal      entry[4];
  cmx_desc_t       desc;
  int              n;

  /* A = [1, -2], B rows [1, -1, 7, -8] and [2, 3, -4, 0] */
  cmx_spad_reset(8);
  poke_byte(A_BASE, 0, 1);
  poke_byte(A_BASE, 1, 0xFE);
  poke_byte(B_BASE, 0, 0xF1);
  poke_byte(B_BASE, 1, 0x87);
  poke_byte(B_BASE + 1, 0, 0x32);
  poke_byte(B_BASE + 1, 1, 0x0C);
  unit_params(4);
  desc = gemm(1, 4, 2, CMX_IN_I8_I4, CMX_OUT_I8);
  check("INT4 code", run(0, &desc, entry), CMX_ST_OK);
  for (n = 0; n < 4; n++)
    check("INT4 C", golden_byte(C_BASE, (unsigned)n), (uint8_t)expected[n]);
}

static void test_in_place(void)
{
  svBitVecVal entry[4];
  cmx_desc_t  desc;
  unsigned    m;
  unsigned    k;
  int         errors = 0;

  /* A(m, k) = m + k and B(k, n) = 1 where k = n + 8, so C(m, n) = m + n + 8 */
  cmx_spad_reset(8);
  for (m = 0; m < 16; m++)
    for (k = 0; k < 32; k++)
      poke_byte(A_BASE + m, k, (uint8_t)(m + k));
  for (k = 8; k < 16; k++)
    poke_byte(B_BASE + k, k - 8, 1);
  unit_params(8);
  desc = gemm(16, 8, 32, CMX_IN_I8_I8, CMX_OUT_I8);
  desc.w[0] |= CMX_D0_IN_PLACE(1);
  desc.w[5] = CMX_D5_C_BASE(A_BASE) | CMX_D5_P_BASE(P_BASE);
  check("in place code", run(0, &desc, entry), CMX_ST_OK);
  for (m = 0; m < 16; m++)
    for (k = 0; k < 32; k++)
      errors += golden_byte(A_BASE + m, k) != (k < 8 ? m + k + 8 : m + k);
  check("in place result", errors, 0);
}

/* ==========================================================================
 * Convolution
 * ========================================================================== */
static void test_conv(void)
{
  static const uint8_t same[9] = {4, 6, 4, 6, 9, 6, 4, 6, 4};
  static const uint8_t strided[4] = {10, 18, 42, 50};
  static const uint8_t dilated[4] = {20, 24, 36, 40};
  svBitVecVal          entry[4];
  cmx_desc_t           desc;
  unsigned             i;

  /* 3x3 ones, 3x3 ones kernel, padding 1 */
  cmx_spad_reset(8);
  for (i = 0; i < 9; i++) {
    poke_byte(A_BASE + i, 0, 1);
    poke_byte(B_BASE + i, 0, 1);
  }
  unit_params(1);
  desc = conv(3, 3, 1, 3, 3, 3, 9, 1);
  desc.w[3] |= CMX_D3_PAD_TOP(1) | CMX_D3_PAD_LEFT(1);
  check("CONV same code", run(0, &desc, entry), CMX_ST_OK);
  for (i = 0; i < 9; i++)
    check("CONV same", golden_byte(C_BASE + i, 0), same[i]);

  /* 4x4 image of y x 4 + x in channel 0 and 100 in channel 1, 2x2 kernel of (1, 0) */
  cmx_spad_reset(8);
  for (i = 0; i < 16; i++) {
    poke_byte(A_BASE + i, 0, (uint8_t)i);
    poke_byte(A_BASE + i, 1, 100);
  }
  for (i = 0; i < 8; i += 2)
    poke_byte(B_BASE + i, 0, 1);
  unit_params(1);
  desc = conv(4, 4, 2, 2, 2, 2, 4, 1);
  desc.w[1] = (desc.w[1] & ~CMX_D1_CONV_STRIDE(7)) | CMX_D1_CONV_STRIDE(2);
  check("CONV stride 2 code", run(0, &desc, entry), CMX_ST_OK);
  for (i = 0; i < 4; i++)
    check("CONV stride 2", golden_byte(C_BASE + i, 0), strided[i]);
  desc = conv(4, 4, 2, 2, 2, 2, 4, 1);
  desc.w[1] = (desc.w[1] & ~CMX_D1_DILATION(7)) | CMX_D1_DILATION(2);
  check("CONV dilation 2 code", run(1, &desc, entry), CMX_ST_OK);
  for (i = 0; i < 4; i++)
    check("CONV dilation 2", golden_byte(C_BASE + i, 0), dilated[i]);
}

/* ==========================================================================
 * NaN policy, screen counts and saturation counts
 * ========================================================================== */
static void test_nan(void)
{
  svBitVecVal entry[4];
  cmx_desc_t  desc;
  unsigned    policy;

  /* A = [NaN, 1.0], B = [[1.0, 2.0], [1.0, 2^-9]] */
  for (policy = 0; policy < 2; policy++) {
    cmx_spad_reset(8);
    poke_byte(A_BASE, 0, 0x7F);
    poke_byte(A_BASE, 1, 0x38);
    poke_byte(B_BASE, 0, 0x38);
    poke_byte(B_BASE, 1, 0x40);
    poke_byte(B_BASE + 1, 0, 0x38);
    poke_byte(B_BASE + 1, 1, 0x01);
    unit_params(2);
    desc = gemm(1, 2, 2, CMX_IN_E4_E4, CMX_OUT_FP32);
    desc.w[0] |= CMX_D0_NAN_POLICY(policy);
    check("NaN code", run(0, &desc, entry), CMX_ST_OK);
    check("NaN count", entry[1], 1);
    check("subnormal count", entry[2], 1);
    if (policy == CMX_NAN_PROPAGATE) {
      check("propagate flags", entry[0], CMX_FLAG_NAN_OUT);
      check("propagate C(0,0)", golden_byte(C_BASE, 3), 0x7F);
      check("propagate C(0,0) byte 2", golden_byte(C_BASE, 2), 0xC0);
      check("propagate C(0,1)", golden_byte(C_BASE, 7), 0x7F);
    } else {
      /* 1.0 and 2^-9 */
      check("zero flags", entry[0], CMX_FLAG_NAN_ZEROED);
      check("zero C(0,0)", golden_byte(C_BASE, 3), 0x3F);
      check("zero C(0,0) byte 2", golden_byte(C_BASE, 2), 0x80);
      check("zero C(0,1)", golden_byte(C_BASE, 7), 0x3B);
      check("zero C(0,1) byte 2", golden_byte(C_BASE, 6), 0x00);
    }
  }

  /* at DIM 8, 16 x 16 reads A twice and B twice */
  cmx_spad_reset(8);
  poke_byte(A_BASE, 0, 0xFF);
  poke_byte(B_BASE, 0, 0x81);
  unit_params(16);
  desc = gemm(16, 16, 1, CMX_IN_E4_E4, CMX_OUT_I8);
  check("screen per tile code", run(0, &desc, entry), CMX_ST_OK);
  check("NaN count per n tile", entry[1], 2);
  check("subnormal count per m tile", entry[2], 2);
}

static void test_saturation_count(void)
{
  svBitVecVal entry[4];
  cmx_desc_t  desc;
  unsigned    m;

  /* M = 9 at DIM 8, -128 x -128 plus the largest bias on every valid row */
  cmx_spad_reset(8);
  for (m = 0; m < 9; m++)
    poke_byte(A_BASE + m, 0, 0x80);
  poke_byte(B_BASE, 0, 0x80);
  poke_param(0, 0x7FFFFFFF, 1, 0);
  desc = gemm(9, 1, 1, CMX_IN_I8_I8, CMX_OUT_I8);
  check("saturation code", run(0, &desc, entry), CMX_ST_OK);
  check("saturation count", entry[3], 9);
  check("saturation flag", entry[0], CMX_FLAG_SATURATED);
}

/* ==========================================================================
 * Read errors
 * ========================================================================== */
static void test_read_errors(void)
{
  svBitVecVal entry[4];
  svBitVecVal strb = 0x1;
  cmx_desc_t  desc;
  int         lo;
  int         hi;

  /* operand A: the tile holding row 9 is suppressed */
  cmx_spad_reset(8);
  unit_params(1);
  desc = gemm(16, 1, 1, CMX_IN_I8_I8, CMX_OUT_I8);
  cmx_spad_set_bad(A_BASE + 9, 1);
  check("A error code", run(0, &desc, entry), CMX_ST_READ_ERROR);
  check("A error entry", entry[0], (1u << 16) | CMX_FLAG_SUPPRESSED | CMX_ST_READ_ERROR);
  check("write to the good tile", cmx_model_check_write(0, C_BASE + 7, &strb), 0);
  check("write to the suppressed tile", cmx_model_check_write(0, C_BASE + 8, &strb) != 0, 1);

  /* B beat shared by both n tiles at DIM 8 */
  cmx_spad_reset(8);
  unit_params(16);
  desc = gemm(1, 16, 1, CMX_IN_I8_I8, CMX_OUT_I8);
  cmx_spad_set_bad(B_BASE, 1);
  check("B error code", run(0, &desc, entry), CMX_ST_READ_ERROR);
  check("B error tiles", entry[0] >> 16, 2);

  /* parameter beat 2 belongs to the second n tile only */
  cmx_spad_reset(8);
  unit_params(16);
  desc = gemm(16, 16, 1, CMX_IN_I8_I8, CMX_OUT_I8);
  cmx_spad_set_bad(P_BASE + 2, 1);
  check("P error code", run(0, &desc, entry), CMX_ST_READ_ERROR);
  check("P error tiles", entry[0] >> 16, 2);

  /* descriptor */
  cmx_spad_reset(8);
  desc = gemm(1, 1, 1, CMX_IN_I8_I8, CMX_OUT_I8);
  cmx_spad_set_bad(RING + 5, 1);
  check("descriptor error code", run(5, &desc, entry), CMX_ST_DESC_READ_ERROR);
  check("descriptor error entry", entry[0], CMX_ST_DESC_READ_ERROR);
  cmx_model_region(5, &lo, &hi);
  check("descriptor error region", hi - lo, 0);
}

/* ==========================================================================
 * Random integer commands traced for the NumPy checker
 * ========================================================================== */
static uint32_t random_state = 0x2545F491u;

static uint32_t random_word(void)
{
  random_state ^= random_state << 13;
  random_state ^= random_state >> 17;
  random_state ^= random_state << 5;
  return random_state;
}

static unsigned random_range(unsigned low, unsigned high)
{
  return low + random_word() % (high - low + 1);
}

static void fill_random(unsigned lo, unsigned hi)
{
  svBitVecVal words[8];
  unsigned    beat;
  int         w;

  for (beat = lo; beat < hi; beat++) {
    for (w = 0; w < 8; w++)
      words[w] = random_word();
    cmx_spad_poke((int)beat, words);
  }
}

static void copy_golden_to_dut(int lo, int hi)
{
  svBitVecVal words[8];
  svBitVecVal strb = 0xFFFFFFFFu;
  int         beat;

  for (beat = lo; beat < hi; beat++) {
    cmx_spad_peek_golden(beat, words);
    cmx_spad_write(beat, words, &strb);
  }
}

static cmx_desc_t random_command(unsigned index)
{
  static const unsigned dims[3] = {8, 16, 32};
  unsigned              dim = dims[index % 3];
  unsigned              in_fmt = random_range(0, 1);
  unsigned              m = random_range(1, 70);
  unsigned              n = random_range(1, 70);
  unsigned              k = random_range(1, 4) == 1 ? random_range(100, 2000) : random_range(1, 80);
  cmx_desc_t            desc;

  cmx_spad_reset((int)dim);
  if (index % 4 == 3) {
    unsigned height = random_range(1, 9);
    unsigned width = random_range(1, 9);
    unsigned ch = random_range(1, 40);

    desc = conv(height, width, ch, random_range(1, 4), random_range(1, 4), random_range(1, 8),
                random_range(1, 70), n);
    desc.w[0] |= CMX_D0_IN_FMT(in_fmt);
    desc.w[1] = (desc.w[1] & ~(CMX_D1_CONV_STRIDE(7) | CMX_D1_DILATION(7))) |
                CMX_D1_CONV_STRIDE(random_range(1, 3)) | CMX_D1_DILATION(random_range(1, 2));
    desc.w[3] |= CMX_D3_PAD_TOP(random_range(0, 3)) | CMX_D3_PAD_LEFT(random_range(0, 3));
    desc.w[6] = (desc.w[6] & ~CMX_D6_A_STRIDE(0xFFF)) |
                CMX_D6_A_STRIDE((ch + 31) / 32 + random_range(0, 1));
    fill_random(A_BASE, A_BASE + height * width * 3);
  } else {
    desc = gemm(m, n, k, in_fmt, CMX_OUT_I8);
    desc.w[6] += CMX_D6_A_STRIDE(random_range(0, 2));
    fill_random(A_BASE, A_BASE + m * ((k + 31) / 32 + 2));
  }
  if (index % 7 == 0)
    desc.w[0] = (desc.w[0] & ~CMX_D0_IN_FMT(3)) | CMX_D0_IN_FMT(CMX_IN_E4_E4);
  if (random_range(0, 1))
    desc.w[0] |= CMX_D0_CLAMP_LO_EN(1);
  if (random_range(0, 2) == 0)
    desc.w[0] |= CMX_D0_CLAMP_HI_EN(1);
  desc.w[7] = CMX_D7_CLAMP_LO((uint32_t)((int)random_range(0, 60) - 30)) |
              CMX_D7_CLAMP_HI(random_range(0, 100));

  /* B and P are placed clear of A, which grows to at most 0x2000 beats */
  desc.w[4] = CMX_D4_A_BASE(A_BASE) | CMX_D4_B_BASE(0x4000);
  desc.w[5] = CMX_D5_C_BASE(0xC000) | CMX_D5_P_BASE(0xF000);
  fill_random(0x4000, 0x4000 + 2 * 65 * 7 * 7);
  fill_random(0xF000, 0xF000 + 18);
  fill_random(0xC000, 0xC000 + 70 * 3);
  return desc;
}

static void random_trace(const char *path, unsigned count)
{
  svBitVecVal entry[4];
  cmx_desc_t  desc;
  unsigned    index;
  int         ok = 0;
  int         lo;
  int         hi;

  cmx_trace_open(path);
  for (index = 0; index < count; index++) {
    desc = random_command(index);
    if (run(index % 64, &desc, entry) != CMX_ST_OK)
      continue;
    ok++;
    cmx_model_region((int)(index % 64), &lo, &hi);
    copy_golden_to_dut(lo, hi);
    cmx_trace_retire((int)(index % 64));
  }
  cmx_trace_close();
  check("random commands accepted", ok > (int)count / 2, 1);
}

int main(int argc, char **argv)
{
  test_validation();
  test_post();
  test_gemm_2x2();
  test_int4();
  test_in_place();
  test_conv();
  test_nan();
  test_saturation_count();
  test_read_errors();
  if (argc > 1)
    random_trace(argv[1], 60);
  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}
