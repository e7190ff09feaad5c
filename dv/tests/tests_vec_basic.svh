// ============================================================================
// tests_vec_basic.svh : vector unit registers, operations and formats
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================
function automatic vgen_t special_gen(input int unsigned opcode);
  vgen_t gen;
  gen         = default_gen(opcode);
  gen.nan_pm  = 2;
  gen.inf_pm  = 2;
  gen.sub_pm  = 10;
  gen.zero_pm = 10;
  return gen;
endfunction

// Real to FP32 by truncation, for normal values only
function automatic logic [31:0] fp32_of(input real value);
  logic [63:0] bits;
  int          exponent;
  if (value == 0.0) return 32'h0;
  bits     = $realtobits(value);
  exponent = int'(bits[62:52]) - 1023 + 127;
  return {bits[63], 8'(exponent), bits[51:29]};
endfunction

function automatic logic [31:0] bits_of(input int unsigned fmt, input real value);
  logic [31:0] fp32;
  fp32 = fp32_of(value);
  case (fmt)
    VFMT_FP32: return fp32;
    VFMT_BF16: return 32'(fp32[31:16]);
    default: begin
      // E4M3 by truncation of the FP32 significand, normal range only
      return 32'({fp32[31], 4'(int'(fp32[30:23]) - 127 + 7), fp32[22:20]});
    end
  endcase
endfunction

// ============================================================================
// Registers after reset
// ============================================================================
task automatic test_vec_regs();
  logic            [31:0] value;
  logic            [ 1:0] resp;
  longint unsigned        taken;
  logic            [11:0] unmapped[3] = '{12'h01C, 12'h100, 12'hC00};

  declare_checked(1);
  reg_expect(RegId, VecIdValue);
  reg_expect(RegConfig, 32'h4020_4010);
  reg_expect(RegCtrl, 32'h0);
  reg_expect(RegStatus, 32'h4);
  reg_expect(RegRingBase, 32'h0);
  reg_expect(RegRingHead, 32'h0);
  reg_expect(RegRingTail, 32'h0);
  reg_expect(RegIntStatus, 32'h0);
  reg_expect(RegIntEnable, 32'h0);
  for (int i = 0; i < 8; i++) reg_expect(12'(RegCntCommands + 4 * i), 32'h0);

  // read-only registers ignore writes, RW registers keep their bits
  reg_write(RegId, 32'hFFFF_FFFF);
  reg_expect(RegId, VecIdValue);
  reg_write(RegConfig, 32'h0);
  reg_expect(RegConfig, 32'h4020_4010);
  reg_write(RegRingBase, 32'hFFFF_FFFF);
  reg_expect(RegRingBase, 32'h0000_FFC0);
  reg_write(RegRingBase, 32'h0);
  reg_write(RegIntEnable, 32'hFFFF_FFFF);
  reg_expect(RegIntEnable, 32'h0000_000F);
  reg_write(RegIntEnable, 32'h0);
  reg_write(RegCntCommands, 32'h1234);
  reg_expect(RegCntCommands, 32'h0);

  foreach (unmapped[i]) begin
    axil_read(unmapped[i], value, resp, taken);
    if (resp != AxiRespSlvErr || value != 32'h0)
      fail($sformatf("read of unmapped 0x%03x gave 0x%08x resp %0d", unmapped[i], value, resp));
    axil_write(unmapped[i], 32'hFFFF_FFFF, resp, taken);
    if (resp != AxiRespSlvErr)
      fail($sformatf("write of unmapped 0x%03x resp %0d", unmapped[i], resp));
  end

  // one command, then ENABLE and the busy counter
  engine_start(16'h0000);
  submit(make_vec(VOP_SOFTMAX, VFMT_BF16, VFMT_BF16, 2, 40));
  wait_retired();
  reg_expect(RegCtrl, 32'h1);
  reg_read(RegCntBusyCycles, value);
  if (value == 0 || value > vif.cycle) fail($sformatf("CNT_BUSY_CYCLES is %0d", value));
  wait_idle();
endtask

// ============================================================================
// Each operation on a few shapes
// ============================================================================
task automatic test_vec_ops();
  cmx_vec_desc_t desc;
  int unsigned   count;

  engine_start(16'h0000);
  count = 0;
  for (int opcode = 1; opcode <= 3; opcode++) begin
    for (int in_fmt = 0; in_fmt < 3; in_fmt++) begin
      run_vec_shape(opcode, in_fmt, VFMT_BF16, 5, 100);
      run_vec_shape(opcode, in_fmt, in_fmt, 3, 33);
      count += 2;
    end
  end

  // causal SOFTMAX with a positive and a negative offset
  desc = vec_shape(VOP_SOFTMAX, VFMT_BF16, VFMT_FP32, 12, 40);
  desc.causal = 1'b1;
  desc.mask_offset = 18'(3);
  submit(vec_place(desc, default_gen(VOP_SOFTMAX)));
  desc = vec_shape(VOP_SOFTMAX, VFMT_FP32, VFMT_BF16, 12, 20);
  desc.causal = 1'b1;
  desc.mask_offset = -18'sd4;
  submit(vec_place(desc, default_gen(VOP_SOFTMAX)));
  count += 2;
  declare_checked(count);
endtask

task automatic run_vec_shape(input int unsigned opcode, input int unsigned in_fmt,
                             input int unsigned out_fmt, input int unsigned rows,
                             input int unsigned len);
  submit(make_vec(opcode, in_fmt, out_fmt, rows, len));
endtask

// ============================================================================
// Every format pairing of every operation under both policies
// ============================================================================
task automatic test_vec_formats();
  cmx_vec_desc_t desc;
  int unsigned   count;

  engine_start(16'h0000);
  vif.stall_a_pct = 10;
  vif.stall_b_pct = 10;
  count = 0;
  for (int opcode = 1; opcode <= 3; opcode++)
    for (int in_fmt = 0; in_fmt < 3; in_fmt++)
      for (int out_fmt = 0; out_fmt < 3; out_fmt++)
        for (int policy = 0; policy < 2; policy++) begin
          desc = vec_shape(opcode, in_fmt, out_fmt, $urandom_range(4, 2), $urandom_range(90, 1));
          desc.nan_policy = 1'(policy);
          if (opcode == VOP_SOFTMAX && $urandom_range(1, 0)) begin
            desc.causal      = 1'b1;
            desc.mask_offset = 18'($urandom_range(8, 0)) - 18'd4;
          end
          submit(vec_place(desc, special_gen(opcode)));
          count++;
        end
  declare_checked(count);
endtask

// ============================================================================
// Random commands
// ============================================================================
// With faults set, some commands get a read error on one port and are not
// counted as checked.
task automatic test_vec_rand(input bit faults);
  cmx_vec_desc_t desc;
  int unsigned   count;
  int unsigned   commands;
  longint        row;
  longint        beats;
  int            ports;

  engine_start(16'h0000);
  commands = 40;
  count    = 0;
  if (faults) begin
    vif.stall_a_pct  = 20;
    vif.stall_b_pct  = 20;
    vif.wr_stall_pct = 25;
    vif.rd_latency   = $urandom_range(12, 2);
    axil_gap_max     = 6;
  end
  for (int i = 0; i < int'(commands); i++) begin
    desc = random_vec();
    if (faults && $urandom_range(3, 0) == 0) begin
      // a kept beat of a random row, or the last parameter beat
      row   = $urandom_range(int'(desc.rows) - 1, 0);
      beats = ceil_div(kept_len(desc, row) * fmt_bytes(desc.in_fmt), 32);
      ports = $urandom_range(3, 1);
      if (param_rows(desc) != 0 && $urandom_range(2, 0) == 0) set_bad(p_end(desc) - 1, 2);
      else if (beats != 0) set_bad(x_beat(desc, row, $urandom_range(int'(beats) - 1, 0)), ports);
      else count++;
    end else begin
      count++;
    end
    submit(desc);
    if ($urandom_range(5, 0) == 0) wait_retired();
  end
  declare_checked(count);
endtask

// ============================================================================
// L = 1 and the largest L
// ============================================================================
task automatic test_vec_len_one();
  cmx_vec_desc_t desc;
  int unsigned   count;

  engine_start(16'h0000);
  count = 0;
  for (int opcode = 1; opcode <= 3; opcode++) begin
    for (int in_fmt = 0; in_fmt < 3; in_fmt++) begin
      desc = vec_shape(opcode, in_fmt, $urandom_range(2, 0), 9, 1);
      if (opcode != VOP_SOFTMAX && in_fmt == 0) desc.eps = 32'h0;
      submit(vec_place(desc, special_gen(opcode)));
      count++;
    end
  end

  // causal with L = 1: rows before -m are empty
  desc             = vec_shape(VOP_SOFTMAX, VFMT_BF16, VFMT_BF16, 6, 1);
  desc.causal      = 1'b1;
  desc.mask_offset = -18'sd3;
  submit(vec_place(desc, default_gen(VOP_SOFTMAX)));
  count++;
  declare_checked(count);
endtask

task automatic test_vec_len_max();
  engine_start(16'h0000);
  vif.stall_a_pct = 5;
  vif.stall_b_pct = 5;
  submit(make_vec(VOP_SOFTMAX, VFMT_BF16, VFMT_BF16, 2, VecMaxLenSoftmax));
  submit(make_vec(VOP_SOFTMAX, VFMT_FP32, VFMT_E4M3, 1, VecMaxLenSoftmax));
  submit(make_vec(VOP_SOFTMAX, VFMT_E4M3, VFMT_FP32, 1, VecMaxLenSoftmax));
  submit(make_vec(VOP_LAYERNORM, VFMT_BF16, VFMT_BF16, 3, VecMaxLenNorm));
  submit(make_vec(VOP_RMSNORM, VFMT_FP32, VFMT_BF16, 2, VecMaxLenNorm));
  submit(make_vec(VOP_LAYERNORM, VFMT_E4M3, VFMT_FP32, 2, VecMaxLenNorm));
  declare_checked(6);
endtask

// ============================================================================
// In place, with an equal or a narrower output
// ============================================================================
task automatic test_vec_inplace();
  cmx_vec_desc_t desc;
  int unsigned   count;

  engine_start(16'h0000);
  count = 0;
  for (int opcode = 1; opcode <= 3; opcode++)
    for (int in_fmt = 0; in_fmt < 3; in_fmt++)
      for (int out_fmt = in_fmt; out_fmt < 3; out_fmt++) begin
        // formats are ordered from the widest, so out_fmt >= in_fmt is narrower or equal
        desc = vec_shape(opcode, in_fmt, out_fmt, $urandom_range(6, 1), $urandom_range(300, 1));
        submit(vec_place(desc, default_gen(opcode), 1));
        count++;
      end

  // a long row narrowed in place
  desc = vec_shape(VOP_SOFTMAX, VFMT_FP32, VFMT_E4M3, 2, 4096);
  submit(vec_place(desc, default_gen(VOP_SOFTMAX), 1));
  desc = vec_shape(VOP_LAYERNORM, VFMT_FP32, VFMT_BF16, 3, 2000);
  submit(vec_place(desc, default_gen(VOP_LAYERNORM), 1));
  count += 2;
  declare_checked(count);
endtask

// ============================================================================
// FP32 output under write backpressure
// ============================================================================
task automatic test_vec_backpressure();
  int unsigned count;
  bit          running;

  engine_start(16'h0000);
  vif.wr_stall_pct = 50;
  running = 1;
  fork
    begin
      // the write port also stops for bursts of up to 60 cycles
      while (running) begin
        wait_cycles($urandom_range(200, 20));
        vif.hold_wr = 1'b1;
        wait_cycles($urandom_range(60, 1));
        vif.hold_wr = 1'b0;
      end
    end
  join_none

  count = 0;
  for (int opcode = 1; opcode <= 3; opcode++) begin
    for (int in_fmt = 0; in_fmt < 3; in_fmt++) begin
      submit(make_vec(opcode, in_fmt, VFMT_FP32, $urandom_range(12, 4), $urandom_range(700, 60)));
      count++;
    end
  end
  submit(make_vec(VOP_SOFTMAX, VFMT_BF16, VFMT_FP32, 3, 4096));
  count++;
  wait_retired();
  running = 0;
  wait_cycles(300);
  vif.hold_wr = 1'b0;
  declare_checked(count);
endtask

// ============================================================================
// Interrupt causes and masking
// ============================================================================
task automatic test_vec_irq();
  cmx_vec_desc_t          desc;
  longint unsigned        seen;
  logic            [31:0] value;

  declare_checked(3);
  engine_start(16'h0000, 4'b0011);

  // irq_en set: CMD_DONE
  desc = make_vec(VOP_RMSNORM, VFMT_BF16, VFMT_BF16, 2, 50);
  desc.irq_en = 1'b1;
  submit(desc);
  wait_irq(seen, 20000);
  wait_retired();
  reg_expect(RegIntStatus, 32'h1);
  reg_write(RegIntStatus, 32'h1);
  wait_cycles(2);
  if (vif.irq) fail("irq still high after CMD_DONE was cleared");

  // irq_en clear: no cause
  submit(make_vec(VOP_SOFTMAX, VFMT_BF16, VFMT_BF16, 2, 50));
  wait_retired();
  wait_cycles(4);
  reg_expect(RegIntStatus, 32'h0);
  if (vif.irq) fail("irq raised by a command without irq_en");

  // a malformed command: CMD_ERROR
  desc = make_vec(VOP_SOFTMAX, VFMT_BF16, VFMT_BF16, 2, 50);
  desc.irq_en = 1'b1;
  desc.opcode = 4'd0;
  submit(desc, ST_BAD_OPCODE);
  wait_irq(seen, 2000);
  wait_retired();
  reg_read(RegIntStatus, value);
  if (value[1] != 1'b1) fail($sformatf("INT_STATUS 0x%x after a malformed command", value));
  reg_write(RegIntStatus, 32'hF);

  // a masked cause sets INT_STATUS but not irq until it is enabled
  reg_write(RegIntEnable, 32'h0);
  desc = make_vec(VOP_LAYERNORM, VFMT_FP32, VFMT_BF16, 2, 20);
  desc.irq_en = 1'b1;
  submit(desc);
  wait_retired();
  wait_cycles(4);
  reg_expect(RegIntStatus, 32'h1);
  if (vif.irq) fail("irq raised by a masked cause");
  reg_write(RegIntEnable, 32'h1);
  wait_cycles(2);
  if (!vif.irq) fail("irq low with CMD_DONE set and enabled");
  reg_write(RegIntStatus, 32'h1);
  wait_cycles(2);
  if (vif.irq) fail("irq still high after CMD_DONE was cleared");
endtask

// ============================================================================
// Counters against the status entries
// ============================================================================
task automatic test_vec_counters();
  cmx_vec_desc_t         desc;
  logic          [127:0] entry;
  logic          [ 31:0] counters   [8];
  longint                sums       [4];
  longint                suppressed;
  int unsigned           commands;
  int unsigned           empty_rows;
  vgen_t                 gen;

  engine_start(16'h0000);
  commands         = 0;
  empty_rows       = 0;

  // rows 0 to 2 have nothing kept
  desc             = vec_shape(VOP_SOFTMAX, VFMT_BF16, VFMT_BF16, 6, 20);
  desc.causal      = 1'b1;
  desc.mask_offset = -18'sd3;
  submit(vec_place(desc, default_gen(VOP_SOFTMAX)));
  empty_rows += 3;

  // one row of -inf, one row of NaN under the zero policy
  desc = vec_shape(VOP_SOFTMAX, VFMT_FP32, VFMT_BF16, 4, 30);
  desc.nan_policy = 1'b1;
  desc = vec_place(desc, default_gen(VOP_SOFTMAX));
  set_x_row(desc, 1, Fp32NegInf);
  set_x_row(desc, 3, Fp32Nan);
  submit(desc);
  empty_rows += 2;
  commands += 2;

  // NaNs, subnormals and, through a large gamma, saturations
  for (int i = 0; i < 6; i++) begin
    gen = special_gen(VOP_RMSNORM);
    gen.nan_pm = 6;
    desc = vec_shape(VOP_LAYERNORM + i % 2, i % 3, VFMT_E4M3, 5, 64);
    desc.nan_policy = 1'(i / 3);
    desc = vec_place(desc, gen);
    fill_params(desc, gen_range(8, 10), gen_range(-3, 0));
    submit(desc);
    commands++;
  end

  // a suppressed row
  desc = make_vec(VOP_RMSNORM, VFMT_BF16, VFMT_BF16, 3, 64);
  set_bad(x_beat(desc, 1, 0), 1);
  submit(desc);
  wait_retired();
  commands++;

  for (int i = 0; i < 4; i++) sums[i] = 0;
  suppressed = 0;
  for (int slot = 0; slot < int'(commands); slot++) begin
    read_entry(slot, entry);
    suppressed += entry[31:16];
    for (int w = 1; w < 4; w++) sums[w] += entry[32*w+:32];
  end
  read_counters(counters);
  if (counters[0] != commands)
    fail($sformatf("CNT_COMMANDS %0d, expected %0d", counters[0], commands));
  if (counters[1] != 1) fail($sformatf("CNT_ERRORS %0d, expected 1", counters[1]));
  if (counters[2] != sums[1])
    fail($sformatf("CNT_NANS %0d, entries give %0d", counters[2], sums[1]));
  if (counters[3] != sums[2])
    fail($sformatf("CNT_SUBNORMALS %0d, entries give %0d", counters[3], sums[2]));
  if (counters[4] != sums[3])
    fail($sformatf("CNT_SATURATIONS %0d, entries give %0d", counters[4], sums[3]));
  if (counters[5] != suppressed)
    fail($sformatf("CNT_SUPPRESSED %0d, entries give %0d", counters[5], suppressed));
  if (counters[6] == 0) fail("CNT_BUSY_CYCLES is zero");
  if (counters[7] != empty_rows)
    fail($sformatf("CNT_EMPTY_ROWS %0d, expected %0d", counters[7], empty_rows));
  if (sums[1] == 0 || sums[2] == 0 || sums[3] == 0)
    fail("the counter commands produced no NaN, subnormal or saturation");
  declare_checked(commands - 1);
endtask
