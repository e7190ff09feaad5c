# ============================================================================
# seq_retire.sby : one status and one retirement per command, abort quiet
# ============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -f rtl/cmx.f fv_cmx_seq.sv --top fv_cmx_seq
prep -top fv_cmx_seq
flatten
opt_clean

[files]
rtl ../../rtl
fv_cmx_seq.sv
