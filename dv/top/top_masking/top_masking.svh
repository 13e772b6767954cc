task automatic run_test();
  gxa_job jobs[$];
  gxa_job job;

  start_test("top_masking");
  enable_rings(4, 3);
  max_inflight = 2;

  // an index exactly at the bound next to one just below it
  job = make_job("index at bound", 8, 2, 128, 3, 40);
  job.table_chunks = 5;
  job.nbr_index = '{4, 5, 1};
  jobs.push_back(job);

  // the only neighbor at the bound
  job = make_job("only neighbor at bound", 8, 1, 64, 1, 64);
  job.table_chunks = 3;
  job.nbr_index = '{3};
  jobs.push_back(job);

  // every neighbor masked, by index and by bias
  job = make_job("all masked", 16, 3, 128, 4, 64, KvBf16, OutBf16);
  job.table_chunks = 2;
  job.d.bias_en = 1'b1;
  job.nbr_index = '{2, 32'hffff_ffff, 0, 7};
  job.nbr_bias = '{32'h0, 32'h0, 32'h7f80_0000, 32'h0};
  jobs.push_back(job);

  // every neighbor masked in pooled max
  job = make_job("all masked pooled", 1, 2, 32, 2, 8, KvBf16, OutFp32, ModePoolMax);
  job.table_chunks = 1;
  job.nbr_index = '{1, 9};
  jobs.push_back(job);

  // non-finite bias masks one neighbor, the rest is used
  job = make_job("bad bias", 8, 1, 128, 3, 64);
  job.d.bias_en = 1'b1;
  job.nbr_bias = '{32'h3f80_0000, 32'hffc0_0000, 32'hbf00_0000};
  jobs.push_back(job);
  run_jobs(jobs);

  // every row of one head masked by poison on its value rows
  job = make_job("head masked by poison", 8, 2, 128, 1, 16);
  job.table_chunks = 1;
  job.nbr_index = '{0};
  jobs = '{job};
  layout_job(job);
  for (int r = 0; r < 16; r++)
  add_fault(job, row_addr(job, 0, 1, r, 1) + 64 * (r % 4), 64, FaultPoison);
  run_jobs(jobs);

  final_checks();
  finish_test();
endtask
