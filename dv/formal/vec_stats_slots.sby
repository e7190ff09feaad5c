# ============================================================================
# vec_stats_slots.sby : statistics slots taken and freed once a row
# ============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D FV_VEC_SLOTS -G Slots=2 -G MaxRows=3 -f rtl/cmx_vec.f fv_vec_seq.sv --top fv_vec_seq
prep -top fv_vec_seq
flatten
opt_clean

[files]
rtl ../../rtl
fv_vec_seq.sv
