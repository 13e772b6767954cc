Test plan
=========

The engine is verified at two levels. Unit tests drive one unit, or a short
chain of units, against a behavioral or real-valued model of its neighbors.
Top-level tests drive ``gxa_top`` through its ports with the AXI memory model
and check every record, output and counter against the reference model over
DPI. Every test is self-checking, runs on a fixed seed and has a cycle
watchdog. ``make test`` runs them in the simulator.

Coverage is measured by ``make coverage``, which runs the same testbenches in
Verilator, merges their line and branch data and reports each file under rtl/
except the bound checkers (``dv/coverage_report.py``). The target is 90% of
lines and 90% of branches over the whole RTL. Tests in KNOWN_FAIL are left out
of the figures and named in the output. A build or run failure, a design file
that no test elaborates, a total below target, a cover point that is never
hit, an excluded line that a test reaches, or a report line that the script
cannot parse fails the target. ``make coverage-report`` prints the figures
again from the data of the last run.

Every figure comes from the full-size build. The longest top-level runs
(``COVERAGE_SKIP`` in the Makefile: the limit, utilization, random and
fault-slice tests) measure figures and run in the simulator only. Left out,
they lower the totals by less than 0.3%, and they would double the coverage
run on two cores. ``top_gqa_reduced`` is left out as well, because it runs the
reduced build, which the shared full-size build cannot hold. ``top_smoke`` is a unit test with a full-size model of its
own, so it is built on its own. A file that holds only instances and wires
(``dv/coverage_no_points.tsv``, each with its reason) has no point that
Verilator counts, so it passes when a built model has read it. Each unit test
is built on its own. The top-level tests share one build, because a Verilator
model of ``gxa_top`` took 16 CPU minutes to build in a 2-core CI run:
``dv/coverage_lists.sh`` writes a module ``tb_top_all`` that includes the
testbench environment once and each test's ``run_test`` task in a generate
block of its own, and each run picks its test with ``+test=NAME``. A top-level
test is therefore written as follows, so that ``make test`` still runs
``tb_NAME`` alone in the simulator:

- ``dv/top/NAME/NAME.svh`` holds the task ``run_test`` and any helpers, and no
  ``initial`` or ``always`` block and no package import.
- ``dv/top/NAME/tb_NAME.sv`` imports the packages, includes
  ``gxa_tb_env.svh`` and ``NAME.svh``, and calls ``run_test`` from an
  ``initial`` block.
- ``dv/top/NAME/files.f`` lists ``dv/top/common/common.f``, the include
  folders and ``tb_NAME.sv``. A list that holds anything else fails the
  coverage run, because the test could not share the build.

The C++ of every model is compiled at -O1, except its run-once code and the
files that hold the test bodies, which are compiled at -O0. Verilator inlines a
whole test body into one function, and GCC took over ten minutes on one such
file at -O1 and about one minute at -O0. Built at -O0 throughout, the shared
model compiled in about 13 CPU minutes but ran ``top_single`` and
``top_irq`` four to six times slower than at -O1. The Verilator runtime is compiled once and linked into every
model, and the testbenches and bound checkers carry no line or branch points
(``tools/coverage.mk``).

Features and tests
------------------

.. list-table::
   :header-rows: 1

   * - feature
     - unit tests
     - top-level tests
   * - register map, AXI4-Lite access, counters
     - csr
     - top_single, top_reset
   * - rings, doorbells, record order and phase
     - completion, desc_fetch
     - top_back_to_back, top_random
   * - completion ring full
     - completion
     - top_cpl_full
   * - interrupt
     - completion
     - top_irq
   * - descriptor checks and descriptor read errors
     - desc_check, desc_fetch
     - top_malformed
   * - group size field, details 15 and 16, pass shape
     - desc_check
     - top_gqa_malformed, top_gqa_reduced
   * - grouped-query attention: passes, copy rule, counts and no-context mask
       per query head, early ends in a later pass, reads of each key/value
       head
     - gather, score_flags
     - top_gqa_shapes, top_gqa_copy, top_gqa_ends, top_gqa_reads,
       top_random, top_faults_slice
   * - neighbor list, index bound, bias and list errors
     - gather
     - top_masking, top_corners
   * - read ports: reorder, IDs, timeout, stray beats, drain
     - read_port
     - top_timeout, top_stray, top_corners
   * - read port rate at 200-cycle latency, 4-beat bursts and 10% AR stalls,
       with the consumer always ready (at least 0.99 beats a cycle in issue
       order, random order printed) and ready 90% of the time
     - read_port
     - top_read_rate
   * - port 0 request merge and beat routing
     - beat_demux
     - every top-level test
   * - abort of running and waiting jobs
     - completion, sequencer
     - top_abort_states, top_case_abort_running
   * - query load and query read errors
     - query_buf
     - top_case_query_drain, top_case_query_prefetch
   * - BF16, FP8 and INT8 rows, NaN policy, scale checks
     - dequant
     - top_back_to_back, top_faults, top_stray
   * - tile buffer fills, landing and release
     - tile_buf, score_tile
     - top_tiling
   * - scores, sum tree and query flags
     - sum_tree, score_array, score_flags
     - top_single, top_shapes
   * - online softmax and exp2
     - exp2, softmax, score_flags
     - top_corners, top_tiling
   * - pooled sum, mean and max
     - softmax_pool, value_lane, value_acc
     - top_pooled_masked, top_masking
   * - value accumulation and FP32 arithmetic
     - fp32_arith, value_lane, value_acc
     - top_shapes
   * - normalization and output formats
     - recip, normalizer
     - top_shapes
   * - accuracy at every normal max|V| down to 2^-126, with subnormal outputs
       in FP32 and BF16: BF16 values from 2^-100 to exactly 2^-126, INT8
       value scales near 2^-125 and 2^-110 and exactly 2^-126, scores
       spanning about ±20 and ±60, and pooled sum, mean and max
     - fp32_arith, value_lane, normalizer
     - top_limit_small_values
   * - output bound, write errors, record writes
     - write_master
     - top_write_error
   * - reset in mid-traffic
     -
     - top_reset
   * - random faults against the reference model
     -
     - top_faults, top_random
   * - multiply-accumulate utilization
     -
     - top_util, top_gqa_util
   * - reduced build
     - value_acc_reduced, normalizer_reduced
     - top_gqa_reduced
   * - reference model and memory model
     - ref_model, axi_mem (and the ``crosscheck`` test)
     -

Grouped-query attention
-----------------------

Every grouped job is checked against the reference model. A test that checks
the copy rule (interface specification, Grouped jobs) also runs the copy job on
the engine, with each fault copied along with the rows it hits, and compares
the outputs bit for bit and the status, detail, both counts and no-context
mask of the two records.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - top_gqa_shapes
     - nine pass shapes, from one pass of 64 rows to one query head a pass,
       among them G 8 with Nq 9, G 4 with Nq 20 and G 5 with Nq 20, where
       floor(64 / Nq) does not divide G, against the reference model and the
       copy job
   * - top_gqa_copy
     - the copy rule under faults bound to addresses: poison, SLVERR, DECERR
       and non-finite rows (masked and passed on), zero, negative-zero, NaN,
       poisoned and SLVERR INT8 scales, every row of a key/value head's passes
       masked, out-of-bound indices, a non-finite bias, a poisoned list beat,
       a query SLVERR and a write SLVERR
   * - top_gqa_malformed
     - malformed descriptors with details 15 and 16, both at once, and with
       an earlier check failing as well, each between valid jobs and with no
       read beyond the descriptor, and descriptors of every mode with a zero
       group field
   * - top_gqa_ends
     - an abort and a timeout in a later pass, and a query read error in a
       later pass's query load (H 16, G 16, Nq 8 and H 8, G 2, Nq 40), each
       followed by a grouped and a plain job
   * - top_gqa_reduced
     - the reduced build (``GXA_REDUCED``, 4 rows of state) with H 2, G 2 and
       Nq 4, 3, 2 and 1, which run with Hp 1, 1, 2 and 2
   * - top_gqa_reads
     - the key, value and INT8 scale beats read from each key/value head
       against G / Hp reads of it, every beat of the queries and the neighbor
       list read exactly once, and no other beat of the table read
   * - top_gqa_util
     - multiply-accumulate utilization of H 16, G 8, Nq 8, d 128, BF16,
       16 x 128 tokens at 200-cycle latency and 10% ready stalls, and its row
       beats against those of the copy job. The requirements set no target for
       this shape, so the figure is printed and not compared. It runs in
       ``make test`` as top_util does.
   * - top_random, top_faults_slice, top_faults (``make faults``)
     - grouped jobs in the random job mix, with the faults of each run
   * - crosscheck
     - grouped jobs of the reference model against the NumPy implementation

Cover points
------------

Each cover point is a ``cover property`` in the checkers of
rtl/assert/gxa_cover_points.sv, bound into the unit that sees the event.
Verilator counts them with ``--coverage-user``, and the coverage run prints the
hit count of each, summed over every bound instance and every test.

.. list-table::
   :header-rows: 1

   * - cover point
     - unit
     - event
   * - cp_port_full
     - read port
     - all 64 reorder slots hold a burst
   * - cp_drop_port_full
     - read port
     - a job slot is dropped while all 64 slots hold a burst
   * - cp_abort_ports_full
     - top level
     - the running job is flushed by an abort while both ports hold 64 bursts
   * - cp_error_last_beat
     - read port
     - SLVERR, DECERR or poison on the last beat of a burst of 2 to 4 beats
   * - cp_timeout_all_held
     - read port
     - a waiting request times out while every ID is held for a late response
   * - cp_late_beat_held
     - read port
     - a late beat arrives on a held ID
   * - cp_stray_beat
     - read port
     - a beat arrives on an ID with no burst outstanding
   * - cp_cpl_ring_full
     - completion
     - a decided record waits for room in the completion ring
   * - cp_cpl_ring_and_queue_full
     - completion
     - the ring is full while all 4 queue places are taken
   * - cp_status_ok to cp_status_desc_read_error
     - completion
     - a record is written with each of the 10 status codes (one point each)
   * - cp_abort_running
     - sequencer
     - an abort ends the running job
   * - cp_abort_before_start
     - sequencer
     - a fetched job named by an abort is completed without starting
   * - cp_timeout_running
     - sequencer
     - a read timeout ends the running job
   * - cp_abort_timeout_tie
     - sequencer
     - an abort and a timeout end the running job in the same cycle
   * - cp_empty_stream
     - sequencer
     - every neighbor of a job is masked as a whole (zero-token stream)
   * - cp_index_at_bound
     - gather
     - a listed neighbor index equals the table bound
   * - cp_fp8_e4m3_nan
     - dequant
     - an E4M3 row beat holds the NaN code S.1111.111
   * - cp_fp8_e5m2_nan
     - dequant
     - an E5M2 row beat holds a NaN code
   * - cp_fp8_e5m2_inf
     - dequant
     - an E5M2 row beat holds an infinity
   * - cp_nonfinite_passed
     - dequant
     - a row with a non-finite element is kept under NaN policy 1
   * - cp_int8_zero_scale
     - dequant (scale buffer)
     - an INT8 scale vector holds ±0 for a row within the chunk length
   * - cp_rescale_every_tile
     - softmax
     - query lane 0 of a group raises its running max on every tile of a head
       of at least 3 tiles
   * - cp_rescale_flush
     - softmax
     - the running max rises by 256 or more in log2 units, so the old sum is
       dropped (one score far above the rest)
   * - cp_pooled_max_negative
     - value accumulator
     - pooled max drains a finite negative element, a column whose every
       unmasked value is negative
   * - cp_dropped_write
     - write master
     - an output beat outside the output buffer is dropped
   * - cp_kv_head_reread
     - gather
     - a pass starts on a key/value head that an earlier pass of the same job
       has read (G / Hp above 1)
   * - cp_group_spans_heads
     - score array
     - a query group of a pass holds rows of two query heads
   * - cp_pass_heads_below_group
     - sequencer
     - a grouped job runs with fewer query heads a pass than its group size
       (Hp below G)
   * - cp_group_size_16
     - sequencer
     - a job with group size 16 starts

A cover point that no test reaches is reported as unmet and fails the target,
and so does a point that no build elaborated.

Formal proofs
-------------

``make formal`` proves the completion ordering (see the completion's own
harness) and the read port. The read port harness (dv/formal/read_port) drives
one port with a free client, a free memory and free drops. The client may
offer any request at any time and holds it until taken. The memory answers
owed IDs in any order, one beat a cycle, including a late answer on an ID
that the port holds after a timeout, and may send a stray beat on an ID
outside the pool or on one that neither it nor the port has outstanding. A
drop may rise in any cycle and is held until ``slot_busy`` falls. The timer's
compare is a free input, so a timeout may fire in any cycle that the port
allows. Two bursts, X and a later Y, are chosen freely and carry a color in
their tag and address, and the memory returns the color and the beat index in
the data, so every pair of bursts is covered.

.. list-table::
   :header-rows: 1

   * - property
     - checker property
     - result
   * - X is delivered once, beat by beat in order, with its own data, and not
       at all once its slot is dropped or it has timed out; Y is delivered
       only after X has gone whole, was dropped or timed out unseen
     - a_beat_in_order, a_nothing_lost, a_no_dropped_beat, a_beat_order
     - unbounded at 4 IDs and 4 slots, 2 and 4, 4 and 2, and 2 and 2
   * - an ID owed by the memory, a held one included, is not reissued
     - a_id_not_reused
     - unbounded at all four sizes
   * - a stray beat reaches neither a client nor the data RAM and is reported
       on ``stray_beat``; a late beat on a held ID is discarded; the data RAM
       takes a beat only into the slot of its own burst
     - a_stray_discarded, a_owed_not_stray, a_late_beat_discarded,
       a_land_in_own_slot
     - unbounded at all four sizes
   * - bursts reach the AR channel in issue order, once, and never for a
       dropped request
     - a_ar_in_issue_order
     - unbounded at all four sizes
   * - a timeout names a burst before any of its beats has left, or the
       waiting request
     - a_timeout_names_open
     - unbounded at all four sizes
   * - a finished head that is not dropped offers its first beat within 4
       cycles while the client is ready and no slot is dropped
     - a_head_progress
     - unbounded at all four sizes
   * - a dropped job slot leaves the port (``slot_busy`` low) within 32 cycles
       while the memory answers every owed ID, the AR channel and the client
       within 4 cycles
     - a_drop_drains (Slots x 16 + 16 cycles)
     - unbounded at 2 and 2 (32 cycles), and at 4 and 4 (64 cycles) outside CI

The order and bus proofs are k-induction of depth 6 with the harness's
lemmas, invariants that tie the ring, the ID table, the AR skid buffer, the
data RAM, the output queue and the memory together and are proved with the
checks. The drain proofs are k-induction of depth 34 at 2 and 2 and 66 at 4 and 4,
and take the other checks as given, because these hold for every environment and the fair one is a
subset. A cover run of depth 24 at 2 and 2 reaches a late beat on a held ID,
a stray on the ID being issued, Y after a partly delivered X was dropped, Y
after X timed out, and an AR accepted after X timed out.

Exclusions
----------

Lines and branches that no legal stimulus can reach are listed in
dv/coverage_exclusions.tsv, one row a file and line or line range, each with
its reason. Typical rows are the ``default`` arm of a case over every value of
its selector and an arm that depends on a parameter of the other build. The
run prints how many lines and branches were excluded, and lists an excluded
line that a test did reach, because its reason no longer holds.

Limits of the measurement
-------------------------

Verilator 5.052 drops the count of a function arm that ends in ``return``
before the end of the function, so such lines and their branches are reported
as missed even when a test runs them. We do not exclude them. A function
written with one ``return`` at its end is counted correctly.
