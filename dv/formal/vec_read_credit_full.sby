# ============================================================================
# vec_read_credit_full.sby : port B read credits at the product sizes
# ============================================================================
[options]
# Unbounded: k-induction whose step closes at depth 2
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -G PortB=1 -G RdOutstanding=32 -G RspDepth=32 -f rtl/cmx_vec.f fv_vec_agen.sv --top fv_vec_agen
prep -top fv_vec_agen
flatten
memory_map
opt -fast
splitcells
opt_clean

[files]
rtl ../../rtl
fv_vec_agen.sv
