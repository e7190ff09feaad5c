// ============================================================================
// tests_validation.svh : descriptor validation codes and report budget
// ============================================================================

// ============================================================================
// Base descriptors
// ============================================================================
// Valid regions with the ring at beat 0: A 0x100, B 0x200, C 0x300, P 0x400
function automatic cmx_desc_t base_gemm();
  cmx_desc_t desc;
  desc           = '0;
  desc.opcode    = OP_GEMM;
  desc.m         = 13'd16;
  desc.n         = 13'd16;
  desc.w2.gemm.k = 17'd64;
  desc.a_base    = 16'h0100;
  desc.a_stride  = 12'd2;
  desc.b_base    = 16'h0200;
  desc.b_stride  = 12'd1;
  desc.c_base    = 16'h0300;
  desc.c_stride  = 12'd1;
  desc.p_base    = 16'h0400;
  return desc;
endfunction

// 8 x 8 image, 16 channels, 3 x 3 kernel: A 0x1000, B 0x2000, C 0x3000, P 0x4000
function automatic cmx_desc_t base_conv();
  cmx_desc_t desc;
  desc             = '0;
  desc.opcode      = OP_CONV;
  desc.m           = 13'd64;
  desc.n           = 13'd16;
  desc.w2.conv.ch  = 13'd16;
  desc.w2.conv.ow  = 13'd8;
  desc.height      = 13'd8;
  desc.width       = 13'd8;
  desc.kh          = 3'd3;
  desc.kw          = 3'd3;
  desc.conv_stride = 3'd1;
  desc.dilation    = 3'd1;
  desc.pad_top     = 3'd1;
  desc.pad_left    = 3'd1;
  desc.a_base      = 16'h1000;
  desc.a_stride    = 12'd1;
  desc.b_base      = 16'h2000;
  desc.b_stride    = 12'd1;
  desc.c_base      = 16'h3000;
  desc.c_stride    = 12'd1;
  desc.p_base      = 16'h4000;
  return desc;
endfunction

// Stages a malformed descriptor and rings in batches that fit the ring
task automatic expect_code(input cmx_desc_t desc, input int code);
  longint unsigned taken;
  stage(desc, code);
  if (7'(staged_tail - sw_tail) >= 7'd48) begin
    doorbell(taken);
    wait_retired();
  end
endtask

task automatic flush_codes();
  longint unsigned taken;
  if (staged_tail != sw_tail) doorbell(taken);
  wait_retired();
endtask

// ============================================================================
// Every validation code, with no access beyond the descriptor reads
// ============================================================================
task automatic test_validation();
  cmx_desc_t         desc;
  logic      [255:0] bits;
  int                opcodes  [] = '{0, 3, 4, 8, 15};
  int                mn_bad   [] = '{0, 4097, 8191};
  int                k_bad    [] = '{0, 65537, 131071};
  int                image_bad[] = '{0, 4097};
  int                step_bad [] = '{0, 5, 7};

  declare_checked(0, 0);
  engine_start(16'h0000);
  ring_only = 1;

  // opcode
  foreach (opcodes[i]) begin
    desc = base_gemm();
    desc.opcode = 4'(opcodes[i]);
    expect_code(desc, ST_BAD_OPCODE);
  end
  desc        = base_gemm();
  desc.opcode = 4'd0;
  desc.in_fmt = 2'd3;
  desc.m      = 13'd0;
  expect_code(desc, ST_BAD_OPCODE);
  desc = base_gemm();
  desc.opcode = 4'd3;
  desc.height = 13'd5;
  expect_code(desc, ST_BAD_OPCODE);

  // format
  desc = base_gemm();
  desc.in_fmt = 2'd3;
  expect_code(desc, ST_BAD_FORMAT);
  desc = base_conv();
  desc.in_fmt = 2'd3;
  expect_code(desc, ST_BAD_FORMAT);
  desc        = base_gemm();
  desc.in_fmt = 2'd3;
  desc.height = 13'd1;
  desc.m      = 13'd0;
  expect_code(desc, ST_BAD_FORMAT);

  // every reserved bit of both opcodes
  for (int b = 0; b < 256; b++) begin
    if (RsvdMaskGemm[b]) begin
      bits = base_gemm();
      bits[b] = 1'b1;
      expect_code(cmx_desc_t'(bits), ST_BAD_RESERVED);
    end
    if (RsvdMaskConv[b]) begin
      bits = base_conv();
      bits[b] = 1'b1;
      expect_code(cmx_desc_t'(bits), ST_BAD_RESERVED);
    end
  end
  bits = base_gemm();
  bits[96] = 1'b1;
  desc = cmx_desc_t'(bits);
  desc.m = 13'd0;
  expect_code(desc, ST_BAD_RESERVED);

  // GEMM dimensions
  foreach (mn_bad[i]) begin
    desc   = base_gemm();
    desc.m = 13'(mn_bad[i]);
    expect_code(desc, ST_BAD_DIM);
    desc   = base_gemm();
    desc.n = 13'(mn_bad[i]);
    expect_code(desc, ST_BAD_DIM);
  end
  foreach (k_bad[i]) begin
    desc = base_gemm();
    desc.w2.gemm.k = 17'(k_bad[i]);
    expect_code(desc, ST_BAD_DIM);
  end
  desc        = base_gemm();
  desc.m      = 13'd0;
  desc.a_base = 16'hFFF0;
  expect_code(desc, ST_BAD_DIM);

  // CONV dimensions
  foreach (image_bad[i]) begin
    desc = base_conv();
    desc.height = 13'(image_bad[i]);
    expect_code(desc, ST_BAD_DIM);
    desc = base_conv();
    desc.width = 13'(image_bad[i]);
    expect_code(desc, ST_BAD_DIM);
    desc = base_conv();
    desc.w2.conv.ow = 13'(image_bad[i]);
    expect_code(desc, ST_BAD_DIM);
    desc = base_conv();
    desc.w2.conv.ch = 13'(image_bad[i]);
    expect_code(desc, ST_BAD_DIM);
    desc   = base_conv();
    desc.m = 13'(image_bad[i]);
    expect_code(desc, ST_BAD_DIM);
    desc   = base_conv();
    desc.n = 13'(image_bad[i]);
    expect_code(desc, ST_BAD_DIM);
  end
  desc = base_conv();
  desc.kh = 3'd0;
  expect_code(desc, ST_BAD_DIM);
  desc = base_conv();
  desc.kw = 3'd0;
  expect_code(desc, ST_BAD_DIM);
  foreach (step_bad[i]) begin
    desc = base_conv();
    desc.conv_stride = 3'(step_bad[i]);
    expect_code(desc, ST_BAD_DIM);
    desc = base_conv();
    desc.dilation = 3'(step_bad[i]);
    expect_code(desc, ST_BAD_DIM);
  end
  desc            = base_conv();
  desc.kh         = 3'd7;
  desc.kw         = 3'd7;
  desc.w2.conv.ch = 13'd1338;
  expect_code(desc, ST_BAD_DIM);

  // K of exactly 65,536 passes the dimension check and fails on the C stride
  desc            = base_conv();
  desc.height     = 13'd1;
  desc.width      = 13'd1;
  desc.m          = 13'd1;
  desc.w2.conv.ow = 13'd1;
  desc.kh         = 3'd4;
  desc.kw         = 3'd4;
  desc.w2.conv.ch = 13'd4096;
  desc.a_stride   = 12'd128;
  desc.b_stride   = 12'd0;
  desc.c_stride   = 12'd0;
  expect_code(desc, ST_BAD_REGION);

  // regions past the end, computed without wrapping
  desc = base_gemm();
  desc.a_base = 16'(SpadBeats - (a_end(desc) - desc.a_base) + 1);
  expect_code(desc, ST_BAD_REGION);
  desc           = base_gemm();
  desc.m         = 13'd1;
  desc.w2.gemm.k = 17'd65536;
  desc.a_stride  = 12'd0;
  desc.a_base    = 16'hFF00;
  desc.c_base    = 16'h0500;
  expect_code(desc, ST_BAD_REGION);
  desc          = base_gemm();
  desc.m        = 13'd4096;
  desc.a_stride = 12'd4095;
  desc.c_base   = 16'h0500;
  expect_code(desc, ST_BAD_REGION);
  desc = base_gemm();
  desc.b_base = 16'(SpadBeats - (b_end(desc) - desc.b_base) + 1);
  expect_code(desc, ST_BAD_REGION);
  desc = base_gemm();
  desc.w2.gemm.k = 17'd65536;
  desc.b_stride  = 12'd4095;
  desc.a_stride  = 12'd0;
  desc.b_base    = 16'h0600;
  expect_code(desc, ST_BAD_REGION);
  desc = base_gemm();
  desc.c_base = 16'(SpadBeats - (c_end(desc) - desc.c_base) + 1);
  expect_code(desc, ST_BAD_REGION);
  desc = base_gemm();
  desc.p_base = 16'(SpadBeats - p_beats(desc) + 1);
  expect_code(desc, ST_BAD_REGION);
  desc        = base_gemm();
  desc.in_fmt = IN_I8_I4;
  desc.n      = 13'd65;
  desc.p_base = 16'(SpadBeats - p_beats(desc) + 1);
  expect_code(desc, ST_BAD_REGION);

  // output row stride below the row length
  desc = base_gemm();
  desc.c_stride = 12'd0;
  expect_code(desc, ST_BAD_REGION);
  desc          = base_gemm();
  desc.n        = 13'd64;
  desc.out_fmt  = OUT_FP32;
  desc.c_stride = 12'd7;
  desc.p_base   = 16'h0500;
  expect_code(desc, ST_BAD_REGION);

  // CONV pixel stride and image region
  desc = base_conv();
  desc.a_stride = 12'd0;
  expect_code(desc, ST_BAD_REGION);
  desc = base_conv();
  desc.w2.conv.ch = 13'd40;
  desc.a_stride = 12'd1;
  expect_code(desc, ST_BAD_REGION);
  desc = base_conv();
  desc.a_base = 16'(SpadBeats - (a_end(desc) - desc.a_base) + 1);
  expect_code(desc, ST_BAD_REGION);
  desc = base_conv();
  desc.b_base = 16'(SpadBeats - (b_end(desc) - desc.b_base) + 1);
  expect_code(desc, ST_BAD_REGION);

  // a region error hides an overlap
  desc = base_gemm();
  desc.c_base = 16'h0200;
  desc.c_stride = 12'd0;
  expect_code(desc, ST_BAD_REGION);

  // overlaps
  desc = base_gemm();
  desc.c_base = 16'h0203;
  expect_code(desc, ST_BAD_OVERLAP);
  desc = base_gemm();
  desc.c_base = 16'h03FB;
  expect_code(desc, ST_BAD_OVERLAP);
  desc = base_gemm();
  desc.c_base = 16'h0030;
  expect_code(desc, ST_BAD_OVERLAP);
  desc        = base_gemm();
  desc.c_base = 16'h0031;
  desc.m      = 13'd15;
  expect_code(desc, ST_BAD_OVERLAP);
  desc = base_gemm();
  desc.c_base = 16'h0101;
  expect_code(desc, ST_BAD_OVERLAP);
  desc = base_gemm();
  desc.c_base = desc.a_base;
  desc.c_stride = desc.a_stride;
  expect_code(desc, ST_BAD_OVERLAP);
  desc          = base_gemm();
  desc.in_place = 1'b1;
  desc.n        = 13'(Dim + 1);
  desc.c_base   = desc.a_base;
  desc.c_stride = desc.a_stride;
  expect_code(desc, ST_BAD_OVERLAP);
  desc          = base_gemm();
  desc.in_place = 1'b1;
  desc.n        = 13'(Dim);
  desc.c_base   = desc.a_base;
  desc.c_stride = desc.a_stride + 1;
  expect_code(desc, ST_BAD_OVERLAP);
  desc          = base_gemm();
  desc.in_place = 1'b1;
  desc.n        = 13'(Dim);
  desc.c_base   = desc.a_base + 1;
  desc.c_stride = desc.a_stride;
  expect_code(desc, ST_BAD_OVERLAP);
  desc = base_gemm();
  desc.in_place = 1'b1;
  desc.c_base = 16'h0203;
  expect_code(desc, ST_BAD_OVERLAP);
  desc          = base_conv();
  desc.in_place = 1'b1;
  desc.n        = 13'(Dim);
  desc.c_base   = desc.a_base;
  desc.c_stride = desc.a_stride;
  expect_code(desc, ST_BAD_OVERLAP);
  desc = base_conv();
  desc.c_base = 16'h2010;
  expect_code(desc, ST_BAD_OVERLAP);

  flush_codes();
  ring_only = 0;
endtask

// ============================================================================
// Malformed descriptor report within 16 cycles of reaching the head
// ============================================================================
task automatic test_desc_budget();
  cmx_desc_t bad[6];
  int codes[6] = '{
      ST_BAD_OPCODE,
      ST_BAD_FORMAT,
      ST_BAD_RESERVED,
      ST_BAD_DIM,
      ST_BAD_REGION,
      ST_BAD_OVERLAP
  };
  longint unsigned taken;
  longint unsigned seen;
  longint unsigned earliest;
  longint unsigned worst_cold = 0;
  longint unsigned worst_warm = 0;
  int slot;
  logic [255:0] bits;

  bad[0]           = base_gemm();
  bad[0].opcode    = 4'd0;
  bad[1]           = base_gemm();
  bad[1].in_fmt    = 2'd3;
  bits             = base_gemm();
  bits[96]         = 1'b1;
  bad[2]           = cmx_desc_t'(bits);
  bad[3]           = base_gemm();
  bad[3].w2.gemm.k = 17'd0;
  bad[4]           = base_gemm();
  bad[4].m         = 13'd4096;
  bad[4].a_stride  = 12'd4095;
  bad[4].c_base    = 16'h0500;
  bad[5]           = base_gemm();
  bad[5].c_base    = 16'h0203;

  declare_checked(6, 0);
  engine_start(16'h0000, 4'b0010);
  alloc_range(16'h5000, 16'hFFC0);

  // cold: an empty ring, a read granted at once and answered in 4 cycles
  vif.rd_latency = 4;
  vif.stall_a_pct = 0;
  vif.stall_b_pct = 0;
  ring_only = 1;
  foreach (bad[i]) begin
    wait_cycles(10);
    stage(bad[i], codes[i]);
    doorbell(taken, 0);
    wait_irq(seen, 200);
    $display("BUDGET %-12s cold %0d cycles", code_name(codes[i]), seen - taken);
    if (seen - taken > worst_cold) worst_cold = seen - taken;
    if (seen - taken > 16)
      fail($sformatf("%s reported %0d cycles after the doorbell", code_name(codes[i]), seen - taken
           ));
    reg_write(RegIntStatus, 32'h2);
    wait_retired();
  end
  ring_only = 0;

  // warm: behind a running command under 20% read stalls
  vif.stall_a_pct = 20;
  vif.stall_b_pct = 20;
  foreach (bad[i]) begin
    wait_cycles(10);
    slot = int'(staged_tail[5:0]);
    stage(make_gemm(Dim, Dim, 128));
    stage(bad[i], codes[i]);
    doorbell(taken);
    wait_irq(seen, 50000);
    wait_retired();
    earliest = retire_after[slot] + 1;
    $display("BUDGET %-12s warm at most %0d cycles", code_name(codes[i]), seen - earliest);
    if (seen - earliest > worst_warm) worst_warm = seen - earliest;
    if (seen < earliest || seen - earliest > 16)
      fail($sformatf(
           "%s behind a running command reported %0d cycles after it reached the head",
           code_name(
               codes[i]
           ),
           seen - earliest
           ));
    reg_write(RegIntStatus, 32'h2);
  end
  result_note = $sformatf(" cold=%0d warm<=%0d", worst_cold, worst_warm);
endtask
