// ============================================================================
// tests_cover.svh : directed tests for the functional cover points
// ============================================================================

// ============================================================================
// Checker counts
// ============================================================================
// The environment counts every data command staged with intent OK or -1 by
// the checker that takes it
task automatic cover_submit(input cmx_desc_t desc, input int intent = -1);
  submit(desc, intent);
endtask

task automatic cover_declare();
  declare_checked(staged_int, staged_fp8);
endtask

// ============================================================================
// Opcode, input format and output format
// ============================================================================
task automatic test_cover_formats();
  cmx_desc_t desc;

  engine_start(16'h0000);
  vif.stall_a_pct  = 10;
  vif.stall_b_pct  = 10;
  vif.wr_stall_pct = 10;
  for (int in_fmt = 0; in_fmt < 3; in_fmt++) begin
    for (int out_fmt = 0; out_fmt < 4; out_fmt++) begin
      desc = make_gemm(Dim + 1 + out_fmt, Dim + 3, 40 + 8 * in_fmt, in_fmt, out_fmt, 20, 20);
      cover_submit(desc);
      desc = make_conv(6, 5, 5 + out_fmt, Dim + 1, 3, 2, 1, 1, 1, 0, in_fmt, out_fmt);
      cover_submit(desc);
    end
    wait_retired();
  end
  cover_declare();
endtask

// ============================================================================
// Edge tiles in M, N and K, and INT4 N parity
// ============================================================================
task automatic test_cover_edges();
  int unsigned rows   [2];
  int unsigned cols   [2];
  int unsigned lengths[3];
  cmx_desc_t   desc;

  rows    = '{Dim, Dim + 1};
  cols    = '{Dim, Dim + 3};
  lengths = '{1, 40, 64};
  engine_start(16'h0000);
  foreach (rows[i])
    foreach (cols[j])
      foreach (lengths[k]) begin
        desc = make_gemm(rows[i], cols[j], lengths[k]);
        cover_submit(desc);
      end
  cover_submit(make_gemm(33, Dim + 2, 1));

  // INT4 B with an odd column count ends on a low nibble
  cover_submit(make_gemm(Dim + 2, Dim + 1, 48, IN_I8_I4, OUT_I8));
  cover_submit(make_gemm(Dim + 2, Dim + 2, 48, IN_I8_I4, OUT_BF16));
  wait_retired();
  cover_declare();
endtask

// ============================================================================
// NaN policy with NaN and subnormal operands
// ============================================================================
// Fills a byte matrix with normal E4M3 values, so that the NaN and subnormal
// counts come only from the elements placed afterwards
function automatic void fill_normal(input longint base, input longint rows, input longint stride,
                                    input longint row_bytes);
  for (longint r = 0; r < rows; r++) begin
    for (longint c = 0; c < row_bytes; c++) begin
      bit   [255:0] data;
      logic [  7:0] value;
      cmx_spad_peek(int'(base + r * stride + c / 32), data);
      value = {1'($urandom), 4'($urandom_range(14, 1)), 3'($urandom)};
      data[8*(c%32)+:8] = value;
      cmx_spad_poke(int'(base + r * stride + c / 32), data);
    end
  end
endfunction

task automatic test_cover_nan();
  cmx_desc_t desc;
  longint    k;

  engine_start(16'h0000);
  for (int policy = 0; policy < 2; policy++) begin
    for (int kind = 0; kind < 4; kind++) begin
      desc = make_gemm(Dim + 2, Dim + 1, 40, IN_E4_E4, (kind % 2) ? OUT_FP32 : OUT_BF16);
      desc.nan_policy = 1'(policy);
      k = desc.w2.gemm.k;
      fill_normal(desc.a_base, desc.m, desc.a_stride, k);
      fill_normal(desc.b_base, k, desc.b_stride, desc.n);
      if (kind[0]) set_row(desc.a_base, desc.a_stride, 1, 3, 8'h7F);
      if (kind[1]) set_row(desc.b_base, desc.b_stride, 2, 5, 8'h83);
      cover_submit(desc);
    end
  end
  wait_retired();
  cover_declare();
endtask

// ============================================================================
// Convolution kernel, stride, dilation and padding values
// ============================================================================
task automatic test_cover_conv();
  cmx_desc_t desc;

  engine_start(16'h0000);
  vif.stall_a_pct = 10;
  vif.stall_b_pct = 10;
  for (int i = 0; i < 8; i++) begin
    desc = make_conv(9, 10, 3, Dim + 1, i % 7 + 1, (i + 3) % 7 + 1, i % 4 + 1, (i / 2) % 4 + 1, i,
                     7 - i);
    cover_submit(desc);
  end
  wait_retired();
  cover_declare();
endtask

// ============================================================================
// Read errors on the first, a middle and the last beat of a tile
// ============================================================================
// Three m tiles, three n tiles and three chunks. A bad A beat of the last m
// tile poisons that row of tiles, the last tile among them. A bad B beat of
// the last n column poisons the tiles that read it, again with the last tile.
task automatic test_cover_read_errors();
  cmx_desc_t       desc;
  longint unsigned suppressed;
  int unsigned     last_row;
  int unsigned     chunks;
  int unsigned     lengths    [3];

  engine_start(16'h0100);
  alloc_range(16'h0140, 16'hF000);
  vif.stall_a_pct = 10;
  vif.stall_b_pct = 10;

  // operand A: first, middle and last beat of a last-row tile
  for (int position = 0; position < 3; position++) begin
    desc     = make_gemm(2 * Dim + 3, 2 * Dim + 1, 96);
    chunks   = a_row_beats(desc);
    last_row = 2 * Dim;
    case (position)
      0: submit_fault(desc, a_beat(desc, last_row, 0), n_tiles(desc));
      1: submit_fault(desc, a_beat(desc, last_row + 1, 1), n_tiles(desc));
      default: submit_fault(desc, a_beat(desc, desc.m - 1, chunks - 1), n_tiles(desc));
    endcase
  end

  // operand B: rows 0, K/2 and K-1 of the beat that holds the last column
  lengths = '{0, 48, 95};
  foreach (lengths[i]) begin
    desc = make_gemm(2 * Dim + 3, 2 * Dim + 1, 96);
    submit_fault(desc, b_beat(desc, lengths[i], 2 * Dim), b_beat_tiles(desc, 2 * Dim));
  end

  // a parameter beat and a descriptor
  desc = make_gemm(2 * Dim + 3, 2 * Dim + 1, 40);
  submit_fault(desc, longint'(desc.p_base), m_tiles(desc));
  submit_desc_fault();

  check_faults(suppressed);
  result_note = $sformatf(" suppressed=%0d", suppressed);
  cover_declare();
endtask

// ============================================================================
// Abort in each sequencer state and with a stalled request on each port
// ============================================================================
task automatic cover_abort_held(input string what, input int unsigned hold_port,
                                input int unsigned k);
  longint unsigned taken;
  longint unsigned done;
  longint unsigned start;

  stage(make_gemm(2 * Dim, 2 * Dim, k));
  case (hold_port)
    0: vif.hold_a <= 1'b1;
    1: vif.hold_b <= 1'b1;
    2: vif.hold_wr <= 1'b1;
    default: ;
  endcase
  doorbell(taken);

  // wait for the held request, then let it sit a few cycles
  start = vif.cycle;
  case (hold_port)
    0: while (!vif.rd_a_req_valid && vif.cycle - start < 20000) @(posedge vif.clk);
    1: while (!vif.rd_b_req_valid && vif.cycle - start < 20000) @(posedge vif.clk);
    2: while (!vif.wr_req_valid && vif.cycle - start < 20000) @(posedge vif.clk);
    default: ;
  endcase
  if (vif.cycle - start >= 20000) fail($sformatf("%s: no request to hold", what));
  wait_cycles(10);

  abort_write(taken);
  wait_cycles(5);
  vif.hold_a  <= 1'b0;
  vif.hold_b  <= 1'b0;
  vif.hold_wr <= 1'b0;
  await_abort_done(done, 2000);
  $display("ABORT %-10s done %0d cycles after the abort", what, done - taken);
  wait_retired();
  resume_after_abort();
endtask

task automatic test_cover_abort();
  longint unsigned taken;
  longint unsigned done;
  cmx_desc_t       desc;

  engine_start(16'h0000, 4'b0100);

  // idle, with an empty ring
  wait_cycles(20);
  abort_write(taken);
  await_abort_done(done, 2000);
  resume_after_abort();

  // fetch with the descriptor read held, run with a B read held, drain with
  // a write held
  cover_abort_held("fetch", 0, 64);
  cover_abort_held("run", 1, 256);
  cover_abort_held("drain", 2, 64);

  // validation, from the doorbell on a long command that cannot finish first
  vif.rd_latency = 12;
  for (int offset = 8; offset < 24; offset++) begin
    stage(make_gemm(2 * Dim, 2 * Dim, 512));
    doorbell(taken, 0);
    wait_cycles(offset);
    abort_write(taken);
    await_abort_done(done, 2000);
    wait_retired();
    resume_after_abort();
  end
  vif.rd_latency = 4;

  // the engine runs normally afterwards, and only this command must complete
  desc = make_gemm(Dim + 1, Dim + 1, 33);
  cover_submit(desc);
  wait_retired();
  declare_checked(1, 0);
endtask

// ============================================================================
// Counter saturation
// ============================================================================
// A counter cannot count to 2^32 - 1 in simulation time, so each counter is
// deposited near its maximum through the testbench while the engine is idle,
// and real commands then carry it to the maximum and past it.
task automatic deposit_counter(input int unsigned index, input logic [31:0] value);
  @(posedge vif.clk);
  vif.deposit_index <= index;
  vif.deposit_value <= value;
  vif.deposit_valid <= 1'b1;
  @(posedge vif.clk);
  vif.deposit_valid <= 1'b0;
  repeat (3) @(posedge vif.clk);
endtask

// FP8 with NaNs, subnormals and saturating INT8 results, then an INT8 command
// with a read error that suppresses two tiles, then a malformed descriptor
task automatic counter_batch(ref int bad_beats[$]);
  cmx_desc_t desc;
  cmx_desc_t bad;
  int        beat;

  desc = make_gemm(Dim + 1, Dim + 2, 40, IN_E4_E4, OUT_I8, 50, 50);
  set_params_const(desc, 0, 16'sd32767, 6'd0);
  cover_submit(desc);

  desc = make_gemm(Dim, 2 * Dim, 40);
  beat = int'(a_beat(desc, 0, 0));
  cmx_spad_set_bad(beat, 1);
  bad_beats.push_back(beat);
  cover_submit(desc, ST_READ_ERROR);

  bad = base_gemm();
  bad.opcode = 4'd0;
  submit(bad, ST_BAD_OPCODE);
  wait_retired();
  wait_idle();
endtask

task automatic test_cover_counters();
  logic [11:0] registers[8];
  logic [31:0] value;
  int          bad_beats[$];

  registers = '{
      RegCntCommands,
      RegCntErrors,
      RegCntNans,
      RegCntSubnormals,
      RegCntSaturations,
      RegCntSuppressed,
      RegCntBusyCycles,
      RegCntWavefronts
  };
  engine_start(16'h0000);
  wait_idle();

  // each deposit reads back at its own register
  foreach (registers[i]) deposit_counter(i, 32'hFFFF_FF00 + 32'(i));
  foreach (registers[i]) reg_expect(registers[i], 32'hFFFF_FF00 + 32'(i));

  // two batches, with every counter read at its maximum after each
  foreach (registers[i]) deposit_counter(i, 32'hFFFF_FFFE);
  for (int batch = 0; batch < 2; batch++) begin
    counter_batch(bad_beats);
    foreach (registers[i]) begin
      reg_read(registers[i], value);
      if (value != 32'hFFFF_FFFF)
        fail($sformatf(
             "counter 0x%03x reads 0x%08x after batch %0d, expected 0xFFFFFFFF",
             registers[i],
             value,
             batch
             ));
    end
  end
  foreach (bad_beats[i]) cmx_spad_set_bad(bad_beats[i], 0);
  cover_declare();

  // The deposits leave CNT_COMMANDS apart from the retired count that the
  // final check compares, so a reset returns both to zero.
  pulse_reset(4);
endtask

// ============================================================================
// RING_BASE write while disabled and busy
// ============================================================================
task automatic test_cover_doorbells();
  cmx_desc_t             desc;
  logic            [1:0] resp;
  longint unsigned       taken;

  engine_start(16'h0000);
  desc = make_gemm(2 * Dim, 2 * Dim, 512);
  cover_submit(desc);
  wait_operand_reads(8);

  // the running command continues with ENABLE clear, and the base stays
  reg_write(RegCtrl, 32'h0);
  axil_write(RegRingBase, 32'h0000_0800, resp, taken, 0);
  if (resp != AxiRespOkay) fail("RING_BASE write answered SLVERR");
  expect_doorbell_error("base while disabled and busy");
  reg_expect(RegRingBase, 32'h0);
  wait_retired();

  // once idle the same write is taken
  wait_idle();
  reg_write(RegRingBase, 32'h0000_0800);
  expect_doorbell_error("base while disabled and idle", 0);
  reg_expect(RegRingBase, 32'h0000_0800);
  reg_write(RegRingBase, 32'h0000_0000);
  reg_write(RegCtrl, 32'h1);
  cover_submit(make_gemm(Dim + 1, Dim, 40));
  wait_retired();
  cover_declare();
endtask

// ============================================================================
// Prefetch read behind a held operand read
// ============================================================================
task automatic test_cover_prefetch_hold();
  cmx_desc_t       desc;
  longint unsigned taken;

  engine_start(16'h0000);
  desc = make_gemm(2 * Dim, 2 * Dim, 256);
  cover_submit(desc);
  wait_operand_reads(4);

  // port A holds an operand read while the next descriptor waits for it
  vif.hold_a <= 1'b1;
  wait_cycles(20);
  desc = make_gemm(Dim + 3, Dim + 1, 72);
  stage(desc);
  doorbell(taken, 0);
  wait_cycles(40);
  vif.hold_a <= 1'b0;
  wait_retired();
  cover_declare();
endtask
