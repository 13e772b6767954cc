// Every input is normal or zero here. A drawn value element below the
// smallest normal is raised to it, so the flush of subnormal inputs plays no
// part and max|V| reaches exactly 2^-126 where the test asks for it.
localparam real SmallestNormal = 2.0 ** -126;

function automatic real small_element(real top);
  real x = uniform(-top, top);
  if (x < 0.0 && x > -SmallestNormal) return -SmallestNormal;
  if (x >= 0.0 && x < SmallestNormal) return SmallestNormal;
  return x;
endfunction

// BF16 value rows of every chunk in the table
function automatic void small_bf16_values(gxa_job job, real top);
  for (int n = 0; n < job.table_chunks; n++)
  for (int h = 0; h < job.d.head_count; h++)
  for (int r = 0; r < job.d.chunk_len; r++) begin
    real values[$];
    values.delete();
    for (int j = 0; j < job.d.head_dim; j++) values.push_back(small_element(top));
    write_row(job, n, h, r, 1'b1, values);
  end
endfunction

// INT8 value scales drawn from [low, high], and with unit set, value rows
// of -1, 0 and 1 only
function automatic void small_int8_values(gxa_job job, real low, real high, bit unit);
  for (int n = 0; n < job.table_chunks; n++)
  for (int h = 0; h < job.d.head_count; h++) begin
    logic [7:0] bytes[$];
    bytes.delete();
    for (int r = 0; r < job.d.chunk_len; r++) begin
      logic [31:0] bits = to_fp32(uniform(low, high));
      for (int i = 0; i < 4; i++) bytes.push_back(bits[i*8+:8]);
    end
    put_bytes(row_addr(job, n, h, 0, 1'b0) + job.d.vscale_offset, bytes, 8'h00);
    if (unit) begin
      for (int r = 0; r < job.d.chunk_len; r++) begin
        bytes.delete();
        for (int j = 0; j < job.d.head_dim; j++) bytes.push_back(8'($urandom_range(2) - 1));
        put_bytes(row_addr(job, n, h, r, 1'b1), bytes, 8'hff);
      end
    end
  end
endfunction

// SCORE REACH
// The largest |score| over the listed rows, worked out from memory, so the
// log shows the span each job was given.
function automatic real key_element(gxa_job job, int unsigned chunk, int unsigned head,
                                    int unsigned row, int unsigned j);
  longint unsigned addr = row_addr(job, chunk, head, row, 1'b0);
  logic [31:0] word;
  if (job.d.kv_fmt == KvBf16) begin
    word = get_word((addr + 2 * j) & ~64'h3);
    return from_bf16(j % 2 ? word[31:16] : word[15:0]);
  end
  word = get_word((addr + j) & ~64'h3);
  return real'($signed(word[(j%4)*8+:8])) *
      gxa_ref_fp32_to_double(get_word(row_addr(job, chunk, head, 0, 1'b0) + job.d.kscale_offset + 4 * row));
endfunction

function automatic real score_reach(gxa_job job);
  real reach = 0.0;
  real score_scale = gxa_ref_fp32_to_double(job.d.score_scale);
  for (int h = 0; h < job.d.head_count; h++)
  for (int q = 0; q < job.d.query_count; q++) begin
    real query[$];
    read_query(job, h, q, query);
    foreach (job.nbr_index[n])
    for (int r = 0; r < job.d.chunk_len; r++) begin
      real s = 0.0;
      for (int j = 0; j < job.d.head_dim; j++)
      s += query[j] * key_element(job, job.nbr_index[n], h, r, j);
      s *= score_scale;
      if (s < 0.0) s = -s;
      if (s > reach) reach = s;
    end
  end
  return reach;
endfunction

// Checks that the job got the score span it was built for, within a factor
// of 1.5 either way.
function automatic void note_reach(gxa_job job, real target);
  real reach;
  if (job.d.mode != ModeAttention) return;
  reach = score_reach(job);
  $display("%s: scores within +-%0.1f", job.name, reach);
  if (reach < target / 1.5 || reach > target * 1.5)
    fail($sformatf("%s: scores reach %0.1f, built for about %0.1f", job.name, reach, target));
endfunction

function automatic string out_name(out_fmt_e out_fmt);
  return out_fmt == OutFp32 ? "fp32" : "bf16";
endfunction

function automatic string mode_name(mode_e mode);
  case (mode)
    ModePoolSum: return "pooled sum";
    ModePoolMean: return "pooled mean";
    ModePoolMax: return "pooled max";
    default: return "attention";
  endcase
endfunction

task automatic run_test();
  gxa_job jobs[$];
  gxa_job job;
  real tops[8];
  string top_names[8];
  real reach[2];
  real bf16_scale[2];
  real int8_scale[2];
  out_fmt_e outs[2];
  mode_e pooled[3];
  int pooled_tops[4];

  start_test("top_limit_small_values");
  enable_rings(4, 3);
  max_inflight = 1;

  // value tops down to the smallest normal, and just above it
  tops = '{2.0 ** -100, 2.0 ** -110, 2.0 ** -115, 2.0 ** -120, 2.0 ** -124, 2.0 ** -125,
           (1.0 + 2.0 ** -7) * SmallestNormal, SmallestNormal};
  top_names = '{"2^-100", "2^-110", "2^-115", "2^-120", "2^-124", "2^-125",
                "just above 2^-126", "2^-126"};
  outs = '{OutFp32, OutBf16};
  pooled = '{ModePoolSum, ModePoolMean, ModePoolMax};
  pooled_tops = '{3, 5, 6, 7};
  // score scales for about +-20 and +-60, from queries up to 3 and keys of
  // either format
  reach = '{20.0, 60.0};
  bf16_scale = '{1.0, 3.0};
  int8_scale = '{0.55, 1.6};

  // BF16 VALUES
  foreach (tops[t]) begin
    jobs.delete();
    foreach (outs[o])
    foreach (reach[s]) begin
      job = make_job($sformatf("bf16 values up to %s, %s out, scores +-%0.0f", top_names[t],
                               out_name(outs[o]), reach[s]), 8, 1, 32, 2, 64, KvBf16, outs[o]);
      job.query_amp = 3.0;
      job.scale = bf16_scale[s];
      layout_job(job);
      small_bf16_values(job, tops[t]);
      note_reach(job, reach[s]);
      jobs.push_back(job);
    end
    run_jobs(jobs);
  end

  // INT8 VALUES
  // Scales near 2^-125 with full-range rows, exactly 2^-126 with rows of -1,
  // 0 and 1 (max|V| exactly the smallest normal), and near 2^-110.
  foreach (outs[o]) begin
    jobs.delete();
    foreach (reach[s]) begin
      job = make_job($sformatf("int8 value scales near 2^-125, %s out, scores +-%0.0f",
                               out_name(outs[o]), reach[s]), 8, 1, 32, 2, 64, KvInt8, outs[o]);
      job.query_amp = 3.0;
      job.scale = int8_scale[s];
      layout_job(job);
      small_int8_values(job, 2.0 ** -126, 2.0 ** -124, 1'b0);
      note_reach(job, reach[s]);
      jobs.push_back(job);

      job = make_job($sformatf("int8 unit values, scales 2^-126, %s out, scores +-%0.0f",
                               out_name(outs[o]), reach[s]), 8, 1, 32, 2, 64, KvInt8, outs[o]);
      job.query_amp = 3.0;
      job.scale = int8_scale[s];
      layout_job(job);
      small_int8_values(job, SmallestNormal, SmallestNormal, 1'b1);
      note_reach(job, reach[s]);
      jobs.push_back(job);

      job = make_job($sformatf("int8 value scales near 2^-110, %s out, scores +-%0.0f",
                               out_name(outs[o]), reach[s]), 8, 1, 32, 2, 64, KvInt8, outs[o]);
      job.query_amp = 3.0;
      job.scale = int8_scale[s];
      layout_job(job);
      small_int8_values(job, 2.0 ** -111, 2.0 ** -109, 1'b0);
      note_reach(job, reach[s]);
      jobs.push_back(job);
    end
    run_jobs(jobs);
  end

  // POOLED
  foreach (pooled_tops[p]) begin
    int t = pooled_tops[p];
    jobs.delete();
    foreach (pooled[m])
    foreach (outs[o]) begin
      job = make_job($sformatf("%s of bf16 values up to %s, %s out", mode_name(pooled[m]),
                               top_names[t], out_name(outs[o])), 1, 1, 32, 2, 64, KvBf16, outs[o],
                     pooled[m]);
      layout_job(job);
      small_bf16_values(job, tops[t]);
      jobs.push_back(job);
    end
    run_jobs(jobs);
  end
  jobs.delete();
  foreach (pooled[m])
  foreach (outs[o]) begin
    job = make_job($sformatf("%s of int8 unit values, scales 2^-126, %s out", mode_name(pooled[m]),
                             out_name(outs[o])), 1, 1, 32, 2, 64, KvInt8, outs[o], pooled[m]);
    layout_job(job);
    small_int8_values(job, SmallestNormal, SmallestNormal, 1'b1);
    jobs.push_back(job);
  end
  run_jobs(jobs);

  final_checks();
  report_statuses();
  report_accuracy(1'b1);
  finish_test();
endtask
