// =============================================================================
// flw_tb_tests_frontend.svh : top-level tests of front end against the reference model
// =============================================================================

task automatic run_frontend_test(string name, inout bit found);
  found = 1'b0;
endtask
