// ============================================================================
// tests_vec_rate.svh : element rate from the first doorbell to the last write
// ============================================================================

// BF16 in and out. A LAYERNORM of 256 rows of 4,096 elements does not fit
// the scratchpad beside its result, so it runs as four commands of 64 rows
// on the same X, Y and parameters, which is the same work.
task automatic test_vec_rate(input int unsigned opcode, input int unsigned rows,
                             input int unsigned len, input int unsigned stall_pct);
  cmx_vec_desc_t   desc;
  longint unsigned start;
  longint unsigned span;
  int unsigned     commands;
  real             rate;
  real             target;

  commands = (rows * len * 2 / 32 > 32768) ? 4 : 1;
  if (len <= 16) target = 0.0;
  else target = (stall_pct == 0) ? 90.0 : 70.0;
  declare_checked(commands);
  engine_start(16'h0000);
  vif.stall_a_pct  = stall_pct;
  vif.stall_b_pct  = stall_pct;
  vif.wr_stall_pct = 0;

  desc             = vec_shape(opcode, VFMT_BF16, VFMT_BF16, rows / commands, len);
  desc.nan_policy  = 1'b0;
  desc.x_stride    = 16'(x_row_beats(desc));
  desc.y_stride    = 16'(y_row_beats(desc));
  desc             = vec_place(desc, default_gen(opcode));
  for (int i = 0; i < int'(commands); i++) stage(desc);
  doorbell(start, 0);
  wait_retired();

  span = last_write_cycle - start;
  rate = 100.0 * real'(rows) * real'(len) / (16.0 * real'(span));
  $display("RATE op=%s rows=%0d len=%0d commands=%0d stall=%0d%% cycles=%0d rate=%.2f%% target=%s",
           op_name(opcode), rows, len, commands, stall_pct, span, rate,
           (target == 0.0) ? "none" : $sformatf("%.0f%%", target));
  result_note = $sformatf(" rate=%.2f%%", rate);
  if (target != 0.0 && rate < target)
    fail($sformatf("element rate %.2f%% is below %.0f%%", rate, target));
endtask
