// ============================================================================
// cmx_vec_dpi.svh : vector unit reference model DPI-C imports
// ============================================================================

// ============================================================================
// Reference model
// ============================================================================
import "DPI-C" function int cmx_vec_model_exec(
  input int ring_base,
  input int slot,
  output bit [127:0] entry
);
import "DPI-C" function int cmx_vec_model_check_write(
  input int slot,
  input int beat,
  input bit [31:0] strb
);
import "DPI-C" function int cmx_vec_model_check_complete(input int slot);
import "DPI-C" function int cmx_vec_model_compare(
  input int lo_beat,
  input int hi_beat
);
import "DPI-C" function void cmx_vec_model_take_dut(
  input int lo_beat,
  input int hi_beat
);
import "DPI-C" function void cmx_vec_model_region(
  input  int slot,
  output int lo_beat,
  output int hi_beat
);

// ============================================================================
// Trace for the NumPy checker
// ============================================================================
import "DPI-C" function void cmx_vec_trace_open(input string path);
import "DPI-C" function void cmx_vec_trace_close();
import "DPI-C" function void cmx_vec_trace_retire(
  input int slot,
  input int code
);
import "DPI-C" function void cmx_vec_trace_declare(input int commands);
