hps_slot
========

hps_slot keeps the slot counter and the two job queues. It stamps every job
with its epoch and status, dispatches jobs in queue order when their window
opens, marks jobs that an abort or a closed window ends, broadcasts the kill
that ends them downstream, holds the payloads of UCI generate jobs, and
merges the generate and search reports onto the report stream. It is parameterized by the queue depth (``Depth``, a power of
two, ``QueueDepth`` = 64 in the block) so that the job-tracking properties can
be proved at small sizes.

The unit has four parts: the slot counter and strobe sequencer in
``hps_slot``, one ``hps_slot_queue`` per queue (the search queue is the same
module with a window lag of one slot) and the report merge in
``hps_slot_merge``.

Strobe processing
-----------------

Every strobe starts four cycles of strobe processing. A strobe starts a slot
when the counter is loaded or ``SLOT_LOAD`` is armed. The new slot s is the
armed value, or the current slot + 1 (modulo 2^16).

.. list-table::
   :header-rows: 1

   * - cycle
     - hps_slot
     - hps_regs
   * - 0 (strobe)
     - takes the armed load (``slot_load_taken``); registers s; lowers push
       and abort ready; stops issue from the queues
     - holds the APB access
   * - 1 (begin)
     - ``host.begin_valid`` with s; kill broadcast (OVERRUN, generate slot
       s - 1, search slot s - 2); every queue entry's tag compared with s
     - commit if due: copy shadow to active bank of parity epoch + 1, epoch + 1
   * - 2
     - marks OVERRUN from the compares and gives the new epoch to the OK
       entries tagged s; epoch of the previous slot becomes the old current
       one, the current one the new epoch; slot counter becomes s
     - holds
   * - 3 (slot start)
     - ``slot_start`` high, ``slot`` = s and ``fill_bank`` = s mod 2 on
       ``slot_bus``
     - holds
   * - 4
     - pushes and issue resume
     - accesses complete again

A strobe that starts no slot (before the first load) still holds the APB and
the queues for the four cycles, so the timing seen by the host never depends
on the state of the counter. The interface requires strobes at least 64
cycles apart.

The kill goes out in cycle 1, two cycles before ``slot_start``. A generate
job of slot s - 1 therefore stops before ``fill_bank`` turns to the new bank,
and a loopback job cut by the overrun can still clear its CCE range in bank
(s - 1) mod 2, which the search window of slot s - 1 reads.

Queues
------

Each queue keeps, per entry, the slot tag, epoch, status, a valid bit and a
window-open bit in flops, and the descriptor with its sequence number and UE
in a two-port RAM (``hps_ram_tp``, 64 x 306 bits for generate and 64 x 390
for search, five and seven 64-bit tiles under ``HPS_RAM_MACROS``). The RAM
word is the descriptor, the UE, the sequence number and two flags of the
push, so its width follows ``gen_desc_t`` and ``srch_desc_t``. The queue is a ring with a write and a read pointer and a count.
``host.gen_count`` and ``host.srch_count`` are the entries in the ring, not
counting the two dispatch stages.

Push
~~~~

A push is taken when the request is raised outside strobe processing and the
queue is not full. The window of a tag t is open during slot t for a
generate job and slot t + 1 for a search job. With w the tag whose window is
open now (the current slot, or the current slot - 1 for search):

.. list-table::
   :header-rows: 1

   * - tag t (signed 16-bit compare)
     - status
     - epoch
     - window open
   * - t before w
     - LATE, counted (``host.late_event``)
     - current epoch
     - no
   * - t = w
     - OK
     - generate: current epoch; search: previous slot's epoch
     - yes
   * - t after w
     - OK
     - current epoch, restamped by the strobe that begins slot t if the
       status is still OK
     - no

Before the counter is loaded every push takes the second row's status with the
current epoch and a closed window, so it waits. The first slot start then
marks and restamps it like any other queued job.

Marking
~~~~~~~

Tag compares over all entries are registered in the cycle of the request and
applied one cycle later, and the status is checked again when it is applied,
so a status other than OK is never changed. At the begin of slot s
(cycles 1 and 2):

- entries whose tag is before their window slot (generate: before s; search:
  before s - 1) and whose status is OK become OVERRUN;
- entries tagged s whose status is OK take the new epoch;
- the window-open bit becomes (tag = s) for generate and (tag = s - 1) for
  search.

An ABORT write for slot a is taken in cycle A0 when no strobe processing is
under way. The kill (ABORTED, both slots a) goes out in A1 together with the
compare, and in A2 entries tagged a with status OK become ABORTED. Issue is
stopped in A1 and A2, and an entry that a push fills in those cycles is not
marked, so a job pushed for slot a after the abort runs normally. Because no
abort is taken in cycles 0 to 3 of strobe processing, an abort taken before
a strobe has marked its entries by cycle 1, and the restamp in cycle 2 sees
their final status.

Dispatch
~~~~~~~~

The head entry is issued when it is valid and either its status is not OK
(a token leaves at once) or its window is open. An OK job whose window has not
opened blocks the queue. Issue is stopped during strobe processing and in A1
and A2 of an abort, which also covers every kill cycle, so an entry never
leaves the ring in a cycle where a kill could miss it.

.. list-table::
   :header-rows: 1

   * - stage
     - holds
     - on a kill for its tag
   * - read
     - tag, epoch and status of the issued entry while the RAM is read
     - status OK becomes the kill status
   * - dispatch register
     - the job on ``gen_job`` or ``srch_job``
     - status OK becomes the kill status

The job moves from the read stage to the dispatch register when the register
is empty or being taken, so a queue can dispatch one job a cycle. In that
cycle the UE record is read from the active bank of the job's epoch parity
(``cfg_gen`` or ``cfg_srch``) and stored with the job. A job whose status is
still OK after a kill of the same cycle, and whose UE is not valid, becomes
INVALID. PBCH jobs are the exception, below. A job's ``seq`` is the number of pushes before it in its queue since
reset, modulo 256.

PBCH jobs
---------

A PBCH job names no UE. Each push writes two flags into the RAM word beside
the descriptor: ``no_ue`` for a job of KIND 1 on either queue, and
``invalid`` for a PBCH generate job that breaks one of its INVALID rules
(CELL above 1,007, LMAX 3, SSB not below L_max, KSSB with L_max 64, or
W above 1,832, which is 4W + 864 above 8,192). At the move into the dispatch
register a job with ``no_ue`` skips the UE check and takes a zero snapshot,
and a job with ``invalid`` becomes INVALID if its status is still OK after
a kill of that cycle. The outcome is the one a check at dispatch would give,
because the rules depend on the descriptor alone and the status is set in
the same place and order as for the UE check. The search queue writes
``invalid`` as zero, because the search controller checks a PBCH decode
job when it takes it in.

We make the compares at the push rather than on the RAM read data. The push
path starts at the staging flops of hps_regs and ends at the RAM write, while
the read path already carries the UE select and the snapshot multiplexer into
the dispatch register, so the checks cost no dispatch cycle and no stage.

UCI payloads
------------

The payload store holds eight entries of 1,728 bits for UCI generate jobs.
An entry is held from the UCI push that takes it until hps_dci releases it on
``pay``, and only a release or a reset frees it.

We keep one held bit per entry. A UCI push takes the lowest free entry in its
push cycle and writes its index into ``pay_entry`` of the descriptor that
enters the generate queue, and a PDCCH push gets zero there. A release sets
the entry free at the end of its cycle. ``host.pay_free`` is a flop loaded
with "some entry is free after this cycle", so hps_regs judges a UCI push
against the state of its take cycle and never sees a release of the same
cycle. A UCI push never meets eight held entries, because hps_regs refuses
it while ``pay_free`` is low.

The push also starts the copy. In the 27 cycles after it, word w of the
staging words (bits 64w + 63 to 64w of ``host.uci_payload``) is written to
word w of the entry, one word a cycle, and ``host.pay_busy`` is high. hps_regs
holds payload writes and UCI pushes for those cycles, so the staging words
cannot change under the copy.

The store is two ``hps_ram_tp`` tiles of 128 x 64 bits (one
``fakeregfile_128x64`` each under ``HPS_RAM_MACROS``), entries 0 to 3 in the
first and 4 to 7 in the second, each entry at 32 words of which 27 are used.
The copy writes one tile and a read can use either tile in the same cycle.
A read on ``pay`` with ``rd_en`` in cycle t gives ``rd_data`` in cycle t + 2,
one cycle for the tile and one for the flop after the tile select.

.. list-table::
   :header-rows: 1

   * - event
     - payload store
   * - UCI push taken in cycle t
     - lowest free entry held from t + 1; copy in t + 1 to t + 27;
       ``pay_busy`` high in t + 1 to t + 27
   * - generate issue during a copy
     - held, the job leaves the ring after the copy
   * - release from hps_dci
     - entry free from the next cycle, whatever the job's status
   * - abort, overrun, LATE or INVALID
     - no change; the token passes hps_dci, which releases the entry
   * - reset
     - every entry free, no copy running

Generate issue waits while ``pay_busy`` is high. A UCI job leaves the ring
at the earliest in the cycle after its own copy ends and reaches ``gen_job``
two cycles later, so hps_dci never reads an entry that is still being
copied. A job already in the read stage or the dispatch
register when a copy starts is dispatched as usual, because its own payload
was copied before it left the ring.

Report merge
------------

``gen_rpt`` and ``srch_rpt`` are merged onto ``rpt_out`` at packet
boundaries. When both offer a first beat, the source not served last goes
first. A two-entry buffer sits in front of ``rpt_out``, so the ready signals of
the inputs are functions of flops only, and ``rpt_out.valid`` is low from the
first reset edge. Every header beat that leaves with status OVERRUN pulses
``host.overrun_event`` for ``OVERRUN_COUNT`` and the ``OVERRUN`` interrupt bit.
In the same way, a search report header that leaves with TABLE_FULL or
HITS_DROPPED set pulses ``host.table_full_event`` or
``host.hits_dropped_event``, both in one cycle when both flags are set.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - function
   * - ``clk``, ``rst_n``, ``slot_strobe``
     - in
     - clock, synchronous reset, slot strobe
   * - ``host``
     - slot
     - pushes, abort, slot load, begin cycle, epoch, counts, sequence numbers,
       late, overrun and report flag events
   * - ``cfg_gen``, ``cfg_srch``
     - reader
     - UE record of the dispatched job
   * - ``pay``
     - store
     - payload reads of hps_dci, two cycles from address to data, and entry
       releases
   * - ``slot_bus``
     - source
     - ``slot_start``, ``slot_loaded``, ``slot``, ``fill_bank``, ``kill``
   * - ``gen_job``, ``srch_job``
     - source
     - dispatched jobs with their snapshot, epoch, status and sequence number
   * - ``gen_rpt``, ``srch_rpt``
     - sink
     - report packets of the two pipelines
   * - ``rpt_out``
     - source
     - merged report stream

Decisions
---------

- The begin cycle, the kill and the slot start are spread over cycles 1 to 3
  so that the commit copy, the tag compares and the status update each have a
  cycle of their own. The four cycles of strobe processing hide all of it from
  the host.
- Jobs pushed before the first ``SLOT_LOAD`` wait with a closed window. There
  is no current slot to judge them against, and the first slot start marks any
  whose window has already passed as OVERRUN.
- A LATE job takes the current epoch. It never runs, and its report still
  carries a defined epoch.
- Only entries whose status is still OK are restamped. A job aborted before
  its slot begins therefore reports the epoch of its push, whether its token
  left the ring at once or still waited behind a job of a later slot when the
  strobe came. Restamping every entry of the tag would make that epoch depend
  on the queue contents.
- OVERRUN is counted from report headers. Jobs that a strobe ends downstream
  are only known by their reports.
- A kill in the cycle a job enters the dispatch register is applied before the
  UE check, so such a job reports ABORTED or OVERRUN rather than INVALID. The
  same holds for the PBCH field checks.
- The PBCH field checks are computed at the push and applied at dispatch,
  which keeps the range compare of W and the SSB compare off the RAM read
  path. Two bits of RAM word per entry are the cost.
- The payload store is two register-file tiles instead of one 256-word
  memory, because the kit has no two-port macro of 256 x 64. The copy and
  the reads of hps_dci need separate ports, so a single-port 256-word macro
  was not taken.
- A copy holds generate issue rather than the dispatch handshake, which
  keeps the AXI4-Stream rule on ``gen_job`` and still keeps every UCI job
  behind its own copy.
- A ``SLOT_LOAD`` after the first only changes the counter. Queued jobs are
  judged by range against the new slot, but the kill names only slots s - 1
  and s - 2, so a reload should be made with no job in flight.

Verification
------------

``dv/unit/slot`` runs hps_slot with hps_regs, driven over APB, against a queue
model written from the Interface note (``slot_tb_pkg``, which keeps the
register model of ``dv/unit/regs``). The testbench acts as the downstream
pipelines: it takes jobs with random backpressure, applies every kill to the
jobs it holds until their report header is offered, and returns one report per
job after a random delay. It checks every dispatched job against the model
head (window, sequence number, descriptor, status, epoch and snapshot), that
an eligible head leaves within 12 cycles, every kill broadcast, round robin at
the merge input and that every report leaves intact and in order, plus the
register reads (``LATE_COUNT``, ``OVERRUN_COUNT``, ``STATUS``, ``EPOCH`` and
the rest) and the slot bus after each strobe.

Directed sections cover pushes before the first load, the push rules of the
table above with LATE counting, INVALID after a commit, overrun of queued jobs
and of jobs held in the dispatch register and in flight, a push, a commit and
a search push in each cycle of strobe processing, aborts of queued, waiting
and in-flight jobs with a push for the aborted slot after the abort, an abort
while the dispatch stages drain in each of the four cycles after it, an abort
next to a strobe, an abort one, two and three cycles before the strobe of
its slot with a commit at that strobe and two aborted jobs held in the ring
of each queue behind a job of a later slot, a full queue, a reset in random
traffic and a slot counter wrapping through 0xFFFF. The section with the
aborts before the strobe fails unless the model finds those six aborted jobs
of each queue in the ring when their slot begins, and every one of them must
report the epoch of its push. Random traffic with commits, aborts, UCI and
PBCH pushes and random backpressure fills the rest, and the test fails unless
each queue has dispatched jobs of every status.

PBCH generate jobs are pushed with every UE record invalid and the UE bits of
word 6 set. A directed section puts each INVALID rule at its boundary (CELL
1,007 against 1,008 and 1,023, W 1,832 against 1,833 and 2,047, SSB 3 and 4
at L_max 4, 7 and 8 at L_max 8, 63 at L_max 64, KSSB at L_max 4 and 64, LMAX
3), expects three OK and eight INVALID dispatches, and then aborts PBCH jobs,
half of them invalid, while the dispatch stages drain in each of the four
cycles after the abort. The model judges a PBCH job by the rules of the
Interface note, expects a zero snapshot, and counts PBCH dispatches of every
status, each of which must occur. The slot checkers assert that an OK PBCH
job needs no valid UE and that a PBCH job carries a zero snapshot.

For UCI jobs the testbench also plays hps_dci on ``pay``. It reads all 27
words of the entry of every dispatched UCI job with status OK (and of some
tokens), with random gaps, checks each word two cycles later against the
staging words at the push, and then releases the entry. The model keeps the
held entries, predicts the entry of each push, ``pay_free``, ``pay_busy`` and
the accesses that wait for a copy, and allows a generate head to wait out a
copy. A directed section fills all eight entries with jobs of a later slot,
checks the refused ninth push and an accepted PDCCH push, aborts the jobs so
that their tokens free the entries, runs twelve UCI jobs of the current slot
under backpressure while later pushes copy, and resets with five entries held,
after which eight UCI pushes are taken (the first access after reset stages
the kind) and a ninth is refused. The test fails with fewer than 100 UCI
pushes, 50 waits for a copy or 1,000 payload words read.

The bound checkers assert that an entry is taken only while free and released
only while held, that a read or the copy addresses only a held entry, that
the copy never meets a read of its own entry, that no generate issue falls in
a copy, that ``pay_free`` and ``pay_busy`` follow the UCI pushes and releases
seen at the ports, and that at most eight entries are held.

.. code-block:: none

   verilator --binary --assert --timing -Wno-fatal -f dv/unit/slot/slot.f \
       --top-module tb -Mdir build/slot -o tb_slot
   build/slot/tb_slot +seed=1

The same file list runs in the team's simulator, whose command is kept in
``tools/``, also from a random start state of hps_slot.
