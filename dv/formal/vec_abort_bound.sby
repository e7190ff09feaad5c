# ============================================================================
# vec_abort_bound.sby : vector ABORT_DONE within a bound under port stalls
# ============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D FV_VEC_ABORT_BOUND -D FV_VEC_ABORT_LIMIT=110 -f rtl/cmx_vec.f fv_vec_seq.sv --top fv_vec_seq
prep -top fv_vec_seq
flatten
opt_clean

[files]
rtl ../../rtl
fv_vec_seq.sv
fv_abort_env.svh
