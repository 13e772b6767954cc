`include "../top_faults/fault_run.svh"

task automatic run_test();
  fault_run("top_faults_slice", 200);
endtask
