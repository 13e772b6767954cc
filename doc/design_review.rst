Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
only faults they could show with a failing case. A second reading of the plan
added four cases (SR-1 to SR-4). Each row names the fix taken and the test or
run that covers the case. A test named here but not yet in the suite is marked
"planned", and the README's known-issues list carries it.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - DR-01
     - At the target shape, fills issued only after a whole tile half is freed
       and tiles started only when both halves land stall the score array
       about 62 cycles a tile, about 83% utilization against 85%.
     - high
     - Rows are released one by one and the next fill is announced one tile
       ahead. Queries are split over both ports and reserved per group.
     - top_util (89.7% against 85%)
   * - DR-02
     - An abort of job 0 while job 2's descriptor read is outstanding drains
       the whole port, so job 2 never completes and blocks every later
       record. A timed-out descriptor read gave its job no outcome.
     - high
     - Bursts carry the job slot and a drain drops only that slot. A timed-out
       descriptor read ends its own job as DESC_READ_ERROR.
     - read_port (slot drop with a live descriptor burst), top_corners (abort
       with 64 + 64 bursts outstanding)
   * - DR-03
     - With one index equal to the bound, or every neighbor masked, the head
       has no tiles, so nothing reaches the normalizer, and an all-masked tile
       leaves k undefined and l zero.
     - high
     - A zero-token ticket for every empty head, a no-token-yet flag in place
       of a sentinel k, and zeros from the normalizer when l is zero.
     - gather (index equal to the bound), sequencer (zero-token heads),
       top_masking (index equal to the bound, every neighbor masked)
   * - DR-04
     - Pooled max over an all-negative column returns 0 with status OK, and
       pooled tiles never became ready because no key half lands.
     - high
     - Partials start at minus infinity and fold with max, masked and padding
       tokens hold the lane, and a pooled tile waits only for its value half.
     - value_lane (pooled max, negative columns), softmax_pool, top_masking
       (pooled max with every neighbor masked)
   * - DR-05
     - A d 128 job leaves Inf in a masked row and a d 64 job reuses the tile,
       so unused dimensions give 0 x Inf = NaN in a good score.
     - high
     - Products of dimensions at or above the head dimension are forced to
       zero in the score array and the value lanes.
     - score_array and value_acc (stale non-finite data above the head
       dimension), top_back_to_back (falling head dimension after NaN rows)
   * - DR-06
     - At d 32 with short latency the next fill rewrote a shared side band
       after the key half was released, clearing a value row's mask before its
       last use.
     - high
     - Each tile half has its own side band, released with it. The score
       array ORs both masks.
     - tile_buf (separate halves), score_tile (value reader two tiles behind),
       top_random (latencies from 5 cycles), top_value_faults (d 32 at 1 to
       3 cycles of latency with NaN, poison and SLVERR on value rows)
   * - DR-07
     - Tile 0's best score is -60 and tile 1 holds +60, a shift of 173. The
       exponent subtraction on l wraps and a zero accumulator became Inf.
     - high
     - The running sum is kept in fixed point and shifted right, so a large
       shift leaves zero. The value lanes shift the accumulator into the
       subnormal range, rounding to nearest even, and zero stays zero.
     - softmax and value_lane (-60 then +60 and the reverse), top_corners
       (scores rising and falling by 60 over 8 tiles)
   * - DR-08
     - One small job with nothing after it never drains its last group, so it
       never completes. Tickets had no job identity.
     - high
     - A drain-only ticket after each head's last phase. Tickets and writes
       carry the job slot.
     - sequencer (drain-only tickets), top_single (one job, empty ring
       behind it)
   * - DR-09
     - BF16 output of 1.00390625 rounds to 1.0, an error of 3.9e-3 against a
       bound of 1.97e-3 with no arithmetic error.
     - high
     - None in hardware. Accuracy is measured on FP32 output and BF16 output
       is held to the bound plus half an ulp. Listed as a known issue.
     - top_shapes and top_corners (accuracy on both output formats)
   * - DR-10
     - Aborts by ring index could name a job with no state, overwrite each
       other, or name an old and a new job at once.
     - medium
     - Aborts name a 32-bit sequence number and act on the running or a
       fetched job, and ABORT_HIT reports the outcome.
     - completion (aborts of running, fetched and completed jobs, and one
       racing a completion), sequencer (abort after the status is decided)
   * - DR-11
     - A reset in mid-traffic with the memory not reset reuses an ID that
       still has a response in flight.
     - medium
     - The AXI peers must be reset with the engine (interface specification,
       Reset).
     - csr (access in the first cycle after reset), read_port (reset in
       mid-traffic), top_reset (reset in mid-traffic with the memory reset)
   * - DR-12
     - INT8 at chunk length 256 with a 32-bit scale buffer stalls about 150
       cycles a chunk.
     - medium
     - The scale buffer is 512 bits wide, written a beat a cycle, and holds
       four vectors a port.
     - dequant (INT8 d 128 at chunk length 256 at one beat a cycle, no
       stall), top_read_rate (INT8 d 128 at chunk length 256)
   * - DR-13
     - FP8 or INT8 at d 32 or 64 with one row a burst covers only 160 or 320
       ns of latency with 64 IDs.
     - low
     - Consecutive rows share bursts of up to 4 beats where the row stride
       equals the footprint.
     - gather (shared bursts), top_read_rate (E4M3, E5M2 and INT8 at d 32
       with both ports at 64 bursts outstanding)
   * - DR-14
     - A rescale inside the two-cycle accumulate loop adds about 0.8 ns to a
       loop with 0.4 ns to spare.
     - medium
     - The rescaled addend is computed from the hold register in the cycle
       before the first multiply-accumulate.
     - synth-gxa_value_lane (meets 2.5 ns at the slow corner);
       synth-gxa_value_acc at full size (+156 ps at 90% of the period), where
       no accumulate loop path is among the latest ones
   * - SR-1
     - The score array starts a tile on its key half alone. A value row that
       returns SLVERR after group 0 was scored is counted in l by group 0 but
       gated off in the lanes, so group 0's output is wrong and reported good.
     - high
     - A tile is scored only once both halves, with their side bands, have
       landed.
     - score_array (value half landing late), score_tile (value half of the
       previous fill still current)
   * - SR-2
     - A job aborted or rejected before dispatch wrote its record without a
       room check and overwrote an unread record.
     - high
     - Every record waits in the completion queue until the ring has room,
       whatever its status.
     - completion (full ring with rejected and aborted jobs), the formal
       proof of completion ordering and ring room
   * - SR-3
     - A NaN query element, or scores that overflow, leave l at zero and the
       normalizer writes zeros with status OK.
     - high
     - Per-query flags for a non-finite query element and a non-finite score
       of an unmasked token reach the normalizer, which writes NaN for that
       query and reports NONFINITE_INPUT or NONFINITE_RESULT.
     - score_flags (query and score flags), normalizer (NaN rows)
   * - SR-4
     - With the NaN policy on, a row with a key bus error and an Inf in its
       value row gets p = 0, and the lanes compute 0 x Inf = NaN.
     - high
     - The combined key and value mask travels with p, and the lanes gate on
       it.
     - value_lane and value_acc (masked tokens carrying NaN or Inf),
       score_flags (a non-finite row masked by its other half)

Review of the grouped-query attention plan
------------------------------------------

The plan for grouped-query attention was reviewed in the same way before its
design work, by a reviewer who had only the requirements and the plan and
worked grouped jobs through it. The plan has the fixes below, and the
interface specification (Grouped jobs) states the pass shape that they lead
to.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - GQ-1
     - H 16, G 8, Nq 9 with at most floor(64 / Nq) query heads a pass gives
       passes of 7 and 1 heads (63 and 9 rows). Query prefetch by group never
       loads groups 2 to 7 of the pass after the short one, so the score
       array stalls with no read outstanding and no timeout. Row bases taken
       as pass x R overwrite another head's output with status OK.
     - high
     - Hp is the largest divisor of G whose Hp x Nq rows fit the rows of
       state, so every pass of a job has the same R rows and the per-head
       rules of release 1.0 hold with R in place of Nq.
     - top_gqa_shapes (G 8 with Nq 9, G 4 with Nq 20, G 5 with Nq 20,
       against the reference model and the copy rule), top_gqa_copy
   * - GQ-2
     - A reduced build with 16 rows of state runs H 4, G 4, Nq 8 as one pass
       of 32 rows, past its query, softmax and accumulator state, with status
       OK.
     - medium
     - Hp is computed from the package parameter for rows of state, and the
       descriptor check of a reduced build uses the same parameter.
     - top_gqa_reduced (reduced build, H 2, G 2, Nq 4 runs with Hp 1),
       desc_check (pass shape against the rows of state, full build only)
   * - GQ-3
     - H 16, G 16, Nq 8 has Hp 8, so the key/value head is read twice, not
       once as the plan claimed.
     - low
     - The plan states G / Hp reads of each key/value head.
     - top_gqa_reads (key and value beat counts of the memory model equal
       G / Hp reads of each key/value head)
