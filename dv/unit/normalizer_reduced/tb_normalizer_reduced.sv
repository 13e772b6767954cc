// Normalizer jobs in the reduced build, from the same testbench as the full build.
module tb_normalizer_reduced;

  tb_normalizer u_tb ();

endmodule
