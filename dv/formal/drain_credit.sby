# ============================================================================
# drain_credit.sby : no capture overwrites a shadow still draining, DIM 8
# ============================================================================
[options]
mode bmc
depth 30

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -f rtl/cmx.f fv_drain.sv --top fv_drain
prep -top fv_drain
flatten
memory_map
opt -fast
opt_clean

[files]
rtl ../../rtl
fv_drain.sv
