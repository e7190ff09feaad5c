/* ==========================================================================
 * cmx_vec_model.h : vector unit reference model DPI-C API
 * ========================================================================== */
#ifndef CMX_VEC_MODEL_H
#define CMX_VEC_MODEL_H

#include <stdint.h>

#include "cmx_spad.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* ---- Reference model ------------------------------------------------------ */
/* exec returns the status code of the entry it fills, or -1 for a command
   too large for the model. */
int  cmx_vec_model_exec(int ring_base, int slot, svBitVecVal *entry);
int  cmx_vec_model_check_write(int slot, int beat, const svBitVecVal *strb);
int  cmx_vec_model_check_complete(int slot);
int  cmx_vec_model_compare(int lo_beat, int hi_beat);
void cmx_vec_model_take_dut(int lo_beat, int hi_beat);
void cmx_vec_model_region(int slot, int *lo_beat, int *hi_beat);

/* ---- Trace for the independent checker ------------------------------------ */
void cmx_vec_trace_open(const char *path);
void cmx_vec_trace_close(void);
void cmx_vec_trace_retire(int slot, int code);
void cmx_vec_trace_declare(int commands);

/* ---- Arithmetic for the self-test ----------------------------------------- */
/* Internal float as its 34-bit encoding: sign in bit 33, exponent in bits
   32:23, fraction in bits 22:0. */
uint64_t cmx_vf_add(uint64_t a, uint64_t b);
uint64_t cmx_vf_mul(uint64_t a, uint64_t b);
uint64_t cmx_vf_exp2(uint64_t d);
uint64_t cmx_vf_recip(uint64_t v);
uint64_t cmx_vf_rsqrt(uint64_t v);
uint64_t cmx_vf_decode(int fmt, uint32_t bits, int *subnormal);
uint32_t cmx_vf_encode(int fmt, uint64_t v, int *saturated);
uint32_t cmx_vf_table(int table, int index);

#ifdef __cplusplus
}
#endif

#endif /* CMX_VEC_MODEL_H */
