# ============================================================================
# vec_stats_fifo.sby : statistics FIFO never overrun, empty after a flush
# ============================================================================
[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -f rtl/cmx_vec.f fv_vec_rowmath.sv --top fv_vec_rowmath
prep -top fv_vec_rowmath
flatten
opt_clean

[files]
rtl ../../rtl
fv_vec_rowmath.sv
