// ============================================================================
// tests_vec_corners.svh : numeric corners, masks and E4M3 streaming
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================
// Checks the logged reads against the beats that the commands may read. Each
// kept beat of X is read once on each port, and each parameter beat once on
// port B. Regions of the commands must not share beats.
function automatic void check_reads(input cmx_vec_desc_t descs[$], input bit suppress_free = 1);
  int unsigned allowed_a[longint];
  int unsigned allowed_b[longint];
  int unsigned seen_a   [longint];
  int unsigned seen_b   [longint];
  longint      beats;
  longint      beat;

  foreach (descs[i]) begin
    for (longint r = 0; r < descs[i].rows; r++) begin
      beats = ceil_div(kept_len(descs[i], r) * fmt_bytes(descs[i].in_fmt), 32);
      for (longint b = 0; b < beats; b++) begin
        beat = x_beat(descs[i], r, b);
        allowed_a[beat] = allowed_a.exists(beat) ? allowed_a[beat] + 1 : 1;
        allowed_b[beat] = allowed_b.exists(beat) ? allowed_b[beat] + 1 : 1;
      end
    end
    for (longint b = 0; b < param_rows(descs[i]) * param_beats(descs[i]); b++) begin
      beat = longint'(descs[i].p_base) + b;
      allowed_b[beat] = allowed_b.exists(beat) ? allowed_b[beat] + 1 : 1;
    end
  end

  foreach (read_log_a[i]) begin
    if (in_ring(read_log_a[i])) continue;
    beat = read_log_a[i];
    seen_a[beat] = seen_a.exists(beat) ? seen_a[beat] + 1 : 1;
    if (!allowed_a.exists(beat))
      fail($sformatf("port A read beat 0x%04x, which holds no kept element", beat));
  end
  foreach (read_log_b[i]) begin
    beat = read_log_b[i];
    seen_b[beat] = seen_b.exists(beat) ? seen_b[beat] + 1 : 1;
    if (!allowed_b.exists(beat))
      fail($sformatf("port B read beat 0x%04x, which holds no kept element", beat));
  end
  if (!suppress_free) return;
  foreach (allowed_a[beat])
  if (!seen_a.exists(beat) || seen_a[beat] != allowed_a[beat])
    fail($sformatf(
         "port A read beat 0x%04x %0d times, expected %0d",
         beat,
         seen_a.exists(
             beat
         ) ? seen_a[beat] : 0,
         allowed_a[beat]
         ));
  foreach (allowed_b[beat])
  if (!seen_b.exists(beat) || seen_b[beat] != allowed_b[beat])
    fail($sformatf(
         "port B read beat 0x%04x %0d times, expected %0d",
         beat,
         seen_b.exists(
             beat
         ) ? seen_b[beat] : 0,
         allowed_b[beat]
         ));
endfunction

// A whole row of one value, in the input format
function automatic void set_row_value(input cmx_vec_desc_t desc, input longint row,
                                      input real value);
  set_x_row(desc, row, bits_of(desc.in_fmt, value));
endfunction

// ============================================================================
// E4M3 input on a stall-free port with a short read latency
// ============================================================================
task automatic test_vec_e4m3_fast();
  int unsigned count;

  engine_start(16'h0000);
  count = 0;
  for (int latency = 1; latency <= 2; latency++) begin
    vif.rd_latency = latency;
    submit(make_vec(VOP_SOFTMAX, VFMT_E4M3, VFMT_BF16, 6, 2048));
    submit(make_vec(VOP_SOFTMAX, VFMT_E4M3, VFMT_E4M3, 3, 4096));
    submit(make_vec(VOP_SOFTMAX, VFMT_E4M3, VFMT_FP32, 4, 1000));
    submit(make_vec(VOP_LAYERNORM, VFMT_E4M3, VFMT_BF16, 4, 2048));
    submit(make_vec(VOP_RMSNORM, VFMT_E4M3, VFMT_E4M3, 4, 2048));
    submit(make_vec(VOP_SOFTMAX, VFMT_E4M3, VFMT_BF16, 64, 32));
    count += 6;
    wait_retired();
  end
  declare_checked(count);
endtask

// ============================================================================
// Values at the FP32 limits and degenerate statistics
// ============================================================================
task automatic test_vec_specials();
  cmx_vec_desc_t desc;
  int unsigned count;
  logic [31:0] limit_value;
  logic [31:0] high_value;
  logic [31:0] low_value;

  engine_start(16'h0000);
  count = 0;

  // 1.5 x 2^127 of either sign with c = log2 e
  for (int in_fmt = 0; in_fmt < 2; in_fmt++) begin
    for (int out_fmt = 0; out_fmt < 3; out_fmt++) begin
      limit_value = (in_fmt == VFMT_FP32) ? 32'h7F40_0000 : 32'h7F40;
      desc = vec_place(vec_shape(VOP_SOFTMAX, in_fmt, out_fmt, 4, 37), default_gen(VOP_SOFTMAX));
      set_x_row(desc, 0, limit_value | (32'h1 << (8 * fmt_bytes(in_fmt) - 1)));
      set_x_row(desc, 1, limit_value);
      set_x(desc, 2, 0, limit_value);
      set_x(desc, 3, 0, limit_value | (32'h1 << (8 * fmt_bytes(in_fmt) - 1)));
      set_x(desc, 3, 36, limit_value);
      submit(desc);
      count++;
    end
  end

  // a negative c with infinities of either sign, under both policies
  for (int in_fmt = 0; in_fmt < 2; in_fmt++) begin
    for (int policy = 0; policy < 2; policy++) begin
      desc            = vec_shape(VOP_SOFTMAX, in_fmt, VFMT_FP32, 5, 21);
      desc.scale      = {1'b1, Fp32Log2e[30:0]};
      desc.nan_policy = 1'(policy);
      desc            = vec_place(desc, default_gen(VOP_SOFTMAX));
      set_x(desc, 0, 3, inf_bits(in_fmt, 0));
      set_x(desc, 1, 20, inf_bits(in_fmt, 1));
      set_x_row(desc, 2, inf_bits(in_fmt, 0));
      set_x(desc, 3, 0, inf_bits(in_fmt, 0));
      set_x(desc, 3, 1, inf_bits(in_fmt, 1));
      set_x_row(desc, 4, inf_bits(in_fmt, 1));
      submit(desc);
      count++;
    end
  end

  // a row of -inf with a positive c
  desc = vec_place(vec_shape(VOP_SOFTMAX, VFMT_BF16, VFMT_BF16, 3, 50), default_gen(VOP_SOFTMAX));
  set_x_row(desc, 1, inf_bits(VFMT_BF16, 1));
  submit(desc);
  count++;

  // RMSNORM rows of 2^70 and 2^-70 with eps = 0
  for (int in_fmt = 0; in_fmt < 2; in_fmt++) begin
    high_value = (in_fmt == VFMT_FP32) ? 32'h6280_0000 : 32'h6280;
    low_value = (in_fmt == VFMT_FP32) ? 32'h1C80_0000 : 32'h1C80;
    desc = vec_shape(VOP_RMSNORM, in_fmt, (in_fmt == 0) ? VFMT_BF16 : VFMT_FP32, 5, 40);
    desc.eps = 32'h0;
    desc = vec_place(desc, default_gen(VOP_RMSNORM));
    set_x_row(desc, 0, high_value);
    set_x_row(desc, 1, low_value);
    for (int j = 0; j < 40; j += 2)
    set_x(desc, 2, j, high_value | (32'h1 << (8 * fmt_bytes(in_fmt) - 1)));
    for (int j = 0; j < 40; j++) set_x(desc, 3, j, normal_bits(in_fmt, 1'($urandom), 68 + j % 4));
    for (int j = 0; j < 40; j++) set_x(desc, 4, j, normal_bits(in_fmt, 1'($urandom), -72 + j % 4));
    submit(desc);
    count++;
  end

  // LAYERNORM whose mean is 2^8 standard deviations, with and without eps
  for (int with_eps = 0; with_eps < 2; with_eps++) begin
    desc = vec_shape(VOP_LAYERNORM, VFMT_FP32, VFMT_FP32, 4, 300);
    desc.eps = with_eps ? Fp32Eps : 32'h0;
    desc = vec_place(desc, default_gen(VOP_LAYERNORM));
    for (int r = 0; r < 4; r++)
    for (int j = 0; j < 300; j++)
    set_x(desc, r, j, fp32_of(
          (r % 2 ? -1024.0 : 1024.0) + 8.0 * ($urandom_range(1000, 0) / 1000.0 - 0.5)));
    submit(desc);
    count++;
  end
  desc =
      vec_place(vec_shape(VOP_LAYERNORM, VFMT_BF16, VFMT_BF16, 2, 64), default_gen(VOP_LAYERNORM));
  for (int j = 0; j < 64; j++) set_x(desc, 0, j, bits_of(VFMT_BF16, 512.0 + 4.0 * (j % 3) - 4.0));
  submit(desc);
  count++;

  // constant rows with eps = 0
  for (int opcode = VOP_LAYERNORM; opcode <= VOP_RMSNORM; opcode++) begin
    for (int in_fmt = 0; in_fmt < 3; in_fmt++) begin
      desc = vec_shape(opcode, in_fmt, (in_fmt + 1) % 3, 3, 45);
      desc.eps = 32'h0;
      desc = vec_place(desc, default_gen(opcode));
      set_row_value(desc, 0, 1.5);
      set_row_value(desc, 1, -0.75);
      set_x_row(desc, 2, zero_bits(in_fmt, 0));
      submit(desc);
      count++;
    end
  end
  declare_checked(count);
endtask

// ============================================================================
// A NaN or an infinity in the first and in the last element
// ============================================================================
task automatic test_vec_nan_edges();
  cmx_vec_desc_t desc;
  int unsigned   count;
  int unsigned   len;

  engine_start(16'h0000);
  count = 0;
  for (int opcode = 1; opcode <= 3; opcode++)
    for (int in_fmt = 0; in_fmt < 3; in_fmt++)
      for (int policy = 0; policy < 2; policy++) begin
        len             = $urandom_range(100, 17);
        desc            = vec_shape(opcode, in_fmt, $urandom_range(2, 0), 5, len);
        desc.nan_policy = 1'(policy);
        desc            = vec_place(desc, default_gen(opcode));
        set_x(desc, 0, 0, nan_bits(in_fmt, 1'($urandom)));
        set_x(desc, 1, len - 1, nan_bits(in_fmt, 1'($urandom)));
        set_x(desc, 3, 0, nan_bits(in_fmt, 1'($urandom)));
        set_x(desc, 3, len - 1, nan_bits(in_fmt, 1'($urandom)));
        if (in_fmt != VFMT_E4M3)
          set_x(desc, 4, (opcode == VOP_SOFTMAX) ? len - 1 : 0, inf_bits(in_fmt, 0));
        submit(desc);
        count++;
      end
  declare_checked(count);
endtask

// ============================================================================
// Causal masks, and the beats that each pass reads
// ============================================================================
task automatic test_vec_masks();
  cmx_vec_desc_t descs  [$];
  cmx_vec_desc_t desc;
  int            offsets[6] = '{-9, -1, 0, 5, 40, 200};

  engine_start(16'h0000);
  write_logging = 1;
  foreach (offsets[i]) begin
    desc             = vec_shape(VOP_SOFTMAX, i % 3, (i + 1) % 3, 8, 70 + 13 * i);
    desc.causal      = 1'b1;
    desc.mask_offset = 18'(offsets[i]);
    desc             = vec_place(desc, special_gen(VOP_SOFTMAX));
    descs.push_back(desc);
    submit(desc);
  end

  // every row fully masked
  desc             = vec_shape(VOP_SOFTMAX, VFMT_BF16, VFMT_BF16, 4, 64);
  desc.causal      = 1'b1;
  desc.mask_offset = -18'sd5;
  desc             = vec_place(desc, default_gen(VOP_SOFTMAX));
  descs.push_back(desc);
  submit(desc);

  // the norms read every beat
  descs.push_back(make_vec(VOP_LAYERNORM, VFMT_FP32, VFMT_BF16, 3, 77));
  submit(descs[$]);
  descs.push_back(make_vec(VOP_RMSNORM, VFMT_E4M3, VFMT_BF16, 3, 77));
  submit(descs[$]);
  wait_retired();
  check_reads(descs);
  write_logging = 0;
  declare_checked(descs.size());
endtask
