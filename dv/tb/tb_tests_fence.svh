// ============================================================================
// tb_tests_fence.svh : top-level tests of AXI4 fence and shift-power token
// ============================================================================

// Included in tb_top. Sets handled when the name is one of this file's tests.
task automatic run_tests_fence(input string name, output bit handled);
  handled = 1'b0;
endtask
