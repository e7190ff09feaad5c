/* ==========================================================================
 * cmx_spad.c : scratchpad images shared by the reference models
 * ========================================================================== */
#include "cmx_spad.h"

#include <stdio.h>
#include <string.h>

/* ==========================================================================
 * Images
 * ========================================================================== */
#define BAD_PORT_A 1
#define BAD_PORT_B 2

uint8_t    cmx_spad_dut[SPAD_IMAGE_BYTES];
uint8_t    cmx_spad_golden[SPAD_IMAGE_BYTES];
uint8_t    cmx_spad_bad[SPAD_IMAGE_BEATS];
static int spad_dim = 32;

int cmx_spad_dim(void)
{
  return spad_dim;
}

void cmx_spad_beat_to_words(const uint8_t *bytes, svBitVecVal *words)
{
  int w;

  for (w = 0; w < 8; w++)
    words[w] = (svBitVecVal)bytes[4 * w] | ((svBitVecVal)bytes[4 * w + 1] << 8) |
               ((svBitVecVal)bytes[4 * w + 2] << 16) | ((svBitVecVal)bytes[4 * w + 3] << 24);
}

void cmx_spad_words_to_beat(const svBitVecVal *words, uint8_t *bytes)
{
  int y;

  for (y = 0; y < SPAD_IMAGE_BEAT_BYTES; y++)
    bytes[y] = (uint8_t)(words[y / 4] >> (8 * (y % 4)));
}

/* ==========================================================================
 * DPI-C
 * ========================================================================== */
void cmx_spad_reset(int dim)
{
  if (dim != 8 && dim != 16 && dim != 32) {
    printf("cmx_model: DIM %d is not 8, 16 or 32\n", dim);
    fflush(stdout);
  }
  spad_dim = dim;
  memset(cmx_spad_dut, 0, sizeof cmx_spad_dut);
  memset(cmx_spad_golden, 0, sizeof cmx_spad_golden);
  memset(cmx_spad_bad, 0, sizeof cmx_spad_bad);
  if (cmx_model_spad_reset)
    cmx_model_spad_reset();
  if (cmx_vec_model_spad_reset)
    cmx_vec_model_spad_reset();
}

void cmx_spad_poke(int beat, const svBitVecVal *data)
{
  beat &= SPAD_IMAGE_BEATS - 1;
  cmx_spad_words_to_beat(data, &cmx_spad_dut[beat * SPAD_IMAGE_BEAT_BYTES]);
  cmx_spad_words_to_beat(data, &cmx_spad_golden[beat * SPAD_IMAGE_BEAT_BYTES]);
}

void cmx_spad_peek(int beat, svBitVecVal *data)
{
  beat &= SPAD_IMAGE_BEATS - 1;
  cmx_spad_beat_to_words(&cmx_spad_dut[beat * SPAD_IMAGE_BEAT_BYTES], data);
}

void cmx_spad_peek_golden(int beat, svBitVecVal *data)
{
  beat &= SPAD_IMAGE_BEATS - 1;
  cmx_spad_beat_to_words(&cmx_spad_golden[beat * SPAD_IMAGE_BEAT_BYTES], data);
}

void cmx_spad_read(int beat, svBitVecVal *data, svBit *err)
{
  beat &= SPAD_IMAGE_BEATS - 1;
  cmx_spad_beat_to_words(&cmx_spad_dut[beat * SPAD_IMAGE_BEAT_BYTES], data);
  *err = cmx_spad_bad[beat] ? 1 : 0;
}

void cmx_spad_read_port(int port, int beat, svBitVecVal *data, svBit *err)
{
  int mask = port == SPAD_IMAGE_PORT_B ? BAD_PORT_B : BAD_PORT_A;

  beat &= SPAD_IMAGE_BEATS - 1;
  cmx_spad_beat_to_words(&cmx_spad_dut[beat * SPAD_IMAGE_BEAT_BYTES], data);
  *err = (cmx_spad_bad[beat] & mask) ? 1 : 0;
}

void cmx_spad_write(int beat, const svBitVecVal *data, const svBitVecVal *strb)
{
  uint8_t bytes[SPAD_IMAGE_BEAT_BYTES];
  int     y;

  beat &= SPAD_IMAGE_BEATS - 1;
  cmx_spad_words_to_beat(data, bytes);
  for (y = 0; y < SPAD_IMAGE_BEAT_BYTES; y++)
    if ((strb[0] >> y) & 1u)
      cmx_spad_dut[beat * SPAD_IMAGE_BEAT_BYTES + y] = bytes[y];
}

void cmx_spad_set_bad(int beat, int bad)
{
  cmx_spad_bad[beat & (SPAD_IMAGE_BEATS - 1)] = bad ? (BAD_PORT_A | BAD_PORT_B) : 0;
}

void cmx_spad_set_bad_port(int beat, int ports)
{
  cmx_spad_bad[beat & (SPAD_IMAGE_BEATS - 1)] = (uint8_t)(ports & (BAD_PORT_A | BAD_PORT_B));
}
