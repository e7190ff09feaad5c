// ============================================================================
// tests_spec_ctl.svh : register timing, ring, abort and reset outcomes
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================
// Raises one response that answers no read on each chosen port, in the
// cycle after the current edge
task automatic raise_stray(input bit on_a, input bit on_b);
  vif.stray_a <= on_a;
  vif.stray_b <= on_b;
  @(posedge vif.clk);
  vif.stray_a <= 1'b0;
  vif.stray_b <= 1'b0;
endtask

task automatic expect_strays(input int unsigned on_a, input int unsigned on_b);
  if (vif.strays_a != on_a || vif.strays_b != on_b)
    fail($sformatf(
         "stray responses presented A %0d B %0d, expected A %0d B %0d",
         vif.strays_a,
         vif.strays_b,
         on_a,
         on_b
         ));
endtask

// ============================================================================
// Unaligned addresses, read-only words and doorbell index bits
// ============================================================================
task automatic test_spec_axil_access();
  logic            [ 31:0] value;
  logic            [127:0] entry_old;
  logic            [127:0] entry_new;
  logic            [  1:0] resp;
  longint unsigned         taken;

  declare_checked(1, 0);
  tracker_pause();

  // address bits 1:0 are ignored
  for (int offset = 1; offset < 4; offset++) begin
    axil_read(12'(RegId + offset), value, resp, taken);
    if (resp != AxiRespOkay || value != CmxIdValue)
      fail($sformatf("read of 0x%03x gave 0x%08x resp %0d", RegId + offset, value, resp));
    axil_write(12'(RegIntEnable + offset), 32'(offset), resp, taken);
    if (resp != AxiRespOkay)
      fail($sformatf("write of 0x%03x answered %0d", RegIntEnable + offset, resp));
    reg_expect(RegIntEnable, 32'(offset));
  end
  reg_write(RegIntEnable, 32'h0);
  axil_read(12'h01D, value, resp, taken);
  if (resp != AxiRespSlvErr || value != 0)
    fail($sformatf("read of unmapped 0x01D gave 0x%08x resp %0d", value, resp));
  axil_write(12'h01E, 32'hFFFF_FFFF, resp, taken);
  if (resp != AxiRespSlvErr) fail($sformatf("write of unmapped 0x01E answered %0d", resp));

  // the status table and the read-only registers take writes with OKAY
  for (int slot = 0; slot < 64; slot += 21) begin
    read_entry(slot, entry_old);
    for (int w = 0; w < 4; w++) begin
      axil_write(RegStatusTable + 12'(16 * slot + 4 * w), 32'hFFFF_FFFF, resp, taken);
      if (resp != AxiRespOkay)
        fail($sformatf("write of status entry %0d word %0d answered %0d", slot, w, resp));
    end
    read_entry(slot, entry_new);
    if (entry_new != entry_old) fail($sformatf("a write changed status entry %0d", slot));
  end
  axil_write(RegConfig, 32'h0, resp, taken);
  if (resp != AxiRespOkay) fail($sformatf("write of CONFIG answered %0d", resp));
  reg_expect(RegConfig, {8'd54, 8'd32, 8'd64, 8'(Dim)});

  // doorbells take bits 6:0 only
  reg_write(RegRingTail, 32'hFFFF_FF81);
  reg_expect(RegRingTail, 32'h1);
  expect_doorbell_error("tail with upper bits set", 0);
  reg_write(RegRingHead, 32'hABCD_EF81);
  reg_expect(RegRingHead, 32'h1);
  expect_doorbell_error("head with upper bits set", 0);
  reg_write(RegRingTail, 32'h8000_0000);
  reg_expect(RegRingTail, 32'h1);
  expect_doorbell_error("tail moved back in bits 6:0");
  reg_write(RegRingTail, 32'h0000_0142);
  reg_expect(RegRingTail, 32'h1);
  expect_doorbell_error("tail overflow in bits 6:0");

  head_seen      = 7'd1;
  head_last_same = vif.cycle;
  sw_tail        = 7'd1;
  staged_tail    = 7'd1;
  tracker_on     = 1;
  engine_start(16'h0000);
  submit(make_gemm(Dim + 1, Dim + 2, 40));
  wait_retired();
endtask

// ============================================================================
// Reads in the cycles around a retirement
// ============================================================================
// A read returns the value of the cycle before its handshake. Registers
// change in the retire cycle S and the entry one cycle earlier, so a
// register read is new from S + 1 and an entry read from S.
task automatic sweep_read_at_retire(input string what, input logic [11:0] addr, input bit entry);
  cmx_desc_t              desc;
  logic            [31:0] old_value;
  logic            [31:0] value;
  logic            [31:0] expected;
  logic            [ 1:0] resp;
  logic            [11:0] where;
  longint unsigned        start;
  longint unsigned        seen;
  longint unsigned        taken;
  longint                 delta;
  int                     new_from;
  int                     slot;
  int                     code;
  int unsigned            wait_count;
  bit                     is_new;
  bit                     hit_old;
  bit                     hit_new;

  new_from   = entry ? 0 : 1;
  wait_count = 0;
  delta      = -100;
  hit_old    = 0;
  hit_new    = 0;
  while (delta < new_from + 2 && wait_count < 60) begin
    tracker_pause();
    slot  = int'(staged_tail[5:0]);
    where = entry ? RegStatusTable + 12'(16 * slot) : addr;
    reg_write(RegIntStatus, 32'hF);
    reg_read(where, old_value);

    // the code alternates, so that the old and the new entry differ
    desc = base_gemm();
    code = (old_value[7:0] == 8'(ST_BAD_OPCODE)) ? ST_BAD_DIM : ST_BAD_OPCODE;
    if (code == ST_BAD_OPCODE) desc.opcode = 4'd0;
    else desc.w2.gemm.k = 17'd0;
    stage(desc, code);
    doorbell(start, 0);
    seen = 0;
    fork
      wait_irq(seen, 500);
      begin
        wait_cycles(wait_count);
        axil_read(where, value, resp, taken, 0);
      end
    join
    delta = longint'(taken) - longint'(seen);

    case (addr)
      RegRingHead: expected = 32'(7'(old_value[6:0] + 1));
      RegIntStatus: expected = 32'h2;
      default: expected = old_value + 1;
    endcase
    is_new = entry ? value[7:0] == 8'(code) : value == expected;
    if (delta >= new_from && !is_new)
      fail($sformatf(
           "%s read %0d cycles from S gave 0x%08x, expected the new value", what, delta, value));
    if (delta < new_from && value != old_value)
      fail($sformatf(
           "%s read %0d cycles from S gave 0x%08x, expected the old 0x%08x",
           what,
           delta,
           value,
           old_value
           ));
    if (delta == new_from) hit_new = 1;
    if (delta == new_from - 1) hit_old = 1;

    tracker_on = 1;
    wait_retired();
    if (delta < -8) wait_count += 4;
    else wait_count++;
  end
  if (!hit_old || !hit_new) fail($sformatf("%s sweep missed the cycles around S", what));
endtask

task automatic test_spec_read_update();
  engine_start(16'h0000, 4'b0010);
  ring_only = 1;
  sweep_read_at_retire("RING_HEAD", RegRingHead, 0);
  sweep_read_at_retire("INT_STATUS", RegIntStatus, 0);
  sweep_read_at_retire("CNT_COMMANDS", RegCntCommands, 0);
  sweep_read_at_retire("CNT_ERRORS", RegCntErrors, 0);
  sweep_read_at_retire("status entry", RegStatusTable, 1);
  ring_only = 0;
  reg_write(RegIntEnable, 32'h0);
  clear_interrupts();
  submit(make_gemm(Dim, Dim + 1, 48));
  wait_retired();
  declare_checked(1, 0);
endtask

// ============================================================================
// ENABLE written in the cycles around ABORT_DONE
// ============================================================================
task automatic test_spec_enable_abort_done();
  logic            [31:0] value;
  logic            [ 1:0] resp;
  longint unsigned        abort_taken;
  longint unsigned        done;
  longint unsigned        taken;
  bit                     hit_same;
  bit                     hit_after;

  declare_checked(1, 0);
  engine_start(16'h0000, 4'b0100);
  wait_idle();
  hit_same  = 0;
  hit_after = 0;
  for (int gap = 0; gap < 6; gap++) begin
    clear_interrupts();
    done = 0;
    fork
      wait_irq(done, 300);
      begin
        abort_write(abort_taken);
        axil_write(RegCtrl, 32'h1, resp, taken, gap);
      end
    join
    reg_read(RegCtrl, value);
    $display("SPEC ENABLE write %0d cycles from ABORT_DONE, ENABLE %0d",
             longint'(taken) - longint'(done), value[0]);
    if (done == 0) fail("ABORT_DONE was never seen");
    else if (taken <= done && value[0])
      fail($sformatf("ENABLE taken %0d cycles before ABORT_DONE", done - taken));
    else if (taken > done && !value[0])
      fail($sformatf("ENABLE ignored %0d cycles after ABORT_DONE", taken - done));
    if (taken == done) hit_same = 1;
    if (taken == done + 1) hit_after = 1;
    reg_write(RegCtrl, 32'h0);
    wait_idle();
  end
  if (!hit_same || !hit_after) fail("ENABLE sweep missed the ABORT_DONE cycle");
  clear_interrupts();
  reg_write(RegCtrl, 32'h1);
  submit(make_gemm(Dim + 2, Dim, 40));
  wait_retired();
endtask

// ============================================================================
// Entries, interrupts and counters of aborted commands
// ============================================================================
task automatic expect_abort_counts(input string what, input int slot,
                                   input logic [31:0] counts_old[8], input bit started,
                                   input bit irq_en);
  logic [ 31:0] counts_new[8];
  logic [127:0] entry;
  logic [ 31:0] status;
  logic [  3:0] expected;

  read_entry(slot, entry);
  read_counters(counts_new);
  reg_read(RegIntStatus, status);
  $display("SPEC %s: %s", what, entry_text(entry));

  expected = 4'b0110 | 4'(started && irq_en);
  if (status[3:0] != expected)
    fail($sformatf("%s: INT_STATUS 0x%x, expected 0x%x", what, status[3:0], expected));
  if (entry[7:0] != 8'(ST_ABORTED)) fail($sformatf("%s: entry %s", what, entry_text(entry)));
  if (!started && entry[127:8] != '0)
    fail($sformatf("%s: counts or flags before validation: %s", what, entry_text(entry)));
  if (started) begin
    if (entry[31:16] > exp_entry[slot][31:16] || entry[63:32] > exp_entry[slot][63:32] ||
        entry[95:64] > exp_entry[slot][95:64] || entry[127:96] > exp_entry[slot][127:96])
      fail($sformatf("%s: counts above the complete command's %s", what, entry_text(exp_entry[slot])
           ));
  end
  if (counts_new[0] != counts_old[0] + 1)
    fail($sformatf("%s: CNT_COMMANDS did not count it", what));
  if (counts_new[1] != counts_old[1] + 1) fail($sformatf("%s: CNT_ERRORS did not count it", what));
  if (counts_new[2] != counts_old[2] + entry[63:32]) fail($sformatf("%s: CNT_NANS off", what));
  if (counts_new[3] != counts_old[3] + entry[95:64])
    fail($sformatf("%s: CNT_SUBNORMALS off", what));
  if (counts_new[4] != counts_old[4] + entry[127:96])
    fail($sformatf("%s: CNT_SATURATIONS off", what));
  if (counts_new[5] != counts_old[5] + 32'(entry[31:16]))
    fail($sformatf("%s: CNT_SUPPRESSED off", what));
endtask

task automatic test_spec_abort_counts();
  cmx_desc_t              desc;
  logic            [31:0] counts_old[8];
  logic            [31:0] counts_new[8];
  logic            [31:0] status;
  longint unsigned        taken;
  longint unsigned        done;
  int                     slot;

  declare_checked(1, 0);
  engine_start(16'h0000, 4'b0100);

  // aborted while it computes, with NaN and subnormal operands
  read_counters(counts_old);
  clear_interrupts();
  slot = int'(staged_tail[5:0]);
  desc = make_gemm(2 * Dim, 2 * Dim, 512, IN_E4_E4, OUT_FP32, 30, 40);
  desc.irq_en = 1'b1;
  stage(desc);
  doorbell(taken, 0);
  wait_operand_reads(24);
  abort_write(taken);
  await_abort_done(done, 1000);
  wait_retired();
  expect_abort_counts("abort while computing", slot, counts_old, 1, 1);
  resume_after_abort(0);

  // aborted while its descriptor read is held
  read_counters(counts_old);
  clear_interrupts();
  vif.hold_a = 1'b1;
  slot = int'(staged_tail[5:0]);
  desc = make_gemm(Dim, Dim, 64);
  desc.irq_en = 1'b1;
  stage(desc);
  doorbell(taken, 0);
  wait_stalled_request(0);
  abort_write(taken);
  wait_cycles(10);
  vif.hold_a = 1'b0;
  await_abort_done(done, 1000);
  wait_retired();
  expect_abort_counts("abort before validation", slot, counts_old, 0, 1);
  resume_after_abort(0);

  // abort with no command accepted
  wait_idle();
  read_counters(counts_old);
  clear_interrupts();
  abort_write(taken);
  await_abort_done(done, 1000);
  wait_cycles(10);
  read_counters(counts_new);
  reg_read(RegIntStatus, status);
  if (status[3:0] != 4'h4) fail($sformatf("idle abort: INT_STATUS 0x%x", status[3:0]));
  for (int i = 0; i < 8; i++)
    if (counts_new[i] != counts_old[i]) fail($sformatf("idle abort changed counter %0d", i));
  resume_after_abort(0);

  submit(make_gemm(Dim + 1, Dim, 40));
  wait_retired();
endtask

// ============================================================================
// Next slot behind a malformed head, and the budget from each start
// ============================================================================
task automatic test_spec_malformed_prefetch();
  cmx_desc_t             desc;
  cmx_desc_t             bad      [$];
  int                    codes    [$];
  int                    slots    [$];
  longint unsigned       read_at  [$];
  longint unsigned       seen     [$];
  longint unsigned       start;
  longint unsigned       stamp;
  longint unsigned       prev;
  logic            [1:0] resp;
  longint unsigned       taken;
  int                    first;
  int                    bad_slot;

  declare_checked(2, 0);
  engine_start(16'h0000, 4'b0010);
  vif.rd_latency = 4;
  vif.stall_a_pct = 0;
  vif.stall_b_pct = 0;

  desc = base_gemm();
  desc.opcode = 4'd0;
  bad.push_back(desc);
  codes.push_back(ST_BAD_OPCODE);
  desc = base_gemm();
  desc.w2.gemm.k = 17'd0;
  bad.push_back(desc);
  codes.push_back(ST_BAD_DIM);
  bad.push_back(base_gemm());
  codes.push_back(ST_DESC_READ_ERROR);
  desc = base_gemm();
  desc.c_base = 16'h0203;
  bad.push_back(desc);
  codes.push_back(ST_BAD_OVERLAP);

  // four malformed heads in a row, then a command that runs
  first = int'(staged_tail[5:0]);
  foreach (bad[i]) begin
    slots.push_back(int'(staged_tail[5:0]));
    if (codes[i] == ST_DESC_READ_ERROR) bad_slot = int'(ring_base) + slots[i];
    stage(bad[i], codes[i]);
  end
  slots.push_back(int'(staged_tail[5:0]));
  stage(make_gemm(Dim, Dim + 1, 40));
  cmx_spad_set_bad(bad_slot, 1);
  foreach (slots[i]) read_at.push_back(0);

  ring_only = 1;
  fork
    begin
      while (read_at[slots.size()-1] == 0) begin
        @(posedge vif.clk);
        foreach (slots[i])
        if (read_at[i] == 0 && vif.rd_a_req_valid && vif.rd_a_req.addr == ring_base + 16'(slots[i]))
          read_at[i] = vif.cycle;
      end
    end
    begin
      doorbell(start, 0);
      foreach (bad[i]) begin
        wait_irq(stamp, 200);
        seen.push_back(stamp);
        if (i == bad.size() - 1) ring_only = 0;
        axil_write(RegIntStatus, 32'h2, resp, taken, 0);
      end
    end
  join
  wait_retired();
  cmx_spad_set_bad(bad_slot, 0);

  prev = start;
  foreach (seen[i]) begin
    $display("SPEC %s retired %0d cycles after reaching the head, next slot read %0d cycles from S",
             code_name(codes[i]), seen[i] - prev, longint'(read_at[i+1]) - longint'(seen[i]));
    if (seen[i] - prev > 16)
      fail($sformatf(
           "%s retired %0d cycles after reaching the head", code_name(codes[i]), seen[i] - prev));
    if (read_at[i+1] < seen[i])
      fail($sformatf(
           "slot after %s read %0d cycles before its retirement",
           code_name(
               codes[i]
           ),
           seen[i] - read_at[i+1]
           ));
    prev = seen[i];
  end

  // warm start behind a data command: S of the data command is its CMD_DONE
  reg_write(RegIntEnable, 32'h3);
  clear_interrupts();
  desc = make_gemm(Dim, Dim, 64);
  desc.irq_en = 1'b1;
  stage(desc);
  stage(bad[0], codes[0]);
  doorbell(start, 0);
  wait_irq(prev, 20000);
  axil_write(RegIntStatus, 32'h3, resp, taken, 0);
  wait_irq(stamp, 200);
  $display("SPEC warm %s retired at most %0d cycles after reaching the head", code_name(codes[0]),
           stamp - prev);
  if (stamp - prev > 16) fail($sformatf("warm report after %0d cycles", stamp - prev));
  wait_retired();
  reg_write(RegIntEnable, 32'h0);
  clear_interrupts();
endtask

// ============================================================================
// Ring slots rewritten while the engine runs
// ============================================================================
task automatic test_spec_slot_rewrite();
  cmx_desc_t       desc;
  longint unsigned taken;
  int              run_slot;
  int              next_slot;
  int              far_slot;
  int unsigned     next_reads;
  int unsigned     far_reads;

  declare_checked(3, 0);
  engine_start(16'h0000);
  run_slot = int'(staged_tail[5:0]);
  stage(make_gemm(2 * Dim, 2 * Dim, 512));
  next_slot = int'(staged_tail[5:0]);
  stage(make_gemm(Dim, Dim + 1, 40));
  far_slot = int'(staged_tail[5:0]);
  stage(make_gemm(Dim + 1, Dim, 48));
  next_reads = desc_reads[next_slot];
  far_reads  = desc_reads[far_slot];
  doorbell(taken, 0);

  // the slot after the running head is read, the one after it is not
  while (desc_reads[next_slot] == next_reads && head_seen == 7'(run_slot)) @(posedge vif.clk);
  if (desc_reads[next_slot] == next_reads) fail("the next slot was not read while the head ran");
  if (desc_reads[far_slot] != far_reads) fail("a slot two past the head was read");

  // The model takes both slots as read, then software rewrites them. The
  // next slot must run what was read, the far one its new contents.
  ensure_exec(run_slot);
  ensure_exec(next_slot);
  desc = make_gemm(Dim + 2, Dim, 32, IN_I8_I8, OUT_BF16);
  cmx_spad_poke(int'(ring_base) + next_slot, desc);
  desc = make_gemm(Dim, Dim + 2, 56);
  cmx_spad_poke(int'(ring_base) + far_slot, desc);
  wait_retired();
endtask

// ============================================================================
// Read responses that answer no read
// ============================================================================
task automatic test_spec_stray_response();
  longint unsigned taken;
  int              slot;
  int unsigned     reads_before;

  declare_checked(5, 0);
  engine_start(16'h0000);

  // idle engine
  raise_stray(1, 0);
  raise_stray(0, 1);
  submit(make_gemm(Dim + 1, Dim + 2, 40));
  wait_retired();
  expect_strays(1, 1);

  // descriptor read presented and held, no read open
  vif.hold_a = 1'b1;
  submit(make_gemm(Dim, Dim, 64));
  wait_stalled_request(0);
  if (vif.open_a != 0) fail("a read is open on port A");
  raise_stray(1, 0);
  wait_cycles(3);
  raise_stray(1, 0);
  vif.hold_a = 1'b0;
  wait_retired();
  expect_strays(3, 1);

  // operand read presented and held on port B, no read open
  vif.hold_b = 1'b1;
  submit(make_gemm(2 * Dim, Dim, 64));
  wait_stalled_request(1);
  if (vif.open_b != 0) fail("a read is open on port B");
  raise_stray(0, 1);
  vif.hold_b = 1'b0;
  wait_retired();
  expect_strays(3, 2);

  // a scratchpad that answers a read from before a reset in the first cycle after it
  vif.rd_latency = 20;
  slot           = int'(staged_tail[5:0]);
  reads_before   = desc_reads[slot];
  submit(make_gemm(Dim, Dim, 64));
  while (desc_reads[slot] == reads_before) @(posedge vif.clk);
  wait_cycles(3);
  pulse_reset(1);
  raise_stray(1, 1);
  vif.rd_latency = 4;
  tracker_on     = 1;
  engine_start(16'h0000);
  submit(make_gemm(2 * Dim + 1, Dim + 1, 64));
  wait_retired();
  compare_results();
  submit(make_gemm(Dim, 2 * Dim, 40));
  wait_retired();
  expect_strays(1, 1);
endtask

// ============================================================================
// Stray responses through aborts
// ============================================================================
// Both ports carry a stray response in every cycle without an open read,
// through six aborts at growing depths of a command, flush cycles included
task automatic test_spec_stray_abort();
  longint unsigned taken;
  longint unsigned done;
  int              slot;

  declare_checked(6, 0);
  engine_start(16'h0000, 4'b0100);
  vif.stray_a <= 1'b1;
  vif.stray_b <= 1'b1;

  for (int round = 0; round < 6; round++) begin
    slot = int'(staged_tail[5:0]);
    submit(make_gemm(2 * Dim, 2 * Dim, 256));
    wait_operand_reads(5 * round + 1);
    abort_write(taken);
    await_abort_done(done, 2000);
    resume_after_abort();
    submit(make_gemm(Dim + 1, Dim + 2, 40));
    wait_retired();
    if (dut_code[slot] != ST_ABORTED)
      fail($sformatf("round %0d: slot %0d retired %s", round, slot, code_name(dut_code[slot])));
  end

  vif.stray_a <= 1'b0;
  vif.stray_b <= 1'b0;
  if (vif.strays_a == 0 || vif.strays_b == 0) fail("no stray response was presented");
  result_note = $sformatf(" stray responses A %0d, B %0d", vif.strays_a, vif.strays_b);
endtask

// ============================================================================
// Head 0x40 on an empty ring
// ============================================================================
// Every slot holds a valid descriptor from before, so a head of 0x40 taken on
// the empty ring would run all 64 of them
task automatic test_spec_head_wrap();
  cmx_desc_t       stale;
  logic     [ 1:0] resp;
  longint unsigned taken;
  int unsigned     reads_before;
  int unsigned     reads_after;

  declare_checked(1, 0);
  engine_start(16'h0000);
  stale = make_gemm(Dim, Dim, 32);
  for (int slot = 0; slot < RingSlots; slot++) cmx_spad_poke(int'(ring_base) + slot, stale);

  reg_write(RegCtrl, 32'h0);
  wait_idle();
  axil_write(RegRingHead, 32'h40, resp, taken, 0);
  reg_expect(RegRingHead, 32'h0);
  expect_doorbell_error("head 0x40 on an empty ring");

  // enabled again, no slot is read
  reads_before = desc_reads.sum();
  reg_write(RegCtrl, 32'h1);
  wait_cycles(200);
  reads_after = desc_reads.sum();
  if (reads_after != reads_before)
    fail($sformatf("%0d stale slots were read", reads_after - reads_before));
  reg_expect(RegRingHead, 32'h0);
  reg_expect(RegRingTail, 32'h0);

  // the ring still runs
  submit(make_gemm(Dim + 1, Dim, 40));
  wait_retired();
endtask
