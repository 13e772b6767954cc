localparam int unsigned Latency = 200;

// PORT TRAFFIC
// Counted from the last clear, per port: beats taken, first and last beat,
// and the largest number of bursts and beats outstanding.
longint unsigned beats[2];
longint unsigned first_beat[2];
longint unsigned last_beat[2];
int unsigned peak_bursts[2];
int beats_open[2];
int peak_beats[2];

function automatic void clear_traffic();
  for (int p = 0; p < 2; p++) begin
    beats[p] = 0;
    first_beat[p] = 0;
    last_beat[p] = 0;
    peak_bursts[p] = 0;
    peak_beats[p] = 0;
  end
endfunction

// Runs beside the test from its start, after reset.
task automatic watch_traffic();
  for (int p = 0; p < 2; p++) beats_open[p] = 0;
  forever begin
    bit ar[2];
    bit r[2];
    int unsigned len[2];
    @(posedge clk);
    ar = '{m0_axi_arvalid && m0_axi_arready, m1_axi_arvalid && m1_axi_arready};
    r = '{m0_axi_rvalid && m0_axi_rready, m1_axi_rvalid && m1_axi_rready};
    len = '{m0_axi_arlen + 1, m1_axi_arlen + 1};
    for (int p = 0; p < 2; p++) begin
      if (ar[p]) beats_open[p] += len[p];
      if (r[p]) begin
        beats_open[p]--;
        if (beats[p] == 0) first_beat[p] = cycle;
        last_beat[p] = cycle;
        beats[p]++;
      end
      if (beats_open[p] > peak_beats[p]) peak_beats[p] = beats_open[p];
      if (outstanding[p] > peak_bursts[p]) peak_bursts[p] = outstanding[p];
    end
  end
endtask

task automatic run_test();
  kv_fmt_e formats[4];
  string names[4];
  int unsigned latency[4];
  rd_cfg_t rd;

  start_test("top_read_rate");
  fork
    watch_traffic();
  join_none
  formats = '{KvFp8E4m3, KvFp8E5m2, KvInt8, KvFp8E4m3};
  names = '{"fp8 e4m3", "fp8 e5m2", "int8", "fp8 e4m3"};

  // A fixed 500 ns latency and no ready stalls, so only the IDs limit the
  // rate. The last run repeats the first at a one-cycle latency, which
  // gives the rate that compute alone allows.
  latency = '{Latency, Latency, Latency, 1};
  enable_rings(4, 3);
  max_inflight = 1;

  for (int f = 0; f < 4; f++) begin
    gxa_job jobs[$];
    gxa_job job;
    longint unsigned span;
    longint unsigned stream;

    rd = rd_cfg_default();
    rd.latency_min = latency[f];
    rd.latency_max = latency[f];
    rd.out_of_order = 1'b1;
    u_mem.set_read_config(0, rd);
    u_mem.set_read_config(1, rd);
    job = make_job(names[f], 8, 1, 32, 16, 128, formats[f]);
    job.table_chunks = 16;
    for (int n = 0; n < 16; n++) job.nbr_index.push_back(n);
    layout_job(job);
    jobs = '{job};
    clear_traffic();
    run_jobs(jobs);

    span = job.record_cycle - job.post_cycle;
    for (int p = 0; p < 2; p++) begin
      stream = last_beat[p] - first_beat[p] + 1;
      $display(
          "%s d32 latency %0d port %0d: %0d beats, %0.3f beats a cycle from first to last beat, %0.3f over the job (%0d cycles), peak %0d bursts and %0d beats outstanding",
          names[f], latency[f], p, beats[p], real'(beats[p]) / real'(stream),
          real'(beats[p]) / real'(span), span, peak_bursts[p], peak_beats[p]);
      if (peak_bursts[p] > PortIds)
        fail($sformatf("%s port %0d: %0d bursts outstanding", names[f], p, peak_bursts[p]));
      if (latency[f] == Latency && peak_bursts[p] != PortIds)
        fail($sformatf(
             "%s port %0d: at most %0d bursts outstanding, so the run never had every ID in use",
             names[f], p, peak_bursts[p]));
    end
  end

  final_checks();
  report_accuracy(1'b1);
  finish_test();
endtask
