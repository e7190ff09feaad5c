// ============================================================================
// tb_common_pkg.sv : testbench pieces shared by both blocks
// ============================================================================
package tb_common_pkg;
  import cmx_pkg::*;

  `include "cmx_spad_dpi.svh"

  typedef logic [BeatBits-1:0] beat_t;

  localparam int unsigned SpadBeats = 65536;
  localparam int unsigned RingSlots = 64;

  // Validation code that only the vector unit reports
  localparam int StBadField = 8'h16;

  // Read port numbers of the scratchpad image
  localparam int PortA = 0;
  localparam int PortB = 1;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic longint ceil_div(input longint value, input longint divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  function automatic beat_t random_beat();
    beat_t value;
    for (int w = 0; w < BeatBits / 32; w++) value[32*w+:32] = $urandom;
    return value;
  endfunction

  function automatic string code_name(input int code);
    case (code)
      ST_OK: return "OK";
      ST_READ_ERROR: return "READ_ERROR";
      ST_DESC_READ_ERROR: return "DESC_READ_ERROR";
      ST_ABORTED: return "ABORTED";
      ST_BAD_OPCODE: return "BAD_OPCODE";
      ST_BAD_FORMAT: return "BAD_FORMAT";
      ST_BAD_RESERVED: return "BAD_RESERVED";
      ST_BAD_DIM: return "BAD_DIM";
      ST_BAD_REGION: return "BAD_REGION";
      ST_BAD_OVERLAP: return "BAD_OVERLAP";
      StBadField: return "BAD_FIELD";
      default: return $sformatf("0x%02x", code);
    endcase
  endfunction

  `include "tb_ring_env.svh"

endpackage
