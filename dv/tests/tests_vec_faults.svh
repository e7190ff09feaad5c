// ============================================================================
// tests_vec_faults.svh : read errors, abort, reset and validation
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================
task automatic wait_read(input bit port_b, input longint beat, input longint unsigned limit);
  longint unsigned start;
  start = vif.cycle;
  forever begin
    @(posedge vif.clk);
    if (!port_b && vif.rd_a_req_valid && vif.rd_a_req_ready && longint'(vif.rd_a_req.addr) == beat)
      return;
    if (port_b && vif.rd_b_req_valid && vif.rd_b_req_ready && longint'(vif.rd_b_req.addr) == beat)
      return;
    if (vif.cycle - start > limit) begin
      fail($sformatf("no read of beat 0x%04x on port %s", beat, port_b ? "B" : "A"));
      return;
    end
  end
endtask

// Aborts with ABORT_DONE as the only enabled cause and checks the bound
task automatic abort_checked(input string what, input longint unsigned bound = 300);
  longint unsigned taken;
  longint unsigned done;
  abort_write(taken);
  await_abort_done(done, 5000);
  $display("ABORT %s done %0d cycles after the abort", what, done - taken);
  if (done - taken > abort_worst) abort_worst = done - taken;
  result_note = $sformatf(" abort_worst=%0d", abort_worst);
  if (done - taken > bound)
    fail($sformatf("abort %s: ABORT_DONE %0d cycles after the abort", what, done - taken));
endtask

task automatic start_vec_traffic(input int unsigned count);
  longint unsigned taken;
  for (int i = 0; i < int'(count); i++) stage(random_vec(16, 400));
  doorbell(taken);
endtask

// ============================================================================
// A read error on the last beat of the last row, in each pass and in the
// parameter load
// ============================================================================
task automatic test_vec_read_errors();
  cmx_vec_desc_t desc;
  int unsigned   count;
  int            slot;

  engine_start(16'h0000);
  count = 0;
  for (int opcode = 1; opcode <= 3; opcode++) begin
    // statistics pass, output pass, both
    for (int ports = 1; ports <= 3; ports++) begin
      desc =
          make_vec(opcode, $urandom_range(2, 0), $urandom_range(2, 0), 4, $urandom_range(300, 20));
      set_bad(last_x_beat(desc), ports);
      submit(desc, ST_READ_ERROR);
    end

    // first beat of the first row, and a clean command between
    desc = make_vec(opcode, VFMT_BF16, VFMT_BF16, 3, 100);
    set_bad(x_beat(desc, 0, 0), $urandom_range(3, 1));
    submit(desc, ST_READ_ERROR);
    submit(make_vec(opcode, VFMT_BF16, VFMT_FP32, 3, 100));
    count++;

    // last gamma beat, and for LAYERNORM the last beta beat
    if (opcode != VOP_SOFTMAX) begin
      desc = make_vec(opcode, VFMT_BF16, VFMT_BF16, 3, 100);
      set_bad(desc.p_base + param_beats(desc) - 1, 2);
      submit(desc, ST_READ_ERROR);
      desc = make_vec(opcode, VFMT_FP32, VFMT_BF16, 3, 100);
      set_bad(p_end(desc) - 1, 2);
      submit(desc, ST_READ_ERROR);
    end
  end

  // an error on port B only, in the middle of a row
  desc = make_vec(VOP_SOFTMAX, VFMT_FP32, VFMT_FP32, 5, 64);
  set_bad(x_beat(desc, 2, 3), 2);
  submit(desc, ST_READ_ERROR);

  // descriptor read error, then the slot reads cleanly again
  wait_retired();
  slot = int'(staged_tail[5:0]);
  set_bad(int'(ring_base) + slot, 1);
  submit(make_vec(VOP_RMSNORM, VFMT_BF16, VFMT_BF16, 2, 30), ST_DESC_READ_ERROR);
  wait_retired();
  set_bad(int'(ring_base) + slot, 0);
  submit(make_vec(VOP_RMSNORM, VFMT_BF16, VFMT_BF16, 2, 30));
  count++;
  declare_checked(count);
endtask

// ============================================================================
// Read errors in causal SOFTMAX rows
// ============================================================================
task automatic test_vec_causal_errors();
  cmx_vec_desc_t desc;
  int            offsets[6] = '{-3, 0, 2, 7, 100, 140};
  int unsigned   count;
  longint        beats;

  engine_start(16'h0000);
  count = 0;
  for (int stalled = 0; stalled < 2; stalled++) begin
    vif.stall_a_pct  = stalled ? 20 : 0;
    vif.stall_b_pct  = stalled ? 20 : 0;
    vif.wr_stall_pct = stalled ? 25 : 0;
    vif.rd_latency   = stalled ? 9 : 4;
    foreach (offsets[i]) begin
      for (int ports = 1; ports <= 3; ports++) begin
        desc             = vec_shape(VOP_SOFTMAX, (i + ports) % 3, ports - 1, 12, 227);
        desc.causal      = 1'b1;
        desc.mask_offset = 18'(offsets[i]);
        desc             = vec_place(desc, default_gen(VOP_SOFTMAX));
        beats            = ceil_div(kept_len(desc, 5) * fmt_bytes(desc.in_fmt), 32);
        if (beats != 0) set_bad(x_beat(desc, 5, (beats - 1) / 2 + stalled), ports);
        else count++;
        submit(desc);
        if (!stalled) wait_retired();
      end
    end
  end
  declare_checked(count);
endtask

// ============================================================================
// An output-pass error on the last beat, then a command that reads Y
// ============================================================================
task automatic test_vec_error_then_read();
  cmx_vec_desc_t first;
  cmx_vec_desc_t second;
  int unsigned   count;

  engine_start(16'h0000);
  count = 0;
  for (int variant = 0; variant < 4; variant++) begin
    case (variant)
      0: first = make_vec(VOP_SOFTMAX, VFMT_BF16, VFMT_BF16, 1, 4096);
      1: first = make_vec(VOP_LAYERNORM, VFMT_BF16, VFMT_BF16, 2, 4096);
      2: first = make_vec(VOP_RMSNORM, VFMT_FP32, VFMT_BF16, 2, 2048);
      default: first = make_vec(VOP_SOFTMAX, VFMT_E4M3, VFMT_BF16, 3, 1000);
    endcase
    set_bad(last_x_beat(first), 2);

    // the second command takes Y of the first as its X
    second          = vec_shape(VOP_SOFTMAX, first.out_fmt, VFMT_FP32, first.rows, first.len);
    second.x_base   = first.y_base;
    second.x_stride = first.y_stride;
    second.y_base   = 16'(alloc(y_end(second)));
    poke_random(second.y_base, y_end(second) - second.y_base);
    stage(first, ST_READ_ERROR);
    stage(second);
    doorbell_now();
    count++;
  end
  declare_checked(count);
endtask

task automatic doorbell_now();
  longint unsigned taken;
  doorbell(taken, 0);
endtask

// ============================================================================
// An output-pass error on the last beat, then an abort
// ============================================================================
task automatic test_vec_error_then_abort();
  cmx_vec_desc_t first;
  cmx_vec_desc_t second;
  int unsigned   count;

  engine_start(16'h0000, 4'b0100);
  count = 0;
  for (int delay = 0; delay < 40; delay += 8) begin
    first = make_vec(VOP_SOFTMAX, VFMT_BF16, VFMT_BF16, 1, 4096);
    set_bad(last_x_beat(first), 2);
    submit(first);
    wait_read(1, last_x_beat(first), 50000);
    wait_cycles(delay);
    abort_checked($sformatf("%0d cycles after the errored read", delay));

    // the first command retired as READ_ERROR or ABORTED, and Y is read next
    resume_after_abort();
    second          = vec_shape(VOP_SOFTMAX, VFMT_BF16, VFMT_BF16, 1, 4096);
    second.x_base   = first.y_base;
    second.x_stride = first.y_stride;
    second.y_base   = 16'(alloc(y_end(second)));
    poke_random(second.y_base, y_end(second) - second.y_base);
    submit(second);
    wait_retired();
    count++;
  end
  declare_checked(count);
endtask

// ============================================================================
// Abort in the parameter load, the statistics pass and the output pass
// ============================================================================
task automatic test_vec_abort_points();
  cmx_vec_desc_t desc;
  int unsigned   count;

  engine_start(16'h0000, 4'b0100);
  count = 0;
  for (int point = 0; point < 6; point++) begin
    vif.stall_a_pct = (point >= 3) ? 20 : 0;
    vif.stall_b_pct = (point >= 3) ? 20 : 0;
    case (point % 3)
      0: begin
        // parameter load: a gamma beat on port B
        desc = make_vec(VOP_LAYERNORM, VFMT_BF16, VFMT_BF16, 4, VecMaxLenNorm);
        submit(desc);
        wait_read(1, desc.p_base + 100 + point, 50000);
        abort_checked("in the parameter load");
      end
      1: begin
        // statistics pass ahead of any output read
        desc = make_vec(VOP_SOFTMAX, VFMT_BF16, VFMT_BF16, 4, 8192);
        submit(desc);
        wait_read(0, x_beat(desc, 0, 200), 50000);
        abort_checked("in the statistics pass");
      end
      default: begin
        desc = make_vec(VOP_RMSNORM, VFMT_FP32, VFMT_E4M3, 8, 4000);
        submit(desc);
        wait_writes(30 + 10 * point, 50000);
        abort_checked("in the output pass");
      end
    endcase
    resume_after_abort();
    submit(make_vec(point % 3 + 1, VFMT_BF16, VFMT_BF16, 3, 100));
    wait_retired();
    count++;
  end
  declare_checked(count);
endtask

// ============================================================================
// ABORT_DONE within 300 cycles under random traffic
// ============================================================================
task automatic test_vec_abort_traffic();
  int unsigned count;

  engine_start(16'h0000, 4'b0100);
  vif.stall_a_pct  = 20;
  vif.stall_b_pct  = 20;
  vif.wr_stall_pct = 20;
  count            = 0;
  for (int round = 0; round < 8; round++) begin
    vif.rd_latency = (round % 2) ? 30 : 4;
    start_vec_traffic(6);
    wait_writes($urandom_range(60, 1), 100000);
    if (all_retired()) $display("ABORT round %0d found the ring empty", round);
    abort_checked($sformatf("under traffic, round %0d", round));
    resume_after_abort();
    wait_retired();
  end
  vif.rd_latency = 4;
  submit(make_vec(VOP_SOFTMAX, VFMT_BF16, VFMT_BF16, 4, 200));
  count++;
  declare_checked(count);
endtask

// ============================================================================
// Reset in mid-traffic, with accesses in the first cycle after it
// ============================================================================
task automatic test_vec_reset();
  logic            [31:0] value;
  logic            [ 1:0] resp;
  longint unsigned        read_taken;
  longint unsigned        write_taken;
  longint unsigned        release_cycle;
  cmx_vec_desc_t          desc;

  declare_checked(4);
  engine_start(16'h0000);

  // reset while both passes stream, then an ID read and a doorbell
  vif.stall_a_pct = 10;
  vif.stall_b_pct = 10;
  start_vec_traffic(6);
  wait_writes($urandom_range(60, 5), 50000);
  pulse_reset(3 + $urandom_range(4, 0));
  release_cycle = vif.cycle;
  desc = make_vec(VOP_LAYERNORM, VFMT_BF16, VFMT_BF16, 5, 300);
  stage(desc);
  fork
    axil_read(RegId, value, resp, read_taken, 0);
    doorbell(write_taken, 0);
  join
  if (resp != AxiRespOkay || value != VecIdValue)
    fail($sformatf("ID read in the first cycle after reset gave 0x%08x resp %0d", value, resp));
  $display("RESET read taken %0d and write taken %0d cycles after release",
           read_taken - release_cycle, write_taken - release_cycle);
  reg_expect(RegRingTail, 32'd1);
  reg_expect(RegRingHead, 32'd0);
  reg_expect(RegCtrl, 32'h0);
  reg_expect(RegCntCommands, 32'h0);
  reg_expect(RegCntEmptyRows, 32'h0);
  reg_expect(RegIntStatus, 32'h0);
  tracker_on = 1;
  reg_write(RegCtrl, 32'h1);
  wait_retired();

  // reset while a write is held, then ENABLE and a STATUS read in the first cycle
  start_vec_traffic(5);
  wait_writes(2, 50000);
  vif.hold_wr = 1'b1;
  wait_cycles(40);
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
  submit(make_vec(VOP_SOFTMAX, VFMT_E4M3, VFMT_BF16, 4, 500));
  submit(make_vec(VOP_RMSNORM, VFMT_FP32, VFMT_FP32, 2, 30));
  wait_retired();

  // reset with read responses in flight on both ports, in the parameter load
  vif.rd_latency = 20;
  desc = make_vec(VOP_LAYERNORM, VFMT_BF16, VFMT_BF16, 4, VecMaxLenNorm);
  submit(desc);
  wait_read(1, desc.p_base + 40, 50000);
  pulse_reset(1);
  vif.rd_latency = 4;
  reg_write(RegCtrl, 32'h1, 0);
  tracker_on = 1;
  submit(make_vec(VOP_LAYERNORM, VFMT_BF16, VFMT_FP32, 3, 200));
  wait_retired();
endtask

// ============================================================================
// Responses that answer no read are ignored
// ============================================================================
task automatic pulse_stray(input bit on_a, input bit on_b);
  vif.stray_a <= on_a;
  vif.stray_b <= on_b;
  @(posedge vif.clk);
  vif.stray_a <= 1'b0;
  vif.stray_b <= 1'b0;
endtask

task automatic test_vec_strays();
  cmx_vec_desc_t desc;
  int unsigned   start_a;
  int unsigned   start_b;

  declare_checked(4);
  engine_start(16'h0000);

  // idle block
  start_a = vif.strays_a;
  start_b = vif.strays_b;
  repeat (3) begin
    pulse_stray(1, 1);
    wait_cycles(3);
  end
  if (vif.strays_a - start_a != 3 || vif.strays_b - start_b != 3)
    fail($sformatf(
         "%0d and %0d strays presented, expected 3 on each port",
         vif.strays_a - start_a,
         vif.strays_b - start_b
         ));
  submit(make_vec(VOP_SOFTMAX, VFMT_BF16, VFMT_BF16, 3, 300));
  wait_retired();

  // port B before the output pass starts, while port A streams
  desc = make_vec(VOP_SOFTMAX, VFMT_BF16, VFMT_BF16, 2, 8192);
  submit(desc);
  wait_read(0, x_beat(desc, 0, 100), 20000);
  start_b = vif.strays_b;
  repeat (4) begin
    pulse_stray(0, 1);
    wait_cycles(5);
  end
  if (vif.strays_b - start_b != 4)
    fail($sformatf("%0d strays presented on port B, expected 4", vif.strays_b - start_b));
  wait_retired();

  // the first cycle after a reset
  pulse_reset(2);
  pulse_stray(1, 1);
  reg_write(RegCtrl, 32'h1, 0);
  tracker_on = 1;
  submit(make_vec(VOP_RMSNORM, VFMT_FP32, VFMT_BF16, 3, 100));
  submit(make_vec(VOP_LAYERNORM, VFMT_E4M3, VFMT_E4M3, 3, 100));
  wait_retired();
endtask

// ============================================================================
// Validation codes and precedence
// ============================================================================
// Legal commands with fixed regions, SOFTMAX and LAYERNORM of 4 rows of 64
// BF16 elements (4 beats a row)
function automatic cmx_vec_desc_t base_softmax();
  cmx_vec_desc_t desc;
  desc          = '0;
  desc.opcode   = VOP_SOFTMAX;
  desc.in_fmt   = VFMT_BF16;
  desc.out_fmt  = VFMT_BF16;
  desc.rows     = 17'd4;
  desc.len      = 17'd64;
  desc.x_base   = 16'h1000;
  desc.x_stride = 16'd4;
  desc.y_base   = 16'h2000;
  desc.y_stride = 16'd4;
  desc.scale    = Fp32Log2e;
  return desc;
endfunction

function automatic cmx_vec_desc_t base_norm();
  cmx_vec_desc_t desc;
  desc        = base_softmax();
  desc.opcode = VOP_LAYERNORM;
  desc.scale  = 32'h0;
  desc.eps    = Fp32Eps;
  desc.p_base = 16'h3000;
  return desc;
endfunction

function automatic cmx_vec_desc_t with_bit(input cmx_vec_desc_t desc, input int index);
  logic [255:0] bits;
  bits        = desc;
  bits[index] = 1'b1;
  return cmx_vec_desc_t'(bits);
endfunction

typedef struct {
  cmx_vec_desc_t desc;
  int            code;
  string         what;
} vec_case_t;

function automatic void add_case(ref vec_case_t cases[$], input cmx_vec_desc_t desc, input int code,
                                 input string what);
  vec_case_t entry;
  entry.desc = desc;
  entry.code = code;
  entry.what = what;
  cases.push_back(entry);
endfunction

function automatic void validation_cases(ref vec_case_t cases[$]);
  cmx_vec_desc_t desc;
  cmx_vec_desc_t norm;
  logic [31:0] bad_scale[6] = '{
      32'h0,
      32'h8000_0000,
      32'h0000_0001,
      Fp32PosInf,
      Fp32NegInf,
      Fp32Nan
  };
  logic [31:0] bad_eps[5] = '{32'hBF80_0000, 32'h8000_0000, Fp32PosInf, Fp32Nan, 32'hFFC0_0000};
  int rsvd_bits[6] = '{12, 13, 32 + 17, 32 + 31, 64 + 20, 160 + 16};
  logic [3:0] bad_opcode[3] = '{4'd0, 4'd4, 4'd15};

  // opcode and formats
  foreach (bad_opcode[i]) begin
    desc        = base_softmax();
    desc.opcode = bad_opcode[i];
    add_case(cases, desc, ST_BAD_OPCODE, "opcode");
  end
  desc = base_softmax();
  desc.in_fmt = 2'd3;
  add_case(cases, desc, ST_BAD_FORMAT, "in_fmt 3");
  desc = base_norm();
  desc.out_fmt = 2'd3;
  add_case(cases, desc, ST_BAD_FORMAT, "out_fmt 3");

  // reserved bits, common and by opcode
  foreach (rsvd_bits[i]) begin
    add_case(cases, with_bit(base_softmax(), rsvd_bits[i]), ST_BAD_RESERVED, "reserved bit");
    add_case(cases, with_bit(base_norm(), rsvd_bits[i]), ST_BAD_RESERVED, "reserved bit");
  end
  desc = base_softmax();
  desc.eps = Fp32Eps;
  add_case(cases, desc, ST_BAD_RESERVED, "SOFTMAX eps");
  desc = base_softmax();
  desc.p_base = 16'h3000;
  add_case(cases, desc, ST_BAD_RESERVED, "SOFTMAX p_base");
  desc = base_softmax();
  desc.mask_offset = 18'd1;
  add_case(cases, desc, ST_BAD_RESERVED, "mask_offset without causal");
  norm = base_norm();
  norm.scale = Fp32One;
  add_case(cases, norm, ST_BAD_RESERVED, "norm scale");
  norm = base_norm();
  norm.causal = 1'b1;
  add_case(cases, norm, ST_BAD_RESERVED, "norm causal");
  norm = base_norm();
  norm.opcode = VOP_RMSNORM;
  norm.mask_offset = 18'h2_0000;
  add_case(cases, norm, ST_BAD_RESERVED, "norm mask_offset");

  // dimensions
  desc = base_softmax();
  desc.rows = 17'd0;
  add_case(cases, desc, ST_BAD_DIM, "R = 0");
  desc = base_norm();
  desc.len = 17'd0;
  add_case(cases, desc, ST_BAD_DIM, "L = 0");
  desc = base_softmax();
  desc.rows = 17'h1_0001;
  desc.x_stride = 16'd0;
  add_case(cases, desc, ST_BAD_DIM, "R = 65,537");
  desc = base_softmax();
  desc.rows = 17'd1;
  desc.len = 17'h1_0001;
  add_case(cases, desc, ST_BAD_DIM, "SOFTMAX L = 65,537");
  desc = base_norm();
  desc.rows = 17'd1;
  desc.len = 17'd8193;
  add_case(cases, desc, ST_BAD_DIM, "norm L = 8,193");

  // value fields
  foreach (bad_scale[i]) begin
    desc = base_softmax();
    desc.scale = bad_scale[i];
    add_case(cases, desc, StBadField, "scale");
  end
  foreach (bad_eps[i]) begin
    norm = base_norm();
    norm.eps = bad_eps[i];
    add_case(cases, norm, StBadField, "eps");
  end

  // regions
  desc = base_softmax();
  desc.x_base = 16'hFFFE;
  desc.rows = 17'd1;
  add_case(cases, desc, ST_BAD_REGION, "X past the end");
  desc = base_softmax();
  desc.y_base = 16'hFFF4;
  add_case(cases, desc, ST_BAD_REGION, "Y past the end");
  norm = base_norm();
  norm.p_base = 16'hFFFC;
  add_case(cases, norm, ST_BAD_REGION, "P past the end");
  desc = base_softmax();
  desc.x_stride = 16'd3;
  add_case(cases, desc, ST_BAD_REGION, "X stride below the row");
  norm = base_norm();
  norm.y_stride = 16'd3;
  add_case(cases, norm, ST_BAD_REGION, "Y stride below the row");
  desc = base_softmax();
  desc.rows = 17'h1_0000;
  desc.x_stride = 16'hFFFF;
  add_case(cases, desc, ST_BAD_REGION, "X end beyond 32 bits of beats");

  // overlap
  desc = base_softmax();
  desc.y_base = 16'h1002;
  add_case(cases, desc, ST_BAD_OVERLAP, "Y over X");
  desc = base_softmax();
  desc.in_place = 1'b1;
  desc.y_base = 16'h1004;
  add_case(cases, desc, ST_BAD_OVERLAP, "in place with another base");
  desc = base_softmax();
  desc.in_place = 1'b1;
  desc.x_stride = 16'd5;
  desc.y_base = 16'h1000;
  add_case(cases, desc, ST_BAD_OVERLAP, "in place with another stride");
  desc = base_softmax();
  desc.in_place = 1'b1;
  desc.out_fmt = VFMT_FP32;
  desc.y_base = 16'h1000;
  desc.y_stride = 16'd8;
  desc.x_stride = 16'd8;
  add_case(cases, desc, ST_BAD_OVERLAP, "in place with a wider output");
  norm = base_norm();
  norm.y_base = 16'h3006;
  add_case(cases, norm, ST_BAD_OVERLAP, "Y over P");
  desc = base_softmax();
  desc.y_base = 16'h003E;
  add_case(cases, desc, ST_BAD_OVERLAP, "Y over the ring");

  // precedence
  desc = base_softmax();
  desc.opcode = 4'd7;
  desc.in_fmt = 2'd3;
  add_case(cases, desc, ST_BAD_OPCODE, "opcode before format");
  desc = with_bit(base_softmax(), 12);
  desc.out_fmt = 2'd3;
  add_case(cases, desc, ST_BAD_FORMAT, "format before reserved");
  desc = with_bit(base_norm(), 160 + 20);
  desc.len = 17'd0;
  add_case(cases, desc, ST_BAD_RESERVED, "reserved before dimension");
  desc = base_softmax();
  desc.rows = 17'd0;
  desc.scale = 32'h0;
  add_case(cases, desc, ST_BAD_DIM, "dimension before field");
  norm = base_norm();
  norm.eps = Fp32NegInf;
  norm.x_base = 16'hFFFF;
  add_case(cases, norm, StBadField, "field before region");
  desc = base_softmax();
  desc.x_base = 16'hFFFE;
  desc.y_base = 16'hFFFC;
  desc.rows = 17'd1;
  add_case(cases, desc, ST_BAD_REGION, "region before overlap");
endfunction

// Legal commands at the edges of the rules
function automatic void legal_cases(ref vec_case_t cases[$]);
  cmx_vec_desc_t desc;
  cmx_vec_desc_t norm;

  desc = base_softmax();
  desc.y_base = 16'h1010;
  add_case(cases, desc, ST_OK, "Y touching the end of X");
  norm = base_norm();
  norm.x_base = 16'h3004;
  add_case(cases, norm, ST_OK, "X over beta");
  desc = base_softmax();
  desc.x_base = 16'h0030;
  add_case(cases, desc, ST_OK, "X over the ring");
  desc = base_softmax();
  desc.in_place = 1'b1;
  desc.y_base = 16'h1000;
  desc.out_fmt = VFMT_E4M3;
  add_case(cases, desc, ST_OK, "in place with a narrower output");
  desc = base_softmax();
  desc.in_place = 1'b1;
  add_case(cases, desc, ST_OK, "in_place set with separate regions");
  desc = base_softmax();
  desc.rows = 17'd1;
  desc.x_stride = 16'd0;
  desc.y_stride = 16'd0;
  add_case(cases, desc, ST_OK, "one row with stride 0");
  norm = base_norm();
  norm.opcode = VOP_RMSNORM;
  norm.eps = 32'h0000_0001;
  add_case(cases, norm, ST_OK, "subnormal eps");
  desc = base_softmax();
  desc.scale = {1'b1, 8'hFE, 23'h7F_FFFF};
  add_case(cases, desc, ST_OK, "largest negative scale");
  desc = base_softmax();
  desc.causal = 1'b1;
  desc.mask_offset = 18'h2_0000;
  add_case(cases, desc, ST_OK, "most negative mask offset");
  norm = base_norm();
  norm.y_base = 16'h3008;
  add_case(cases, norm, ST_OK, "Y touching the end of P");
endfunction

task automatic test_vec_validation();
  vec_case_t   cases [$];
  vec_case_t   legal [$];
  int unsigned count;

  engine_start(16'h0000, 4'b0000);
  validation_cases(cases);
  legal_cases(legal);

  // every malformed case, rung in groups of eight
  foreach (cases[i]) begin
    stage(cases[i].desc, cases[i].code);
    if (i % 8 == 0) doorbell_now();
  end
  doorbell_now();
  wait_retired();

  // legal cases get data; each runs alone as their regions are shared
  count = 0;
  foreach (legal[i]) begin
    fill_x(legal[i].desc, default_gen(legal[i].desc.opcode));
    if (legal[i].desc.in_place == 1'b0 || legal[i].desc.y_base != legal[i].desc.x_base)
      poke_random(legal[i].desc.y_base, y_end(legal[i].desc) - legal[i].desc.y_base);
    if (param_rows(legal[i].desc) != 0)
      fill_params(legal[i].desc, gen_range(-2, 1), gen_range(-3, 0));
    submit(legal[i].desc, ST_OK);
    wait_retired();
    compare_results();
    count++;
  end
  declare_checked(count);
endtask

// ============================================================================
// Malformed descriptors retire within 16 cycles of reaching the head
// ============================================================================
task automatic test_vec_desc_budget();
  vec_case_t cases[$];
  vec_case_t picks[$];
  longint unsigned taken;
  longint unsigned seen;
  longint unsigned earliest;
  longint unsigned worst_cold;
  longint unsigned worst_warm;
  int slot;
  int codes[7] = '{
      ST_BAD_OPCODE,
      ST_BAD_FORMAT,
      ST_BAD_RESERVED,
      ST_BAD_DIM,
      StBadField,
      ST_BAD_REGION,
      ST_BAD_OVERLAP
  };

  validation_cases(cases);
  foreach (codes[c]) begin
    foreach (cases[i]) begin
      if (cases[i].code == codes[c]) begin
        picks.push_back(cases[i]);
        break;
      end
    end
  end
  declare_checked(picks.size());
  engine_start(16'h0000, 4'b0010);
  alloc_range(16'h5000, 16'hFFC0);
  worst_cold      = 0;
  worst_warm      = 0;

  // cold: an empty ring, a read granted at once and answered in 4 cycles
  vif.rd_latency  = 4;
  vif.stall_a_pct = 0;
  vif.stall_b_pct = 0;
  ring_only       = 1;
  foreach (picks[i]) begin
    wait_cycles(10);
    stage(picks[i].desc, picks[i].code);
    doorbell(taken, 0);
    wait_irq(seen, 200);
    $display("BUDGET %-12s cold %0d cycles", code_name(picks[i].code), seen - taken);
    if (seen - taken > worst_cold) worst_cold = seen - taken;
    if (seen - taken > 16)
      fail($sformatf(
           "%s reported %0d cycles after the doorbell", code_name(picks[i].code), seen - taken));
    reg_write(RegIntStatus, 32'h2);
    wait_retired();
  end
  ring_only = 0;

  // warm: behind a running command under 20% read stalls
  vif.stall_a_pct = 20;
  vif.stall_b_pct = 20;
  foreach (picks[i]) begin
    wait_cycles(10);
    slot = int'(staged_tail[5:0]);
    stage(make_vec(VOP_SOFTMAX, VFMT_BF16, VFMT_BF16, 4, 256));
    stage(picks[i].desc, picks[i].code);
    doorbell(taken);
    wait_irq(seen, 50000);
    wait_retired();
    earliest = retire_after[slot] + 1;
    $display("BUDGET %-12s warm at most %0d cycles", code_name(picks[i].code), seen - earliest);
    if (seen - earliest > worst_warm) worst_warm = seen - earliest;
    if (seen < earliest || seen - earliest > 16)
      fail($sformatf(
           "%s behind a running command reported %0d cycles after it reached the head",
           code_name(
               picks[i].code
           ),
           seen - earliest
           ));
    reg_write(RegIntStatus, 32'h2);
  end
  $display("BUDGET worst cold %0d cycles, worst warm %0d cycles", worst_cold, worst_warm);
  result_note = $sformatf(" budget_cold=%0d budget_warm=%0d", worst_cold, worst_warm);
endtask
