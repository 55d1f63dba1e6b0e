// =============================================================================
// flw_tb_tests_load.svh : top-level tests of servo and sectors under load
// =============================================================================

task automatic run_load_test(string name, inout bit found);
  found = 1'b0;
endtask
