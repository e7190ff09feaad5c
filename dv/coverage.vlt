`verilator_config
// ============================================================================
// coverage.vlt : coverage scope of the testbench builds
// ============================================================================
// Covergroups and cover properties still count under coverage_off
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*dv/tests/*"
coverage_off -file "*dv/bind/*"
