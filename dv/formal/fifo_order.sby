# ============================================================================
# fifo_order.sby : cmx_fifo order and occupancy, depths 3 and 4
# ============================================================================
[tasks]
depth3
depth4

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
depth3: read_slang -D FORMAL -G Depth=3 -f rtl/cmx.f fv_cmx_fifo.sv --top fv_cmx_fifo
depth4: read_slang -D FORMAL -G Depth=4 -f rtl/cmx.f fv_cmx_fifo.sv --top fv_cmx_fifo
prep -top fv_cmx_fifo

[files]
rtl ../../rtl
fv_cmx_fifo.sv
