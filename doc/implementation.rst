Implementation
==============

The engine is built for the ASAP7 PDK with one clock of 2.5 ns (400 MHz) and
every buffer over 4,096 bits in a RAM macro (fakeram7_64x256,
fakeram7_256x256 and fakeregfile_128x64). The full-size engine is far beyond
the 40,000 cells that our layout runs are sized for, so we synthesize and time
it at full size and lay it out at the reduced size (``GXA_REDUCED``) or unit
by unit. Every layout uses the same configuration (``syn/config.mk``) and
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
     - every control output (names ending in valid, ready, idle, busy or irq)
       is known at the end of 16 reset cycles and for 32 cycles after release,
       with every input held at zero

Synthesis reports a second timing figure, with ideal clocks and wire loads by
fan-out, and we list its endpoints below zero. It does not judge the block,
because it came out far below the routed slack (``gxa_gather``: -292.3 ps
there, +13.4 ps WC setup after routing).

Synthesis copies the RTL it read next to its netlist, and the equivalence
check proves the routed netlist against that copy. The proof starts from two
cycles of reset and lets registers merge or move. A block without ``rst_n``
is compared once both designs have run four cycles. Where the RTL holds an
explicit X, the proof may take any value for it, and the results table says
so.

The layout optimizes with the WC libraries, fixes hold at both corners with a
margin of 20 ps, and places macros with a halo of 2 um. Core utilization is
40%, or 25% for a block with RAM macros, and placement density is 0.6. At 40%
the router left 661 spacing faults in ``gxa_write_master``, nearly all at the
macro pins, which lie in line with the macros' own M4 supply stripes.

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
input delay than data to leave its fan-out tree most of the period. There are
no timing exceptions.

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
   * - ``make pnr-UNIT``, ``make pnr-reduced-UNIT``
     - the whole flow on one block, at full or reduced size
   * - ``make synth-UNIT``, ``make synth-reduced-UNIT``
     - synthesis of one block

Layout list
-----------

The unit tops in the table below are laid out at full size, each under
40,000 cells. The value accumulator is laid out lane by lane
(``gxa_value_lane``), because its reduced build is far too large (see open
items). The score array is laid out at the reduced size, where it has 66,017
cells. That is beyond the 40,000 cells, but the run completed.

Not laid out yet are ``gxa_top`` (see open items), ``gxa_tile_buf`` and
``gxa_softmax``, which are over 40,000 cells at full size, and the small
``gxa_csr``, ``gxa_irq``, ``gxa_ring_ctrl`` and ``gxa_beat_demux``.

.. list-table::
   :header-rows: 1

   * - block
     - size
     - make target
   * - gxa_completion, gxa_desc_check, gxa_desc_fetch, gxa_write_master,
       gxa_gather, gxa_query_buf, gxa_dequant, gxa_sequencer, gxa_read_port,
       gxa_normalizer
     - full
     - ``make pnr-UNIT``
   * - gxa_value_lane (one lane of the value accumulator)
     - full
     - ``make pnr-gxa_value_lane``
   * - gxa_score_array
     - reduced
     - ``make pnr-reduced-gxa_score_array``

Results
-------

Synthesis at the slow corner, 2.5 ns. Cells include the RAM macros.

.. list-table::
   :header-rows: 1

   * - block
     - cells
     - registers
     - macros
     - slack, estimate (ps)
     - slack, ideal clocks (ps)
     - make target
   * - gxa_csr
     - 1,622
     - 345
     - 0
     - +729
     - 631.4
     - ``make synth-gxa_csr``
   * - gxa_irq
     - 9
     - 2
     - 0
     - +1382
     - 1450.9
     - ``make synth-gxa_irq``
   * - gxa_ring_ctrl
     - 726
     - 65
     - 0
     - +2
     - 17.2
     - ``make synth-gxa_ring_ctrl``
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
   * - gxa_desc_check
     - 7,347
     - 2,181
     - 0
     - +206
     - 69.9
     - ``make pnr-gxa_desc_check``
   * - gxa_write_master
     - 15,988
     - 4,152
     - 8
     - +17
     - -74.0
     - ``make pnr-gxa_write_master``
   * - gxa_read_port
     - 35,025
     - 9,356
     - 16
     - +40
     - -479.8
     - ``make pnr-gxa_read_port``
   * - gxa_gather
     - 31,509
     - 6,719
     - 0
     - +1
     - -292.3
     - ``make pnr-gxa_gather``
   * - gxa_query_buf
     - 11,700
     - 2,275
     - 8
     - +114
     - 827.4
     - ``make pnr-gxa_query_buf``
   * - gxa_dequant
     - 12,438
     - 2,144
     - 2
     - +58
     - 522.4
     - ``make pnr-gxa_dequant``
   * - gxa_tile_buf
     - 51,506
     - 11,022
     - 32
     - +316
     - -12.5
     - ``make synth-gxa_tile_buf``
   * - gxa_softmax
     - 106,802
     - 16,256
     - 3
     - +0
     - -496.2
     - ``make synth-gxa_softmax``
   * - gxa_normalizer
     - 39,318
     - 4,977
     - 0
     - +3
     - -270.1
     - ``make pnr-gxa_normalizer``
   * - gxa_value_lane
     - 2,971
     - 201
     - 0
     - +8
     - -116.1
     - ``make pnr-gxa_value_lane``
   * - gxa_sequencer
     - 3,429
     - 1,049
     - 0
     - +1087
     - 1020.0
     - ``make pnr-gxa_sequencer``
   * - gxa_beat_demux
     - 2,201
     - 0
     - 0
     - +1192
     - 1289.3
     - ``make synth-gxa_beat_demux``
   * - gxa_score_array (reduced)
     - 66,017
     - 11,956
     - 0
     - +2
     - -326.7
     - ``make pnr-reduced-gxa_score_array``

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
   * - gxa_desc_check
     - 619.6
     - 80.4
     - 1410.9
     - 34.9
     - 0
     - 0
     - equivalent
     - known
     - ``make pnr-gxa_desc_check``
   * - gxa_desc_fetch
     - 1294.5
     - 47.3
     - 1398.1
     - 27.1
     - 0
     - 0
     - equivalent
     - known
     - ``make pnr-gxa_desc_fetch``
   * - gxa_write_master
     - 125.8
     - 52.8
     - 1040.5
     - 19.4
     - 0
     - 0
     - equivalent, dont_care
     - not run, no macro model
     - ``make pnr-gxa_write_master``
   * - gxa_read_port
     - not reached
     - not reached
     - not reached
     - not reached
     - not reached
     - 2,347 left
     - not run
     - not run
     - ``make pnr-gxa_read_port``
   * - gxa_gather
     - 13.4
     - 68.6
     - 981.9
     - 30.7
     - 0
     - 0
     - equivalent, dont_care
     - known
     - ``make pnr-gxa_gather``
   * - gxa_query_buf
     - 562.7
     - -171.7
     - 1339.7
     - -96.1
     - 0
     - 0
     - not run
     - not run
     - ``make pnr-gxa_query_buf``
   * - gxa_dequant
     - 1300.2
     - 79.3
     - 1407.2
     - 25.2
     - 0
     - 0
     - equivalent
     - not run, no macro model
     - ``make pnr-gxa_dequant``
   * - gxa_sequencer
     - 1164.1
     - -10.2
     - 1332.7
     - -1.3
     - 0
     - 0
     - not run
     - not run
     - ``make pnr-gxa_sequencer``
   * - gxa_normalizer
     - 39.7
     - 71.1
     - 1059.3
     - 29.4
     - 0
     - 0
     - equivalent
     - known
     - ``make pnr-gxa_normalizer``
   * - gxa_value_lane
     - 186.7
     - 28.9
     - 1115.1
     - 27.2
     - 0
     - 0
     - equivalent
     - not run, no reset port
     - ``make pnr-gxa_value_lane``
   * - gxa_score_array (reduced)
     - 106.0
     - 59.4
     - 1129.6
     - 22.9
     - 0
     - 0
     - equivalent, dont_care
     - X on an output
     - ``make pnr-reduced-gxa_score_array``

Open items
----------

These are failures or steps not yet run, each with its cause. None of them is
waived.

- ``make synth`` fails. ``gxa_top`` elaborates, but synthesis refuses
  ``query_bank`` in ``gxa_score_array`` as a 32,768-bit memory outside the RAM
  wrapper. The array is read whole every cycle, so it is meant to be flops.
  Declared as a packed array it would be built as registers.
- The reduced ``gxa_top`` does not synthesize (``tools/synth.sh`` run by hand
  with the words of ``make synth-reduced-gxa_top``). In the reduced build the
  data RAM of ``gxa_read_port`` holds 16,384 bits, which is over the flop limit but is no
  multiple of the fakeregfile_128x64 depth, so it maps neither to a macro nor
  to flops.
- The reduced build is too large to lay out ``gxa_top`` in one run here, so the
  top level will go unit by unit. The reduced ``gxa_value_acc`` alone has
  251,154 cells (``tools/synth.sh`` run by hand with the words of
  ``make synth-reduced-gxa_value_acc``).
- The full-size synthesis of ``gxa_value_acc`` was stopped unfinished after
  25 minutes on two threads, so it has no full-size figure.
- ``gxa_query_buf`` and ``gxa_sequencer`` miss hold after routing, on paths
  from input ports straight into flops. The propagated clock reaches those
  flops up to 300 ps late at WC, against an input minimum delay of 40 ps from
  an ideal clock, and hold repair stopped at its buffer limit. This is
  pessimistic for a neighbour on the same clock tree. Launching the port
  delays from a virtual clock with a fixed source latency (tried by hand on
  ``gxa_sequencer``) moved the failure to output hold instead, so the latency of that clock has to follow the tree
  depth of the block at each corner. Equivalence and the reset check were not
  run on these two blocks because their targets stopped at sign-off.
- ``gxa_read_port`` does not route. With its 16 fakeregfile_128x64 macros the
  router left 2,347 violations even at 25% utilization, mostly spacing faults
  on M4. All but two of those in its DRC report lie within 1 um of a macro.
  Extraction then refused the layout, so the block has no sign-off figures. The macro pins lie in
  line with the macros' own M4 supply stripes. Placement of the macros by a
  script of our own, with the pin edges facing open channels, is the next
  thing to try.
- The reset check from X cannot run on blocks with RAM macros
  (``gxa_write_master``, ``gxa_dequant``), because there is no simulation model
  of the macros yet. It cannot run on ``gxa_value_lane`` either, which has no
  reset and no control outputs.
- The reset check fails on the reduced ``gxa_score_array``:
  ``score_out.token_valid`` stays X after reset while ``score_out.valid`` is
  low. It is a flag of the beat, not a handshake, but the check counts every
  output whose name ends in valid.
- Only the synthesized netlist is run from X. No top-level test has been run on
  a netlist.
