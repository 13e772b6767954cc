localparam int unsigned Jobs = 3;
localparam int unsigned Group = 8;

// Key and value beats read from the rows of every listed chunk and key/value head.
function automatic void row_beats(gxa_job job, int unsigned kv_heads, output longint unsigned keys,
                                  output longint unsigned values);
  longint unsigned head_bytes = longint'(job.d.chunk_len) * job.d.row_stride;
  keys = 0;
  values = 0;
  foreach (job.nbr_index[n]) begin
    for (int unsigned j = 0; j < kv_heads; j++) begin
      longint unsigned base = row_addr(job, job.nbr_index[n], j, 0, 0);
      keys += u_mem.beats_read(base, head_bytes);
      values += u_mem.beats_read(base + job.d.value_offset, head_bytes);
    end
  end
endfunction

// No utilization target is set for this shape, so the figure is printed and
// not compared. The test fails only on a result or bus check.
task automatic run_test();
  gxa_job jobs[$];
  gxa_job copy;
  rd_cfg_t rd;
  wr_cfg_t wr;
  longint unsigned macs = 0;
  longint unsigned cycles;
  longint unsigned copy_cycles;
  longint unsigned keys[2];
  longint unsigned values[2];
  real utilization;

  start_test("top_gqa_util");

  // 200-cycle latency and 10% random ready stalls
  rd = rd_cfg_default();
  rd.latency_min = 200;
  rd.latency_max = 200;
  rd.out_of_order = 1'b1;
  rd.arready_stall = 10;
  rd.rvalid_stall = 10;
  u_mem.set_read_config(0, rd);
  u_mem.set_read_config(1, rd);
  wr = wr_cfg_default();
  wr.latency_min = 200;
  wr.latency_max = 200;
  wr.awready_stall = 10;
  wr.wready_stall = 10;
  u_mem.set_write_config(wr);
  enable_rings(4, 3);
  max_inflight = 4;

  // grouped jobs back to back
  for (int i = 0; i < Jobs; i++) begin
    automatic gxa_job job = make_job($sformatf("grouped shape %0d", i), 8, 16, 128, 16, 128,
                                     KvBf16, OutFp32, ModeAttention, Group);
    job.table_chunks = 16;
    for (int n = 0; n < 16; n++) job.nbr_index.push_back(n);
    layout_job(job);
    jobs.push_back(job);
    macs += job.macs(16 * 128);
  end
  copy = copy_job(jobs[0], "copy job");
  u_mem.clear_read_counts();
  first_doorbell = 0;
  run_jobs(jobs);
  cycles = last_record - first_doorbell;
  utilization = 100.0 * real'(macs) / (2048.0 * real'(cycles));
  row_beats(jobs[0], jobs[0].kv_heads(), keys[0], values[0]);

  // copy job of the first, run alone after them
  // It reads eight times the rows of a grouped job before its one record.
  watchdog_limit = 400_000;
  wait_quiet();
  u_mem.clear_read_counts();
  first_doorbell = 0;
  run_jobs('{copy});
  copy_cycles = last_record - first_doorbell;
  row_beats(copy, 16, keys[1], values[1]);
  check_copy(jobs[0], copy);

  if (keys[0] == 0 || values[0] == 0) fail("no key or value beat counted for the grouped job");
  $display(
      "gqa utilization %0.1f%% over %0d jobs of h16 g%0d q8 d128 bf16 16 x 128 tokens, %0d cycles; key beats %0d grouped, %0d copy (x%0.2f); value beats %0d grouped, %0d copy (x%0.2f); copy job %0d cycles",
      utilization, Jobs, Group, cycles, keys[0], keys[1], real'(keys[1]) / real'(keys[0]),
      values[0], values[1], real'(values[1]) / real'(values[0]), copy_cycles);

  final_checks();
  finish_test();
endtask
