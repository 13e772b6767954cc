// Every value of head 0 made negative, so a max that lets a masked row
// or a zero in shows up as a wrong result.
function automatic void negative_values(gxa_job job, int unsigned chunk);
  real values[$];
  for (int r = 0; r < job.d.chunk_len; r++) begin
    values.delete();
    for (int j = 0; j < job.d.head_dim; j++) values.push_back(-uniform(0.5, 4.0));
    write_row(job, chunk, 0, r, 1'b1, values);
  end
endfunction

task automatic run_test();
  gxa_job jobs [$];
  gxa_job job;
  mode_e  modes[3] = '{ModePoolSum, ModePoolMean, ModePoolMax};

  start_test("top_pooled_masked");
  verbose_records = 1'b1;
  enable_rings(4, 3);
  max_inflight = 3;

  foreach (modes[m]) begin
    string name = modes[m] == ModePoolSum ? "sum" : modes[m] == ModePoolMean ? "mean" : "max";

    // ROW ERRORS
    // SLVERR, DECERR and poison on value rows of two heads, one in the
    // last row of a chunk and one in the odd token of a pair.
    job = make_job({name, " row errors"}, 1, 2, 64, 3, 20, KvBf16, OutFp32, modes[m]);
    job.table_chunks = 3;
    job.nbr_index = '{0, 1, 2};
    layout_job(job);
    negative_values(job, 1);
    add_fault(job, row_addr(job, 0, 0, 19, 1), 64, FaultSlverr);
    add_fault(job, row_addr(job, 1, 0, 3, 1) + 64, 64, FaultDecerr);
    add_fault(job, row_addr(job, 2, 1, 0, 1), 64, FaultPoison);
    jobs.push_back(job);

    // NON-FINITE ROWS MASKED
    job = make_job({name, " nan rows"}, 1, 1, 128, 2, 33, KvFp8E5m2, OutBf16, modes[m]);
    job.nan_rows = 4;
    jobs.push_back(job);

    // WHOLE NEIGHBORS MASKED
    // index at the bound, a non-finite bias, and an INT8 neighbor with a
    // zero scale in head 1
    job = make_job({name, " masked neighbors"}, 1, 2, 96, 4, 16, KvInt8, OutFp32, modes[m]);
    job.d.bias_en = 1'b1;
    job.table_chunks = 4;
    job.nbr_index = '{0, 4, 2, 3};
    job.nbr_bias = '{32'h3f80_0000, 32'h0, 32'h7f80_0000, 32'hbf00_0000};
    layout_job(job);
    put_word(row_addr(job, 0, 1, 0, 0) + job.d.vscale_offset + 4 * 7, 32'h0);
    jobs.push_back(job);

    // ONE HEAD WITH NO ROW LEFT
    job = make_job({name, " empty head"}, 1, 2, 32, 1, 8, KvBf16, OutFp32, modes[m]);
    job.table_chunks = 1;
    job.nbr_index = '{0};
    layout_job(job);
    add_fault(job, row_addr(job, 0, 1, 0, 1), 8 * job.footprint(), FaultPoison);
    jobs.push_back(job);

    // one row left in a head, chunk length 1
    job = make_job({name, " single row"}, 1, 1, 64, 3, 1, KvBf16, OutBf16, modes[m]);
    job.table_chunks = 3;
    job.nbr_index = '{0, 1, 2};
    layout_job(job);
    negative_values(job, 1);
    add_fault(job, row_addr(job, 0, 0, 0, 1), 64, FaultPoison);
    add_fault(job, row_addr(job, 2, 0, 0, 1) + 64, 64, FaultSlverr);
    jobs.push_back(job);

    // five jobs placed ahead fit the eight data regions
    run_jobs(jobs);
    jobs.delete();
  end
  jobs.push_back(make_job("attention after", 8, 1, 64, 2, 32));
  run_jobs(jobs);

  final_checks();
  report_accuracy(1'b0);
  finish_test();
endtask
