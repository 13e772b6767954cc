localparam int unsigned Tokens = MaxNeighbors * MaxChunkLen;

// Every neighbor of the table once, in a shuffled order.
function automatic gxa_job long_job(string name, int unsigned queries, int unsigned dim,
                                    kv_fmt_e kv_fmt = KvBf16, mode_e mode = ModeAttention);
  gxa_job job = make_job(name, queries, 1, dim, MaxNeighbors, MaxChunkLen, kv_fmt, OutFp32,
                         mode);
  job.table_chunks = MaxNeighbors;
  for (int n = 0; n < MaxNeighbors; n++) job.nbr_index.push_back(n);
  job.nbr_index.shuffle();
  return job;
endfunction

task automatic run_test();
  gxa_job jobs[$];
  gxa_job job;

  start_test("top_limit_tokens");
  enable_rings(4, 3);
  max_inflight = 1;
  watchdog_limit = 400_000;  // the 64-query job runs about 67,000 cycles to its record

  // A zero query gives every token the same score, so each p is 1 and the
  // running sum ends at 8,192.
  job = long_job("8192 tokens, equal scores", 1, 32);
  job.query_amp = 0.0;
  jobs.push_back(job);

  // pooled mean divides by all 8,192 rows
  job = long_job("8192 tokens, pooled mean", 1, 64, KvFp8E4m3, ModePoolMean);
  jobs.push_back(job);

  // every query group over all 128 tiles
  job = long_job("8192 tokens, 64 queries", MaxQueries, 32);
  job.scale = 0.5;
  jobs.push_back(job);
  run_jobs(jobs);
  foreach (jobs[i])
  $display("%s: %0d cycles from post to record", jobs[i].name,
           jobs[i].record_cycle - jobs[i].post_cycle);

  final_checks();
  report_statuses();
  report_accuracy(1'b1);
  $display("tokens a head %0d, tiles a head %0d", Tokens, Tokens / TileTokens);
  finish_test();
endtask
