// =============================================================================
// flw_tb_tests_cases.svh : top-level tests of read-side special cases
// =============================================================================

task automatic run_cases_test(string name, inout bit found);
  found = 1'b0;
endtask
