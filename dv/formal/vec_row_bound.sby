# ============================================================================
# vec_row_bound.sby : vector row and command completion bounds, no stalls
# ============================================================================
[tasks]
row
command

[options]
mode bmc
depth 80

[engines]
abc bmc3

[script]
row: read_slang -D FORMAL -D FV_VEC_ROW_BOUND -D FV_VEC_ROW_LIMIT=40 -D FV_VEC_COMMAND_LIMIT=60 -G Slots=2 -G MaxRows=3 -f rtl/cmx_vec.f fv_vec_seq.sv --top fv_vec_seq
command: read_slang -D FORMAL -D FV_VEC_ROW_BOUND -D FV_VEC_COMMAND -D FV_VEC_ROW_LIMIT=40 -D FV_VEC_COMMAND_LIMIT=60 -G Slots=2 -G MaxRows=3 -f rtl/cmx_vec.f fv_vec_seq.sv --top fv_vec_seq
prep -top fv_vec_seq
flatten
opt_clean

[files]
rtl ../../rtl
fv_vec_seq.sv
