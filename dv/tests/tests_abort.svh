// ============================================================================
// tests_abort.svh : prefetch, pause and abort tests
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================
function automatic int unsigned write_beats(input cmx_desc_t desc);
  int unsigned per_row;
  per_row = (Dim * out_bytes(desc.out_fmt) < 32) ? 1 : Dim * out_bytes(desc.out_fmt) / 32;
  return int'(desc.m) * int'(ceil_div(desc.n, Dim)) * per_row;
endfunction

// ============================================================================
// A prefetched descriptor survives a pause
// ============================================================================
task automatic test_prefetch_pause();
  cmx_desc_t       desc;
  longint unsigned taken;

  declare_checked(6, 1);
  engine_start(16'h0000);
  for (int i = 0; i < 5; i++) stage(make_gemm(Dim, Dim, 32));
  stage(make_gemm(4 * Dim, 2 * Dim, 256));
  doorbell(taken);
  wait_until_head(7'd5, 50000);

  // slot 6 is queued and prefetched while command 5 runs
  stage(make_gemm(Dim, Dim, 64));
  doorbell(taken);
  while (desc_reads[6] == 0 && head_seen == 7'd5) @(posedge vif.clk);
  if (desc_reads[6] == 0) fail("slot 6 was not read while command 5 ran");
  reg_write(RegCtrl, 32'h0);
  if (head_seen != 7'd5) fail("command 5 retired before ENABLE was cleared");

  wait_until_head(7'd6, 50000);
  wait_idle();
  wait_cycles(50);
  if (head_seen != 7'd6) fail("the prefetched command ran with ENABLE clear");
  if (exec_done[6]) fail("slot 6 wrote results with ENABLE clear");

  // rewrite slot 6 with a new output region and resume
  desc = make_gemm(2 * Dim, Dim + 3, 48, IN_I8_I8, OUT_FP32);
  cmx_spad_poke(int'(ring_base) + 6, desc);
  intent_code[6] = -1;
  reg_write(RegCtrl, 32'h1);
  wait_retired();
endtask

// ============================================================================
// Abort with a stalled read or a stalled last write
// ============================================================================
task automatic test_abort_stalled();
  cmx_desc_t       desc;
  longint unsigned taken;
  longint unsigned done;
  int              slot;
  int unsigned     limit;

  declare_checked(4, 0);
  engine_start(16'h0000, 4'b0100);

  // operand read stalled on port A, then on port B
  for (int port = 0; port < 2; port++) begin
    slot = int'(staged_tail[5:0]);
    submit(make_gemm(2 * Dim, 2 * Dim, 512));
    wait_operand_reads(8);
    if (port == 0) vif.hold_a = 1'b1;
    else vif.hold_b = 1'b1;
    wait_stalled_request(port == 1);
    wait_cycles(3);
    abort_write(taken);
    wait_cycles(20);
    reg_expect(RegStatus, 32'h2, 32'h2);
    vif.hold_a = 1'b0;
    vif.hold_b = 1'b0;
    await_abort_done(done, 2000);
    resume_after_abort();
    submit(make_gemm(Dim + 1, Dim + 2, 70));
    wait_retired();
    if (dut_code[slot] != ST_ABORTED)
      fail($sformatf("stalled read: slot %0d retired %s", slot, code_name(dut_code[slot])));
  end

  // descriptor read stalled on an idle engine
  slot = int'(staged_tail[5:0]);
  vif.hold_a = 1'b1;
  submit(make_gemm(Dim, Dim, 64));
  wait_stalled_request(0);
  wait_cycles(5);
  abort_write(taken);
  wait_cycles(10);
  vif.hold_a = 1'b0;
  await_abort_done(done, 2000);
  resume_after_abort();
  submit(make_gemm(Dim, Dim + 1, 33));
  wait_retired();
  if (dut_code[slot] != ST_ABORTED)
    fail($sformatf("stalled descriptor read: slot %0d retired %s", slot, code_name(dut_code[slot])
         ));

  // last write of a command stalled
  slot            = int'(staged_tail[5:0]);
  desc            = make_gemm(2 * Dim, 2 * Dim, 64);
  limit           = vif.writes + write_beats(desc) - 1;
  vif.write_limit = limit;
  submit(desc);
  while (!(vif.wr_req_valid && vif.writes == limit)) @(posedge vif.clk);
  wait_cycles(5);
  abort_write(taken);
  wait_cycles(10);
  reg_expect(RegStatus, 32'h2, 32'h2);
  vif.write_limit = '1;
  await_abort_done(done, 2000);
  resume_after_abort();
  submit(make_gemm(Dim + 2, Dim, 50));
  wait_retired();
  if (dut_code[slot] != ST_ABORTED)
    fail($sformatf("stalled last write: slot %0d retired %s", slot, code_name(dut_code[slot])));
endtask

// ============================================================================
// ENABLE during an abort and in the abort write
// ============================================================================
// The tracker may not have seen the last retirement yet, so RING_HEAD is read
task automatic expect_no_progress(input int unsigned quiet_cycles);
  logic [31:0] head;
  reg_read(RegRingHead, head);
  wait_cycles(quiet_cycles);
  reg_expect(RegRingHead, head);
  reg_expect(RegCtrl, 32'h0, 32'h1);
endtask

task automatic test_abort_enable();
  longint unsigned        taken;
  longint unsigned        done;
  logic            [31:0] head;
  logic            [31:0] value;

  declare_checked(3, 0);
  engine_start(16'h0000, 4'b0100);

  // ENABLE written between the abort and ABORT_DONE is ignored
  submit(make_gemm(2 * Dim, 2 * Dim, 512));
  wait_operand_reads(8);
  vif.hold_a = 1'b1;
  wait_stalled_request(0);
  abort_write(taken);
  reg_write(RegCtrl, 32'h1, 0);
  reg_expect(RegCtrl, 32'h0, 32'h1);
  reg_expect(RegStatus, 32'h2, 32'h2);
  vif.hold_a = 1'b0;
  await_abort_done(done, 2000);
  reg_expect(RegCtrl, 32'h0, 32'h1);
  submit(make_gemm(Dim, Dim, 64));
  expect_no_progress(300);
  resume_after_abort(0);
  wait_retired();

  // ABORT and ENABLE in one write
  submit(make_gemm(2 * Dim, 2 * Dim, 512));
  wait_operand_reads(8);
  abort_write(taken, 1);
  reg_expect(RegCtrl, 32'h0, 32'h1);
  await_abort_done(done, 2000);
  submit(make_gemm(Dim, Dim + 3, 64));
  expect_no_progress(300);
  resume_after_abort(0);
  wait_retired();

  // abort with no command accepted
  wait_idle();
  reg_read(RegRingHead, head);
  abort_write(taken);
  await_abort_done(done, 500);
  wait_cycles(20);
  reg_expect(RegRingHead, head);
  resume_after_abort(0);

  // a second ABORT while aborting has no further effect
  reg_read(RegRingHead, head);
  submit(make_gemm(2 * Dim, 2 * Dim, 512));
  submit(make_gemm(Dim, Dim, 64));
  wait_operand_reads(8);
  vif.hold_b = 1'b1;
  wait_stalled_request(1);
  abort_write(taken);
  wait_cycles(5);
  abort_write(taken);
  vif.hold_b = 1'b0;
  await_abort_done(done, 2000);
  wait_cycles(40);
  reg_read(RegRingHead, value);
  if (7'(value - head) != 7'd1)
    fail($sformatf("two aborts retired %0d commands", 7'(value - head)));
  resume_after_abort(0);
  wait_retired();
endtask

// ============================================================================
// Abort at every stage of a command, then a command that must complete
// ============================================================================
task automatic test_abort_sweep();
  longint unsigned start;
  longint unsigned taken;
  longint unsigned done;
  longint unsigned length;
  int unsigned     offset;
  int unsigned     step;
  longint unsigned worst = 0;

  engine_start(16'h0000, 4'b0100);
  for (int pass = 0; pass < 2; pass++) begin
    if (pass == 1) begin
      vif.stall_a_pct  = 20;
      vif.stall_b_pct  = 20;
      vif.wr_stall_pct = 20;
    end

    // length of one undisturbed command
    stage(make_gemm(2 * Dim, Dim + 2, 64));
    doorbell(start, 0);
    wait_retired();
    length = last_write_cycle - start;
    step   = (length > 320) ? int'(length / 16) : 20;

    // Cycle steps cover the start and the retirement, where a prefetched
    // second command meets the abort.
    offset = 0;
    while (offset <= length + 8) begin
      stage(make_gemm(2 * Dim, Dim + 2, 64));
      stage(make_gemm(Dim + 1, Dim, 40));
      doorbell(start, 0);
      wait_cycles(offset);
      abort_write(taken);
      await_abort_done(done, 1000);
      if (done - taken > worst) worst = done - taken;
      if (done - taken > 300)
        fail($sformatf("ABORT_DONE %0d cycles after the abort at offset %0d", done - taken, offset
             ));
      resume_after_abort($urandom_range(20, 0));
      submit(make_gemm(Dim, Dim + 3, 24));
      wait_retired();
      compare_results();
      alloc_range(16'h0040, 16'hFFC0);
      if (offset < 24 || (offset + 16 >= length && offset < length + 8)) offset++;
      else
        offset = (offset + step + 16 >= length && offset + 16 < length) ? int'(length) - 16 :
          offset + step;
    end
    $display("SWEEP pass %0d: command length %0d cycles, last offset %0d", pass, length, offset);
  end
  result_note = $sformatf(" abort_done<=%0d", worst);

  // Only the last of the three commands staged per offset must complete
  declare_checked(2 + (staged_int - 2) / 3, 0);
endtask
