# ============================================================================
# drain_credit.sby : no capture overwrites a shadow still draining, DIM 8
# ============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL cmx_pkg.sv cmx_fifo.sv cmx_feed.sv cmx_pe.sv cmx_pe_array.sv fv_drain.sv --top fv_drain
prep -top fv_drain
flatten
memory_map
opt -fast
opt_clean

[files]
../../rtl/cmx_pkg.sv
../../rtl/cmx_fifo.sv
../../rtl/cmx_feed.sv
../../rtl/cmx_pe.sv
../../rtl/cmx_pe_array.sv
fv_drain.sv
