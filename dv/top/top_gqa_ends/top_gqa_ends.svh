localparam int unsigned Timeout = 800;
localparam int unsigned PassWait = 20_000;  // cycles allowed for a pass to begin

// GROUPED JOBS
function automatic gxa_job grouped_job(string name, int unsigned queries, int unsigned heads,
                                       int unsigned group, int unsigned neighbors,
                                       int unsigned chunk_len);
  gxa_job job = make_job(name, queries, heads, 32, neighbors, chunk_len, KvBf16, OutFp32,
                         ModeAttention, group);
  job.table_chunks = neighbors + 1;
  for (int n = 0; n < neighbors; n++) job.nbr_index.push_back(neighbors - n);
  return job;
endfunction

// bursts of the job so far that cover the beat at addr
function automatic int unsigned reads_of(gxa_job job, longint unsigned addr);
  int unsigned reads = 0;
  foreach (u_mem.rd_log[i])
  if (u_mem.rd_log[i].issue_cycle >= job.post_cycle && addr >= u_mem.rd_log[i].addr &&
      addr < u_mem.rd_log[i].addr + 64 * longint'(u_mem.rd_log[i].beats))
    reads++;
  return reads;
endfunction

// Key row 0 of the first neighbor's chunk in a key/value head is read once
// by every pass of that head, so its n-th read marks the start of the
// head's n-th pass.
task automatic wait_for_pass(gxa_job job, int unsigned kv_head, int unsigned pass_of_head,
                             output bit started);
  longint unsigned row = row_addr(job, job.nbr_index[0], kv_head, 0, 0);
  longint unsigned limit = cycle + PassWait;
  while (reads_of(job, row) < pass_of_head + 1 && records.size() == 0 && cycle < limit)
    @(posedge clk);
  started = reads_of(job, row) >= pass_of_head + 1 && records.size() == 0;
  if (!started)
    fail($sformatf("%s: pass %0d of key/value head %0d never started before the record",
                   job.name, pass_of_head, kv_head));
endtask

task automatic post_alone(gxa_job job);
  if (!job.placed) layout_job(job);
  post_job(job);
  ring_doorbell();
endtask

// Every write of the job, from its posting to its record, went to its
// output buffer or to the completion ring.
function automatic void expect_writes_inside(gxa_job job);
  int unsigned outside = 0;
  foreach (u_mem.wr_log[i]) begin
    longint unsigned a = u_mem.wr_log[i].addr;
    longint unsigned when = u_mem.wr_log[i].cycle;
    if (when < job.post_cycle || when > job.record_cycle) continue;
    if (a >= CplRingBase && a < CplRingBase + 64 * cpl_size()) continue;
    if (a >= job.d.out_base && a + 64 <= job.d.out_base + job.d.out_size) continue;
    if (outside == 0) $display("%s: write at %h outside its output buffer", job.name, a);
    outside++;
  end
  checks++;
  if (outside != 0)
    fail($sformatf("%s: %0d write beats outside the output buffer", job.name, outside));
endfunction

// Late answers of timed-out bursts are consumed as well.
task automatic expect_drained(gxa_job job);
  wait_quiet();
  expect_eq($sformatf("%s: port 0 bursts outstanding after the end", job.name), outstanding[0], 0);
  expect_eq($sformatf("%s: port 1 bursts outstanding after the end", job.name), outstanding[1], 0);
  foreach (u_mem.rd_log[i])
  if (u_mem.rd_log[i].issue_cycle >= job.post_cycle &&
      u_mem.rd_log[i].beats_taken != u_mem.rd_log[i].beats)
    fail($sformatf("%s: burst at %h port %0d: %0d of %0d beats taken", job.name,
                   u_mem.rd_log[i].addr, u_mem.rd_log[i].port, u_mem.rd_log[i].beats_taken,
                   u_mem.rd_log[i].beats));
  reg_expect(RegStatus, 0, 32'h1 << StatusBitBusy);
  expect_writes_inside(job);
endtask

function automatic void expect_status(gxa_job job, status_e status, int unsigned detail);
  logic [511:0] r = job.record;
  expect_eq({job.name, ": status"}, r[7:0], status);
  expect_eq({job.name, ": detail"}, r[15:8], detail);
endfunction

// A grouped and a plain job after every early end.
task automatic run_next(string after);
  gxa_job grouped = grouped_job({"grouped after ", after}, 8, 4, 2, 2, 16);
  gxa_job plain = make_job({"plain after ", after}, 8, 2, 32, 2, 16);
  gxa_job jobs[$];
  jobs = '{grouped, plain};
  run_jobs(jobs);
  expect_status(grouped, StatusOk, 0);
  expect_status(plain, StatusOk, 0);
endtask

// ABORT IN A LATER PASS
task automatic abort_in_pass(gxa_job job, int unsigned kv_head, int unsigned pass_of_head);
  bit started;
  post_alone(job);
  wait_for_pass(job, kv_head, pass_of_head, started);
  if (started) begin
    send_abort(job);
    expect_eq({job.name, ": abort hit"}, job.abort_hit, 1);
  end
  collect_inflight();
  expect_status(job, StatusAborted, 0);
  expect_drained(job);
  run_next("an abort");
endtask

// TIMEOUT IN A LATER PASS
// The burst that timed out names the port of the detail.
function automatic void expect_timeout_port(gxa_job job);
  int ports[$];
  foreach (u_mem.rd_log[i])
  if (u_mem.rd_log[i].issue_cycle >= job.post_cycle && u_mem.rd_log[i].unanswered) begin
    ports.push_back(u_mem.rd_log[i].port);
    $display("%s: unanswered burst at %h (%s), port %0d, issued at cycle %0d", job.name,
             u_mem.rd_log[i].addr, beat_place(job, u_mem.rd_log[i].addr), u_mem.rd_log[i].port,
             u_mem.rd_log[i].issue_cycle);
  end
  if (ports.size() == 0) begin
    fail($sformatf("%s: no unanswered burst was issued", job.name));
    return;
  end
  expect_status(job, StatusTimeout, ports[0]);
endfunction

task automatic timeout_static(gxa_job job, longint unsigned addr);
  add_fault(job, addr, 64, FaultUnanswered);
  post_alone(job);
  collect_inflight();
  expect_timeout_port(job);
  expect_drained(job);
  run_next("a timeout");
endtask

// The fault is placed once the later pass has begun, so the same row
// answered in the earlier passes.
task automatic timeout_dynamic(gxa_job job, int unsigned kv_head, int unsigned pass_of_head,
                               longint unsigned addr);
  bit started;
  post_alone(job);
  wait_for_pass(job, kv_head, pass_of_head, started);
  if (started) begin
    add_fault(job, addr, 64, FaultUnanswered);
    u_mem.add_fault(addr, 64, FaultUnanswered);
    $display("cycle %0d: %s made unanswered in pass %0d of key/value head %0d", cycle,
             beat_place(job, addr), pass_of_head, kv_head);
  end
  collect_inflight();
  expect_timeout_port(job);
  expect_drained(job);
  run_next("a timeout");
endtask

// QUERY READ ERROR IN A LATER PASS
// When a pass's queries are read is the engine's choice, so the passes
// begun at that read are printed and not checked.
function automatic void show_query_read(gxa_job job, int unsigned head, longint unsigned beat);
  longint unsigned row = row_addr(job, job.nbr_index[0], job.kv_head_of(head), 0, 0);
  foreach (u_mem.rd_log[i]) begin
    if (u_mem.rd_log[i].issue_cycle >= job.post_cycle && beat >= u_mem.rd_log[i].addr &&
        beat < u_mem.rd_log[i].addr + 64 * longint'(u_mem.rd_log[i].beats)) begin
      int unsigned begun = 0;
      foreach (u_mem.rd_log[k])
      if (u_mem.rd_log[k].issue_cycle >= job.post_cycle &&
          u_mem.rd_log[k].issue_cycle <= u_mem.rd_log[i].issue_cycle &&
          row >= u_mem.rd_log[k].addr &&
          row < u_mem.rd_log[k].addr + 64 * longint'(u_mem.rd_log[k].beats))
        begun++;
      $display("%s: query beat of head %0d read at cycle %0d, %0d passes of kv head %0d begun",
               job.name, head, u_mem.rd_log[i].issue_cycle, begun, job.kv_head_of(head));
      return;
    end
  end
endfunction

task automatic query_error(gxa_job job, int unsigned head, int unsigned query, int kind);
  longint unsigned addr = job.d.query_base +
      (longint'(head) * job.d.query_count + query) * 2 * job.d.head_dim;
  add_fault(job, addr & ~64'h3f, 64, kind);
  post_alone(job);
  collect_inflight();
  expect_status(job, StatusQueryReadError,
                kind == FaultSlverr ? DetailReadSlverr : DetailReadPoison);
  expect_eq({job.name, ": faulted query beat read"}, reads_of(job, addr & ~64'h3f) != 0, 1);
  show_query_read(job, head, addr & ~64'h3f);
  expect_drained(job);
  run_next("a query read error");
endtask

task automatic run_test();
  gxa_job job;
  rd_cfg_t rd;

  start_test("top_gqa_ends");
  verbose_records = 1'b1;

  // in-order answers after 20 cycles, late answers long after the timeout
  for (int p = 0; p < 2; p++) begin
    rd = rd_cfg_default();
    rd.latency_min = 20;
    rd.latency_max = 20;
    rd.late_cycles = 4 * Timeout;
    u_mem.set_read_config(p, rd);
  end
  reg_write(RegTimeout, Timeout);
  enable_rings(6, 6);
  max_inflight = 2;

  run_next("nothing");

  // ABORT
  // H 16 G 16 Nq 8: two passes of key/value head 0
  job = grouped_job("h 16 g 16 q 8, abort in pass 1", 8, 16, 16, 2, 16);
  abort_in_pass(job, 0, 1);

  // H 8 G 2 Nq 40: Hp 1, eight passes, two a key/value head
  job = grouped_job("h 8 g 2 q 40, abort in pass 5", 40, 8, 2, 2, 16);
  abort_in_pass(job, 2, 1);

  // TIMEOUT
  // Key/value heads 3 and 2 are first read by passes 6 and 4.
  job = grouped_job("h 8 g 2 q 40, key row of kv head 3 unanswered", 40, 8, 2, 2, 16);
  layout_job(job);
  timeout_static(job, row_addr(job, job.nbr_index[1], 3, 9, 0));

  job = grouped_job("h 8 g 2 q 40, value row of kv head 2 unanswered", 40, 8, 2, 3, 12);
  layout_job(job);
  timeout_static(job, row_addr(job, job.nbr_index[2], 2, 11, 1));

  job = grouped_job("h 16 g 16 q 8, value row unanswered in pass 1", 8, 16, 16, 3, 32);
  layout_job(job);
  timeout_dynamic(job, 0, 1, row_addr(job, job.nbr_index[2], 0, 31, 1));

  // QUERY READ ERROR
  // Query heads 9 and 5 belong to passes 1 and 5.
  job = grouped_job("h 16 g 16 q 8, SLVERR on a query of head 9", 8, 16, 16, 2, 16);
  layout_job(job);
  query_error(job, 9, 3, FaultSlverr);

  job = grouped_job("h 8 g 2 q 40, poison on a query of head 5", 40, 8, 2, 2, 16);
  layout_job(job);
  query_error(job, 5, 37, FaultPoison);

  final_checks();
  report_accuracy(1'b1);
  finish_test();
endtask
