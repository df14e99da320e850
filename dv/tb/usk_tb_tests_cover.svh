// =============================================================================
// usk_tb_tests_cover.svh : top-level tests for cover points
// =============================================================================

task automatic test_cover(input string name, output bit found);
  found = 1'b0;
endtask
