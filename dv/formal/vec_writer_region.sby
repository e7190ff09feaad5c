# ============================================================================
# vec_writer_region.sby : vector writes stay in their Y rows and bytes
# ============================================================================
[options]
# Unbounded: k-induction whose step closes at depth 2
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -f rtl/cmx_vec.f fv_vec_writer.sv --top fv_vec_writer
prep -top fv_vec_writer
flatten
memory_map
opt -fast
splitcells
opt_clean

[files]
rtl ../../rtl
fv_vec_writer.sv
