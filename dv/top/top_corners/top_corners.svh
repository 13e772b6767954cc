function automatic real dot(real a[$], real b[$]);
  real sum = 0.0;
  foreach (a[j]) sum += a[j] * b[j];
  return sum;
endfunction

// Key row of token t of a job whose neighbors are chunks 0, 1, 2 and so on.
function automatic void set_key(gxa_job job, int unsigned head, int unsigned token, real key[$]);
  write_row(job, token / job.d.chunk_len, head, token % job.d.chunk_len, 1'b0, key);
endfunction

function automatic void scaled(real q[$], real factor, output real key[$]);
  key.delete();
  foreach (q[j]) key.push_back(q[j] * factor);
endfunction

task automatic run_test();
  gxa_job jobs[$];
  gxa_job job;
  real q[$];
  real key[$];
  rd_cfg_t slow;

  start_test("top_corners");
  enable_rings(4, 3);
  max_inflight = 2;

  // ONE SCORE FAR ABOVE THE REST
  // Each head has one token 120 above the others, so every other weight
  // underflows. The token sits first, inside, and last in the stream.
  job = make_job("spike", 1, 4, 128, 8, 64);
  job.key_amp = 0.02;
  job.table_chunks = 8;
  job.nbr_index = '{0, 1, 2, 3, 4, 5, 6, 7};
  layout_job(job);
  begin
    int unsigned spike[4] = '{0, 200, 511, 63};
    for (int h = 0; h < 4; h++) begin
      read_query(job, h, 0, q);
      scaled(q, 120.0 / (dot(q, q) * job.scale), key);
      set_key(job, h, spike[h], key);
    end
  end
  jobs.push_back(job);

  // SCORES RISING ON EVERY TILE
  // Head 0 rises from -60 to +60 over 8 tiles, head 1 falls over the same
  // range, so head 0 rescales at every tile.
  for (int out = 0; out < 2; out++) begin
    job = make_job(
        out == 0 ? "rising fp32" : "rising bf16",
        1,
        2,
        128,
        8,
        64,
        KvBf16,
        out == 0 ? OutFp32 : OutBf16
    );
    job.table_chunks = 8;
    job.nbr_index = '{0, 1, 2, 3, 4, 5, 6, 7};
    layout_job(job);
    for (int h = 0; h < 2; h++) begin
      read_query(job, h, 0, q);
      for (int t = 0; t < 512; t++) begin
        real target = -60.0 + 120.0 * t / 511.0;
        if (h == 1) target = -target;
        scaled(q, target / (dot(q, q) * job.scale), key);
        set_key(job, h, t, key);
      end
    end
    jobs.push_back(job);
  end
  run_jobs(jobs);

  // ERROR ON THE LAST BEAT OF A BURST
  // A d 128 BF16 row is one 4-beat burst: SLVERR on the last beat of a key
  // row and DECERR on the last beat of a value row mask one row each.
  job = make_job("last beat of rows", 8, 1, 128, 2, 32);
  job.table_chunks = 2;
  job.nbr_index = '{0, 1};
  layout_job(job);
  add_fault(job, row_addr(job, 0, 0, 5, 0) + 192, 64, FaultSlverr);
  add_fault(job, row_addr(job, 1, 0, 31, 1) + 192, 64, FaultDecerr);
  jobs = '{job};

  // poison on the last beat of a query burst
  job  = make_job("last beat of a query", 8, 1, 128, 2, 32);
  layout_job(job);
  add_fault(job, job.d.query_base + 64 * 3, 64, FaultPoison);
  jobs.push_back(job);

  // nine entries take two beats, and the second carries the error
  job = make_job("last beat of the list", 8, 1, 128, 9, 16);
  layout_job(job);
  add_fault(job, job.d.nbr_base + 64, 64, FaultSlverr);
  jobs.push_back(job);
  jobs.push_back(make_job("good after errors", 8, 1, 64, 2, 32));
  run_jobs(jobs);

  // ABORT WITH ALL 128 BURSTS OUTSTANDING
  slow = rd_cfg_default();
  slow.latency_min = 1500;
  slow.latency_max = 1500;
  slow.out_of_order = 1'b1;
  u_mem.set_read_config(0, slow);
  u_mem.set_read_config(1, slow);
  job = make_job("abort full", 64, 1, 128, 16, 64);
  job.abort_when_full = 1'b1;
  jobs = '{job};
  run_jobs(jobs);
  wait_quiet();
  u_mem.set_read_config(0, rd_cfg_default());
  u_mem.set_read_config(1, rd_cfg_default());
  jobs = '{make_job("good after abort", 16, 1, 128, 2, 64)};
  run_jobs(jobs);

  final_checks();
  report_accuracy(1'b1);
  finish_test();
endtask
