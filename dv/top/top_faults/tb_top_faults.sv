module tb_top_faults;
  import gxa_pkg::*;
  import gxa_ref_pkg::*;
  import gxa_axi_mem_pkg::*;
  import gxa_tb_pkg::*;

  `include "gxa_tb_env.svh"

  localparam int unsigned Jobs = 2000;
  localparam int unsigned Aborts = 20;
  localparam int unsigned OutOfBoundPpm = 10_000;
  localparam int unsigned PoisonPpm = 5_000;
  localparam int unsigned NanRowPpm = 1_000;
  localparam int unsigned MalformedPpm = 10_000;

  function automatic bit chance(int unsigned ppm);
    return $urandom_range(999_999) < ppm;
  endfunction

  function automatic void poison_beats(gxa_job job, longint unsigned base, int unsigned beats);
    for (int b = 0; b < beats; b++)
    if (chance(PoisonPpm)) add_fault(job, base + 64 * longint'(b), 64, FaultPoison);
  endfunction

  // Poisons beats of the queries, the list, the INT8 scale vectors and every
  // row the job reads.
  function automatic void sprinkle_poison(gxa_job job);
    int unsigned row_beats = (job.footprint() + 63) / 64;
    int unsigned scale_beats = (4 * job.d.chunk_len + 63) / 64;
    if (job.d.mode == ModeAttention)
      poison_beats(job, job.d.query_base,
                   job.d.head_count * job.d.query_count * job.d.head_dim * 2 / 64);
    poison_beats(job, job.d.nbr_base, (job.d.nbr_count + 7) / 8);
    for (int n = 0; n < job.d.nbr_count; n++) begin
      if (job.nbr_index[n] >= job.table_chunks) continue;
      for (int h = 0; h < job.d.head_count; h++) begin
        if (job.d.kv_fmt == KvInt8) begin
          if (job.d.mode == ModeAttention)
            poison_beats(job, row_addr(job, job.nbr_index[n], h, 0, 0) + job.d.kscale_offset,
                         scale_beats);
          poison_beats(job, row_addr(job, job.nbr_index[n], h, 0, 0) + job.d.vscale_offset,
                       scale_beats);
        end
        for (int r = 0; r < job.d.chunk_len; r++) begin
          if (job.d.mode == ModeAttention)
            poison_beats(job, row_addr(job, job.nbr_index[n], h, r, 0), row_beats);
          poison_beats(job, row_addr(job, job.nbr_index[n], h, r, 1), row_beats);
        end
      end
    end
  endfunction

  // Job i takes ring slot i, because every job is posted in order.
  function automatic void poison_descriptor(gxa_job job, int unsigned index);
    poison_beats(job, JobRingBase + 128 * longint'(index % job_size()), 2);
  endfunction

  int unsigned abort_hits = 0;

  initial begin
    gxa_job jobs[$];
    int unsigned abort_jobs[$];
    rd_cfg_t rd;

    start_test("top_faults");
    watchdog_limit = 200_000;
    for (int p = 0; p < 2; p++) begin
      rd = rd_cfg_default();
      rd.latency_min = 5;
      rd.latency_max = 80;
      rd.out_of_order = 1'b1;
      rd.arready_stall = 10;
      rd.rvalid_stall = 10;
      u_mem.set_read_config(p, rd);
    end
    cpl_return_delay_max = 20;
    enable_rings(4, 3);
    max_inflight = 4;

    while (abort_jobs.size() < Aborts) begin
      automatic int unsigned pick = $urandom_range(Jobs - 1);
      if (!(pick inside {abort_jobs})) abort_jobs.push_back(pick);
    end

    for (int i = 0; i < Jobs; i++) begin
      automatic gxa_job job = random_job($sformatf("fault run %0d", i), 128);
      job.d.query_count   = 8'($urandom_range(8, 1));
      job.d.nan_propagate = 1'b0;
      for (int n = 0; n < job.d.nbr_count; n++) begin
        job.table_chunks = job.d.nbr_count + 2;
        job.nbr_index.push_back(chance(OutOfBoundPpm) ? job.table_chunks + $urandom_range(3
                                ) : $urandom_range(job.table_chunks - 1));
      end
      for (int r = 0; r < 2 * job.d.head_count * job.d.nbr_count * job.d.chunk_len; r++)
      if (chance(NanRowPpm)) job.nan_rows++;
      if (chance(MalformedPpm)) begin
        job.corrupt = $urandom_range(DetailOutSize, DetailReserved);
        if (job.corrupt == DetailScaleAlign) job.d.kv_fmt = KvInt8;
      end
      if (i inside {abort_jobs}) job.abort_after = $urandom_range(600, 1);
      layout_job(job);
      if (job.corrupt == 0) sprinkle_poison(job);
      poison_descriptor(job, i);
      jobs.push_back(job);
      if (jobs.size() == 4 || i == Jobs - 1) begin
        run_jobs(jobs);
        foreach (jobs[j]) if (jobs[j].abort_hit) abort_hits++;
        jobs.delete();
      end
      if (i % 200 == 199) $display("cycle %0d: %0d jobs checked, %0d errors", cycle, i + 1, errors);
    end

    final_checks();
    report_statuses();
    $display("%0d aborts sent, %0d named a live job", Aborts, abort_hits);
    report_accuracy(1'b1);
    finish_test();
  end
endmodule
