Interface specification
=======================

Goethite-XATTN is a retrieval cross-attention engine. Software places
descriptors in a job ring in memory and rings a doorbell. For each job the
engine fetches the descriptor, reads the neighbor list, gathers the key and
value rows of the named chunks over two AXI4 read ports, computes attention of
every query against them (or pools the value rows), writes the output block
over the AXI4 write port, and writes one completion record to a completion ring.
This note is the reference for everything seen at the ports and registers, and
the reference model and the top-level tests are written from it.

Ports
-----

Every port is synchronous to ``clk``. The AXI ports follow AMBA AXI4 and
AXI4-Lite with the signals listed. Read masters have no write channels and the
write master has no read channels.

.. list-table::
   :header-rows: 1

   * - group
     - signals
     - notes
   * - clock, reset
     - ``clk``, ``rst_n``
     - synchronous reset, active low
   * - control, AXI4-Lite slave
     - ``s_axil_aw{valid,ready,addr[11:0],prot[2:0]}``,
       ``s_axil_w{valid,ready,data[31:0],strb[3:0]}``,
       ``s_axil_b{valid,ready,resp[1:0]}``,
       ``s_axil_ar{valid,ready,addr[11:0],prot[2:0]}``,
       ``s_axil_r{valid,ready,data[31:0],resp[1:0]}``
     - prot is ignored
   * - read port 0 and 1, AXI4 AR and R
     - ``mN_axi_ar{valid,ready,id[5:0],addr[63:0],len[7:0],size[2:0],burst[1:0],cache[3:0],prot[2:0]}``,
       ``mN_axi_r{valid,ready,id[5:0],data[511:0],resp[1:0],last,user[0:0]}``
     - N is 0 or 1, ``ruser[0]`` is poison
   * - write port, AXI4 AW, W and B
     - ``m_axi_aw{valid,ready,id[5:0],addr[63:0],len[7:0],size[2:0],burst[1:0],cache[3:0],prot[2:0]}``,
       ``m_axi_w{valid,ready,data[511:0],strb[63:0],last}``,
       ``m_axi_b{valid,ready,id[5:0],resp[1:0]}``
     -
   * - interrupt
     - ``irq``
     - level, active high

Bus rules:

- Every read burst is INCR with size 6 (64 bytes a beat), 1 to 4 beats, and
  never crosses a 4 KiB boundary. ``arcache`` is 4'b0011 and ``arprot`` is 0.
- Each read port has at most 64 bursts outstanding and uses IDs 0 to 63.
  Responses may return in any order across IDs and may interleave. Beats of one
  ID return in order.
- Every write is INCR with size 6, full strobes, 1 to 16 beats, never crossing a
  4 KiB boundary, with ``awid`` 0. ``awcache`` is 4'b0011 and ``awprot`` is 0.
- ``RRESP`` SLVERR and DECERR and ``RUSER[0]`` (poison) mark a beat as bad. The
  beat's data is not used. EXOKAY is treated as OKAY, on reads and on write
  responses. Where a beat has both an error response and poison, the detail
  code of a descriptor or query read error names the response.
- A response whose ID has no burst outstanding is accepted and discarded and
  counted in CNT_STRAY_BEATS.

Reset
-----

``rst_n`` resets the whole engine. While it is low no port accepts or offers a
transfer: every ready and valid output is low. After reset every register holds
its reset value, the rings are disabled and no job is known. Reset drops
every burst in flight, so the AXI peers must be reset with the engine. A reset
of the engine alone leaves responses on the bus for IDs that the engine will
reuse, and their outcome is undefined. A register access may start in the first
cycle after ``rst_n`` rises.

Registers
---------

The register file is a 4 KiB window of 32-bit registers. Reads of unmapped
addresses and writes to unmapped or read-only addresses return SLVERR, and a
refused write changes nothing. Byte strobes are honoured on writable
registers. The engine handles one read and one write at a time, and AW and W
may arrive in either order.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - contents
   * - 0x000
     - ID
     - RO
     - 0x47584131
     - block identifier
   * - 0x004
     - VERSION
     - RO
     - 0x00010001
     - major [31:16], minor [15:0]
   * - 0x008
     - CTRL
     - RW
     - 0
     - [0] ENABLE
   * - 0x00c
     - STATUS
     - RO
     - 0
     - [0] BUSY, [1] ABORT_HIT, [2] CPL_FULL
   * - 0x010
     - JOB_BASE_LO
     - RW
     - 0
     - job ring base [31:0], bits [6:0] ignored (128-byte aligned)
   * - 0x014
     - JOB_BASE_HI
     - RW
     - 0
     - job ring base [63:32]
   * - 0x018
     - JOB_SIZE
     - RW
     - 1
     - [4:0] log2 of the entry count, 1 to 16
   * - 0x01c
     - JOB_HEAD
     - RO
     - 0
     - index of the next descriptor to fetch
   * - 0x020
     - JOB_TAIL
     - RW
     - 0
     - doorbell, index one past the last posted descriptor
   * - 0x030
     - CPL_BASE_LO
     - RW
     - 0
     - completion ring base [31:0], bits [5:0] ignored (64-byte aligned)
   * - 0x034
     - CPL_BASE_HI
     - RW
     - 0
     - completion ring base [63:32]
   * - 0x038
     - CPL_SIZE
     - RW
     - 1
     - [4:0] log2 of the entry count, 1 to 16
   * - 0x03c
     - CPL_HEAD
     - RW
     - 0
     - doorbell, index of the oldest record software has not consumed
   * - 0x040
     - CPL_TAIL
     - RO
     - 0
     - index of the next record the engine writes
   * - 0x050
     - TIMEOUT
     - RW
     - 0x00100000
     - read timeout in cycles, 0 disables the timer
   * - 0x054
     - ABORT
     - WO
     - 
     - sequence number of the job to abort
   * - 0x058
     - CUR_SEQ
     - RO
     - 0
     - sequence number of the job last started
   * - 0x05c
     - NEXT_SEQ
     - RO
     - 0
     - sequence number the next fetched descriptor gets
   * - 0x060
     - IRQ_STATUS
     - W1C
     - 0
     - [0] COMPLETION, [1] ERROR
   * - 0x064
     - IRQ_ENABLE
     - RW
     - 0
     - same bits as IRQ_STATUS
   * - 0x070
     - CNT_JOBS
     - RO
     - 0
     - records written since reset
   * - 0x074
     - CNT_ERRORS
     - RO
     - 0
     - records written with a status other than OK
   * - 0x078
     - CNT_STRAY_BEATS
     - RO
     - 0
     - read beats discarded for an ID with no burst outstanding, both ports
   * - 0x07c
     - CNT_DROPPED_WRITES
     - RO
     - 0
     - output beats dropped because they fell outside the output buffer

ABORT reads as 0 with OKAY. Counters wrap at 2^32. JOB_SIZE and CPL_SIZE values outside 1 to 16 are
clamped into that range when written. Writes of JOB_BASE, JOB_SIZE, CPL_BASE
and CPL_SIZE while ENABLE is set return SLVERR and change nothing. STATUS.BUSY
is set while any descriptor is being fetched, waits, runs, or has a record that
is not yet written. STATUS.CPL_FULL is set while a decided record waits for
room in the completion ring.

Rings and doorbells
-------------------

Both rings live in memory. A ring of 2^n entries has indices 0 to 2^n - 1 that
wrap. Descriptor i of the job ring is at JOB_BASE + 128 i and record i of the
completion ring is at CPL_BASE + 64 i.

- Software posts descriptors and then writes JOB_TAIL. The engine fetches
  descriptors in ring order while JOB_HEAD differs from JOB_TAIL, and advances
  JOB_HEAD as each fetch is issued.
- The engine writes record i at CPL_TAIL and then advances CPL_TAIL. Software
  reads records and writes CPL_HEAD to return their entries. The completion
  ring has room while (CPL_TAIL + 1) mod size differs from CPL_HEAD, so one
  entry always stays empty.
- Doorbell values are taken modulo the ring size.
- Setting ENABLE (a write that takes it from 0 to 1) resets JOB_HEAD,
  CPL_TAIL, NEXT_SEQ and CUR_SEQ to 0 and the record phase to 1. Setting it
  again while jobs are queued or running is not allowed, and its outcome is
  undefined. JOB_TAIL and CPL_HEAD keep the values software wrote, so
  software writes them after setting ENABLE.
- Clearing ENABLE stops new descriptor fetches. Jobs already fetched still run
  and complete.

Ordering:

- Every fetched descriptor gets the next 32-bit sequence number, counted from
  0 at the enabling of the rings, and a place in an in-order completion queue
  of 4 places. The fetch runs at most two descriptors ahead of the running job.
- Records are written strictly in ring order, one per fetched descriptor,
  whatever its status. A record is written only when the completion ring has
  room. A record that is decided while the ring is full waits in the queue,
  behind every older record, so an unread record is never overwritten.
- A job starts only when the completion ring has room for the records of every
  older job in the queue and its own.
- A job's record is written only after every output write of the job has its
  B response.

Requests that meet:

- A JOB_TAIL write during a descriptor fetch takes effect for the next fetch
  decision. The fetch in flight is not affected.
- A CPL_HEAD write in the cycle a record write is decided counts for the next
  decision. Software sees new room at most a few cycles late, never early.
- Two ABORT writes act in the order the register file accepts them. Each sets
  ABORT_HIT for itself.
- An ABORT that names the descriptor whose fetch is issued in the same cycle
  hits.
- An ABORT that names a job whose status is decided in the same cycle misses.
  The job keeps the status it was decided with, and ABORT_HIT reads 0.

Abort
-----

Software aborts a job by writing its sequence number to ABORT. A job is live
from the cycle its descriptor fetch is issued until its status is decided.

- The running job is stopped. The engine issues no further reads for it,
  drains every outstanding read, and completes it as ABORTED. Output writes
  already issued complete.
- A fetched job that has not started completes as ABORTED without issuing any
  read beyond its descriptor. A descriptor that fails its checks still
  completes as DESC_INVALID, and a descriptor read error as DESC_READ_ERROR.
- Any other sequence number is ignored.

STATUS.ABORT_HIT is 1 when the last ABORT write named a live job, and 0
otherwise.

Timeout
-------

Each read port times its oldest outstanding burst, counting cycles from its
issue. With no burst outstanding, it times a burst that waits to be issued
(no free ID, or ARREADY held low) from the cycle it started waiting. When the count reaches
TIMEOUT, the burst's job ends. A timed-out descriptor read ends its own job as
DESC_READ_ERROR with detail 4. Any other timeout ends the running job as
TIMEOUT with the port number as detail. The engine then drains every
outstanding read of the job: bursts that still answer are consumed and
discarded, and an ID whose burst timed out is held out of use until its late
response arrives. Bursts of other jobs, such as prefetched descriptors, are
unaffected. With every ID of a port held, new bursts wait, and the timer keeps
running on the waiting burst, so the engine still ends jobs.

Descriptor
----------

A descriptor is 128 bytes, little endian. Reserved bits must be zero.

.. list-table::
   :header-rows: 1

   * - byte offset
     - bits
     - field
   * - 0x00
     - 64
     - query base
   * - 0x08
     - 64
     - neighbor list base
   * - 0x10
     - 64
     - table base
   * - 0x18
     - 64
     - output base
   * - 0x20
     - 64
     - output size in bytes
   * - 0x28
     - 32
     - chunk stride in bytes
   * - 0x2c
     - 32
     - head stride in bytes
   * - 0x30
     - 32
     - row stride in bytes
   * - 0x34
     - 32
     - value offset in bytes
   * - 0x38
     - 32
     - key scale offset in bytes (INT8)
   * - 0x3c
     - 32
     - value scale offset in bytes (INT8)
   * - 0x40
     - 32
     - score scale, FP32
   * - 0x44
     - 32
     - table bound in chunks
   * - 0x48
     - 32
     - tag, copied to the record
   * - 0x4c
     - 32
     - shape: query count [7:0], head count [15:8], head dimension [23:16],
       neighbor count [31:24]
   * - 0x50
     - 32
     - format: chunk length [8:0], group size minus one [15:12],
       key/value format [18:16], output format [20], mode [25:24], bias
       enable [28], NaN policy [29]; other bits reserved
   * - 0x54 to 0x7f
     -
     - reserved

Field values:

.. list-table::
   :header-rows: 1

   * - field
     - values
   * - group size minus one
     - G - 1, where G (1 to 16) is the number of query heads that share one
       key/value head. These bits were reserved in release 1.0, so 0 is
       multi-head attention with a key/value head for every query head.
   * - key/value format
     - 0 BF16, 1 FP8 E4M3, 2 FP8 E5M2, 3 INT8 with per-row FP32 scales
   * - output format
     - 0 BF16, 1 FP32
   * - mode
     - 0 cross-attention, 1 pooled sum, 2 pooled mean, 3 pooled max
   * - bias enable
     - 1 adds each neighbor's FP32 bias to its scores
   * - NaN policy
     - 0 masks a key or value row with a non-finite element, 1 passes it on
       and flags the job

The row footprint is the size of one key or value row (head dimension x 2
bytes for BF16, head dimension bytes for FP8 and INT8) rounded up to 64, 128 or
256 bytes.

Descriptor checks
-----------------

The engine checks every descriptor before it issues any read for the job. The
first failing check, in the order below, gives DESC_INVALID with its detail
code.

.. list-table::
   :header-rows: 1

   * - detail
     - check fails when
   * - 1
     - a reserved bit is set (bytes 0x54 to 0x7f, or an unused bit of the
       format word)
   * - 2
     - query count is outside 1 to 64
   * - 3
     - head count is outside 1 to 16
   * - 4
     - head dimension is not 32, 64, 96 or 128
   * - 5
     - neighbor count is outside 1 to 32
   * - 6
     - chunk length is outside 1 to 256
   * - 7
     - key/value format is above 3
   * - 8
     - cross-attention only: score scale is zero or not finite
   * - 9
     - cross-attention only: query base is not a multiple of 64
   * - 10
     - neighbor list base is not a multiple of 64
   * - 11
     - table base, chunk stride, head stride, row stride or value offset is not
       a multiple of the row footprint, or row stride is zero
   * - 12
     - INT8 only: key or value scale offset is not a multiple of 64
   * - 13
     - output base is not a multiple of 64
   * - 14
     - output size is below head count x rows x head dimension x element size,
       with rows the query count in cross-attention and 1 in pooled modes and
       element size 2 for BF16 and 4 for FP32
   * - 15
     - head count is not a multiple of the group size
   * - 16
     - pooled mode (sum, mean or max) with a group size above 1

A reduced build checks the same fields against its own limits. Address
arithmetic wraps at 2^64 and is not checked.

Memory layouts
--------------

The head count H counts query heads. A job with group size G has H / G
key/value heads, and query head h reads the key and value rows and the INT8
scales of key/value head floor(h / G). With G = 1 every query head has a
key/value head of its own.

- Neighbor list: the neighbor count entries of 8 bytes from the neighbor list
  base, each a 32-bit chunk index [31:0] and an FP32 bias [63:32]. The bias is
  ignored when bias enable is clear.
- Queries: BF16, [query head][query][dimension] from the query base, each
  query head dimension x 2 bytes. Pooled modes read no queries.
- Key row r of key/value head j of chunk n: table base + n x chunk stride + j x
  head stride + r x row stride. A value row adds the value offset. A row holds
  head dimension elements of the key/value format, from the row's first byte.
- INT8 scales: for chunk n and key/value head j, the chunk length FP32 key
  scales start at table base + n x chunk stride + j x head stride + key scale
  offset, and the value scales at the same base + value scale offset. Scale r
  belongs to row r.
- Output: [query head][query][dimension] in cross-attention and
  [head][dimension] in pooled modes, BF16 or FP32, rows contiguous from the
  output base. Every row is a multiple of 64 bytes.

FP8 E4M3 has no infinity and its NaN is S.1111.111. FP8 E5M2 follows the IEEE
rules for infinity and NaN. INT8 values are two's complement.

Computation
-----------

For each query head and each query q, over the query head's token rows j:

- s_j = (q · k_j) x score scale x kscale_j + bias_j, from BF16 products summed
  in FP32, where kscale_j is the row's INT8 key scale (1 otherwise) and bias_j
  the row's neighbor bias (0 when bias enable is clear).
- The output is the softmax-weighted sum of the value rows, with each value row
  multiplied by its INT8 value scale (1 otherwise).
- Pooled sum, mean and max combine the value rows of each head element by
  element, ignoring queries and keys. Mean divides by the number of unmasked
  rows.

Subnormal values are flushed to zero of the same sign wherever they enter the
arithmetic. Inside it, products of weights and value elements and their sums
are kept below the smallest FP32 normal, so the accuracy bound below holds at
every normal max |V|. An output element below the smallest normal of the
output format is written as a subnormal of that format, rounded to nearest
even. The checks for a zero scale (score scale and INT8 scales) look for
±0 only. An output element that overflows is written as computed (±Inf).

The token rows of a query head are the chunk rows of its key/value head for
every neighbor in list order, excluding the rows masked for that query head.
The result does not depend on how rows fall into the engine's internal tiles,
within the accuracy bound.

Accuracy, on FP32 output with scores spanning ±60: every output element is
within 2^-9 x max |V| of an exact two-pass softmax (max |V| over the query
head's unmasked value elements), and at least 99% of elements are within 1 BF16
ulp. BF16 output adds its own rounding to nearest even, so BF16 results are
held to the bound plus half an ulp of the exact result.

Masking
-------

A masked neighbor or row takes no part in the result. Its reads, where issued,
are still consumed.

.. list-table::
   :header-rows: 1

   * - cause
     - effect
   * - chunk index at or beyond the table bound
     - neighbor masked for every head, none of its rows read
   * - bias enable set and bias not finite
     - neighbor masked for every head, none of its rows read
   * - error or poison on a neighbor list beat
     - the eight entries of that beat masked for every head
   * - INT8 key or value scale of a row zero or not finite, or an error or
       poison on a scale beat
     - neighbor masked for that head, its rows consumed and ignored
   * - error or poison on any beat of a key row or a value row
     - that row masked for that head
   * - non-finite key or value element, NaN policy 0
     - that row masked for that head
   * - non-finite key or value element, NaN policy 1
     - row used as it is, job flagged NONFINITE_INPUT
   * - error or poison on a query beat
     - job ends early, QUERY_READ_ERROR
   * - non-finite query element
     - every output element of that query is NaN, also in a head with no
       unmasked row, job flagged NONFINITE_INPUT
   * - non-finite score of an unmasked row from finite operands
     - every output element of that query is NaN, job flagged NONFINITE_RESULT
   * - every row of a query head masked
     - that query head's output is zeros, job flagged NO_CONTEXT, query head
       set in the no-context mask
   * - every neighbor entry masked as a whole (index, bias or list beat)
     - no query, scale or row is read, every head's output is zeros, job
       flagged NO_CONTEXT

A head in this table is a query head. A row is masked as a whole when its key
row or its value row is masked. Only the head dimension elements of a row are
checked for non-finite values. In a grouped job a scale or row outcome applies
to the query heads of the pass that read it (see Grouped jobs).

Grouped jobs
------------

A job with a group size G above 1 that passes its descriptor checks reports
exactly what its copy job reports, given the same read responses. The copy
job is the same job with G = 1, in which every query head has its own copy of
its key/value head's rows and INT8 scales. The outputs are equal bit for bit,
and so are the status, the detail, both masked counts and the no-context
mask.

The engine runs the job as passes, and these show at the ports. A pass holds
Hp whole query heads of one key/value head. Hp is the largest divisor of G for
which Hp x Nq, with Nq the query count, is at most the build's rows of state.
The full build has 64 rows of state, and a reduced build has as many as its
largest query count. Pass p holds query heads p x Hp to p x Hp + Hp - 1, so a
job runs H / Hp passes and each key/value head is served by G / Hp passes in
turn. G = 1 gives one pass a head.

- The neighbor list is read once a job.
- The queries of every query head are read once.
- Every pass reads its key/value head's INT8 scale vectors and key and value
  rows for each neighbor not masked as a whole, so each key/value head is read
  G / Hp times.

The copy job's responses for the scales and rows of query head h are the ones
that the pass holding h received. A bad scale beat, row beat or row element
therefore masks a neighbor or row for the query heads of that pass only, and
a pass with no unmasked row sets the no-context bit of each of its query
heads.

.. list-table::
   :header-rows: 1

   * - build
     - H
     - G
     - Nq
     - Hp
     - rows a pass
     - passes
     - reads of each key/value head
   * - full
     - 16
     - 8
     - 8
     - 8
     - 64
     - 2
     - 1
   * - full
     - 16
     - 16
     - 8
     - 8
     - 64
     - 2
     - 2
   * - full
     - 12
     - 3
     - 5
     - 3
     - 15
     - 4
     - 1
   * - full
     - 16
     - 8
     - 9
     - 4
     - 36
     - 4
     - 2
   * - full
     - 16
     - 4
     - 20
     - 2
     - 40
     - 8
     - 2
   * - full
     - 15
     - 5
     - 20
     - 1
     - 20
     - 15
     - 5
   * - full
     - 16
     - 16
     - 1
     - 16
     - 16
     - 1
     - 1
   * - full
     - 16
     - 16
     - 64
     - 1
     - 64
     - 16
     - 16
   * - reduced
     - 2
     - 2
     - 4
     - 1
     - 4
     - 2
     - 2

Completion record
-----------------

A record is 64 bytes, written as one beat.

.. list-table::
   :header-rows: 1

   * - bytes
     - contents
   * - 0x00
     - status [7:0], detail [15:8], phase [16], zero [31:17]
   * - 0x04
     - job sequence number
   * - 0x08
     - tag from the descriptor (0 for DESC_READ_ERROR)
   * - 0x0c
     - job ring index [15:0], no-context mask [31:16] with bit 16 + h for
       query head h
   * - 0x10
     - masked neighbor count [15:0], zero [31:16]
   * - 0x14
     - masked row count
   * - 0x18 to 0x3f
     - zero

The phase bit is 1 for records written in the first pass over the completion
ring after ENABLE is set and flips at every wrap, so software detects a new
record without reading CPL_TAIL.

Status codes
------------

When several apply, the highest in this table is reported.

.. list-table::
   :header-rows: 1

   * - code
     - status
     - meaning
     - detail
   * - 9
     - DESC_READ_ERROR
     - a descriptor beat had an error or poison, or its read timed out; no
       further reads
     - 1 SLVERR, 2 DECERR, 3 poison, 4 timeout
   * - 8
     - DESC_INVALID
     - a descriptor check failed; no read beyond the descriptor
     - the check's detail code
   * - 7
     - ABORTED
     - the job was named by ABORT while live
     - 0
   * - 6
     - TIMEOUT
     - a read of the job was unanswered for TIMEOUT cycles
     - read port, 0 or 1
   * - 5
     - QUERY_READ_ERROR
     - a query beat had an error or poison
     - 1 SLVERR, 2 DECERR, 3 poison
   * - 4
     - WRITE_ERROR
     - an output write had an error response; the job ran to its end
     - the first error BRESP
   * - 3
     - NONFINITE_INPUT
     - a non-finite key, value or query element was used
     - 0
   * - 2
     - NONFINITE_RESULT
     - an output element is not finite for another reason
     - 0
   * - 1
     - NO_CONTEXT
     - some head had no unmasked row; its output is zeros
     - 0
   * - 0
     - OK
     - 
     - 0

ABORTED, TIMEOUT and QUERY_READ_ERROR each end a running job. The first to
happen decides, so a timeout in the drain of a job already ended by a query
read error leaves it QUERY_READ_ERROR. ABORTED wins a tie in one cycle, and a
tie of TIMEOUT and QUERY_READ_ERROR may end with either. A job that ends early
writes no further output, and the output buffer contents of an ended job are
undefined.

Counts
------

Counts are reported for OK, NO_CONTEXT, NONFINITE_RESULT, NONFINITE_INPUT and
WRITE_ERROR. They are zero for DESC_INVALID and DESC_READ_ERROR and undefined
for ABORTED, TIMEOUT and QUERY_READ_ERROR.

- The masked neighbor count is the number of (neighbor entry, query head)
  pairs masked as a whole. An entry masked by its index, its bias or its
  neighbor list beat counts once for every query head. A neighbor masked by
  the INT8 scales that a pass read counts once for each query head of that
  pass, even when both its key and its value scales are bad.
- The masked row count is the number of (token row, query head) pairs of
  neighbors not masked as a whole for that query head, whose key row or value
  row was masked by an error, poison or a non-finite element. A row masked in
  a pass counts once for each query head of that pass, even when both its key
  row and its value row failed.

Interrupt
---------

``irq`` is high while any bit of IRQ_STATUS & IRQ_ENABLE is set. IRQ_STATUS
COMPLETION is set when a record's write has its B response, and ERROR as well
when that record's status is not OK. Writing 1 to a bit clears it. A set and a
clear in the same cycle leave the bit set.
