/* ==========================================================================
 * cmx_vec_regs.h : vector unit registers, descriptor and status layout
 * ========================================================================== */
#ifndef CMX_VEC_REGS_H
#define CMX_VEC_REGS_H

#include <stdint.h>

/* The register offsets, control and status fields, ring, interrupt causes,
 * status entry words and common status codes are those of the matrix
 * engine. */
#include "cmx_regs.h"

/* ---- Registers that differ ----------------------------------------------- */
#define CMX_VEC_REG_CNT_EMPTY_ROWS   0x05Cu

#define CMX_VEC_ID_VALUE             0x434D5601u
#define CMX_VEC_CONFIG_VALUE         0x40204010u

#define CMX_VEC_CONFIG_LANES(v)      ((v) & 0xFFu)
#define CMX_VEC_CONFIG_RING(v)       (((v) >> 8) & 0xFFu)
#define CMX_VEC_CONFIG_RD_OPEN(v)    (((v) >> 16) & 0xFFu)
#define CMX_VEC_CONFIG_STATS_ROWS(v) (((v) >> 24) & 0xFFu)

/* ---- Status code and flag ------------------------------------------------ */
#define CMX_VEC_ST_BAD_FIELD         0x16u
#define CMX_VEC_FLAG_EMPTY_ROW       (1u << 12)

/* ---- Descriptor encodings ------------------------------------------------ */
#define CMX_VEC_OP_SOFTMAX           1u
#define CMX_VEC_OP_LAYERNORM         2u
#define CMX_VEC_OP_RMSNORM           3u
#define CMX_VEC_FMT_FP32             0u
#define CMX_VEC_FMT_BF16             1u
#define CMX_VEC_FMT_E4M3             2u

#define CMX_VEC_MAX_ROWS             65536u
#define CMX_VEC_MAX_LEN_SOFTMAX      65536u
#define CMX_VEC_MAX_LEN_NORM         8192u

/* word 0 */
#define CMX_VEC_D0_OPCODE(v)         (((uint32_t)(v) & 0xFu) << 0)
#define CMX_VEC_D0_IN_FMT(v)         (((uint32_t)(v) & 0x3u) << 4)
#define CMX_VEC_D0_OUT_FMT(v)        (((uint32_t)(v) & 0x3u) << 6)
#define CMX_VEC_D0_NAN_POLICY(v)     (((uint32_t)(v) & 0x1u) << 8)
#define CMX_VEC_D0_IN_PLACE(v)       (((uint32_t)(v) & 0x1u) << 9)
#define CMX_VEC_D0_IRQ_EN(v)         (((uint32_t)(v) & 0x1u) << 10)
#define CMX_VEC_D0_CAUSAL(v)         (((uint32_t)(v) & 0x1u) << 11)
#define CMX_VEC_D0_MASK_OFFSET(v)    (((uint32_t)(v) & 0x3FFFFu) << 14)
/* word 1 */
#define CMX_VEC_D1_ROWS(v)           (((uint32_t)(v) & 0x1FFFFu) << 0)
/* word 2 */
#define CMX_VEC_D2_LEN(v)            (((uint32_t)(v) & 0x1FFFFu) << 0)
/* word 3 */
#define CMX_VEC_D3_X_BASE(v)         (((uint32_t)(v) & 0xFFFFu) << 0)
#define CMX_VEC_D3_X_STRIDE(v)       (((uint32_t)(v) & 0xFFFFu) << 16)
/* word 4 */
#define CMX_VEC_D4_Y_BASE(v)         (((uint32_t)(v) & 0xFFFFu) << 0)
#define CMX_VEC_D4_Y_STRIDE(v)       (((uint32_t)(v) & 0xFFFFu) << 16)
/* word 5 */
#define CMX_VEC_D5_P_BASE(v)         (((uint32_t)(v) & 0xFFFFu) << 0)
/* word 6 holds the FP32 scale bits, word 7 the FP32 eps bits */

/* Reserved masks, index = word. Fields that an opcode does not use are
 * reserved as well: mask_offset without causal, and those below. */
static const uint32_t cmx_vec_rsvd_common[8] = {
  0x00003000u, 0xFFFE0000u, 0xFFFE0000u, 0x00000000u,
  0x00000000u, 0xFFFF0000u, 0x00000000u, 0x00000000u};
static const uint32_t cmx_vec_rsvd_softmax[8] = {
  0x00000000u, 0x00000000u, 0x00000000u, 0x00000000u,
  0x00000000u, 0x0000FFFFu, 0x00000000u, 0xFFFFFFFFu};
static const uint32_t cmx_vec_rsvd_norm[8] = {
  0xFFFFC800u, 0x00000000u, 0x00000000u, 0x00000000u,
  0x00000000u, 0x00000000u, 0xFFFFFFFFu, 0x00000000u};
#define CMX_VEC_RSVD_NO_CAUSAL_W0    0xFFFFC000u

#endif /* CMX_VEC_REGS_H */
