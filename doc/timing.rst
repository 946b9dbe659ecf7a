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
     - gatesyn lint of ``hps_top``: no latch, loop, undriven or multiply
       driven net
   * - ``make synth-UNIT``, ``make synth-units``
     - gatesyn (``tools/synth.tcl``) on one unit or all of them; fails when
       the estimate of the layout misses the clock. Writes ``summary.txt``,
       ``estimate.txt`` (latest paths by kind), ``paths.txt`` (20 worst
       endpoints by ideal clocks, before repair) and the netlist
   * - ``make synth``
     - the same on the whole design, ``hps_top``
   * - ``make pnr PNR_TOP=UNIT``
     - synthesis, then laypnr under the stock OpenROAD-flow-scripts with
       ``syn/config.mk``, corners WC and BC, then ``make pnr-eq``; fails on
       negative setup or hold slack at either corner or a router violation.
       ``syn/corner_slack.tcl`` writes ``6_corners.rpt``
   * - ``make pnr-eq PNR_TOP=UNIT``
     - eqcheck of the routed netlist against the RTL (reference by
       ``gatesyn ref``); where the RTL gives an unknown value (a read past
       the end of an array), any value may stand for it
   * - ``make pnr-corners PNR_TOP=UNIT``
     - the corner report of a finished layout, from its final database,
       constraints and extraction, with no stage of the flow run again
   * - ``make pnr-table``
     - one row per laid-out unit from the layout and equivalence reports;
       fails on a missing report or a missed target

Layout is done unit by unit (``make pnr-units``): every unit of the block but
the decoder core, and the core by its eleven units (hps_sort, hps_scl_path
with its eight hps_scl_order, hps_scl_llr, hps_scl_pe, hps_scl_chmem,
hps_scl_nodes, hps_scl_seq, hps_scl_crc, hps_scl_ctrl, hps_scl_ps,
hps_scl_result), 21 layouts in all. The whole design has about 1.3 million
cells, and one layout run of the core (about 523,000 cells) did not get
through timing repair after global placement in 50 minutes. hps_scl only
connects its units, so every cell of the core lies in one of the layouts;
the two cores are identical and are laid out once. ``make synth-hps_scl``
gives the estimate of the core as one block.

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

Whole design, ``make synth`` (1,449,847 cells, on the RTL with the UCI decode
direction):

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - figure
     - slack (ps)
     - worst path
   * - estimate of the layout
     - -2.0 (missed)
     - ``u_chan.u_noise.u_angle_gen.state`` into
       ``u_chan.u_noise.angle_sum_s0``, the angle generator of the noise
       source of hps_chan
   * - timing of the whole netlist (estimated wires, ideal clocks; the tool
       times it because hps_scl is built once for both cores)
     - -121 (missed)
     - ``u_chan.pipe_tag`` into ``u_chan.product_i_s15``, a multiply of
       hps_chan
   * - ideal clocks and wires by fan-out, before any repair
       (``endpoints.txt``)
     - -1,437.1
     - ``u_scl1.u_seq.step_compute`` into the write address of the LLR
       macros of ``u_scl1.u_llr``, one address for the 64 macros of a core

The misses sit in hps_chan, which did not change with the UCI decode
direction and meets with 97.0 ps after its own layout. The unrepaired path
into the LLR macros is a fan-out that repair buffers; hps_scl_llr meets with
76.7 ps after layout.

No path from the dispatch order of hps_srch (``u_srch.u_table.order_read``)
is among these or the 200 worst endpoints; its take depends on flops only.

Units, ``make synth-UNIT`` and ``make pnr PNR_TOP=UNIT`` (corners by
``make pnr-table``). A worst path marked "estimate" is taken from the
synthesis estimate. Setup slack was worst at the slow corner in every
layout. Every layout routed with no violation left, and ``make pnr-eq``
proved every routed netlist equal to the RTL of its unit.

.. csv-table::
   :header: "unit", "cells, synthesis", "slack, synthesis", "cells, layout", "setup WC", "setup BC", "hold WC", "hold BC", "worst setup path after layout"
   :widths: 13 9 7 9 7 7 7 7 34

   "hps_regs", "", "3.3", "45,365", "145.1", "500.9", "29.2", "17.2", "port ``host.begin_slot`` into ``epoch``"
   "hps_slot", "32,613", "1.1", "44,118", "162.9", "506.9", "22.2", "15.0", "``u_gen_queue.rd_ptr`` into ``u_gen_queue.count`` (estimate)"
   "hps_bch", "370", "81.8", "500", "289.5", "783.6", "21.8", "17.5", "port ``port.req_cell`` into ``mask_q``"
   "hps_dci", "29,480", "3.7", "38,508", "150.4", "864.7", "25.1", "16.6", "``window_q`` into ``crc11_q``"
   "hps_cons", "", "6.3", "30,973", "271.9", "682.1", "43.6", "18.5", "``weigh_q`` into ``best_row_q``"
   "hps_enc", "44,043", "9.5", "55,933", "499.5", "943.9", "21.6", "14.8", "``group_total_q`` into ``rank_total_q`` (estimate)"
   "hps_rm", "11,950", "23", "15,128", "395.0", "864.1", "33.9", "22.3", "port ``sym.ready`` into ``col_q`` (estimate)"
   "hps_chan", "19,438", "10.7", "21,363", "97.0", "633.5", "20.5", "13.1", "``u_amp.fine_factor_s5`` into ``u_amp.product_s6`` (estimate)"
   "hps_llrbuf", "28,434", "7", "43,908", "255.7", "760.3", "26.2", "17.5", "``rd2.addr``
   into ``word_valid_q``"
   "hps_rr", "15,663", "9.2", "21,932", "278.9", "619.7", "23.2", "15.1", "``rd0.data_valid``
   into ``write_data``"
   "hps_srch", "108,207", "5.4", "137,170", "166.6", "739.1", "21.2", "14.5", "the commit path
   of the decode table (estimate)"
   "hps_sort", "6,698", "9", "7,942", "88.6", "240.7", "23.1", "18.7", "``in_penalty``
   (split 640) into ``ahead``"
   "hps_scl_path", "155,776", "6.4", "190,813", "12.7", "133.8", "28.4", "16.4", "``step_output``
   (split 280) into ``parity_least``"
   "hps_scl_llr", "26,038", "116.0", "52,062", "76.7", "202.8", "40.4", "4.2", "``wr_data``
   (split 1,300) into the write data of a macro"
   "hps_scl_pe", "7,954", "4.8", "9,858", "34.1", "226.7", "77.0", "35.2", "port
   to port, ``step_compute`` (split 340) into ``result`` (split 1,300)"
   "hps_scl_chmem", "127,427", "11.5", "149,998", "116.5", "279.6", "21.1", "17.7", "``step_read``
   (split 350) into ``rd_data_b``"
   "hps_scl_nodes", "26,038", "0.4", "31,344", "184.3", "273.5", "20.6", "14.4", "``queue``
   into ``head`` (split 350)"
   "hps_scl_seq", "715", "22.5", "1,042", "136.8", "214.0", "44.2", "21.5", "``step_sum``
   to its port (split 280)"
   "hps_scl_crc", "29,550", "9.5", "35,087", "131.2", "283.5", "14.1", "14.5", "``walk_count``
   into ``kept_count``"
   "hps_scl_ctrl", "6,991", "4.7", "12,373", "111.9", "256.4", "20.3", "12.8", "port
   to port, ``store_change`` into ``start``, both split"
   "hps_scl_ps", "62,701", "10.3", "74,277", "245.6", "752.8", "71.2", "23.0", "port
   ``ps_ptr`` into ``beta_q``"
   "hps_scl_result", "30,130", "4.1", "40,395", "25.0", "422.8", "32.0", "19.2", "port
   ``metric`` into ``winner``"
   "hps_scl", "532,609", "23.7", "by units", "", "", "", "", "by the estimate,
   ``g_pe[1].u_pe.result_q`` into ``u_path.parity_least``"

hps_bch and hps_dci were laid out on their RTL with the PBCH generate path,
hps_dci with its own hps_bch inside. The other units that the UCI mode
changed (hps_regs, hps_slot, hps_cons, hps_enc, hps_rm, hps_chan) were laid
out again on their final RTL, and
hps_regs, hps_cons, hps_rr, hps_srch and every unit of the decoder core but
hps_sort on their RTL with the UCI decode direction. hps_scl_chmem was laid
out again once a plain write took its value without the old word, and
hps_scl_crc once it took the zero CRC constant of the PBCH mode. The rows of hps_llrbuf
and hps_sort were taken on the release RTL, that of hps_sort with the splits
above and the normalised path metrics. hps_rr takes a utilisation of 28
percent and hps_scl_ctrl one of 34, because their pins (the decode command in
and out) do not fit the edge of a die at 40. The layout of hps_sort predates
the corner hook, so its corners come from ``make pnr-corners``, and
``make pnr-table`` checks that they agree with the worst slack of its final
report.

hps_scl_llr keeps each path's two stage arrays, 64 rows of 256 bits, in four
fakeregfile_64x64 macros each, 64 macros in all. They take 14,981 um2 of a
48,021 um2 die beside 5,494 um2 of cells. The flow's macro placer puts them
with the common halo of 2 um, and they need no setting of their own. The
worst setup path runs from the write data of the processing elements (split
1,300) into the data pins of a macro, and so does the worst hold path, with
4.2 ps at BC, the least hold slack of all the layouts.

Not run
-------

- Layout of the whole design. The whole-netlist timing of ``make synth``
  (above) is therefore not settled by a layout: it misses by 44 ps on the
  amplitude multiply of hps_chan, whose unit layout meets with 97.0 ps on
  the same path.
- Simulation of the flat netlist of the whole design; ``make gls-hps_top``
  runs the unit netlists under the RTL top.
- A check of the splits of the decoder core: they count no wire between two
  layouts and one clock latency for every unit, and the core is not laid out
  whole.
