rtl/cmx_pkg.sv
rtl/cmx_fifo.sv
rtl/cmx_regfile_model.sv
rtl/fakeregfile_32x46.sv
rtl/fakeregfile_64x64.sv
rtl/fakeregfile_128x64.sv
rtl/cmx_ram_1r1w.sv
rtl/cmx_ram_fifo.sv
rtl/cmx_reset_sync.sv
rtl/cmx_rd_mux.sv
rtl/cmx_csr.sv
rtl/cmx_desc_check.sv
rtl/cmx_cmd_ring.sv
rtl/cmx_seq.sv
rtl/cmx_agen_a.sv
rtl/cmx_agen_b.sv
rtl/cmx_screen.sv
rtl/cmx_screen_count.sv
rtl/cmx_stage_a.sv
rtl/cmx_stage_b.sv
rtl/cmx_feed.sv
rtl/cmx_pe.sv
rtl/cmx_pe_array.sv
rtl/cmx_post_lane.sv
rtl/cmx_post.sv
rtl/cmx_writer.sv
rtl/cmx_top.sv
