// ============================================================================
// tb_tests_tap.svh : top-level tests of JTAG access and four-state X sources
// ============================================================================

// Included in tb_top. Sets handled when the name is one of this file's tests.
task automatic run_tests_tap(input string name, output bit handled);
  handled = 1'b0;
endtask
