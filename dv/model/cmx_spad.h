/* ==========================================================================
 * cmx_spad.h : scratchpad images shared by the reference models
 * ========================================================================== */
#ifndef CMX_SPAD_H
#define CMX_SPAD_H

#include <stdint.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define SPAD_IMAGE_BEATS      65536
#define SPAD_IMAGE_BEAT_BYTES 32
#define SPAD_IMAGE_BYTES      (SPAD_IMAGE_BEATS * SPAD_IMAGE_BEAT_BYTES)

#define SPAD_IMAGE_PORT_A     0
#define SPAD_IMAGE_PORT_B     1

/* ---- DPI-C ---------------------------------------------------------------- */
void cmx_spad_reset(int dim);
void cmx_spad_poke(int beat, const svBitVecVal *data);
void cmx_spad_peek(int beat, svBitVecVal *data);
void cmx_spad_peek_golden(int beat, svBitVecVal *data);
void cmx_spad_read(int beat, svBitVecVal *data, svBit *err);
void cmx_spad_read_port(int port, int beat, svBitVecVal *data, svBit *err);
void cmx_spad_write(int beat, const svBitVecVal *data, const svBitVecVal *strb);
void cmx_spad_set_bad(int beat, int bad);
void cmx_spad_set_bad_port(int beat, int ports);

/* ---- Model access --------------------------------------------------------- */
extern uint8_t cmx_spad_dut[SPAD_IMAGE_BYTES];
extern uint8_t cmx_spad_golden[SPAD_IMAGE_BYTES];
extern uint8_t cmx_spad_bad[SPAD_IMAGE_BEATS]; /* bit 0 port A, bit 1 port B */

int  cmx_spad_dim(void);
void cmx_spad_beat_to_words(const uint8_t *bytes, svBitVecVal *words);
void cmx_spad_words_to_beat(const svBitVecVal *words, uint8_t *bytes);

/* Each model clears its per-slot records here on a scratchpad reset. A model
   that is not linked leaves its hook unresolved, which is allowed. */
void cmx_model_spad_reset(void) __attribute__((weak));
void cmx_vec_model_spad_reset(void) __attribute__((weak));

#ifdef __cplusplus
}
#endif

#endif /* CMX_SPAD_H */
