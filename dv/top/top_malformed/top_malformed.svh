task automatic run_test();
  gxa_job jobs[$];
  gxa_job job;

  start_test("top_malformed");
  enable_rings(4, 3);
  max_inflight = 4;

  // every check broken once, each between two good jobs
  jobs.push_back(make_job("good first", 8, 1, 128, 2, 32));
  for (int check = DetailReserved; check <= DetailOutSize; check++) begin
    job = make_job(
        $sformatf(
            "break check %0d", check
        ),
        8,
        1,
        64,
        2,
        32,
        check == DetailScaleAlign ? KvInt8 : KvBf16
    );
    job.corrupt = check;
    jobs.push_back(job);
    jobs.push_back(make_job(
                   $sformatf(
                       "good after %0d", check
                   ),
                   $urandom_range(
                       8, 1
                   ),
                   1,
                   128,
                   $urandom_range(
                       3, 1
                   ),
                   $urandom_range(
                       64, 1)
                   ));
  end

  // descriptor read errors, one on each beat of the descriptor burst
  for (int kind = FaultSlverr; kind <= FaultPoison; kind++) begin
    for (int beat = 0; beat < 2; beat++) begin
      job = make_job($sformatf("descriptor fault %0d on beat %0d", kind, beat), 4, 1, 128, 1, 16);
      // the slot is known only at posting, so the fault covers the whole ring
      jobs.push_back(job);
      jobs.push_back(make_job("good after read error", 4, 1, 128, 1, 16));
    end
  end
  run_jobs(jobs[0:2*(DetailOutSize-DetailReserved+1)]);

  // fault the slot of the next job directly before posting it
  jobs = jobs[2*(DetailOutSize-DetailReserved+1)+1:$];
  for (int i = 0; i < jobs.size(); i += 2) begin
    automatic gxa_job pair[$];
    automatic int unsigned kind = FaultSlverr + i / 4;
    automatic int unsigned beat = (i / 2) % 2;
    automatic longint unsigned slot = JobRingBase + 128 * longint'(posted % job_size());
    add_fault(jobs[i], slot + 64 * beat, 64, kind);
    pair.push_back(jobs[i]);
    pair.push_back(jobs[i+1]);
    run_jobs(pair);
  end

  final_checks();
  finish_test();
endtask
