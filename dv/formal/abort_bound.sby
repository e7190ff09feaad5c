# ============================================================================
# abort_bound.sby : ABORT_DONE within a bound under bounded port stalls
# ============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D FV_ABORT_BOUND -f rtl/cmx.f fv_cmx_seq.sv --top fv_cmx_seq
prep -top fv_cmx_seq
flatten
opt_clean

[files]
rtl ../../rtl
fv_cmx_seq.sv
fv_abort_env.svh
