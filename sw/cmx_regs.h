/* ==========================================================================
 * cmx_regs.h : Coot-MXE registers, descriptor and status layout
 * ========================================================================== */
#ifndef CMX_REGS_H
#define CMX_REGS_H

#include <stdint.h>

/* ---- Register offsets ---------------------------------------------------- */
#define CMX_REG_ID               0x000u
#define CMX_REG_CONFIG           0x004u
#define CMX_REG_CTRL             0x008u
#define CMX_REG_STATUS           0x00Cu
#define CMX_REG_RING_BASE        0x010u
#define CMX_REG_RING_HEAD        0x014u
#define CMX_REG_RING_TAIL        0x018u
#define CMX_REG_INT_STATUS       0x020u
#define CMX_REG_INT_ENABLE       0x024u
#define CMX_REG_CNT_COMMANDS     0x040u
#define CMX_REG_CNT_ERRORS       0x044u
#define CMX_REG_CNT_NANS         0x048u
#define CMX_REG_CNT_SUBNORMALS   0x04Cu
#define CMX_REG_CNT_SATURATIONS  0x050u
#define CMX_REG_CNT_SUPPRESSED   0x054u
#define CMX_REG_CNT_BUSY_CYCLES  0x058u
#define CMX_REG_CNT_WAVEFRONTS   0x05Cu
#define CMX_REG_STATUS_TABLE     0x800u
#define CMX_STATUS_ENTRY(slot, word) (CMX_REG_STATUS_TABLE + 16u * (slot) + 4u * (word))

#define CMX_ID_VALUE             0x434D5801u

/* ---- Reset values -------------------------------------------------------- */
#define CMX_CTRL_RESET           0x00000000u
#define CMX_STATUS_RESET         0x00000004u
#define CMX_RING_BASE_RESET      0x00000000u
#define CMX_RING_HEAD_RESET      0x00000000u
#define CMX_RING_TAIL_RESET      0x00000000u
#define CMX_INT_STATUS_RESET     0x00000000u
#define CMX_INT_ENABLE_RESET     0x00000000u
#define CMX_CNT_RESET            0x00000000u
#define CMX_CONFIG_VALUE(dim) \
  (((uint32_t)(dim) & 0xFFu) | (64u << 8) | (32u << 16) | (54u << 24))

/* ---- Register fields ----------------------------------------------------- */
#define CMX_CONFIG_DIM(v)        ((v) & 0xFFu)
#define CMX_CONFIG_RING(v)       (((v) >> 8) & 0xFFu)
#define CMX_CONFIG_RD_OPEN(v)    (((v) >> 16) & 0xFFu)
#define CMX_CONFIG_ACC_WIDTH(v)  (((v) >> 24) & 0xFFu)

#define CMX_CTRL_ENABLE          (1u << 0)
#define CMX_CTRL_ABORT           (1u << 1)

#define CMX_STATUS_BUSY          (1u << 0)
#define CMX_STATUS_ABORTING      (1u << 1)
#define CMX_STATUS_IDLE          (1u << 2)

#define CMX_RING_BASE_MASK       0xFFC0u
#define CMX_RING_IDX_MASK        0x7Fu
#define CMX_RING_ENTRIES         64u

#define CMX_INT_CMD_DONE         (1u << 0)
#define CMX_INT_CMD_ERROR        (1u << 1)
#define CMX_INT_ABORT_DONE       (1u << 2)
#define CMX_INT_DOORBELL_ERROR   (1u << 3)
#define CMX_INT_MASK             0xFu

#define CMX_CNT_MAX              0xFFFFFFFFu

/* ---- Status codes and flags ---------------------------------------------- */
#define CMX_ST_OK                0x00u
#define CMX_ST_READ_ERROR        0x01u
#define CMX_ST_DESC_READ_ERROR   0x02u
#define CMX_ST_ABORTED           0x03u
#define CMX_ST_BAD_OPCODE        0x10u
#define CMX_ST_BAD_FORMAT        0x11u
#define CMX_ST_BAD_RESERVED      0x12u
#define CMX_ST_BAD_DIM           0x13u
#define CMX_ST_BAD_REGION        0x14u
#define CMX_ST_BAD_OVERLAP       0x15u

/* Status entry words */
#define CMX_ENTRY_WORD_STATUS      0u
#define CMX_ENTRY_WORD_NANS        1u
#define CMX_ENTRY_WORD_SUBNORMALS  2u
#define CMX_ENTRY_WORD_SATURATIONS 3u
#define CMX_ENTRY_WORDS            4u

/* Word 0 fields. The flags are bit masks of word 0. */
#define CMX_ENTRY_CODE(w0)       ((w0) & 0xFFu)
#define CMX_ENTRY_SUPPRESSED(w0) (((w0) >> 16) & 0xFFFFu)
#define CMX_ENTRY_SUPPRESSED_MAX 0xFFFFu
#define CMX_FLAG_NAN_ZEROED      (1u << 8)
#define CMX_FLAG_NAN_OUT         (1u << 9)
#define CMX_FLAG_SATURATED       (1u << 10)
#define CMX_FLAG_SUPPRESSED      (1u << 11)

/* ---- Descriptor encodings ------------------------------------------------ */
#define CMX_OP_GEMM              1u
#define CMX_OP_CONV              2u
#define CMX_IN_I8_I8             0u
#define CMX_IN_I8_I4             1u
#define CMX_IN_E4_E4             2u
#define CMX_OUT_I8               0u
#define CMX_OUT_E4M3             1u
#define CMX_OUT_BF16             2u
#define CMX_OUT_FP32             3u
#define CMX_NAN_PROPAGATE        0u
#define CMX_NAN_ZERO             1u

#define CMX_BEAT_BYTES           32u
#define CMX_SPAD_BEATS           65536u
#define CMX_PARAM_BYTES          8u

/* Parameter record bytes */
#define CMX_PARAM_BIAS_OFFSET    0u
#define CMX_PARAM_SCALE_OFFSET   4u
#define CMX_PARAM_SHIFT_OFFSET   6u
#define CMX_PARAM_SHIFT_MASK     0x3Fu

/* Descriptor, one 32-byte beat. Word w sits at bytes 4w to 4w+3. */
typedef struct {
  uint32_t w[8];
} cmx_desc_t;

/* word 0 */
#define CMX_D0_OPCODE(v)         (((uint32_t)(v) & 0xFu) << 0)
#define CMX_D0_IN_FMT(v)         (((uint32_t)(v) & 0x3u) << 4)
#define CMX_D0_OUT_FMT(v)        (((uint32_t)(v) & 0x3u) << 6)
#define CMX_D0_NAN_POLICY(v)     (((uint32_t)(v) & 0x1u) << 8)
#define CMX_D0_IN_PLACE(v)       (((uint32_t)(v) & 0x1u) << 9)
#define CMX_D0_IRQ_EN(v)         (((uint32_t)(v) & 0x1u) << 10)
#define CMX_D0_CLAMP_LO_EN(v)    (((uint32_t)(v) & 0x1u) << 11)
#define CMX_D0_CLAMP_HI_EN(v)    (((uint32_t)(v) & 0x1u) << 12)
#define CMX_D0_C_STRIDE(v)       (((uint32_t)(v) & 0xFFFu) << 16)
/* word 1 */
#define CMX_D1_M(v)              (((uint32_t)(v) & 0x1FFFu) << 0)
#define CMX_D1_CONV_STRIDE(v)    (((uint32_t)(v) & 0x7u) << 13)
#define CMX_D1_N(v)              (((uint32_t)(v) & 0x1FFFu) << 16)
#define CMX_D1_DILATION(v)       (((uint32_t)(v) & 0x7u) << 29)
/* word 2 */
#define CMX_D2_K(v)              (((uint32_t)(v) & 0x1FFFFu) << 0)
#define CMX_D2_CH(v)             (((uint32_t)(v) & 0x1FFFu) << 0)
#define CMX_D2_OW(v)             (((uint32_t)(v) & 0x1FFFu) << 16)
/* word 3 */
#define CMX_D3_HEIGHT(v)         (((uint32_t)(v) & 0x1FFFu) << 0)
#define CMX_D3_PAD_TOP(v)        (((uint32_t)(v) & 0x7u) << 13)
#define CMX_D3_WIDTH(v)          (((uint32_t)(v) & 0x1FFFu) << 16)
#define CMX_D3_PAD_LEFT(v)       (((uint32_t)(v) & 0x7u) << 29)
/* word 4 */
#define CMX_D4_A_BASE(v)         (((uint32_t)(v) & 0xFFFFu) << 0)
#define CMX_D4_B_BASE(v)         (((uint32_t)(v) & 0xFFFFu) << 16)
/* word 5 */
#define CMX_D5_C_BASE(v)         (((uint32_t)(v) & 0xFFFFu) << 0)
#define CMX_D5_P_BASE(v)         (((uint32_t)(v) & 0xFFFFu) << 16)
/* word 6 */
#define CMX_D6_A_STRIDE(v)       (((uint32_t)(v) & 0xFFFu) << 0)
#define CMX_D6_KH(v)             (((uint32_t)(v) & 0x7u) << 12)
#define CMX_D6_B_STRIDE(v)       (((uint32_t)(v) & 0xFFFu) << 16)
#define CMX_D6_KW(v)             (((uint32_t)(v) & 0x7u) << 28)
/* word 7 */
#define CMX_D7_CLAMP_LO(v)       (((uint32_t)(v) & 0xFFFFu) << 0)
#define CMX_D7_CLAMP_HI(v)       (((uint32_t)(v) & 0xFFFFu) << 16)

/* Reserved masks, index = word */
static const uint32_t cmx_rsvd_gemm[8] = {
  0xF000E000u, 0xE000E000u, 0xFFFE0000u, 0xFFFFFFFFu,
  0x00000000u, 0x00000000u, 0xF000F000u, 0x00000000u};
static const uint32_t cmx_rsvd_conv[8] = {
  0xF000E000u, 0x00000000u, 0xE000E000u, 0x00000000u,
  0x00000000u, 0x00000000u, 0x80008000u, 0x00000000u};

#endif /* CMX_REGS_H */
