hps_regs
========

hps_regs is the APB4 slave of the block. It holds the control registers, the
shadow bank and the two active banks of UE records, the shadow table and the
two active tables of metric-stop thresholds, the epoch counter, the commit and
slot-load arming, the staging words of the two descriptors and of the UCI
payload, the counters and the interrupt. Job pushes and aborts are passed to hps_slot over
``hps_host_if``. hps_slot reads UE records from the active banks over
``cfg_gen`` and ``cfg_srch``, and hps_srch reads thresholds over
``stop_bank``. All storage is flops.

The register map, the field layout, the cycle behaviour at the port and the
outcome of colliding requests are given in the Interface note. This note
covers how the unit meets them.

Access and wait states
----------------------

We copy ``paddr``, ``pwrite``, ``pwdata`` and ``pstrb`` into request flops in
every cycle with ``psel`` high, together with the decoded area of the
address. APB4 holds them stable until the access completes, so every cycle of
the access phase sees the same request from flops. The request flops have no
reset and load in the access phase as well, because the top masks ``psel``
while the port ``rst_n`` is low. An access whose setup phase lies in a reset
cycle is then still captured before it is taken.

An access is taken in one cycle of its access phase and completes in the next:

.. code-block:: none

   take    = psel & penable & !ready_q & !hold & !push_wait & !abort_wait
             & !pay_wait
   hold    = slot_strobe | (hold_count != 0)
   ready_q <= take             (reset to 0)
   pready  = ready_q
   pslverr = error_q

``hold_count`` is loaded with ``StrobeHoldCycles`` - 1 = 3 by every strobe,
whether or not the strobe starts a slot, so no access is taken in the strobe
cycle or in the three cycles after it. ``push_wait`` and ``abort_wait`` are
high while a push or abort request is raised and hps_slot has not taken it.
hps_slot lowers its ready signals in exactly the same four cycles, so in
practice every request is taken in the cycle it is raised, and the bound
checker asserts that.

In the take cycle the writes act at the closing edge, the push or abort
request is raised towards hps_slot, and the read data are loaded into
``rdata_q``, which drives ``prdata``. ``prdata`` holds its value between
reads and is meaningful only when a read completes. ``pready`` and
``pslverr`` come straight from their flops and carry no reset gate. The unit
reset clears them at the first reset edge, and the gate with the port
``rst_n`` at the top keeps the port ``pready`` low in the reset cycles before
that.

An access therefore costs three cycles (setup, take, completion) with no
strobe nearby. Back-to-back accesses with ``psel`` held high are allowed, and
the next take can only follow a new setup phase.

Errors
~~~~~~

An address outside the map completes with ``pslverr`` and sets
``ADDR_ERROR``. Unused words inside a UE record (offsets 0x18 and 0x1C), the
words 0x124 to 0x13C and 0x174 to 0x17C, the words from 0x2D8 to 0x2FC after
the payload staging, word 3 of each K bin group of the
threshold tables and the threshold addresses with an AL code above 4 (0x940
to 0x9FF and 0xB40 to 0xBFF) are outside the map. A push to a queue whose
count (as reported by hps_slot) is ``QueueDepth`` completes with ``pslverr``,
queues nothing and sets ``PUSH_FULL``. The same happens to a ``GEN_PUSH`` of
the UCI form while ``host.pay_free`` is low. A push whose staged kind is
reserved (KIND 3 on either queue) completes with ``pslverr``, queues nothing
and sets ``ADDR_ERROR``. That refusal is judged before the queue
count, so such a push to a full queue sets ``ADDR_ERROR`` and not
``PUSH_FULL``. Writes to read-only registers complete without error and
change nothing.

Configuration banks and commit
------------------------------

The shadow bank holds eight UE records, written by the host at 0x400. The
active banks 0 and 1 hold eight records each and are selected by epoch parity.
The host reads the active bank of the epoch in force at 0x600. hps_slot reads
any record of either bank through ``cfg_gen`` and ``cfg_srch``, combinationally
in the same cycle.

The threshold tables sit beside the banks in ``hps_regs_stop``. Each holds one
16-bit threshold per AL code (0 to 4), K bin (0 to 3) and checkpoint (0 to 2),
60 in all. The shadow table is written at 0x800 and the active table of the
epoch in force is read at 0xA00. Both the shadow table and the two active
tables reset to ``StopReset``. hps_srch presents ``parity``, ``al`` and
``k_bin`` on ``stop_bank`` and gets the three thresholds of that row of the
active table of that parity one cycle later, from flops. AL codes 5 to 7 read
as ``StopOff`` (0xFFFF), which never fires.

A write to ``COMMIT`` loads ``TARGET`` (under ``pstrb``) and arms the commit,
whatever the byte enables. A second write replaces the target. The commit
applies in the begin cycle of a slot (``host.begin_valid``, the cycle after
the strobe, see the hps_slot note) when

.. code-block:: none

   armed & (signed 16-bit (begin_slot - TARGET) >= 0)

In that cycle the shadow bank and the shadow table are copied into the active
bank and table of parity epoch + 1, the epoch counter increments and the
arming clears. A commit whose ``begin_slot`` differs from ``TARGET`` is late
and sets ``LATE_COMMIT``. Because the copy falls inside the strobe hold, no
access is taken in the copy cycle: a shadow or ``COMMIT`` write whose access
phase starts with the strobe is taken after the copy and belongs to the next
epoch. Note that the copy reads the shadow flops before the closing edge, so a
write in the copy cycle would land after it in any case.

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

A write to ``GEN_PUSH`` or ``SRCH_PUSH`` raises the matching push request in
its take cycle when the queue is not full. The data written is ignored.
hps_slot stamps the job and gives it its sequence number, and ``SEQUENCE``
shows the next sequence number of each queue.

UCI jobs
~~~~~~~~

``GEN_DESC7[31:30]`` (KIND) selects the form in which ``hps_regs_stage``
unpacks the generate descriptor. The UCI form takes A from word 5 bits 26:16 and E, UE and
W from word 6, and leaves the payload, RNTI, AL and CCE fields zero. The PDCCH
form leaves ``e`` and ``llr_word`` zero and widens its 8-bit A. ``pay_entry``
is always zero here, because hps_slot fills it in at the push.

The 54 payload words at 0x200 are plain read-write words like the other
staging words, and all 1,728 bits go to hps_slot on ``host.uci_payload``.
hps_slot copies them into a payload entry in the 27 cycles after a UCI push
and holds ``host.pay_busy`` high meanwhile. We add one more wait term to the
take:

.. code-block:: none

   pay_wait = request & write & host.pay_busy &
              (payload word | (GEN_PUSH & staged KIND = 2))

A payload write or UCI push met by a copy waits with ``pready`` low and is
judged once the copy has ended, so a push always copies the words as they
stood when it was taken. Other accesses, PDCCH pushes included, do not wait.
``host.pay_free`` comes from a flop in hps_slot and shows whether an entry is
free in the take cycle. An entry that hps_dci frees in that cycle is not seen.

``SRCH_DESC0[31:30]`` selects the form of the search descriptor in the same
way. The UCI decode form takes slot and UE from word 0, A and E from word 1
(bits 10:0 and 29:16) and W from word 2 (bits 10:0), and leaves the counts
and CCE starts zero. The PDCCH form leaves ``a``, ``e`` and ``llr_word``
zero. A UCI decode push is judged like a PDCCH search push, by the queue
count alone. It does not look at ``pay_free`` or ``pay_busy``, and we leave
every INVALID check to the search controller, which sees the job's UE
record.

PBCH jobs
~~~~~~~~~

The PBCH generate form (KIND 1) takes the MIB from word 0 bits 23:0, SFN4,
HRF, SSB, KSSB and LMAX from word 5 above the slot, and CELL and W from word
6, into ``gen_desc.pbch`` and ``gen_desc.llr_word``. The UE, payload, A,
RNTI, AL, CCE and E fields stay zero, and the PDCCH and UCI forms leave
``pbch`` zero. SNR and the three flags of word 7 are common to every form. A
PBCH generate push is judged like a PDCCH push, by the queue count alone,
and neither needs a payload entry nor waits for a copy. hps_regs checks none
of its fields. The INVALID rules of the form are applied by hps_slot.

The PBCH decode form takes CELL, LMAX and MASK from word 1 and W from word 2
into ``srch_desc.pbch`` and ``srch_desc.llr_word``, with the UE, counts and
CCE starts zero. The form is unpacked on ``host.srch_push_desc`` as the
others are, and its push is taken under the full-queue rule alone.

A staged KIND 3 unpacks in the PDCCH form and carries the kind as written,
which no push lets through.

The UE record has a sixth word, ``UE_UCI`` at offset 0x14, with ``uci_rnti``
and ``uci_nid`` of ``ue_cfg_t``. It lives in the shadow bank and both active
banks like the other five words, is copied by a commit and travels with the
job snapshot.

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
     - an access completing with ``pslverr`` to an unmapped address, or a
       push of a kind that is refused
   * - ``TABLE_FULL``, ``TABLE_FULL_COUNT``
     - ``host.table_full_event`` from hps_slot, one per search report with
       TABLE_FULL set as its header leaves the block
   * - ``HITS_DROPPED``, ``HITS_DROPPED_COUNT``
     - ``host.hits_dropped_event`` from hps_slot, one per search report with
       HITS_DROPPED set as its header leaves the block

The counters saturate at 2^32 - 1. A write loads the written value, and an
event in the same cycle is counted on top of it. A sticky bit set in the cycle
of a W1C write that clears it stays set, so no event is lost. ``irq`` is the OR
of ``IRQ_STATUS`` masked by ``IRQ_ENABLE``, from flops through two gate
levels. The bound checker asserts that a status bit falls only in the
completion cycle of a write to ``IRQ_STATUS`` with that bit set.

Each counter computes its increment and the increment of the merged write
value from flops, with their saturation tests. The write enable and the event
input then only pick one of four values, and ``rst_n`` gates the result last.

The three report events are decoded from the header beat at the output of
the report merge in hps_slot, in the cycle it transfers. A header with both
flags set pulses both events in that cycle.

Timing
------

Every path from ``paddr``, ``pwrite``, ``pwdata`` and ``pstrb`` ends at the
request flops, and ``prdata`` comes straight from ``rdata_q``. The read
multiplexer runs from the request flops to ``rdata_q`` within the unit.
``slot_strobe`` reaches the take logic, the request outputs and the write
enables, but no longer ``pready``.

A few paths still cross the unit from port to port, each for a reason:

- ``psel``, ``penable``, ``slot_strobe``, the queue counts, ``pay_free``,
  ``pay_busy`` and the ready inputs reach the push and abort requests,
  because hps_slot must see a request in its take cycle.
- ``cfg_gen.ue`` and ``cfg_srch.ue`` with their parity reach ``cfg``, because
  the snapshot read is defined as same-cycle.

The report events are not registered. ``m_axis_rpt_tready`` reaches the
``OVERRUN``, ``TABLE_FULL`` and ``HITS_DROPPED`` status bits and their counters
through the header decode of the merge and the last select of each counter.
Registering the events would move each count one cycle behind its header, and
the Interface note counts a report in the cycle its header leaves.

Reset
-----

Every register, both UE banks, the shadow bank, the three threshold tables,
the staging words, the counters, the arming flags, ``ready_q``, ``error_q``
and ``rdata_q`` are reset. The request flops and the threshold output flops
of ``stop_bank`` are not, because they are reloaded before they are used.
``pready`` is low from the first reset edge until the second cycle after
reset. An access whose access phase starts in or before the first cycle after
reset is taken there with reset values and completes in the second cycle,
which is R + 3 at the port. An access interrupted by the reset is lost, and
whatever it did in its take cycle is cleared.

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
       numbers, late, overrun and report flag events
   * - ``cfg_gen``, ``cfg_srch``
     - bank
     - one UE record of the active bank of the given parity, same cycle
   * - ``stop_bank``
     - bank
     - three thresholds of one row of the active table of the given parity,
       one cycle after the address
   * - ``csr``
     - regs
     - ``GAIN`` out, LLR drop pulses in

Decisions
---------

- ``pready``, ``pslverr`` and ``prdata`` come from flops, with one wait state
  on every access. A combinational ``pready`` put ``slot_strobe`` and the
  whole address decode and read multiplexer in front of the APB outputs,
  which did not fit the port budget at 600 MHz.
- The take cycle, not the completion cycle, is where an access is judged. A
  registered ``pready`` cannot see a strobe in the cycle it rises, so an
  access taken in the cycle before a strobe completes in the strobe cycle and
  is judged before it. Accesses whose access phase starts in strobe
  processing keep their old outcome and are judged after it.
- The request is captured in the setup phase instead of the first access
  cycle, which keeps the take at the first access cycle and the wait at one
  cycle.
- The staging words keep all 32 bits. The host can read back what it wrote,
  and the unpacking is the only place where the descriptor layout lives.
- A counter write and an event in the same cycle give the written value plus
  one, and a sticky bit set by an event survives a W1C write in the same cycle.
  Either other choice loses an event that the host cannot see.
- ``OVERRUN_COUNT`` counts reports, not marks. hps_slot cannot see which jobs
  in flight downstream a strobe ends, but every job yields one report, so the
  count is exact once the reports have left.
- ``TABLE_FULL_COUNT`` and ``HITS_DROPPED_COUNT`` are taken at the report port
  for the same reason. A job's flags can still be dropped by a kill before its
  header is built, and only the header that leaves tells what the host sees.
- The threshold read for hps_srch is registered. The search controller
  presents the row one cycle before it needs it, and the registered read keeps
  the 20-row multiplexer of each table off its paths.

Verification
------------

``dv/unit/regs`` runs hps_regs against a register model written from the
Interface note (``regs_tb_pkg``) with a stub of the sequencer side of
``hps_host_if``. The monitor takes an access where the Interface note says it
is taken and checks ``pready`` in every cycle, ``pslverr`` and ``prdata`` on
every completion, and the push and abort requests in the take cycle. In every
cycle it also checks ``irq``, ``GAIN``, the epoch, the slot-load outputs, both
snapshot ports for a random UE and parity, and the threshold port one cycle
after a random row and parity. Both unpacked descriptors are checked in
every cycle, not only at a push, so the PBCH decode form, which is never
pushed, is checked too.

The directed part covers:

- reads of every mapped word and a spread of unmapped ones after reset, and
  writes of each read-write word with full and partial byte enables,
  threshold words included;
- W1C, the error cases and the unlisted words of the threshold range;
- an access whose first access cycle lies from two cycles before to five
  cycles after a strobe (read, write, push, abort and threshold write), with
  the completion cycle checked against the table of the Interface note;
- commits in time, replaced, late and written in the strobe cycle, a UE write
  in the strobe cycle, and threshold writes taken in the cycle before the
  strobe, in the strobe cycle and in the copy cycle, each checked against the
  active table it must or must not reach;
- sweeps of every row and parity of the threshold port after each commit;
- counter saturation and the interrupt;
- the ``TABLE_FULL`` and ``HITS_DROPPED`` counters and status bits: counting,
  both flags in one cycle, W1C of one bit, the enable of each bit on its own,
  write-load under byte enables, saturation, a counter write in the cycle of
  its own event and of the other event, and a W1C write in the cycle of an
  event;
- a reset in the wait states of an access held by a strobe, a reset in the
  completion cycle of a taken write, and an access whose setup phase lies in
  the last reset cycle and whose access phase starts in the first cycle after
  it;
- the payload words read back under byte enables, both descriptor forms
  with junk in the unused bits, a UCI push with and without a free entry and
  to a full queue, a PDCCH push without a free entry, payload writes, UCI
  pushes, descriptor writes and PDCCH pushes met by a copy (only the first
  two wait), a copy that ends in the strobe hold, UCI decode pushes with
  junk in the unused bits, without a free entry, during a copy and to a
  full queue,
  ``UE_UCI`` through a commit to both snapshot ports, and a payload read in
  the first access after reset;
- both PBCH forms with every unused bit set and their staging words read
  back, a PBCH generate push without a free payload entry and during a copy
  (neither refused nor held) and to a full queue, a PBCH decode push taken
  with room and refused with ``PUSH_FULL`` alone without, and pushes of
  KIND 3 on both queues, with and without room in the queue, each refused
  with ``ADDR_ERROR`` alone;
- random traffic with strobes, events, payload writes, pushes of every kind
  on both queues and random ``pay_free`` and ``pay_busy``, and a reset in
  random traffic. The test fails with fewer than 10 PBCH generate pushes, 2
  PBCH decode pushes or 20 refused pushes.

The model checks ``host.uci_payload`` against the staging words in every
cycle. The bound port checker asserts that a UCI push is raised only with a
free entry and no copy, and that a payload write completes only if it was
taken outside a copy. The inner checker asserts that a pushed descriptor
carries the fields of its own form only and that no push of a refused kind
is raised.

.. code-block:: none

   make test UNIT=regs

The same file list runs in Verilator and in the team's simulator, the latter
from a random start state of hps_regs.
