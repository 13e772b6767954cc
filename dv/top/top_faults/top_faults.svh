`include "fault_run.svh"

task automatic run_test();
  fault_run("top_faults", 2000);
endtask
