// ============================================================================
// tests_util.svh : MAC utilization on back-to-back INT8 GEMMs
// ============================================================================

task automatic test_util(input int unsigned stall_pct);
  cmx_desc_t       first;
  cmx_desc_t       second;
  longint unsigned start;
  longint unsigned span;
  real             macs;
  real             utilization;
  real             target;

  target = (stall_pct == 0) ? 90.0 : 70.0;
  declare_checked(2, 0);
  engine_start(16'h0000);
  vif.stall_a_pct = stall_pct;
  vif.stall_b_pct = stall_pct;
  vif.wr_stall_pct = 0;

  // two commands on the same operands with separate results
  first = make_gemm(256, 256, 1024, IN_I8_I8, OUT_I8);
  second = first;
  second.c_base = 16'(alloc(c_end(first) - first.c_base));
  poke_random(second.c_base, c_end(first) - first.c_base);
  stage(first);
  stage(second);
  doorbell(start, 0);
  wait_retired();

  span        = last_write_cycle - start;
  macs        = 2.0 * 256.0 * 256.0 * 1024.0;
  utilization = 100.0 * macs / (real'(Dim * Dim) * real'(span));
  $display("UTIL stall=%0d%% dim=%0d cycles=%0d utilization=%.2f%% target=%.0f%%", stall_pct, Dim,
           span, utilization, target);
  result_note = $sformatf(" utilization=%.2f%%", utilization);
  if (utilization < target)
    fail($sformatf("utilization %.2f%% is below %.0f%%", utilization, target));
endtask
