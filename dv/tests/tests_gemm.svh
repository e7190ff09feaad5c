// ============================================================================
// tests_gemm.svh : GEMM and CONV data path tests
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================
function automatic void set_params_const(input cmx_desc_t desc, input int bias,
                                         input shortint scale, input logic [5:0] shift);
  param_t params[];
  params = new[desc.n];
  foreach (params[i]) begin
    params[i].bias  = bias;
    params[i].scale = scale;
    params[i].shift = shift;
  end
  poke_params(desc.p_base, params);
endfunction

// Sets one byte of a scratchpad beat
function automatic void poke_byte(input longint beat, input int offset, input logic [7:0] value);
  bit [255:0] data;
  cmx_spad_peek(int'(beat), data);
  data[8*offset+:8] = value;
  cmx_spad_poke(int'(beat), data);
endfunction

// Sets count bytes of row r of a strided byte matrix to one value
function automatic void set_row(input longint base, input longint stride, input longint row,
                                input longint count, input logic [7:0] value);
  for (longint c = 0; c < count; c++) poke_byte(base + row * stride + c / 32, int'(c % 32), value);
endfunction

// Sets element (r, column) in every row of a strided byte matrix
function automatic void set_column(input longint base, input longint stride, input longint rows,
                                   input longint column, input logic [7:0] value);
  for (longint r = 0; r < rows; r++) begin
    poke_byte(base + r * stride + column / 32, int'(column % 32), value);
  end
endfunction

function automatic cmx_desc_t random_gemm(input int unsigned max_tiles = 3,
                                          input int unsigned max_k = 200, input bit any_format = 1);
  int unsigned m;
  int unsigned n;
  int unsigned k;
  int unsigned in_fmt;
  int unsigned out_fmt;
  cmx_desc_t   desc;
  m = $urandom_range(max_tiles * Dim, 1);
  n = $urandom_range(max_tiles * Dim, 1);
  k = ($urandom_range(3, 0) == 0) ? $urandom_range(4, 1) : $urandom_range(max_k, 1);
  in_fmt = any_format ? $urandom_range(2, 0) : IN_I8_I8;
  out_fmt = any_format ? $urandom_range(3, 0) : OUT_I8;
  desc = make_gemm(
      m,
      n,
      k,
      in_fmt,
      out_fmt,
      (in_fmt == IN_E4_E4) ? $urandom_range(
          4, 0
      ) : 0,
      (in_fmt == IN_E4_E4) ? 20 : 0
  );
  if (any_format) random_clamps(desc);
  return desc;
endfunction

function automatic cmx_desc_t random_conv(input bit any_format = 1);
  int unsigned kh;
  int unsigned kw;
  kh = ($urandom_range(4, 0) == 0) ? $urandom_range(7, 4) : $urandom_range(3, 1);
  kw = ($urandom_range(4, 0) == 0) ? $urandom_range(7, 4) : $urandom_range(3, 1);
  return make_conv(
      $urandom_range(
          12, 2
      ),
      $urandom_range(
          12, 2
      ),
      $urandom_range(
          70, 1
      ),
      $urandom_range(
          2 * Dim + 3, 1
      ),
      kh,
      kw,
      $urandom_range(
          4, 1
      ),
      $urandom_range(
          2, 1
      ),
      $urandom_range(
          3, 0
      ),
      $urandom_range(
          3, 0
      ),
      any_format ? $urandom_range(
          2, 0
      ) : IN_I8_I8,
      any_format ? $urandom_range(
          3, 0) : OUT_I8
  );
endfunction

function automatic void random_traffic();
  vif.stall_a_pct  = $urandom_range(25, 0);
  vif.stall_b_pct  = $urandom_range(25, 0);
  vif.wr_stall_pct = $urandom_range(30, 0);
endfunction

// ============================================================================
// Directed GEMMs
// ============================================================================
task automatic test_gemm_single();
  cmx_desc_t              desc;
  logic            [31:0] value;
  longint unsigned        seen;

  declare_checked(5, 0);
  engine_start(16'h0000, 4'b0001);
  submit(make_gemm(Dim, Dim, 64));
  wait_retired();
  submit(make_gemm(Dim, Dim, 32));
  submit(make_gemm(Dim, Dim, 1));
  wait_retired();
  reg_expect(RegIntStatus, 32'h0);

  // CMD_DONE from irq_en, CMD_ERROR from any code but OK
  desc = make_gemm(Dim, Dim, 64);
  desc.irq_en = 1'b1;
  submit(desc);
  wait_irq(seen, 20000);
  wait_retired();
  reg_expect(RegIntStatus, 32'h1);
  reg_write(RegIntStatus, 32'h1);
  desc        = base_gemm();
  desc.irq_en = 1'b1;
  desc.m      = 13'd0;
  submit(desc, ST_BAD_DIM);
  wait_retired();
  reg_expect(RegIntStatus, 32'h3);
  reg_write(RegIntStatus, 32'h3);
  wait_cycles(2);
  if (vif.irq !== 1'b0) fail("irq still set after CMD_DONE was cleared");

  // BUSY while a command runs
  submit(make_gemm(2 * Dim, 2 * Dim, 512));
  wait_cycles(100);
  reg_expect(RegStatus, 32'h1, 32'h7);
  wait_retired();
  reg_expect(RegStatus, 32'h4, 32'h7);
  reg_read(RegCntBusyCycles, value);
  if (value < 512 || value > vif.cycle) fail($sformatf("CNT_BUSY_CYCLES is %0d", value));
endtask

// Every tile takes exactly K wavefronts
task automatic test_gemm_multi();
  logic [31:0] value;
  declare_checked(3, 0);
  engine_start(16'h0000);
  submit(make_gemm(2 * Dim, 2 * Dim, 96));
  submit(make_gemm(3 * Dim, 2 * Dim, 100));
  submit(make_gemm(Dim, 4 * Dim, 256));
  wait_retired();
  reg_read(RegCntWavefronts, value);
  if (value != 4 * 96 + 6 * 100 + 4 * 256)
    fail($sformatf("CNT_WAVEFRONTS is %0d, expected %0d", value, 4 * 96 + 6 * 100 + 4 * 256));
endtask

task automatic test_gemm_edge();
  declare_checked(3, 4);
  engine_start(16'h0000);
  submit(make_gemm(Dim + 1, Dim + 3, 40, IN_I8_I8, OUT_I8));
  submit(make_gemm(1, 2 * Dim + 1, 33, IN_I8_I8, OUT_E4M3));
  submit(make_gemm(2 * Dim - 1, 1, 65, IN_I8_I8, OUT_BF16));
  submit(make_gemm(Dim - 1, Dim + 5, 7, IN_I8_I8, OUT_FP32));
  submit(make_gemm(3, 3 * Dim - 1, 100, IN_I8_I4, OUT_I8));
  submit(make_gemm(Dim + 3, Dim + 2, 31, IN_E4_E4, OUT_FP32));
  submit(make_gemm(2 * Dim + 5, 2 * Dim + 7, 129, IN_I8_I8, OUT_I8));
  wait_retired();
endtask

// K = 1 with M = 33 and the largest bias saturates every valid element
task automatic test_gemm_k1_m33();
  cmx_desc_t desc;
  declare_checked(2, 2);
  engine_start(16'h0000);

  desc = make_gemm(33, Dim + 5, 1);
  set_params_const(desc, 32'h7FFF_FFFF, 16'sd1, 6'd0);
  submit(desc);

  desc = make_gemm(33, Dim + 5, 1);
  set_params_const(desc, 32'h8000_0000, 16'sd1, 6'd0);
  submit(desc);

  desc = make_gemm(33, 2 * Dim + 1, 1, IN_I8_I8, OUT_FP32);
  set_params_const(desc, 32'h7FFF_FFFF, 16'sd1, 6'd0);
  submit(desc);

  desc = make_gemm(33, Dim + 1, 1, IN_I8_I8, OUT_E4M3);
  set_params_const(desc, 32'h7FFF_FFFF, -16'sd32768, 6'd63);
  submit(desc);
  wait_retired();
endtask

// -128 x -128 over K = 65,536 plus the largest bias
task automatic test_gemm_maxacc();
  cmx_desc_t desc;
  elem_t     minus;
  declare_checked(1, 2);
  engine_start(16'h0000);
  minus.kind   = ELEM_CONST;
  minus.value  = 8'h80;
  minus.nan_pm = 0;
  minus.sub_pm = 0;

  for (int variant = 0; variant < 3; variant++) begin
    desc           = '0;
    desc.opcode    = OP_GEMM;
    desc.in_fmt    = IN_I8_I8;
    desc.out_fmt   = (variant == 0) ? OUT_I8 : (variant == 1) ? OUT_FP32 : OUT_E4M3;
    desc.m         = (variant == 0) ? 13'd5 : 13'd2;
    desc.n         = (variant == 0) ? 13'(Dim - 2) : 13'd3;
    desc.w2.gemm.k = 17'd65536;
    desc.a_stride  = (variant == 0) ? 12'd2048 : 12'd0;
    desc.b_stride  = 12'd0;
    desc.c_stride  = 12'(c_row_beats(desc));
    desc.a_base    = 16'(alloc(a_end(desc)));
    desc.b_base    = 16'(alloc(b_end(desc)));
    desc.c_base    = 16'(alloc(c_end(desc)));
    desc.p_base    = 16'(alloc(p_beats(desc)));
    fill_matrix(desc.a_base, desc.m, desc.a_stride, 65536, minus);
    fill_matrix(desc.b_base, 1, 0, desc.n, minus);
    poke_random(desc.c_base, c_end(desc) - desc.c_base);
    set_params_const(desc, 32'h7FFF_FFFF, 16'sd1, 6'd0);
    submit(desc);
    wait_retired();
  end
endtask

task automatic test_gemm_b2b();
  declare_checked(20, 0);
  engine_start(16'h0000);
  for (int i = 0; i < 12; i++) stage(random_gemm(2, 96, 0));
  begin
    longint unsigned taken;
    doorbell(taken);
  end
  for (int i = 0; i < 8; i++) begin
    wait_cycles($urandom_range(200, 0));
    submit(random_gemm(2, 96, 0));
  end
  wait_retired();
endtask

task automatic test_gemm_stall();
  engine_start(16'h0000);
  vif.stall_a_pct  = 30;
  vif.stall_b_pct  = 30;
  vif.wr_stall_pct = 40;
  for (int i = 0; i < 10; i++) submit(random_gemm(3, 160, i % 2));
  wait_retired();
  declare_checked(staged_int, staged_fp8);
endtask

task automatic test_gemm_rand();
  engine_start(16'h0000);
  axil_gap_max = 6;
  for (int i = 0; i < 24; i++) begin
    if (i % 6 == 0) random_traffic();
    if ($urandom_range(3, 0) == 0) wait_retired();
    submit(random_gemm(3, 200, 1));
  end
  wait_retired();
  declare_checked(staged_int, staged_fp8);
endtask

// Every input and output format pair
task automatic test_gemm_formats();
  declare_checked(2, 10);
  engine_start(16'h0000);
  for (int in_fmt = 0; in_fmt < 3; in_fmt++) begin
    for (int out_fmt = 0; out_fmt < 4; out_fmt++) begin
      cmx_desc_t desc;
      desc = make_gemm(
          $urandom_range(
              2 * Dim + 3, 1
          ),
          $urandom_range(
              2 * Dim + 3, 1
          ),
          $urandom_range(
              150, 1
          ),
          in_fmt,
          out_fmt,
          (in_fmt == IN_E4_E4) ? 2 : 0,
          (in_fmt == IN_E4_E4) ? 30 : 0
      );
      random_clamps(desc);
      submit(desc);
    end
  end
  wait_retired();
endtask

// Narrow M and K with a wide N and distinct parameters per column
task automatic test_param_wide();
  declare_checked(1, 2);
  engine_start(16'h0000);
  submit(make_gemm(Dim, 1024, 64, IN_I8_I8, OUT_FP32));
  submit(make_gemm(Dim, 1024, 64, IN_I8_I8, OUT_I8));
  submit(make_gemm(3, 1000, 5, IN_E4_E4, OUT_BF16));
  wait_retired();
endtask

task automatic test_conv_rand();
  engine_start(16'h0000);
  random_traffic();
  for (int i = 0; i < 12; i++) submit(random_conv(i >= 4));
  submit(make_conv(7, 7, 3, Dim + 1, 7, 7, 1, 1, 3, 3));
  submit(make_conv(9, 11, 40, 5, 3, 3, 2, 2, 2, 1, IN_I8_I4, OUT_I8));
  submit(make_conv(6, 6, 33, 2 * Dim, 2, 2, 4, 1, 0, 0, IN_E4_E4, OUT_FP32));
  wait_retired();
  declare_checked(staged_int, staged_fp8);
endtask

// ============================================================================
// In-place GEMM
// ============================================================================
function automatic cmx_desc_t make_in_place(input int unsigned m, input int unsigned n,
                                            input int unsigned k, input int unsigned out_fmt);
  cmx_desc_t   desc;
  int unsigned k_min;

  // the A row must hold a C row, or the C stride is below its row length
  k_min = 32 * int'(ceil_div(longint'(n) * out_bytes(out_fmt), 32));
  desc = make_gemm(m, n, (k < k_min) ? k_min : k, IN_I8_I8, out_fmt);
  desc.in_place = 1'b1;
  desc.c_base = desc.a_base;
  desc.c_stride = desc.a_stride;
  return desc;
endfunction

task automatic test_inplace();
  cmx_desc_t desc;
  declare_checked(3, 2);
  engine_start(16'h0000);
  vif.stall_a_pct  = 20;
  vif.stall_b_pct  = 20;
  vif.wr_stall_pct = 20;

  submit(make_in_place(5 * Dim, Dim, 64, OUT_I8));
  submit(make_in_place(4 * Dim + 3, Dim - 3, 64, OUT_FP32));
  submit(make_in_place(3 * Dim, Dim, 32, OUT_I8));
  submit(make_in_place(2 * Dim + 1, Dim, 100, OUT_BF16));
  wait_retired();

  // the in_place bit without an overlap changes nothing
  desc = make_gemm(2 * Dim, Dim, 64);
  desc.in_place = 1'b1;
  submit(desc);

  // overlaps that the rule does not permit
  desc = make_in_place(64, 64, 64, OUT_I8);
  submit(desc, ST_BAD_OVERLAP);
  desc = make_in_place(2 * Dim, Dim + 1, 64, OUT_I8);
  submit(desc, ST_BAD_OVERLAP);
  desc = make_in_place(2 * Dim, Dim, 64, OUT_I8);
  desc.c_stride = desc.c_stride + 1;
  submit(desc, ST_BAD_OVERLAP);
  desc = make_in_place(2 * Dim, Dim, 64, OUT_I8);
  desc.c_base = desc.c_base + 1;
  submit(desc, ST_BAD_OVERLAP);
  desc = make_in_place(2 * Dim, Dim, 64, OUT_I8);
  desc.in_place = 1'b0;
  submit(desc, ST_BAD_OVERLAP);
  wait_retired();
endtask

// ============================================================================
// Regions at the end of the scratchpad
// ============================================================================
task automatic run_at_end(input cmx_desc_t desc, input int intent);
  submit(desc, intent);
  wait_retired();
endtask

task automatic test_region_edges();
  cmx_desc_t desc;
  longint    span;
  declare_checked(5, 0);
  engine_start(16'h0000);
  alloc_range(16'h0040, 16'hC000);

  // A
  desc = make_gemm(3, Dim, 64);
  desc.a_stride = 12'd2;
  span = a_end(desc) - desc.a_base;
  desc.a_base = 16'(SpadBeats - span);
  fill_matrix(desc.a_base, 3, 2, 64, elem_for(IN_I8_I8));
  run_at_end(desc, -1);
  desc.a_base = desc.a_base + 1;
  run_at_end(desc, ST_BAD_REGION);

  // A of a CONV
  desc = make_conv(3, 3, 40, Dim, 3, 3, 1, 1, 1, 1);
  desc.a_stride = 12'd2;
  span = a_end(desc) - desc.a_base;
  desc.a_base = 16'(SpadBeats - span);
  fill_matrix(desc.a_base, 9, 2, 40, elem_for(IN_I8_I8));
  run_at_end(desc, -1);
  desc.a_base = desc.a_base + 1;
  run_at_end(desc, ST_BAD_REGION);

  // B
  desc = make_gemm(Dim, Dim, 5);
  desc.b_stride = 12'd1;
  span = b_end(desc) - desc.b_base;
  desc.b_base = 16'(SpadBeats - span);
  fill_matrix(desc.b_base, 5, 1, Dim, elem_for(IN_I8_I8));
  run_at_end(desc, -1);
  desc.b_base = desc.b_base + 1;
  run_at_end(desc, ST_BAD_REGION);

  // C
  desc = make_gemm(4, Dim, 20);
  desc.c_stride = 12'(c_row_beats(desc));
  span = c_end(desc) - desc.c_base;
  desc.c_base = 16'(SpadBeats - span);
  poke_random(desc.c_base, span);
  run_at_end(desc, -1);
  desc.c_base = desc.c_base + 1;
  run_at_end(desc, ST_BAD_REGION);

  // P
  desc = make_gemm(Dim, Dim + 1, 20);
  span = p_beats(desc);
  desc.p_base = 16'(SpadBeats - span);
  fill_params(desc);
  run_at_end(desc, -1);
  desc.p_base = desc.p_base + 1;
  run_at_end(desc, ST_BAD_REGION);
endtask

// A rows longer than 1,024 beats, where a short region sum would wrap
task automatic test_region_long_k();
  cmx_desc_t desc;
  declare_checked(2, 0);
  engine_start(16'h0000);
  alloc_range(16'h0040, 16'h8000);

  // K = 65,536 with one row of B reused, ending exactly at the scratchpad end
  desc = make_gemm(1, Dim, 32);
  desc.w2.gemm.k = 17'd65536;
  desc.b_stride  = 12'd0;
  desc.a_base    = 16'(SpadBeats - 2048);
  fill_matrix(desc.a_base, 1, 1, 65536, elem_for(IN_I8_I8));
  run_at_end(desc, -1);

  // one beat past the end, and the region that would wrap to beat 0
  desc.a_base = desc.a_base + 1;
  run_at_end(desc, ST_BAD_REGION);
  desc.a_base = 16'd65280;
  run_at_end(desc, ST_BAD_REGION);

  // K = 40,000: 1,250 beats, one beat past the end
  desc.w2.gemm.k = 17'd40000;
  desc.a_base    = 16'(SpadBeats - 1250 + 1);
  run_at_end(desc, ST_BAD_REGION);
  desc.a_base = 16'(SpadBeats - 1250);
  run_at_end(desc, -1);
endtask
