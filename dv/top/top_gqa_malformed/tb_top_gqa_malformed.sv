module tb_top_gqa_malformed;
  import gxa_pkg::*;
  import gxa_ref_pkg::*;
  import gxa_axi_mem_pkg::*;
  import gxa_tb_pkg::*;

  `include "gxa_tb_env.svh"
  `include "top_gqa_malformed.svh"

  initial run_test();
endmodule
