# ============================================================================
# counters.sby : saturating counters of csr, screen, post and writer
# ============================================================================
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -f rtl/cmx.f fv_counters.sv --top fv_counters
prep -top fv_counters
flatten
cutpoint fv_counters/u_post.sat_add
opt_clean

[files]
rtl ../../rtl
fv_counters.sv
