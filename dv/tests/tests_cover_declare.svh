// ============================================================================
// tests_cover_declare.svh : checker command counts declared by a test
// ============================================================================
// Stands in for the tb_env call of the same name, which writes the counts
// into the trace for the NumPy and FP8 checkers. Remove this file and its
// include once tb_env defines the call.
task automatic declare_checked(input int unsigned int_commands, input int unsigned fp8_commands);
  $display("DECLARE numpy=%0d fp8=%0d", int_commands, fp8_commands);
endtask
