// ============================================================================
// cmx_dpi.svh : matrix engine reference model DPI-C imports
// ============================================================================

// ============================================================================
// Reference model
// ============================================================================
import "DPI-C" function int cmx_model_exec(
  input int ring_base,
  input int slot,
  output bit [127:0] entry
);
import "DPI-C" function int cmx_model_check_write(
  input int slot,
  input int beat,
  input bit [31:0] strb
);
import "DPI-C" function int cmx_model_check_complete(input int slot);
import "DPI-C" function int cmx_model_compare(
  input int lo_beat,
  input int hi_beat
);
import "DPI-C" function void cmx_model_take_dut(
  input int lo_beat,
  input int hi_beat
);
import "DPI-C" function void cmx_model_region(
  input  int slot,
  output int lo_beat,
  output int hi_beat
);
import "DPI-C" function int cmx_ref_post(
  input longint acc,
  input int nan,
  input int bias,
  input int scale,
  input int shift,
  input int in_fmt,
  input int out_fmt,
  input int clamp_lo_en,
  input int clamp_lo,
  input int clamp_hi_en,
  input int clamp_hi,
  output int sat
);

// ============================================================================
// Trace for the independent checker
// ============================================================================
import "DPI-C" function void cmx_trace_open(input string path);
import "DPI-C" function void cmx_trace_close();
import "DPI-C" function void cmx_trace_retire(input int slot);
import "DPI-C" function void cmx_trace_retire_code(
  input int slot,
  input int code
);
