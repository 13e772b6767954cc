Implementation
==============

The engine is built for the ASAP7 PDK with one clock of 2.5 ns (400 MHz) and
every buffer over 4,096 bits in a RAM macro (fakeram7_64x256,
fakeram7_256x256 and fakeregfile_64x64). The full-size engine is far beyond
the 40,000 cells that our layout runs are sized for, so we synthesize and time
it at full size and lay it out unit by unit. A unit top under 40,000 cells is
laid out at full size. A larger one is laid out at the reduced size
(``GXA_REDUCED``), or at the smaller reduced size (``GXA_REDUCED_SMALL``,
which halves the tile to four tokens) where the reduced build is still too
large. Every layout uses the same configuration (``syn/config.mk``) and
constraints (``syn/gxa.sdc``). Which tool runs each step is listed in the
Tools note of the tools folder.

Flow
----

Each block goes through these steps. A step that cannot run, or ends without
an answer, fails.

.. list-table::
   :header-rows: 1

   * - step
     - passes when
   * - synthesis at the slow corner (RVT SS libraries, macros as black boxes
       through their Liberty, ``GXA_ASAP7_MACROS``)
     - the netlist is written and meets the clock by the layout estimate
   * - layout in the stock OpenROAD-flow-scripts (floorplan to GDS)
     - the flow ends with a merged GDS
   * - sign-off on the routed block (``syn/signoff.tcl``)
     - every signal net has wires, the router's DRC report is empty, and setup
       and hold slack are at least zero at the WC and BC corners, with
       extracted parasitics and propagated clocks
   * - equivalence of the routed netlist with the synthesized RTL
     - the proof ends with "equivalent"
   * - reset of the synthesized netlist from X (``dv/gate/tb_gate_reset``)
     - every control output (names ending in valid, ready, idle, busy or irq,
       or every output where there is none) is known at the end of 16 reset
       cycles and for 32 cycles after release, with every input held at zero

Synthesis reports a second timing figure, with ideal clocks and wire loads by
fan-out, and we list its endpoints below zero. It does not judge the block,
because it comes out far below the routed slack (``gxa_gather`` on the
release 1.1 tree: -298.7 ps there, +29.7 ps WC setup after routing, both from
``make pnr-gxa_gather``).

Synthesis copies the RTL it read next to its netlist, and the equivalence
check proves the routed netlist against that copy. The proof starts from two
cycles of reset and lets registers merge or move. A block without ``rst_n``
is compared once both designs have run four cycles, and a block without a
clock (``gxa_beat_demux``) is compared as logic alone. Where the RTL holds an
explicit X, the proof may take any value for it, and the results table says
so.

Constraints
-----------

Every port is registered on the far side. Times are in ps.

.. list-table::
   :header-rows: 1

   * - item
     - value
   * - clock ``clk``
     - period 2,500
   * - data inputs, maximum and minimum input delay
     - 500 and 40
   * - ``rst_n``, maximum and minimum input delay
     - 150 and 40
   * - outputs, maximum and minimum output delay
     - 500 and -20
   * - input drive and output load
     - BUFx2_ASAP7_75t_R and 1 fF

The reset comes from the reset synchronizer next to the block, so it gets less
input delay than data to leave its fan-out tree most of the period. The beat
router (``gxa_beat_demux``) has no clock port. Its paths from input to output
are timed against a virtual ``clk`` of the same period, which leaves them
1,500 ps between the port delays. There are no timing exceptions.

Port delays are counted from the ideal clock edge, while the clock tree
reaches the registers 100 to 370 ps later. Every path from an input port into
a register therefore needs delay cells to meet hold. We tried a virtual port
clock that takes the block's own tree latency. It has one latency for both
corners (in ``gxa_sequencer`` 73 ps early from the BC tree and 144 ps late
from the WC tree), so input hold at WC still failed and output hold at BC
failed too. After the clock tree 1,711 endpoints missed hold, against 890
with the ideal edge, and we kept the ideal edge.

Layout settings
---------------

The layout optimizes with the WC libraries, fixes hold at both corners with a
margin of 20 ps, and places macros with a halo of 2 um. Placement density is
0.6. These settings differ by block:

- Core utilization is 40%, or 25% for blocks with RAM macros, for the tile
  buffer (which has none at the smaller size) and for the sequencer. At 40%
  the router left 661 spacing faults in ``gxa_write_master``, nearly all at
  the macro pins. The sequencer's 1,770 pins do not fit around a 40% core.
- ``gxa_irq`` (nine cells) gets a fixed 16 um core, because a core sized by
  utilization has no room for the supply ring. ``gxa_beat_demux`` gets an
  80 um die, because the pin placer needs a perimeter of 264 um for its 2,745
  pins.
- ``gxa_read_port`` places its macros with a 10 um halo. With 2 um the macro
  placer left some pin edges of the 128-row register files used before 2 um
  from the back of the next macro.
- After the clock tree, a second hold repair (``syn/cts_hold.tcl``) may add as
  many buffers as the block needs. The flow's own repair stops at 20% more
  buffers, which left hold failing at the input ports of ``gxa_query_buf``
  (-171.7 ps at WC) and ``gxa_sequencer`` (-10.2 ps). It adds nothing where
  hold is met (``gxa_completion`` came out with the same slacks as before).
  It keeps the same setup margin as the flow's repairs.
- Every repair in ``gxa_value_acc`` keeps 80 ps of setup slack in hand, where
  the other blocks keep none. Its first-stage product registers are reached
  by long and short paths from the tile data input, and without the margin
  hold repair padded them until the routed block missed WC setup by 39.7 ps
  (``make pnr-reduced-gxa_value_acc``).

The 1R1W RAM wrapper uses fakeregfile_64x64, not fakeregfile_128x64. The
128-row abstract ends its M4 supply stripes 24 nm from its pins, under the
M4 end-of-line spacing, and the router left 2,347 violations at the macro
pins of ``gxa_read_port``. With the 10 um halo it still left 1,328, of which
1,109 were fixed-spacing faults against those stripes. The 64-row abstract
keeps 72 nm, and the read port routes clean with 32 of them.

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - runs
   * - ``make synth``
     - synthesis and timing of the full-size ``gxa_top``
   * - ``make synth-units``
     - synthesis and timing of every full-size unit top
   * - ``make pnr``
     - the whole flow on every block of the layout list below
   * - ``make pnr-UNIT``, ``make pnr-reduced-UNIT``, ``make pnr-small-UNIT``
     - the whole flow on one block, at full, reduced or smaller reduced size
   * - ``make synth-UNIT``, ``make synth-reduced-UNIT``
     - synthesis of one block
   * - ``make gate-reduced-UNIT``
     - the reset check alone, on the netlist of ``make synth-reduced-UNIT``
   * - ``make gate-top``
     - the gate-level top-level test of the reduced engine

Layout list
-----------

.. list-table::
   :header-rows: 1

   * - block
     - size
     - make target
   * - gxa_csr, gxa_irq, gxa_ring_ctrl, gxa_completion, gxa_desc_check,
       gxa_desc_fetch, gxa_write_master, gxa_read_port, gxa_gather,
       gxa_query_buf, gxa_dequant, gxa_sequencer, gxa_beat_demux,
       gxa_normalizer
     - full
     - ``make pnr-UNIT``
   * - gxa_value_lane (one lane of the value accumulator)
     - full
     - ``make pnr-gxa_value_lane``
   * - gxa_score_array, gxa_softmax, gxa_value_acc
     - reduced
     - ``make pnr-reduced-UNIT``
   * - gxa_tile_buf
     - smaller reduced
     - ``make pnr-small-gxa_tile_buf``

The sizes were chosen by synthesis of the release 1.0 tree, and the figures in
this paragraph come from it. The tile buffer had 51,506 cells at full size.
Its reduced build is larger still (69,160 cells), because tiles of eight
tokens fall under the 4,096 bits that go to a macro and are built from flops,
so it is laid out at the smaller reduced size. The score array had 65,656
cells at the reduced size and 65,529 at the smaller one, in synthesis of the
same RTL. Its size follows the query and dimension lanes, which the smaller
size keeps, so it is laid out at the reduced size above the 40,000 cells. The
softmax had 106,802 cells at full size and 29,460 at the reduced size. The
normalizer had 50,793 cells at full size and 49,969 at the reduced size
(``make synth-reduced-gxa_normalizer``), so it is laid out at full size. The
value accumulator had 316,182 cells at the reduced size and is laid out there,
because no package size shrinks it (see open items).

Results
-------

Rows marked (1.1) were measured on the release 1.1 tree, which adds
grouped-query attention, by the make target in the row. The other rows are
from the release 1.0 tree.

Synthesis at the slow corner, 2.5 ns, of each block at the size it is laid
out at. Cells include the RAM macros.

.. list-table::
   :header-rows: 1

   * - block
     - cells
     - registers
     - macros
     - slack, estimate (ps)
     - slack, ideal clocks (ps)
     - make target
   * - gxa_csr (1.1)
     - 1,656
     - 345
     - 0
     - +872
     - 774.6
     - ``make pnr-gxa_csr``
   * - gxa_irq
     - 9
     - 2
     - 0
     - +1382
     - 1450.9
     - ``make pnr-gxa_irq``
   * - gxa_ring_ctrl
     - 726
     - 65
     - 0
     - +2
     - 17.2
     - ``make pnr-gxa_ring_ctrl``
   * - gxa_completion
     - 3,892
     - 889
     - 0
     - +393
     - 277.1
     - ``make pnr-gxa_completion``
   * - gxa_desc_fetch
     - 9,768
     - 2,856
     - 0
     - +523
     - 766.7
     - ``make pnr-gxa_desc_fetch``
   * - gxa_desc_check (1.1)
     - 7,879
     - 2,223
     - 0
     - +209
     - 119.1
     - ``make pnr-gxa_desc_check``
   * - gxa_write_master (1.1)
     - 15,753
     - 4,169
     - 16
     - +5
     - -111.7
     - ``make pnr-gxa_write_master``
   * - gxa_read_port
     - 35,643
     - 9,396
     - 32
     - +3
     - -948.2
     - ``make pnr-gxa_read_port``
   * - gxa_gather (1.1)
     - 31,482
     - 6,739
     - 0
     - +2
     - -298.7
     - ``make pnr-gxa_gather``
   * - gxa_query_buf (1.1)
     - 11,700
     - 2,283
     - 8
     - +114
     - 827.4
     - ``make pnr-gxa_query_buf``
   * - gxa_dequant (1.1)
     - 11,405
     - 2,113
     - 2
     - +11
     - 389.8
     - ``make pnr-gxa_dequant``
   * - gxa_sequencer (1.1)
     - 3,505
     - 1,076
     - 0
     - +933
     - 1039.3
     - ``make pnr-gxa_sequencer``
   * - gxa_beat_demux
     - 2,201
     - 0
     - 0
     - +1192
     - 1289.3
     - ``make pnr-gxa_beat_demux``
   * - gxa_normalizer (1.1)
     - 50,499
     - 5,019
     - 0
     - +1
     - -354.2
     - ``make pnr-gxa_normalizer``
   * - gxa_value_lane
     - 3,412
     - 289
     - 0
     - +1
     - -151.5
     - ``make pnr-gxa_value_lane``
   * - gxa_tile_buf (smaller reduced)
     - 38,755
     - 11,049
     - 0
     - +502
     - 572.5
     - ``make pnr-small-gxa_tile_buf``
   * - gxa_softmax (reduced, 1.1)
     - 29,221
     - 5,156
     - 0
     - +7
     - -139.7
     - ``make pnr-reduced-gxa_softmax``
   * - gxa_score_array (reduced, 1.1)
     - 65,586
     - 12,262
     - 0
     - +17
     - -177.2
     - ``make pnr-reduced-gxa_score_array``
   * - gxa_value_acc (reduced, 1.1)
     - 317,850
     - 34,612
     - 0
     - +9
     - -394.9
     - ``make pnr-reduced-gxa_value_acc``

Full-size synthesis of the engine and of the two largest units, at the slow
corner. These builds aim at 90% of the period (``SYNTH_AIM`` in the Makefile),
so the slack they report at 2.5 ns is time held back. Runs of nearly the same
RTL moved by tens of ps (-71, -48 and -110 ps for the score array before its
multiplies were split), and a margin above that spread is what we ask of them.

.. list-table::
   :header-rows: 1

   * - block
     - cells
     - registers
     - macros
     - slack, estimate (ps)
     - slack, ideal clocks (ps)
     - make target
   * - gxa_top (full, 1.1)
     - 5,382,904
     - 545,801
     - 131
     - +102
     - -1387.1
     - ``make synth``
   * - gxa_score_array (full, 1.1)
     - 863,620
     - 153,108
     - 0
     - +14
     - -383.7
     - ``make synth-gxa_score_array``
   * - gxa_value_acc (full, 1.1)
     - 4,157,201
     - 317,939
     - 4
     - +156
     - -766.3
     - ``make synth-gxa_value_acc``

These three are built at medium effort, with the value lane and the sum tree
synthesized once and placed at every instance, because built flat the
full-size engine outgrew the memory of the machine (stopped at 12.1 GB after
16 minutes). ``make synth`` took 7 minutes and 10 GB. The macros of
``gxa_top`` are 47 fakeram7_64x256, 4 fakeram7_256x256 and 80
fakeregfile_64x64.

Every one-stage FP32 multiply that ended a worst path now has two stages: the
mantissa product, then normalization and rounding. These are the value lane's
p x v, the value accumulator's value x scale, and the score array's factor and
dot x factor. The engine's latest path by the estimate now runs out of a sum
tree's last register.

The score array meets the clock by 14 ps only (24 ps in release 1.0). Synthesis spends spare time on
area, so every long stage of the block ends a few ps inside its aim, and the
standalone build is timed with longer wires than the engine. We also split its
multiplies into three stages (two 24 x 12 partial products, then their sum,
then rounding). The worst path moved to the first stage of the bias adder,
and over aims of 90 to 96% the figure scattered from -52 to +104 ps, so we
kept two stages.

The ideal-clock figure does not judge a block, but its worst paths were read.
In the engine and in ``gxa_read_port`` alone they start at the head slot
pointer of the reorder buffer (``head``) and end at the side RAM's read data,
the ID flags (``id_busy``, ``id_held``) and the slot count (``used``). The
pointer decodes the head slot, selects its state out of 64 slots and decodes
its ID. Its first inverter also drives the read address of all 32 register
files of the data RAM (42 loads, 179 fF against a 46.1 fF limit, a slew of
2,515 ps), and that cell alone takes 1,180 ps. Synthesis leaves such nets
unbuffered for layout, and its estimate times the same ``id_busy`` endpoint
at +177.6 ps. With one BUFx16f on each of the 12 address nets of a copy of
the read port netlist, the path went from -1,107.5 ps to +307.5 ps, so this
is a product of ideal-clock timing and not a logic path, and the RTL was left
as it is. The routed read port meets WC setup with +411.2 ps. Once those
nets are buffered, the read port's worst path is the timeout compare (a
32-bit subtract and compare, built as a small ripple adder), at +3.4 ps by the
estimate of ``make synth-gxa_read_port``.

Layout and sign-off. Slack is from the routed block with extracted
parasitics. The equivalence column says where the RTL holds an explicit X and
the proof took it as a free value (``dont_care``).

.. list-table::
   :header-rows: 1

   * - block
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - unrouted nets
     - router DRC
     - equivalence
     - reset from X
     - make target
   * - gxa_csr (1.1)
     - 953.8
     - 30.4
     - 1486.1
     - 26.1
     - 0
     - 0
     - equivalent, dont_care
     - known
     - ``make pnr-gxa_csr``
   * - gxa_irq
     - 1396.3
     - 51.1
     - 1451.8
     - 42.6
     - 0
     - 0
     - equivalent
     - known
     - ``make pnr-gxa_irq``
   * - gxa_ring_ctrl
     - 204.0
     - 23.3
     - 865.4
     - 21.6
     - 0
     - 0
     - equivalent
     - known
     - ``make pnr-gxa_ring_ctrl``
   * - gxa_completion
     - 822.7
     - 23.4
     - 1403.9
     - 21.6
     - 0
     - 0
     - equivalent, dont_care
     - known
     - ``make pnr-gxa_completion``
   * - gxa_desc_fetch
     - 1292.3
     - 37.9
     - 1395.3
     - 25.4
     - 0
     - 0
     - equivalent
     - known
     - ``make pnr-gxa_desc_fetch``
   * - gxa_desc_check (1.1)
     - 592.9
     - 64.9
     - 1397.1
     - 32.6
     - 0
     - 0
     - equivalent
     - known
     - ``make pnr-gxa_desc_check``
   * - gxa_write_master (1.1)
     - 45.8
     - 76.2
     - 1004.1
     - 23.7
     - 0
     - 0
     - equivalent
     - known
     - ``make pnr-gxa_write_master``
   * - gxa_read_port
     - 411.2
     - 55.5
     - 1142.4
     - 14.2
     - 0
     - 0
     - equivalent, dont_care
     - known
     - ``make pnr-gxa_read_port``
   * - gxa_gather (1.1)
     - 29.7
     - 68.8
     - 846.5
     - 31.2
     - 0
     - 0
     - equivalent, dont_care
     - known
     - ``make pnr-gxa_gather``
   * - gxa_query_buf (1.1)
     - 700.3
     - 81.0
     - 1388.5
     - 37.4
     - 0
     - 0
     - equivalent
     - known
     - ``make pnr-gxa_query_buf``
   * - gxa_dequant (1.1)
     - 1268.6
     - 65.5
     - 1439.2
     - 27.0
     - 0
     - 0
     - equivalent
     - known
     - ``make pnr-gxa_dequant``
   * - gxa_sequencer (1.1)
     - 1140.7
     - 39.8
     - 1336.5
     - 25.5
     - 0
     - 0
     - equivalent, dont_care
     - known
     - ``make pnr-gxa_sequencer``
   * - gxa_beat_demux
     - 1215.0
     - 32.9
     - 1363.6
     - 26.2
     - 0
     - 0
     - equivalent
     - known
     - ``make pnr-gxa_beat_demux``
   * - gxa_normalizer (1.1)
     - 31.3
     - 71.6
     - 1050.2
     - 30.1
     - 0
     - 0
     - equivalent, dont_care
     - known
     - ``make pnr-gxa_normalizer``
   * - gxa_value_lane
     - 203.7
     - 29.3
     - 1134.1
     - 26.6
     - 0
     - 0
     - equivalent, dont_care
     - known
     - ``make pnr-gxa_value_lane``
   * - gxa_tile_buf (smaller reduced)
     - 977.9
     - 74.3
     - 1258.4
     - 35.2
     - 0
     - 0
     - equivalent
     - known
     - ``make pnr-small-gxa_tile_buf``
   * - gxa_softmax (reduced, 1.1)
     - 202.8
     - 64.6
     - 1241.8
     - 25.8
     - 0
     - 0
     - equivalent, dont_care
     - known
     - ``make pnr-reduced-gxa_softmax``
   * - gxa_score_array (reduced, 1.1)
     - 206.2
     - 62.3
     - 1062.9
     - 26.5
     - 0
     - 0
     - equivalent, dont_care
     - known
     - ``make pnr-reduced-gxa_score_array``
   * - gxa_value_acc (reduced, 1.1)
     - 63.2
     - 45.1
     - 880.3
     - 19.4
     - 0
     - 0
     - equivalent, dont_care
     - known
     - ``make pnr-reduced-gxa_value_acc``


Gate-level top-level test
-------------------------

``make gate-top`` synthesizes the reduced ``gxa_top`` at medium effort, since
the netlist is only simulated, and runs ``dv/gate/tb_gate_top`` on it with the
PDK's cell models and our RAM macro models (``dv/gate``), without timing. The
simulator starts every register and RAM of the netlist at X. The testbench
holds reset for 16 cycles and requires every valid and ready output of the
AXI4-Lite, read and write ports and ``irq`` to be low at its end and known
from then on. It then programs the rings and runs two jobs within the
reduced limits, checking the completion records, counters, interrupt and
output against the reference model in its reduced mode.

.. list-table::
   :header-rows: 1

   * - netlist
     - job
     - cycles
     - result
     - make target
   * - reduced ``gxa_top`` (1.1), 682,924 cells, 111,621 registers, 32
       fakeregfile_64x64 and 0 fakeram macros
     - BF16, 2 queries, 2 heads, d 32, 2 neighbors of 8 tokens
     - 254
     - status 0, 128 elements match
     - ``make gate-top``
   * -
     - FP32 output, 3 queries, 1 head, d 32, 3 neighbors of 5 tokens
     - 205
     - status 0, 96 elements match
     - ``make gate-top``

Every control output was known from the end of reset. The same testbench
passes on the reduced RTL with the same cycle counts.

Open items
----------

These are failures, gaps or weaknesses, each with its cause. None of them is
waived.

- ``gxa_value_acc`` is laid out at the reduced size with 317,850 cells, about
  eight times the 40,000 cells that layout runs are sized for. No package size
  shrinks it, because it needs at least 32 dimension lanes (32 FP32 values a
  RAM row) and two query lanes, which make the 64 lanes of the reduced build.
  The run passed every step, with the setup margin given under Layout
  settings.
- The score array is laid out at 65,586 cells, above the 40,000 cells that
  layout runs are sized for, because no package size shrinks it (see Layout
  list).
- The normalizer is laid out at full size, above the 40,000 cells that
  layout runs are sized for, because its reduced build is hardly smaller (see
  Layout list). The run passed every step.
- Port delays count from the ideal clock edge, so every path from an input
  port carries hold buffers for the whole tree latency, which is pessimistic
  for a neighbour on the same tree. ``gxa_query_buf`` got about 13,000 hold
  buffers. Its tree has a skew of 181 ps at WC (131.8 to 312.5 ps, 3 to 7
  levels), the largest of any block, and we have not looked into the cause.
  A port clock that follows the tree would need a latency for each corner,
  which one constraint file cannot give.
- ``make synth`` builds every value lane and sum tree once, and its layout
  estimate then times each module on its own, with a share of the period at
  the module ports. The slack of a path that crosses into or out of a value
  lane or a sum tree is not known, so the +102 ps of the release 1.1 engine
  holds for paths inside one module. The estimate's latest border path leaves
  the last register of a sum tree (``sum``) 49.4 ps after its share of the
  period.
- Both jobs of the gate-level top-level test have a group size of 1, so no
  grouped job has run on a netlist.
