rtl/cmx_pkg.sv
rtl/cmx_vec_pkg.sv
rtl/cmx_fifo.sv
rtl/cmx_regfile_model.sv
rtl/fakeregfile_32x46.sv
rtl/fakeregfile_64x64.sv
rtl/fakeregfile_128x64.sv
rtl/fakeram7_256x256.sv
rtl/cmx_ram_1r1w.sv
rtl/cmx_ram_1p.sv
rtl/cmx_ram_fifo.sv
rtl/cmx_reset_sync.sv
rtl/cmx_rd_mux.sv
rtl/cmx_csr.sv
rtl/cmx_cmd_ring.sv
rtl/cmx_screen_count.sv
rtl/cmx_fp_imul.sv
rtl/cmx_fp_newton_round.sv
rtl/cmx_fp_add.sv
rtl/cmx_fp_mul.sv
rtl/cmx_fp_ceil.sv
rtl/cmx_fp_exp2.sv
rtl/cmx_fp_recip.sv
rtl/cmx_fp_rsqrt.sv
rtl/cmx_fp_decode.sv
rtl/cmx_fp_encode.sv
rtl/cmx_fp_to_fixed.sv
rtl/cmx_fp_from_fixed.sv
rtl/cmx_vec_desc_check.sv
rtl/cmx_vec_seq.sv
rtl/cmx_vec_agen.sv
rtl/cmx_vec_unpack.sv
rtl/cmx_vec_stats_lane.sv
rtl/cmx_vec_stats.sv
rtl/cmx_vec_rowmath.sv
rtl/cmx_vec_params.sv
rtl/cmx_vec_out_lane.sv
rtl/cmx_vec_out.sv
rtl/cmx_vec_writer.sv
rtl/cmx_vec_top.sv
