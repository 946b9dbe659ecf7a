Timing
======

The block runs on one clock of 1,667 ps (600 MHz). Setup must meet at the
slow corner of ASAP7 (SS, 0.63 V, 100 C, RVT cells), hold at the slow and the
fast corner (FF, 0.77 V, 25 C). Synthesis and layout define
``HPS_RAM_MACROS``, so every array over 4,096 bits maps to the kit's fakeram
and fakeregfile macros.

What runs where
---------------

Every run reads one file list (``rtl/hps.f``) and one constraint file
(``syn/hps.sdc``), and writes under ``build/syn``. CI runs ``make elab``;
synthesis and layout run by hand. A unit keeps its interface ports at the top,
split into one port per modport member, so no wrapper is needed.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - target
     - what it runs
   * - ``make elab``
     - structural check of ``hps_top`` by synthesis: no latch, loop,
       undriven or multiply driven net
   * - ``make synth-UNIT``, ``make synth-units``
     - synthesis (``tools/synth.tcl``) on one unit or all of them; fails when
       the estimate of the layout misses the clock, by the latest paths of
       the estimate or by the tool's own verdict on the clock. Writes
       ``summary.txt``, ``estimate.txt`` (latest paths by kind), ``paths.txt``
       (20 worst endpoints by ideal clocks, before repair) and the netlist
   * - ``make synth``
     - the same on the whole design, ``hps_top``. The tool's verdict also
       times the whole netlist, because the decoder core is built once for
       both cores
   * - ``make pnr``
     - every unit in turn as below, then ``make pnr-table`` and the
       gate-level top case (``make gls-hps_top``); a unit that misses does
       not stop the run, which fails at its end and names every miss
   * - ``make pnr PNR_TOP=UNIT``
     - from empty folders, synthesis, then layout under the stock
       OpenROAD-flow-scripts with ``syn/config.mk``, corners WC and BC, then
       ``make pnr-eq``; fails on negative setup or hold slack at either
       corner, a router or antenna fault, a slew, load or fan-out limit, a
       port without both delays or an untimed endpoint
       (``6_constraints.rpt``), or a failed equivalence check.
       ``syn/corner_slack.tcl`` writes ``6_corners.rpt`` and
       ``6_constraints.rpt``
   * - ``make pnr-eq PNR_TOP=UNIT``
     - equivalence check of the routed netlist against the RTL (reference
       read by synthesis); where the RTL gives an unknown value (a read past
       the end of an array), any value may stand for it
   * - ``make pnr-corners PNR_TOP=UNIT``
     - the corner and constraint reports of a finished layout, from its
       final database, constraints and extraction, with no stage of the flow
       run again
   * - ``make pnr-table``
     - one row per laid-out unit from the layout and equivalence reports;
       fails on a missing report or a missed target

The whole design is far over 40,000 cells, so ``make pnr`` lays it out unit
by unit: every unit of the block but the decoder core, and the core by its
eleven units (hps_sort, hps_scl_path with its eight hps_scl_order,
hps_scl_llr, hps_scl_pe, hps_scl_chmem, hps_scl_nodes, hps_scl_seq,
hps_scl_crc, hps_scl_ctrl, hps_scl_ps, hps_scl_result), 22 layouts in all.
The whole design has about 1.4 million cells, and one layout run of the core
(about 523,000 cells) did not get through timing repair after global
placement in 50 minutes. hps_scl only connects its units, so every cell of
the core lies in one of the layouts; the two cores are identical and are
laid out once. The logic of hps_top itself, the reset stage and the port
gates, lies in no layout (known issues). ``make synth-hps_scl`` gives the
estimate of the core as one block.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - item
     - value
   * - clock ``clk``
     - 1,667 ps
   * - input delay, maximum and minimum
     - 417 ps and 20 ps
   * - output delay, maximum and minimum
     - 417 ps and -20 ps
   * - input driver, output load
     - ``BUFx2_ASAP7_75t_R``, 2 fF
   * - hold repair margin (``HOLD_SLACK_MARGIN``)
     - 10 ps

Each side of a port gets a quarter of the period, so a path through a unit
from port to port keeps 833 ps. Port delays count from the clock at one
register of the design (its clock pin is the reference pin), not from the
clock port, because the logic across a port sits on the same clock tree;
counted from the clock port, the router padded most inputs for hold against
the latency of the tree. Hold is last repaired at global route and routed
wires move early arrivals by a few ps, hence the 10 ps margin.

Every unit takes its reset from a registered copy of its own, and no reset
net enters logic but the port gates in hps_top. The synthesis estimate times
the data pins only, because the reset nets are not yet buffered; the layout
times every pin.

Timing exceptions
-----------------

There are no false paths, multicycle paths or clock groups. The only
departures from a quarter period at a port are the splits between the
decoder core's units, which are laid out apart. A signal between two of them
either leaves a flop of its source unit with a quarter period at each end, or
has an arrival time at the sink's port that both layouts share: the sink
takes it as input delay and the source the rest of the period as output
delay. The splits are set by port name in ``syn/hps.sdc``, and a run applies
those that name ports of its own top.

.. csv-table::
   :header: "arrival (ps)", "source port", "sink ports", "why"
   :widths: 10 30 30 30

   "280", "``step_output``, ``step_sum``, ``step_penalty`` of hps_scl_seq", "the
   same names in hps_scl_pe and hps_scl_path", "flops that select the
   candidate penalty"
   "300", "``out_valid`` of hps_sort", "``sel_valid`` of hps_scl_path", "flop
   that starts every selection update and feeds ``split_done`` and
   ``store_change``"
   "340", "``step_compute`` of hps_scl_seq", "``step_compute`` of
   hps_scl_pe", "flop that selects f or g and the stage, in front of the
   port-to-port path through the f and g elements into ``result``, which
   needs 10 ps more than the other step flops give"
   "350", "``step_read``, ``step_cross``, ``combine``, ``node_out`` of
   hps_scl_seq", "``step_*``, ``combine``, ``node``, ``llr_own_*``,
   ``ps_own_*`` of hps_scl_llr, hps_scl_chmem, hps_scl_pe, hps_scl_ps,
   hps_scl_path and hps_scl_crc", "flops that feed port-to-port paths in
   the sinks (f and g into the LLR arrays, channel read)"
   "350", "``result_q``, ``leaf_penalty_q``, ``zero_sum_q``, ``one_sum_q``
   of hps_scl_pe", "``alpha``, ``leaf_penalty``, ``zero_sum``, ``one_sum``
   of hps_scl_path", "flops that feed the candidate penalty"
   "350", "``head`` of hps_scl_nodes, ``table_ready`` of hps_scl_crc", "``node_head``,
   ``table_ready`` of hps_scl_seq", "flops that feed ``node_pop``"
   "400", "``head_valid`` of hps_scl_nodes", "``node_valid`` of
   hps_scl_seq", "count of the node queue, decoded"
   "417", "``busy``, ``done``, ``running`` of hps_scl_seq", "``seq_*`` of
   hps_scl_ctrl", "state flops, decoded"
   "500", "``fork_busy`` of hps_scl_path", "``fork_busy`` of hps_scl_ctrl", "fork
   state, decoded"
   "550", "``syndrome`` of hps_scl_crc", "``syndrome`` of hps_scl_path and
   hps_scl_result", "last XOR of the syndrome trees"
   "600", "``split_done``, ``store_change`` of hps_scl_path", "``split_done``
   of hps_scl_seq, ``store_change`` of hps_scl_crc and hps_scl_ctrl", "decoded
   from ``sel_valid`` of the sorter"
   "640", "``cand_penalty`` of hps_scl_path", "``in_penalty`` of hps_sort", "penalty
   mux, then the four-operand compare of the sorter"
   "650", "``cand_valid`` of hps_scl_path", "``in_valid`` of hps_sort", "offer
   of a single bit, a REP node or a fork"
   "700", "``node_pop`` of hps_scl_seq", "``pop`` of hps_scl_nodes", "the
   sequencer takes the head node"
   "1,000", "``start``, ``flush``, ``dead``, ``drop``, ``sort_flush``,
   ``latch`` of hps_scl_ctrl", "the same names in hps_scl_seq,
   hps_scl_nodes, hps_scl_crc, hps_scl_path, hps_sort and hps_scl_result", "decode
   lifecycle, from the completion inputs and the kill"
   "1,300", "``cand_live``, ``cand_metric`` of hps_scl_path, ``result`` of
   hps_scl_pe", "``in_live``, ``in_metric`` of hps_sort, ``wr_data`` of
   hps_scl_llr", "checkpoints and CRC check values, candidate add and
   saturation, f and g"

Two names also match a port that is not part of a split: ``result`` of
hps_scl_result, a flop output whose output delay the split only loosens, and
``wr_data`` of hps_scl_chmem, the write data from rate recovery, whose input
delay it only tightens.

Results
-------

Synthesis trades spare time for area until its estimate just meets the
clock, so a synthesis slack near zero says little about the margin; the
layout figures are the ones that count.

Whole design, ``make synth``. The run fails when either figure below is
negative: the estimate's latest path (``summary.txt``) or the tool's own
verdict on the clock, which also times the whole netlist with the wires of
the estimate in full, because the decoder core is built once for both cores.
The table gives the runs on the RTL at the start of this work and after each
change below, in order.

.. list-table::
   :header-rows: 1
   :widths: 16 10 37 37

   * - RTL
     - cells
     - estimate (ps), latest path
     - verdict (ps), latest path of the whole
   * - start
     - 1,435,191
     - -4.6, ``u_scl0.g_pe[6].u_pe.result_q`` into
       ``u_scl0.u_path.parity_least``
     - not kept
   * - A
     - 1,432,297
     - -10.5, ``u_scl0.g_pe[4].u_pe.in_node_q`` into ``zero_sum_q`` of
       another processing element
     - -132, ``u_cons.weigh_q`` into ``u_cons.best_row_q``
   * - B
     - 1,430,343
     - -8.3, ``u_path.fork_spc`` into ``u_path.norm_before`` of a core
     - -65, ``u_chan.u_amp.fine_factor_s5`` into ``product_s6``
   * - C
     - 1,445,244
     - 0.6, ``u_srch.u_table.state`` into ``free_high``
     - -117, ``u_chan.sigma_s14`` into ``u_chan.product_q_s15``
   * - D (final)
     - 1,433,725
     - -21.1, ``u_srch.u_table.s1_equal`` into ``s2_entry``
     - -226, ``u_dci.pick_keep_q`` into ``u_dci.packed_bits_q``

- A: the least parity magnitude of an SPC node's groups is taken by a tree
  of pairs in hps_scl_path instead of a chain of eight compares, each 38
  cells deep from the processing element's result flop.
- B: each row sum of hps_scl_pe is one adder tree over masked terms, with no
  negation after it, and the lightest row of the weighted parity-check bit
  in hps_cons is taken by a tree of pairs instead of a chain of eight
  compares (37 cells deep).
- C: the parity-add select of the normalisation in hps_scl_path is
  registered, and the noise amplitude product of hps_chan is formed over two
  stages.
- D: every multiply of hps_chan with two operands wider than a byte is
  formed over two stages (Design note of hps_chan), and both output
  ``tlast`` are gated by ``tvalid`` at the top.

Synthesis trades spare time for area until its estimate just meets the
clock, so each change moves the latest path to another unit, and the
verdict's timing of the whole, with the wires of a die of 1.4 million cells,
misses on paths that meet after their own unit's layout (hps_cons with
238.9 ps, hps_dci with 150.4 ps, hps_chan with the figure below). The
multiplies of hps_chan were the verdict's path in four runs before D, so D
keeps their split although its figures are worse than those of C. ``make
synth`` still fails (known issues).

The worst path by ideal clocks before repair (``paths.txt``) runs in every
run from ``u_scl1.u_seq.step_compute`` or ``step_read`` into the address
pins of the LLR macros of ``u_scl1.u_llr``, one address for the 64 macros of
a core, -1,200 to -1,340 ps. It is a fan-out that repair buffers, and
hps_scl_llr meets with 76.7 ps after layout.

Units, ``make pnr PNR_TOP=UNIT`` and ``make pnr-table``. Every unit was
laid out once on its final RTL: hps_scl_path, hps_scl_pe, hps_cons and
hps_chan at two cores (``PNR_CORES=2 SYN_THREADS=2``) after the changes of
the section above, the other 18 units at three cores on RTL that did not
change after. The constraint reports of those 18 were written by ``make
pnr-corners`` with the final report hook. Every layout routed with no router
or antenna fault and no slew, load or fan-out violation, every port carries
both delays and every endpoint is timed, and ``make pnr-eq`` proved every
routed netlist equal to the RTL of its unit. Setup slack was worst at the
slow corner in every layout.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
     - setup WC (ps)
     - setup BC (ps)
     - hold WC (ps)
     - hold BC (ps)
     - router violations
     - antenna nets
     - equivalence
   * - hps_bch
     - 500
     - 49.6
     - 289.5
     - 783.6
     - 21.8
     - 17.5
     - 0
     - 0
     - equivalent
   * - hps_chan
     - 23,644
     - 3,169.3
     - 117.4
     - 618.3
     - 18.4
     - 12.4
     - 0
     - 0
     - equivalent
   * - hps_cons
     - 30,988
     - 3,658.2
     - 195.7
     - 677.2
     - 29.4
     - 17.5
     - 0
     - 0
     - equivalent
   * - hps_dci
     - 38,508
     - 4,982.7
     - 150.4
     - 864.7
     - 25.1
     - 16.6
     - 0
     - 0
     - equivalent
   * - hps_enc
     - 56,268
     - 7,386.3
     - 352.4
     - 887.9
     - 24.2
     - 15.8
     - 0
     - 0
     - equivalent
   * - hps_llrbuf
     - 43,330
     - 4,766.1
     - 190.1
     - 723.5
     - 22.8
     - 19.0
     - 0
     - 0
     - equivalent
   * - hps_regs
     - 45,334
     - 5,980.9
     - 125.0
     - 513.9
     - 27.4
     - 15.4
     - 0
     - 0
     - equivalent
   * - hps_rm
     - 15,965
     - 2,048.8
     - 401.2
     - 874.0
     - 32.6
     - 20.8
     - 0
     - 0
     - equivalent
   * - hps_rr
     - 22,874
     - 2,616.1
     - 286.6
     - 609.2
     - 26.0
     - 14.8
     - 0
     - 0
     - equivalent
   * - hps_scl_chmem
     - 149,998
     - 19,668.6
     - 116.5
     - 279.6
     - 21.1
     - 17.7
     - 0
     - 0
     - equivalent
   * - hps_scl_crc
     - 35,087
     - 4,556.3
     - 131.2
     - 283.5
     - 14.1
     - 14.5
     - 0
     - 0
     - equivalent
   * - hps_scl_ctrl
     - 12,424
     - 1,436.7
     - 106.1
     - 255.9
     - 23.0
     - 13.4
     - 0
     - 0
     - equivalent
   * - hps_scl_llr
     - 52,062
     - 5,494.2
     - 76.7
     - 202.8
     - 40.4
     - 4.2
     - 0
     - 0
     - equivalent
   * - hps_scl_nodes
     - 31,344
     - 4,108.9
     - 184.3
     - 273.5
     - 20.6
     - 14.4
     - 0
     - 0
     - equivalent
   * - hps_scl_path
     - 185,616
     - 23,631.8
     - 15.2
     - 148.5
     - 27.9
     - 14.8
     - 0
     - 0
     - equivalent
   * - hps_scl_pe
     - 9,475
     - 1,017.7
     - 41.9
     - 231.4
     - 90.7
     - 34.3
     - 0
     - 0
     - equivalent
   * - hps_scl_ps
     - 74,277
     - 9,950.6
     - 245.6
     - 752.8
     - 71.2
     - 23.0
     - 0
     - 0
     - equivalent
   * - hps_scl_result
     - 40,215
     - 4,747.7
     - 26.3
     - 410.1
     - 32.0
     - 19.2
     - 0
     - 0
     - equivalent
   * - hps_scl_seq
     - 1,042
     - 126.6
     - 136.8
     - 214.0
     - 44.2
     - 21.5
     - 0
     - 0
     - equivalent
   * - hps_slot
     - 45,464
     - 5,470.0
     - 127.1
     - 495.5
     - 23.0
     - 18.3
     - 0
     - 0
     - equivalent
   * - hps_sort
     - 7,942
     - 1,006.4
     - 88.6
     - 240.7
     - 23.1
     - 18.7
     - 0
     - 0
     - equivalent
   * - hps_srch
     - 142,376
     - 18,075.8
     - 234.6
     - 678.6
     - 25.1
     - 15.2
     - 0
     - 0
     - equivalent

hps_rr takes a utilisation of 28 percent and hps_scl_ctrl one of 34, because
their pins (the decode command in and out) do not fit the edge of a die at
40. hps_slot holds 14 fakeregfile macros (the two job queues
take 5 and 7 tiles of 64 bits, and the payload store 2), and it takes two
placement settings of its own in ``syn/config.mk``:

- A halo of 4 um. With the common halo of 2 um the router left two
  end-of-line faults on M5 between the wires of two tied write-mask pins of
  a payload tile. A utilisation of 36, 38 or 42 percent at the common halo
  left hundreds of faults, and the flow's seed changed nothing.
- ``syn/macro_tracks.tcl`` after macro placement, which moves each macro by
  less than half a track pitch so that its pin edge lies on an M5 track,
  and moves its halo with it. The placer put the pin edge of a payload tile
  9 nm beside a track, and the router left 350 faults between that tile's
  pin wires and its own supply pins. The same placement with the tile moved
  onto the track routed clean, while a move by whole track pitches kept the
  faults. The 13 moves of the final layout are 5 to 24 nm. No other unit
  runs the script.


hps_scl_llr keeps each path's two stage arrays, 64 rows of 256 bits, in four
fakeregfile_64x64 macros each, 64 macros in all. They take 14,981 um2 of a
48,021 um2 die beside 5,494 um2 of cells. The flow's macro placer puts them
with the common halo of 2 um, and they need no setting of their own. The
worst setup path runs from the write data of the processing elements (split
1,300) into the data pins of a macro, and so does the worst hold path, with
4.2 ps at BC, the least hold slack of all the layouts.

Not run
-------

- Layout of the whole design. The timing of the whole netlist by ``make
  synth`` (above) is therefore not settled by a layout: it misses by 226 ps
  on a path of hps_dci, whose unit layout meets with 150.4 ps.
- One run of plain ``make pnr`` over every unit on the final RTL. Its parts
  were run as the paragraph above the unit table says.
- Simulation of the flat netlist of the whole design; ``make gls-hps_top``
  runs the unit netlists under the RTL top.
- A check of the splits of the decoder core: they count no wire between two
  layouts and one clock latency for every unit, and the core is not laid out
  whole.
