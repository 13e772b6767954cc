Microarchitecture
=================

The engine runs one job at a time through a fixed pipeline on one clock. A
job's descriptor is fetched from the job ring and checked, its neighbor list is
fetched and checked, and then the sequencer walks the passes. A pass is one
or more query heads that share a key/value head (see Passes), and without
grouping it is one head. For each pass the query rows are loaded, the key and
value rows of every unmasked neighbor stream in as 64-token tiles, and every
tile passes through the score array, the online softmax and the value
accumulator once per query group of 8 rows. At the end of the pass the
accumulator rows are normalized and written out. The job ends in one
completion record.

This note fixes the boundaries between units. What is seen at the ports and
registers is in the interface specification.

Units and files
---------------

.. list-table::
   :header-rows: 1

   * - unit
     - modules
     - file list
   * - shared definitions
     - gxa_pkg, interfaces, gxa_fifo, gxa_skid, gxa_ram_1rw, gxa_ram_1r1w
     - rtl/common.f
   * - register file, rings, completion, descriptors, write path
     - gxa_csr, gxa_ring_ctrl, gxa_completion, gxa_irq, gxa_desc_fetch,
       gxa_desc_check, gxa_write_master
     - rtl/ctrl.f
   * - read engine
     - gxa_read_port
     - rtl/read.f
   * - gather and query buffer
     - gxa_gather, gxa_query_buf
     - rtl/gather.f
   * - dequantize and tile buffer
     - gxa_dequant, gxa_scale_buf, gxa_tile_buf
     - rtl/dequant.f
   * - score array and softmax
     - gxa_sum_tree, gxa_score_array, gxa_exp2, gxa_softmax
     - rtl/score.f
   * - value accumulator and normalizer
     - gxa_fp32_add, gxa_fp32_mul, gxa_value_lane, gxa_value_acc, gxa_recip,
       gxa_normalizer
     - rtl/acc.f
   * - sequencer and top level
     - gxa_sequencer, gxa_beat_demux, gxa_top
     - rtl/seq.f, rtl/gxa.f

Assertion checkers sit in rtl/assert/ and are bound into the units in
simulation only (rtl/assert.f).

Job broadcast
-------------

The sequencer holds the running job. Every unit on the job path takes these
signals from it instead of a copy of its own.

.. list-table::
   :header-rows: 1

   * - signal
     - meaning
   * - ``job_start``
     - one-cycle pulse when a job starts
   * - ``job_desc`` (``desc_t``)
     - the running job's descriptor, steady from ``job_start`` until its result is posted
   * - ``job_slot``
     - the running job's slot, its sequence number modulo 4
   * - ``flush``
     - one-cycle pulse that drops every piece of work of the running job
       (abort, timeout, query read error)
   * - ``idle`` (output of each unit)
     - the unit holds no work of the running job

After ``flush`` every unit returns to ``idle`` within a bounded number of
cycles without further input, except that the read ports wait for their
outstanding bursts (see below). The sequencer posts the result of a flushed job
only when every unit is idle and neither read port has a burst of that slot
outstanding.

Passes
------

A job of H query heads with group size G and query count Nq runs as H / Hp
passes. A pass holds Hp whole query heads of one key/value head and has
R = Hp x Nq rows of query, softmax and accumulator state, at most
``StateRows`` (64 in the full build, 4 in the reduced builds). To every unit after the descriptor check
a pass is what a head was before grouped-query attention: one token stream, its
own tiles and tickets, one drain and R output rows. Where this note speaks of a
head on the compute path, it means a pass. Every pass of a job has the same R,
so query prefetch by group, row release by the last group and row bases work
as they did with R in place of the query count. A job with group size 1 runs
one pass a head with R = Nq.

Pass shape
~~~~~~~~~~

The descriptor check fills four fields of ``desc_t``, which are not read from
memory, and the units read them from ``job_desc``.

.. list-table::
   :header-rows: 1

   * - field
     - value
     - formed in
   * - ``pass_heads``
     - Hp, the largest divisor of G with Hp x Nq at most ``StateRows``
     - field-check stage (``pass_heads_of``)
   * - ``pass_rows``
     - R = Hp x Nq
     - output stage, product of the registered Hp and the query count
   * - ``pass_count``
     - H / Hp, passes of the job
     - output stage (``exact_quotient``)
   * - ``group_passes``
     - G / Hp, passes of one key/value head
     - output stage (``exact_quotient``)

No divide is used. ``GroupDivisors`` is a 16 x 16 bit constant of the package,
built at elaboration, with bit d - 1 of entry g - 1 set when d divides g.
``pass_heads_of`` takes the largest d of 2 to 16 whose bit is set in entry
G - 1 and for which d x Nq passes a compare against ``StateRows``, and 1
otherwise. ``exact_quotient`` compares the dividend against the sixteen
multiples of the divisor and returns the one that matches. Check 15 reads the
same table at entry H - 1 and bit G - 1, and check 16 fails a pooled mode with
a nonzero group field. A head count of 0 or above 16 wraps in the table index,
which does no harm because check 3 fails first. ``StateRows`` equals
``MaxQueries``, so a reduced build forms its pass shape from its own rows of
state.

The descriptor check's checker asserts, for every accepted job, that Hp
divides G, that Hp x ``pass_count`` is H and Hp x ``group_passes`` is G, that
R equals Hp x Nq and is at most ``StateRows``, and that no larger divisor of G
fits.

Walking the passes
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - unit
     - what changes for passes
   * - sequencer
     - The head loop runs over ``pass_count`` passes and the group loop over
       the groups of ``pass_rows`` rows. The ticket's head field carries the
       pass. The zero-token ticket of an empty pass and the drain-only ticket
       come once a pass.
   * - gather, rows
     - The neighbor walk runs once a pass. The row and scale bases advance by
       the head stride once every ``group_passes`` passes, so pass p reads
       key/value head floor(p / ``group_passes``), and each pass reads its
       key/value head's rows and INT8 scale vectors again. Tile numbers continue across passes.
       The head field of a scale vector's tag holds the pass.
   * - gather, queries
     - Each pass loads ``pass_rows`` query rows by group. They are one block,
       because queries are laid out by query head, and the next pass starts
       ``pass_rows`` rows further on.
   * - query buffer
     - Its query count input is ``pass_rows``.
   * - score array
     - Groups of the pass's R rows are scored as before. A group can hold rows
       of two query heads (Nq not a multiple of 8 and Hp above 1), which needs
       nothing more because every row is computed on its own.
   * - softmax
     - No change. It keeps a running max and sum a row and follows the
       tickets.
   * - value accumulator
     - Its group count comes from ``pass_rows``.
   * - normalizer
     - Its rows come from ``pass_rows``, and output row r of pass p goes to
       element offset (p x R + r) x d from the output base. The R rows of a
       pass are contiguous in the query head layout.
   * - write master
     - No change. It writes the beats at the addresses the normalizer gives.

The score array counts masked rows and neighbors in group 0 of each pass, once
a pass, and adds Hp for each, since a row or neighbor masked in a pass is
masked for each of its query heads. At the end of the pass's last tile it
writes the no-context bit of query heads p x Hp to p x Hp + Hp - 1. The
gather still counts neighbor entries masked as a whole once for every query
head (H times).

Reads
-----

Clients send bursts to a read port through ``gxa_rd_req_if``. A burst is INCR,
64 bytes a beat, at most 4 beats, and never crosses 4 KiB. Its tag
(``rd_tag_t``) holds the job slot, the client and 24 bits of client
information. Port 0 carries descriptors, neighbor lists, part of the queries,
key scale vectors and key rows. Port 1 carries the other queries, value scale
vectors and value rows. Each port returns its beats in issue order through
``gxa_rd_beat_if``, each with its tag, its index in the burst, RRESP and the
poison bit. ``gxa_beat_demux`` sends each beat to its client by the tag's
client field. A beat whose client is not ready stalls that port's stream, so a
request is only issued where its landing place is free or will be freed by
work that needs no later read.

Each port has these side signals.

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - ``drop_slot[4]``
     - in
     - bursts of these slots are discarded: their beats are taken from the bus
       and never delivered, and no new request of these slots is accepted
   * - ``slot_busy[4]``
     - out
     - the slot has a burst outstanding, issued or waiting in the port
   * - ``timeout_cycles``
     - in
     - the TIMEOUT register; zero turns the timer off
   * - ``timeout_valid``, ``timeout_tag``
     - out
     - the oldest burst was unanswered for ``timeout_cycles``; the tag names
       its job and client
   * - ``stray_beat``
     - out
     - a beat arrived whose ID is not outstanding and was discarded

A timed-out descriptor read ends its own job as DESC_READ_ERROR. Any other
timeout ends the running job as TIMEOUT.

We modelled the port's protocol in Murphi (``make model``) before its RTL was
written, with three IDs, three slots, two jobs (a running job and a prefetched
descriptor), bursts of one or two beats and one stray response. It checks that
every issued read is consumed exactly once, that slots retire in issue order,
that an ID is never reissued while the memory still owes beats on it, and that
the protocol cannot deadlock. It found no fault in the design. These rules
were settled while writing it:

- An ID is busy from issue to its last beat. A timed-out ID is held, its late
  beats are taken and discarded, and its last late beat frees it. Beats on an
  ID that is neither busy nor held are discarded and reported on
  ``stray_beat``.
- A burst is delivered whole. Delivery starts once all its beats have landed,
  and only the head burst is timed. A timed-out burst is retired without
  delivering any beat, and its owner learns of it from ``timeout_valid`` and
  ``timeout_tag``.
- The timer measures the head burst's age from when the port took its request.
  With the ring empty, a request that is offered and not taken (no free ID, or
  the AR channel stalled) is timed from the cycle it was first offered. That
  request is reported once and waits until it is taken or its slot is dropped.
- Ages saturate instead of wrapping, so a burst left open while the timer was
  off times out as soon as the timer is turned on.
- A beat that lands on the head burst in the cycle its timeout would fire
  wins, and the timeout is taken later if the burst is still open.
- A request of a dropped slot is taken and never issued. A burst of a dropped
  slot stays dropped for the rest of its life, so a later job that reuses the
  slot number never receives it. Its beats are taken and discarded, and it
  leaves the ring when complete or timed out, with no ``timeout_valid``.
- ``slot_busy`` stays high while any burst or queued beat of the slot is in the
  port, and the owner holds ``drop_slot`` until ``slot_busy`` falls.
- RREADY is high from the first cycle after reset, because every issued burst
  owns a 4-beat slot of the data RAM.

The model leaves out the data values and the reorder buffer's RAM timing.

Tag information
---------------

The package fixes the layout of the information field for the clients that two
units share. For key and value rows it holds the tile buffer, the first token
row of the burst, the neighbor slot, the scale entry and the chunk row of the
first row. A burst can carry several consecutive rows. For INT8 scale vectors
it holds the scale entry, the neighbor slot, the head and the beat of the
vector that the burst starts at. Descriptor, neighbor list and query bursts
use a layout private to their client.

Token stream and tiles
----------------------

The gather reads the neighbor list and masks a neighbor whose index is at or
beyond the table bound, whose bias is non-finite while bias is enabled, or
whose list beat came back with an error or poison. The token stream of a head
is the concatenation, in list order, of the chunk rows of every other neighbor.
Its length is the same for every head, and the gather reports it to the
sequencer once a job (``stream_valid``, ``stream_tokens``). Tiles are cut every
64 tokens, so a tile can span neighbors and only the head's last tile is
partial. A neighbor later masked by its INT8 scales keeps its token slots as
masked rows.

Queries are loaded only once the stream is known to hold tokens, even query
groups over port 0 and odd ones over port 1, group 0 first. An empty stream
loads no queries, because its zero-token tickets take no query group.

The gather announces each fill to both tile buffer halves through
``gxa_fill_if`` (buffer and token count) before issuing its reads, alternating
buffers tile by tile. A half takes one pending fill a buffer, so the gather
runs up to one tile ahead of the tile being consumed. In pooled gather no key
half fill is announced.

Tile buffer
-----------

Each half (keys and values) has two buffers of 64 rows. Each row has its data
(128 BF16 elements) and a side band: row masked, neighbor masked for this head,
non-finite passed on under the NaN policy, neighbor slot and FP32 scale (1.0
except INT8). The dequant instance of the half writes 32-element segments and
then the side band. A row can only be written once the previous fill released
it. ``landed[b]`` of a half is set once every row of buffer b's current fill,
padding included, has its side band. Padding rows read as masked.

Three readers use ``gxa_tile_rd_if``: the score array reads key rows with their
side band, the score array reads the value side band (its data is unused), and
the value accumulator reads value rows with their side band. Each half is
released row by row by the reader that reads it last: keys by the score array
and values by the value accumulator, both in the tile's last group.

The score array starts a tile only once both halves of it have landed, so a
value row's mask is final before any group scores the tile. The value
accumulator starts a tile once its value half has landed.

Each buffer of a half also carries a fill generation bit (``fill_gen[b]``),
which flips each time a fill becomes current. The score array can run two or
more phases ahead of the value accumulator, and in pooled modes it releases no
half of its own, so ``landed[b]`` alone may still describe the previous fill
of that buffer. The score array therefore expects a generation for each buffer
and half, flips its expectation after the last group of each tile on that
buffer, and starts a tile only when landed and generation agree.

Compute tickets
---------------

The sequencer issues one ticket (``ticket_t``) a group phase, in order head,
tile, group, and one drain-only ticket after each head's last phase. A head
with an empty token stream gets one ticket with zero tokens and the first and
last tile flags set. Tickets pass through the score array, the softmax and the
value accumulator, each forwarding the ticket with its stream.

Score and probability streams
-----------------------------

The score array sends one beat a token with the 8 scores and the token's
combined mask (key row, value row, neighbor or padding). A phase without
tokens sends one beat with ``token_valid`` clear. The softmax passes the
combined mask on with the probabilities, and the value lanes gate on it, so a
row masked on either side never reaches the accumulator.

Per query the score array keeps two sticky flags for the phase: a non-finite
element in the query (``qflag_input``) and a non-finite score of an unmasked
token from finite operands (``qflag_result``). The softmax ORs them over the
head and passes them on with the running sum. The normalizer writes NaN for
every element of a flagged query.

In pooled gather the score array reads no keys or queries. It sends the value
masks with zero scores, the softmax sends p = 1 for each unmasked token, and
the running sum is the count of unmasked rows for mean, and 1.0 (0 when no row
was unmasked) for sum and max.

Value path arithmetic
---------------------

The value lanes multiply p by v in two stages, the mantissa product and then
normalization and rounding. The value accumulator's value x scale multiply and
the score array's factor and dot x factor multiplies are built the same way.
Each lane's accumulate loop is a two-stage FP32 add with an even and an odd
partial sum, and the rescale of a tile's first multiply-accumulate is applied
to the hold register in the cycle before it.

Results below the smallest FP32 normal are kept in the value path. The lane's
product and loop add, the rescale (a right shift into the subnormal range,
rounded to nearest even), the fold adders and the normalizer's multiply all
produce subnormals, while the score array and the softmax flush them. Weights
and value elements are flushed where they enter, so the lane's multiplier
takes normal operands only.

Each lane resets its mode, phase controls, gate pipeline and drain registers,
so its outputs are known from reset on.

RAMs
----

Every array over 4,096 bits sits behind ``gxa_ram_1rw`` or ``gxa_ram_1r1w``,
which map to the ASAP7 macros when ``GXA_ASAP7_MACROS`` is defined.

.. list-table::
   :header-rows: 1

   * - buffer
     - organization
     - macros
   * - tile buffer
     - 2 halves x 2 buffers x 8 banks of 64 x 256 bits
     - 32 x fakeram7_64x256
   * - query buffer
     - 4 banks of 64 x 512 bits, bank = group mod 4
     - 8 x fakeram7_64x256
   * - accumulator
     - 256 x 1,024 bits, one port, alternating read and write
     - 4 x fakeram7_256x256
   * - softmax score banks
     - 3 banks of 64 x 256 bits (three keep the exp stream at one token a
       cycle)
     - 3 x fakeram7_64x256
   * - reorder buffer, each port
     - 256 x 512 bits, one read and one write port
     - 32 x fakeregfile_64x64
   * - INT8 scale buffer, each dequant
     - 64 x 512 bits
     - 2 x fakeram7_64x256
   * - write master beat buffer
     - 128 x 512 bits, one read and one write port
     - 16 x fakeregfile_64x64

Result of a job
---------------

The sequencer assembles the completion of the running job from these sources
and posts it to the completion queue.

.. list-table::
   :header-rows: 1

   * - source
     - signals
   * - gather
     - masked neighbor count from index, bias and list errors (each masked
       entry counts once per query head)
   * - score array
     - masked row count and neighbors masked by INT8 scales (each once for
       every query head of the pass), no-context mask per query head, and
       ``nonfinite_used``: a token that
       neither half masks has a non-finite key or value element (NaN policy 1)
   * - query buffer
     - a query beat with an error or poison (ends the job as
       QUERY_READ_ERROR)
   * - normalizer
     - a query with a non-finite element (``nonfinite_input``, flagged by the
       score array and carried to the drain with the query's running sum);
       a non-finite output element of an unflagged query, or a query flagged
       with a non-finite score (``nonfinite_result``)
   * - write master
     - all data writes of the job acknowledged; first error BRESP
   * - read ports
     - timeout, slot drained
   * - completion queue
     - abort of the running job (``abort_mask``)

Descriptor rejects (DESC_INVALID, DESC_READ_ERROR) are posted by the
descriptor check directly. A fetched job that is named by an abort before it
starts is completed as ABORTED by the sequencer without issuing reads.
