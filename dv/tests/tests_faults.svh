// ============================================================================
// tests_faults.svh : read errors, NaN inputs and reset under traffic
// ============================================================================

// ============================================================================
// Read errors
// ============================================================================
task automatic test_read_errors();
  cmx_desc_t desc;
  int        bad_beats[$];
  int        slot;
  longint    beat;

  declare_checked(2, 0);
  engine_start(16'h0000);

  // last A beat of the last tile
  desc = make_gemm(3 * Dim + 2, Dim - 1, 70);
  beat = longint'(desc.a_base) + (longint'(desc.m) - 1) * desc.a_stride + a_row_beats(desc) - 1;
  cmx_spad_set_bad(int'(beat), 1);
  bad_beats.push_back(int'(beat));
  submit(desc);

  // last B beat of the last tile
  desc = make_gemm(2 * Dim + 1, 2 * Dim + 3, 50);
  beat = longint'(desc.b_base) + (longint'(desc.w2.gemm.k) - 1) * desc.b_stride + (2 * Dim) / 32;
  cmx_spad_set_bad(int'(beat), 1);
  bad_beats.push_back(int'(beat));
  submit(desc);

  // a B beat in the middle of the reduction
  desc = make_gemm(2 * Dim, 6 * Dim, 64);
  beat = longint'(desc.b_base) + 10 * desc.b_stride + b_row_beats(desc) - 1;
  cmx_spad_set_bad(int'(beat), 1);
  bad_beats.push_back(int'(beat));
  submit(desc);

  // a parameter beat poisons its n column
  desc = make_gemm(2 * Dim, 2 * Dim, 40);
  beat = longint'(desc.p_base) + Dim / 4;
  cmx_spad_set_bad(int'(beat), 1);
  bad_beats.push_back(int'(beat));
  submit(desc);

  // descriptor read error, then the engine carries on
  slot = int'(staged_tail[5:0]);
  submit(make_gemm(Dim, Dim, 32), ST_DESC_READ_ERROR);
  cmx_spad_set_bad(int'(ring_base) + slot, 1);
  submit(make_gemm(Dim + 2, Dim, 32));
  wait_retired();
  cmx_spad_set_bad(int'(ring_base) + slot, 0);

  // the same faults under read stalls
  vif.stall_a_pct = 25;
  vif.stall_b_pct = 25;
  vif.wr_stall_pct = 25;
  desc = make_gemm(2 * Dim + 3, Dim, 96, IN_E4_E4, OUT_FP32, 3, 20);
  beat = longint'(desc.a_base) + (longint'(desc.m) - 1) * desc.a_stride + a_row_beats(desc) - 1;
  cmx_spad_set_bad(int'(beat), 1);
  bad_beats.push_back(int'(beat));
  submit(desc);
  desc = make_gemm(Dim + 3, 3 * Dim, 40, IN_I8_I4, OUT_BF16);
  beat = longint'(desc.b_base) + 3 * desc.b_stride;
  cmx_spad_set_bad(int'(beat), 1);
  bad_beats.push_back(int'(beat));
  submit(desc);
  submit(make_gemm(Dim, Dim, 64));
  wait_retired();

  foreach (bad_beats[i]) cmx_spad_set_bad(bad_beats[i], 0);
endtask

// Parameter tables at the scratchpad end with edge columns fetch no beat past N
task automatic test_param_edge();
  cmx_desc_t desc;
  int        table_base;

  declare_checked(2, 1);
  engine_start(16'h0100);
  alloc_range(16'h0140, 16'hF000);

  // beats that a wrapping over-fetch would reach
  for (int beat = 0; beat < 8; beat++) cmx_spad_set_bad(beat, 1);

  desc = make_gemm(2 * Dim, Dim + 1, 20);
  desc.p_base = 16'(SpadBeats - p_beats(desc));
  fill_params(desc);
  submit(desc);
  wait_retired();

  desc = make_gemm(Dim + 3, 2 * Dim + 1, 20, IN_I8_I4, OUT_FP32);
  desc.p_base = 16'(SpadBeats - p_beats(desc));
  fill_params(desc);
  submit(desc);
  wait_retired();

  // beats right after a table in the middle of the scratchpad
  desc = make_gemm(Dim, Dim + 1, 30);
  table_base = int'(alloc(p_beats(desc) + 8));
  desc.p_base = 16'(table_base);
  fill_params(desc);
  for (int beat = 0; beat < 8; beat++) cmx_spad_set_bad(table_base + int'(p_beats(desc)) + beat, 1);
  submit(desc);
  wait_retired();

  for (int beat = 0; beat < 8; beat++) begin
    cmx_spad_set_bad(beat, 0);
    cmx_spad_set_bad(table_base + int'(p_beats(desc)) + beat, 0);
  end
endtask

// ============================================================================
// NaN rows and columns under each policy
// ============================================================================
task automatic test_nan_rows();
  cmx_desc_t desc;
  int        out_fmts[] = '{OUT_FP32, OUT_E4M3, OUT_BF16, OUT_I8};

  declare_checked(0, 17);
  engine_start(16'h0000);
  for (int policy = 0; policy < 2; policy++) begin
    foreach (out_fmts[i]) begin
      desc = make_gemm(2 * Dim + 1, Dim + 3, 48, IN_E4_E4, out_fmts[i], 0, 30);
      desc.nan_policy = 1'(policy);
      set_row(desc.a_base, desc.a_stride, Dim + 2, 48, (i % 2 == 0) ? 8'h7F : 8'hFF);
      submit(desc);

      desc = make_gemm(Dim + 2, 2 * Dim, 40, IN_E4_E4, out_fmts[i], 0, 0);
      desc.nan_policy = 1'(policy);
      set_column(desc.b_base, desc.b_stride, 40, Dim + 1, 8'hFF);
      set_row(desc.a_base, desc.a_stride, 0, 40, 8'h7F);
      submit(desc);
    end
  end

  // NaN bytes past K and past N are not elements
  desc = make_gemm(Dim, Dim - 1, 20, IN_E4_E4, OUT_FP32, 0, 0);
  for (longint r = 0; r < desc.m; r++) begin
    bit [255:0] data;
    cmx_spad_peek(int'(desc.a_base + r * desc.a_stride), data);
    for (int y = 20; y < 32; y++) data[8*y+:8] = 8'h7F;
    cmx_spad_poke(int'(desc.a_base + r * desc.a_stride), data);
  end
  set_column(desc.b_base, desc.b_stride, 20, Dim - 1, 8'hFF);
  submit(desc);
  wait_retired();
endtask

// ============================================================================
// Reset under traffic
// ============================================================================
task automatic start_traffic(input int unsigned count);
  longint unsigned taken;
  for (int i = 0; i < int'(count); i++) stage(random_gemm(3, 200, 1));
  doorbell(taken);
endtask

task automatic test_reset_traffic();
  cmx_desc_t              desc;
  logic            [31:0] value;
  logic            [ 1:0] resp;
  longint unsigned        read_taken;
  longint unsigned        write_taken;
  longint unsigned        release_cycle;

  declare_checked(4, 0);
  engine_start(16'h0000);
  random_traffic();

  // 1: reset mid-traffic, then a read and a doorbell in the first cycle
  start_traffic(6);
  wait_writes(Dim + $urandom_range(2 * Dim, 0), 20000);
  pulse_reset(3 + $urandom_range(4, 0));
  release_cycle = vif.cycle;
  desc = make_gemm(2 * Dim + 1, Dim + 1, 64);
  stage(desc);
  fork
    axil_read(RegId, value, resp, read_taken, 0);
    doorbell(write_taken, 0);
  join
  if (resp != AxiRespOkay || value != CmxIdValue)
    fail($sformatf("ID read in the first cycle after reset gave 0x%08x resp %0d", value, resp));
  $display("RESET read taken %0d and write taken %0d cycles after release",
           read_taken - release_cycle, write_taken - release_cycle);
  reg_expect(RegRingTail, 32'd1);
  reg_expect(RegRingHead, 32'd0);
  reg_expect(RegCtrl, 32'h0);
  reg_expect(RegCntCommands, 32'h0);
  reg_expect(RegIntStatus, 32'h0);
  tracker_on = 1;
  reg_write(RegCtrl, 32'h1);
  wait_retired();

  // 2: reset while a write is held, then ENABLE and a STATUS read in the first cycle
  start_traffic(5);
  wait_writes(2, 20000);
  vif.hold_wr = 1'b1;
  wait_cycles(20);
  pulse_reset(2);
  vif.hold_wr   = 1'b0;
  release_cycle = vif.cycle;
  fork
    axil_write(RegCtrl, 32'h1, resp, write_taken, 0);
    axil_read(RegStatus, value, resp, read_taken, 0);
  join
  if (value != 32'h4) fail($sformatf("STATUS in the first cycle after reset is 0x%08x", value));
  reg_expect(RegCtrl, 32'h1);
  tracker_on = 1;
  submit(make_gemm(Dim, 2 * Dim + 1, 40));
  submit(make_gemm(3, 3, 3));
  wait_retired();

  // 3: reset with read responses in flight on both ports
  vif.rd_latency = 12;
  start_traffic(4);
  wait_writes(1, 20000);
  wait_cycles($urandom_range(30, 0));
  pulse_reset(1);
  vif.rd_latency = 4;
  reg_write(RegCtrl, 32'h1, 0);
  tracker_on = 1;
  submit(make_gemm(2 * Dim, 2 * Dim, 100));
  wait_retired();
endtask
