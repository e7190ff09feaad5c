# ============================================================================
# rd_mux_quiet.sby : cmx_rd_mux idle within a bound after halt
# ============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -G MaxOutstanding=4 -f rtl/cmx.f fv_rd_mux_quiet.sv --top fv_rd_mux_quiet
prep -top fv_rd_mux_quiet
flatten
opt_clean

[files]
rtl ../../rtl
fv_rd_mux_quiet.sv
