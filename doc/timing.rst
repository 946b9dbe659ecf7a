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
       the estimate of the layout misses the clock. Writes ``summary.txt``,
       ``estimate.txt`` (latest paths by kind), ``paths.txt`` (20 worst
       endpoints by ideal clocks, before repair) and the netlist
   * - ``make synth``
     - the same on the whole design, ``hps_top``
   * - ``make pnr PNR_TOP=UNIT``
     - synthesis, then layout under the stock OpenROAD-flow-scripts with
       ``syn/config.mk``, corners WC and BC, then ``make pnr-eq``; fails on
       negative setup or hold slack at either corner or a router violation.
       ``syn/corner_slack.tcl`` writes ``6_corners.rpt``
   * - ``make pnr-eq PNR_TOP=UNIT``
     - equivalence check of the routed netlist against the RTL (reference
       read by synthesis); where the RTL gives an unknown value (a read past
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
hps_scl_result), 22 layouts in all. The whole design has about 1.3 million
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

Whole design, ``make synth``. The figures before the repair below come from
the RTL with the UCI decode direction (1,449,847 cells). We then made two
attempts on the noise source of hps_chan and on the commit of the decode
table, the second on the RTL with the PBCH loopback of hps_chan as well.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - figure
     - before (1,449,847 cells)
     - attempt 1 (1,445,600 cells)
     - attempt 2 (1,427,758 cells)
   * - estimate of the layout
     - -2.0 (missed), ``u_chan.u_noise.u_angle_gen.state`` into
       ``u_chan.u_noise.angle_sum_s0``
     - -20.0 (missed), ``u_chan.u_noise.u_angle_gen.out3`` into
       ``u_chan.u_noise.angle_sum_s0``, the 32-bit add mapped as a ripple
       of full adders
     - -7.7 (missed), ``u_scl1.u_path.fork_spc`` into
       ``u_scl1.u_path.norm_before`` of the decoder core; no path of
       hps_chan or hps_srch is among the worst paths
   * - timing of the whole netlist (estimated wires, ideal clocks; the tool
       times it because hps_scl is built once for both cores)
     - -121 (missed), ``u_chan.pipe_tag`` through the select of the job's
       sigma into ``u_chan.product_i_s15``
     - -86 (missed), ``u_chan.gain_s19`` into ``u_chan.low_q_s20``, the
       16 x 16 multiply of the quantizer
     - -116 (missed), ``u_chan.u_noise.ln_frac_s4`` into
       ``u_chan.u_noise.ln_product_s5``, the 17 x 16 slope multiply of the
       logarithm
   * - ideal clocks and wires by fan-out, before any repair
       (``endpoints.txt``)
     - -1,437.1
     - -1,307.4
     - -1,208.4

The worst unrepaired path runs in every run from ``u_scl1.u_seq.step_compute``
into the write address of the LLR macros of ``u_scl1.u_llr``, one address
for the 64 macros of a core. It is a fan-out that repair buffers, and
hps_scl_llr meets with 76.7 ps after layout.

Attempt 1 read the per-job noise factors (sigma, shift, ``NOISE_OFF``,
``GAIN`` and the first loopback word) a stage ahead of their use, ran the
noise generators one step ahead of registered output words, and took the key
compare of the decode table's commit bypass one stage early. The whole run
mapped the 32-bit adds of the generators' output function as ripple chains,
so attempt 2 formed that function in halves of 16 bits, with one select and
one 16-bit add in each stage. After it no path of hps_chan is among the
worst paths of the estimate.

The timing of the whole netlist now misses on a plain 16 x 16 multiply
between flops, a different one in each run, with nothing in front of it.
Every multiply of hps_chan has a stage of its own, and at the slow corner
such a multiply takes about 1.5 ns of the 1.667 ns period, so this timing,
with its longer wires and less repair, misses by 86 to 116 ps. Only a split
of each multiply over two stages, which would deepen the pipeline, would
clear it. hps_chan meets with 129.9 ps after its own layout, on the same
quantizer multiply that attempt 1 named.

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

   "hps_regs", "38,235", "1.2", "45,334", "125.0", "513.9", "27.5", "15.4", "``req_word`` into ``rdata_q`` (estimate)"
   "hps_slot", "32,976", "0.6", "45,464", "127.1", "495.5", "23.0", "18.3", "port ``host.gen_push_desc`` (slot tag) to port ``host.late_event``"
   "hps_bch", "370", "81.8", "500", "289.5", "783.6", "21.8", "17.5", "port ``port.req_cell`` into ``mask_q``"
   "hps_dci", "29,480", "3.7", "38,508", "150.4", "864.7", "25.1", "16.6", "``window_q`` into ``crc11_q``"
   "hps_cons", "", "6.3", "30,973", "271.9", "682.1", "43.6", "18.5", "``weigh_q`` into ``best_row_q``"
   "hps_enc", "44,043", "9.5", "55,933", "499.5", "943.9", "21.6", "14.8", "``group_total_q`` into ``rank_total_q`` (estimate)"
   "hps_rm", "12,657", "2.0", "15,965", "401.2", "874.0", "32.6", "20.8", "``step_q`` into ``rows_q``"
   "hps_chan", "19,851", "8.6", "21,919", "129.9", "629.2", "16.9", "13.6", "``gain_s19`` into ``low_q_s20``"
   "hps_llrbuf", "28,187", "7.5", "43,330", "190.1", "723.5", "22.8", "19.0", "port
   ``slot_bus.slot`` into ``packet_word``"
   "hps_rr", "16,411", "1.3", "22,874", "286.6", "609.2", "26.0", "14.8", "``rd2.data_valid``
   into ``write_data``"
   "hps_srch", "114,862", "6.4", "142,376", "234.5", "678.6", "25.1", "15.2", "``u_table.link_write_next``
   into the link RAM macro"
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
hps_dci with its own hps_bch inside. hps_chan and hps_srch were laid out
again on the RTL of the second attempt above, hps_chan with its PBCH
loopback. In ``make synth-hps_srch`` before the change, the estimate's worst
path ran from ``s2_key`` through the key compare of the commit bypass into
the entry writes (4.7 ps), and the worst path by ideal clocks before repair
from the kill broadcast into the same writes (-291.8 ps). After it the two
figures are 7.3 ps and -55.5 ps, both from the walk's entry into the tail
writes. The units that the PBCH generate direction changed in the register file, the
slot sequencer and the rate matcher (hps_regs, hps_slot, hps_rm) were laid
out again on that RTL, at two cores each (``SYN_THREADS=2 PNR_CORES=2``),
with every routed netlist equal to its RTL. The worst path of hps_rm is
that of the UCI RTL, and its PBCH Gold start (a ten-column product selected
by nu) is not among the worst. hps_regs was laid out once more after it
began to take a PBCH decode push, which removes one term from its kind
refusal, and its row above is that layout.

hps_slot was laid out again on its RTL with the restamp of OK entries only
(``make pnr PNR_TOP=hps_slot``, at the default four cores), and its row
above is that layout. Its worst path is the late check of a pushed slot tag,
as before, and the PBCH field checks, which are made at the push, are not
among the worst. The unit holds 14 fakeregfile macros (the two job queues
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

hps_srch was laid out again on its RTL with the PBCH decode direction
(``make pnr PNR_TOP=hps_srch PNR_CORES=4 SYN_THREADS=4``), and its row above
is that layout. It routed with no violation, and ``make pnr-eq`` proved the
routed netlist equal to the RTL. It now holds its own hps_bch for the payload mask of the
report. In ``make synth-hps_srch`` the worst path by ideal clocks before
repair runs from ``u_table.last_alloc_valid`` into the ``changed`` flags of
the decode table (-344.3 ps), which repair closes. No path through the job table, the walk, report assembly or hps_bch
(where the PBCH winner compare, the zero-syndrome pick and the
de-interleave sit) is among the 20 worst endpoints that it lists.

The other units that the UCI mode changed (hps_cons, hps_enc) were laid
out again on their final RTL, and hps_cons and every unit of the decoder
core but hps_sort on their RTL with the UCI decode direction. hps_scl_chmem
was laid out again once a plain write took its value without the old word,
and hps_scl_crc once it took the zero CRC constant of the PBCH mode.
hps_llrbuf, hps_rr and hps_srch were laid out again on their RTL with the
LLRs-missing flag (the read ports' valid bit, the running flag of rate
recovery and the flags of the result walk), with ``make pnr PNR_TOP=UNIT
PNR_CORES=2 SYN_THREADS=2`` for the first two and ``PNR_CORES=4
SYN_THREADS=4`` for hps_srch, whose RTL also holds the decode table's commit
bypass with its key compare a stage early. The row
of hps_sort was taken on the release RTL, with the splits above and the
normalised path metrics. hps_rr takes a utilisation of 28
percent and hps_scl_ctrl one of 34, because their pins (the decode command in
and out) do not fit the edge of a die at 40. The layout of hps_sort predates
the corner hook, so its corners come from ``make pnr-corners``, and
``make pnr-table`` checks that they agree with the worst slack of its final
report.

hps_rr was laid out again on its RTL with PBCH rate recovery (the first
bank word of a hypothesis from the command and the PBCH Gold starts
selected by nu), with ``make pnr PNR_TOP=hps_rr PNR_CORES=2
SYN_THREADS=2`` at the utilisation of 28. It routed with no violation and
the routed netlist was proved equal to the RTL. The PBCH starts added
about 700 cells to synthesis. The worst path after layout is the one of
the earlier RTL. The synthesis estimate's worst path runs through the
interleaver walk of UCI blocks (``rem`` into ``step_ahead``, 1.3 ps,
against 8.3 ps before the change), which the change did not touch. Once
placed, that path has more than the worst slack of 286.6 ps.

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
  (above) is therefore not settled by a layout: it misses by 116 ps on a
  multiply of the noise source of hps_chan, whose unit layout meets with
  129.9 ps.
- Simulation of the flat netlist of the whole design; ``make gls-hps_top``
  runs the unit netlists under the RTL top.
- A check of the splits of the decoder core: they count no wire between two
  layouts and one clock latency for every unit, and the core is not laid out
  whole.
