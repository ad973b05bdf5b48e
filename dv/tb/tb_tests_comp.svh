// ============================================================================
// tb_tests_comp.svh : top-level tests of compression mode and per-pattern masks
// ============================================================================

// Included in tb_top. Sets handled when the name is one of this file's tests.
task automatic run_tests_comp(input string name, output bit handled);
  handled = 1'b0;
endtask
