// ============================================================================
// tests_gls.svh : short gate-level test of the synthesized netlist
// ============================================================================

// INT8 GEMM with edge tiles, then one with a read error on its last A beat
task automatic test_gls_gemm();
  cmx_desc_t desc;
  longint    beat;

  declare_checked(2, 0);
  engine_start(16'h0000);
  submit(make_gemm(Dim + 3, Dim + 1, 20, IN_I8_I8, OUT_I8));

  desc = make_gemm(Dim + 2, Dim - 1, 12);
  beat = longint'(desc.a_base) + (longint'(desc.m) - 1) * desc.a_stride + a_row_beats(desc) - 1;
  cmx_spad_set_bad(int'(beat), 1);
  submit(desc);
  submit(make_gemm(Dim, Dim, 8));
  wait_retired();

  cmx_spad_set_bad(int'(beat), 0);
endtask
