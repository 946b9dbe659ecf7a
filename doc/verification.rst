Verification
============

The block is verified at the top level by one testbench, ``hps_tb``, that
drives ``hps_top`` from a case file and checks every report, every symbol and
every LLR read against a transaction-level reference model in C. The model is
written from *Interface* and *Coding conventions* and composed from the
bit-exact unit functions of ``dv/model`` (``hps_m_gen`` for CRC, construction,
encoding, rate matching, scrambling, quantizing and rate recovery,
``hps_m_scl`` for the list decoder). It never reads the RTL. Monitors on the
interfaces between units check each unit's output transactions against the
same functions, so a failure names the unit that produced it.

Testbench
---------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - part
     - function
   * - ``hps_tb``
     - clock, reset, strobe, the case file sequencer, the APB4 driver (offsets
       from ``hps_pkg``), the equalizer and demapper source on
       ``s_axis_llr``, sinks on ``m_axis_sym`` and ``m_axis_rpt`` with random
       backpressure, and the cycle watchdog
   * - ``hps_m_cmd``
     - parser of the command text, called over DPI; expands the ``random``
       directive into plain commands
   * - ``hps_m_top``
     - reference model and scoreboard: register file, queues, windows,
       epochs, statuses, LLR banks, search with deduplication, report
       contents and order per queue; also the equalizer model and the unit
       checks the monitors call
   * - ``hps_tb_mon_gen``
     - monitors of hps_dci, hps_cons, hps_enc, hps_rm and hps_chan
   * - ``hps_tb_mon_rx``
     - monitors of hps_slot, hps_regs, hps_llrbuf, hps_srch, hps_rr and both
       hps_scl cores
   * - ``hps_tb_core_mon``
     - load monitor bound into ``hps_top`` on the command and result
       interfaces of both cores: decodes taken, results offered, idle cycles,
       cycles in which both cores finish, and a bound on how long a decode or
       an unreleased result may take
   * - ``hps_tb_axis_chk``, ``hps_tb_apb_chk``, ``hps_tb_inv_chk``
     - checkers bound into ``hps_top``: stream and APB rules and the job
       invariants
   * - ``hps_tb_reset_chk``
     - checker bound into ``hps_top`` on its ports only: the rules of
       *Interface*, section Reset, in every reset of every top-level run

Inputs change at the falling edge of ``clk`` and outputs are sampled at the
rising edge. A completed APB access reaches the model before a strobe
sampled at the same edge, since it was taken in the cycle before. Every
event the model needs (a completed APB access, an accepted
LLR beat, a strobe, a transferred symbol or report beat, a dispatch or a unit
report seen by a monitor) reaches it with the number of the rising edge that
sampled it, so the model can place it against strobe processing and abort
timing. The seed comes from ``+seed=N`` and sets the backpressure of both
sinks (0 to 40 percent of cycles), the gaps of the LLR source (0 to 30
percent) and the equalizer's noise. The block starts from a random state in
both simulators (``+verilator+rand+reset+2`` with ``--x-initial unique`` in
Verilator, a random two-state start of ``hps_top`` in the team's simulator).

The model also predicts ``irq``, the OR of ``IRQ_STATUS`` and ``IRQ_ENABLE``,
and the testbench compares it in every cycle where the prediction is sure.
An event that sets a status bit (a dropped beat, a strobe, an access) may
take up to 8 cycles to reach ``irq``, so the comparison pauses for 8 cycles
after every change the model makes, and it pauses while an enabled bit is
uncertain (an overrun of a job already in a pipeline) until the next read of
``IRQ_STATUS``. A bit set within 8 cycles of a write that clears it is
uncertain in the same way.

Every report is printed as it leaves, in the text form of *Interface*,
section Commands (``+quiet_reports`` leaves them out). A run prints
``test NAME seed N: C cycles, K checks`` and then
``1 passed, 0 failed`` or ``0 passed, 1 failed``. Any failed check, bound
assertion or watchdog fails the run, and a failing run ends with ``$fatal``
so that both simulators exit non-zero.

Reference model
---------------

The model follows the block at transaction level. It does not model pipeline
timing. Where *Interface* lets the outcome depend on when two requests meet,
the model works out the set of outcomes the specification allows from the
cycles it was given, and the scoreboard accepts exactly that set.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - race
     - accepted outcome
   * - ``ABORT`` and a job of that slot in flight
     - OK if the job's report was offered by its unit (hps_chan or hps_srch)
       before the access began, ABORTED if it was offered more than 2 cycles
       after the access completed, either in between
   * - strobe and a job whose window closes
     - the same rule, with strobe processing (the strobe cycle and the 3
       after it) as the window, giving OVERRUN
   * - epoch of a job aborted before its slot began
     - the push epoch if it was dispatched as a token before the strobe of its
       slot, the slot's epoch if after, either within strobe processing
   * - ``STATUS`` counts and a push to a full queue
     - one job may sit in the dispatch register once its window is open, so
       counts are checked within a range of one and ``pslverr`` is enforced
       only where the queue is certainly full or certainly not
   * - LLR beat accepted during strobe processing
     - written to the old slot (*Interface*, section When requests meet); the
       word is held as uncertain, and a search that reads an uncertain word
       is reported as a case error, never judged
   * - loopback job killed
     - an aborted job's CCE range (for a UCI job, its words W to
       W + ceil(E / 4) - 1) reads as zero; an overrun job's range is held as
       uncertain
   * - UCI push and an entry released by the first stage
     - an entry released 3 or more cycles before the take cycle is free, one
       released later may be free; ``pslverr`` is enforced only where the
       memory is certainly full or certainly not, and the entry the job
       carries out of dispatch may be any lowest free entry the push could
       have seen
   * - ``SKIPPED``, ``TABLE_FULL`` and ``HITS_DROPPED`` of an aborted or
       overrun search job
     - any; no hits and no ``TRUNCATED``
   * - symbol count of a killed job without ``SYM_OUT``
     - 0 to E/2
   * - ``TABLE_FULL``
     - required clear while the window holds at most 128 decodes, free
       beyond; when set, the hits must be those of a prefix of the
       candidates
   * - ``HITS_DROPPED``
     - free; when set, the hits must be a subsequence of the expected hits
       in their order
   * - first beat of a later slot
     - the port may take one such beat and hold it until its slot starts; a
       second one taken before that fails
   * - undefined bits of the descriptor staging registers
     - read back as written or as zero

Every decode of a search window runs through the model's decoder with the
checkpoints of its epoch: the threshold table is held as registers (the
shadow table, the two active banks and a copy per epoch, moved by the same
commit as the UE records), and a decode of (AL, A) takes the active table of
its window's epoch for its AL code and K bin. The decode cycle count in a hit
is predicted exactly from the node list, as is the count in every core
result.

A UCI generate job is coded by ``hps_m_encode_uci`` with the UCI word of its
epoch's record. The model keeps the payload staging words and the eight
entries of the payload memory. A UCI push takes the staging words of its
take cycle and the lowest free entry, and the entry stays held until the
monitor sees the release on ``pay``. Releases must come in queue order, each
after its job's dispatch and before its report. A staging write or UCI push
that completes within 27 cycles of a UCI push fails, because it must wait
for the copy. The INVALID rules of the UCI form are worked out by the model
itself from A, E and W, and a coded job whose block sizes disagree with them
is reported as a model error. A ``SRCH_PUSH`` with KIND 1 must complete with
``pslverr`` and queue nothing.

Symbols are checked exactly, noise included. The hps_chan monitor tells the
model every symbol beat that hps_chan accepts, and the model draws one sample
of the bit-exact noise source (``hps_m_chan``) for each, in the order the
block draws them. Loopback LLRs of every job, with or without ``SYM_OUT``,
are predicted from those noisy symbols. If a beat cannot be placed, the model
stops predicting noise until the next reset, and noisy symbols are then only
required to lie within 7 sigma of their QPSK value. The deviations of noisy
symbols from their QPSK values can be written to a file
(``+noise_file=PATH``, lines of SNR in 0.01 dB, I noise, Q noise) for the
statistics check.

Case files
----------

A case file in ``dv/tests/cases`` holds the commands of *Interface*, section
Commands, plus the directives below, one statement per line (or separated by
``;``), with ``#`` comments.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - directive
     - action
   * - ``slot_load slot=S``
     - writes ``SLOT_LOAD`` with ARM
   * - ``strobe [count=N every=C]``
     - N strobes C cycles apart (1, 64)
   * - ``strobe after=N``, ``strobe on=ADDR [lead=K]``
     - a strobe N cycles later while the case goes on, or K cycles (0) before
       the first access cycle of the next APB access to ADDR; K = -1 puts it
       in the cycle after, so that the access is taken before the strobe
   * - ``strobe measure``
     - a strobe from which ``expect budget`` measures
   * - ``run cycles=N``, ``run idle [cycles=MAX]``
     - waits N cycles, or until every pushed job has reported and the
       streams are quiet (2,000,000 cycles at most); ``sym_stall=P``,
       ``rpt_stall=P`` and ``llr_gap=P`` set the percentages from then on
   * - ``llr slot=S ue= rnti= a= al= cce= dci= [snr_db=] [nid=] [nrnti=]``
     - encodes a candidate with the model, adds noise and quantizes it with
       the current ``GAIN`` into the packet of slot S (scrambling from the
       UE's shadow record unless given)
   * - ``llr slot=S send [words=N tag=T first=0 last=0]``
     - sends that packet on ``s_axis_llr`` with random gaps while the case
       goes on
   * - ``reset [cycles=N]``
     - holds ``rst_n`` low for N cycles (4) while the case goes on, so an
       access or beat issued next is offered during reset
   * - ``apb read addr=A [expect=V mask=M err=E]``, ``apb write addr=A data=D [strb=S err=E]``
     - one access; the model predicts data and ``pslverr``, and the case may
       add its own expected value
   * - ``expect [decodes=N] [table_full=N] [hits_dropped=N] [hits=N] [both_finish=N]``
     - decode commands accepted by the two cores since the last ``expect``,
       and at least N reports with each flag, N hits, N cycles in which both
       cores finished with a shared consumer
   * - ``expect budget=L``
     - the last report beat after the measured strobe came at most L cycles
       after it; prints the figure and each core's decodes and idle cycles
   * - ``expect after_reset=1``
     - the first APB access after the last reset completed in R + 3 and the
       first LLR beat was accepted there (*Interface*, section Reset)
   * - ``busy=1`` on ``abort``, ``apb`` and ``reset``
     - waits until both cores hold decodes of candidates with a CCE in
       common (20,000 cycles at most, else the run fails), then acts
   * - ``random slots=N first=S [ues gen search period commit abort]``
     - random traffic: per slot new records for some UEs and a commit, then
       loopback jobs and searches over their candidates and others
   * - ``load=C`` and ``measure=L`` on ``random``
     - per slot C signal-bearing candidates on disjoint CCEs (AL 4 from the
       top of the 75 CCEs, AL 1 below), sent on ``s_axis_llr`` and searched
       at both sizes of their UE; generate jobs then send symbols only. With
       ``measure`` the strobe that opens the last window is measured against
       a budget of L cycles
   * - ``uci=N`` on ``random``, with ``uci_e=E`` and ``uci_snr=P``
     - N UCI generate jobs per slot (0), before and after the PDCCH jobs, of
       random A from four size classes (A 12 to 19, 20 to 359, 360 to 1,012
       and 1,013 to 1,706) and random even E from the least that codes A up
       to E (2,048). Three in four use loopback on bank words no other UCI
       job of the slot has, whose CCEs the PDCCH jobs then avoid, and P
       percent (0) carry noise and symbols. Every UE gets random UCI fields
   * - ``count=N`` on ``gen``, ``search``, ``ugen`` and ``udec``
     - pushes the staged descriptor N times

Monitors
--------

.. list-table::
   :header-rows: 1
   :widths: 18 27 55

   * - unit
     - observed at
     - check
   * - hps_slot
     - ``gen_job``, ``srch_job``, ``gen_rpt``, ``srch_rpt``, ``rpt_out``
     - dispatch in sequence order; the snapshot of a running job equals the
       active record of its epoch; report packets pass the merge unchanged
   * - hps_regs
     - ``csr``
     - ``GAIN`` seen by the generate chain equals the register
   * - hps_dci
     - ``gen_job`` to ``cbits``, ``pay``
     - job order; INVALID exactly for a bad descriptor of either form; c' and
       the construction record against the model; for UCI, per block the
       block sizes, ``block`` and ``last``, c, the information set and the
       parity-check positions against the model's coding of the job; the
       payload entry at dispatch and its release
   * - hps_cons
     - ``cons_gen``, ``cons_srch``
     - every response against the construction of its request, per client;
       UCI requests with n_PC taken from K_r (3 for K_r of 25 or less)
   * - hps_enc
     - ``cbits`` to ``codeword``
     - codeword against the encoding of the c' and information set seen at
       the input; a UCI block against the model's codeword of that block
   * - hps_rm
     - ``codeword`` to ``sym``
     - every bit pair against rate matching and scrambling of the input
       codeword with the job's c_init (for UCI, against the model's scrambled
       bits of both blocks); ``last`` on the last symbol
   * - hps_chan
     - ``sym`` to ``loop_wr``
     - loopback words of jobs without noise, with two zero LLRs after the
       last one of a UCI job whose E is not a multiple of 4; a cleared range
       is the CCE range or UCI word range of a loopback job that has not
       reported OK
   * - hps_llrbuf
     - ``llr_rd0`` to ``llr_rd3``
     - read latency of 2 cycles; data against the sealed bank of the model;
       no read of the fill bank
   * - hps_srch
     - ``dec_cmd``
     - bank of the slot; construction record of (A, AL); checkpoint indices
       and thresholds from the active table of the window's epoch
   * - hps_rr
     - ``chbuf0``, ``chbuf1``, ``core_cmd0``, ``core_cmd1``
     - all N channel LLRs of a decode against rate recovery from the model's
       bank
   * - hps_scl
     - ``core_cmd0/1`` to ``result0/1``
     - per path the failed flag, and for live paths metric, syndrome and the K
       decided bits, and the cycle count, against a decode of the same channel
       LLRs with the command's checkpoints

Invariants
----------

- Every job yields exactly one report, in push order, carrying its push
  epoch or its slot's epoch (``hps_tb_inv_chk``, independent of the model).
  The scoreboard narrows the epoch to the exact rule and fails a job that
  never reports.
- Path metrics never decrease. For every hit, the scoreboard rebuilds the
  reported path from its payload and RNTI, traces its metric along the
  decode (``hps_m_scl_trace``) and requires the trace to be non-decreasing and
  to end at the reported metric.
- Encode then decode at high SNR returns payload and RNTI. For every loopback
  job that ran with noise off or at 10 dB or more, every search of its slot
  that lists its candidate, size and an RNTI equal to its own must report a
  hit with its payload. This does not use the model's decoder.
- Stream rules on all three streams (``tvalid`` held, payload stable while
  stalled, nothing offered or accepted in reset after the first edge) and APB
  rules (``pready`` low in reset, ``pslverr`` only with a completing access,
  a wait state in every access, no access completing in cycles 1 to 4 of
  strobe processing).
- Port rules around every reset (``hps_tb_reset_chk``). F is the first cycle
  in which ``rst_n`` is sampled low and R the first in which it is sampled
  high again. ``rst_n`` stays low for at least three cycles. ``pready``,
  ``s_axis_llr_tready``, ``m_axis_sym_tvalid`` and ``m_axis_rpt_tvalid`` are
  low from F to R + 2, so no transfer completes there. An access phase open
  in R + 2 completes in R + 3, or in R + 7 when a strobe in R + 2 holds it,
  and ``s_axis_llr_tready`` is high in R + 3.
  ``irq`` is low from F + 3 until the first write access after the reset,
  because ``IRQ_ENABLE`` resets to zero. The edge at power-up is skipped as
  in the other checkers.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 12 6 82

   * - test
     - seed
     - what it checks
   * - loopback
     - 7
     - configuration and commit, one loopback job at 20 dB and its search;
       then 14 candidates in one slot: AL 1 (A 12, 23 puncturing, 24
       shortening, 84 with K = E), AL 2 (39, 70 puncturing, 71 shortening,
       140), AL 4 (57, 140), AL 8 and 16 (repetition, A 12 to 140), each
       searched with both sizes of its UE
   * - shared
     - 3
     - two UEs on a common search space: three candidates, two decodes, both
       reports hit; then the second job pushed after the first one's decodes
       were dispatched still shares them
   * - rnti
     - 5
     - a CRC valid under an RNTI the UE does not have gives no hit while the
       UE that has it hits, through loopback and through the LLR stream; a
       size with K > E at AL 1 is skipped and flagged while the other decodes
   * - regs
     - 11
     - reset value of every register and of the threshold table,
       read-write with byte enables, read-only, write-one-to-clear,
       write-only, unmapped addresses (word 3 of a K bin group and the gaps
       of the threshold table among them), a threshold committed with the
       UE records, both queues full, the two flag counters loaded with byte
       enables and cleared by reset, reset in mid-traffic with an access in
       the first cycle after it, and a full loop after that
   * - stream
     - 13
     - a future packet waits, a past packet is dropped and counted, beats past
       word 2,047 are dropped and counted, the rest
       of a packet open at the strobe is dropped, reset in mid-packet with the
       source still sending, a first beat offered during reset, then normal
       operation
   * - abort
     - 13
     - abort of in-flight and queued generate jobs (ABORTED, in order, once),
       a job pushed after the abort runs, an aborted loopback range decodes as
       zeros, abort while both cores decode overlapping candidates of two UEs,
       and a search pushed after it
   * - overrun
     - 17
     - generate and search jobs overrun, late jobs of both queues, INVALID
       generate jobs for each descriptor rule and jobs of a UE that is not
       valid, a commit in
       the strobe cycle (armed after it, applied late), pushes in the strobe
       cycle judged against the new slot and epoch, reports held by the sink
       across a strobe
   * - symbols
     - 17
     - symbol packets at 60 percent backpressure with and without noise; an
       abort and an overrun at 95 percent backpressure, each leaving the held
       beat and one truncating beat, with the symbol count in the report
   * - reconfig
     - 3
     - 3 slots of 75,000 cycles at the budget's load (48 candidates, 96
       decodes per window) with new records and a commit every slot and two
       symbol-only generate jobs per slot, no overrun
   * - abort_random
     - 1
     - random traffic of 8 slots with an abort of the slot whose searches run
       at a random cycle of most slots; every report is checked against the
       statuses the abort timing allows
   * - noise
     - 5
     - 174 jobs of 864 symbols at 3, 10 and 20 dB with ``+noise_file``;
       ``dv/py/test_noise.py`` then checks the variance of each level within 2
       percent and normality over 100,224 samples per level
   * - reconfig_long
     - 1
     - 200 slots of 75,000 cycles at the budget's load with a commit every
       slot and four generate jobs per slot; its own target, outside the CI
       set
   * - budget
     - 1, 2
     - 48 signal-bearing candidates at two sizes (39 at AL 1, 9 at AL 4, six
       UEs, 96 decodes) in the bank when the window opens; the last report
       must leave within 60,000 cycles of the strobe. Prints the figure and
       each core's decodes and idle cycles. Seed 2 runs with the report sink
       stalled half the time (``+rpt_stall=50``)
   * - both_finish
     - 1
     - two windows in which both cores finish in the same cycle (decode
       lengths chosen from the model's cycle count to differ by exactly the
       rate recovery time of the second), each decode consumed by its own UE
       and both by a third; fails unless it happened
   * - abort_stall
     - 1
     - a search report stalled at its header on ``m_axis_rpt`` across an
       abort of its slot, the strobe that closes its window and the walks of
       the next window; it leaves OK with its hits, the jobs behind it report
       ABORTED, and the next window's hits do not overwrite its records
   * - table_full
     - 1
     - seven jobs with 280 hits against a stopped sink reach
       ``HITS_DROPPED`` in three windows, and five UEs with 160 decodes
       reach ``TABLE_FULL`` on the fifth job in three more. The reported hits
       are checked as a subsequence and as a prefix. ``IRQ_ENABLE`` holds
       only the two flag bits, so ``irq`` rises with each flag. Both counters
       and ``IRQ_STATUS`` are read after every window, ``TABLE_FULL_COUNT``
       against 1, 2 and 3 and ``HITS_DROPPED_COUNT`` against the model's
       count of flagged headers. ``HITS_DROPPED_COUNT`` is set one below its
       limit before the third window and saturates
   * - abort_cores
     - 1
     - abort while both cores decode nested candidates of two UEs, a search
       of the same slot pushed after the abort, then a normal window
   * - abort_reset
     - 1
     - reset of the block while both cores decode nested candidates, with an
       APB write and an LLR beat offered during reset that both complete in
       R + 3 (Interface note, Reset), then a full loop
   * - reset_traffic
     - 1
     - three resets in the middle of traffic, each followed by a new
       configuration and a full loop with hits. The first (6 cycles) comes
       while both cores decode, two symbol packets leave at 90 percent
       backpressure, a report of 24 hits leaves at 95 percent, an LLR packet
       of the current slot is half sent and an ``IRQ_ENABLE`` write waits.
       The second and third are the shortest (3 cycles) with symbols
       leaving, a ``SLOT_LOAD`` write waiting and a first beat offered, and
       a strobe in R + 1 and in R + 2, which must be ignored. The strobe in
       R + 2 holds the write to R + 7. Every reset is checked by
       ``hps_tb_reset_chk``, and the first two by ``expect after_reset``
   * - strobe_apb
     - 1
     - APB reads, pushes and shadow writes (UE record and threshold) whose
       first access cycle is 1 cycle before the strobe or 0 to 4 cycles after
       it, and first beats of a later slot under 60 percent tvalid gaps
   * - loopback512
     - 1
     - loopback at N = 512 with A = 140 at AL 4, 8 and 16, and codes with
       Rate-0, REP, Rate-1 and SPC nodes, two of them through noise at 1.5
       and 3 dB
   * - ugen
     - 1, 2
     - 8 slots of random traffic with 3 UCI generate jobs per slot (E up to
       3,200, one in four with noise) among 2 PDCCH generate jobs and 2
       searches, at 35 percent symbol backpressure
   * - uci_coding
     - 1
     - n_PC^wm off and on (A 13 and 12 at E 208, E_r - K + 3 of 192 and
       193), A 19 at E 64 with payloads whose a_3 and a_6 differ (parity-check
       bits at u 42, 44 and 49), A 12 at E 36, puncturing and shortening at
       N = 1,024 (A 426 and 427 at E 1,000), E / 2 odd, a job ending at the
       last LLR of the bank, the most repetition (A 12, E 8,192) and the
       largest payload over the whole bank; every bank is read back by
       searches over all CCEs
   * - uci_segment
     - 2
     - A 359 and 360 at E 1,088, E 1,086 and 1,088 at A 360, A 1,012 and
       1,013 at E 1,086, odd A with a symbol across the two blocks
       (A 361, E 1,090) and K_r = E_r at A 1,706
   * - uci_invalid
     - 1
     - each INVALID rule of the UCI form next to a valid job on its other
       side (UE not valid, A 11 and 1,707, E odd, 16 and 8,194, 4W + E of
       8,194, K_r + n_PC above E_r with one and two blocks) among PDCCH jobs;
       a UCI decode push refused with ``PUSH_FULL`` and nothing queued
   * - uci_payload
     - 1
     - eight waiting UCI jobs hold every payload entry, a ninth push and a
       later one fail while a PDCCH push goes in; the entries come free as
       the jobs run, as LATE, INVALID and aborted tokens pass, and eight
       pushes succeed again
   * - uci_abort
     - 3, 4
     - aborts at seven points of the trip of two UCI jobs mixed with PDCCH
       jobs, each bank then searched over the cleared ranges; an overrun of
       a two-block job at 90 percent backpressure with a UCI job behind it
   * - uci_common
     - 1
     - a UE on a common search space (n_RNTI 0) whose UCI fields differ from
       its PDCCH fields, next to a UE with the same PDCCH fields, over two
       epochs with a change of the UCI word
   * - uci_reset
     - 1
     - a reset with six payload entries held and an LLR packet under way, an
       access in the first cycle after it, then eight pushes that all find
       an entry

The CI line ``unit user`` runs a test of the whole block written as a new
user would write it, from *Interface* and ``sw/hps_regs.h`` alone
(``dv/tests/user/hps_user_tb.sv``, top ``hps_user_tb``). It drives the flat
ports of ``hps_top`` with plain APB and AXI4-Stream transactions, without
the model, the monitors or the bound checkers, and decodes the report
packets by their documented format. It configures one UE, loads the slot
counter and commits, runs a loopback generate job without noise (its 216
symbols compared with ``hps_m_encode_dci``, the only figure taken from the
C model) and a search job whose hit returns the payload and RNTI, then
LATE jobs of both queues, an abort of a slot whose jobs wait, an overrun of
a symbol packet held by the sink (held beat, truncating beat and symbol
count), a late commit, a dropped LLR beat and an unmapped read. It checks
every header field, ``STATUS``, ``SEQUENCE``, the counters, ``IRQ_STATUS``
and ``irq`` against the values the document gives.

No code of the block's range holds a single-bit node under the node rules of
*Coding conventions*: over A = 12 to 140 at every AL the classifier finds
none, because the information set never holds an even leaf whose odd
neighbour is frozen. loopback512 therefore covers the other four kinds.

The CI set with its seeds is ``dv/tests/ci.txt``, together with the unit
tests, the model checks, the quick decoder study, the formal proofs
(``make formal``, Formal note) and the mutants. ``make test`` runs the lines
of the list ``JOBS`` at a time (by default the number of cores) and prints
their results in list order. A line marked ``# after: NAME`` starts once the
lines called NAME have ended (the noise statistics wait for the channel
test), and the make lines run one at a time after the simulations, because
they use many cores. The whole of ``.ci/run`` (install, lint, the
set, coverage and elab) took 14.7 minutes from a clean clone on 8 cores
that other jobs were also using. The mutant run is the last line and the
longest make line, with about 2,050 s of simulator time over its 93 rows at
eight rows at a time. A test runs
with ``make test TEST=name SEED=n``, which builds the testbench once into
``build/ci/vl_top/`` and runs it in Verilator and then in the team's
simulator. ``SIMS=verilator`` or ``SIMS=event`` runs it in one simulator
only, ``PLUSARGS`` adds plusargs to the run, and ``TIMEOUT`` (900 s) bounds
each run. ``make reconfig-long`` runs the 200-slot test with a four-hour
bound.

Results
-------

The tests below ran on the RTL with the special nodes, the metric stop, the
threshold table and the registered APB path, in both simulators from a
random start state. The budget figure is the number of cycles from the
measured strobe to the last report beat.

.. list-table::
   :header-rows: 1

   * - test
     - seed
     - cycles
     - Verilator
     - event simulator
   * - budget
     - 1
     - 30,422 (budget figure 14,058)
     - pass
     - pass
   * - budget, ``+rpt_stall=50``
     - 2
     - 29,391 (budget figure 13,027)
     - pass
     - pass
   * - both_finish
     - 1
     - 10,868
     - pass
     - pass
   * - abort_stall
     - 1
     - 28,306
     - pass
     - pass
   * - table_full
     - 1
     - 104,489
     - pass
     - pass
   * - abort_cores
     - 1
     - 32,467
     - pass
     - pass
   * - abort_reset
     - 1
     - 12,218
     - pass
     - pass
   * - strobe_apb
     - 1
     - 16,458
     - fails
     - fails
   * - loopback512
     - 1
     - 13,072
     - pass
     - pass
   * - reconfig
     - 3
     - 316,126
     - pass
     - pass
   * - regs
     - 11
     - 6,025
     - pass
     - pass
   * - ugen
     - 1
     - 150,732
     - pass
     - pass
   * - ugen
     - 2
     - 151,587
     - pass
     - pass
   * - uci_abort
     - 3
     - 110,271
     - pass
     - pass
   * - uci_abort
     - 4
     - 110,271
     - pass
     - pass
   * - uci_coding
     - 1
     - 41,913
     - pass
     - pass
   * - uci_segment
     - 2
     - 30,688
     - fails
     - fails
   * - uci_invalid
     - 1
     - 15,643
     - pass
     - pass
   * - uci_payload
     - 1
     - 27,615
     - pass
     - pass
   * - uci_common
     - 1
     - 25,171
     - pass
     - pass
   * - uci_reset
     - 1
     - 13,295
     - pass
     - pass

The UCI rows ran on the first integration of the UCI generate chain.
uci_segment fails there because its job of A 1,012 at E 1,086 (one block
of K 1,023) never sends a symbol and ends OVERRUN. The hps_dci change that
counts the payload windows of a block one bit wider lets it pass in both
simulators, with every UCI test, and the PDCCH tests pass in Verilator with
it. On that integration regs and strobe_apb also fail, on the hps_enc
checker's a_pdcch_one_block, and pass with the later hps_dci and hps_enc.

In budget (seed 1) core 0 ran 49 decodes and idled 257 cycles and core 1 ran
47 decodes and idled 810 cycles between the strobe and the last report. The
48 decodes at the wrong size end early, so the figure is well inside the
60,000-cycle budget. both_finish saw both cores finish in
one cycle in each of its two windows (cycles 3,984 and 10,197), with the
third UE a consumer of both decodes.

With the present model and testbench the older top-level tests of the CI
set (loopback, shared, rnti, regs, stream, abort, overrun, symbols,
abort_random and noise) pass in both simulators. abort (seed 13), listed
as a known failure in the event simulator, passed there.

With the registered internal reset in place, we ran the new and changed
tests and the tests with resets in both simulators, with
``hps_tb_reset_chk`` bound:

.. list-table::
   :header-rows: 1

   * - test
     - seed
     - cycles, Verilator / event simulator
     - Verilator
     - event simulator
   * - reset_traffic
     - 1
     - 29,307 / 29,321
     - pass
     - pass
   * - abort_reset
     - 1
     - 12,220 / 12,220
     - pass
     - pass
   * - table_full
     - 1
     - 149,186 / 149,185
     - pass
     - pass
   * - regs
     - 11
     - 6,071 / 5,838
     - pass
     - pass
   * - stream
     - 13
     - 18,075 / 18,065
     - pass
     - pass
   * - strobe_apb
     - 1
     - 16,451 / 16,450
     - pass
     - pass
   * - user (``unit user``)
     - 1
     - 2,364 / 2,354
     - pass
     - pass

strobe_apb passed in this run as well, and every top-level test of the CI
set passes in the CI run. reset_traffic reached every reset cover point: symbols open in all three
resets, a report and an LLR packet open in the first, an access phase held
in R + 2 in every reset, two resets of three cycles, and one strobe each in
R + 1 and R + 2. table_full saw 3 ``TABLE_FULL`` and 6 ``HITS_DROPPED``
reports, two of the latter in each window.

We showed that each new check fails when it is broken. On the RTL with the
old port reset (ports ungated by a registered reset) the checker failed
every top-level run at the power-up reset (``s_axis_llr_tready`` high in R). Changed copies of the checker, run in the
event simulator, failed for an access expected one cycle later, a strobe
holding the access one cycle longer, a minimum reset of four cycles, an
``irq`` rule never released by a write, the inverted LLR rule, and each
quiet rule extended past R + 2. In table_full, a ``TABLE_FULL_COUNT``
expected as 3 after the second window and a model that missed the third
``HITS_DROPPED`` header each failed the run. The user test failed with one
symbol, one payload bit, the symbol count of the cut packet or the epoch
after the late commit changed in its expectations.

The table below was measured before those changes and has not been
repeated on the present RTL:

.. list-table::
   :header-rows: 1

   * - test
     - cycles
     - Verilator
     - event simulator
   * - loopback
     - 36,460
     - pass
     - pass
   * - shared
     - 9,890
     - pass
     - pass
   * - rnti
     - 19,674
     - pass
     - pass
   * - regs
     - 5,503
     - pass
     - pass
   * - stream
     - 19,426
     - pass
     - pass
   * - abort
     - 14,368
     - pass
     - pass
   * - overrun
     - 9,793
     - pass
     - pass
   * - symbols
     - 15,556
     - pass
     - pass
   * - reconfig
     - 184,199
     - pass
     - pass
   * - abort_random
     - 151,983
     - pass
     - pass
   * - noise
     - 165,438
     - pass
     - pass

Every test of the CI set passes in both simulators. loopback, shared, rnti,
stream, abort, overrun and symbols also pass with seeds 1, 2 and 99 in
Verilator.

``make reconfig-long`` is measured in the event simulator and is not run in
Verilator. On the release RTL, with the registered reset and the normalised
metrics, reconfig_long (seed 1) passed there: 15,179,668 cycles over 200
slots at full load, 800 generate and 1,600 search reports all OK, a commit
every slot, no overrun and 79.9 million checks, in about 28 minutes of a
shared machine.

Simulation speed of the whole block with the full testbench and its
monitors, for reconfig (184,199 cycles): 37 s in Verilator on one thread,
about 5,000 cycles a second, and 21 s in the event simulator after a compile
of about 5 s, about 8,800 cycles a second, with its processor time about
twice its elapsed time. Idle cycles cost less, so the 200-slot run, whose
slots are mostly idle, reached about 10,800 cycles a second of processor
time. The Verilator build takes about 5 minutes.

Gate level
----------

``make gls`` runs unit testbenches on netlists of synthesis, to show that no
control state relies on an initial value and that the reset reaches every
register that needs it. Each case synthesizes its units as ``make
synth-UNIT`` does and runs the unit test on the netlist in the event
simulator, in four states with every register and RAM word unknown at the
start, with the kit's cell models and without timing. A unit whose estimate
misses the clock is still simulated. The ``hps_scl_units`` case runs the
netlists of hps_scl_ctrl and hps_scl_path inside the RTL of the rest of the
decoder core, under the core's unit test.

``make gls-hps_top`` runs the top-level loopback test in the same way on the
netlists of all eleven units, connected by the RTL of ``hps_top``, which
holds only the registered reset copies and the gating of the port
handshakes. The flat netlist of ``make synth`` cannot take the top-level
testbench, because the reference model learns of every dispatch, unit
report and noise draw from monitors on the interfaces between the units,
which a flat netlist does not have.

- A unit with interface ports runs behind a hand-written adapter of the same
  name in ``dv/gls``, which connects each interface member to its own port
  of the netlist. hps_sort, hps_scl_ctrl and hps_scl_path have flat ports
  and need none.
- The RAM macros run on our own models in ``dv/gls``. They read, write and
  hold as the flop array of the RAM wrapper does. An unknown enable, write
  enable or address makes the read data unknown, and the whole array too
  when a write may have happened.
- A netlist has no inner signals, so with ``HPS_GATE_LEVEL`` defined the
  testbenches leave out the bound checkers of the units under test, the
  formal checkers bound in the slot and search testbenches, the search
  testbench's check that the decode table and the hit memory are empty after
  each phase, and the core testbench's look at the hps_scl_ctrl registers in
  its hold test. The top-level run leaves out every unit checker bind and
  keeps the load monitor and the checkers bound to the ports of ``hps_top``.
- The checkers of hps_regs, hps_slot, hps_srch, hps_llrbuf and hps_scl are
  each split in two in ``dv/checkers``: ``hps_UNIT_port_chk`` holds every
  assertion whose signals are all ports of the netlists, and
  ``hps_UNIT_inner_chk`` the assertions on inner signals, which takes its
  start of checking from the port checker bound beside it. RTL runs bind
  both (``hps_UNIT_port_binds.sv`` and ``hps_UNIT_inner_binds.sv``), gate
  level binds the port checker alone with the same bind file, to the
  adapter, or to hps_scl in the ``hps_scl_units`` case, where the ports are
  those of hps_scl_ctrl and hps_scl_path. The adapters of hps_slot and
  hps_srch carry the unit's ``Depth`` and ``Jobs`` parameters for that
  bind. The port checkers of hps_regs, hps_slot, hps_srch and hps_llrbuf
  also run in the top-level loopback. The hps_sort checker and the core
  testbench's metric trace read only ports and are bound unchanged. The
  reference-model comparison of every test is kept.

The assertions left out are these:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - unit
     - assertions on inner signals
   * - hps_regs
     - commit and epoch steps, ``irq`` against the status and enable
       registers, the W1C rule of the status bits
   * - hps_slot
     - jobs in their window and epoch, no issue in a strobe or kill cycle,
       every property of the formal checker
   * - hps_srch
     - dispatch epoch, release order, decode table states and unique keys,
       freed entries after a kill, hit memory space, every property of the
       formal checker
   * - hps_llrbuf
     - held beats, packet word bound, drop pulse, quiet write port in reset,
       bank conflict and read latency
   * - hps_scl
     - buffer halves and lifecycle of hps_scl_ctrl, the early end of a dead
       list, the base and metric normalisation of hps_scl_path, and in the
       top-level run every assertion of its checker and of the hps_sort
       checker
   * - hps_dci, hps_cons, hps_enc, hps_rm, hps_chan, hps_rr
     - every assertion of their checkers (top-level run only)

Results, from ``make gls`` and ``make gls-hps_top`` with ``GLS_SEED=1``
(seconds are elapsed, with processor seconds in parentheses, on a shared
machine):

.. list-table::
   :header-rows: 1

   * - case
     - netlists (cells)
     - synthesis (s)
     - simulation (s)
     - result
   * - hps_sort
     - hps_sort (6,356)
     - 6 (6)
     - 2 (2)
     - pass, 15,926 checks
   * - hps_regs
     - hps_regs (28,580)
     - 23 (23)
     - 3 (4)
     - pass, 475,633 checks
   * - hps_llrbuf
     - hps_llrbuf (28,434)
     - 33 (33)
     - 5 (5)
     - pass, 16,443 words and 89,448 reads
   * - hps_slot
     - hps_slot (31,351), hps_regs in RTL
     - 24 (23)
     - 6 (7)
     - pass, 591,980 checks
   * - hps_srch
     - hps_srch (90,703)
     - 59 (67)
     - 23 (26)
     - pass, 15 phases, 132 reports
   * - hps_scl_units
     - hps_scl_ctrl and hps_scl_path (153,205)
     - 141 (188)
     - 83 (102)
     - pass, 287 decodes
   * - hps_top
     - all eleven units (1,277,989 with both cores)
     - 557 (861)
     - 124 (185)
     - pass, loopback in 30,995 cycles with 192,218 checks, as in the RTL

``make gls`` took 6.8 minutes and ``make gls-hps_top`` 11.4 minutes, of
which the synthesis of hps_scl took 6. With the port and inner checkers
split, ``make gls-hps_top`` passed again on a busier machine in 13.7 minutes
(602 s of synthesis, 218 s of simulation). The hps_sort case is the shortest
and runs in the CI set (``make gls-hps_sort``). The other cases and the
top-level loopback run only by hand. A copy of hps_regs without the reset of
``IRQ_ENABLE`` failed its case at the first read of the register after
reset, with unknown read data.

Cover points
------------

The points below must each be reached at least once across the Verilator
runs of the CI set, or ``make coverage`` fails. A name with a dot is a
``cover property`` of a checker bound into ``hps_top`` (instance and label),
counted by Verilator's user coverage. Every other name is printed by the
top-level testbench at the end of its summary as a line ``cover NAME COUNT``,
and the counts are summed over the top-level runs. A point that no run
prints counts as unreached.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - point
     - counts
   * - ``report_gen_ok``, ``report_gen_aborted``, ``report_gen_overrun``,
       ``report_gen_late``, ``report_gen_invalid``
     - generate reports with each status
   * - ``report_search_ok``, ``report_search_aborted``,
       ``report_search_overrun``, ``report_search_late``,
       ``report_search_invalid``
     - search reports with each status
   * - ``hit_al1``, ``hit_al2``, ``hit_al4``, ``hit_al8``, ``hit_al16``
     - hits at each aggregation level
   * - ``hit_repetition``, ``hit_puncturing``, ``hit_shortening``
     - hits of each rate-matching mode
   * - ``hit_al1_last_puncturing``, ``hit_al1_first_shortening``,
       ``hit_al2_last_puncturing``, ``hit_al2_first_shortening``
     - hits at the largest A that punctures and the smallest A that
       shortens, at AL 1 and AL 2
   * - ``shared_decode``
     - decodes consumed by more than one UE
   * - ``skipped_candidate``
     - search reports with ``SKIPPED``
   * - ``rnti_not_configured``
     - decodes whose CRC is valid under an RNTI that no searching UE has
   * - ``table_full_ok``, ``hits_dropped_ok``
     - OK search reports with ``TABLE_FULL`` and with ``HITS_DROPPED``
   * - ``both_finish``
     - cycles in which both cores finish with a shared consumer
   * - ``report_header_stalled``
     - report headers held on ``m_axis_rpt`` across an abort and a strobe
   * - ``truncated_aborted``, ``truncated_overrun``
     - symbol packets truncated by an abort and by an overrun
   * - ``commit_in_strobe``, ``push_in_strobe``
     - commits and pushes taken in the strobe cycle
   * - ``late_commit``
     - commits that set ``LATE_COMMIT``
   * - ``push_full_gen``, ``push_full_search``
     - pushes to a full generate and a full search queue
   * - ``unmapped_access``
     - APB accesses to an unmapped address
   * - ``llr_drop_before_start``
     - LLR beats dropped before the first first beat or before the slot
       counter is loaded
   * - ``llr_drop_past_slot``
     - LLR beats of a slot before the current one
   * - ``llr_drop_past_word``
     - LLR beats past word 2,047
   * - ``llr_drop_after_last``
     - LLR beats without the first bit after a packet's ``tlast``
   * - ``u_chk_llr.stalled``, ``u_chk_sym.stalled``, ``u_chk_rpt.stalled``
     - cycles with ``tvalid`` high and ``tready`` low on each stream
   * - ``u_chk_llr.packet_end``, ``u_chk_sym.packet_end``,
       ``u_chk_rpt.packet_end``
     - beats with ``tlast`` on each stream
   * - ``u_chk_apb.waited``
     - APB wait states
   * - ``u_chk_apb.errored``
     - APB accesses completed with ``pslverr``
   * - ``reset_mid_symbols``, ``reset_mid_report``, ``reset_mid_llr``
     - resets with a symbol, report or LLR packet open at F
   * - ``reset_apb_held``, ``reset_shortest``
     - resets with an access phase open in R + 2, and resets of three cycles
   * - ``reset_strobe_r1``, ``reset_strobe_r2``
     - strobes in R + 1 and R + 2

Coverage
--------

Every Verilator binary of the CI set is built with line, branch and user
coverage (``--coverage-line --coverage-user --coverage-per-instance``), so
``make test`` collects the counters while it runs the tests and no test runs
twice. Sources under ``dv/`` get no line counters, because they would only
slow the runs, but their cover properties are kept. Each unit and top-level
run writes its own file to ``$(BUILD)/ci/coverage/ci/``, and a run of the
whole set empties that folder first. The event simulator counts no coverage.
``make coverage`` merges the files of the last ``make test`` into
``$(BUILD)/coverage/merged.dat``, writes annotated sources to
``$(BUILD)/coverage/annotated/`` and runs ``dv/coverage/check.py``.

The counters roughly double the processor time of a run (loopback, seed 7,
took 28.6 s against 15.3 s without them). ``COVERAGE=0`` builds the binaries
without counters into folders of their own (``vl_top_plain``), and ``make
reconfig-long``, ``make et`` and ``make fer`` use it.

The figures cover the files of ``rtl/hps.f`` only. Counters of the same
source line are summed over instances and runs.

- A line is covered when a block that contains it ran at least once.
- The branches are the arms of every ``if`` (with the implied ``else``), every
  ``case`` item including ``default`` and both arms of every ``?:`` that
  Verilator counts.

The check prints every line and branch that no run reached, the totals and
the count of every cover point. It fails in these cases:

- the total of lines or of branches is below 90 percent;
- a cover point above is unreached;
- a unit or top-level run of the list left no counters, unless the list marks
  it as a known failure, which the check prints;
- an exclusion has no reason, no longer holds its text or matches no counter;
- an input is missing or cannot be read, or holds a line the check cannot
  parse.

A failing run ends in ``$fatal`` and writes no counters, so a failing test
also fails the coverage check. We tried each failure once on copies of the
counters of the CI set:

- without the counter file of the stream test, the check named that run and
  the three LLR drop points that only it reaches;
- with a point added to the table that no test prints, it named the point;
- with the counters of every sixth source line set to zero, it gave 83.7
  percent of lines and 83.3 of branches and failed on both;
- with a line that is not a counter, a missing merged file, an exclusion whose
  text was changed and one without a reason, it named the line, the file or
  the entry.

Every case ended with status 1.

Exclusions are listed in ``dv/coverage/exclusions.txt``, one line or range per
entry with the text of its first line and a reason. An entry whose first line
no longer holds that text, or that matches no counter, fails the check, so the
list cannot drift onto other code as the RTL changes. The entries fall into
four groups:

- constant functions that build ROM tables and jump matrices for localparams
  and run only at elaboration;
- ``if`` and ``case`` arms whose body is a bare ``return``. Verilator 5.052
  never counts such an arm or its line, however often it is taken, so these
  arms are unmeasured rather than reached;
- ``default`` arms of cases whose other items cover every value that can
  occur;
- arms that legal traffic never takes. hps_rm sets ``last`` on every beat
  without a symbol, so hps_chan never retires such a beat in the middle of a
  job. At most four channel LLRs of -31 to +31 are summed in hps_rr, so the sum
  never falls below -127.

Over the 33 Verilator runs of the CI set, ``make coverage`` measured 3,034 of
3,034 lines (100.0 percent) and 1,224 of 1,225 branches (99.9 percent) after
the 16 exclusions, and every cover point of the plan was reached. Twelve
points were reached exactly once: ``report_gen_late``,
``report_search_invalid``, ``hit_al1_last_puncturing``,
``hit_al2_last_puncturing``, ``hit_al2_first_shortening``,
``rnti_not_configured``, ``table_full_ok``, ``report_header_stalled``,
``commit_in_strobe``, ``late_commit``, ``push_full_gen`` and
``push_full_search``. Without the two exclusions of hps_chan and hps_rr, the
same counters give 3,035 of 3,037 lines and 1,226 of 1,229 branches.

The holes of the previous run were closed or placed as below.

.. list-table::
   :header-rows: 1
   :widths: 24 40 36

   * - unit
     - case
     - outcome
   * - hps_regs
     - a ``SLOT_LOAD`` write with the strobe of byte 3 low
     - reached by the top-level regs test
   * - hps_dci, hps_enc, hps_rm
     - a kill in the cycle a job enters or leaves the unit
     - reached by the gen_front unit test, which kills one job at a time at
       every cycle from its offer to its last beat
   * - hps_chan
     - a retired beat without a symbol that is not the last of its job
     - excluded, because hps_rm never sends one
   * - hps_rr
     - a combined LLR below -127
     - excluded, because legal LLRs sum to at least -124
   * - hps_srch_disp
     - a kill while a dispatch waits in ``Request``
     - reached by the srch unit test, with the construction stand-in held
   * - hps_srch_walk
     - a walk ended in ``Begin`` by a kill or by an entry that is no longer
       current
     - reached by the srch unit test, with kills 0 to 4 cycles after the
       first core result
   * - hps_scl_path
     - the common metric base saturating at ``BaseMax``
     - not reached, and left to the decoder designer, who decides whether
       it can occur

Review cases
------------

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - case
     - covered by
   * - R1
     - every top-level decode runs with the checkpoints of its epoch and is
       checked against the model; the decode-time figure is not measured at
       the top level
   * - R2
     - rnti (AL 1 with sizes 39 and 100)
   * - R3
     - both_finish (both cores finish in one cycle with shared consumers);
       budget and reconfig keep both cores busy
   * - R4
     - shared (second half)
   * - R5
     - abort (first part), overrun
   * - R6
     - abort and abort_cores (both cores busy with overlapping candidates),
       abort_reset, abort_random (aborts at random cycles of random
       traffic)
   * - R7
     - reconfig, overrun
   * - R8
     - symbols
   * - R9
     - abort (first part)
   * - R10
     - stream
   * - R11
     - reconfig_long as its own target, in either simulator; speed measured
       above
   * - R12
     - ``make fer`` (2,000 loopback frames of each accuracy pair through the
       whole block, each frame matched to the model), outside the CI set
   * - R13
     - not covered by simulation
   * - S1, S2, S6
     - not at the top level (decoder study)
   * - S3
     - overrun
   * - S4
     - stream, regs
   * - S5
     - overrun (reports held across a strobe), abort_stall (a report held
       across an abort and a strobe while the next window stores hits)

Not yet covered
---------------

- No code of the block's range holds a single-bit node, so no top-level
  decode runs one.
- ``TABLE_FULL_COUNT`` is checked only up to 3, and ``HITS_DROPPED_COUNT``
  from 0 over two windows and then across its saturation. The number of
  reports flagged ``HITS_DROPPED`` in a window depends on the order in which
  shared decodes store their hits, so the case gives no exact figure and
  the model counts the flagged headers. No test writes a flag
  counter or clears its status bit in the cycle in which a flagged header
  leaves, although the model handles both cases.
- The FER and early-termination figures are measured at the top level by
  ``make fer`` and ``make et`` only, outside the CI set. The CI set holds the
  short ``et`` test, which checks that the metric stop fires and matches the
  model.
- The budget figure is measured with the candidates that the budget names,
  whose wrong-size decodes end early; a window of 96 full decodes at N = 512
  is not measured.
- reconfig_long ran to its end at the budget's load in the event simulator
  (15,179,668 cycles in 43 minutes on a loaded machine). The Verilator run,
  at about 2,000 cycles a second by the reconfig test, had not finished at
  the time of writing.
