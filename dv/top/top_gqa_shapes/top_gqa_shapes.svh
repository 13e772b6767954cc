typedef struct {
  int unsigned queries;
  int unsigned heads;
  int unsigned group;
  int unsigned neighbors;
  int unsigned chunk_len;
  kv_fmt_e     kv_fmt;
  out_fmt_e    out_fmt;
} group_shape_t;

// Pass shapes from one pass of 64 rows down to one query head a pass. The
// second column of comments gives heads a pass and rows a pass.
group_shape_t shapes[] = '{
    '{8, 16, 8, 2, 32, KvBf16, OutFp32},  // 8, 64
    '{8, 16, 16, 2, 24, KvBf16, OutBf16},  // 8, 64, each key/value head read twice
    '{5, 12, 3, 2, 20, KvFp8E4m3, OutFp32},  // 3, 15
    '{9, 16, 8, 1, 40, KvBf16, OutFp32},  // 4, 36
    '{20, 8, 4, 2, 16, KvInt8, OutFp32},  // 2, 40
    '{20, 10, 5, 1, 33, KvBf16, OutBf16},  // 1, 20
    '{1, 16, 16, 2, 64, KvFp8E5m2, OutFp32},  // 16, 16
    '{64, 16, 16, 1, 16, KvBf16, OutFp32},  // 1, 64
    '{33, 4, 2, 2, 12, KvBf16, OutFp32}  // 1, 33
};

task automatic run_test();
  start_test("top_gqa_shapes");
  enable_rings(4, 3);
  max_inflight = 2;

  foreach (shapes[i]) begin
    automatic group_shape_t s = shapes[i];
    automatic gxa_job grouped = make_job(
        $sformatf("H %0d G %0d Nq %0d", s.heads, s.group, s.queries),
        s.queries,
        s.heads,
        32,
        s.neighbors,
        s.chunk_len,
        s.kv_fmt,
        s.out_fmt,
        ModeAttention,
        s.group
    );
    automatic gxa_job copy = copy_job(grouped);
    automatic gxa_job jobs[$] = '{grouped, copy};
    check_copy_model(grouped, copy);
    run_jobs(jobs);
    check_copy(grouped, copy);
  end

  final_checks();
  report_accuracy(1'b1);
  finish_test();
endtask
