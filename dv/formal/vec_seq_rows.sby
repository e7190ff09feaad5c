# ============================================================================
# vec_seq_rows.sby : vector rows in order and once, retirement after the last
# ============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D FV_VEC_ROWS -f rtl/cmx_vec.f fv_vec_seq.sv --top fv_vec_seq
prep -top fv_vec_seq
flatten
opt_clean

[files]
rtl ../../rtl
fv_vec_seq.sv
