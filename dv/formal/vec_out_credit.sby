# ============================================================================
# vec_out_credit.sby : output buffer credits never overrun or leak
# ============================================================================
[options]
# Unbounded: k-induction whose step closes at depth 3
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -f rtl/cmx_vec.f fv_vec_out.sv --top fv_vec_out
prep -top fv_vec_out
flatten
memory_map
opt -fast
splitcells
opt_clean

[files]
rtl ../../rtl
fv_vec_out.sv
