// Bursts of the job that cover key row 0 of the first neighbor's chunk in
// key/value head 0, one a pass of that head when the list names distinct
// chunks.
function automatic int unsigned first_key_row_reads(gxa_job job);
  longint unsigned row = row_addr(job, job.nbr_index[0], 0, 0, 0);
  int unsigned reads = 0;
  foreach (u_mem.rd_log[i])
  if (u_mem.rd_log[i].issue_cycle >= job.post_cycle &&
      u_mem.rd_log[i].issue_cycle <= job.record_cycle && row >= u_mem.rd_log[i].addr &&
      row < u_mem.rd_log[i].addr + 64 * longint'(u_mem.rd_log[i].beats))
    reads++;
  return reads;
endfunction

task automatic run_test();
  gxa_job jobs[$];
  gxa_job grouped;
  gxa_job copy;
  int unsigned queries[4] = '{4, 3, 2, 1};
  int unsigned pass_heads[4] = '{1, 1, 2, 2};
  kv_fmt_e formats[4] = '{KvBf16, KvInt8, KvFp8E4m3, KvBf16};

  start_test("top_gqa_reduced");
  gxa_ref_set_reduced(1);
  verbose_records = 1'b1;
  enable_rings(6, 6);
  max_inflight = 1;

  jobs = '{make_job("plain before", 4, 2, 32, 2, 16)};
  run_jobs(jobs);

  // H 2 G 2 with Nq 4, 3, 2 and 1. Hp is 1, 1, 2 and 2, because two
  // heads of 4 or 3 queries would need more than the 4 rows of state.
  foreach (queries[i]) begin
    grouped = make_job($sformatf("h 2 g 2 q %0d", queries[i]), queries[i], 2, 32, 3, 11 + i,
                       formats[i], OutFp32, ModeAttention, 2);
    grouped.d.bias_en = i == 3;
    grouped.table_chunks = 4;
    grouped.nbr_index = '{2, 0, 3};
    copy = copy_job(grouped);
    check_copy_model(grouped, copy);
    jobs = '{grouped, copy};
    run_jobs(jobs);
    expect_eq($sformatf("%s: status", grouped.name), grouped.record[7:0], StatusOk);
    check_copy(grouped, copy);
    expect_eq($sformatf("%s: reads of key/value head 0 (group size / Hp)", grouped.name),
              first_key_row_reads(grouped), 2 / pass_heads[i]);
  end

  jobs = '{make_job("plain after", 3, 2, 32, 4, 16, KvFp8E5m2)};
  run_jobs(jobs);

  final_checks();
  report_accuracy(1'b1);
  finish_test();
endtask
