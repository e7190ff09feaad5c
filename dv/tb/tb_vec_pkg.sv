// ============================================================================
// tb_vec_pkg.sv : vector unit testbench helpers and model imports
// ============================================================================
package tb_vec_pkg;
  import cmx_pkg::*;
  import cmx_vec_pkg::*;
  import tb_common_pkg::*;

  `include "cmx_vec_dpi.svh"

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam logic [31:0] Fp32One = 32'h3F80_0000;
  localparam logic [31:0] Fp32Log2e = 32'h3FB8_AA3B;
  localparam logic [31:0] Fp32Eps = 32'h3727_C5AC;  // 1e-5
  localparam logic [31:0] Fp32PosInf = 32'h7F80_0000;
  localparam logic [31:0] Fp32NegInf = 32'hFF80_0000;
  localparam logic [31:0] Fp32Nan = 32'h7FC0_0000;


  // ==========================================================================
  // Layout
  // ==========================================================================
  function automatic int unsigned fmt_bytes(input int unsigned fmt);
    case (fmt)
      VFMT_FP32: return 4;
      VFMT_BF16: return 2;
      default:   return 1;
    endcase
  endfunction

  function automatic longint x_row_beats(input cmx_vec_desc_t desc);
    return ceil_div(longint'(desc.len) * fmt_bytes(desc.in_fmt), 32);
  endfunction

  function automatic longint y_row_beats(input cmx_vec_desc_t desc);
    return ceil_div(longint'(desc.len) * fmt_bytes(desc.out_fmt), 32);
  endfunction

  function automatic longint param_beats(input cmx_vec_desc_t desc);
    return ceil_div(longint'(desc.len), 16);
  endfunction

  function automatic longint param_rows(input cmx_vec_desc_t desc);
    case (desc.opcode)
      VOP_LAYERNORM: return 2;
      VOP_RMSNORM: return 1;
      default: return 0;
    endcase
  endfunction

  function automatic longint x_end(input cmx_vec_desc_t desc);
    return longint'(desc.x_base) + (longint'(desc.rows) - 1) * desc.x_stride + x_row_beats(desc);
  endfunction

  function automatic longint y_end(input cmx_vec_desc_t desc);
    return longint'(desc.y_base) + (longint'(desc.rows) - 1) * desc.y_stride + y_row_beats(desc);
  endfunction

  function automatic longint p_end(input cmx_vec_desc_t desc);
    return longint'(desc.p_base) + param_rows(desc) * param_beats(desc);
  endfunction

  // Elements of row r before the causal limit
  function automatic longint kept_len(input cmx_vec_desc_t desc, input longint row);
    longint limit;
    if (desc.opcode != VOP_SOFTMAX || !desc.causal) return desc.len;
    limit = row + longint'($signed(desc.mask_offset)) + 1;
    if (limit < 0) return 0;
    if (limit > desc.len) return desc.len;
    return limit;
  endfunction

  function automatic string op_name(input int unsigned opcode);
    case (opcode)
      VOP_SOFTMAX: return "SOFTMAX";
      VOP_LAYERNORM: return "LAYERNORM";
      VOP_RMSNORM: return "RMSNORM";
      default: return $sformatf("op%0d", opcode);
    endcase
  endfunction

  function automatic string fmt_name(input int unsigned fmt);
    case (fmt)
      VFMT_FP32: return "FP32";
      VFMT_BF16: return "BF16";
      VFMT_E4M3: return "E4M3";
      default:   return $sformatf("fmt%0d", fmt);
    endcase
  endfunction

  `include "tb_vec_env.svh"

endpackage
