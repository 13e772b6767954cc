// Overwrites one element of a value row with a non-finite code.
function automatic void put_nonfinite(gxa_job job, int unsigned chunk, int unsigned head,
                                      int unsigned row, int unsigned dim);
  longint unsigned addr = row_addr(job, chunk, head, row, 1'b1);
  logic [31:0] word;
  if (job.d.kv_fmt == KvBf16) begin
    logic [15:0] code = $urandom_range(1) ? 16'h7fc0 : 16'hff80;
    addr += 2 * dim;
    word = get_word(addr & ~64'h3);
    if (addr[1]) word[31:16] = code;
    else word[15:0] = code;
  end else begin
    logic [7:0] code = nan_element8(job.d.kv_fmt);
    if (job.d.kv_fmt == KvFp8E5m2 && $urandom_range(1)) code = 8'hfc;
    if ($urandom_range(1)) code[7] = 1'b1;
    addr += dim;
    word = get_word(addr & ~64'h3);
    word[addr[1:0]*8+:8] = code;
  end
  put_word(addr & ~64'h3, word);
  job.notes.push_back($sformatf("non-finite value element: chunk %0d head %0d row %0d dim %0d",
                                chunk, head, row, dim));
endfunction

// Spreads NaN elements, poison and SLVERR over the value rows of a job.
// A d32 row is one beat, so a beat fault hits exactly one row. INT8 has no
// non-finite code and gets the two bus faults only.
function automatic void value_faults(gxa_job job, int unsigned count);
  for (int i = 0; i < count; i++) begin
    int unsigned chunk = job.nbr_index[$urandom_range(job.d.nbr_count - 1)];
    int unsigned head = $urandom_range(job.d.head_count - 1);
    int unsigned row = $urandom_range(job.d.chunk_len - 1);
    longint unsigned addr = row_addr(job, chunk, head, row, 1'b1);
    case (job.d.kv_fmt == KvInt8 ? 1 + i % 2 : i % 3)
      0: put_nonfinite(job, chunk, head, row, $urandom_range(job.d.head_dim - 1));
      1: add_fault(job, addr, 64, FaultPoison);
      default: add_fault(job, addr, 64, FaultSlverr);
    endcase
  end
endfunction

function automatic gxa_job fault_job(string name, int unsigned queries, int unsigned heads,
                                     int unsigned neighbors, int unsigned chunk_len,
                                     kv_fmt_e kv_fmt, int unsigned count,
                                     out_fmt_e out_fmt = OutFp32);
  gxa_job job = make_job(name, queries, heads, 32, neighbors, chunk_len, kv_fmt, out_fmt);
  job.table_chunks = neighbors;
  for (int n = 0; n < neighbors; n++) job.nbr_index.push_back(n);
  job.keep_output = 1'b1;
  layout_job(job);
  value_faults(job, count);
  return job;
endfunction

function automatic int unsigned nan_elements(gxa_job job);
  int unsigned found = 0;
  foreach (job.output_words[w]) begin
    logic [31:0] word = job.output_words[w];
    if (job.d.out_fmt == OutFp32) begin
      if (word[30:23] == 8'hff && word[22:0] != 0) found++;
    end else begin
      if (word[14:7] == 8'hff && word[6:0] != 0) found++;
      if (word[30:23] == 8'hff && word[22:16] != 0) found++;
    end
  end
  return found;
endfunction

task automatic run_test();
  gxa_job jobs[$];
  gxa_job job;
  gxa_job edges;
  gxa_job propagate;
  gxa_job good[$];
  rd_cfg_t rd;
  int unsigned words;
  int unsigned nans;

  start_test("top_value_faults");

  // short latency, so the next fill chases the value half closely
  rd = rd_cfg_default();
  rd.latency_min = 1;
  rd.latency_max = 3;
  rd.out_of_order = 1'b1;
  rd.interleave = 1'b1;
  u_mem.set_read_config(0, rd);
  u_mem.set_read_config(1, rd);
  enable_rings(4, 3);
  max_inflight = 2;

  // GOOD RESULTS WITH MASKED VALUE ROWS
  jobs.push_back(fault_job("bf16 64 queries", 64, 1, 4, 64, KvBf16, 24));
  jobs.push_back(fault_job("bf16 16 queries 2 heads", 16, 2, 3, 50, KvBf16, 18));
  jobs.push_back(fault_job("bf16 8 queries bf16 out", 8, 1, 5, 40, KvBf16, 15, OutBf16));
  jobs.push_back(fault_job("e4m3 24 queries", 24, 1, 2, 100, KvFp8E4m3, 15));
  jobs.push_back(fault_job("e5m2 8 queries", 8, 2, 4, 64, KvFp8E5m2, 21));
  jobs.push_back(fault_job("int8 32 queries", 32, 1, 3, 64, KvInt8, 12));

  // the value rows on both sides of every tile edge
  edges = fault_job("bf16 tile edges", 64, 1, 3, 64, KvBf16, 0);
  for (int n = 0; n < 3; n++) begin
    put_nonfinite(edges, n, 0, 0, 31);
    add_fault(edges, row_addr(edges, n, 0, 63, 1'b1), 64, n % 2 ? FaultSlverr : FaultPoison);
  end
  jobs.push_back(edges);

  // a whole tile of masked value rows between two good ones
  job = fault_job("bf16 masked middle tile", 16, 1, 3, 64, KvBf16, 0);
  for (int r = 0; r < 64; r++)
  if (r % 3 == 0) put_nonfinite(job, 1, 0, r, r % 32);
  else add_fault(job, row_addr(job, 1, 0, r, 1'b1), 64, r % 3 == 1 ? FaultPoison : FaultSlverr);
  jobs.push_back(job);
  run_jobs(jobs);
  good = jobs;

  // NaN policy 1 passes a non-finite row on and flags the job
  propagate = fault_job("bf16 NaN passed on", 16, 1, 2, 64, KvBf16, 9);
  propagate.d.nan_propagate = 1'b1;
  desc_words(propagate.d, propagate.desc_image);
  jobs = '{propagate};
  run_jobs(jobs);

  final_checks();

  // no NaN in the jobs that mask their faulted rows
  words = 0;
  nans = 0;
  foreach (good[i]) begin
    words += good[i].output_words.size();
    nans += nan_elements(good[i]);
    if (good[i].output_words.size() == 0) fail($sformatf("%s: output not checked", good[i].name));
  end
  $display("NaN elements in masked jobs' results: %0d (output words read %0d)", nans, words);
  if (nans != 0) fail($sformatf("%0d NaN elements in results of jobs that mask", nans));
  report_statuses();
  report_accuracy(1'b1);
  finish_test();
endtask
