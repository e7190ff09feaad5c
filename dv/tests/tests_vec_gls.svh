// ============================================================================
// tests_vec_gls.svh : short gate-level test of the vector netlist
// ============================================================================

// Each input format once, a causal mask, gamma and beta, and a read error
// on the last input beat of the output pass
task automatic test_gls_vec();
  cmx_vec_desc_t desc;
  longint        beat;

  declare_checked(4);
  engine_start(16'h0000);

  desc             = vec_shape(VOP_SOFTMAX, VFMT_BF16, VFMT_BF16, 3, 40);
  desc.causal      = 1'b1;
  desc.mask_offset = 18'(20);
  submit(vec_place(desc, default_gen(VOP_SOFTMAX)));
  submit(make_vec(VOP_SOFTMAX, VFMT_FP32, VFMT_E4M3, 2, 20));
  submit(make_vec(VOP_LAYERNORM, VFMT_BF16, VFMT_FP32, 2, 33));

  desc = make_vec(VOP_LAYERNORM, VFMT_E4M3, VFMT_BF16, 2, 48);
  beat = last_x_beat(desc);
  set_bad(beat, 2);
  submit(desc);
  submit(make_vec(VOP_RMSNORM, VFMT_FP32, VFMT_BF16, 1, 24));
  wait_retired();

  set_bad(beat, 0);
endtask
