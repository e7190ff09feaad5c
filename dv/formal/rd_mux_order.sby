# ============================================================================
# rd_mux_order.sby : cmx_rd_mux routing and order, two requesters
# ============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -G MaxOutstanding=4 cmx_pkg.sv cmx_fifo.sv cmx_rd_mux.sv fv_cmx_rd_mux.sv --top fv_cmx_rd_mux
prep -top fv_cmx_rd_mux
flatten

[files]
../../rtl/cmx_pkg.sv
../../rtl/cmx_fifo.sv
../../rtl/cmx_rd_mux.sv
fv_cmx_rd_mux.sv
