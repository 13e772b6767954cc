task automatic run_test();
  gxa_job jobs[$];
  gxa_job job;

  start_test("top_single");
  enable_rings(4, 3);

  // configuration locked while enabled, unmapped addresses refused
  reg_write(RegJobSize, 32'd6, RespSlverr);
  reg_write(RegCplBaseLo, 32'h40, RespSlverr);
  reg_expect(RegJobSize, 32'd4);
  reg_expect(RegCplBaseLo, CplRingBase[31:0]);
  reg_write(RegJobHead, 32'd3, RespSlverr);
  reg_write(12'h0f0, 32'd1, RespSlverr);
  begin
    logic [31:0] data;
    logic [ 1:0] resp;
    axil_read(12'h0f0, data, resp);
    expect_eq("RRESP of an unmapped read", resp, RespSlverr);
  end

  // one small job and nothing behind it
  job = new("single");
  job.d.query_count = 8;
  job.d.head_dim = 64;
  job.d.nbr_count = 2;
  job.d.chunk_len = 64;
  jobs.push_back(job);
  run_jobs(jobs);

  final_checks();
  report_accuracy(1'b1);
  finish_test();
endtask
