`verilator_config
// Assertions sample rst_n in disable iff, which Verilator counts as a
// synchronous use of the asynchronous reset.
lint_off -rule SYNCASYNCNET
// The packages carry constants that not every build configuration uses.
lint_off -rule UNUSEDPARAM -file "*cmx_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*cmx_vec_pkg.sv"
// The integer multiplier keeps only the bits above its floor point.
lint_off -rule UNUSEDSIGNAL -file "*cmx_fp_imul.sv" -match "*'total'*"
