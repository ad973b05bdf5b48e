// ============================================================================
// tb_tests_seq.svh : top-level tests of capture windows, sequencer limits, toggling and test points
// ============================================================================

// Included in tb_top. Sets handled when the name is one of this file's tests.
task automatic run_tests_seq(input string name, output bit handled);
  handled = 1'b0;
endtask
