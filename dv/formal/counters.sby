# ============================================================================
# counters.sby : saturating counters of csr, screen, post and writer
# ============================================================================
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FORMAL cmx_pkg.sv cmx_fifo.sv cmx_ram_1r1w.sv cmx_csr.sv cmx_screen_count.sv cmx_post_lane.sv cmx_post.sv cmx_writer.sv fv_counters.sv --top fv_counters
prep -top fv_counters
flatten
cutpoint fv_counters/u_post.sat_add
opt_clean

[files]
../../rtl/cmx_pkg.sv
../../rtl/cmx_fifo.sv
../../rtl/cmx_ram_1r1w.sv
../../rtl/cmx_csr.sv
../../rtl/cmx_screen_count.sv
../../rtl/cmx_post_lane.sv
../../rtl/cmx_post.sv
../../rtl/cmx_writer.sv
fv_counters.sv
