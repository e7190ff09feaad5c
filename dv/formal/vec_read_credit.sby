# ============================================================================
# vec_read_credit.sby : vector read credits never overrun or leak
# ============================================================================
[tasks]
port_a
port_b

[options]
# Unbounded: PDR
mode prove

[engines]
abc pdr

[script]
port_a:      read_slang -D FORMAL -G PortB=0 -G RdOutstanding=4 -G RspDepth=4 -f rtl/cmx_vec.f fv_vec_agen.sv --top fv_vec_agen
port_b:      read_slang -D FORMAL -G PortB=1 -G RdOutstanding=4 -G RspDepth=4 -f rtl/cmx_vec.f fv_vec_agen.sv --top fv_vec_agen
prep -top fv_vec_agen
flatten
memory_map
opt -fast
splitcells
opt_clean

[files]
rtl ../../rtl
fv_vec_agen.sv
