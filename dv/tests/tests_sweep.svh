// ============================================================================
// tests_sweep.svh : random tests with widened shapes, faults and controls
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================
typedef enum int {
  SHARE_NONE,
  SHARE_A,
  SHARE_B
} share_e;

// Recycles the scratchpad before a large command could run past its end
task automatic make_room();
  if (alloc_next > 32'h6000) conv_recycle();
endtask

// A GEMM whose A or B rows may all share one beat row, so that K up to
// 65,536 fits in the scratchpad. Shared rows use a stride of zero.
function automatic cmx_desc_t long_gemm(input int unsigned m, input int unsigned n,
                                        input int unsigned k, input int unsigned in_fmt,
                                        input int unsigned out_fmt, input share_e share);
  cmx_desc_t   desc;
  elem_t       elem;
  int unsigned row;
  int unsigned column;
  desc            = '0;
  desc.opcode     = OP_GEMM;
  desc.in_fmt     = 2'(in_fmt);
  desc.out_fmt    = 2'(out_fmt);
  desc.nan_policy = 1'($urandom);
  desc.m          = 13'(m);
  desc.n          = 13'(n);
  desc.w2.gemm.k  = 17'(k);
  desc.a_stride   = 12'(pad_stride(a_row_beats(desc)));
  desc.b_stride   = 12'(pad_stride(b_row_beats(desc)));
  desc.c_stride   = 12'(pad_stride(c_row_beats(desc)));
  if (share == SHARE_A) begin
    desc.a_stride = 12'd0;
    desc.b_stride = 12'(b_row_beats(desc));
  end
  if (share == SHARE_B) desc.b_stride = 12'd0;
  desc.a_base = 16'(alloc(a_end(desc)));
  desc.b_base = 16'(alloc(b_end(desc)));
  desc.c_base = 16'(alloc(c_end(desc)));
  desc.p_base = 16'(alloc(p_beats(desc)));

  elem = elem_for(in_fmt, 0, (in_fmt == IN_E4_E4) ? 20 : 0);
  fill_matrix(desc.a_base, m, desc.a_stride, k, elem);
  fill_matrix(desc.b_base, k, desc.b_stride, ceil_div(longint'(n) * b_bits(in_fmt), 8), elem);
  poke_random(desc.c_base, c_end(desc) - desc.c_base);
  fill_params(desc);
  random_clamps(desc);

  // One NaN somewhere in A, because a random density would make every long
  // row NaN under the propagate policy
  if (in_fmt == IN_E4_E4 && $urandom_range(1, 0) == 0) begin
    row    = $urandom_range(m - 1, 0);
    column = $urandom_range(k - 1, 0);
    poke_byte(longint'(desc.a_base) + longint'(row) * desc.a_stride + column / 32, column % 32,
              8'h7F);
  end
  return desc;
endfunction

function automatic int unsigned odd_range(input int unsigned high, input int unsigned low);
  int unsigned value;
  value = $urandom_range(high, low);
  if (value % 2 == 0) value = (value + 1 > high) ? value - 1 : value + 1;
  return value;
endfunction

// Smallest input size that leaves one output for a kernel reach and padding
function automatic int unsigned least_size(input int unsigned reach, input int unsigned pad);
  return (int'(reach) - 2 * int'(pad) < 1) ? 1 : reach - 2 * pad;
endfunction

// ============================================================================
// Long reductions and the largest M and N
// ============================================================================
task automatic test_sweep_long();
  cmx_desc_t   desc;
  int unsigned shape;
  int unsigned m;
  int unsigned n;
  int unsigned k;
  int unsigned in_fmt;
  int unsigned out_fmt;
  share_e      share;

  engine_start(16'h0000);
  axil_gap_max = 5;
  random_traffic();
  for (int i = 0; i < 5; i++) begin
    make_room();
    shape   = (i < 3) ? i : $urandom_range(3, 0);
    in_fmt  = $urandom_range(2, 0);
    out_fmt = $urandom_range(3, 0);
    share   = SHARE_NONE;
    case (shape)
      // K near 65,536 over at most two tiles
      0: begin
        k = ($urandom_range(3, 0) == 0) ? 65536 : 65536 - $urandom_range(700, 1);
        if ($urandom_range(1, 0) == 0) begin
          m = $urandom_range(2 * Dim, 1);
          n = $urandom_range(Dim, 1);
        end else begin
          m = $urandom_range(Dim, 1);
          n = $urandom_range(2 * Dim, 1);
        end
        share = SHARE_B;
      end
      // M of 4,096 or just below
      1: begin
        m = ($urandom_range(1, 0) == 0) ? 4096 : 4096 - $urandom_range(Dim - 1, 1);
        n = $urandom_range(Dim + 3, 1);
        k = $urandom_range(40, 1);
      end
      // N of 4,096 or just below
      2: begin
        m = $urandom_range(Dim + 3, 1);
        n = ($urandom_range(1, 0) == 0) ? 4096 : 4096 - $urandom_range(Dim - 1, 1);
        k = $urandom_range(24, 1);
      end
      // long B with every A row the same
      default: begin
        m = $urandom_range(2 * Dim + 5, 1);
        n = $urandom_range(32, 1);
        k = $urandom_range(30000, 1000);
        share = SHARE_A;
      end
    endcase
    desc = long_gemm(m, n, k, in_fmt, out_fmt, share);
    submit_numeric(desc);
  end
  check_numeric();
  declare_checked(staged_int, staged_fp8);
endtask

// ============================================================================
// Convolution kernels, strides and sizes at their limits
// ============================================================================
task automatic test_sweep_conv_wide();
  conv_shape_t shape;
  cmx_desc_t   desc;
  int unsigned kind;
  int unsigned kh;
  int unsigned kw;
  int unsigned stride;
  int unsigned dilation;
  int unsigned ch;
  int unsigned n;
  int unsigned pad_top;
  int unsigned pad_left;
  int unsigned taps;
  int unsigned pixels;
  longint      cost;

  engine_start(16'h0000);
  axil_gap_max = 5;
  random_traffic();
  for (int i = 0; i < 6; i++) begin
    make_room();
    kind = (i < 4) ? i : $urandom_range(4, 0);
    case (kind)
      // kernels of 5 to 7 with stride 3 or 4 and dilation
      0: begin
        kh = ($urandom_range(1, 0) == 0) ? 7 : $urandom_range(6, 5);
        kw = ($urandom_range(1, 0) == 0) ? 7 : $urandom_range(6, 5);
        stride = $urandom_range(4, 3);
        dilation = $urandom_range(4, 2);
        ch = $urandom_range(40, 1);
        n = $urandom_range(3 * Dim, 1);
        pad_top = $urandom_range(7, 0);
        pad_left = $urandom_range(7, 0);
        shape = conv_shape(1, 1, ch, n, kh, kw, stride, dilation, pad_top, pad_left);
        shape.height = least_size(dilation * (kh - 1) + 1, pad_top) + $urandom_range(12, 0);
        shape.width = least_size(dilation * (kw - 1) + 1, pad_left) + $urandom_range(12, 0);
      end
      // derived K at or just below 65,536 on a small image
      1: begin
        kh = $urandom_range(7, 1);
        kw = $urandom_range(7, 1);
        stride = $urandom_range(4, 1);
        dilation = $urandom_range(4, 1);
        n = $urandom_range(Dim, 1);
        pad_top = $urandom_range(3, 0);
        pad_left = $urandom_range(3, 0);
        shape = conv_shape(1, 1, 1, n, kh, kw, stride, dilation, pad_top, pad_left);
        shape.height = $urandom_range(4, 1);
        shape.width = $urandom_range(4, 1);
        taps = shape.kh * shape.kw;
        shape.ch = 65536 / taps;
        if (shape.ch > 4096) shape.ch = 4096;
        if ($urandom_range(1, 0) == 0) shape.ch = shape.ch - $urandom_range(2, 1);
        shape.m = $urandom_range(Dim, 1);
        shape.ow = $urandom_range(4, 1);
        shape.b_stride = 0;
      end
      // 4,096 output pixels
      2: begin
        ch = $urandom_range(6, 1);
        n  = $urandom_range(Dim + 2, 1);
        if ($urandom_range(1, 0) == 0) shape = conv_shape(64, 64, ch, n, 3, 3, 1, 1, 1, 1);
        else shape = conv_shape(1, 4096, ch, n, 1, 3, 1, 1, 0, 1);
      end
      // INT4 with odd channel and column counts
      3: begin
        kh = $urandom_range(7, 1);
        kw = $urandom_range(7, 1);
        stride = $urandom_range(4, 1);
        dilation = $urandom_range(4, 1);
        ch = odd_range(99, 1);
        n = odd_range(3 * Dim, 1);
        pad_top = $urandom_range(7, 0);
        pad_left = $urandom_range(7, 0);
        shape = conv_shape(1, 1, ch, n, kh, kw, stride, dilation, pad_top, pad_left);
        shape.height = least_size(dilation * (kh - 1) + 1, pad_top) + $urandom_range(8, 0);
        shape.width = least_size(dilation * (kw - 1) + 1, pad_left) + $urandom_range(8, 0);
        shape.in_fmt = IN_I8_I4;
      end
      default: begin
        desc = random_conv_shape();
        submit_numeric(desc);
        continue;
      end
    endcase

    if (kind != 3) shape.in_fmt = $urandom_range(2, 0);
    shape.out_fmt = $urandom_range(3, 0);
    if (shape.in_fmt == IN_E4_E4) begin
      shape.nan_pm = (kind == 1) ? 0 : $urandom_range(3, 0);
      shape.sub_pm = 20;
    end

    // bound the run length to about 70,000 wavefronts
    pixels = conv_fit(shape.height, kh, stride, dilation, pad_top) *
        conv_fit(shape.width, kw, stride, dilation, pad_left);
    cost = ceil_div(pixels, Dim) * ceil_div(shape.n, Dim) * kh * kw * shape.ch;
    if (kind == 0 && cost > 70000) shape.n = Dim;

    desc = conv_build(shape);
    random_clamps(desc);
    submit_numeric(desc);
  end
  check_numeric();
  declare_checked(staged_int, staged_fp8);
endtask

// ============================================================================
// Random read faults
// ============================================================================
// A beat of the A, B or parameter region, often the last one
function automatic longint fault_beat(input cmx_desc_t desc);
  longint      low;
  longint      high;
  int unsigned region;
  region = $urandom_range(3, 0);
  case (region)
    0, 1: begin
      low  = desc.a_base;
      high = a_end(desc);
    end
    2: begin
      low  = desc.b_base;
      high = b_end(desc);
    end
    default: begin
      low  = desc.p_base;
      high = p_end(desc);
    end
  endcase
  if ($urandom_range(2, 0) == 0) return high - 1;
  return low + longint'($urandom_range(int'(high - low - 1), 0));
endfunction

task automatic test_sweep_read_faults();
  cmx_desc_t       desc;
  longint unsigned taken;
  int              bad           [$];
  int              slot;
  int unsigned     clean_int = 0;
  int unsigned     clean_fp8 = 0;
  int unsigned     faults;

  engine_start(16'h0000);
  axil_gap_max = 5;
  for (int i = 0; i < 24; i++) begin
    if (i % 4 == 0) random_traffic();
    desc = ($urandom_range(4, 0) < 3) ? random_gemm(3, 200, 1) : random_conv(1);
    slot = int'(staged_tail[5:0]);

    if ($urandom_range(9, 0) == 0) begin
      // descriptor read error
      stage(desc, ST_DESC_READ_ERROR);
      cmx_spad_set_bad(int'(ring_base) + slot, 1);
      bad.push_back(int'(ring_base) + slot);
    end else begin
      faults = ($urandom_range(3, 0) == 0) ? 0 : $urandom_range(3, 1);
      for (int f = 0; f < int'(faults); f++) begin
        bad.push_back(int'(fault_beat(desc)));
        cmx_spad_set_bad(bad[$], 1);
      end
      stage(desc);
      if (faults == 0) begin
        if (fp8_checked(desc)) clean_fp8++;
        else clean_int++;
      end
    end
    doorbell(taken);

    if (i % 8 == 7) begin
      wait_retired();
      foreach (bad[j]) cmx_spad_set_bad(bad[j], 0);
      bad.delete();
      conv_recycle();
    end
  end
  wait_retired();
  foreach (bad[j]) cmx_spad_set_bad(bad[j], 0);
  declare_checked(clean_int, clean_fp8);
endtask

// ============================================================================
// Aborts in the drain and at random points under traffic
// ============================================================================
task automatic test_sweep_abort_drain();
  cmx_desc_t       desc;
  cmx_desc_t       last;
  longint unsigned start;
  longint unsigned taken;
  longint unsigned done;
  longint unsigned worst = 0;
  int unsigned     writes_start;
  int unsigned     total;
  int unsigned     target;
  int unsigned     point;
  int              bad          [$];
  int              slot;
  int unsigned     must_int = 0;
  int unsigned     must_fp8 = 0;

  engine_start(16'h0000, 4'b0100);
  axil_gap_max = 3;
  for (int round = 0; round < 12; round++) begin
    if (round % 4 == 0) random_traffic();
    desc = ($urandom_range(2, 0) == 0) ? random_conv(1) : random_gemm(2, 150, 1);

    // a read error on the last A beat, which a drain abort may meet
    if ($urandom_range(3, 0) == 0) begin
      bad.push_back(int'(a_end(desc) - 1));
      cmx_spad_set_bad(bad[$], 1);
    end
    stage(desc);
    stage(random_gemm(2, 60, 1));
    writes_start = vif.writes;
    doorbell(start, 0);

    total = write_beats(desc);
    point = $urandom_range(3, 0);
    case (point)
      0, 1: begin
        target = total - $urandom_range((total < Dim) ? total - 1 : Dim, 0);
        while (vif.writes - writes_start < target && vif.cycle - start < 20000) @(posedge vif.clk);
      end
      2: begin
        target = $urandom_range(total, 1);
        while (vif.writes - writes_start < target && vif.cycle - start < 20000) @(posedge vif.clk);
      end
      default: wait_cycles($urandom_range(400, 0));
    endcase

    abort_write(taken);
    await_abort_done(done, 1000);
    if (done - taken > worst) worst = done - taken;
    if (done - taken > 300)
      fail($sformatf("round %0d: ABORT_DONE %0d cycles after the abort", round, done - taken));
    resume_after_abort($urandom_range(20, 0));

    // the leftover commands run, then one that must complete
    slot = int'(staged_tail[5:0]);
    last = random_gemm(2, 80, 1);
    if (fp8_checked(last)) must_fp8++;
    else must_int++;
    submit(last);
    wait_retired();
    if (dut_code[slot] != ST_OK)
      fail($sformatf(
           "round %0d: slot %0d retired %s after the abort", round, slot, code_name(dut_code[slot])
           ));
    compare_results();
    foreach (bad[j]) cmx_spad_set_bad(bad[j], 0);
    bad.delete();
    alloc_range(16'h0040, 16'hFFC0);
  end
  result_note = $sformatf(" abort_done<=%0d", worst);
  declare_checked(must_int, must_fp8);
endtask

// ============================================================================
// Resets at random points under mixed traffic
// ============================================================================
task automatic test_sweep_reset_random();
  cmx_desc_t       desc;
  longint unsigned start;
  longint unsigned taken;
  int unsigned     latency;
  int unsigned     writes_start;
  int unsigned     commands;
  int unsigned     target;
  int unsigned     point;
  int              bad          [$];
  string           what;

  engine_start(16'h0000);
  latency = vif.rd_latency;
  for (int round = 0; round < 10; round++) begin
    random_traffic();
    vif.rd_latency = ($urandom_range(2, 0) == 0) ? $urandom_range(20, 1) : latency;

    commands = $urandom_range(4, 2);
    for (int i = 0; i < int'(commands); i++) begin
      desc = ($urandom_range(2, 0) == 0) ? random_conv(1) : random_gemm(2, 150, 1);
      if ($urandom_range(4, 0) == 0) begin
        bad.push_back(int'(fault_beat(desc)));
        cmx_spad_set_bad(bad[$], 1);
      end
      stage(desc);
    end
    writes_start = vif.writes;
    doorbell(start, 0);

    point = $urandom_range(3, 0);
    case (point)
      0: begin
        what   = "after writes";
        target = $urandom_range(6 * Dim, 1);
        while (vif.writes - writes_start < target && vif.cycle - start < 20000) @(posedge vif.clk);
      end
      1: begin
        what = "after cycles";
        wait_cycles($urandom_range(600, 0));
      end
      2: begin
        what = "while aborting";
        wait_cycles($urandom_range(400, 0));
        abort_write(taken);
        wait_cycles($urandom_range(30, 0));
      end
      default: begin
        what = "in the first cycles";
        wait_cycles($urandom_range(6, 0));
      end
    endcase
    pulse_reset($urandom_range(6, 1));
    vif.rd_latency = latency;
    foreach (bad[j]) cmx_spad_set_bad(bad[j], 0);
    bad.delete();
    after_reset(what);
  end
  declare_checked(10, 0);
endtask

// ============================================================================
// ENABLE cleared and set at random under traffic
// ============================================================================
task automatic expect_quiet(input int unsigned cycles);
  repeat (cycles) begin
    @(posedge vif.clk);
    if (vif.rd_a_req_valid || vif.rd_b_req_valid || vif.wr_req_valid)
      fail("request presented while ENABLE is clear and the engine is idle");
  end
endtask

task automatic test_sweep_enable_toggle();
  longint unsigned taken;
  bit              staged_all = 0;
  int unsigned     pauses = 0;

  engine_start(16'h0000);
  axil_gap_max = 4;
  fork
    begin
      for (int i = 0; i < 30; i++) begin
        if (i % 6 == 0) random_traffic();
        if (alloc_next > 32'hA000) begin
          doorbell(taken);
          conv_recycle();
        end
        stage(($urandom_range(5, 0) == 0) ? random_conv(1) : random_gemm(2, 120, 1));
        if ($urandom_range(2, 0) != 0) doorbell(taken);
        wait_cycles($urandom_range(150, 0));
      end
      doorbell(taken);
      staged_all = 1;
    end
    begin
      while (!staged_all) begin
        wait_cycles($urandom_range(400, 20));
        reg_write(RegCtrl, 32'h0);
        pauses++;
        if ($urandom_range(1, 0) == 0) begin
          wait_idle(200000);
          expect_quiet($urandom_range(60, 5));
        end else begin
          wait_cycles($urandom_range(30, 0));
        end
        reg_write(RegCtrl, 32'h1);
      end
    end
  join
  wait_retired();
  result_note = $sformatf(" pauses=%0d", pauses);
  declare_checked(staged_int, staged_fp8);
endtask

// ============================================================================
// AXI4-Lite responses held back by the master
// ============================================================================
task automatic test_sweep_axil_backpressure();
  cmx_desc_t desc;
  logic [31:0] value;

  engine_start(16'h0000, 4'b0011);
  axil_gap_max       = 4;
  axil_ready_gap_max = 8;
  for (int i = 0; i < 20; i++) begin
    if (i % 5 == 0) random_traffic();
    if (alloc_next > 32'hA000) conv_recycle();
    desc        = ($urandom_range(3, 0) == 0) ? random_conv(1) : random_gemm(2, 150, 1);
    desc.irq_en = 1'($urandom);
    submit(desc);
    if ($urandom_range(2, 0) == 0) reg_read(RegCntCommands, value);
    if ($urandom_range(2, 0) == 0) reg_write(RegIntStatus, 32'h3);
  end
  wait_retired();
  declare_checked(staged_int, staged_fp8);
endtask
