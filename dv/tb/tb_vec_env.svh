// ============================================================================
// tb_vec_env.svh : vector unit test environment
// ============================================================================
class tb_vec_env extends tb_ring_env;

  // Prints each staged command, injected fault and retirement with +verbose
  bit              verbose;
  longint unsigned abort_worst;

  // ==========================================================================
  // Checker declaration
  // ==========================================================================
  // check_vec.py checks every command that retires OK. A test declares how
  // many of its commands must do so, and the checker fails on fewer.
  bit              checked_declared;
  int unsigned     declared;

  function automatic void declare_checked(input int unsigned commands);
    if (checked_declared) fail("checked commands declared twice");
    checked_declared = 1;
    declared         = commands;
  endfunction

  // ==========================================================================
  // Element values
  // ==========================================================================
  // Normal values have an unbiased exponent in [lo_exp, hi_exp]. The special
  // classes are drawn first, in parts per thousand.
  typedef struct {
    int          lo_exp;
    int          hi_exp;
    int unsigned nan_pm;
    int unsigned inf_pm;
    int unsigned sub_pm;
    int unsigned zero_pm;
  } vgen_t;

  function automatic vgen_t gen_range(input int lo_exp, input int hi_exp);
    vgen_t gen;
    gen.lo_exp  = lo_exp;
    gen.hi_exp  = hi_exp;
    gen.nan_pm  = 0;
    gen.inf_pm  = 0;
    gen.sub_pm  = 0;
    gen.zero_pm = 0;
    return gen;
  endfunction

  function automatic logic [31:0] normal_bits(input int unsigned fmt, input bit sign,
                                              input int exponent);
    logic [2:0] mantissa;
    case (fmt)
      VFMT_FP32: return {sign, 8'(exponent + 127), 23'($urandom)};
      VFMT_BF16: return {16'h0, sign, 8'(exponent + 127), 7'($urandom)};
      default: begin
        if (exponent < -6) exponent = -6;
        if (exponent > 8) exponent = 8;
        mantissa = 3'($urandom);
        if (exponent == 8 && mantissa == 3'h7) mantissa = 3'h6;
        return {24'h0, sign, 4'(exponent + 7), mantissa};
      end
    endcase
  endfunction

  function automatic logic [31:0] nan_bits(input int unsigned fmt, input bit sign);
    case (fmt)
      VFMT_FP32: return {sign, 8'hFF, 23'($urandom) | 23'h1};
      VFMT_BF16: return {16'h0, sign, 8'hFF, 7'($urandom) | 7'h1};
      default:   return {24'h0, sign, 7'h7F};
    endcase
  endfunction

  // E4M3 has no infinity, so its largest finite value stands in
  function automatic logic [31:0] inf_bits(input int unsigned fmt, input bit sign);
    case (fmt)
      VFMT_FP32: return {sign, 8'hFF, 23'h0};
      VFMT_BF16: return {16'h0, sign, 8'hFF, 7'h0};
      default:   return {24'h0, sign, 7'h7E};
    endcase
  endfunction

  function automatic logic [31:0] subnormal_bits(input int unsigned fmt, input bit sign);
    case (fmt)
      VFMT_FP32: return {sign, 8'h00, 23'($urandom) | 23'h1};
      VFMT_BF16: return {16'h0, sign, 8'h00, 7'($urandom) | 7'h1};
      default:   return {24'h0, sign, 4'h0, 3'($urandom) | 3'h1};
    endcase
  endfunction

  function automatic logic [31:0] zero_bits(input int unsigned fmt, input bit sign);
    return 32'(sign) << (8 * fmt_bytes(fmt) - 1);
  endfunction

  function automatic logic [31:0] draw_elem(input int unsigned fmt, input vgen_t gen);
    int unsigned draw;
    bit          sign;
    draw = $urandom_range(999, 0);
    sign = 1'($urandom);
    if (draw < gen.nan_pm) return nan_bits(fmt, sign);
    draw -= gen.nan_pm;
    if (draw < gen.inf_pm) return inf_bits(fmt, sign);
    draw -= gen.inf_pm;
    if (draw < gen.sub_pm) return subnormal_bits(fmt, sign);
    draw -= gen.sub_pm;
    if (draw < gen.zero_pm) return zero_bits(fmt, sign);
    return normal_bits(fmt, sign, int'($urandom_range(gen.hi_exp - gen.lo_exp, 0)) + gen.lo_exp);
  endfunction

  // ==========================================================================
  // Scratchpad fill
  // ==========================================================================
  function automatic void place_elem(ref beat_t image[], input longint offset,
                                     input int unsigned fmt, input longint index,
                                     input logic [31:0] value);
    int unsigned bytes;
    longint      byte_index;
    bytes      = fmt_bytes(fmt);
    byte_index = index * bytes;
    case (bytes)
      4: image[offset+byte_index/32][8*(byte_index%32)+:32] = value;
      2: image[offset+byte_index/32][8*(byte_index%32)+:16] = value[15:0];
      default: image[offset+byte_index/32][8*(byte_index%32)+:8] = value[7:0];
    endcase
  endfunction

  // Fills every row of X. Bytes outside the elements keep random values, so
  // that a read or a mask past the row end shows up.
  function automatic void fill_x(input cmx_vec_desc_t desc, input vgen_t gen);
    beat_t image[];
    longint span;
    longint row_beats;
    row_beats = x_row_beats(desc);
    span      = (longint'(desc.rows) - 1) * desc.x_stride + row_beats;
    image     = new[span];
    for (longint b = 0; b < span; b++) image[b] = random_beat();
    for (longint r = 0; r < desc.rows; r++)
    for (longint j = 0; j < desc.len; j++)
    place_elem(image, r * desc.x_stride, desc.in_fmt, j, draw_elem(desc.in_fmt, gen));
    for (longint b = 0; b < span; b++) cmx_spad_poke(int'(desc.x_base + b), image[b]);
  endfunction

  function automatic void fill_params(input cmx_vec_desc_t desc, input vgen_t gamma,
                                      input vgen_t beta);
    beat_t  image [];
    longint beats;
    beats = param_beats(desc);
    image = new[beats * param_rows(desc)];
    foreach (image[b]) image[b] = random_beat();
    for (longint j = 0; j < desc.len; j++) begin
      place_elem(image, 0, VFMT_BF16, j, draw_elem(VFMT_BF16, gamma));
      if (param_rows(desc) == 2) place_elem(image, beats, VFMT_BF16, j, draw_elem(VFMT_BF16, beta));
    end
    foreach (image[b]) cmx_spad_poke(int'(desc.p_base + b), image[b]);
  endfunction

  // Sets one element of the scratchpad in both images
  function automatic void set_elem(input longint base, input int unsigned fmt, input longint index,
                                   input logic [31:0] value);
    beat_t  image[];
    longint beat;
    image = new[1];
    beat  = base + index * fmt_bytes(fmt) / 32;
    cmx_spad_peek(int'(beat), image[0]);
    place_elem(image, 0, fmt, index % (32 / fmt_bytes(fmt)), value);
    cmx_spad_poke(int'(beat), image[0]);
  endfunction

  function automatic void set_x(input cmx_vec_desc_t desc, input longint row, input longint index,
                                input logic [31:0] value);
    set_elem(longint'(desc.x_base) + row * desc.x_stride, desc.in_fmt, index, value);
  endfunction

  function automatic void set_x_row(input cmx_vec_desc_t desc, input longint row,
                                    input logic [31:0] value);
    beat_t  image [];
    longint beats;
    longint base;
    beats = x_row_beats(desc);
    base  = longint'(desc.x_base) + row * desc.x_stride;
    image = new[beats];
    foreach (image[b]) cmx_spad_peek(int'(base + b), image[b]);
    for (longint j = 0; j < desc.len; j++) place_elem(image, 0, desc.in_fmt, j, value);
    foreach (image[b]) cmx_spad_poke(int'(base + b), image[b]);
  endfunction

  function automatic void set_params_const(input cmx_vec_desc_t desc, input logic [15:0] gamma,
                                           input logic [15:0] beta);
    for (longint j = 0; j < desc.len; j++) begin
      set_elem(desc.p_base, VFMT_BF16, j, 32'(gamma));
      if (param_rows(desc) == 2) set_elem(desc.p_base + param_beats(desc), VFMT_BF16, j, 32'(beta));
    end
  endfunction

  // ==========================================================================
  // Command builders
  // ==========================================================================
  function automatic int unsigned pad_stride(input longint row_beats);
    longint stride;
    stride = row_beats + (($urandom_range(3, 0) == 0) ? $urandom_range(2, 1) : 0);
    return (stride > 65535) ? int'(row_beats) : int'(stride);
  endfunction

  function automatic logic [31:0] random_scale();
    case ($urandom_range(
        5, 0
    ))
      0: return Fp32One;
      1: return {1'b1, Fp32Log2e[30:0]};
      2: return {1'b0, 8'(127 + $urandom_range(2, 0) - 4), 23'($urandom)};
      default: return Fp32Log2e;
    endcase
  endfunction

  function automatic logic [31:0] random_eps();
    case ($urandom_range(
        4, 0
    ))
      0: return 32'h0;
      1: return {1'b0, 8'(127 - $urandom_range(20, 1)), 23'($urandom)};
      default: return Fp32Eps;
    endcase
  endfunction

  function automatic vgen_t default_gen(input int unsigned opcode);
    return (opcode == VOP_SOFTMAX) ? gen_range(-3, 3) : gen_range(-4, 4);
  endfunction

  // The descriptor before allocation, with every region based at zero
  function automatic cmx_vec_desc_t vec_shape(input int unsigned opcode, input int unsigned in_fmt,
                                              input int unsigned out_fmt, input int unsigned rows,
                                              input int unsigned len);
    cmx_vec_desc_t desc;
    desc            = '0;
    desc.opcode     = 4'(opcode);
    desc.in_fmt     = 2'(in_fmt);
    desc.out_fmt    = 2'(out_fmt);
    desc.nan_policy = 1'($urandom);
    desc.rows       = 17'(rows);
    desc.len        = 17'(len);
    desc.x_stride   = 16'(pad_stride(x_row_beats(desc)));
    desc.y_stride   = 16'(pad_stride(y_row_beats(desc)));
    if (opcode == VOP_SOFTMAX) desc.scale = Fp32Log2e;
    else desc.eps = Fp32Eps;
    return desc;
  endfunction

  // Allocates the regions of a shaped descriptor and fills them
  function automatic cmx_vec_desc_t vec_place(input cmx_vec_desc_t desc, input vgen_t gen,
                                              input bit in_place = 0);
    desc.x_base = 16'(alloc(x_end(desc)));
    if (in_place) begin
      desc.in_place = 1'b1;
      desc.y_stride = desc.x_stride;
      desc.y_base   = desc.x_base;
    end else begin
      desc.y_base = 16'(alloc(y_end(desc)));
    end
    if (param_rows(desc) != 0) desc.p_base = 16'(alloc(p_end(desc)));
    if (!in_place) poke_random(desc.y_base, y_end(desc) - desc.y_base);
    fill_x(desc, gen);
    if (param_rows(desc) != 0) fill_params(desc, gen_range(-2, 1), gen_range(-3, 0));
    return desc;
  endfunction

  function automatic cmx_vec_desc_t make_vec(input int unsigned opcode, input int unsigned in_fmt,
                                             input int unsigned out_fmt, input int unsigned rows,
                                             input int unsigned len);
    return vec_place(vec_shape(opcode, in_fmt, out_fmt, rows, len), default_gen(opcode));
  endfunction

  // A random command of at most max_elems elements, in any format
  function automatic cmx_vec_desc_t random_vec(input int unsigned max_rows = 24,
                                               input int unsigned max_len = 300,
                                               input bit allow_in_place = 1);
    cmx_vec_desc_t desc;
    vgen_t         gen;
    int unsigned   opcode;
    int unsigned   in_fmt;
    int unsigned   out_fmt;
    int unsigned   len;
    int            offset;
    bit            in_place;
    opcode  = $urandom_range(3, 1);
    in_fmt  = $urandom_range(2, 0);
    out_fmt = $urandom_range(2, 0);
    len     = ($urandom_range(3, 0) == 0) ? $urandom_range(17, 1) : $urandom_range(max_len, 1);
    desc    = vec_shape(opcode, in_fmt, out_fmt, $urandom_range(max_rows, 1), len);
    gen     = default_gen(opcode);
    if ($urandom_range(2, 0) == 0) begin
      gen.nan_pm  = $urandom_range(3, 0);
      gen.inf_pm  = $urandom_range(2, 0);
      gen.sub_pm  = $urandom_range(20, 0);
      gen.zero_pm = $urandom_range(20, 0);
    end
    if (opcode == VOP_SOFTMAX) begin
      desc.scale = random_scale();
      if ($urandom_range(2, 0) == 0) begin
        offset           = int'($urandom_range(int'(desc.len) + int'(desc.rows) + 4, 0));
        desc.causal      = 1'b1;
        desc.mask_offset = 18'(offset - int'(desc.rows) - 2);
      end
    end else begin
      desc.eps = random_eps();
    end
    in_place = allow_in_place && fmt_bytes(out_fmt) <= fmt_bytes(in_fmt) &&
        $urandom_range(4, 0) == 0;
    return vec_place(desc, gen, in_place);
  endfunction

  // ==========================================================================
  // Fault injection
  // ==========================================================================
  function automatic longint x_beat(input cmx_vec_desc_t desc, input longint row,
                                    input longint beat);
    return longint'(desc.x_base) + row * desc.x_stride + beat;
  endfunction

  function automatic longint last_x_beat(input cmx_vec_desc_t desc);
    return x_beat(
        desc,
        longint'(desc.rows) - 1,
        ceil_div(
            kept_len(desc, longint'(desc.rows) - 1) * fmt_bytes(desc.in_fmt), 32) - 1
    );
  endfunction

  function automatic void set_bad(input longint beat, input int ports);
    if (verbose) $display("BAD beat 0x%04x ports %0d", beat, ports);
    cmx_spad_set_bad_port(int'(beat), ports);
  endfunction

  // ==========================================================================
  // Reporting
  // ==========================================================================
  function automatic string describe(input cmx_vec_desc_t desc);
    int offset;
    offset = int'($signed(desc.mask_offset));
    return $sformatf(
        "%s %s to %s R %0d L %0d policy %0d in_place %0d causal %0d m %0d X 0x%04x/%0d Y 0x%04x/%0d P 0x%04x scale %08x eps %08x",
        op_name(
            desc.opcode
        ),
        fmt_name(
            desc.in_fmt
        ),
        fmt_name(
            desc.out_fmt
        ),
        desc.rows,
        desc.len,
        desc.nan_policy,
        desc.in_place,
        desc.causal,
        offset,
        desc.x_base,
        desc.x_stride,
        desc.y_base,
        desc.y_stride,
        desc.p_base,
        desc.scale,
        desc.eps
    );
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================
  `include "tests_vec_basic.svh"
  `include "tests_vec_corners.svh"
  `include "tests_vec_faults.svh"
  `include "tests_vec_rate.svh"
  `include "tests_vec_ring.svh"
  `include "tests_vec_abort_reads.svh"
  `include "tests_vec_cover.svh"
  `include "tests_vec_gls.svh"

  virtual task run_test(input string name);
    case (name)
      "vec_regs": test_vec_regs();
      "vec_ops": test_vec_ops();
      "vec_formats": test_vec_formats();
      "vec_rand": test_vec_rand(0);
      "vec_rand_stall": test_vec_rand(1);
      "vec_len_one": test_vec_len_one();
      "vec_len_max": test_vec_len_max();
      "vec_inplace": test_vec_inplace();
      "vec_backpressure": test_vec_backpressure();
      "vec_irq": test_vec_irq();
      "vec_counters": test_vec_counters();
      "vec_e4m3_fast": test_vec_e4m3_fast();
      "vec_specials": test_vec_specials();
      "vec_nan_edges": test_vec_nan_edges();
      "vec_masks": test_vec_masks();
      "vec_read_errors": test_vec_read_errors();
      "vec_causal_errors": test_vec_causal_errors();
      "vec_error_then_read": test_vec_error_then_read();
      "vec_error_then_abort": test_vec_error_then_abort();
      "vec_abort_points": test_vec_abort_points();
      "vec_abort_queued_reads": test_abort_queued_reads();
      "vec_abort_window": test_abort_window();
      "vec_abort_traffic": test_vec_abort_traffic();
      "vec_reset": test_vec_reset();
      "vec_strays": test_vec_strays();
      "vec_validation": test_vec_validation();
      "vec_desc_budget": test_vec_desc_budget();
      "vec_sum_limit": test_vec_sum_limit();
      "vec_short_rows": test_vec_short_rows(0);
      "vec_short_rows_stall": test_vec_short_rows(1);
      "vec_abort_last_write": test_vec_abort_last_write();
      "vec_abort_unwritten": test_vec_abort_unwritten();
      "vec_empty_row_timing": test_vec_empty_row_timing();
      "vec_cover_classes": test_vec_cover_classes();
      "vec_cover_errors": test_vec_cover_errors();
      "vec_cover_aborts": test_vec_cover_aborts();
      "vec_cover_full": test_vec_cover_full();
      "gls_vec": test_gls_vec();
      "vec_rate_long": test_vec_rate(VOP_SOFTMAX, 64, 4096, 0);
      "vec_rate_long_stall": test_vec_rate(VOP_SOFTMAX, 64, 4096, 20);
      "vec_rate_mid": test_vec_rate(VOP_SOFTMAX, 1024, 256, 0);
      "vec_rate_mid_stall": test_vec_rate(VOP_SOFTMAX, 1024, 256, 20);
      "vec_rate_norm": test_vec_rate(VOP_LAYERNORM, 256, 4096, 0);
      "vec_rate_norm_stall": test_vec_rate(VOP_LAYERNORM, 256, 4096, 20);
      "vec_rate_short": test_vec_rate(VOP_SOFTMAX, 4096, 16, 0);
      "vec_rate_short_stall": test_vec_rate(VOP_SOFTMAX, 4096, 16, 20);
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask

  // ==========================================================================
  // Reference model hooks
  // ==========================================================================
  virtual function int model_exec(input int base, input int slot, output bit [127:0] entry);
    return cmx_vec_model_exec(base, slot, entry);
  endfunction

  virtual function int model_check_write(input int slot, input int beat, input bit [31:0] strb);
    return cmx_vec_model_check_write(slot, beat, strb);
  endfunction

  virtual function int model_check_complete(input int slot);
    return cmx_vec_model_check_complete(slot);
  endfunction

  virtual function int model_compare(input int lo_beat, input int hi_beat);
    return cmx_vec_model_compare(lo_beat, hi_beat);
  endfunction

  virtual function void model_take_dut(input int lo_beat, input int hi_beat);
    cmx_vec_model_take_dut(lo_beat, hi_beat);
  endfunction

  virtual function void model_region(input int slot, output int lo_beat, output int hi_beat);
    cmx_vec_model_region(slot, lo_beat, hi_beat);
  endfunction

  virtual function void trace_retire(input int slot, input int code);
    if (verbose) $display("RETIRE cycle %0d slot %0d %s", vif.cycle, slot, code_name(code));
    cmx_vec_trace_retire(slot, code);
  endfunction

  virtual function void open_trace();
    cmx_vec_trace_open(trace_path);
  endfunction

  virtual function void close_trace();
    if (!checked_declared) fail("the test declared no checked command count");
    else cmx_vec_trace_declare(int'(declared));
    cmx_vec_trace_close();
  endfunction

  virtual function void note_staged(input beat_t desc, input int intent);
    if (verbose)
      $display(
          "STAGE cycle %0d slot %0d %s",
          vif.cycle,
          int'(7'(staged_tail - 1) & 7'h3F),
          describe(
              cmx_vec_desc_t'(desc)
          )
      );
  endfunction

  virtual function int spad_dim();
    return int'(VecLanes);
  endfunction

  virtual function string config_label();
    return $sformatf("lanes=%0d", VecLanes);
  endfunction

  // ==========================================================================
  // Construction
  // ==========================================================================
  function new(virtual tb_cmx_if vif);
    super.new(vif);
    checked_declared  = 0;
    declared          = 0;
    compare_at_retire = 1;
    abort_worst       = 0;
    if (test_name == "") test_name = "vec_ops";
    verbose = $test$plusargs("verbose");
  endfunction

endclass
