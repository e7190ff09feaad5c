# ============================================================================
# writer_region.sby : cmx_writer writes only valid bytes of the C region
# ============================================================================
[options]
mode bmc
depth 12

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -f rtl/cmx.f fv_cmx_writer.sv --top fv_cmx_writer
prep -top fv_cmx_writer
flatten
memory_map
opt -fast
opt_merge -share_all
cutpoint fv_cmx_writer/t:$mul fv_cmx_writer/r:B_WIDTH=12 %i
opt_clean

[files]
rtl ../../rtl
fv_cmx_writer.sv
