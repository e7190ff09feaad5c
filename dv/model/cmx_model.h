/* ==========================================================================
 * cmx_model.h : Coot-MXE reference model DPI-C API
 * ========================================================================== */
#ifndef CMX_MODEL_H
#define CMX_MODEL_H

#include "cmx_spad.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* ---- Reference model ------------------------------------------------------ */
int  cmx_model_exec(int ring_base, int slot, svBitVecVal *entry);
int  cmx_model_check_write(int slot, int beat, const svBitVecVal *strb);
int  cmx_model_check_complete(int slot);
int  cmx_model_compare(int lo_beat, int hi_beat);
void cmx_model_take_dut(int lo_beat, int hi_beat);
void cmx_model_region(int slot, int *lo_beat, int *hi_beat);
int  cmx_ref_post(long long acc, int nan, int bias, int scale, int shift,
                  int in_fmt, int out_fmt, int clamp_lo_en, int clamp_lo,
                  int clamp_hi_en, int clamp_hi, int *sat);

/* ---- Trace for the independent checker ------------------------------------ */
void cmx_trace_open(const char *path);
void cmx_trace_close(void);
void cmx_trace_retire(int slot);
void cmx_trace_retire_code(int slot, int code);

#ifdef __cplusplus
}
#endif

#endif /* CMX_MODEL_H */
