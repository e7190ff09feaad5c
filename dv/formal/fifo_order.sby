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
depth3: read_slang -D FORMAL -G Depth=3 cmx_pkg.sv cmx_fifo.sv fv_cmx_fifo.sv --top fv_cmx_fifo
depth4: read_slang -D FORMAL -G Depth=4 cmx_pkg.sv cmx_fifo.sv fv_cmx_fifo.sv --top fv_cmx_fifo
prep -top fv_cmx_fifo

[files]
../../rtl/cmx_pkg.sv
../../rtl/cmx_fifo.sv
fv_cmx_fifo.sv
