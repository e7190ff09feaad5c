`verilator_config
// Assertions sample rst_n in disable iff, which Verilator counts as a
// synchronous use of the asynchronous reset.
lint_off -rule SYNCASYNCNET
// The package carries constants that not every build configuration uses.
lint_off -rule UNUSEDPARAM -file "*cmx_pkg.sv"
