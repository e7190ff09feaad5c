// ============================================================================
// tests_errors.svh : faults, abort, reset, doorbell and counter tests
// ============================================================================

// ============================================================================
// Port watch
// ============================================================================
bit              watch_on;
longint unsigned watch_desc_cycle;
longint unsigned watch_operand_cycle;
int unsigned     watch_forbidden;
longint          forbid_lo       [$];
longint          forbid_hi       [$];

function automatic bit forbidden(input logic valid, input logic [15:0] addr);
  if (!valid || in_ring(addr)) return 0;
  foreach (forbid_lo[i])
    if (longint'(addr) >= forbid_lo[i] && longint'(addr) < forbid_hi[i]) return 1;
  return 0;
endfunction

// First descriptor read, first operand or parameter read, and reads of
// addresses that no running command may touch
task automatic watch_ports();
  while (watch_on) begin
    @(posedge vif.clk);
    if (!vif.in_reset) begin
      if (vif.rd_a_req_valid && in_ring(vif.rd_a_req.addr) && watch_desc_cycle == 0)
        watch_desc_cycle = vif.cycle;
      if ((vif.rd_b_req_valid || (vif.rd_a_req_valid && !in_ring(vif.rd_a_req.addr))) &&
          watch_operand_cycle == 0)
        watch_operand_cycle = vif.cycle;
      if (forbidden(vif.rd_a_req_valid, vif.rd_a_req.addr) ||
          forbidden(vif.rd_b_req_valid, vif.rd_b_req.addr))
        watch_forbidden++;
    end
  end
endtask

task automatic watch_start();
  watch_desc_cycle    = 0;
  watch_operand_cycle = 0;
  if (watch_on) return;
  watch_on = 1;
  fork
    watch_ports();
  join_none
endtask

task automatic watch_stop();
  watch_on = 0;
  @(posedge vif.clk);
endtask

// Reads the head directly, because the tracker may lag
task automatic head_now(output logic [6:0] head);
  logic [31:0] value;
  reg_read(RegRingHead, value);
  head = value[6:0];
endtask

function automatic int unsigned m_tiles(input cmx_desc_t desc);
  return int'(ceil_div(desc.m, Dim));
endfunction

function automatic int unsigned n_tiles(input cmx_desc_t desc);
  return int'(ceil_div(desc.n, Dim));
endfunction

// ============================================================================
// Validation precedence and report time
// ============================================================================
task automatic test_err_precedence();
  cmx_desc_t       bad       [$];
  int              codes     [$];
  string           names     [$];
  cmx_desc_t       desc;
  cmx_desc_t       running;
  logic    [255:0] bits;
  longint unsigned taken;
  longint unsigned seen;
  longint unsigned earliest;
  longint unsigned worst_cold = 0;
  longint unsigned worst_warm = 0;
  longint unsigned read_delay;
  int              slot_run;
  int              slot_bad;
  int unsigned     reads_before;
  int unsigned     writes_start;
  bit              prefetched;

  // one code each
  desc = base_gemm();
  desc.opcode = 4'd0;
  bad.push_back(desc);
  codes.push_back(ST_BAD_OPCODE);
  names.push_back("opcode");
  desc = base_gemm();
  desc.in_fmt = 2'd3;
  bad.push_back(desc);
  codes.push_back(ST_BAD_FORMAT);
  names.push_back("format");
  bits = base_gemm();
  bits[96] = 1'b1;
  bad.push_back(cmx_desc_t'(bits));
  codes.push_back(ST_BAD_RESERVED);
  names.push_back("reserved");
  desc = base_gemm();
  desc.w2.gemm.k = 17'd0;
  bad.push_back(desc);
  codes.push_back(ST_BAD_DIM);
  names.push_back("dimension");
  desc = base_gemm();
  desc.m = 13'd4096;
  desc.a_stride = 12'd4095;
  desc.c_base = 16'h0500;
  bad.push_back(desc);
  codes.push_back(ST_BAD_REGION);
  names.push_back("region");
  desc = base_gemm();
  desc.c_base = 16'h0203;
  bad.push_back(desc);
  codes.push_back(ST_BAD_OVERLAP);
  names.push_back("overlap");

  // adjacent pairs
  desc = base_gemm();
  desc.opcode = 4'd5;
  desc.in_fmt = 2'd3;
  bad.push_back(desc);
  codes.push_back(ST_BAD_OPCODE);
  names.push_back("opcode>format");
  bits = base_gemm();
  bits[96] = 1'b1;
  desc = cmx_desc_t'(bits);
  desc.in_fmt = 2'd3;
  bad.push_back(desc);
  codes.push_back(ST_BAD_FORMAT);
  names.push_back("format>reserved");
  bits = base_gemm();
  bits[96] = 1'b1;
  desc = cmx_desc_t'(bits);
  desc.w2.gemm.k = 17'd0;
  bad.push_back(desc);
  codes.push_back(ST_BAD_RESERVED);
  names.push_back("reserved>dimension");
  desc = base_gemm();
  desc.m = 13'd4097;
  desc.a_base = 16'hFFF0;
  bad.push_back(desc);
  codes.push_back(ST_BAD_DIM);
  names.push_back("dimension>region");
  desc = base_gemm();
  desc.c_base = 16'h0200;
  desc.c_stride = 12'd0;
  bad.push_back(desc);
  codes.push_back(ST_BAD_REGION);
  names.push_back("region>overlap");

  declare_checked(11, 0);
  engine_start(16'h0000, 4'b0010);
  alloc_range(16'h5000, 16'hE000);
  forbid_lo.push_back(16'h0040);
  forbid_hi.push_back(16'h5000);
  forbid_lo.push_back(16'hE000);
  forbid_hi.push_back(32'h10000);
  watch_forbidden = 0;

  // Cold: empty ring, read granted at once and answered in 4 cycles
  vif.rd_latency  = 4;
  vif.stall_a_pct = 0;
  vif.stall_b_pct = 0;
  ring_only       = 1;
  foreach (bad[i]) begin
    wait_cycles(10);
    stage(bad[i], codes[i]);
    watch_start();
    doorbell(taken, 0);
    wait_irq(seen, 200);
    read_delay = watch_desc_cycle - taken;
    $display("PRECEDENCE %-20s cold %0d cycles, descriptor read %0d cycles after the doorbell",
             names[i], seen - taken, read_delay);
    if (seen - taken > worst_cold) worst_cold = seen - taken;
    if (seen - taken > 16)
      fail($sformatf("%s: cold report after %0d cycles", names[i], seen - taken));
    if (watch_desc_cycle == 0 || read_delay > 2)
      fail($sformatf("%s: descriptor read %0d cycles after the doorbell", names[i], read_delay));
    reg_write(RegIntStatus, 32'h2);
    wait_retired();
  end
  ring_only = 0;

  // Warm: behind a running command under 20% read stalls, prefetched
  vif.stall_a_pct = 20;
  vif.stall_b_pct = 20;
  foreach (bad[i]) begin
    wait_cycles(10);
    slot_run = int'(staged_tail[5:0]);
    running  = make_gemm(Dim, Dim, 128);
    stage(running);
    slot_bad     = int'(staged_tail[5:0]);
    reads_before = desc_reads[slot_bad];
    stage(bad[i], codes[i]);
    writes_start = vif.writes;
    prefetched   = 0;
    doorbell(taken);
    fork
      wait_irq(seen, 50000);
      begin
        while (vif.writes - writes_start < write_beats(running)) @(posedge vif.clk);
        prefetched = desc_reads[slot_bad] != reads_before;
      end
    join
    wait_retired();
    earliest = retire_after[slot_run] + 1;
    $display("PRECEDENCE %-20s warm at most %0d cycles", names[i], seen - earliest);
    if (seen - earliest > worst_warm) worst_warm = seen - earliest;
    if (!prefetched) fail($sformatf("%s: not read before the running command ended", names[i]));
    if (seen < earliest || seen - earliest > 16)
      fail($sformatf("%s: warm report after %0d cycles", names[i], seen - earliest));
    reg_write(RegIntStatus, 32'h2);
  end
  watch_stop();
  if (watch_forbidden != 0)
    fail($sformatf("%0d cycles with a read of a malformed command's regions", watch_forbidden));
  forbid_lo.delete();
  forbid_hi.delete();
  result_note = $sformatf(" cold<=%0d warm<=%0d", worst_cold, worst_warm);
endtask

// ============================================================================
// Read errors with independent suppressed counts
// ============================================================================
typedef struct {
  int          slot;
  int          code;
  int unsigned tiles;
} fault_expect_t;

fault_expect_t fault_queue[$];
int            fault_beats[$];

function automatic longint a_beat(input cmx_desc_t desc, input longint row, input longint chunk);
  return longint'(desc.a_base) + row * desc.a_stride + chunk;
endfunction

function automatic longint b_beat(input cmx_desc_t desc, input longint k, input longint n0);
  return longint'(desc.b_base) + k * desc.b_stride + n0 / ((desc.in_fmt == IN_I8_I4) ? 64 : 32);
endfunction

// Tiles that read the B beat holding column n0
function automatic int unsigned b_beat_tiles(input cmx_desc_t desc, input longint n0);
  int unsigned per_beat;
  int unsigned tiles;
  per_beat = (desc.in_fmt == IN_I8_I4) ? 64 : 32;
  tiles    = 0;
  for (int t = 0; t < int'(n_tiles(desc)); t++)
    if ((t * Dim) / per_beat == n0 / per_beat) tiles++;
  return tiles * m_tiles(desc);
endfunction

task automatic submit_fault(input cmx_desc_t desc, input longint beat, input int unsigned tiles,
                            input bit ring_now = 1);
  fault_expect_t wanted;
  wanted.slot  = int'(staged_tail[5:0]);
  wanted.tiles = tiles;
  wanted.code  = (tiles == 0) ? ST_OK : ST_READ_ERROR;
  if (beat >= 0) begin
    cmx_spad_set_bad(int'(beat), 1);
    fault_beats.push_back(int'(beat));
  end
  fault_queue.push_back(wanted);
  if (ring_now) submit(desc, wanted.code);
  else stage(desc, wanted.code);
endtask

task automatic submit_desc_fault(input bit ring_now = 1);
  fault_expect_t wanted;
  wanted.slot  = int'(staged_tail[5:0]);
  wanted.tiles = 0;
  wanted.code  = ST_DESC_READ_ERROR;
  cmx_spad_set_bad(int'(ring_base) + wanted.slot, 1);
  fault_beats.push_back(int'(ring_base) + wanted.slot);
  fault_queue.push_back(wanted);
  if (ring_now) submit(make_gemm(Dim, Dim, 32), wanted.code);
  else stage(make_gemm(Dim, Dim, 32), wanted.code);
endtask

// Checks every entry against the counts of the test and returns their sum
task automatic check_faults(output longint unsigned suppressed);
  logic [31:0] word;
  wait_retired();
  suppressed = 0;
  foreach (fault_queue[i]) begin
    read_entry_word(fault_queue[i].slot, 0, word);
    if (int'(word[7:0]) != fault_queue[i].code || word[31:16] != 16'(fault_queue[i].tiles))
      fail($sformatf(
           "slot %0d: %s with %0d tiles suppressed, expected %s with %0d",
           fault_queue[i].slot,
           code_name(int'(word[7:0])),
           word[31:16],
           code_name(fault_queue[i].code),
           fault_queue[i].tiles
           ));
    if (word[8+FlagSuppressed] != (fault_queue[i].tiles != 0))
      fail($sformatf("slot %0d: SUPPRESSED flag %0b", fault_queue[i].slot,
                     word[8+FlagSuppressed]));
    suppressed += fault_queue[i].tiles;
  end
  fault_queue.delete();
  foreach (fault_beats[i]) cmx_spad_set_bad(fault_beats[i], 0);
  fault_beats.delete();
endtask

task automatic test_err_read_faults();
  cmx_desc_t       desc;
  logic     [31:0] value;
  longint unsigned suppressed;
  longint unsigned total = 0;
  longint unsigned taken;

  declare_checked(4, 3);
  engine_start(16'h0100);
  alloc_range(16'h0140, 16'hF000);

  // single faults, one command each
  desc = make_gemm(2 * Dim + 3, 2 * Dim + 1, 70);
  submit_fault(desc, a_beat(desc, Dim + 1, 1), n_tiles(desc));
  desc = make_gemm(2 * Dim, 3 * Dim, 64);
  submit_fault(desc, b_beat(desc, 17, Dim), b_beat_tiles(desc, Dim));
  desc = make_gemm(2 * Dim + 1, 2 * Dim, 40);
  submit_fault(desc, longint'(desc.p_base) + Dim / 4 + 1, m_tiles(desc));
  submit_desc_fault();
  submit(make_gemm(Dim + 2, Dim, 32));

  // last beat of the last tile, on A and on B
  desc = make_gemm(2 * Dim + 3, 2 * Dim + 2, 70);
  submit_fault(desc, a_beat(desc, desc.m - 1, a_row_beats(desc) - 1), n_tiles(desc));
  desc = make_gemm(2 * Dim + 3, 2 * Dim + 2, 70);
  submit_fault(desc, b_beat(desc, desc.w2.gemm.k - 1, 2 * Dim),
               b_beat_tiles(desc, 2 * Dim));
  desc = make_gemm(Dim, Dim - 1, 70);
  submit_fault(desc, a_beat(desc, Dim - 1, a_row_beats(desc) - 1), 1);
  check_faults(suppressed);
  total += suppressed;

  // N = 33 table at the scratchpad end, beats past it marked bad
  desc = make_gemm(Dim + 3, 33, 20);
  desc.p_base = 16'(SpadBeats - p_beats(desc));
  fill_params(desc);
  for (int beat = 0; beat < 8; beat++) begin
    cmx_spad_set_bad(beat, 1);
    fault_beats.push_back(beat);
  end
  submit_fault(desc, -1, 0);
  wait_retired();
  desc = make_gemm(Dim, 33, 24, IN_I8_I4, OUT_FP32);
  desc.p_base = 16'(SpadBeats - p_beats(desc));
  fill_params(desc);
  submit_fault(desc, -1, 0);
  check_faults(suppressed);
  total += suppressed;

  // back-to-back faults across format and NaN policy changes, under stalls
  vif.stall_a_pct  = 20;
  vif.stall_b_pct  = 20;
  vif.wr_stall_pct = 20;
  for (int round = 0; round < 2; round++) begin
    desc = make_gemm(2 * Dim + 1, Dim + 3, 48, IN_E4_E4, OUT_FP32, 30, 30);
    desc.nan_policy = 1'b0;
    submit_fault(desc, a_beat(desc, 0, 0), n_tiles(desc), 0);
    desc = make_gemm(Dim + 2, 2 * Dim + 1, 40, IN_I8_I8, OUT_I8);
    submit_fault(desc, b_beat(desc, 39, 0), b_beat_tiles(desc, 0), 0);
    desc = make_gemm(2 * Dim, 2 * Dim, 33, IN_E4_E4, OUT_BF16, 30, 30);
    desc.nan_policy = 1'b1;
    submit_fault(desc, longint'(desc.p_base), m_tiles(desc), 0);
    desc = make_gemm(Dim + 1, 3 * Dim, 40, IN_I8_I4, OUT_E4M3);
    submit_fault(desc, a_beat(desc, Dim, 0), n_tiles(desc), 0);
    submit_desc_fault(0);
    desc = make_gemm(Dim, Dim + 1, 32, IN_E4_E4, OUT_FP32, 30, 30);
    desc.nan_policy = 1'b1;
    submit_fault(desc, -1, 0, 0);
    desc = make_gemm(Dim + 3, Dim, 32);
    submit_fault(desc, -1, 0, 0);
    doorbell(taken);
    check_faults(suppressed);
    total += suppressed;
  end

  reg_read(RegCntSuppressed, value);
  if (longint'(value) != total)
    fail($sformatf("CNT_SUPPRESSED is %0d, expected %0d", value, total));
  result_note = $sformatf(" suppressed=%0d", total);
endtask

// ============================================================================
// Abort at chosen points
// ============================================================================
// Sweeps the abort from the doorbell to past the first operand read
task automatic abort_offsets();
  longint unsigned taken;
  longint unsigned start;
  longint unsigned done;
  logic      [6:0] head_before;
  int              slot;
  int unsigned     offset;
  int unsigned     extra;
  int              advanced;
  int              operand_offset;

  offset         = 0;
  extra          = 0;
  operand_offset = -1;
  while (extra < 3 && offset < 80) begin
    wait_cycles(20);
    head_before = head_seen;
    slot        = int'(staged_tail[5:0]);
    stage(make_gemm(2 * Dim, Dim + 2, 64));
    stage(make_gemm(Dim + 1, Dim, 40));
    watch_start();
    doorbell(start, 0);
    wait_cycles(offset);
    abort_write(taken);
    await_abort_done(done, 1000);
    if (done - taken > 300)
      fail($sformatf("offset %0d: ABORT_DONE after %0d cycles", offset, done - taken));
    wait_cycles(60);
    advanced = int'(7'(head_seen - head_before));
    if (watch_desc_cycle == 0 || taken < watch_desc_cycle) begin
      if (advanced != 0)
        fail($sformatf("offset %0d: abort before acceptance retired %0d commands", offset,
                       advanced));
    end else if (taken > watch_desc_cycle) begin
      if (advanced != 1 || dut_code[slot] != ST_ABORTED)
        fail($sformatf("offset %0d: %0d retired, slot %0d %s", offset, advanced, slot,
                       code_name(dut_code[slot])));
    end
    if (watch_operand_cycle != 0 && taken > watch_operand_cycle) begin
      if (operand_offset < 0) operand_offset = int'(offset);
      extra++;
    end
    resume_after_abort(0);
    wait_retired();
    compare_results();
    alloc_range(16'h0040, 16'hFFC0);
    offset++;
  end
  watch_stop();
  $display("ABORT offsets 0 to %0d, first abort after an operand read at offset %0d", offset - 1,
           operand_offset);
  if (operand_offset < 0) fail("the offset sweep did not reach the first operand read");
endtask

task automatic abort_compute_and_drain();
  cmx_desc_t       desc;
  longint unsigned taken;
  longint unsigned done;
  int unsigned     writes_start;
  int              slot;

  // during compute
  slot = int'(staged_tail[5:0]);
  desc = make_gemm(2 * Dim, 2 * Dim, 512);
  submit(desc);
  wait_operand_reads(64);
  abort_write(taken);
  await_abort_done(done, 1000);
  if (done - taken > 300) fail($sformatf("compute: ABORT_DONE after %0d cycles", done - taken));
  resume_after_abort(0);
  submit(make_gemm(Dim + 2, Dim + 1, 60));
  wait_retired();
  compare_results();
  if (dut_code[slot] != ST_ABORTED) fail($sformatf("compute: slot %0d retired %s", slot,
                                                   code_name(dut_code[slot])));

  // during the drain of the last tile, twice in a row
  vif.wr_stall_pct = 50;
  for (int round = 0; round < 2; round++) begin
    slot         = int'(staged_tail[5:0]);
    desc         = make_gemm(2 * Dim, Dim, 96);
    writes_start = vif.writes;
    submit(desc);
    while (vif.writes - writes_start < write_beats(desc) - Dim / 2) @(posedge vif.clk);
    abort_write(taken);
    await_abort_done(done, 1000);
    if (done - taken > 300) fail($sformatf("drain: ABORT_DONE after %0d cycles", done - taken));
    resume_after_abort(0);
    submit(make_gemm(Dim + 1, Dim + 2, 40));
    wait_retired();
    compare_results();
    if (dut_code[slot] != ST_ABORTED)
      fail($sformatf("drain: slot %0d retired %s", slot, code_name(dut_code[slot])));
  end
  vif.wr_stall_pct = 0;
endtask

// Aborts around the retirement of the first of two commands. The retire cycle
// is taken from the CMD_DONE interrupt of an identical calibration run.
task automatic abort_at_retire();
  cmx_desc_t       first;
  longint unsigned start;
  longint unsigned seen;
  longint unsigned taken;
  longint unsigned done;
  longint          latency;
  longint          delta;
  longint          write_lead;
  logic      [6:0] head_before;
  int              slot;
  int              advanced;
  int unsigned     wait_count;
  bit              hit[4];

  reg_write(RegIntEnable, 32'h1);
  first = make_gemm(2 * Dim, Dim + 2, 64);
  first.irq_en = 1'b1;
  stage(first);
  stage(make_gemm(Dim + 1, Dim, 40));
  doorbell(start, 0);
  wait_irq(seen, 20000);
  latency    = longint'(seen - start);
  write_lead = longint'(seen - last_write_cycle);
  $display("ABORT calibration: last write %0d cycles before CMD_DONE", write_lead);
  wait_retired();
  reg_write(RegIntStatus, 32'h1);
  reg_write(RegIntEnable, 32'h4);
  alloc_range(16'h0040, 16'hFFC0);

  hit = '{0, 0, 0, 0};
  wait_count = (latency > 14) ? int'(latency) - 14 : 0;
  delta = -20;
  while (delta < 3 && wait_count < latency + 20) begin
    wait_cycles(20);
    head_before = head_seen;
    slot  = int'(staged_tail[5:0]);
    first = make_gemm(2 * Dim, Dim + 2, 64);
    first.irq_en = 1'b1;
    stage(first);
    stage(make_gemm(Dim + 1, Dim, 40));
    doorbell(start, 0);
    wait_cycles(wait_count);
    abort_write(taken);
    await_abort_done(done, 1000);
    delta = longint'(taken - start) - latency;
    wait_cycles(60);
    advanced = int'(7'(head_seen - head_before));
    $display("ABORT retire delta %0d: %0d retired, first %s", delta, advanced,
             code_name(dut_code[slot]));
    if (done - taken > 300) fail($sformatf("ABORT_DONE after %0d cycles", done - taken));
    // Interface section 11: up to the last write the command is aborted,
    // after it the command keeps its status, and from the cycle the head
    // shows the retirement the prefetched command has been accepted.
    if (delta <= -write_lead) begin
      hit[0] = 1;
      if (advanced != 1 || dut_code[slot] != ST_ABORTED)
        fail($sformatf("abort %0d cycles before retirement: %0d retired, first %s", -delta,
                       advanced, code_name(dut_code[slot])));
    end else if (delta < 0) begin
      hit[1] = 1;
      if (advanced != 1 || dut_code[slot] != ST_OK)
        fail($sformatf("abort %0d cycles before retirement, after the last write: %0d retired, %s",
                       -delta, advanced, code_name(dut_code[slot])));
    end else begin
      hit[delta == 0 ? 2 : 3] = 1;
      if (advanced != 2 || dut_code[slot] != ST_OK || dut_code[(slot+1)%64] != ST_ABORTED)
        fail($sformatf("abort %0d cycles after retirement: %0d retired, %s then %s", delta,
                       advanced, code_name(dut_code[slot]), code_name(dut_code[(slot+1)%64])));
    end
    resume_after_abort(0);
    wait_retired();
    compare_results();
    reg_write(RegIntStatus, 32'h1);
    alloc_range(16'h0040, 16'hFFC0);
    wait_count++;
  end
  if (!(hit[0] && hit[1] && hit[2] && hit[3])) fail("the retire sweep missed a case");
endtask

// Abort on an idle engine writes no status and presents nothing until ENABLE
task automatic abort_idle();
  logic     [31:0] saved [2][4];
  logic     [31:0] after;
  logic     [ 6:0] head;
  longint unsigned taken;
  longint unsigned done;
  longint unsigned start;
  int              slot;

  wait_retired();
  wait_idle();
  head_now(head);
  for (int s = 0; s < 2; s++)
    for (int w = 0; w < 4; w++) read_entry_word(int'(7'(head - s) & 7'h3F), w, saved[s][w]);
  clear_interrupts();
  abort_write(taken);
  await_abort_done(done, 1000);
  if (done - taken > 300) fail($sformatf("idle: ABORT_DONE after %0d cycles", done - taken));

  // a doorbell while ENABLE is clear must not start anything
  slot = int'(staged_tail[5:0]);
  stage(make_gemm(Dim, Dim + 1, 40));
  doorbell(start, 0);
  wait_cycles(200);
  reg_expect(RegRingHead, 32'(head));
  reg_expect(RegIntStatus, 32'h4);
  reg_expect(RegStatus, 32'h4);
  for (int s = 0; s < 2; s++)
    for (int w = 0; w < 4; w++) begin
      read_entry_word(int'(7'(head - s) & 7'h3F), w, after);
      if (after != saved[s][w])
        fail($sformatf("idle abort changed status entry %0d word %0d", int'(7'(head - s) & 7'h3F),
                       w));
    end
  resume_after_abort(0);
  wait_retired();
endtask

task automatic test_err_abort_points();
  engine_start(16'h0000, 4'b0100);
  abort_offsets();
  abort_compute_and_drain();
  abort_idle();

  // Each offset stages two commands and the second completes. The compute,
  // drain and idle aborts stage seven, of which four complete.
  declare_checked(4 + (staged_int - 7) / 2, 0);
endtask

task automatic test_err_abort_retire();
  engine_start(16'h0000, 4'b0100);
  abort_at_retire();

  // Each abort stages two commands and misses one of them
  declare_checked(2 + (staged_int - 2) / 2, 0);
endtask

// ============================================================================
// Doorbells and ring writes
// ============================================================================
task automatic expect_doorbell_error(input string what, input bit expected = 1);
  logic [31:0] value;
  reg_read(RegIntStatus, value);
  if (value[3] != expected)
    fail($sformatf("%s: DOORBELL_ERROR %0b, expected %0b", what, value[3], expected));
  reg_write(RegIntStatus, 32'h8);
endtask

task automatic test_err_doorbells();
  cmx_desc_t       skipped;
  logic     [31:0] value;
  logic     [ 6:0] head;
  logic     [ 1:0] resp;
  longint unsigned taken;

  declare_checked(5, 0);
  engine_start(16'h0000);

  // tail overflow on an empty ring
  axil_write(RegRingTail, 32'(7'(sw_tail + 65)), resp, taken, 0);
  reg_expect(RegRingTail, 32'(sw_tail));
  expect_doorbell_error("tail overflow");

  // tail backwards while commands run
  stage(make_gemm(2 * Dim, 2 * Dim, 512));
  stage(make_gemm(2 * Dim, 2 * Dim, 256));
  stage(make_gemm(Dim, Dim, 64));
  doorbell(taken, 0);
  wait_operand_reads(8);
  axil_write(RegRingTail, 32'(7'(sw_tail - 1)), resp, taken, 0);
  reg_expect(RegRingTail, 32'(sw_tail));
  expect_doorbell_error("tail backwards");

  // head writes while enabled and busy
  head_now(head);
  axil_write(RegRingHead, 32'(7'(head + 1)), resp, taken, 0);
  expect_doorbell_error("head while enabled");

  // head write while disabled but busy
  reg_write(RegCtrl, 32'h0);
  head_now(head);
  axil_write(RegRingHead, 32'(7'(head + 1)), resp, taken, 0);
  expect_doorbell_error("head while busy");

  // RING_BASE while enabled and while busy
  reg_write(RegCtrl, 32'h1);
  axil_write(RegRingBase, 32'h0000_0800, resp, taken, 0);
  expect_doorbell_error("base while enabled");
  reg_expect(RegRingBase, 32'h0);
  wait_retired();

  // head past the tail on an idle disabled engine
  reg_write(RegCtrl, 32'h0);
  wait_idle();
  axil_write(RegRingHead, 32'(7'(sw_tail + 1)), resp, taken, 0);
  reg_expect(RegRingHead, 32'(sw_tail));
  expect_doorbell_error("head past the tail");

  // a legal head move skips a queued command, which never runs
  tracker_on = 0;
  wait_cycles(10);
  skipped = make_gemm(Dim + 1, Dim + 1, 48);
  stage(skipped);
  stage(make_gemm(Dim, Dim + 2, 40));
  doorbell(taken, 0);
  head = 7'(head_seen + 1);
  axil_write(RegRingHead, 32'(head), resp, taken, 0);
  reg_expect(RegRingHead, 32'(head));
  expect_doorbell_error("legal head move", 0);
  head_seen      = head;
  head_last_same = vif.cycle;
  tracker_on     = 1;
  reg_write(RegCtrl, 32'h1);
  wait_retired();
  if (cmx_model_compare(int'(skipped.c_base), int'(c_end(skipped))) != 0)
    fail("the skipped command wrote results");

  // RING_BASE on an idle disabled engine is taken
  reg_write(RegCtrl, 32'h0);
  wait_idle();
  reg_write(RegRingBase, 32'h0000_0800);
  reg_expect(RegRingBase, 32'h0000_0800);
  expect_doorbell_error("base while idle", 0);
  reg_write(RegRingBase, 32'h0000_0000);
  reg_write(RegCtrl, 32'h1);
  submit(make_gemm(Dim, Dim, 32));
  wait_retired();
  reg_read(RegIntStatus, value);
  if (value[3]) fail("DOORBELL_ERROR set at the end");
endtask

// ============================================================================
// Reset at chosen points
// ============================================================================
// A read and a doorbell in the first cycle after release, then one command
task automatic after_reset(input string what);
  cmx_desc_t              desc;
  logic            [31:0] value;
  logic            [ 1:0] resp;
  longint unsigned        release_cycle;
  longint unsigned        read_taken;
  longint unsigned        write_taken;

  release_cycle = vif.cycle;
  if (vif.axil_rsp.b_valid || vif.axil_rsp.r_valid)
    fail($sformatf("%s: AXI4-Lite response valid right after reset", what));
  alloc_range(16'h0040, 16'hFFC0);
  desc = make_gemm(2 * Dim + 1, Dim + 1, 64);
  stage(desc);
  fork
    axil_read(RegStatus, value, resp, read_taken, 0);
    doorbell(write_taken, 0);
  join
  $display("RESET %s: read taken %0d, doorbell taken %0d cycles after release", what,
           read_taken - release_cycle, write_taken - release_cycle);
  if (resp != AxiRespOkay || value != 32'h4)
    fail($sformatf("%s: STATUS after reset 0x%08x resp %0d", what, value, resp));
  if (read_taken - release_cycle > 3 || write_taken - release_cycle > 3)
    fail($sformatf("%s: first access taken late", what));
  reg_expect(RegRingTail, 32'd1);
  reg_expect(RegRingHead, 32'd0);
  reg_expect(RegCtrl, 32'h0);
  tracker_on = 1;
  reg_write(RegCtrl, 32'h1);
  wait_retired();
  compare_results();
endtask

task automatic test_err_reset_points();
  cmx_desc_t             desc;
  int unsigned           ticket_w;
  int unsigned           ticket_r;
  int unsigned           writes_start;
  int unsigned           reads_before;
  int                    slot;

  declare_checked(5, 0);
  engine_start(16'h0000);

  // during compute
  submit(make_gemm(2 * Dim, 2 * Dim, 256));
  wait_operand_reads(32);
  pulse_reset(3);
  after_reset("compute");

  // during the drain of the last tile
  vif.wr_stall_pct = 40;
  desc = make_gemm(2 * Dim, Dim, 96);
  writes_start = vif.writes;
  submit(desc);
  while (vif.writes - writes_start < write_beats(desc) - Dim / 2) @(posedge vif.clk);
  pulse_reset(2);
  vif.wr_stall_pct = 0;
  after_reset("drain");

  // descriptor read presented and stalled
  vif.hold_a = 1'b1;
  submit(make_gemm(Dim, Dim, 64));
  wait_stalled_request(0);
  wait_cycles(2);
  pulse_reset(2);
  vif.hold_a = 1'b0;
  after_reset("stalled descriptor read");

  // descriptor read accepted, its response still due
  vif.rd_latency = 20;
  slot           = int'(staged_tail[5:0]);
  reads_before   = desc_reads[slot];
  submit(make_gemm(Dim, Dim, 64));
  while (desc_reads[slot] == reads_before) @(posedge vif.clk);
  wait_cycles(3);
  pulse_reset(1);
  vif.rd_latency = 4;
  after_reset("descriptor response due");

  // AXI4-Lite write and read accepted, responses held by the master
  submit(make_gemm(2 * Dim, 2 * Dim, 128));
  tracker_on = 0;
  wait_cycles(20);
  ticket_w = wr_ticket_next++;
  while (wr_ticket_serving != ticket_w) @(posedge vif.clk);
  ticket_r = rd_ticket_next++;
  while (rd_ticket_serving != ticket_r) @(posedge vif.clk);
  vif.aw_addr  <= RegIntEnable;
  vif.w_data   <= 32'hF;
  vif.w_strb   <= 4'hF;
  vif.aw_valid <= 1'b1;
  vif.w_valid  <= 1'b1;
  vif.b_ready  <= 1'b0;
  vif.ar_addr  <= RegId;
  vif.ar_valid <= 1'b1;
  vif.r_ready  <= 1'b0;
  fork
    begin
      do @(posedge vif.clk); while (!vif.axil_rsp.aw_ready);
      vif.aw_valid <= 1'b0;
      vif.w_valid  <= 1'b0;
    end
    begin
      do @(posedge vif.clk); while (!vif.axil_rsp.ar_ready);
      vif.ar_valid <= 1'b0;
    end
  join
  wait_cycles(3);
  if (!vif.axil_rsp.b_valid || !vif.axil_rsp.r_valid)
    fail("AXI4-Lite responses were not pending before the reset");
  pulse_reset(2);
  wr_ticket_serving++;
  rd_ticket_serving++;
  if (vif.irq) fail("irq set after reset");
  after_reset("AXI4-Lite responses pending");
  reg_expect(RegIntEnable, 32'h0);
endtask

// ============================================================================
// Coincident requests, swept cycle by cycle around a retirement
// ============================================================================
// The retire cycle is the cycle in which the irq output first shows the cause
// set by that retirement, because irq follows INT_STATUS without a register.
task automatic coincide_w1c();
  cmx_desc_t       desc;
  longint unsigned start;
  longint unsigned seen;
  longint unsigned taken;
  longint          delta;
  logic     [31:0] value;
  logic     [ 1:0] resp;
  int unsigned     wait_count;
  bit              hit_same;

  reg_write(RegIntEnable, 32'h1);
  desc = make_gemm(Dim, Dim + 1, 48);
  desc.irq_en = 1'b1;
  stage(desc);
  doorbell(start, 0);
  wait_irq(seen, 20000);
  wait_retired();
  reg_write(RegIntStatus, 32'h1);
  wait_count = (seen - start > 12) ? int'(seen - start) - 12 : 0;
  delta      = -20;
  hit_same   = 0;
  while (delta < 3 && wait_count < 400) begin
    wait_cycles(10);
    desc = make_gemm(Dim, Dim + 1, 48);
    desc.irq_en = 1'b1;
    stage(desc);
    doorbell(start, 0);
    seen = 0;
    fork
      wait_irq(seen, 3000);
      begin
        wait_cycles(wait_count);
        axil_write(RegIntStatus, 32'h1, resp, taken, 0);
      end
    join
    wait_retired();
    wait_cycles(4);
    reg_read(RegIntStatus, value);
    delta = (seen == 0) ? 0 : longint'(taken) - longint'(seen);
    if (delta == 0) hit_same = 1;
    if (seen == 0) fail("CMD_DONE was never seen set");
    else if (delta <= 0 && !value[0])
      fail($sformatf("W1C %0d cycles after the set cleared CMD_DONE", delta));
    else if (delta > 0 && value[0])
      fail($sformatf("W1C %0d cycles after the set left CMD_DONE", delta));
    reg_write(RegIntStatus, 32'h1);
    wait_count++;
  end
  if (!hit_same) fail("W1C sweep missed the set cycle");
endtask

task automatic coincide_tail();
  cmx_desc_t       first;
  cmx_desc_t       filler;
  longint unsigned start;
  longint unsigned seen;
  longint unsigned taken;
  longint          delta;
  logic     [31:0] value;
  logic     [ 1:0] resp;
  logic     [ 6:0] head;
  int unsigned     wait_count;
  bit              hit_same;

  reg_write(RegIntEnable, 32'h1);
  filler        = base_gemm();
  filler.opcode = 4'd0;
  wait_count    = 0;
  delta         = -20;
  hit_same      = 0;
  while (delta < 3 && wait_count < 400) begin
    wait_cycles(10);
    alloc_range(16'h0800, 16'hFFC0);
    head  = staged_tail;
    first = make_gemm(Dim, Dim + 1, 48);
    first.irq_en = 1'b1;
    stage(first);
    for (int i = 1; i < 64; i++) stage(filler, ST_BAD_OPCODE);
    doorbell(start, 0);
    seen = 0;
    fork
      wait_irq(seen, 3000);
      begin
        wait_cycles(wait_count);
        axil_write(RegRingTail, 32'(7'(head + 65)), resp, taken, 0);
      end
    join
    reg_read(RegRingTail, value);
    delta = longint'(taken) - longint'(seen);
    if (delta == 0) hit_same = 1;
    if (value[6:0] == 7'(head + 65)) begin
      // the first slot runs a second time
      staged_tail = 7'(head + 65);
      sw_tail     = staged_tail;
      intent_code[int'(head[5:0])] = -1;
      if (delta <= 0) fail($sformatf("RING_TAIL write %0d cycles from retirement was taken", delta));
      expect_doorbell_error("tail after retirement", 0);
    end else begin
      if (delta > 0)
        fail($sformatf("RING_TAIL write %0d cycles after retirement was ignored", delta));
      expect_doorbell_error("tail at retirement", 1);
    end
    if (delta < -8) wait_count += 4;
    else wait_count++;
    wait_retired();
    reg_write(RegIntStatus, 32'hF);
  end
  if (!hit_same) fail("RING_TAIL sweep missed the retire cycle");
endtask

// A data command writes its entry after its last write, a malformed one at once
task automatic coincide_entry_read(input bit data_command);
  cmx_desc_t       desc;
  longint unsigned start;
  longint unsigned seen;
  longint unsigned taken;
  longint          delta;
  longint          first_new;
  logic     [31:0] old_word;
  logic     [31:0] value;
  logic     [ 1:0] resp;
  int              slot;
  int              code;
  int              bad_beat;
  int unsigned     wait_count;

  reg_write(RegIntEnable, data_command ? 32'h1 : 32'h2);
  ring_only  = !data_command;
  first_new  = 1000;
  wait_count = 0;
  delta      = -100;
  bad_beat   = -1;
  while (delta < 2 && wait_count < 400) begin
    wait_cycles(10);
    alloc_range(16'h0800, 16'hFFC0);
    slot = int'(staged_tail[5:0]);
    read_entry_word(slot, 0, old_word);
    if (data_command) begin
      desc        = make_gemm(Dim, Dim, 32);
      desc.irq_en = 1'b1;
      bad_beat    = int'(a_beat(desc, 0, 0));
      cmx_spad_set_bad(bad_beat, 1);
      code = ST_READ_ERROR;
    end else begin
      desc = base_gemm();
      code = (old_word[7:0] == 8'(ST_BAD_OPCODE)) ? ST_BAD_DIM : ST_BAD_OPCODE;
      if (code == ST_BAD_OPCODE) desc.opcode = 4'd0;
      else desc.w2.gemm.k = 17'd0;
    end
    stage(desc, code);
    doorbell(start, 0);
    seen = 0;
    fork
      wait_irq(seen, 5000);
      begin
        wait_cycles(wait_count);
        axil_read(RegStatusTable + 12'(16 * slot), value, resp, taken, 0);
      end
    join
    delta = longint'(taken) - longint'(seen);
    if (old_word[7:0] == 8'(code)) begin
      $display("COINCIDE entry read at %0d skipped, the old entry has the same code", delta);
    end else if (value == old_word) begin
      if (delta >= 0) fail($sformatf("entry read %0d cycles after retirement is old", delta));
      if (first_new != 1000) fail($sformatf("entry read at %0d is old after a new one", delta));
    end else if (value[7:0] == 8'(code)) begin
      if (first_new == 1000) first_new = delta;
    end else begin
      fail($sformatf("entry read at %0d gave 0x%08x, neither old nor new", delta, value));
    end
    wait_retired();
    if (bad_beat >= 0) cmx_spad_set_bad(bad_beat, 0);
    reg_write(RegIntStatus, 32'h3);
    if (delta < -10) wait_count += 4;
    else wait_count++;
  end
  ring_only = 0;
  if (first_new == 1000 || first_new > 0) fail("status entry sweep found no new entry in time");
  $display("COINCIDE %s status entry new from %0d cycles before the head advance",
           data_command ? "data" : "malformed", -first_new);
endtask

task automatic coincide_enable_clear();
  cmx_desc_t       first;
  cmx_desc_t       fresh;
  longint unsigned start;
  longint unsigned seen;
  longint unsigned taken;
  longint          delta;
  logic     [ 1:0] resp;
  logic     [ 6:0] head_before;
  int              second;
  int unsigned     reads_before;
  int unsigned     wait_count;
  int              advanced;
  bit              hit_same;

  reg_write(RegIntEnable, 32'h1);
  first = make_gemm(Dim, Dim + 1, 48);
  first.irq_en = 1'b1;
  stage(first);
  stage(make_gemm(Dim, Dim, 32));
  doorbell(start, 0);
  wait_irq(seen, 20000);
  wait_retired();
  reg_write(RegIntStatus, 32'h1);
  wait_count = (seen - start > 10) ? int'(seen - start) - 10 : 0;
  delta      = -20;
  hit_same   = 0;
  while (delta < 3 && wait_count < 400) begin
    wait_cycles(10);
    alloc_range(16'h0040, 16'hFFC0);
    head_before = head_seen;
    first = make_gemm(Dim, Dim + 1, 48);
    first.irq_en = 1'b1;
    stage(first);
    second = int'(staged_tail[5:0]);
    stage(make_gemm(Dim, Dim, 32));
    doorbell(start, 0);
    seen = 0;
    fork
      wait_irq(seen, 3000);
      begin
        wait_cycles(wait_count);
        axil_write(RegCtrl, 32'h0, resp, taken, 0);
      end
    join
    delta = longint'(taken) - longint'(seen);
    if (delta == 0) hit_same = 1;
    wait_cycles(600);
    advanced = int'(7'(head_seen - head_before));
    // Interface section 11: a clear taken before the cycle the head shows the
    // retirement discards the prefetched descriptor
    if (delta < 0) begin
      if (advanced != 1)
        fail($sformatf("ENABLE cleared %0d cycles from retirement: %0d retired", delta, advanced));
      // a stale copy of the discarded descriptor would write the old region
      fresh = make_gemm(Dim + 1, Dim + 2, 40, IN_I8_I8, OUT_BF16);
      cmx_spad_poke(int'(ring_base) + second, fresh);
      intent_code[second] = -1;
      exec_done[second]   = 0;
      reads_before        = desc_reads[second];
      reg_write(RegCtrl, 32'h1);
      wait_retired();
      if (desc_reads[second] == reads_before)
        fail("the discarded descriptor was not read again after ENABLE");
    end else begin
      if (advanced != 2)
        fail($sformatf("ENABLE cleared %0d cycles after retirement: %0d retired", delta,
                       advanced));
      reg_write(RegCtrl, 32'h1);
      wait_retired();
    end
    reg_write(RegIntStatus, 32'h1);
    compare_results();
    wait_count++;
  end
  if (!hit_same) fail("ENABLE sweep missed the retire cycle");
endtask

task automatic test_err_coincident();
  engine_start(16'h0000);
  coincide_w1c();
  coincide_tail();
  coincide_entry_read(0);
  coincide_entry_read(1);
  reg_write(RegIntEnable, 32'h0);
  declare_checked(staged_int, staged_fp8);
endtask

task automatic test_err_enable_retire();
  engine_start(16'h0000);
  coincide_enable_clear();
  reg_write(RegIntEnable, 32'h0);

  // The second command of a pass may be rewritten with a BF16 output
  declare_checked(2 + (staged_int - 2) / 2, 0);
endtask

// ============================================================================
// Cumulative counters after a mixed run
// ============================================================================
task automatic test_err_counters();
  cmx_desc_t       desc;
  cmx_desc_t       data_desc[int];
  logic     [31:0] value;
  logic     [31:0] busy;
  longint unsigned start;
  longint unsigned read_cycle;
  longint unsigned sums[4];
  longint unsigned wavefronts;
  longint unsigned lower;
  longint unsigned upper;
  int              slots[$];
  int              bad_beat;
  int              count;

  declare_checked(4, 3);
  engine_start(16'h0000);
  vif.stall_a_pct = 10;
  vif.stall_b_pct = 10;

  // integer commands, some saturating
  for (int i = 0; i < 3; i++) begin
    slots.push_back(int'(staged_tail[5:0]));
    desc = make_gemm(Dim + i, 2 * Dim - i, 40 + 13 * i);
    data_desc[slots[$]] = desc;
    stage(desc);
  end
  slots.push_back(int'(staged_tail[5:0]));
  desc = make_gemm(33, Dim + 5, 1);
  set_params_const(desc, 32'h7FFF_FFFF, 16'sd1, 6'd0);
  data_desc[slots[$]] = desc;
  stage(desc);

  // FP8 with NaNs and subnormals under both policies
  for (int policy = 0; policy < 2; policy++) begin
    slots.push_back(int'(staged_tail[5:0]));
    desc = make_gemm(Dim + 3, Dim + 2, 64, IN_E4_E4, OUT_FP32, 20, 40);
    desc.nan_policy = 1'(policy);
    data_desc[slots[$]] = desc;
    stage(desc);
  end

  // a read error, two malformed descriptors and a descriptor read error
  slots.push_back(int'(staged_tail[5:0]));
  desc = make_gemm(2 * Dim, 2 * Dim, 50);
  bad_beat = int'(a_beat(desc, 1, 0));
  cmx_spad_set_bad(bad_beat, 1);
  data_desc[slots[$]] = desc;
  stage(desc, ST_READ_ERROR);
  desc = base_gemm();
  desc.opcode = 4'd0;
  slots.push_back(int'(staged_tail[5:0]));
  stage(desc, ST_BAD_OPCODE);
  desc = base_gemm();
  desc.w2.gemm.k = 17'd0;
  slots.push_back(int'(staged_tail[5:0]));
  stage(desc, ST_BAD_DIM);
  slots.push_back(int'(staged_tail[5:0]));
  cmx_spad_set_bad(int'(ring_base) + slots[$], 1);
  stage(make_gemm(Dim, Dim, 32), ST_DESC_READ_ERROR);

  // a last data command, so that the run ends on a write
  slots.push_back(int'(staged_tail[5:0]));
  desc = make_gemm(Dim + 1, Dim + 1, 64, IN_I8_I4, OUT_BF16);
  data_desc[slots[$]] = desc;
  stage(desc);

  watch_start();
  doorbell(start, 0);
  wait_retired();
  wait_idle();
  watch_stop();

  // expected sums from the entries the model computed
  sums       = '{0, 0, 0, 0};
  wavefronts = 0;
  foreach (slots[i]) begin
    sums[0] += exp_entry[slots[i]][31:16];
    sums[1] += exp_entry[slots[i]][63:32];
    sums[2] += exp_entry[slots[i]][95:64];
    sums[3] += exp_entry[slots[i]][127:96];
    if (data_desc.exists(slots[i]))
      wavefronts += longint'(m_tiles(data_desc[slots[i]])) * n_tiles(data_desc[slots[i]]) *
          k_total(data_desc[slots[i]]);
  end
  if (sums[0] == 0 || sums[1] == 0 || sums[2] == 0 || sums[3] == 0)
    fail("the mixed run did not exercise every count");

  reg_read(RegCntSuppressed, value);
  if (longint'(value) != sums[0]) fail($sformatf("CNT_SUPPRESSED %0d, expected %0d", value, sums[0]));
  reg_read(RegCntNans, value);
  if (longint'(value) != sums[1]) fail($sformatf("CNT_NANS %0d, expected %0d", value, sums[1]));
  reg_read(RegCntSubnormals, value);
  if (longint'(value) != sums[2]) fail($sformatf("CNT_SUBNORMALS %0d, expected %0d", value, sums[2]));
  reg_read(RegCntSaturations, value);
  if (longint'(value) != sums[3])
    fail($sformatf("CNT_SATURATIONS %0d, expected %0d", value, sums[3]));
  reg_read(RegCntWavefronts, value);
  if (longint'(value) != wavefronts)
    fail($sformatf("CNT_WAVEFRONTS %0d, expected %0d", value, wavefronts));
  reg_read(RegCntCommands, value);
  if (value != 32'(slots.size())) fail($sformatf("CNT_COMMANDS %0d, expected %0d", value,
                                                 slots.size()));
  reg_read(RegCntErrors, value);
  if (value != 32'd4) fail($sformatf("CNT_ERRORS %0d, expected 4", value));

  // BUSY covers every command from its descriptor read to its retirement
  read_cycle = vif.cycle;
  reg_read(RegCntBusyCycles, value);
  count = slots.size();
  lower = last_write_cycle - watch_desc_cycle - 2 * longint'(count);
  upper = read_cycle - start;
  $display("COUNTERS busy %0d in [%0d, %0d], wavefronts %0d", value, lower, upper, wavefronts);
  if (longint'(value) < lower || longint'(value) > upper)
    fail($sformatf("CNT_BUSY_CYCLES %0d outside [%0d, %0d]", value, lower, upper));

  // the counters hold while idle
  busy = value;
  wait_cycles(100);
  reg_expect(RegCntBusyCycles, busy);

  cmx_spad_set_bad(bad_beat, 0);
  cmx_spad_set_bad(int'(ring_base) + slots[9], 0);
  result_note = $sformatf(" busy=%0d wavefronts=%0d", busy, wavefronts);
endtask
