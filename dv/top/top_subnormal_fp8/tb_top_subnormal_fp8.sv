module tb_top_subnormal_fp8;
  import gxa_pkg::*;
  import gxa_ref_pkg::*;
  import gxa_axi_mem_pkg::*;
  import gxa_tb_pkg::*;

  `include "gxa_tb_env.svh"
  `include "top_subnormal_fp8.svh"

  initial run_test();
endmodule
