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
The whole design has not been synthesized with the registered copies yet,
so the open problems below still give the figures of the gated reset.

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
   * - 350
     - step pipeline of hps_scl_seq (``step_read`` to ``step_penalty``),
       ``combine``, ``node_out``
     - ``step_*``, ``combine``, ``node``, ``llr_own_*``, ``ps_own_*`` of
       hps_scl_llr, hps_scl_pe, hps_scl_ps, hps_scl_path and hps_scl_crc
     - flops that feed port-to-port paths in the sinks (candidate penalty,
       f and g into the LLR arrays, channel read)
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
     - ``busy``, ``done``, ``running`` of hps_scl_seq, ``fork_busy`` of
       hps_scl_path
     - ``seq_*`` and ``fork_busy`` of hps_scl_ctrl
     - state flops, decoded
   * - 550
     - ``syndrome`` of hps_scl_crc
     - ``syndrome`` of hps_scl_path and hps_scl_result
     - last XOR of the syndrome trees
   * - 580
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
   * - 1250
     - ``cand_live`` of hps_scl_path
     - ``in_live`` of hps_sort
     - checkpoints and CRC check values
   * - 1300
     - ``cand_metric`` of hps_scl_path, ``result`` of hps_scl_pe
     - ``in_metric`` of hps_sort, ``wr_data`` of hps_scl_llr
     - candidate add and saturation, f and g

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

A synthesis run fails when its estimate of the layout misses the clock. A
layout run fails on negative setup or hold slack at either corner or on any
violation that the router leaves. Each run writes ``summary.txt``,
``estimate.txt`` (the latest paths by kind with their cells) and
``paths.txt`` (the 20 worst endpoints by ideal clocks, before repair) beside
the netlist.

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
     - 28,518
     - 6
     - 32,572
     - 186
     - 21
     - ``host.begin_slot`` into ``epoch``
   * - hps_slot
     - 31,297
     - 9
     - 40,314
     - 164
     - 19
     - port to port, ``host.gen_push_desc`` through the late test of a
       pushed job into ``host.late_event``
   * - hps_dci
     - 9,601
     - 2
     - 12,530
     - 344
     - 15
     - ``pick_keep_q`` to ``packed_bits_q``, the compaction of the kept
       interleaver bits of one chunk
   * - hps_cons
     - 7,093
     - 88
     - 8,471
     - 556
     - 16
     - ``shift_q`` through the sub-block interleaver inverse and the
       rate-matching exclusion compares into ``keep_q``
   * - hps_enc
     - 16,459
     - 24
     - 20,630
     - 379
     - 15
     - ``group_total_q`` to ``rank_total_q``, the prefix sum of the group
       counts of information positions
   * - hps_rm
     - 4,286
     - 180
     - 6,055
     - 719
     - 23
     - port to port, ``rst_n`` to ``codeword.ready``
   * - hps_chan
     - 18,911
     - 2
     - 20,791
     - 109
     - 17
     - ``u_noise.gauss_i_s14`` to ``product_i_s15``, the noise scaling
       multiply stage
   * - hps_llrbuf
     - 28,362
     - 21
     - 43,916
     - 211
     - 19
     - ``rd0.addr`` through the valid-bit lookup of a read port into
       ``word_valid_q``
   * - hps_rr
     - 5,154
     - 139
     - 7,113
     - 333
     - 18
     - ``rd0.data_valid`` through the repetition-combining adder into
       ``write_data``
   * - hps_sort
     - 6,378
     - 48
     - 7,562
     - 166
     - 24
     - ``in_base`` through the four-operand compare into ``ahead``
   * - hps_srch
     - 90,233
     - 1
     - 105,802
     - 191
     - 15
     - by the synthesis estimate before repair, ``u_table.order_read`` into
       ``u_table.order_count`` (-231 ps unrepaired)
   * - hps_scl
     - 522,770
     - 4
     - by units
     - see below
     - see below
     - by the synthesis estimate, ``g_pe[2].u_pe.result_q`` into
       ``g_pe[2].u_pe.one_sum_q``
   * - hps_top
     - 1,266,334
     - -478
     - not run
     - none
     - none
     - by the synthesis estimate, ``u_srch.u_hits.used`` through the search
       for the lowest free hit record into ``u_srch.u_hits.free_low``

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
     - 640
     - 9
     - 941
     - 147
     - 23
     - port to port, ``node_head`` into ``node_pop``, both split
   * - hps_scl_ctrl
     - 2,279
     - 15
     - 3,999
     - 156
     - 21
     - port to port, ``store_change`` through completion and the start
       into ``sort_flush``, both split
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
the layout figures from ``make pnr PNR_TOP=UNIT``. The same target proves
the routed netlist of each unit equal to its RTL, and every unit that was
laid out passed. Where the RTL yields an unknown value (a read past the end of
an array), the proof lets any value stand for it.

Open problems
-------------

- The whole design misses the clock. By the synthesis estimate of
  ``make synth`` the worst paths are:

  .. list-table::
     :header-rows: 1

     * - path
       - slack (ps)
     * - ``u_srch.u_hits.used`` into ``u_srch.u_hits.free_low``, the search
         for the lowest free hit record
       - -478
     * - ``rst_n`` into ``u_chan.job_count``
       - -464
     * - ``rst_n`` to ``pready``
       - -420
     * - ``u_chan.out_read`` to ``m_axis_sym_tuser``
       - -69

  Both ``rst_n`` paths run through the fan-out of the reset, which the
  estimate buffers as a data net. The decoder core meets the clock inside
  the whole design, with 0.3 ps on its worst path (into
  ``g_pe[6].u_pe.one_group_q``). Once a path is out of reach, synthesis gives up time
  on others as well, so the rest of the design is to be judged again after
  these paths are fixed.
- Layout of the whole design (about 1,266,000 cells) and the run of a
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
