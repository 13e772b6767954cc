localparam int unsigned OutOfBoundPpm = 10_000;
localparam int unsigned PoisonPpm = 5_000;
localparam int unsigned NanRowPpm = 1_000;
localparam int unsigned MalformedPerThousand = 10;
localparam int unsigned AbortsPerThousand = 10;
localparam int unsigned UnansweredTimeout = 1500;

// faults planted, and the draws they came from
int unsigned beats_drawn = 0;
int unsigned beats_poisoned = 0;
int unsigned indices_drawn = 0;
int unsigned indices_out = 0;
int unsigned rows_drawn = 0;
int unsigned rows_nan = 0;
int unsigned descriptors_malformed = 0;
int unsigned beats_erred = 0;
int unsigned beats_unanswered = 0;
int unsigned grouped_jobs = 0;  // G above 1, malformed ones included

// Optional faults beside the required ones, 0 in the required run: SLVERR and
// DECERR beats, each at error_ppm, and beats never answered in time, which end
// their jobs by the timeout.
int unsigned error_ppm = 0;
int unsigned unanswered_ppm = 0;

// The jobs draw from a random stream of their own, so that the job mix
// depends on the seed alone. The test thread's own draws follow the engine's
// timing, which changes with the RTL.
string generator_state;

function automatic bit chance(int unsigned ppm);
  return $urandom_range(999_999) < ppm;
endfunction

function automatic void poison_beats(gxa_job job, longint unsigned base, int unsigned beats);
  for (int b = 0; b < beats; b++) begin
    beats_drawn++;
    if (chance(PoisonPpm)) begin
      add_fault(job, base + 64 * longint'(b), 64, FaultPoison);
      beats_poisoned++;
    end else if (error_ppm != 0 && chance(2 * error_ppm)) begin
      add_fault(job, base + 64 * longint'(b), 64, $urandom_range(1) ? FaultSlverr : FaultDecerr);
      beats_erred++;
    end else if (unanswered_ppm != 0 && chance(unanswered_ppm)) begin
      add_fault(job, base + 64 * longint'(b), 64, FaultUnanswered);
      beats_unanswered++;
    end
  end
endfunction

// Poisons beats of the queries, the list, the INT8 scale vectors and every
// row of every key/value head the job reads.
function automatic void sprinkle_poison(gxa_job job);
  int unsigned beats_per_row = (job.footprint() + 63) / 64;
  int unsigned scale_beats = (4 * job.d.chunk_len + 63) / 64;
  if (job.d.mode == ModeAttention)
    poison_beats(job, job.d.query_base,
                 job.d.head_count * job.d.query_count * job.d.head_dim * 2 / 64);
  poison_beats(job, job.d.nbr_base, (job.d.nbr_count + 7) / 8);
  for (int n = 0; n < job.d.nbr_count; n++) begin
    if (job.nbr_index[n] >= job.table_chunks) continue;
    for (int h = 0; h < job.kv_heads(); h++) begin
      if (job.d.kv_fmt == KvInt8) begin
        if (job.d.mode == ModeAttention)
          poison_beats(job, row_addr(job, job.nbr_index[n], h, 0, 0) + job.d.kscale_offset,
                       scale_beats);
        poison_beats(job, row_addr(job, job.nbr_index[n], h, 0, 0) + job.d.vscale_offset,
                     scale_beats);
      end
      for (int r = 0; r < job.d.chunk_len; r++) begin
        if (job.d.mode == ModeAttention)
          poison_beats(job, row_addr(job, job.nbr_index[n], h, r, 0), beats_per_row);
        poison_beats(job, row_addr(job, job.nbr_index[n], h, r, 1), beats_per_row);
      end
    end
  end
endfunction

// Job i takes ring slot i, because every job is posted in order.
function automatic void poison_descriptor(gxa_job job, int unsigned index);
  poison_beats(job, JobRingBase + 128 * longint'(index % job_size()), 2);
endfunction

function automatic gxa_job fault_job(int unsigned index, bit malformed);
  gxa_job job = random_job($sformatf("fault run %0d", index), 128);
  job.d.query_count = 8'($urandom_range(8, 1));
  job.table_chunks  = job.d.nbr_count + 2;
  for (int n = 0; n < job.d.nbr_count; n++) begin
    indices_drawn++;
    if (chance(OutOfBoundPpm)) begin
      job.nbr_index.push_back(job.table_chunks + $urandom_range(3));
      indices_out++;
    end else begin
      job.nbr_index.push_back($urandom_range(job.table_chunks - 1));
    end
  end
  for (int r = 0; r < 2 * job.kv_heads() * job.d.nbr_count * job.d.chunk_len; r++)
  if (chance(NanRowPpm)) job.nan_rows++;
  rows_drawn += 2 * job.kv_heads() * job.d.nbr_count * job.d.chunk_len;
  rows_nan += job.nan_rows;
  if (malformed) begin
    descriptors_malformed++;
    job.corrupt = $urandom_range(DetailOutSize, DetailReserved);
    if (job.corrupt == DetailScaleAlign) job.d.kv_fmt = KvInt8;
  end
  layout_job(job);
  if (job.group_size() > 1) grouped_jobs++;
  if (job.corrupt == 0) sprinkle_poison(job);
  poison_descriptor(job, index);
  return job;
endfunction

function automatic gxa_job next_job(int unsigned index, bit malformed);
  process self = process::self();
  string  saved = self.get_randstate();
  gxa_job job;
  self.set_randstate(generator_state);
  job = fault_job(index, malformed);
  generator_state = self.get_randstate();
  self.set_randstate(saved);
  return job;
endfunction

// Runs the jobs in groups of Regions, each group laid out before it is posted
// so that its poisoned beats are known. A group reuses every region, so it
// starts only when the one before has all its records.
task automatic fault_run(string name, int unsigned default_jobs);
  int unsigned jobs_total = default_jobs;
  int unsigned aborts;
  int unsigned abort_hits = 0;
  int unsigned abort_after[int];  // cycles after the doorbell, by job
  int unsigned malformed;
  int unsigned malformed_jobs[$];
  gxa_job jobs[$];
  rd_cfg_t rd;
  wr_cfg_t wr;

  void'($value$plusargs("jobs=%d", jobs_total));
  void'($value$plusargs("error_ppm=%d", error_ppm));
  void'($value$plusargs("unanswered_ppm=%d", unanswered_ppm));
  begin
    process self = process::self();
    string  saved = self.get_randstate();
    self.srandom($urandom);
    generator_state = self.get_randstate();
    self.set_randstate(saved);
  end
  aborts = (jobs_total * AbortsPerThousand + 999) / 1000;
  malformed = (jobs_total * MalformedPerThousand + 999) / 1000;
  start_test(name);
  watchdog_limit = 200_000;
  for (int p = 0; p < 2; p++) begin
    rd = rd_cfg_default();
    rd.latency_min = 5;
    rd.latency_max = 80;
    rd.out_of_order = 1'b1;
    rd.arready_stall = 10;
    rd.rvalid_stall = 10;
    rd.interleave = 1'b1;
    rd.late_cycles = 4 * UnansweredTimeout;
    u_mem.set_read_config(p, rd);
  end
  wr = wr_cfg_default();
  wr.latency_max = 20;
  wr.awready_stall = 10;
  wr.wready_stall = 10;
  wr.bvalid_stall = 10;
  u_mem.set_write_config(wr);
  cpl_return_delay_max = 20;
  if (unanswered_ppm != 0) reg_write(RegTimeout, UnansweredTimeout);
  enable_rings(4, 3);
  max_inflight = 4;

  // Aborts and malformed descriptors are drawn as exact counts up front. An
  // aborted job leads its group, so that it starts on an idle engine and most
  // aborts land while it is live.
  while (abort_after.num() < aborts) begin
    int unsigned pick = Regions * $urandom_range((jobs_total - 1) / Regions);
    if (!abort_after.exists(pick)) abort_after[pick] = $urandom_range(600, 1);
  end
  while (malformed_jobs.size() < malformed) begin
    int unsigned pick = $urandom_range(jobs_total - 1);
    if (!(pick inside {malformed_jobs})) malformed_jobs.push_back(pick);
  end

  for (int i = 0; i < jobs_total; i++) begin
    jobs.push_back(next_job(i, i inside {malformed_jobs}));
    if (abort_after.exists(i)) jobs[$].abort_after = abort_after[i];
    if (jobs.size() == Regions || i == jobs_total - 1) begin
      run_jobs(jobs);
      foreach (jobs[j]) if (jobs[j].abort_hit) abort_hits++;
      jobs.delete();
    end
    if (i % 200 == 199) $display("cycle %0d: %0d jobs checked, %0d errors", cycle, i + 1, errors);
  end

  $display("%0d jobs in %0d cycles, %0d of them grouped", jobs_total, cycle, grouped_jobs);
  final_checks();
  report_statuses();
  $display("planted: %0d of %0d indices out of bound, %0d of %0d beats poisoned", indices_out,
           indices_drawn, beats_poisoned, beats_drawn);
  $display("planted: %0d of %0d rows non-finite, %0d of %0d descriptors malformed", rows_nan,
           rows_drawn, descriptors_malformed, jobs_total);
  if (error_ppm != 0) $display("planted: %0d beats with SLVERR or DECERR", beats_erred);
  if (unanswered_ppm != 0) $display("planted: %0d beats unanswered", beats_unanswered);
  $display("%0d aborts sent, %0d named a live job", aborts, abort_hits);
  report_accuracy(1'b1);
  finish_test();
endtask
