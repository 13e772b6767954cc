task automatic run_test();
  gxa_job  jobs[$];
  gxa_job  job;
  wr_cfg_t wr;

  start_test("top_write_error");
  verbose_records = 1'b1;
  wr = wr_cfg_default();
  wr.latency_min = 1;
  wr.latency_max = 30;
  wr.awready_stall = 10;
  wr.wready_stall = 10;
  wr.bvalid_stall = 10;
  u_mem.set_write_config(wr);
  enable_rings(4, 3);
  max_inflight = 3;

  // SLVERR on the first output beat
  job = make_job("slverr on the first beat", 8, 1, 64, 2, 32);
  layout_job(job);
  add_fault(job, job.d.out_base, 64, FaultWriteSlverr);
  jobs.push_back(job);
  jobs.push_back(make_job("clean after slverr", 8, 1, 64, 2, 32));

  // DECERR in the last head, BF16 output
  job = make_job("decerr in the last head", 16, 3, 128, 2, 48, KvBf16, OutBf16);
  layout_job(job);
  add_fault(job, job.d.out_base + job.d.out_size - 64, 64, FaultWriteDecerr);
  jobs.push_back(job);

  // The first error response names the detail: DECERR on head 0 comes
  // back before SLVERR on head 1.
  job = make_job("decerr then slverr", 8, 2, 64, 2, 32);
  layout_job(job);
  add_fault(job, job.d.out_base, 64, FaultWriteDecerr);
  add_fault(job, job.d.out_base + job.d.out_size / 2, 64, FaultWriteSlverr);
  jobs.push_back(job);

  // write error together with NO_CONTEXT, pooled mode
  job = make_job("pooled, no context", 1, 2, 64, 2, 16, KvBf16, OutFp32, ModePoolMean);
  job.table_chunks = 2;
  job.nbr_index = '{0, 5};
  layout_job(job);
  add_fault(job, row_addr(job, 0, 1, 0, 1), 16 * job.footprint(), FaultSlverr);
  add_fault(job, job.d.out_base, 64, FaultWriteSlverr);
  jobs.push_back(job);
  jobs.push_back(make_job("clean at the end", 8, 1, 128, 2, 64));
  run_jobs(jobs);

  final_checks();
  report_accuracy(1'b1);
  finish_test();
endtask
