// ============================================================================
// tb_cmx_pkg.sv : testbench helpers and reference model imports
// ============================================================================
package tb_cmx_pkg;
  import cmx_pkg::*;
  import tb_common_pkg::*;

  `include "cmx_dpi.svh"

  // ==========================================================================
  // Arithmetic
  // ==========================================================================
  function automatic int unsigned out_bytes(input int unsigned out_fmt);
    case (out_fmt)
      OUT_I8, OUT_E4M3: return 1;
      OUT_BF16: return 2;
      default: return 4;
    endcase
  endfunction

  function automatic int unsigned b_bits(input int unsigned in_fmt);
    return (in_fmt == IN_I8_I4) ? 4 : 8;
  endfunction

  function automatic int unsigned clog2_int(input longint value);
    int unsigned bits;
    bits = 0;
    while ((longint'(1) << bits) < value) bits++;
    return bits;
  endfunction

  // ==========================================================================
  // Region rows and lengths
  // ==========================================================================
  function automatic longint a_row_beats(input cmx_desc_t desc);
    if (desc.opcode == OP_CONV) return ceil_div(desc.w2.conv.ch, 32);
    return ceil_div(desc.w2.gemm.k, 32);
  endfunction

  function automatic longint a_rows(input cmx_desc_t desc);
    if (desc.opcode == OP_CONV) return longint'(desc.height) * desc.width;
    return desc.m;
  endfunction

  function automatic longint k_total(input cmx_desc_t desc);
    if (desc.opcode == OP_CONV) return longint'(desc.kh) * desc.kw * desc.w2.conv.ch;
    return desc.w2.gemm.k;
  endfunction

  function automatic longint b_row_beats(input cmx_desc_t desc);
    return ceil_div(longint'(desc.n) * b_bits(desc.in_fmt), 256);
  endfunction

  function automatic longint c_row_beats(input cmx_desc_t desc);
    return ceil_div(longint'(desc.n) * out_bytes(desc.out_fmt), 32);
  endfunction

  function automatic longint p_beats(input cmx_desc_t desc);
    return ceil_div(desc.n, 4);
  endfunction

  function automatic longint region_end(input longint base, input longint rows,
                                        input longint stride, input longint row_beats);
    return base + (rows - 1) * stride + row_beats;
  endfunction

  function automatic longint a_end(input cmx_desc_t desc);
    return region_end(desc.a_base, a_rows(desc), desc.a_stride, a_row_beats(desc));
  endfunction

  function automatic longint b_end(input cmx_desc_t desc);
    return region_end(desc.b_base, k_total(desc), desc.b_stride, b_row_beats(desc));
  endfunction

  function automatic longint c_end(input cmx_desc_t desc);
    return region_end(desc.c_base, desc.m, desc.c_stride, c_row_beats(desc));
  endfunction

  function automatic longint p_end(input cmx_desc_t desc);
    return longint'(desc.p_base) + p_beats(desc);
  endfunction

  // ==========================================================================
  // Element values
  // ==========================================================================
  function automatic logic [7:0] random_e4m3(input int unsigned nan_per_mille,
                                             input int unsigned sub_per_mille);
    logic [7:0] value;
    int unsigned draw;
    draw = $urandom_range(999, 0);
    if (draw < nan_per_mille) return {1'($urandom), 7'h7F};
    if (draw < nan_per_mille + sub_per_mille) return {1'($urandom), 4'h0, 3'($urandom_range(7, 1))};
    do value = 8'($urandom); while (value[6:0] == 7'h7F);
    return value;
  endfunction

  `include "tb_env.svh"

endpackage
