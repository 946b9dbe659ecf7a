Interface
=========

The block has one clock, one synchronous active-low reset, a slot strobe, an
APB4 slave for control and job pushes, one AXI4-Stream input for receive LLRs
and two AXI4-Stream outputs, one for generated symbols and one for reports.
Every port is sampled and driven on the rising edge of ``clk``. Widths and
register offsets are named in ``hps_pkg``, and the C header ``sw/hps_regs.h``
carries the same offsets and fields for host software.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 6 10 60

   * - port
     - dir
     - width
     - function
   * - ``clk``
     - in
     - 1
     - 600 MHz clock
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``slot_strobe``
     - in
     - 1
     - one-cycle pulse at each slot boundary, at least 64 cycles apart
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``paddr``
     - in
     - 12
     - byte address, bits 1:0 ignored
   * - ``pwdata``, ``prdata``
     - in, out
     - 32
     - write and read data
   * - ``pstrb``
     - in
     - 4
     - byte enables for read-write registers
   * - ``pprot``
     - in
     - 3
     - ignored
   * - ``pready``
     - out
     - 1
     - low inserts wait states
   * - ``pslverr``
     - out
     - 1
     - error, valid with ``pready``
   * - ``s_axis_llr_tvalid``, ``s_axis_llr_tready``, ``s_axis_llr_tlast``
     - in, out, in
     - 1
     - receive LLR stream handshake and packet end
   * - ``s_axis_llr_tdata``
     - in
     - 32
     - four 6-bit signed LLRs, LLR j in bits 8j+5..8j; positive means
       bit 0, and -32 is taken as it is
   * - ``s_axis_llr_tuser``
     - in
     - 17
     - bits 15:0 slot number of the packet, bit 16 first beat
   * - ``m_axis_sym_tvalid``, ``m_axis_sym_tready``, ``m_axis_sym_tlast``
     - out, in, out
     - 1
     - symbol stream handshake and packet end
   * - ``m_axis_sym_tdata``
     - out
     - 32
     - bits 15:0 I, bits 31:16 Q, signed
   * - ``m_axis_sym_tuser``
     - out
     - 9
     - bits 7:0 job sequence number, bit 8 truncated
   * - ``m_axis_rpt_tvalid``, ``m_axis_rpt_tready``, ``m_axis_rpt_tlast``
     - out, in, out
     - 1
     - report stream handshake and packet end
   * - ``m_axis_rpt_tdata``
     - out
     - 64
     - report beat
   * - ``irq``
     - out
     - 1
     - level, OR of the enabled sticky bits of ``IRQ_STATUS``, within 8
       cycles of the event or write that changes them

All three streams follow AXI4-Stream: a beat transfers in a cycle where
``tvalid`` and ``tready`` are both high, and once ``tvalid`` is high it stays
high with ``tdata``, ``tuser`` and ``tlast`` unchanged until the beat
transfers. ``tkeep`` and ``tstrb`` are not used; every beat is full.

Reset
-----

``rst_n`` resets every piece of control state: the queues, the slot counter
and its loaded flag, the epoch counter, both configuration banks and the
shadow bank, staging registers, counters, sticky status, the decode table,
the hit memory pointers, both cores, the LLR valid bits and the stream
framing state. RAM contents are not reset. The queue pointers make stale
descriptors invisible, and a word of the LLR banks whose valid bit is clear
reads as four zero LLRs. Zero LLRs can never pass a PDCCH check, because the
24 leading ones of its CRC make the all-zero word no codeword, but the CRCs
of UCI and PBCH start from zero and would pass them. A UCI block or PBCH
decode that reads any word whose valid bit is clear therefore fails with an
LLRs-missing flag in its report (see UCI jobs and PBCH jobs).

The port is registered once at the top and then once more for each unit, so
the units see the reset two cycles after the port. In the cycle numbers
below, F is the first cycle in which ``rst_n`` is sampled low and R the first
cycle in which it is sampled high again.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - rule
     - cycles
   * - shortest reset
     - ``rst_n`` must stay low for at least three cycles (F to F + 2)
   * - ports quiet
     - from F to R + 2 no port accepts or offers a transfer: ``pready``,
       ``s_axis_llr_tready``, ``m_axis_sym_tvalid`` and ``m_axis_rpt_tvalid``
       are low, ``s_axis_llr_tvalid`` and both output ``tready`` are ignored,
       and ``psel`` is ignored up to R + 1
   * - other outputs
     - ``irq`` and ``prdata`` take their reset values from F + 3 at the
       latest; an output ``tlast`` is low whenever its ``tvalid`` is low;
       ``tdata`` and ``tuser`` are not reset and carry no meaning while
       ``tvalid`` is low
   * - first APB access
     - an access whose access phase starts at or before R + 2 is taken in
       R + 2 and completes in R + 3, with reset values, unless a strobe in
       R + 2 holds it (see Slot timeline); its setup phase may lie in a reset
       cycle
   * - first LLR beat
     - ``s_axis_llr_tready`` is first high in R + 3 (the beat is dropped
       until a first beat, see below)
   * - strobes
     - a strobe from F to R + 1 is ignored; strobes are also ignored until
       ``SLOT_LOAD`` has been written, which cannot complete before R + 3

A reset in the middle of a packet ends that packet without ``tlast``; the
sink must discard it. Jobs in the queues and in flight at a reset produce no
report. The reset is the only way a job ends without one.

Slot timeline
-------------

A slot is 75,000 cycles at 600 MHz. Slots are numbered modulo 2^16, and
"before" and "after" compare slot numbers by their signed 16-bit difference.

After reset no slot runs and strobes are ignored until the host has written
``SLOT_LOAD`` with its ARM bit. The next strobe then loads the slot counter with
``SLOT_LOAD.VALUE`` and starts that slot. Every later strobe starts the next
slot, unless ``SLOT_LOAD`` is armed again, in which case that strobe loads the
new value instead of counting. A reload moves only the counter, so host
software makes it with no job queued or in flight. Loading lets the block follow a source that kept
running across a reset.

The strobe that begins slot s does, in this order, in the cycles of strobe
processing:

1. The slot counter becomes s. An armed commit whose target is s or earlier
   applies: the shadow bank is copied into the active bank of parity epoch + 1
   and the epoch counter increments. The epoch now in force is the epoch of
   slot s.
2. Generate jobs of slot s - 1 and search jobs of slot s - 2 that are still
   queued or in flight end with status OVERRUN.
3. Queued jobs tagged s that have not ended take the epoch of slot s.
4. Bank s mod 2 has its valid bits cleared. It becomes the fill bank of slot s.
   Bank (s - 1) mod 2 is sealed and becomes the search bank of slot s - 1.
5. The generate window of slot s and the search window of slot s - 1 open.

Strobe processing takes ``StrobeHoldCycles`` (4) cycles, counted from the
strobe cycle as cycle 0. In cycle 1 an armed commit copies the shadow bank and
the overrun kill goes out to the pipelines. In cycle 2 the queued entries are
marked and restamped. In cycle 3 the new slot starts: ``SLOT`` and the fill
bank change and the new fill bank's valid bits clear. No job is dispatched
or pushed in cycles 0 to 3.

The register file takes an APB access in one cycle of its access phase and
completes it in the next, with ``pready`` from a flop, so every access has at
least one wait state. Writes, pushes and aborts act at the end of the take
cycle, and a read returns the values of the take cycle. No access is taken in
cycles 0 to 3 of strobe processing, so an access is taken in its first access
cycle or, if that falls in cycles 0 to 3, in cycle 4:

.. list-table:: APB access near the strobe of cycle 0
   :header-rows: 1

   * - first access cycle
     - taken in
     - completes in
     - judged against
   * - t, up to -1
     - t
     - t + 1
     - old slot and epoch
   * - 0 to 3
     - 4
     - 5
     - new slot and epoch
   * - t, from 4
     - t
     - t + 1
     - new slot and epoch

An access taken in cycle -1 therefore completes in the strobe cycle, and no
access completes in cycles 1 to 4. A push or abort is raised towards the slot
sequencer in its take cycle.

.. list-table:: Windows
   :header-rows: 1

   * - job or data tagged s
     - runs during
     - reads or writes
   * - generate job
     - slot s
     - symbols out, loopback LLRs into bank s mod 2
   * - LLR packet
     - slot s
     - bank s mod 2
   * - search job
     - slot s + 1
     - bank s mod 2, configuration of epoch(s)

A job whose window has not opened blocks its queue. Host software pushes jobs
of one queue in slot order.

Epochs
------

Each slot carries the epoch in force after its starting strobe. A job that
runs carries the epoch of its own slot: a generate or search job tagged s
reports epoch(s) and runs with the active bank of that epoch's parity. A job
that ends before its slot starts (LATE, or ABORTED while it waited) reports
the epoch it was stamped with at the push. An ABORTED job does so whether or
not its token has left the queue when the strobe of its slot lands. A LATE
job is stamped with the current epoch at the push. Jobs pushed before the
first slot load wait with the current epoch; the first slot start marks
those whose window has already closed as OVERRUN. A job pushed for a slot
that has already started (the current slot, or for a search job the previous
slot) takes that slot's epoch at the push. A search job tagged the slot
before the first loaded slot, which never starts, keeps epoch 0, the epoch
in force before the first load. Any other job takes the current epoch at the
push and, unless it has ended by then, is restamped by the strobe that begins
its slot.

At dispatch the job's whole UE record is read from the active bank of its
epoch's parity in one cycle and travels with the job. After dispatch only the
metric-stop thresholds are read from the register file, by the job's epoch
parity, when the search controller hands a decode to code construction. A
hand-off that meets the commit copy of the strobe that closes its window
belongs to a decode that the same strobe flushes with status OVERRUN, so its
thresholds are never used, and a job never mixes fields of two epochs. The bank
overwritten by a commit last served an epoch whose search window has closed at
or before that strobe.

Register map
------------

All registers are 32 bits wide. Read-write registers honour ``pstrb``, and
the W1C write of ``IRQ_STATUS`` clears only bits in enabled byte lanes. A
write to ``COMMIT``, ``ABORT`` or a push register acts whatever its ``pstrb``.
Staging words read back all 32 bits as written. Outside the staging words,
bits that a register or UE record word does not list read as zero.
Write-only registers read as zero. An access to an address not listed
completes with ``pslverr`` and sets ``IRQ_STATUS.ADDR_ERROR``. Writes to
read-only registers are ignored without error.

A counter written in the same cycle as one of its events takes the written
value plus one, and a sticky status bit set in the same cycle as a write that
clears it stays set. An event falls in the take cycle of the access for
``LATE_COUNT``, ``PUSH_FULL`` and ``ADDR_ERROR``, in the cycle the report
header transfers for ``OVERRUN``, ``TABLE_FULL`` and ``HITS_DROPPED`` and
their counters, and in the cycle after the beat is handled for
``LLR_DROP_COUNT`` and ``LLR_DROP``.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 12 52

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x48505301
     - block identifier
   * - 0x004
     - ``STATUS``
     - RO
     - 0
     - 6:0 GEN_COUNT (generate jobs in the queue, a job waiting for its
       window included, not counting the dispatch stages), 14:8 SRCH_COUNT,
       16 COMMIT_ARMED, 17 SLOT_LOADED, 18 SLOT_LOAD_ARMED
   * - 0x008
     - ``IRQ_STATUS``
     - W1C
     - 0
     - 0 PUSH_FULL, 1 LLR_DROP, 2 LATE_COMMIT (set when a commit applies
       at a strobe that starts a slot after its target), 3 OVERRUN (set as
       an OVERRUN report's header leaves, like ``OVERRUN_COUNT``),
       4 ADDR_ERROR,
       5 TABLE_FULL and 6 HITS_DROPPED (each set as the header of a search
       report with that flag leaves, like its counter)
   * - 0x00C
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bits as ``IRQ_STATUS``
   * - 0x010
     - ``SLOT``
     - RO
     - 0
     - 15:0 current slot (0 until loaded)
   * - 0x014
     - ``SLOT_LOAD``
     - RW
     - 0
     - 15:0 VALUE, 31 ARM (cleared by hardware when the value is loaded)
   * - 0x018
     - ``EPOCH``
     - RO
     - 0
     - 15:0 epoch in force
   * - 0x01C
     - ``COMMIT``
     - RW
     - 0
     - 15:0 TARGET slot; a write arms a commit, 31 ARMED (read only, cleared
       when the commit applies)
   * - 0x020
     - ``ABORT``
     - WO
     - 0
     - 15:0 slot to abort; each write aborts once
   * - 0x024
     - ``GAIN``
     - RW
     - 0x00F8
     - 15:0 LLR quantizer gain, taken by a generate job when its first
       symbol enters the channel unit; a write made while a job is between
       dispatch and that point may reach it or not, so host software
       changes ``GAIN`` only while no generate job is in flight
   * - 0x028
     - ``LLR_DROP_COUNT``
     - RW
     - 0
     - 31:0 dropped LLR beats, saturating; a write loads the value
   * - 0x02C
     - ``OVERRUN_COUNT``
     - RW
     - 0
     - 31:0 OVERRUN reports sent, counted as their header leaves; saturating;
       a write loads the value
   * - 0x030
     - ``LATE_COUNT``
     - RW
     - 0
     - 31:0 jobs marked LATE at the push, saturating; a write loads the value
   * - 0x034
     - ``SEQUENCE``
     - RO
     - 0
     - 7:0 sequence number of the next generate push, 15:8 of the next search
       push
   * - 0x038
     - ``TABLE_FULL_COUNT``
     - RW
     - 0
     - 31:0 search reports sent with TABLE_FULL set, counted as their header
       leaves; saturating; a write loads the value
   * - 0x03C
     - ``HITS_DROPPED_COUNT``
     - RW
     - 0
     - 31:0 search reports sent with HITS_DROPPED set, counted as their header
       leaves; saturating; a write loads the value
   * - 0x100 to 0x11C
     - ``GEN_DESC0`` to ``GEN_DESC7``
     - RW
     - 0
     - generate descriptor staging, see below
   * - 0x120
     - ``GEN_PUSH``
     - WO
     - 
     - a write pushes the staged generate descriptor
   * - 0x140 to 0x16C
     - ``SRCH_DESC0`` to ``SRCH_DESC11``
     - RW
     - 0
     - search descriptor staging, see below
   * - 0x170
     - ``SRCH_PUSH``
     - WO
     - 
     - a write pushes the staged search descriptor
   * - 0x200 to 0x2D4
     - ``UCI_PAYLOAD0`` to ``UCI_PAYLOAD53``
     - RW
     - 0
     - UCI payload staging, see UCI payloads
   * - 0x400 + 0x20 u
     - shadow UE u record, six words
     - RW
     - 0
     - u = 0..7, see below
   * - 0x600 + 0x20 u
     - active UE u record, six words
     - RO
     - 0
     - the active bank of the epoch in force
   * - 0x800 + 0x40 a + 0x10 b + 4 c
     - shadow metric-stop threshold
     - RW
     - see below
     - 15:0 threshold on the full metric for AL code a (0..4), K bin b
       (0..3) and checkpoint c (0..2); 0xFFFF never fires
   * - 0xA00 + 0x40 a + 0x10 b + 4 c
     - active metric-stop threshold
     - RO
     - see below
     - the active bank of the epoch in force

UE record, at offsets 0x00 to 0x14 of a record:

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - fields
   * - 0x00
     - ``UE_CTRL``
     - 0 VALID, 7:4 RNTI_VALID (one bit per RNTI), 25:16 N_ID
   * - 0x04
     - ``UE_NRNTI``
     - 15:0 n_RNTI for scrambling (zero for a common search space)
   * - 0x08
     - ``UE_RNTI01``
     - 15:0 RNTI 0, 31:16 RNTI 1
   * - 0x0C
     - ``UE_RNTI23``
     - 15:0 RNTI 2, 31:16 RNTI 3
   * - 0x10
     - ``UE_SIZES``
     - 7:0 SIZE0, 15:8 SIZE1 (payload bits A; zero means unused)
   * - 0x14
     - ``UE_UCI``
     - 15:0 UCI_RNTI (the C-RNTI n_RNTI of UCI scrambling), 25:16 UCI_NID
       (n_ID of UCI scrambling, 0 to 1,023)

The UCI word is part of the record and is committed with it. UCI jobs
scramble with c_init = UCI_RNTI x 2^15 + UCI_NID (TS 38.211, 6.3.2.5.1 and
6.3.2.6.1), never with ``UE_NRNTI`` and ``N_ID``, which serve PDCCH only.

The metric-stop thresholds are part of the committed configuration and
follow the same rules as the UE records: the host writes the shadow table, a
commit copies it into the active bank of the next epoch together with the UE
records, and a write in the cycle of the copy belongs to the next epoch.
Word 3 of each K bin group and the addresses from 0x940 to 0x9FF and from
0xB40 to 0xBFF are not listed and answer with ``pslverr``. K bins are K = 36
to 63, 64 to 95, 96 to 127 and 128 to 164. The reset values, in both the
shadow table and the active banks, are set for the accuracy point with
``GAIN`` = round(4 x 65536 / sigma) (List decoder study, Metric stop):

.. list-table:: Reset thresholds, checkpoints 0, 1, 2
   :header-rows: 1

   * - AL code
     - bin 0
     - bin 1
     - bin 2
     - bin 3
   * - 0 (AL 1)
     - 50, 69, 69
     - 35, 36, 36
     - 12, 13, 13
     - 0xFFFF, 0xFFFF, 0xFFFF
   * - 1 (AL 2)
     - 159, 174, 191
     - 121, 125, 133
     - 75, 76, 76
     - 54, 56, 57
   * - 2 (AL 4)
     - 427, 451, 471
     - 309, 365, 379
     - 259, 259, 297
     - 216, 229, 250
   * - 3 (AL 8)
     - 658, 681, 710
     - 509, 590, 613
     - 438, 438, 490
     - 370, 388, 415
   * - 4 (AL 16)
     - 943, 968, 1007
     - 743, 872, 897
     - 633, 633, 705
     - 529, 552, 596

A decode takes the thresholds of its epoch's active bank when the search
controller hands it to code construction. Every consumer of a decode belongs
to the same search window and so to the same slot and epoch, and a decode
never mixes two tables.

Generate descriptor
-------------------

.. list-table::
   :header-rows: 1

   * - word
     - fields
   * - 0 to 4
     - payload, a 160-bit little-endian number whose low A bits are the DCI
       (payload bit a_0, the first into the CRC, is bit A - 1); bits above A
       are ignored
   * - 5
     - 15:0 SLOT, 23:16 A
   * - 6
     - 15:0 RNTI (CRC mask), 18:16 UE, 21:19 AL code (AL = 2^code, 0 to 4),
       28:22 CCE (first CCE)
   * - 7
     - 15:0 SNR in 0.01 dB (signed, clamped to -20.00 to +80.00 dB), 16
       NOISE_OFF, 17 LOOPBACK, 18 SYM_OUT, 31:30 KIND (0 PDCCH, 1 PBCH,
       2 UCI)

This table is the PDCCH form (KIND 0). The UCI and PBCH forms are given
under UCI jobs and PBCH jobs. A ``GEN_PUSH`` or ``SRCH_PUSH`` whose staged
KIND is 3 completes with ``pslverr``, queues nothing and sets
``IRQ_STATUS.ADDR_ERROR``.

A generate job is INVALID when its UE is not valid in the job's epoch, A is
outside 12 to 140, the AL code is above 4, K = A + 24 exceeds E = 108 AL, or
CCE + AL exceeds 75.

Search descriptor
-----------------

.. list-table::
   :header-rows: 1

   * - word
     - fields
   * - 0
     - 15:0 SLOT, 18:16 UE
   * - 1
     - 3:0 count of AL 1 starts, 7:4 AL 2, 11:8 AL 4, 15:12 AL 8, 19:16 AL 16
       (0 to 8 each; larger counts are taken as 8)
   * - 2 + 2 c + w
     - CCE starts of AL code c: start i is in bits 8(i mod 4)+6..8(i mod 4) of
       word 2 + 2c + i div 4

Word 0 bits 31:30 are KIND (0 PDCCH, 1 PBCH, 2 UCI). This table is the
PDCCH form, and the UCI and PBCH decode forms are given under UCI jobs and
PBCH jobs. In the generate and search descriptors, bits that a descriptor
table does not list are ignored.

A search job is INVALID when its UE is not valid in the job's epoch.

Its candidates are enumerated in the order AL code 0 to 4, start index 0 to
count - 1, size index 0 and 1. A candidate is skipped and the report's
SKIPPED flag set when its CCE + AL exceeds 75, its size is zero or outside 12
to 140, or A + 24 exceeds 108 AL. SIZE1 equal to SIZE0 is ignored without a
flag. A candidate names the same decode as every other candidate of the
window with the same AL, CCE, A and c_init, and that decode runs once.

UCI jobs
--------

A UCI job codes uplink control information as TS 38.212, 6.3.1 describes it
for PUCCH formats 2, 3 and 4: a UCI generate job turns a payload of A bits
into E coded bits, QPSK symbols and, in loopback, LLRs, and a UCI decode job
turns E LLRs of the receive buffer back into the payload. Both use the same
queues, slots, epochs, abort, overrun, late and report-order rules as PDCCH
jobs. The kind bit of the descriptor selects the mode.

The coding follows TS 38.212 with these values:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - item
     - rule
   * - payload A
     - 12 to 1,706 bits
   * - code blocks
     - two when A >= 1,013, or when A >= 360 and E >= 1,088; otherwise one.
       With two blocks A' = 2 ceil(A / 2), block 0 starts with one zero filler
       bit when A is odd, and each block carries A' / 2 bits of it
       (TS 38.212, 5.2.1)
   * - CRC
     - CRC6 for A 12 to 19, CRC11 for A of 20 or more, per block, zero
       initial register, no RNTI mask and no CRC interleaving; K_r = A' / C + L
   * - parity-check bits
     - n_PC = 3 for A 12 to 19 and 0 otherwise; n_PC^wm = 1 when
       E_r - K_r + 3 > 192 and n_PC = 3 (TS 38.212, 5.3.1.2 and 6.3.1.3.1)
   * - E
     - even, 18 to 8,192; E_r = E / C
   * - code
     - N from K_r and E_r with n_max = 10 (TS 38.212, 5.3.1), so N is 32 to
       1,024; no input interleaving
   * - rate matching
     - sub-block interleaving, bit selection and the coded-bit interleaver of
       TS 38.212, 5.4.1, with I_BIL = 1, per block; block 0's E_r bits then
       block 1's
   * - scrambling
     - Gold sequence from c_init = UCI_RNTI x 2^15 + UCI_NID of the UE
       record, over the job's E bits in order, block 0 then block 1
   * - LLRs
     - bit j of the job (0 to E - 1) is LLR 4W + j of the bank, for the start
       word W of the descriptor; a symbol carries bits 2i and 2i + 1, so with
       E_r odd one symbol carries the last bit of block 0 and the first of
       block 1

A UCI generate job with SYM_OUT sends E / 2 symbols in one packet, framed as
for PDCCH. In loopback it writes bank words W to W + ceil(E / 4) - 1, and
when E is not a multiple of 4 the two LLRs after the job's last one in its
last word are written as zero. An aborted or overrun UCI loopback job clears
the valid bits of those words, as a PDCCH job clears its CCE range.

Generate descriptor, UCI form
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - word
     - fields
   * - 0 to 4
     - ignored
   * - 5
     - 15:0 SLOT, 26:16 A
   * - 6
     - 13:0 E, 18:16 UE, 29:19 W (start word of the loopback LLRs)
   * - 7
     - 15:0 SNR, 16 NOISE_OFF, 17 LOOPBACK, 18 SYM_OUT as in the PDCCH form,
       31:30 KIND = 2

The payload is not in the descriptor. It is staged in ``UCI_PAYLOAD0`` to
``UCI_PAYLOAD53`` as a 1,728-bit little-endian number whose low A bits are
the payload (a_0, the first bit into the CRC, is bit A - 1; bits above A are
ignored), and bound to the job at its push.

A UCI generate job is INVALID when its UE is not valid in the job's epoch,
A is outside 12 to 1,706, E is odd or outside 18 to 8,192, 4W + E exceeds
8,192, or K_r + n_PC exceeds E_r. The checks are made in the first stage of
the generate chain, as for PDCCH jobs.

Search descriptor, UCI decode form
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - word
     - fields
   * - 0
     - 15:0 SLOT, 18:16 UE, 31:30 KIND = 2
   * - 1
     - 10:0 A, 29:16 E
   * - 2
     - 10:0 W (start word of the job's LLRs in the search bank)
   * - 3 to 11
     - ignored

A UCI decode job is INVALID under the same rules as a UCI generate job. Its
LLRs are read from the bank of its search window, LLRs 4W to 4W + E - 1.
A ``SRCH_PUSH`` whose staged KIND is 2 queues a UCI decode job under the
same full-queue rule as a PDCCH search push. It takes no payload entry and
does not wait for a payload copy. The register file checks none of its
fields, so an INVALID job is queued and reported as INVALID in queue order.
The checks are made when the search controller takes the job in. A kill
that reaches the job in that cycle or before it ends the job ABORTED or
OVERRUN, and a later one finds it INVALID.

A UCI decode job takes one of the search controller's four result-store
entries when it is taken in and waits there while none is free; jobs behind
it in the queue wait too. It then needs one free decode-table entry for each
block, which it never shares with another candidate or job, so a UCI decode
job never sets TABLE_FULL. The entry is freed after the last beat of its
report.

UCI payloads
~~~~~~~~~~~~

The slot sequencer holds a payload memory of 8 entries of 1,728 bits. A
``GEN_PUSH`` of the UCI form takes the lowest free entry and copies the
staging words into it, 64 bits a cycle, in the 27 cycles after the push. The
job holds its entry until it has passed the first stage of the generate
chain, which reads the payload, and it is freed there whatever the job's
status, so a LATE, INVALID, aborted or overrun job frees its entry as its
token passes. A reset frees every entry.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - requests
     - outcome
   * - UCI push with no free entry
     - ``pslverr``, nothing queued, ``IRQ_STATUS.PUSH_FULL`` set, as for a
       full queue; an entry freed in the same cycle does not make room for it
   * - UCI push to a full queue
     - the same; the entry is not taken
   * - ``UCI_PAYLOAD`` write or UCI push during a copy
     - the access waits (``pready`` low) until the copy has ended, so a push
       always copies the staging words as they were when it was taken. Other
       accesses, ``GEN_DESC`` and ``SRCH_DESC`` writes and other pushes
       included, are taken at once
   * - dispatch of a generate job during a copy
     - a job still in the generate queue waits until the copy has ended; a
       job already in the dispatch stages goes on, because its own payload
       was copied before it left the queue
   * - ``ABORT`` of a job whose entry is held
     - the job reports ABORTED in queue order and frees its entry as its
       token passes the first stage of the chain
   * - reset with entries held
     - the jobs end without reports (see Reset) and every entry is free
       after the reset

PBCH jobs
---------

A PBCH job codes the broadcast channel as TS 38.212, 7.1 and TS 38.211,
7.3.3.1 describe it: a PBCH generate job turns a MIB and its timing bits
into the 432 QPSK symbols of one SS/PBCH block and, in loopback, 864 LLRs,
and a PBCH decode job turns 864 LLRs of the receive buffer back into the MIB
and timing bits, trying the SSB index hypotheses its mask names. Both use the
same queues, slots, epochs, abort, overrun, late and report-order rules as
the other kinds. A PBCH job names no UE, reads no UE record, and its validity
depends on no configuration. It takes the epoch of its slot like any job.

The code is that of a PDCCH candidate of A 32 at AL 8: K = 56, E = 864,
N = 512 with repetition, CRC interleaving as for PDCCH, and the AL 8
repetition geometry in rate recovery. What differs is listed below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - item
     - rule
   * - payload
     - 32 bits in payload order: the 24 MIB bits as given (MIB bits 1 to 6
       are the six MSBs of the SFN and are sent as they are), then the SFN's
       4th, 3rd, 2nd and 1st LSB from SFN4, the half-frame bit, and three
       bits that are the SSB index's 6th, 5th and 4th bits when L_max is 64,
       and otherwise the MSB of k_SSB followed by two zero bits
   * - payload interleaving
     - the pattern G of TS 38.212, Table 7.1.1-1, with the SFN bits placed
       from G(0) up in payload order, the half-frame bit at G(10), the last
       three bits at G(11) to G(13) and every other bit from G(14) up
   * - payload scrambling
     - bit i of the interleaved payload is XORed with c(j + vM), where c is
       the Gold sequence of TS 38.211, 5.2.1 (from index 1,600 of its
       registers) with c_init = N_ID^cell, v = 2 x (SFN 3rd LSB) + (SFN 2nd
       LSB), and M = 29 for L_max 4 or 8 and 26 for L_max 64. The half-frame
       bit, the SFN's 2nd and 3rd LSB and, for L_max 64, the three SSB index
       bits are not scrambled and do not advance j
   * - CRC
     - CRC24C over the 32 scrambled bits, zero initial register, no leading
       ones and no RNTI mask
   * - channel scrambling
     - coded bit i (0 to 863) is XORed with c(i + 864 nu), c_init =
       N_ID^cell, where nu is the two LSBs of the SSB index for L_max 4 and
       its three LSBs for L_max 8 and 64
   * - LLRs
     - coded bit i is LLR 4W + i of the bank, so a job covers the 216 words
       W to W + 215
   * - decode hypotheses
     - one decode per nu named in the mask, in nu order; a hypothesis passes
       when any path that has not failed has a zero syndrome (the PDCCH
       check with the leading ones removed and RNTI 0), and its metric is
       the least full metric of those paths; the passing hypothesis with the
       least metric wins, the lower nu on a tie

The decoded payload of the winner is descrambled with the v its own
unscrambled SFN bits give and de-interleaved, so the report carries the
payload in payload order. A PBCH decode never reads the generate side: two
decode jobs of one window on one W with different cells decode
independently.

Generate descriptor, PBCH form
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - word
     - fields
   * - 0
     - 23:0 MIB (a_0 at bit 23), bits above ignored
   * - 1 to 4
     - ignored
   * - 5
     - 15:0 SLOT, 19:16 SFN4 (the SFN's four LSBs), 20 HRF (half-frame
       bit), 26:21 SSB (SSB index), 27 KSSB (MSB of k_SSB), 29:28 LMAX
       (0 for L_max 4, 1 for 8, 2 for 64)
   * - 6
     - 9:0 CELL (N_ID^cell), 29:19 W (start word of the loopback LLRs)
   * - 7
     - 15:0 SNR, 16 NOISE_OFF, 17 LOOPBACK, 18 SYM_OUT as in the PDCCH form,
       31:30 KIND = 1

A PBCH generate job is INVALID when CELL exceeds 1,007, LMAX is 3, SSB is
not below L_max, KSSB is set with L_max 64, or 4W + 864 exceeds 8,192. The
slot sequencer makes these checks at dispatch, where it checks the UE of the
other kinds, and a PBCH job reads no UE record there.

Search descriptor, PBCH decode form
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - word
     - fields
   * - 0
     - 15:0 SLOT, 31:30 KIND = 1
   * - 1
     - 9:0 CELL, 13:12 LMAX, 23:16 MASK (bit nu set for each hypothesis to
       try)
   * - 2
     - 10:0 W (start word of the job's LLRs in the search bank)
   * - 3 to 11
     - ignored

A PBCH decode job is INVALID when CELL exceeds 1,007, LMAX is 3, MASK is
zero or names a nu of 4 or more with L_max 4, or 4W + 864 exceeds 8,192. The
search controller makes the checks when it takes the job in, as for UCI
decode jobs. A ``SRCH_PUSH`` whose staged KIND is 1 queues a PBCH decode job
under the same full-queue rule as a PDCCH search push, and the register file
checks none of its fields. A kill that reaches the job in the cycle of the
check or before it ends the job ABORTED or OVERRUN, and a later one finds it
INVALID. A PBCH decode job holds no store entry and never waits for one.

Each hypothesis takes one decode-table entry, never shared with another
candidate or job and never found by a lookup. A hypothesis that finds no
free entry is skipped with every later one of the job, and TABLE_FULL is
set, as for PDCCH candidates. Abort and overrun act on PBCH entries as on
the others.

Missing LLRs
~~~~~~~~~~~~

Rate recovery ANDs the valid bits of every word it reads for a PBCH
hypothesis or a UCI block. A hypothesis or block with any word not valid
never passes, whatever its decode gives, and sets the LLRs-missing flag of
its report. This covers a range cleared by an aborted or overrun loopback
job, a range that nothing wrote in the generate window of the bank, and a
range read after a reset. PDCCH candidates keep their rule and read such
words as zero LLRs.

Commands
--------

Host software and the testbench write commands as text, one per line. Numbers
are decimal or 0x-prefixed hexadecimal. Fields not given take the defaults
listed.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - command
     - register writes
   * - ``cfg ue=U rnti=R0[,R1..R3] nid=N sizes=S0[,S1] [nrnti=X] [valid=0]``
     - shadow record of UE U: ``UE_CTRL`` (VALID 1 unless valid=0,
       RNTI_VALID one bit per RNTI given, N_ID), ``UE_NRNTI`` (default 0),
       ``UE_RNTI01``, ``UE_RNTI23``, ``UE_SIZES`` (S1 default 0)
   * - ``commit slot=T``
     - ``COMMIT`` with TARGET T
   * - ``gen slot=S ue=U rnti=R a=A al=L cce=C dci=0xH [snr_db=X] [loop=0|1] [sym=0|1]``
     - ``GEN_DESC0`` to ``GEN_DESC7`` then ``GEN_PUSH``; AL L in {1, 2, 4, 8,
       16}; without snr_db NOISE_OFF is set; loop and sym default to 1
   * - ``search slot=S ue=U [al1=c,..] [al2=..] [al4=..] [al8=..] [al16=..]``
     - ``SRCH_DESC0`` to ``SRCH_DESC11`` then ``SRCH_PUSH``
   * - ``ugen slot=S ue=U a=A e=E llr=W uci=0xH [snr_db=X] [loop=0|1] [sym=0|1]``
     - ``UCI_PAYLOAD0`` to ``UCI_PAYLOAD53``, ``GEN_DESC5`` to ``GEN_DESC7``
       in the UCI form, then ``GEN_PUSH``; the defaults are those of ``gen``
   * - ``udec slot=S ue=U a=A e=E llr=W``
     - ``SRCH_DESC0`` to ``SRCH_DESC2`` in the UCI form, then ``SRCH_PUSH``
   * - ``bgen slot=S pci=P lmax=L ssb=I llr=W [mib=0xH] [sfn4=F] [hrf=H] [kssb=K] [snr_db=X] [loop=0|1] [sym=0|1]``
     - ``GEN_DESC0``, ``GEN_DESC5`` to ``GEN_DESC7`` in the PBCH form, then
       ``GEN_PUSH``; L in {4, 8, 64}; mib, sfn4, hrf and kssb default to 0,
       the others as for ``gen``
   * - ``bdec slot=S pci=P lmax=L ssb=M llr=W``
     - ``SRCH_DESC0`` to ``SRCH_DESC2`` in the PBCH form, then
       ``SRCH_PUSH``; M is the hypothesis mask
   * - ``abort slot=S``
     - ``ABORT`` with slot S

``cfg`` also takes ``uci_rnti=X`` and ``uci_nid=Y`` (both default 0), which
fill ``UE_UCI``.

A report is printed in the same form: ``report slot= ue= status= seq= epoch=``
then, for a generate job, ``rnti= al= cce= size= symbols=``, and for each hit
of a search job, ``hit rnti= al= cce= size= payload= metric= cycles=``.
A UCI generate report prints ``kind=uci a= e= llr= symbols=`` after the
header fields, and a UCI decode report prints ``kind=uci a= e= llr=
blocks=`` and, when OK, ``pass0= metric0= cycles0= missing0=``, with two
blocks ``pass1= metric1= cycles1= missing1=``, and ``payload=0xH``. A PBCH
generate report prints ``kind=pbch pci= lmax= ssb= llr= symbols=``, and a
PBCH decode report ``kind=pbch pci= lmax= mask= llr=`` and, when OK,
``pass= nu= passed= missing= metric= cycles= payload=0xH`` (the 32 payload
bits, a_0 at bit 31).

In ``bgen`` the SFN sent is 16 times MIB bits 1 to 6 plus SFN4, so
``mib=0x1a2b3c sfn4=10`` sends SFN 13 x 16 + 10 = 218.

Receive LLR stream
------------------

One packet carries the LLRs of one slot in CCE order from LLR 0. Beat b
carries bank LLRs 4b to 4b + 3 and is written to bank word b. ``tuser[15:0]``
holds the packet's slot on every beat, and ``tuser[16]`` marks the first beat.
A bank holds 2,048 words. A candidate at (AL, cce) occupies bank LLRs 108 cce
to 108 cce + 108 AL - 1.

.. list-table:: Beat handling
   :header-rows: 1

   * - condition
     - outcome
   * - no first beat seen since reset, or the slot counter not yet loaded
     - accepted, dropped, counted
   * - packet slot equals the current slot
     - written to the fill bank
   * - packet slot after the current slot
     - accepted and held, ``tready`` low, until that slot starts
   * - packet slot before the current slot, including the rest of a packet
       whose slot ended while it was open
     - accepted, dropped, counted
   * - beat past word 2,047
     - accepted, dropped, counted
   * - first beat in the middle of a packet
     - starts a new packet at word 0
   * - beat without the first bit after a packet's ``tlast``
     - accepted, dropped, counted
   * - loopback write in the same cycle
     - accepted and held, the loopback write goes first

Every dropped beat increments ``LLR_DROP_COUNT`` and sets
``IRQ_STATUS.LLR_DROP``. A word of the fill bank that no beat and no loopback
write has reached since the slot started reads as four zero LLRs. When a
stream beat and a loopback write reach the same word in different cycles, the
later write holds.

Handshake timing
~~~~~~~~~~~~~~~~

``s_axis_llr_tready`` comes from a register and ``rst_n``, and never depends
on ``tvalid``, ``tdata``, ``tuser`` or ``tlast`` of the same cycle. The block
holds at most one beat that it has accepted but not yet handled, and
``tready`` is low in exactly the cycles from F to R + 2 of a reset (see Reset)
and the cycles in which such a beat is held.

A beat is handled (written or dropped) in a single cycle and is judged by the
table above against the slot, the framing state and the loopback traffic of
that cycle. A beat that transfers in cycle t is handled in cycle t unless, in
that cycle:

- its slot is after the current slot and the slot counter is loaded, or
- a loopback write takes the write port.

Otherwise the beat is held and is handled in the first later cycle h in which
neither condition is true. For a beat of a later slot, h is at the earliest
the cycle in which that slot starts (cycle 3 of strobe processing), and the
beat is judged against the new slot. A beat handled in cycle 3 of strobe
processing is written after the new fill bank's clear and stays valid.
``tready`` is low from cycle t + 1 through cycle h and high again in cycle
h + 1, which is the earliest cycle in which the next beat can transfer. A
packet of the current slot with no loopback traffic streams at one beat per
cycle.

A reset discards a held beat, which is neither written nor counted. Cycle
R + 3 never holds a beat, so ``tready`` is high in that cycle and a beat with
``tvalid`` high transfers there.

Symbol stream
-------------

A generate job with SYM_OUT set sends one packet of E / 2 symbols, symbol i
carrying the QPSK pair (f_2i, f_2i+1) with I = 8192 (1 - 2 f_2i) and
Q = 8192 (1 - 2 f_2i+1) plus noise unless NOISE_OFF, saturated to 16 bits.
``tuser[7:0]`` is the job's sequence number on every beat and ``tlast`` marks
the last symbol. Backpressure on the stream stalls the generate chain.

Symbols leave through a two-beat output buffer. A job that is aborted or
overrun once some but not all of its symbols have entered the buffer
delivers the symbols in it, then one extra beat with ``tlast`` and
``tuser[8]`` set and ``tdata`` zero, and no further symbols. A job with no
symbol in the buffer sends none, and one whose last symbol is in it sends its
whole packet. The report counts the symbols the packet carried, the extra
beat not included. A generate report can leave while up to two symbols of
its packet are still in the output buffer. The packet of a job that reports
OK is always delivered whole.

Report stream
-------------

Every job yields one report packet. Reports of one queue leave in queue order;
generate and search reports interleave at packet boundaries in either order.
Beat 0 is the header.

.. list-table:: Header beat
   :header-rows: 1

   * - bits
     - field
   * - 2:0
     - status: 0 OK, 1 ABORTED, 2 OVERRUN, 3 LATE, 4 INVALID
   * - 3
     - 0 generate report, 1 search report
   * - 11:4
     - job sequence number
   * - 27:12
     - slot
   * - 30:28
     - UE, zero for a PBCH job
   * - 47:32
     - epoch of the job
   * - 48
     - SKIPPED: a candidate was skipped
   * - 49
     - TABLE_FULL: the decode table was full, later candidates skipped
   * - 50
     - HITS_DROPPED: the hit memory was full
   * - 51
     - TRUNCATED: the symbol packet was cut
   * - 60:52
     - number of hits that follow
   * - 62:61
     - KIND: 0 PDCCH, 1 PBCH, 2 UCI
   * - 63, 31
     - zero

A generate report has one more beat: bits 15:0 the number of symbols produced,
31:16 RNTI, 39:32 A, 42:40 AL code, 49:43 CCE, and zero above. The RNTI, A, AL
code and CCE repeat the descriptor whatever the status. Its ``tlast`` is on
that beat. In the generate report of every kind, beat 1 bits 15:0 give E / 2
for an OK job, with or without SYM_OUT.

A UCI generate report has one more beat: bits 15:0 the number of symbols
produced, 26:16 A, 40:27 E, 51:41 W, and zero above, with ``tlast``.

A search report has four beats per hit after the header. With no hits the
header carries ``tlast``.

A UCI decode report has no hits. After the header, beat 1 gives 10:0 A,
24:11 E, 35:25 W, 36 TWO_BLOCKS, 37 PASS0 and 38 PASS1 (the CRC of block 0
or 1 checked), zero above. TWO_BLOCKS follows the segmentation rule whatever
the status, and PASS0 and PASS1 are zero in a report that is not OK. When the status is OK, beat 2 gives the path
metric of block 0 in 15:0, its decode cycles in 31:16, and those of block 1
in 47:32 and 63:48 (zero with one block), and ceil(A / 64) payload beats
follow: beat 3 + i carries bits 64i + 63 to 64i of the decoded payload, a
little-endian number whose low A bits are the payload in the staging form
(a_0 is bit A - 1, the filler bit removed), zero above A. The payload of a
block whose CRC failed is that of its best path. A report that is not OK
ends at beat 1.

Beat 1 bits 39 and 40 are MISSING0 and MISSING1: a word of block 0 or 1 was
not valid when rate recovery read it (see Missing LLRs). Such a block has
PASS clear whatever its decode gave, and its metric, cycles and payload bits
are those of the decode of the LLRs as read. Both are zero in a report that
is not OK.

A PBCH generate report has one more beat: bits 15:0 the number of symbols
produced, 25:16 CELL, 27:26 LMAX, 33:28 SSB, 44:34 W, and zero above, with
``tlast``.

A PBCH decode report has no hits. Beat 1 gives 9:0 CELL, 11:10 LMAX, 19:12
MASK, 30:20 W, 31 PASS (a hypothesis passed), 34:32 NU (the winner's nu),
38:35 PASSED (the number of hypotheses that passed), 39 MISSING (a word of
the range was not valid, so no hypothesis passed), and zero above. MISSING
is known only from hypotheses that were decoded, so it stays clear when a
full decode table skipped every hypothesis of the job. A report
that is not OK ends at beat 1 with PASS, NU, PASSED and MISSING zero. An OK
report has beat 2: 15:0 the winner's full path metric, 31:16 its decode
cycles, and 63:32 the 32 payload bits in payload order (a_0 at bit 63, the
SFN's four LSBs at 39:36, the half-frame bit at 35, the last three bits at
34:32). With PASS clear beat 2 is zero. Hypotheses skipped for a full
decode table count as not passed.

The search controller has two shared stores. Its decode table holds 128
distinct candidates (a candidate is an AL, a CCE, a size A and a c_init) from
the candidate's first lookup until its result walk ends, and a lookup that
finds no free entry skips that candidate and every later one of the job,
which sets TABLE_FULL. Its hit memory holds 256 hit records from the walk that
finds a hit until the report that carries it has left, and a hit that finds no
free record is dropped, which sets HITS_DROPPED. Candidates that meet in the
table are decoded once, and the order in which the hits of one decode fill the
memory is free.

.. list-table:: Hit beats
   :header-rows: 1

   * - beat
     - bits
     - field
   * - 1
     - 15:0, 18:16, 25:19, 33:26, 34, 50:35
     - RNTI, AL code, CCE, A, size index, path metric (base plus metric)
   * - 2
     - 15:0, 63:16
     - decode cycles, payload bits 47:0
   * - 3
     - 63:0
     - payload bits 111:48
   * - 4
     - 27:0
     - payload bits 139:112

The payload is the decoded DCI in the descriptor's form (a_0 is bit A - 1),
and its bits from A up are zero. Bits 63:51 of beat 1 and 63:28 of beat 4 are
zero.
Hits are ordered by candidate enumeration order, then by RNTI index. For each
candidate and each valid RNTI of the UE, the hit is the path with the smallest
full metric (ties to the lower path index) that has not failed and whose
syndrome s has s[23:16] = 0 and s[15:0] = RNTI. A candidate gives at most one
hit per RNTI index, so two indices holding one value give a hit each.

Status
------

.. list-table::
   :header-rows: 1

   * - status
     - meaning
   * - OK
     - ran to the end; a search report carries zero or more hits
   * - ABORTED
     - an ``ABORT`` write named the job's slot while the job was queued or in
       flight
   * - OVERRUN
     - the job's window closed while it was queued or in flight
   * - LATE
     - the job was pushed after its window had closed and did not run
   * - INVALID
     - the descriptor was rejected before the job ran (UE check and PBCH
       generate checks at dispatch, other generate field checks in the first
       stage of the generate chain, UCI and PBCH decode checks when the
       search controller takes the job in)

A job keeps the first status other than OK that it receives, so a kill in the
same cycle as the descriptor check wins over INVALID. An ``ABORT`` access that
completes in cycle T reaches every stage by cycle T + 2, so a report offered
at its unit's output (hps_chan for generate jobs, hps_srch for search jobs) up
to that cycle can still carry OK. A report that is not OK carries no hits and
no flags other than TRUNCATED, and a generate report gives the number of
symbols produced before the job ended. An aborted or overrun loopback job
clears the valid bits of its CCE range in the bank it wrote, so a later search
of that candidate reads zero LLRs there, and a later UCI or PBCH decode of
that range fails with its LLRs-missing flag. A job that wrote no LLR clears
nothing. The clear lands before the job's report header is offered. A job that
will not run still passes through its pipeline and reports behind every
earlier job of its queue. A search report whose header beat has been offered
on the report stream keeps its status, and its hits stay in the hit memory
until its last beat has transferred.

When requests meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - requests in one cycle
     - outcome
   * - ``COMMIT`` write and strobe
     - a write whose access phase starts in cycles 0 to 3 of strobe processing
       is taken in cycle 4, so the commit is armed for a later strobe; a
       target equal to the slot just started applies at the next strobe as a
       late commit. A write taken in cycle -1 arms the commit for this strobe.
   * - shadow write (UE record or threshold) and the commit copy
     - no write is taken in the copy cycle (cycle 1); a write whose access
       phase starts in cycles 0 to 3 is taken in cycle 4 and belongs to the
       next epoch
   * - second ``COMMIT`` before the first applies
     - the second target replaces the first
   * - push and strobe
     - a push whose access phase starts in cycles 0 to 3 is taken in cycle 4
       and judged against the new slot and epoch; a push taken in cycle -1
       completes in the strobe cycle and was judged against the old ones
   * - push to a full queue
     - ``pslverr``, nothing queued, ``IRQ_STATUS.PUSH_FULL`` set; a dispatch in
       the same cycle does not make room for it
   * - push of the refused kind (KIND 3) to a full queue
     - ``pslverr``, nothing queued, ``IRQ_STATUS.ADDR_ERROR`` set and
       ``PUSH_FULL`` not set
   * - ``ABORT`` write and strobe
     - an abort whose access phase starts in cycles 0 to 3 is taken in cycle
       4, after the overrun kill of that strobe; one taken in cycle -1 acts
       before it
   * - ``ABORT`` and dispatch of a job of that slot
     - the job is aborted in the dispatch register and reports ABORTED
   * - ``ABORT`` and the last step of a job (its report already offered or its
       decode result latched)
     - a report already offered keeps its status; a job whose report has not
       been offered reports ABORTED
   * - ``ABORT`` of a slot and a push for that slot after the abort completed
     - the pushed job runs normally
   * - LLR packet end and strobe
     - beats accepted before the new slot starts, at the end of strobe
       processing, belong to the old slot; the rest of that packet is dropped
   * - loopback and stream writes to one bank
     - loopback first, the stream beat waits a cycle; on one word the later
       write holds
   * - loopback writes of two generate jobs of one slot to one word (any
       kinds, a PBCH range included)
     - the job later in the queue writes later and holds; an abort or
       overrun clear of either job's range clears the word whoever wrote it
   * - PBCH decode job and other search jobs of one window
     - its hypotheses take entries of their own, are never shared and are
       never found by another job's lookup; its report leaves in queue
       order among PDCCH and UCI reports
   * - PBCH decode hypothesis and a full decode table
     - the hypothesis and the later ones of the job are skipped and
       TABLE_FULL is set; the report is OK and counts them as not passed
   * - both cores finishing together
     - both results are held in their result registers; the search controller
       walks core 0 first
   * - reset in mid-packet (LLR stream)
     - the partial packet is lost; beats are dropped until a first beat
   * - reset in mid-packet (symbol or report stream)
     - the packet ends without ``tlast``
   * - reset during an APB access
     - the access does not complete and whatever it did is cleared, even when
       it was taken in the cycle before the reset; an access whose access
       phase starts at or before R + 2 is taken in R + 2 and completes in
       R + 3, unless a strobe in R + 2 holds it (see Reset)
