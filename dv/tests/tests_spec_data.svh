// ============================================================================
// tests_spec_data.svh : data-path outcomes at ports and shared regions
// ============================================================================

// ============================================================================
// Read responses with no read open
// ============================================================================
// Every cycle in which no read is open on a port carries a response with
// random data and error bit. The engine must ignore all of them.
task automatic test_rd_extra_rsp();
  int unsigned strays_idle_a;
  int unsigned strays_idle_b;
  int unsigned strays_busy_a;
  int unsigned strays_busy_b;
  int unsigned last_a;
  int unsigned last_b;
  bit          watching;

  engine_start(16'h0000);
  vif.stray_a <= 1'b1;
  vif.stray_b <= 1'b1;
  wait_cycles(40);
  strays_idle_a = vif.strays_a;
  strays_idle_b = vif.strays_b;

  // responses between and inside commands, some while a request waits
  strays_busy_a = 0;
  strays_busy_b = 0;
  watching = 1;
  fork
    begin
      last_a = vif.strays_a;
      last_b = vif.strays_b;
      while (watching) begin
        @(posedge vif.clk);
        if (head_seen != sw_tail) begin
          strays_busy_a += vif.strays_a - last_a;
          strays_busy_b += vif.strays_b - last_b;
        end
        last_a = vif.strays_a;
        last_b = vif.strays_b;
      end
    end
  join_none

  vif.stall_a_pct  = 20;
  vif.stall_b_pct  = 20;
  vif.wr_stall_pct = 20;
  submit(make_gemm(2 * Dim + 3, Dim + 1, 70));
  submit(make_gemm(Dim, 2 * Dim, 33, IN_E4_E4, OUT_FP32, 5, 20));
  wait_retired();
  submit(make_gemm(Dim - 1, Dim, 1));
  submit(make_conv(5, 6, 40, Dim + 2, 3, 3, 1, 1, 1, 1));
  submit(make_gemm(3 * Dim, Dim + 5, 64, IN_I8_I4, OUT_BF16));
  wait_retired();
  vif.stall_a_pct  = 0;
  vif.stall_b_pct  = 0;
  vif.wr_stall_pct = 0;
  submit(make_gemm(Dim + 1, Dim, 40));
  wait_retired();
  watching = 0;

  // and the engine still runs without them
  vif.stray_a <= 1'b0;
  vif.stray_b <= 1'b0;
  submit(make_gemm(Dim, Dim + 2, 24));
  wait_retired();

  if (strays_idle_a == 0 || strays_idle_b == 0)
    fail("no response was injected on an idle port");
  if (strays_busy_a == 0 || strays_busy_b == 0)
    fail($sformatf(
         "no response was injected while a command ran (port A %0d, port B %0d)",
         strays_busy_a,
         strays_busy_b
         ));
  result_note = $sformatf(
      " extra responses A %0d (%0d busy), B %0d (%0d busy)",
      vif.strays_a,
      strays_busy_a,
      vif.strays_b,
      strays_busy_b
  );
  declare_checked(staged_int, staged_fp8);
endtask

// ============================================================================
// Commands that read the results of earlier commands
// ============================================================================
// All commands are rung at once, so each descriptor is prefetched while the
// command that writes its operands still runs.
task automatic test_chain_reads();
  cmx_desc_t       first;
  cmx_desc_t       second;
  cmx_desc_t       third;
  cmx_desc_t       fourth;
  cmx_desc_t       fifth;
  longint unsigned taken;

  engine_start(16'h0000);
  vif.stall_a_pct  = 20;
  vif.stall_b_pct  = 20;
  vif.wr_stall_pct = 30;

  // C of the first is A of the second
  first = make_gemm(2 * Dim + 1, Dim + 3, 40);
  second = make_gemm(first.m, Dim + 1, first.n);
  second.a_base = first.c_base;
  second.a_stride = first.c_stride;

  // C of the second is B of the third, whose C is FP32
  third = make_gemm(Dim + 2, second.n, second.m, IN_I8_I8, OUT_FP32);
  third.b_base = second.c_base;
  third.b_stride = second.c_stride;

  // row 0 of C of the third is the parameter table of the fourth
  fourth = make_gemm(Dim, 2 * third.n, 20);
  fourth.p_base = third.c_base;

  // the fifth writes the result region of the first again
  fifth = make_gemm(first.m, first.n, 12);
  fifth.c_base = first.c_base;
  fifth.c_stride = first.c_stride;

  stage(first);
  stage(second);
  stage(third);
  stage(fourth);
  stage(fifth);
  doorbell(taken);
  wait_retired();

  // E4M3 results read back as E4M3 operands
  first = make_gemm(Dim + 3, 2 * Dim, 48, IN_E4_E4, OUT_E4M3, 0, 20);
  fp8_tame_params(first);
  second = make_gemm(Dim, first.n, first.m, IN_E4_E4, OUT_FP32, 0, 0);
  second.b_base = first.c_base;
  second.b_stride = first.c_stride;
  fp8_tame_params(second);
  third = make_gemm(first.m, Dim, first.n, IN_E4_E4, OUT_BF16, 0, 0);
  third.a_base = first.c_base;
  third.a_stride = first.c_stride;
  fp8_tame_params(third);
  stage(first);
  stage(second);
  stage(third);
  doorbell(taken);
  wait_retired();
  declare_checked(staged_int, staged_fp8);
endtask

// Parameters that keep an E4M3 result mostly finite and away from zero
function automatic void fp8_tame_params(input cmx_desc_t desc);
  param_t params[];
  params = new[desc.n];
  foreach (params[i]) begin
    params[i].bias  = int'($urandom_range(1 << 20, 0)) - (1 << 19);
    params[i].scale = shortint'($urandom_range(255, 1));
    params[i].shift = 6'($urandom_range(12, 6));
  end
  poke_params(desc.p_base, params);
endfunction

// ============================================================================
// Order of writes
// ============================================================================
// Tile index in loop order of a write, or -1 when it lies outside C
function automatic longint write_tile(input cmx_desc_t desc, input write_seen_t seen);
  longint offset;
  longint row;
  longint column;
  longint first_byte;
  if (longint'(seen.addr) < desc.c_base || longint'(seen.addr) >= c_end(desc)) return -1;
  offset = longint'(seen.addr) - desc.c_base;
  row    = offset / desc.c_stride;
  first_byte = 0;
  while (!seen.strb[first_byte]) first_byte++;
  column = ((offset % desc.c_stride) * 32 + first_byte) / out_bytes(desc.out_fmt);
  return (column / Dim) * ceil_div(desc.m, Dim) + row / Dim;
endfunction

// Beats that a command may read on each port
function automatic void readable_beats(input cmx_desc_t desc, ref bit port_a[int],
                                       ref bit port_b[int]);
  for (longint row = 0; row < a_rows(desc); row++) begin
    for (longint beat = 0; beat < a_row_beats(desc); beat++)
      port_a[int'(desc.a_base + row * desc.a_stride + beat)] = 1;
  end
  for (longint k = 0; k < k_total(desc); k++) begin
    for (longint beat = 0; beat < b_row_beats(desc); beat++)
      port_b[int'(desc.b_base + k * desc.b_stride + beat)] = 1;
  end
  for (longint beat = 0; beat < p_beats(desc); beat++) port_b[int'(desc.p_base + beat)] = 1;
endfunction

// Writes follow the tile loop and never mix tiles or commands, and every
// read is a ring slot or a beat of an operand of the commands
task automatic test_write_order();
  cmx_desc_t       descs     [$];
  cmx_desc_t       desc;
  longint          last_tile;
  longint          tile;
  int              last_command;
  int              command;
  int              tiles_seen[$];
  longint unsigned taken;
  longint          beat;

  engine_start(16'h0000);
  vif.stall_a_pct  = 15;
  vif.stall_b_pct  = 15;
  vif.wr_stall_pct = 40;
  write_log.delete();
  read_log_a.delete();
  read_log_b.delete();
  write_logging    = 1;

  // DIM 8 INT8 rows share beats, FP32 rows take several
  descs.push_back(make_gemm(3 * Dim + 2, 5 * Dim + 1, 20));
  descs.push_back(make_gemm(2 * Dim + 1, 2 * Dim + 3, 9, IN_I8_I8, OUT_FP32));
  descs.push_back(make_gemm(Dim + 4, 4 * Dim, 40, IN_I8_I8, OUT_BF16));
  descs.push_back(make_conv(6, 7, 20, 3 * Dim, 2, 2, 1, 1, 1, 0));

  foreach (descs[i]) stage(descs[i]);

  // suppressed tiles in the middle of a command
  desc = make_gemm(3 * Dim, 3 * Dim, 30);
  beat = longint'(desc.a_base) + Dim * desc.a_stride;
  cmx_spad_set_bad(int'(beat), 1);
  descs.push_back(desc);
  stage(desc, ST_READ_ERROR);
  descs.push_back(make_gemm(2 * Dim, Dim + 1, 16, IN_I8_I8, OUT_E4M3));
  stage(descs[$]);
  doorbell(taken);
  wait_retired();
  write_logging = 0;
  cmx_spad_set_bad(int'(beat), 0);

  last_command = 0;
  last_tile    = -1;
  foreach (descs[i]) tiles_seen.push_back(0);
  foreach (write_log[w]) begin
    command = -1;
    foreach (descs[i]) begin
      if (command < 0) begin
        tile = write_tile(descs[i], write_log[w]);
        if (tile >= 0) command = i;
      end
    end
    if (command < 0) begin
      fail($sformatf("write to 0x%04x belongs to no command", write_log[w].addr));
    end else if (command < last_command) begin
      fail($sformatf("write to 0x%04x of command %0d after a write of command %0d",
                     write_log[w].addr, command, last_command));
    end else begin
      if (command > last_command) last_tile = -1;
      if (tile < last_tile)
        fail($sformatf("command %0d: write of tile %0d in cycle %0d after a write of tile %0d",
                       command, tile, write_log[w].cycle, last_tile));
      if (tile != last_tile) tiles_seen[command]++;
      last_command = command;
      last_tile    = tile;
    end
  end

  // one run of writes per tile, and none for the row of suppressed tiles
  foreach (descs[i]) begin
    longint tiles;
    tiles = ceil_div(descs[i].m, Dim) * ceil_div(descs[i].n, Dim);
    if (i == 4) tiles -= ceil_div(descs[i].n, Dim);
    if (tiles_seen[i] != tiles)
      fail($sformatf("command %0d: %0d tiles written, expected %0d", i, tiles_seen[i], tiles));
  end
  begin
    bit port_a[int];
    bit port_b[int];
    for (int slot = 0; slot < int'(RingSlots); slot++) port_a[int'(ring_base)+slot] = 1;
    foreach (descs[i]) readable_beats(descs[i], port_a, port_b);
    foreach (read_log_a[r])
      if (!port_a.exists(int'(read_log_a[r])))
        fail($sformatf("port A read of beat 0x%04x, no ring slot or A beat", read_log_a[r]));
    foreach (read_log_b[r])
      if (!port_b.exists(int'(read_log_b[r])))
        fail($sformatf("port B read of beat 0x%04x, no B or parameter beat", read_log_b[r]));
  end
  result_note = $sformatf(
      " writes=%0d reads=%0d+%0d", write_log.size(), read_log_a.size(), read_log_b.size());
  declare_checked(staged_int, staged_fp8);
endtask

// ============================================================================
// Overlaps among the inputs and the ring
// ============================================================================
task automatic test_overlap_inputs();
  cmx_desc_t desc;
  longint    span;
  longint    base;

  engine_start(16'h0100);
  alloc_range(16'h0200, 16'hF000);

  // B read from the beats of A
  desc = make_gemm(Dim + 2, Dim, Dim);
  desc.b_base = desc.a_base;
  desc.b_stride = desc.a_stride;
  stage(desc, ST_OK);

  // A and B over the parameter table
  desc = make_gemm(Dim, Dim + 3, 40);
  desc.a_base = desc.p_base;
  desc.a_stride = 12'd1;
  stage(desc, ST_OK);
  desc = make_gemm(Dim + 1, 2 * Dim, 8);
  desc.b_base = desc.p_base;
  stage(desc, ST_OK);

  // A, B and P over the ring, which stays unchanged while they run
  desc = make_gemm(Dim, Dim, 32);
  desc.a_base = 16'h0100;
  desc.a_stride = 12'd1;
  stage(desc, ST_OK);
  desc = make_gemm(Dim, Dim, 24);
  desc.b_base = 16'h0108;
  desc.b_stride = 12'd2;
  desc.p_base = 16'h013E;
  stage(desc, ST_OK);

  // C right after A, and right before B and P
  desc = make_gemm(Dim, Dim, 40);
  span = c_end(desc) - desc.c_base;
  base = alloc(a_end(desc) - desc.a_base + span);
  desc.a_base = 16'(base);
  desc.c_base = 16'(a_end(desc));
  fill_matrix(desc.a_base, desc.m, desc.a_stride, 40, elem_for(IN_I8_I8));
  poke_random(desc.c_base, span);
  stage(desc, ST_OK);
  desc = make_gemm(Dim, Dim, 40);
  span = c_end(desc) - desc.c_base;
  base = alloc(span + b_end(desc) - desc.b_base);
  desc.c_base = 16'(base);
  desc.b_base = 16'(base + span);
  poke_random(desc.c_base, span);
  fill_matrix(desc.b_base, 40, desc.b_stride, Dim, elem_for(IN_I8_I8));
  stage(desc, ST_OK);
  desc = make_gemm(Dim, Dim, 40);
  span = c_end(desc) - desc.c_base;
  base = alloc(span + p_beats(desc));
  desc.c_base = 16'(base);
  desc.p_base = 16'(base + span);
  poke_random(desc.c_base, span);
  fill_params(desc);
  stage(desc, ST_OK);

  // C right before and right after the ring
  desc = make_gemm(Dim, Dim, 32);
  desc.c_stride = 12'd1;
  desc.c_base = 16'(16'h0100 - (c_end(desc) - desc.c_base));
  poke_random(desc.c_base, c_end(desc) - desc.c_base);
  stage(desc, ST_OK);
  desc = make_gemm(Dim, Dim, 32);
  desc.c_base = 16'h0140;
  poke_random(desc.c_base, c_end(desc) - desc.c_base);
  stage(desc, ST_OK);

  // C in the gaps between rows of A still meets its interval
  desc = make_gemm(Dim, Dim, 32);
  desc.a_base = 16'(alloc(4 * Dim + 4));
  desc.a_stride = 12'd4;
  desc.c_stride = 12'd4;
  desc.c_base = desc.a_base + 16'd1;
  stage(desc, ST_BAD_OVERLAP);
  desc = make_gemm(Dim, Dim, 32);
  desc.in_place = 1'b1;
  desc.a_base = 16'(alloc(4 * Dim + 4));
  desc.a_stride = 12'd4;
  desc.c_stride = 12'd4;
  desc.c_base = desc.a_base + 16'd2;
  stage(desc, ST_BAD_OVERLAP);

  // C one beat into the ring, B or P
  desc = make_gemm(Dim, Dim, 32);
  desc.c_base = 16'h013F;
  stage(desc, ST_BAD_OVERLAP);
  desc = make_gemm(Dim, Dim, 32);
  span = c_end(desc) - desc.c_base;
  base = alloc(span + b_end(desc) - desc.b_base);
  desc.c_base = 16'(base);
  desc.b_base = 16'(base + span - 1);
  stage(desc, ST_BAD_OVERLAP);
  desc = make_gemm(Dim, Dim, 32);
  span = c_end(desc) - desc.c_base;
  base = alloc(span + p_beats(desc));
  desc.c_base = 16'(base);
  desc.p_base = 16'(base + span - 1);
  stage(desc, ST_BAD_OVERLAP);

  begin
    longint unsigned taken;
    doorbell(taken);
  end
  wait_retired();
  declare_checked(staged_int, staged_fp8);
endtask

// ============================================================================
// Counts of poisoned tiles
// ============================================================================
// Operands are E4M3 ones with single NaN and subnormal elements, and the
// largest bias saturates every element that reaches the output.
localparam logic [7:0] E4M3One = 8'h38;

function automatic cmx_desc_t ones_gemm(input int unsigned m, input int unsigned n,
                                        input int unsigned k, input int unsigned out_fmt,
                                        input bit zero_policy);
  cmx_desc_t desc;
  elem_t     one;
  one.kind   = ELEM_CONST;
  one.nan_pm = 0;
  one.sub_pm = 0;
  one.value  = E4M3One;
  desc = make_gemm(m, n, k, IN_E4_E4, out_fmt, 0, 0);
  desc.nan_policy = zero_policy;
  fill_matrix(desc.a_base, m, desc.a_stride, k, one);
  fill_matrix(desc.b_base, k, desc.b_stride, n, one);
  set_params_const(desc, 32'h7FFF_FFFF, 16'sd1, 6'd0);
  return desc;
endfunction

typedef struct {
  int          slot;
  string       name;
  logic [7:0]  code;
  logic [7:0]  flags;
  logic [15:0] suppressed;
  longint      nans;
  longint      subnormals;
  longint      saturations;
} entry_expect_t;

entry_expect_t entry_queue[$];

task automatic submit_expect(input cmx_desc_t desc, input entry_expect_t wanted);
  wanted.slot = int'(staged_tail[5:0]);
  submit(desc, int'(wanted.code));
  entry_queue.push_back(wanted);
endtask

task automatic check_expected_entries();
  logic [31:0] word[4];
  wait_retired();
  foreach (entry_queue[i]) begin
    entry_expect_t wanted;
    wanted = entry_queue[i];
    for (int w = 0; w < 4; w++) read_entry_word(wanted.slot, w, word[w]);
    if (word[0][7:0] != wanted.code || word[0][15:8] != wanted.flags ||
        word[0][31:16] != wanted.suppressed || longint'(word[1]) != wanted.nans ||
        longint'(word[2]) != wanted.subnormals || longint'(word[3]) != wanted.saturations)
      fail($sformatf(
           "%s: %s flags %02x suppressed %0d nan %0d subnormal %0d saturated %0d, expected %s flags %02x suppressed %0d nan %0d subnormal %0d saturated %0d",
           wanted.name,
           code_name(
               int'(word[0][7:0])
           ),
           word[0][15:8],
           word[0][31:16],
           word[1],
           word[2],
           word[3],
           code_name(
               int'(wanted.code)
           ),
           wanted.flags,
           wanted.suppressed,
           wanted.nans,
           wanted.subnormals,
           wanted.saturations
           ));
  end
  entry_queue.delete();
endtask

task automatic test_poison_counts();
  cmx_desc_t     desc;
  entry_expect_t wanted;
  int            bad[$];
  logic    [7:0] suppressed_flags;

  engine_start(16'h0000);
  vif.stall_a_pct = 10;
  vif.stall_b_pct = 10;
  suppressed_flags = 8'((1 << FlagSaturated) | (1 << FlagSuppressed));

  // An A error poisons the first m tile, whose other beats hold the only
  // NaN and subnormal. Both are counted, and only the zero policy flags the
  // NaN. The errored beat returns random data, which counts as zeros.
  for (int policy = 0; policy < 2; policy++) begin
    desc = ones_gemm(2 * Dim, Dim, 40, OUT_I8, policy[0]);
    set_row(desc.a_base, desc.a_stride, 1, 6, 8'h7F);
    set_column(desc.a_base + 2 * desc.a_stride, desc.a_stride, 1, 7, 8'h02);
    bad.push_back(int'(desc.a_base) + 1);
    cmx_spad_set_bad(bad[$], 1);
    wanted.name        = $sformatf("A error, policy %0d", policy);
    wanted.code        = ST_READ_ERROR;
    wanted.flags       = suppressed_flags | 8'(policy << FlagNanZeroed);
    wanted.suppressed  = 1;
    wanted.nans        = 6;
    wanted.subnormals  = 1;
    wanted.saturations = Dim * Dim;
    submit_expect(desc, wanted);
  end

  // A parameter error poisons the first n column, where B holds a NaN
  desc = ones_gemm(Dim, 2 * Dim, 40, OUT_E4M3, 1'b0);
  set_column(desc.b_base, desc.b_stride, 1, 3, 8'hFF);
  bad.push_back(int'(desc.p_base));
  cmx_spad_set_bad(bad[$], 1);
  wanted.name        = "parameter error";
  wanted.code        = ST_READ_ERROR;
  wanted.flags       = suppressed_flags;
  wanted.suppressed  = 1;
  wanted.nans        = 1;
  wanted.subnormals  = 0;
  wanted.saturations = Dim * Dim;
  submit_expect(desc, wanted);

  // A B error poisons the n tiles of its beat in every m tile. A B element
  // in an error-free beat of those tiles is counted once per m tile.
  desc = ones_gemm(Dim + 3, 32 + Dim, 20, OUT_E4M3, 1'b1);
  set_column(desc.b_base, desc.b_stride, 1, 0, 8'h81);
  bad.push_back(int'(desc.b_base) + 3 * int'(desc.b_stride));
  cmx_spad_set_bad(bad[$], 1);
  wanted.name        = "B error";
  wanted.code        = ST_READ_ERROR;
  wanted.flags       = suppressed_flags;
  wanted.suppressed  = 16'((32 / Dim) * 2);
  wanted.nans        = 0;
  wanted.subnormals  = 2;
  wanted.saturations = (Dim + 3) * Dim;
  submit_expect(desc, wanted);

  // the same B error with a NaN beside the subnormal under the zero policy
  desc = ones_gemm(Dim + 3, 32 + Dim, 20, OUT_FP32, 1'b1);
  set_column(desc.b_base, desc.b_stride, 1, 0, 8'h81);
  set_column(desc.b_base, desc.b_stride, 1, 1, 8'hFF);
  bad.push_back(int'(desc.b_base) + 3 * int'(desc.b_stride));
  cmx_spad_set_bad(bad[$], 1);
  wanted.name        = "B error, zero policy";
  wanted.code        = ST_READ_ERROR;
  wanted.flags       = 8'((1 << FlagNanZeroed) | (1 << FlagSuppressed));
  wanted.suppressed  = 16'((32 / Dim) * 2);
  wanted.nans        = 2;
  wanted.subnormals  = 2;
  wanted.saturations = 0;
  submit_expect(desc, wanted);

  check_expected_entries();
  foreach (bad[i]) cmx_spad_set_bad(bad[i], 0);
  declare_checked(0, 0);
endtask
