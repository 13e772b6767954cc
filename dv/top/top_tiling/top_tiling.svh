localparam int unsigned Tokens = 240;

// Same tokens as the first job, cut into chunks of chunk_len.
function automatic gxa_job split(gxa_job first, string name, int unsigned chunk_len);
  gxa_job job = make_job(
      name, first.d.query_count, 1, first.d.head_dim, Tokens / chunk_len, chunk_len
  );
  job.share_table = first.d.table_base;
  job.share_queries = first.d.query_base;
  job.table_chunks = Tokens / chunk_len;
  job.scale = first.scale;
  job.d.row_stride = first.d.row_stride;
  job.d.head_stride = chunk_len * first.d.row_stride;
  job.d.chunk_stride = chunk_len * first.d.row_stride;
  job.d.value_offset = first.d.value_offset;
  for (int n = 0; n < job.d.nbr_count; n++) job.nbr_index.push_back(n);
  job.keep_output = 1'b1;
  return job;
endfunction

function automatic void compare(gxa_job first, gxa_job other, real max_abs);
  int unsigned bad = 0;
  real bound = max_abs / 512.0;
  if (other.output_words.size() != first.output_words.size()) begin
    fail($sformatf(
         "%s: %0d output words against %0d",
         other.name,
         other.output_words.size(),
         first.output_words.size()
         ));
    return;
  end
  foreach (first.output_words[i]) begin
    real a = gxa_ref_fp32_to_double(first.output_words[i]);
    real b = gxa_ref_fp32_to_double(other.output_words[i]);
    real diff = a > b ? a - b : b - a;
    checks++;
    if (!(diff <= bound)) begin
      bad++;
      if (bad <= 5) $display("%s: element %0d %g against %g", other.name, i, b, a);
    end
  end
  if (bad != 0)
    fail($sformatf(
         "%s: %0d elements differ from the first layout by more than %g", other.name, bad, bound
         ));
endfunction

task automatic run_test();
  gxa_job jobs[$];
  gxa_job first;
  gxa_job job;
  int unsigned lengths[5] = '{80, 48, 240, 15, 1};

  start_test("top_tiling");
  enable_rings(4, 3);
  max_inflight = 3;

  // 240 tokens as four chunks of 60, in order
  first = make_job("chunks of 60", 16, 1, 128, 4, 60);
  first.table_chunks = 4;
  first.nbr_index = '{0, 1, 2, 3};
  first.scale = 0.3;
  first.keep_output = 1'b1;
  layout_job(first);
  jobs.push_back(first);

  // the same chunks in another order
  job = split(first, "chunks of 60 reordered", 60);
  job.nbr_index = '{2, 0, 3, 1};
  jobs.push_back(job);

  // the same tokens cut differently across the 64-token tiles
  foreach (lengths[i]) begin
    if (Tokens / lengths[i] > MaxNeighbors) continue;
    jobs.push_back(split(first, $sformatf("chunks of %0d", lengths[i]), lengths[i]));
  end
  run_jobs(jobs);

  foreach (jobs[i]) if (i != 0) compare(first, jobs[i], table_max_abs[first.d.table_base]);

  final_checks();
  report_accuracy(1'b1);
  finish_test();
endtask
