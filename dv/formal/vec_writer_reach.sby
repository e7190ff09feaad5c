# ============================================================================
# vec_writer_reach.sby : vector writer harness reaches each covered case
# ============================================================================
[options]
# Every cover statement reached from reset within 16 cycles
mode cover
depth 16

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
