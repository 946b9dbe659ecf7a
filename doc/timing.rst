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

hps_scl has about 513,000 cells, most of them in the multi-port flop arrays
of its LLR, partial-sum and channel memories. One layout run of that size did
not get through timing repair after global placement in 50 minutes, so we lay
the core out by its own units with ``make pnr PNR_TOP=UNIT``, from the same
config and constraint file as every other unit. The units are hps_sort,
hps_scl_path (with its eight hps_scl_order), hps_scl_llr, hps_scl_pe,
hps_scl_chmem, hps_scl_nodes, hps_scl_seq, hps_scl_crc, hps_scl_ctrl,
hps_scl_ps and hps_scl_result, and each one elaborates as a top with its
default parameters. ``make synth-hps_scl`` synthesizes the whole core, and its
estimate is what we have for the paths between the units and for the logic
of hps_scl itself (the step pipeline registers, completion and result
assembly), which no unit layout contains.

Because a neighbour is given only a quarter of the period at each port, a
path that crosses two ports (a register in one unit, logic in a second and a
register in a third) is not bounded by the unit layouts, so we keep such
paths short in the RTL. The worst of them ran from a path metric through the
candidate add and saturation in hps_scl_path into the compare register of
hps_sort, and missed the clock by 238.56 ps after global placement of the
whole core, before repair. The sorter now takes the parent metric and the penalty of every
candidate besides the saturated candidate metric, and compares those two
(see the hps_sort note). The candidate add is then only on the path into the
sorter's metric register. After layout, the path metric leaves hps_scl_path
319 ps after the clock at its registers, within the 417 ps that the sorter's
layout assumes. The penalty leaves it through a mux 380 ps after it reaches
the input ports, so the penalty path from the registers of the step pipeline or
of hps_scl_pe into the compare register is bounded only by the estimate of
the whole core.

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
     - 6,378
     - 48
     - 7,562
     - 166
     - 24
     - ``in_base`` through the four-operand compare into ``ahead``
   * - hps_srch
     - 90,703
     - 5
     - 108,413
     - 190
     - 9.9
     - ``u_table.order_read`` into ``u_disp.state``
   * - hps_scl
     - 513,013
     - 0
     - by units
     - see below
     - see below
     - by the synthesis estimate, ``u_nodes.leaf`` into
       ``u_nodes.info_index``
   * - hps_top
     - 1,279,647
     - 8
     - not run
     - none
     - none
     - by the synthesis estimate, ``u_result.result`` to the result port of
       hps_scl, and outside the decoder core ``u_srch.u_table.order_read``
       into ``u_srch.u_disp.state`` (64 ps)

``make pnr-table`` collects the layouts of the units outside the decoder
core, each corner on its own, with the area of the standard cells and the
verdict of ``make pnr-eq``:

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
   * - hps_regs
     - 32,752
     - 4,365.4
     - 145.4
     - 532.7
     - 30.4
     - 18.9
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
   * - hps_dci
     - 12,495
     - 1,603.0
     - 251.1
     - 949.1
     - 24.9
     - 15.6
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
   * - hps_enc
     - 20,641
     - 2,734.4
     - 426.0
     - 902.9
     - 27.6
     - 14.4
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
   * - hps_chan
     - 20,794
     - 2,727.2
     - 102.2
     - 631.1
     - 18.4
     - 14.9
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
   * - hps_rr
     - 7,555
     - 895.7
     - 337.7
     - 648.2
     - 28.3
     - 15.9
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
     - 138,784
     - 2
     - 163,160
     - 164
     - 14
     - port to port, ``step_penalty`` through the candidate add into
       ``cand_metric``
   * - hps_scl_pe
     - 8,405
     - 0
     - 10,242
     - 19
     - 34
     - port to port, ``step_compute`` through the f and g elements into
       ``result``
   * - hps_scl_crc
     - 29,736
     - 1
     - 35,116
     - 418
     - 11
     - ``walk_count`` through the pattern lookup and the prefix count of
       kept lanes into ``write_index``
   * - hps_scl_nodes
     - 11,160
     - 1
     - 12,783
     - 298
     - 16
     - ``leaf`` through the choice of node into ``info_index``
   * - hps_scl_seq
     - 512
     - 114
     - 717
     - 453
     - 26
     - ``node_head`` into ``stage``
   * - hps_scl_ctrl
     - 2,276
     - 114
     - 3,984
     - 410
     - 21
     - port to port, ``kill`` to ``start``
   * - hps_scl_result
     - 5,007
     - 519
     - 8,877
     - 735
     - 20
     - port to port, ``rst_n`` to ``valid``
   * - hps_scl_chmem
     - 52,595
     - 4
     - 59,957
     - 162
     - 47
     - port to port, ``rd_half`` through the half select into ``rd_data_b``
   * - hps_scl_ps
     - 31,594
     - 4
     - 38,551
     - 252
     - 30
     - ``ps_ptr`` through the pointer read of the partial sums into
       ``beta_q``
   * - hps_scl_llr
     - 165,393
     - 53
     - 194,154
     - 287
     - 17
     - ``step_cross`` through the path crossbar into ``operand_b``

The synthesis figures come from ``make synth-UNIT`` and ``make synth``, and
the layout figures from ``make pnr PNR_TOP=UNIT``. The same target proves
the routed netlist of each unit equal to its RTL, and every unit that was
laid out passed. Where the RTL yields an unknown value (a read past the end of
an array), the proof lets any value stand for it.

Open problems
-------------

- The whole design meets the clock by the synthesis estimate of ``make
  synth``, with 7.8 ps on the result output of the decoder core. Outside the
  core the worst paths are:

  .. list-table::
     :header-rows: 1

     * - path
       - slack (ps)
     * - ``u_srch.u_table.order_read`` into ``u_srch.u_disp.state``
       - 63.7
     * - ``u_slot.u_merge.head`` to ``m_axis_rpt_tdata``
       - 196.2
     * - ``rst_n`` into ``u_slot.u_srch_queue.entry_tag``
       - 220.7
     * - ``rst_n`` to ``m_axis_sym_tvalid``
       - 394.0

  The same target gave -405.9 ps before the search for the lowest free hit
  record was split into two registered steps (hps_srch note, section Hit
  memory), and +0.2 ps after that change with the reset still gated in
  the units. Only the hit search differed between those two runs, so the
  other paths of the first run missed because synthesis gives up time on
  every path once one is out of reach.
- Because hps_scl is built once for both cores, synthesis also times the
  whole netlist again with the estimated wires and ideal clocks. By that
  timing the clock is missed by 97 ps, on the amplitude multiply of
  hps_chan (``u_chan.u_amp.fine_factor_s5`` into
  ``u_chan.u_amp.product_s6``). The estimate above and the unit layout of
  hps_chan (102.2 ps on that path) both meet, and only a layout of the whole
  design would settle it.
- Layout of the whole design (about 1,280,000 cells) and the run of a
  synthesized netlist from unknown values have not been done.
- The paths of the decoder core that cross two unit ports are checked only by
  the synthesis estimate of hps_scl. Composed from the unit layouts (the
  arrival at the output port of one unit, then the delay of the next unit
  from its input port), the paths into the sorter's compare register come
  to:

  .. list-table::
     :header-rows: 1

     * - path
       - slack (ps)
     * - path metric of hps_scl_path into ``u_sort.ahead``
       - 276
     * - ``zero_sum_q`` of hps_scl_pe through the penalty mux of
         hps_scl_path into ``u_sort.ahead``
       - 255
     * - ``result_q`` of hps_scl_pe (the leaf LLR) through the negation and
         the penalty mux of hps_scl_path into ``u_sort.ahead``
       - -19

  The composition counts no wire between the units and takes one clock
  latency for all of them. Registering the leaf penalties in hps_scl_pe
  beside ``result_q`` would take the negation off the last path.
