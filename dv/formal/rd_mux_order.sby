# ============================================================================
# rd_mux_order.sby : cmx_rd_mux routing and order, two requesters
# ============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -G MaxOutstanding=4 -f rtl/cmx.f fv_cmx_rd_mux.sv --top fv_cmx_rd_mux
prep -top fv_cmx_rd_mux
flatten

[files]
rtl ../../rtl
fv_cmx_rd_mux.sv
