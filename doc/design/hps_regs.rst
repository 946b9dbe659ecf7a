hps_regs
========

hps_regs is the APB4 slave of the block. It holds the control registers, the
shadow bank and the two active banks of UE records, the epoch counter, the
commit and slot-load arming, the staging words of the two descriptors, the
counters and the interrupt. Job pushes and aborts are passed to hps_slot over
``hps_host_if``, and hps_slot reads UE records from the active banks over
``cfg_gen`` and ``cfg_srch``. All storage is flops.

The register map, the field layout and the outcome of colliding requests are
given in the Interface note. This note covers how the unit meets them.

Access and wait states
----------------------

An access completes in its access phase (``psel`` and ``penable`` high) when
``pready`` is high. ``pready`` is combinational:

.. code-block:: none

   pready = rst_n & psel & penable & !hold & !push_wait & !abort_wait
   hold   = slot_strobe | (hold_count != 0)

``hold_count`` is loaded with ``StrobeHoldCycles`` - 1 = 3 by every strobe,
whether or not the strobe starts a slot, so no access completes in the strobe
cycle or in the three cycles after it. ``push_wait`` and ``abort_wait`` are
high while a push or abort request is raised and hps_slot has not taken it.
hps_slot lowers its ready signals in exactly the same four cycles, so in
practice every request is taken in the cycle it is raised, and the bound
checker asserts that. Reads return data in the completing cycle from a
combinational multiplexer of the flops. ``prdata`` is meaningful only with
``pready``.

Note that ``slot_strobe``, ``rst_n``, ``psel`` and ``penable`` reach
``pready`` through a few gates with no flop. The input and output delays of
the APB port and of ``slot_strobe`` must leave room for that path.

Writes take effect at the edge that ends the completing cycle. Read-write
registers merge ``pwdata`` under the byte enables of ``pstrb``. The write-only
registers (``ABORT``, ``GEN_PUSH``, ``SRCH_PUSH``) and the W1C register
``IRQ_STATUS`` are written as described below.

Errors
~~~~~~

An address outside the map, including the reserved threshold table at
0x800 to 0xBFF, completes with ``pslverr`` and sets ``ADDR_ERROR``. Unused
words inside a UE record (offsets 0x14 to 0x1C), the words 0x124 to 0x13C and
0x174 to 0x17C are outside the map. A push to a queue whose count (as reported
by hps_slot) is ``QueueDepth`` completes with ``pslverr``, queues nothing and
sets ``PUSH_FULL``. Writes to read-only registers complete without error and
change nothing.

Configuration banks and commit
------------------------------

The shadow bank holds eight UE records, written by the host at 0x400. The
active banks 0 and 1 hold eight records each and are selected by epoch parity.
The host reads the active bank of the epoch in force at 0x600. hps_slot reads
any record of either bank through ``cfg_gen`` and ``cfg_srch``, combinationally
in the same cycle.

A write to ``COMMIT`` loads ``TARGET`` (under ``pstrb``) and arms the commit,
whatever the byte enables. A second write replaces the target. The commit
applies in the begin cycle of a slot (``host.begin_valid``, the cycle after
the strobe, see the hps_slot note) when

.. code-block:: none

   armed & (signed 16-bit (begin_slot - TARGET) >= 0)

In that cycle the shadow bank is copied into the active bank of parity
epoch + 1, the epoch counter increments and the arming clears. A commit whose
``begin_slot`` differs from ``TARGET`` is late and sets ``LATE_COMMIT``.
Because the copy falls inside the strobe hold, no host write can meet it: a
shadow or ``COMMIT`` write that arrives with the strobe completes after the
copy and belongs to the next epoch.

``SLOT_LOAD`` holds ``VALUE`` and ``ARM``. hps_slot takes the armed value at
the next strobe and pulses ``slot_load_taken`` in the strobe cycle, which
clears ``ARM``.

Staging and push
----------------

The eight generate and twelve search staging words are plain read-write
words. They read back exactly as written, including bits that no field uses.
The descriptors on ``host.gen_push_desc`` and ``host.srch_push_desc`` are
unpacked from them combinationally, with the layouts of the Interface note.
Payload bits above bit 139 are dropped, and an AL count above 8 is passed as 8.

A write to ``GEN_PUSH`` or ``SRCH_PUSH`` raises the matching push request when
the queue is not full. The data written is ignored. hps_slot stamps the job
and gives it its sequence number, and ``SEQUENCE`` shows the next sequence
number of each queue.

Status, counters and interrupt
------------------------------

.. list-table::
   :header-rows: 1

   * - item
     - set or counted by
   * - ``PUSH_FULL``
     - a push completing with ``pslverr``
   * - ``LLR_DROP``, ``LLR_DROP_COUNT``
     - ``csr.llr_drop`` from hps_llrbuf, one per dropped beat
   * - ``LATE_COMMIT``
     - a commit applied after its target slot
   * - ``OVERRUN``, ``OVERRUN_COUNT``
     - ``host.overrun_event`` from hps_slot, one per report with status
       OVERRUN as its header leaves the block
   * - ``LATE_COUNT``
     - ``host.late_event`` from hps_slot, one per push marked LATE
   * - ``ADDR_ERROR``
     - an access completing with ``pslverr`` to an unmapped address

The counters saturate at 2^32 - 1. A write loads the written value, and an
event in the same cycle is counted on top of it. A sticky bit set in the cycle
of a W1C write that clears it stays set, so no event is lost. ``irq`` is the OR
of ``IRQ_STATUS`` and ``IRQ_ENABLE``, from flops through two gate levels.

Reset
-----

Every register, both banks, the shadow bank, the staging words, the counters
and the arming flags are reset. ``pready`` is low while ``rst_n`` is low, and
an access whose access phase is in the first cycle after reset completes in
that cycle with reset values. An access interrupted by the reset is lost.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - function
   * - ``clk``, ``rst_n``, ``slot_strobe``
     - in
     - clock, synchronous reset, slot strobe (starts the hold)
   * - APB4 (``psel`` to ``pslverr``)
     - in, out
     - host access; ``pprot`` and ``paddr[1:0]`` are ignored
   * - ``irq``
     - out
     - level interrupt
   * - ``slot_bus``
     - sink
     - ``slot`` and ``slot_loaded`` for ``SLOT`` and ``STATUS``
   * - ``host``
     - regs
     - pushes, abort, slot load, begin cycle, epoch, queue counts, sequence
       numbers, late and overrun events
   * - ``cfg_gen``, ``cfg_srch``
     - bank
     - one UE record of the active bank of the given parity, same cycle
   * - ``csr``
     - regs
     - ``GAIN`` out, LLR drop pulses in

Decisions
---------

- The staging words keep all 32 bits. The host can read back what it wrote,
  and the unpacking is the only place where the descriptor layout lives.
- A counter write and an event in the same cycle give the written value plus
  one, and a sticky bit set by an event survives a W1C write in the same cycle.
  Either other choice loses an event that the host cannot see.
- ``OVERRUN_COUNT`` counts reports, not marks. hps_slot cannot see which jobs
  in flight downstream a strobe ends, but every job yields one report, so the
  count is exact once the reports have left.
- ``pready`` is combinational from ``slot_strobe``. Registering it would let an
  access complete in the strobe cycle, against the Interface note.

Verification
------------

``dv/unit/regs`` runs hps_regs against a register model written from the
Interface note (``regs_tb_pkg``) with a stub of the sequencer side of
``hps_host_if``. Every cycle it checks ``pready``, and on every completion
``pslverr`` and ``prdata``, plus ``irq``, ``GAIN``, the epoch, the slot-load
outputs, both snapshot ports for a random UE and parity, and every pushed
descriptor. The directed part reads every mapped word and a spread of unmapped
ones after reset, writes each read-write word with full and partial byte
enables, checks W1C, the error cases, an access meeting the strobe at each of
six offsets (read, write, push and abort), commits in time, replaced, late,
written in the strobe cycle and against a shadow write in the strobe cycle,
counter saturation and the interrupt, a reset during an access at a strobe
followed by an access in the first cycle after reset, and a reset in random
traffic.

.. code-block:: none

   verilator --binary --assert --timing -Wno-fatal -f dv/unit/regs/regs.f \
       --top-module tb -Mdir build/regs -o tb_regs
   build/regs/tb_regs +seed=1

The same file list runs in the team's simulator, whose command is kept in
``tools/``, also from a random start state of hps_regs.
