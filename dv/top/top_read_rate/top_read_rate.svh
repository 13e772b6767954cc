localparam int unsigned Latency = 200;

typedef struct {
  string       name;
  kv_fmt_e     kv_fmt;
  int unsigned dim;
  int unsigned neighbors;
  int unsigned chunk_len;
  int unsigned latency;
} rate_run_t;

// PORT TRAFFIC
// Counted from the last clear, per port: beats taken, the first table read,
// beats after it and the last beat, and the largest number of bursts and
// beats outstanding.
longint unsigned table_base = 0;
longint unsigned beats[2];
longint unsigned table_beats[2];
longint unsigned first_table_read[2];
longint unsigned last_beat[2];
int unsigned peak_bursts[2];
int beats_open[2];
int peak_beats[2];

function automatic void clear_traffic(longint unsigned base);
  table_base = base;
  for (int p = 0; p < 2; p++) begin
    beats[p] = 0;
    table_beats[p] = 0;
    first_table_read[p] = 0;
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
    longint unsigned addr[2];
    @(posedge clk);
    ar = '{m0_axi_arvalid && m0_axi_arready, m1_axi_arvalid && m1_axi_arready};
    r = '{m0_axi_rvalid && m0_axi_rready, m1_axi_rvalid && m1_axi_rready};
    len = '{m0_axi_arlen + 1, m1_axi_arlen + 1};
    addr = '{m0_axi_araddr, m1_axi_araddr};
    for (int p = 0; p < 2; p++) begin
      if (ar[p]) begin
        beats_open[p] += len[p];
        if (first_table_read[p] == 0 && table_base != 0 && addr[p] >= table_base)
          first_table_read[p] = cycle;
      end
      if (r[p]) begin
        beats_open[p]--;
        beats[p]++;
        if (first_table_read[p] != 0) table_beats[p]++;
        last_beat[p] = cycle;
      end
      if (beats_open[p] > peak_beats[p]) peak_beats[p] = beats_open[p];
      if (outstanding[p] > peak_bursts[p]) peak_bursts[p] = outstanding[p];
    end
  end
endtask

task automatic run_test();
  rate_run_t runs[$];

  start_test("top_read_rate");
  fork
    watch_traffic();
  join_none

  // A fixed 500 ns latency and no ready stalls, so only the IDs limit the
  // rate. The d32 E4M3 run is repeated at a one-cycle latency, which gives
  // the rate that compute alone allows. The INT8 d128 run at chunk length
  // 256 reads a scale vector of 16 beats for every 256 rows on each port.
  runs = '{
      '{"fp8 e4m3", KvFp8E4m3, 32, 16, 128, Latency},
      '{"fp8 e5m2", KvFp8E5m2, 32, 16, 128, Latency},
      '{"int8", KvInt8, 32, 16, 128, Latency},
      '{"fp8 e4m3", KvFp8E4m3, 32, 16, 128, 1},
      '{"int8", KvInt8, 128, 2, 256, Latency}
  };
  enable_rings(4, 3);
  max_inflight = 1;

  foreach (runs[i]) begin
    gxa_job jobs[$];
    gxa_job job;
    rd_cfg_t rd;
    longint unsigned span;
    longint unsigned stream;

    rd = rd_cfg_default();
    rd.latency_min = runs[i].latency;
    rd.latency_max = runs[i].latency;
    rd.out_of_order = 1'b1;
    u_mem.set_read_config(0, rd);
    u_mem.set_read_config(1, rd);
    job = make_job(runs[i].name, 8, 1, runs[i].dim, runs[i].neighbors, runs[i].chunk_len,
                   runs[i].kv_fmt);
    job.table_chunks = runs[i].neighbors;
    for (int n = 0; n < runs[i].neighbors; n++) job.nbr_index.push_back(n);
    layout_job(job);
    jobs = '{job};
    clear_traffic(job.d.table_base);
    run_jobs(jobs);

    span = job.record_cycle - job.post_cycle;
    for (int p = 0; p < 2; p++) begin
      stream = last_beat[p] - first_table_read[p] + 1;
      $display(
          "%s d%0d chunk %0d latency %0d port %0d: %0.3f beats a cycle from the first table read to the last beat (%0d beats in %0d cycles), %0.3f over the job (%0d beats in %0d cycles), peak %0d bursts and %0d beats outstanding",
          runs[i].name, runs[i].dim, runs[i].chunk_len, runs[i].latency, p,
          real'(table_beats[p]) / real'(stream), table_beats[p], stream,
          real'(beats[p]) / real'(span), beats[p], span, peak_bursts[p], peak_beats[p]);
      if (peak_bursts[p] > PortIds)
        fail($sformatf("%s port %0d: %0d bursts outstanding", runs[i].name, p, peak_bursts[p]));
      if (runs[i].latency == Latency && peak_bursts[p] != PortIds)
        fail($sformatf(
             "%s port %0d: at most %0d bursts outstanding, so the run never had every ID in use",
             runs[i].name, p, peak_bursts[p]));
    end
  end

  final_checks();
  report_accuracy(1'b1);
  finish_test();
endtask
