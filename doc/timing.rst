Timing
======

The block runs on one clock of 1,667 ps (600 MHz) and must meet it at the
slow corner of ASAP7 (SS, 0.63 V, 100 C) with the RVT cells. Hold is checked
at the slow and the fast corner (FF, 0.77 V, 25 C). The RAM wrappers map
every array over 4,096 bits to the kit's fakeram and fakeregfile macros when
``HPS_RAM_MACROS`` is defined, which synthesis and layout always do.

We synthesize each unit on its own and the whole design as ``hps_top``, all
from one file list (``rtl/hps.f``) and one constraint file
(``syn/hps.sdc``). A unit keeps its interface ports at the top, and synthesis
splits each one into a port per modport member (``cbits.valid``,
``codeword.codeword[370]``), so no wrapper is needed. The router runs the
stock flow on the synthesized netlist with ``syn/config.mk``. The whole
design is far beyond 40,000 cells, so layout is done unit by unit from that
config and constraint file. The two decoder cores are identical, so hps_scl
is laid out once.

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
   * - input driver
     - ``BUFx2_ASAP7_75t_R``
   * - output load
     - 2 fF
   * - timing exceptions
     - none

Port delays count from the clock at one register of the design (its clock
pin is the reference pin), not from the clock port. The logic across a port
sits on the same clock tree, so a neighbour launches and captures with about
the same latency. With delays counted from the clock port, the router
padded most inputs for hold against the latency of the tree. Each side of a port gets a quarter of the
period, so a path that runs through a unit from port to port keeps 833 ps.

Hold is last repaired at global route, and the routed wires move early
arrivals by a few ps, so the repair aims 10 ps above zero
(``HOLD_SLACK_MARGIN``).

Every unit takes its reset from a registered copy of its own (Design note,
section Reset), and no reset net enters combinational logic but the port
gates in hps_top. Before placement the synthesis estimate times the data
pins only, because the reset nets are not yet buffered. The layout times
every pin, the reset copies and their nets included. In the unit runs below
``rst_n`` now ends only at the reset logic in front of the flops, and no
path from it reaches an output:

.. list-table::
   :header-rows: 1

   * - unit
     - worst estimate path, reset gated in the units
     - worst estimate path, registered reset copies
   * - hps_regs
     - 6.4 ps, ``rst_n`` to ``pslverr``
     - 13.1 ps, ``cfg_srch.parity`` to ``cfg_srch.cfg``
   * - hps_chan
     - 2.3 ps, inside the noise pipeline (``rst_n`` to
       ``m_axis_sym_tvalid`` at 260 ps)
     - 1.4 ps, inside the noise pipeline (no ``rst_n`` path listed)

The figures come from ``make synth-hps_regs`` and ``make synth-hps_chan``.
The open problems below give the whole design with the registered copies.

Decoder core
------------

hps_scl has about 523,000 cells, most of them in the multi-port flop arrays
of its LLR, partial-sum and channel memories. One layout run of that size did
not get through timing repair after global placement in 50 minutes, so we lay
the core out by its own units with ``make pnr PNR_TOP=UNIT``, from the same
config and constraint file as every other unit. The units are hps_sort,
hps_scl_path (with its eight hps_scl_order), hps_scl_llr, hps_scl_pe,
hps_scl_chmem, hps_scl_nodes, hps_scl_seq, hps_scl_crc, hps_scl_ctrl,
hps_scl_ps and hps_scl_result, and each one elaborates as a top with its
default parameters. hps_scl itself only instantiates and connects them, so
every cell of the core lies in one of these layouts. ``make synth-hps_scl``
synthesizes the whole core and gives the estimate of the core as one block.

A quarter of the period at each port does not compose for a signal that
passes through logic in both units, so every signal between two units of
the core either leaves a flop of its source unit, or has a budget that both
units share. A budget is the arrival time at the sink's port. The sink's
layout takes it as input delay, and the source's layout takes the rest of
the period as output delay, so the two layouts together cover the whole
path. The budgets are set by port name in ``syn/hps.sdc``, and a run applies
those that name ports of its own top.

.. list-table::
   :header-rows: 1
   :widths: 10 30 30 30

   * - arrival (ps)
     - signal, source port
     - sink ports
     - why
   * - 280
     - ``step_output``, ``step_sum``, ``step_penalty`` of hps_scl_seq
     - the same names in hps_scl_pe and hps_scl_path
     - flops that select the candidate penalty
   * - 300
     - ``out_valid`` of hps_sort
     - ``sel_valid`` of hps_scl_path
     - flop that starts every selection update and feeds ``split_done`` and
       ``store_change``
   * - 340
     - ``step_compute`` of hps_scl_seq
     - ``step_compute`` of hps_scl_pe
     - flop that selects f or g and the stage, in front of the port-to-port
       path through the f and g elements into ``result``; 10 ps earlier than
       the other step flops, because that path missed by 0.1 ps at 350 ps
   * - 350
     - ``step_read``, ``step_cross``, ``combine``, ``node_out`` of
       hps_scl_seq
     - ``step_*``, ``combine``, ``node``, ``llr_own_*``, ``ps_own_*`` of
       hps_scl_llr, hps_scl_chmem, hps_scl_pe, hps_scl_ps, hps_scl_path and
       hps_scl_crc
     - flops that feed port-to-port paths in the sinks (f and g into the
       LLR arrays, channel read)
   * - 350
     - ``result_q``, ``leaf_penalty_q``, ``zero_sum_q``, ``one_sum_q`` of
       hps_scl_pe
     - ``alpha``, ``leaf_penalty``, ``zero_sum``, ``one_sum`` of
       hps_scl_path
     - flops that feed the candidate penalty
   * - 350
     - ``head`` of hps_scl_nodes, ``table_ready`` of hps_scl_crc
     - ``node_head``, ``table_ready`` of hps_scl_seq
     - flops that feed ``node_pop``
   * - 400
     - ``head_valid`` of hps_scl_nodes
     - ``node_valid`` of hps_scl_seq
     - count of the node queue, decoded
   * - 417
     - ``busy``, ``done``, ``running`` of hps_scl_seq
     - ``seq_*`` of hps_scl_ctrl
     - state flops, decoded
   * - 500
     - ``fork_busy`` of hps_scl_path
     - ``fork_busy`` of hps_scl_ctrl
     - fork state, decoded
   * - 550
     - ``syndrome`` of hps_scl_crc
     - ``syndrome`` of hps_scl_path and hps_scl_result
     - last XOR of the syndrome trees
   * - 640
     - ``cand_penalty`` of hps_scl_path
     - ``in_penalty`` of hps_sort
     - penalty mux, then the four-operand compare of the sorter
   * - 600
     - ``split_done``, ``store_change`` of hps_scl_path
     - ``split_done`` of hps_scl_seq, ``store_change`` of hps_scl_crc and
       hps_scl_ctrl
     - decoded from ``sel_valid`` of the sorter
   * - 650
     - ``cand_valid`` of hps_scl_path
     - ``in_valid`` of hps_sort
     - offer of a single bit, a REP node or a fork
   * - 700
     - ``node_pop`` of hps_scl_seq
     - ``pop`` of hps_scl_nodes
     - the sequencer takes the head node
   * - 1000
     - ``start``, ``flush``, ``dead``, ``drop``, ``sort_flush``, ``latch`` of
       hps_scl_ctrl
     - the same names in hps_scl_seq, hps_scl_nodes, hps_scl_crc,
       hps_scl_path, hps_sort and hps_scl_result
     - decode lifecycle, from the completion inputs and the kill
   * - 1300
     - ``cand_live``, ``cand_metric`` of hps_scl_path, ``result`` of
       hps_scl_pe
     - ``in_live``, ``in_metric`` of hps_sort, ``wr_data`` of hps_scl_llr
     - checkpoints and CRC check values, candidate add and saturation, f
       and g

Every other signal between the units leaves a flop of its source and keeps
the quarter period at both ends. The channel read register sits in
hps_scl_chmem, beside the read mux, so the row address and the read data do
not cross between hps_scl_llr and hps_scl_chmem through logic.

Two names also match a port that is not part of a split. ``result`` names
the flop output of hps_scl_result, whose output delay the split only
loosens, and ``wr_data`` names the write data that hps_scl_chmem takes from
rate recovery, whose input delay it only tightens.

Running it
----------

.. list-table::
   :header-rows: 1

   * - target
     - what it does
   * - ``make elab``
     - reads the whole design and refuses latches, loops, undriven and
       multiply driven nets
   * - ``make synth-UNIT``, ``make synth-units``
     - synthesizes one unit or all of them into ``build/syn/UNIT``
   * - ``make synth``
     - synthesizes ``hps_top``
   * - ``make pnr PNR_TOP=UNIT``
     - synthesizes and lays out one unit (``hps_top`` by default) in
       ``build/syn/pnr/UNIT``, then runs ``make pnr-eq``
   * - ``make pnr-units``
     - runs ``make pnr`` for every unit in turn, the decoder core by its
       own units
   * - ``make pnr-eq PNR_TOP=UNIT``
     - proves the routed netlist equal to the RTL in ``build/syn/eq/UNIT``
   * - ``make pnr-corners PNR_TOP=UNIT``
     - writes the corner report of a finished layout again, from its final
       database, constraints and extraction, without any stage of the flow
   * - ``make pnr-table``
     - prints one row per unit of ``PNR_TABLE_UNITS`` (every laid-out unit
       by default) from its layout and equivalence reports, and fails on a
       missing report, a line it cannot read or a missed target

A synthesis run fails when its estimate of the layout misses the clock. A
layout run fails on negative setup or hold slack at either corner or on any
violation that the router leaves. Each run writes ``summary.txt``,
``estimate.txt`` (the latest paths by kind with their cells) and
``paths.txt`` (the 20 worst endpoints by ideal clocks, before repair) beside
the netlist. At the end of a layout ``syn/corner_slack.tcl`` writes the worst
setup and hold slack of each corner to ``6_corners.rpt`` among the reports.
``make pnr-corners`` writes the same report for a layout made before that
hook.

Results
-------

Synthesis trades spare time for area until its estimate of the layout just
meets the clock, so the synthesis figure sits close to zero on a unit that
meets timing and says little about the margin. The layout figures are the
ones that count. Setup slack is the worst over both corners, which was the
slow one in every run, and hold slack is the worst over both corners. Every
layout below routed with no violation left.

.. list-table::
   :header-rows: 1
   :widths: 11 9 9 9 9 9 44

   * - unit
     - cells, synthesis
     - setup slack, synthesis (ps)
     - cells, layout
     - setup slack, layout (ps)
     - hold slack, layout (ps)
     - worst setup path after layout
   * - hps_regs
     - 28,580
     - 13
     - 32,752
     - 145
     - 19
     - ``host.begin_slot`` into ``epoch``
   * - hps_slot
     - 31,351
     - 2
     - 39,669
     - 165
     - 22
     - port to port, ``host.gen_push_desc`` through the late test of a
       pushed job into ``host.late_event``
   * - hps_dci
     - 9,585
     - 11
     - 12,495
     - 251
     - 16
     - ``pick_keep_q`` to ``packed_bits_q``, the compaction of the kept
       interleaver bits of one chunk
   * - hps_cons
     - 6,831
     - 37
     - 8,301
     - 604
     - 16
     - port to port, ``srch_port.req_valid`` to ``gen_port.req_ready``
   * - hps_enc
     - 16,502
     - 1
     - 20,641
     - 426
     - 14
     - ``group_total_q`` to ``rank_total_q``, the prefix sum of the group
       counts of information positions
   * - hps_rm
     - 4,299
     - 214
     - 6,066
     - 724
     - 22
     - ``slot_bus.kill`` into ``x2_q``
   * - hps_chan
     - 18,924
     - 1
     - 20,794
     - 102
     - 15
     - ``u_amp.fine_factor_s5`` to ``u_amp.product_s6``, the amplitude
       multiply stage
   * - hps_llrbuf
     - 28,434
     - 7
     - 43,908
     - 256
     - 18
     - ``rd2.addr`` through the valid-bit lookup of a read port into
       ``word_valid_q``
   * - hps_rr
     - 5,444
     - 239
     - 7,555
     - 338
     - 16
     - ``rd1.data_valid`` through the repetition-combining adder into
       ``write_data``
   * - hps_sort
     - 6,698
     - 9
     - 7,942
     - 89
     - 19
     - ``in_penalty``, split at 640 ps, through the four-operand compare
       into ``ahead``
   * - hps_srch
     - 90,703
     - 5
     - 108,413
     - 190
     - 9.9
     - ``u_table.order_read`` into ``u_disp.state``
   * - hps_scl
     - 522,770
     - 4
     - by units
     - see below
     - see below
     - by the synthesis estimate, ``g_pe[2].u_pe.result_q`` into
       ``g_pe[2].u_pe.one_sum_q``
   * - hps_top
     - 1,296,384
     - 0.0
     - by units
     - see below
     - see below
     - by the synthesis estimate, ``u_chan.pipe_tag`` into
       ``u_chan.product_i_s15``, the noise multiply of hps_chan (0.008 ps),
       and in the decoder core ``g_pe[6].u_pe.result_q`` into
       ``g_pe[6].u_pe.zero_sum_q`` (1.1 ps)

``make pnr-table`` collects the layouts of every unit, the decoder core by
its eleven units, each corner on its own, with the area of the standard
cells and the verdict of ``make pnr-eq``. All 21 units meet setup and hold
at both corners, with no router violation and a routed netlist equal to the
RTL of the unit:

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
     - equivalence
   * - hps_chan
     - 20,794
     - 2,727.2
     - 102.2
     - 631.1
     - 18.4
     - 14.9
     - 0
     - equivalent
   * - hps_cons
     - 8,301
     - 1,007.6
     - 603.8
     - 719.1
     - 28.3
     - 16.3
     - 0
     - equivalent
   * - hps_dci
     - 12,495
     - 1,603.0
     - 251.1
     - 949.1
     - 24.9
     - 15.6
     - 0
     - equivalent
   * - hps_enc
     - 20,641
     - 2,734.4
     - 426.0
     - 902.9
     - 27.6
     - 14.4
     - 0
     - equivalent
   * - hps_llrbuf
     - 43,908
     - 4,776.3
     - 255.7
     - 760.3
     - 26.2
     - 17.5
     - 0
     - equivalent
   * - hps_regs
     - 32,752
     - 4,365.4
     - 145.4
     - 532.7
     - 30.4
     - 18.9
     - 0
     - equivalent
   * - hps_rm
     - 6,066
     - 772.6
     - 724.4
     - 989.4
     - 36.4
     - 21.6
     - 0
     - equivalent
   * - hps_rr
     - 7,555
     - 895.7
     - 337.7
     - 648.2
     - 28.3
     - 15.9
     - 0
     - equivalent
   * - hps_scl_chmem
     - 60,681
     - 8,002.4
     - 20.7
     - 169.1
     - 87.3
     - 29.8
     - 0
     - equivalent
   * - hps_scl_crc
     - 35,201
     - 4,565.2
     - 121.9
     - 285.8
     - 12.0
     - 12.5
     - 0
     - equivalent
   * - hps_scl_ctrl
     - 4,016
     - 455.6
     - 124.8
     - 268.0
     - 31.1
     - 21.1
     - 0
     - equivalent
   * - hps_scl_llr
     - 193,299
     - 26,794.4
     - 171.0
     - 253.6
     - 35.8
     - 21.8
     - 0
     - equivalent
   * - hps_scl_nodes
     - 12,766
     - 1,702.4
     - 204.2
     - 282.8
     - 25.0
     - 17.9
     - 0
     - equivalent
   * - hps_scl_path
     - 182,312
     - 22,913.0
     - 21.9
     - 147.2
     - 34.5
     - 13.9
     - 0
     - equivalent
   * - hps_scl_pe
     - 9,978
     - 1,052.5
     - 47.9
     - 232.2
     - 64.0
     - 35.5
     - 0
     - equivalent
   * - hps_scl_ps
     - 34,011
     - 4,547.6
     - 345.9
     - 816.4
     - 75.0
     - 31.6
     - 0
     - equivalent
   * - hps_scl_result
     - 19,564
     - 2,257.9
     - 333.1
     - 497.0
     - 27.0
     - 17.1
     - 0
     - equivalent
   * - hps_scl_seq
     - 942
     - 113.3
     - 133.0
     - 210.9
     - 31.4
     - 18.8
     - 0
     - equivalent
   * - hps_slot
     - 39,669
     - 4,953.0
     - 164.8
     - 515.8
     - 26.2
     - 21.8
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
     - equivalent
   * - hps_srch
     - 108,413
     - 13,943.8
     - 190.1
     - 748.6
     - 14.2
     - 9.9
     - 0
     - equivalent

The units outside the decoder core were laid out with the corner report at
the end of layout. The core's units were laid out before it, so their corner
reports come from ``make pnr-corners PNR_TOP=UNIT``, which times the final
layout again at both corners from its own database, constraints and
extraction, and runs no stage of the flow again. Each corner report agrees
with the worst slack of the layout's final report, which ``make pnr-table``
checks. Before the table was made we wrote the reference of each
equivalence check again from the RTL and compared it with the one that was
checked. It was the same for 20 units. hps_scl_pe had been laid out before
its lane mask of the row sums was registered, and on the current RTL its
synthesis estimate missed the clock by 0.1 ps, port to port from
``step_compute`` through the f and g elements into ``result``. We moved the
split of ``step_compute`` from 350 to 340 ps, which a flop output in
hps_scl_seq meets with ease, and laid out hps_scl_pe and hps_scl_seq again
with it (``make pnr PNR_TOP=hps_scl_pe``, ``make pnr PNR_TOP=hps_scl_seq``).
No other unit was laid out again.

The units of the decoder core, other than hps_sort above, gave these
figures.

.. list-table::
   :header-rows: 1
   :widths: 11 9 9 9 9 9 44

   * - unit
     - cells, synthesis
     - setup slack, synthesis (ps)
     - cells, layout
     - setup slack, layout (ps)
     - hold slack, layout (ps)
     - worst setup path after layout
   * - hps_scl_path
     - 150,692
     - 11
     - 182,312
     - 22
     - 14
     - ``alpha`` through the SPC parity search into ``parity_least``
   * - hps_scl_pe
     - 7,949
     - 1.9
     - 9,978
     - 48
     - 36
     - by the synthesis estimate, port to port, ``step_compute`` through
       the f and g elements into ``result``, split at 340 and 1,300 ps
   * - hps_scl_crc
     - 29,540
     - 11
     - 35,201
     - 122
     - 12
     - ``walk_count`` through the pattern lookup and the prefix count of
       kept lanes into ``kept_count``
   * - hps_scl_nodes
     - 11,166
     - 7
     - 12,766
     - 204
     - 18
     - ``count`` to ``head_valid``, split at 400 ps
   * - hps_scl_seq
     - 641
     - 12
     - 942
     - 133
     - 19
     - ``step_output`` to its port, split at 280 ps
   * - hps_scl_ctrl
     - 2,281
     - 3
     - 4,016
     - 125
     - 21
     - port to port, ``store_change`` through completion into ``start``,
       both split
   * - hps_scl_result
     - 14,367
     - 15
     - 19,564
     - 333
     - 17
     - ``base`` through the full metric add into ``result``
   * - hps_scl_chmem
     - 53,842
     - 6
     - 60,681
     - 21
     - 30
     - ``wr_data`` from rate recovery, at 1,300 ps by the name it shares
       with a split, into a row of a channel half
   * - hps_scl_ps
     - 29,193
     - 9
     - 34,011
     - 346
     - 32
     - ``ps_ptr`` through the pointer read of the partial sums into
       ``beta_q``
   * - hps_scl_llr
     - 163,695
     - 53
     - 193,299
     - 171
     - 22
     - ``wr_data``, split at 1,300 ps, into a row of the stage 7 array

The synthesis figures come from ``make synth-UNIT`` and ``make synth``, and
the layout figures from ``make pnr PNR_TOP=UNIT``. The figures of hps_sort,
hps_scl and its units were taken with the splits of the Decoder core section
and with the normalised path metrics, the whole core by
``make synth-hps_scl``, and hps_scl_pe with the lane mask of the row sums
registered. The same target proves
the routed netlist of each unit equal to its RTL, and every unit that was
laid out passed. Where the RTL yields an unknown value (a read past the end of
an array), the proof lets any value stand for it.

Open problems
-------------

- The whole design meets the clock by the synthesis estimate of ``make
  synth`` (1,296,384 cells) with nothing to spare: 0.008 ps on the noise
  multiply of hps_chan. The worst paths of each kind are:

  .. list-table::
     :header-rows: 1

     * - path
       - slack (ps)
     * - ``u_chan.pipe_tag[14]`` into ``u_chan.product_i_s15``
       - 0.008
     * - in the decoder core, ``g_pe[6].u_pe.result_q`` into
         ``g_pe[6].u_pe.zero_sum_q``
       - 1.1
     * - ``u_slot.u_merge.head`` to ``m_axis_rpt_tlast``
       - 204.0
     * - ``rst_n`` into ``u_slot.u_srch_queue.entry_epoch``
       - 344.0
     * - ``rst_n`` to ``m_axis_rpt_tvalid``
       - 431.7

  The run before the last changes to the decoder core's RTL and the
  constraint file gave 7.8 ps on the result output of the core, with
  1,279,647 cells. The same target gave -405.9 ps before the search for
  the lowest free hit record was split into two registered steps (hps_srch
  note, section Hit memory), and +0.2 ps after that change with the reset
  still gated in the units. Only the hit search differed between those two runs, so the
  other paths of the first run missed because synthesis gives up time on
  every path once one is out of reach.
- Because hps_scl is built once for both cores, synthesis also times the
  whole netlist again with the estimated wires and ideal clocks. By that
  timing the clock is missed by 97 ps in ``make synth``, now on the hit
  table of hps_srch (``u_srch.u_table.order_read[4]`` into
  ``u_srch.u_table.changed[32]``, -334.7 ps by ideal clocks before any
  repair); the run before missed by as much on the amplitude multiply of
  hps_chan. The estimate above and the unit layout of hps_srch (190.1 ps,
  its worst path) both meet, and only a layout of the whole design would
  settle it.
- Layout of the whole design (about 1,296,000 cells) and the run of a
  synthesized netlist from unknown values have not been done.
- The splits between the decoder core's units hold as far as the unit
  layouts go. They count no wire between two layouts and take one clock
  latency for every unit, and the core is not laid out whole, so neither is
  checked.
