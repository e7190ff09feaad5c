# ============================================================================
# seq_retire.sby : one status and one retirement per command, abort quiet
# ============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL cmx_pkg.sv cmx_fifo.sv cmx_ram_1r1w.sv cmx_csr.sv cmx_seq.sv fv_cmx_seq.sv --top fv_cmx_seq
prep -top fv_cmx_seq
flatten
opt_clean

[files]
../../rtl/cmx_pkg.sv
../../rtl/cmx_fifo.sv
../../rtl/cmx_ram_1r1w.sv
../../rtl/cmx_csr.sv
../../rtl/cmx_seq.sv
fv_cmx_seq.sv
