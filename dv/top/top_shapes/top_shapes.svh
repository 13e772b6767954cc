typedef struct {
  int unsigned queries;
  int unsigned heads;
  int unsigned dim;
  int unsigned neighbors;
  int unsigned chunk_len;
  out_fmt_e    out_fmt;
} shape_t;

// BF16 attention over the corners of every shape field
shape_t shapes[] = '{
    '{1, 1, 32, 1, 1, OutFp32},
    '{64, 1, 128, 1, 256, OutFp32},
    '{1, 1, 64, 32, 63, OutFp32},
    '{8, 2, 96, 4, 64, OutFp32},
    '{16, 1, 128, 3, 65, OutFp32},
    '{64, 1, 32, 32, 64, OutFp32},
    '{3, 1, 96, 2, 256, OutFp32},
    '{64, 1, 64, 1, 1, OutFp32},
    '{1, 1, 128, 32, 1, OutFp32},
    '{5, 3, 32, 2, 65, OutFp32},
    '{8, 1, 64, 2, 64, OutBf16},
    '{64, 2, 128, 2, 63, OutBf16}
};

task automatic run_test();
  gxa_job jobs[$];

  start_test("top_shapes");
  enable_rings(4, 3);
  max_inflight = 1;

  foreach (shapes[i]) begin
    automatic shape_t s = shapes[i];
    automatic
    gxa_job
    job = make_job(
        $sformatf(
            "shape %0d", i
        ),
        s.queries,
        s.heads,
        s.dim,
        s.neighbors,
        s.chunk_len,
        KvBf16,
        s.out_fmt
    );
    jobs.push_back(job);
  end
  run_jobs(jobs);

  final_checks();
  report_accuracy(1'b1);
  finish_test();
endtask
