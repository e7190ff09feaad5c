// ============================================================================
// cmx_spad_dpi.svh : scratchpad image DPI-C imports
// ============================================================================

import "DPI-C" function void cmx_spad_reset(input int dim);
import "DPI-C" function void cmx_spad_poke(
  input int beat,
  input bit [255:0] data
);
import "DPI-C" function void cmx_spad_peek(
  input int beat,
  output bit [255:0] data
);
import "DPI-C" function void cmx_spad_peek_golden(
  input int beat,
  output bit [255:0] data
);
import "DPI-C" function void cmx_spad_read(
  input int beat,
  output bit [255:0] data,
  output bit err
);
import "DPI-C" function void cmx_spad_write(
  input int beat,
  input bit [255:0] data,
  input bit [31:0] strb
);
import "DPI-C" function void cmx_spad_set_bad(
  input int beat,
  input int bad
);
import "DPI-C" function void cmx_spad_set_bad_port(
  input int beat,
  input int ports
);
import "DPI-C" function void cmx_spad_read_port(
  input int port,
  input int beat,
  output bit [255:0] data,
  output bit err
);
