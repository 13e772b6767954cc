// Value accumulator jobs in the reduced build, from the same testbench as the full build.
module tb_value_acc_reduced;

  tb_value_acc u_tb ();

endmodule
