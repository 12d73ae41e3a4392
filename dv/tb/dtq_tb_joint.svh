// =============================================================================
// dtq_tb_joint.svh : directed joint Cb-Cr tests
// =============================================================================

task automatic run_joint_test(input string name, output bit found);
  found = 0;
endtask
