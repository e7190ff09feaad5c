// ============================================================================
// tests_vec_cover.svh : directed tests for the vector cover points
// ============================================================================

// ============================================================================
// Input classes of each operation
// ============================================================================
task automatic test_vec_cover_classes();
  cmx_vec_desc_t desc;
  int unsigned   count;

  engine_start(16'h0000);
  count = 0;
  for (int opcode = 1; opcode <= 3; opcode++) begin
    for (int in_fmt = VFMT_FP32; in_fmt <= VFMT_BF16; in_fmt++) begin
      desc = vec_shape(opcode, in_fmt, VFMT_BF16, 5, 24);
      desc = vec_place(desc, default_gen(opcode));
      set_x(desc, 0, 3, nan_bits(in_fmt, 0));
      set_x(desc, 1, 5, inf_bits(in_fmt, 0));
      set_x(desc, 2, 7, inf_bits(in_fmt, 1));
      set_x(desc, 3, 9, subnormal_bits(in_fmt, 1));
      set_x(desc, 4, 11, zero_bits(in_fmt, 0));
      submit(desc);
      count++;
    end
  end

  // a negative scale swaps the two infinities of t
  desc       = vec_shape(VOP_SOFTMAX, VFMT_BF16, VFMT_FP32, 2, 24);
  desc.scale = {1'b1, Fp32Log2e[30:0]};
  desc       = vec_place(desc, default_gen(VOP_SOFTMAX));
  set_x(desc, 0, 0, inf_bits(VFMT_BF16, 0));
  set_x(desc, 1, 23, inf_bits(VFMT_BF16, 1));
  submit(desc);
  count++;

  // E4M3 has no infinity
  desc = vec_shape(VOP_LAYERNORM, VFMT_E4M3, VFMT_E4M3, 2, 40);
  desc = vec_place(desc, default_gen(VOP_LAYERNORM));
  set_x(desc, 0, 2, nan_bits(VFMT_E4M3, 1));
  set_x(desc, 1, 39, subnormal_bits(VFMT_E4M3, 0));
  submit(desc);
  count++;
  declare_checked(count);
endtask

// ============================================================================
// Read errors at the first, a middle and the last beat of each stream
// ============================================================================
task automatic test_vec_cover_errors();
  cmx_vec_desc_t   desc;
  longint unsigned taken;
  longint          slot_beat[3];
  int              slot;

  engine_start(16'h0000);

  // statistics pass, BF16 rows of four beats
  desc = make_vec(VOP_SOFTMAX, VFMT_BF16, VFMT_BF16, 3, 64);
  set_bad(x_beat(desc, 0, 0), 1);
  set_bad(x_beat(desc, 1, 2), 1);
  set_bad(x_beat(desc, 2, 3), 1);
  submit(desc, ST_READ_ERROR);

  // output pass, FP32 rows of five beats
  desc = make_vec(VOP_RMSNORM, VFMT_FP32, VFMT_BF16, 3, 40);
  set_bad(x_beat(desc, 0, 0), 2);
  set_bad(x_beat(desc, 1, 2), 2);
  set_bad(x_beat(desc, 2, 4), 2);
  submit(desc, ST_READ_ERROR);

  // parameter load of 7 gamma and 7 beta beats
  desc = make_vec(VOP_LAYERNORM, VFMT_BF16, VFMT_E4M3, 2, 100);
  set_bad(desc.p_base, 2);
  set_bad(desc.p_base + 8, 2);
  set_bad(p_end(desc) - 1, 2);
  submit(desc, ST_READ_ERROR);
  wait_retired();

  // three descriptors behind one doorbell
  slot = int'(staged_tail[5:0]);
  for (int i = 0; i < 3; i++) begin
    slot_beat[i] = longint'(ring_base) + (slot + i) % int'(RingSlots);
    set_bad(slot_beat[i], 1);
    stage(make_vec(VOP_RMSNORM, VFMT_BF16, VFMT_BF16, 2, 30), ST_DESC_READ_ERROR);
  end
  doorbell(taken);
  wait_retired();
  foreach (slot_beat[i]) set_bad(slot_beat[i], 0);

  // the block carries on
  submit(make_vec(VOP_SOFTMAX, VFMT_E4M3, VFMT_FP32, 2, 50));
  declare_checked(1);
endtask

// ============================================================================
// Abort in each phase of a command
// ============================================================================
task automatic test_vec_cover_aborts();
  cmx_vec_desc_t desc;
  int unsigned   count;
  int            slot;

  engine_start(16'h0000, 4'b0100);
  count = 0;

  // idle, after a command has retired
  submit(make_vec(VOP_SOFTMAX, VFMT_BF16, VFMT_BF16, 2, 40));
  wait_retired();
  count++;
  abort_checked("in idle");
  resume_after_abort();

  // parameter load, in the gamma row of 512 beats
  desc = make_vec(VOP_LAYERNORM, VFMT_BF16, VFMT_BF16, 2, VecMaxLenNorm);
  slot = int'(staged_tail[5:0]);
  submit(desc);
  wait_read(1, desc.p_base + 40, 20000);
  abort_checked("in the parameter load");
  wait_retired();
  expect_aborted(slot, "abort in the parameter load");
  resume_after_abort();

  // statistics pass, before row 0 ends
  desc = make_vec(VOP_SOFTMAX, VFMT_BF16, VFMT_BF16, 2, 8192);
  slot = int'(staged_tail[5:0]);
  submit(desc);
  wait_read(0, x_beat(desc, 0, 100), 20000);
  abort_checked("in the statistics pass");
  wait_retired();
  expect_aborted(slot, "abort in the statistics pass");
  resume_after_abort();

  // output pass, in row 1
  desc = make_vec(VOP_SOFTMAX, VFMT_BF16, VFMT_BF16, 3, 1024);
  slot = int'(staged_tail[5:0]);
  submit(desc);
  wait_read(1, x_beat(desc, 1, 10), 20000);
  abort_checked("in the output pass");
  wait_retired();
  expect_aborted(slot, "abort in the output pass");
  resume_after_abort();

  // last writes: every read is taken while the write port is held
  vif.hold_wr = 1'b1;
  desc = make_vec(VOP_SOFTMAX, VFMT_BF16, VFMT_BF16, 1, 64);
  slot = int'(staged_tail[5:0]);
  submit(desc);
  wait_read(1, last_x_beat(desc), 20000);
  wait_cycles(40);
  fork
    begin
      wait_cycles(20);
      vif.hold_wr = 1'b0;
    end
  join_none
  abort_checked("in the last writes");
  wait_retired();
  expect_aborted(slot, "abort in the last writes");
  resume_after_abort();

  // a clean command after the aborts
  submit(make_vec(VOP_RMSNORM, VFMT_FP32, VFMT_FP32, 3, 70));
  wait_retired();
  count++;
  declare_checked(count);
endtask

// ============================================================================
// Full statistics FIFO, output buffer and read credits
// ============================================================================
task automatic test_vec_cover_full();
  engine_start(16'h0000);

  // One-beat rows behind a held write port. The output buffer fills, port B
  // keeps its 32 credits in the response FIFO, and port A runs on until 64
  // rows wait in the statistics FIFO.
  vif.hold_wr = 1'b1;
  submit(make_vec(VOP_SOFTMAX, VFMT_BF16, VFMT_BF16, 160, 16));
  wait_cycles(600);
  vif.hold_wr = 1'b0;
  wait_retired();

  // A read latency above the credit count leaves 32 reads open on each port
  vif.rd_latency = 48;
  submit(make_vec(VOP_SOFTMAX, VFMT_BF16, VFMT_BF16, 2, 2048));
  wait_retired();
  declare_checked(2);
endtask
