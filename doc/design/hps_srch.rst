hps_srch
========

hps_srch turns search jobs into decodes and decodes back into reports. It
takes each job from hps_slot in queue order, enumerates its candidates one a
cycle, and looks every candidate up in a decode table so that a candidate
shared by several jobs of a window is decoded once. Table entries go in
allocation order through hps_cons and on to hps_rr. When a core returns a
result, hps_srch walks the entry's consumers, checks each consumer's RNTIs
against the eight paths and writes the hits to a hit memory. Reports leave in
job order once all of a job's decodes have been walked.

UCI decode jobs share the queue, the job table, the decode table, the
dispatch and the report order. Each of their code blocks gets a table entry
of its own, and the winner of each block goes to a result store instead of
the hit memory (see UCI decode jobs below). PBCH decode jobs do the same
with one entry per SSB hypothesis, and their running winner is kept in the
job table (see PBCH decode jobs below).

The unit is split into eight parts, one module each.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - module
     - job
   * - ``hps_srch_jobs``
     - job table of 16 jobs in intake order, per-job flags and counters
   * - ``hps_srch_enum``
     - job intake, candidate enumeration and the skip rules
   * - ``hps_srch_table``
     - decode table of 128 entries, three-stage lookup, consumer lists,
       dispatch order
   * - ``hps_srch_disp``
     - construction request and decode command for the next entry
   * - ``hps_srch_walk``
     - result screening, consumer walk, RNTI check and hit shaping
   * - ``hps_srch_hits``
     - hit records, per-consumer hit lists and record ownership
   * - ``hps_srch_rpt``
     - report assembly in job order
   * - ``hps_srch_store``
     - UCI result store of 4 entries, payload words and block verdicts

An instance of hps_bch, the generate side's unit type, gives report
assembly the payload mask of PBCH reports. Shared types are in
``hps_srch_pkg``. The number of jobs held, the width of
the candidate ordinal, the number of table entries and the number of hit
records are parameters, so the control can be proved at small sizes.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 16 26 58

   * - port
     - interface and modport
     - use
   * - ``slot_bus``
     - ``hps_slot_if.sink``
     - only ``kill`` is used
   * - ``job_in``
     - ``hps_srch_job_if.sink``
     - search jobs with their UE snapshot, epoch and status
   * - ``cons``
     - ``hps_cons_if.client``
     - construction of (K, E) for the entry being dispatched
   * - ``dec_cmd``
     - ``hps_dec_cmd_if.source``
     - decode commands to hps_rr
   * - ``stop_rd``
     - ``hps_stop_if.reader``
     - metric-stop thresholds from the active bank of the register file
   * - ``result0``, ``result1``
     - ``hps_core_result_if.sink``
     - result registers of the two cores, released by ``ready``
   * - ``missing_in``
     - ``hps_missing_if.sink``
     - LLRs-missing flag of each entry, from hps_rr at its hand-off to a core
   * - ``rpt``
     - ``hps_rpt_if.source``
     - search reports to hps_slot

Jobs
----

A job is accepted when the enumerator is idle and the next slot of the job
table is free. The table is a ring of 16 slots. Intake writes the tail and
report assembly frees the head once the job's report has left. By then every
consumer record of the job has been walked or discarded by a kill, and its
hit records are freed with the report.

A record that has been walked can still be named by the entry that held it.
The walk counts a record as walked when it reaches it, and the same entry can
go on to walk records of later jobs. Until that entry is freed, its list head
(and its tail, if the record was the last) names the job, and the link read
of the walk's next step is addressed by the record. So the walk keeps a mask
of the jobs whose records it has passed in the current entry, and a slot of
the job table is not taken again while its bit is set. The mask is cleared
when the entry is freed, by the end of the walk or by a kill. Only the entry
under walk can hold such a record, because an entry is walked from head to
tail in one piece and every other entry with a record of a complete job has
already been freed. A job index is therefore reused only after the last entry
that names it is freed.

Each slot holds the report fields (status, sequence number, slot, UE, epoch),
the RNTIs and their valid bits, SIZE0, the SKIPPED, TABLE_FULL and
HITS_DROPPED flags, and three counters: consumers created, consumers walked
and hits stored. A job is complete when its last lookup has passed the commit
stage and either its status is not OK or every consumer has been walked.

Enumeration
-----------

The enumerator steps through AL code 0 to 4, start index 0 to count - 1 and
size index 0 and 1, one candidate a cycle. A count above 8 is taken as 8, and
AL codes with a count of zero take no cycles. A job with no candidates, or
with a status other than OK, produces one end marker and nothing else.

A registered check stage applies the rules of the Interface note to each
candidate (AL, cce, A):

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - condition
     - outcome
   * - size index 1 and SIZE1 equal to SIZE0
     - ignored, no flag
   * - A outside 12 to 140 (a size of zero included)
     - skipped, SKIPPED set
   * - cce + AL > 75
     - skipped, SKIPPED set
   * - A + 24 > 108 AL
     - skipped, SKIPPED set
   * - otherwise
     - lookup with the next candidate ordinal of the job

A lookup carries the job index, the ordinal (0 to 79, in enumeration order),
the key (slot, AL, cce, A, c_init), where c_init = (n_RNTI 2^16 + n_ID)
mod 2^31 from the snapshot, and the parity of the job's epoch. The last item
of a job carries an end marker, which sets the job's enumeration-done bit
when it passes the commit stage.
The enumerator walks every candidate even after the table has filled, so
SKIPPED depends only on the descriptor and the UE record.

A job takes one cycle to be accepted, one cycle per enumerated candidate and
one more cycle before the next job can be accepted.

Decode table
------------

Each of the 128 entries holds a state, a generation bit, the key, the epoch
parity of the allocating job and the head and tail of its consumer list, all
in flops.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - state
     - meaning
   * - Free
     - not allocated
   * - Pending
     - allocated, waiting in the dispatch order
   * - Issued
     - in hps_cons, hps_rr or a core, or its result is waiting
   * - Walking
     - its result walk has begun, it takes no more consumers

Pending and Issued entries are open. A lookup matches an open entry of the
same window with an equal key, so a candidate is decoded once however many
jobs ask for it until its walk begins. A lookup that arrives after the walk
has begun allocates a new entry and decodes again.

The lookup takes three cycles:

1. Compare. The key is compared with all 128 entries in parallel, and the
   match vector is registered.
2. Pick. Entries that closed or were reallocated at the last clock edge are
   masked out, the lowest remaining match is encoded, and the key is compared
   with the allocation made at that edge, which the compare stage could not
   see.
3. Commit. A lookup whose key equals that of the allocation made at the
   previous edge takes that entry, and the chosen entry must still be open
   and must not be beginning its walk in this cycle. The job's consumer
   record is then appended to the entry. Without a match a new entry is
   allocated.

An allocation at the previous edge can only come from the lookup one place
ahead, with that lookup's key. So the pick stage registers whether its key
equals the key in the commit stage, and the commit takes the bypass when
that bit is set and an allocation was made at the last edge. This keeps the
compare of the whole key off the commit decision, whose enables fan out to
the key, head and tail of every entry.

These bypasses keep an invariant that the checker asserts every cycle: no two
open entries share a key.

The key holds the slot but not the epoch, and an entry keeps only the epoch
parity of the job that allocated it. This is safe because every consumer of
an entry belongs to the same search window. The slot is part of the key, so
all consumers of an entry are jobs of one slot, and every OK job of slot s
carries the epoch of slot s, whether it was pushed during the slot before, in
the window, or earlier and restamped when slot s began. A job that is not OK
makes no lookup. The decode of an entry therefore reads the threshold bank
of the one epoch that all its consumers share, and no decode mixes two
tables.

A new entry takes the lowest free index, or the highest when the lowest was
taken at the previous edge (the free search is registered). It gets the next
generation bit and goes into the dispatch order, a FIFO of entry index and
generation. When no entry is free the job's TABLE_FULL flag is set, and that
lookup and every later lookup of the job are dropped, including lookups that
would have matched an open entry.

Consumer lists
--------------

A consumer record is named by its job index and ordinal (11 bits). An entry
keeps the head and tail record of its list in flops, and the link from each
record to the next is held in a 2,048 x 11 link RAM indexed by record. An
append writes the old tail's link one cycle after the commit, so the commit
decision does not reach the RAM inputs. A walk reads the links, and an append
wins the RAM port when both want it. A walk reads its first link at least
two cycles after the last append to its entry, so the link is always there.

Dispatch
--------

The first item of the dispatch order is held in flops with the entry's key and
epoch parity and a live bit: the entry is Pending with the item's generation.
When the held item is taken or is not live, the next item is loaded at the
next clock edge, from the FIFO, or straight from the allocation of that cycle
when the FIFO is empty, so an entry can be taken in the first cycle in which
it is Pending. The live bit of a loaded item is worked out from the state of
its entry with the changes of that cycle applied: a kill of its slot or the
take of the same entry ends it, and an allocation of the entry makes it live
when the new generation is the item's. A kill of the held item's slot clears
its live bit. So head items whose entry is no longer Pending with their
generation (freed by a kill, or freed and reallocated) are dropped one a
cycle, and the take depends on flops only: on the live bit and the state of
hps_srch_disp. The FIFO holds up to 127 items behind the held one, and no
entry is allocated while it is full.

The live head entry becomes Issued, and hps_srch_disp requests its
construction with K = A + 24 and E = 108 AL. The response and the key form the
decode command:

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``entry``, ``generation``
     - table entry and its generation bit
   * - ``slot``
     - the window's slot, used for flushes by tag
   * - ``bank``
     - slot mod 2
   * - ``al``, ``cce``, ``a``, ``c_init``
     - the key
   * - ``stop.index``
     - checkpoint c after (K x S_c) >> 4 information bits, with S_c in
       sixteenths from the package (``StopSixteenths``)
   * - ``stop.threshold``
     - the three thresholds of (epoch parity, AL code, K bin) from ``stop_rd``
   * - ``cons``
     - the construction response

The command is held in an output register, and the next construction request
overlaps it, so one entry a cycle can leave as long as hps_cons and hps_rr
keep up.

The threshold read is addressed from the entry taken for construction, from
the cycle after the take until the hand-off. The register file answers one
cycle after the address, and the hand-off comes at the earliest in the cycle
after the request, so the thresholds are settled when they are taken into the
command together with the construction response. A commit cannot change the
bank in that time, because the bank of an epoch is overwritten only after
that epoch's search window has closed, and the strobe that closes it kills
every entry of the window.

Result walk
-----------

A result is current when its entry is Issued with the same generation bit. A
result that is not current is released one cycle after it is first seen,
whatever the walk is doing, so a stale result never waits behind a walk. A
result stays in the core's result register for at most two cycles before that
release, while a freed entry needs a construction, a rate recovery and a
decode before it can be Issued again with any generation, so one generation
bit is enough.

The walk takes one current result at a time, core 0 first when both are
waiting. In its first cycle the entry becomes Walking and the walk latches the
entry's key, list head and tail, and a ranking of the eight paths: path l
ranks before path m when its full metric is smaller, or equal with l < m. The
result itself stays in the core's register until it is released.

For each consumer record in list order the walk checks the four RNTIs of the
record's job at once. For RNTI i with its valid bit set, path l matches when
it has not failed, its syndrome s has s[23:16] = 0 and s[15:0] equals the
RNTI. The hit is the matching path that ranks before every other matching
path. Each hit is then shaped and stored, one at a time in RNTI index order:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - hit field
     - source
   * - RNTI, AL, cce, A
     - the job's RNTI i and the entry's key
   * - size index
     - 0 when A equals the job's SIZE0, else 1
   * - metric
     - the path's full metric
   * - decode cycles
     - the result's cycle count
   * - payload
     - the path's decided bits 0 to A - 1 (CRC order, a_0 first) reversed,
       so that a_0 is bit A - 1

After the last RNTI the walk writes the record's hit list and counts the
record as walked for its job. After the tail record it releases the result
and frees the entry. A record takes four cycles plus four cycles per hit, and
a result about three more.

A decode that ends early because every path failed is walked like any other
result. No path matches, so each consumer record gets an empty hit list and
is counted as walked, and its jobs report in order with their own status.
The decode cycles of a hit are always the cycle count of the result that
produced it, so a shorter decode shows there when some path survives.

Hit memory
----------

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - memory
     - size
     - contents
   * - hit records
     - 256 x 220
     - cycles, 140-bit payload and the first hit beat; single-port RAM
   * - hit lists
     - 2,048 x 35
     - per consumer record: count (0 to 4) and up to four record indices;
       single-port RAM
   * - ownership
     - 256 x (1 + 4)
     - used bit and owning job per record, flops

The walk writes and report assembly reads. A walk write wins the port, and
the report waits a cycle. The free records are searched in two registered
steps, within groups of 16 and then over the groups, so the search sees the
ownership of two cycles before. A hit takes the lowest free record, or the
highest when the lowest was taken at one of the last two edges, and a freed
record can be taken two cycles after it is freed. When no record is free the hit is
dropped and the job's HITS_DROPPED flag is set. Whether a hit finds a free
record depends on when earlier reports leave, so the flag is timing
dependent. When a report's last beat has transferred, every record owned by
its job is freed in one cycle by a parallel compare of the owner tags.

The search can offer a free record in every cycle but one that follows hit
writes in both of the two cycles before, when the lowest and the highest free
record may both have been taken; a hit then would be dropped with records
free. The walk never asks that: it stores a hit only in its Store state,
which it leaves for Find, Select and Shape before the next Store, so two hit
writes (or a write and a dropped hit) are at least four cycles apart. The
inner checker asserts the spacing that the search needs (``a_hit_spacing``).

Reports
-------

Report assembly serves the head of the job table once that job is complete.
It builds the header in one cycle, and the status is fixed at that point. A
kill in that same cycle still applies. The header stays offered with that
status and the job's hit records stay allocated until the last beat has
transferred, so a stalled report cannot be changed by a strobe or an abort.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - header field
     - value
   * - status, seq, slot, UE, epoch
     - from the job
   * - ``is_search``
     - 1
   * - flags, hit count
     - from the job when the status is OK, zero otherwise

For a job with hits, assembly reads the hit lists of ordinals 0 upwards and
the records they name, and sends four beats per hit in the layout of the
Interface note. Hits therefore leave in enumeration order and, within a
candidate, in RNTI index order. ``last`` is set on the header when there are
no hits, otherwise on the fourth beat of the last hit. The job's slot in the
table is freed in the cycle after ``last`` transfers, and the next report can
start in the cycle after that.

UCI decode jobs
---------------

A job with KIND 2 is a UCI decode job. It uses the slot, UE, A, E and W of
the descriptor and the UCI_RNTI and UCI_NID of its UE snapshot. Its table
entries, store entry and report follow the same slot, kill and order rules as
a PDCCH job.

Intake and checks
~~~~~~~~~~~~~~~~~

The enumerator takes a UCI job in one cycle like any other. It then spends
one cycle on the block sizes (``uci_blk_of``) and one on the descriptor rules
of the Interface note, which mark the job INVALID when any of these holds:

- the UE record of the snapshot is not valid;
- A is outside 12 to 1,706;
- E is odd or outside 18 to 8,192;
- 4W + E exceeds 8,192;
- K_r + n_PC exceeds E_r, with n_PC = 3 for A 12 to 19.

The sizes are registered between the two cycles to keep the adders apart.
The job table keeps A, E, W, the block sizes and the store entry of every
job. A job that is INVALID, or was not OK when it arrived, sends its end
marker and nothing else. A kill of its slot in the cycle of the check wins
over INVALID.

Store entry and table room
~~~~~~~~~~~~~~~~~~~~~~~~~~

An OK job then waits until a store entry is free and the decode table has
room for its blocks, and takes the lowest free store entry in the cycle it
goes on. Jobs behind it wait, because the enumerator serves one job at a
time. The table has room when the registered free search shows a free
entry for each block (two distinct ones for two blocks), no entry was
allocated at the last edge, no lookup is in the three table stages or at
their input, and the dispatch FIFO can take an item for each block (at most
126 items held for one block, 125 for two). Only the enumerator allocates,
so the entries are still free when the blocks commit, and a UCI job never
sees TABLE_FULL. We made the job wait rather than report a partial decode.
The wait always ends, because every earlier job's decodes are already in the
table and every store entry belongs to an earlier job that will report.

The job then issues one lookup per block on consecutive cycles, block 0 with
ordinal 0 and block 1 with ordinal 1, the last one carrying the end marker.
The key of a block has KIND 2, the job's slot, AL and A zero, the job index
and the block in the CCE field, and c_init = uci_c_init_of(UCI_RNTI,
UCI_NID). The commit stage never appends to an entry with a UCI key, and the
compare stage never matches one, so each block has its own entry with a
single consumer record. Job indices of live jobs are distinct, so no two
open keys are equal either.

Dispatch
~~~~~~~~

UCI entries leave in allocation order together with the PDCCH entries. The
construction request is ``'{kind: KindUci, k: K_r, e: E_r}``, and the
command carries:

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``entry``, ``generation``, ``slot``, ``bank``
     - as for a PDCCH entry
   * - ``kind``
     - KindUci
   * - ``c_init``
     - the key's c_init
   * - ``uci.block``, ``uci.long_crc``, ``uci.e``
     - the block, CRC11 for A of 20 or more, E_r
   * - ``uci.llr_start``
     - 4W + block x E_r
   * - ``cons``
     - the construction response
   * - ``al``, ``cce``, ``a``, ``stop``
     - zero

The two blocks of a segmented job are dispatched back to back and can run on
both cores at once.

Result walk
~~~~~~~~~~~

A current UCI result is walked like a PDCCH result, with Begin marking the
entry Walking. The walk then copies the winner's bits c_0 upward, 64 bits a
cycle, into the words of the job's store entry, up to the word that holds
c_(K_r - 1). In the next cycle it writes the block verdict (the core's
``uci_pass``, ``uci_metric`` and ``cycles`` with the entry's LLRs-missing
flag), counts the record as walked and holds the job index as for a PDCCH
record, and then releases the result and frees the entry. A block of K_r
bits takes ceil(K_r / 64) + 3 cycles.

The walk keeps one LLRs-missing flag per table entry in flops. hps_rr writes
an entry's flag in the cycle after the entry's hand-off to a core, which is
long before the core's result can arrive, and the walk reads it in Begin. A
block whose flag is set gets a verdict with PASS clear and MISSING set,
whatever ``uci_pass`` says, and keeps the metric, cycles and bits of its
decode. Flags of PDCCH entries are written but never read. The flags are per
entry rather than per job, so that a PBCH hypothesis can take the same path.

Result store
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - memory
     - size
     - contents
   * - payload words
     - 128 x 64
     - per entry a lower and an upper region of 16 words; two-port RAM
   * - verdicts
     - 4 x 2 x 34
     - per block LLRs missing, pass, metric and cycles, flops
   * - ownership
     - 4 x 1
     - used bit per entry, flops

A single block and block 1 of two go to the lower region, block 0 of two to
the upper one. The verdicts of an entry are cleared when it is taken. The
walk writes and report assembly reads on separate ports, and a report reads
an entry only after every block of its job has been written.

Report
~~~~~~

Report assembly builds the header with KIND 2, no hits and no flags, then
sends beat 1 (``rpt_udec_t``) with A, E, W and TWO_BLOCKS. TWO_BLOCKS follows
the segmentation rule of A and E whatever the status. PASS0, PASS1, MISSING0
and MISSING1 come from the verdicts when the status is OK and are zero
otherwise. A report
that is not OK ends at beat 1. An OK report goes on with beat 2
(``rpt_udec_blocks_t``, block 1 zero with one block) and ceil(A / 64)
payload beats.

The payload is the A-bit number with a_0 at bit A - 1. Block b's c_j
(j < A_r = K_r - L) lands at bit offset_b + A_r - 1 - j, with offset 0 for a
single block or block 1, and A'/2 for block 0 of two. For payload beat i the
assembly reads one new word of each region, going down from the word that
holds the top bit, and keeps the previous one. Each region gives a 64-bit
window of its c bits by a funnel shift of the two words, with a shift of
A_r mod 64 (lower region) or A' mod 64 (upper region), reversed so that the
lowest c lands highest. The upper window is masked to bits A'/2 to A - 1 of
the payload, which drops the filler, the CRC bits and any word the walk did
not write, and the two windows are ORed. A beat takes four cycles before it
is offered. The store entry is freed in the cycle after the last beat, with
the job's slot in the job table.

Abort, overrun and reset
~~~~~~~~~~~~~~~~~~~~~~~~

A kill acts on UCI jobs as on PDCCH jobs: the job takes the kill's status,
the enumerator drops its lookups or stops waiting, the entries of its blocks
are freed in any state and a walk of them stops. The store entry stays with
the job until its report (header and beat 1) has left. Reset frees every
store entry. The payload RAM is not reset.

PBCH decode jobs
----------------

A PBCH decode job tries the nu hypotheses of its mask, each as a PDCCH
decode of A 32 at AL 8 over the job's 864 LLRs. Nothing of the job waits
for a shared resource: its descriptor fields and its running winner live in
its slot of the job table, and its hypotheses compete for table entries as
PDCCH candidates do.

Intake and enumeration
~~~~~~~~~~~~~~~~~~~~~~

The enumerator registers CELL, LMAX, MASK and W at intake and checks the
INVALID rules of the Interface note in the next cycle:

- CELL above 1,007;
- LMAX code 3;
- MASK zero, or any of bits 7 to 4 set with L_max 4;
- W above 1,832 (4W + 864 past the bank).

A job that is INVALID, or was not OK when it arrived, sends its end marker
and nothing else, and a kill in the cycle of the check wins over INVALID.
An OK job then issues one lookup a cycle, for the lowest hypothesis still
in its mask, with the ordinals 0 upward, and the last carries the end
marker. The key of a hypothesis has KIND 1, the job's slot, AL code 3,
A 32, c_init = CELL and the job index and nu in the CCE field. The compare
stage never matches a key that is not PDCCH and the commit stage never
appends to one, so each hypothesis has its own entry with a single consumer
record. When the table is full the job's TABLE_FULL flag is set and the
rest of its lookups are dropped, exactly as for PDCCH candidates, so the
hypotheses decoded are always a prefix of the mask in nu order.

Dispatch
~~~~~~~~

PBCH entries leave in allocation order with the others. The construction
request is the PDCCH one for K 56 and E 864, and the command carries:

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``entry``, ``generation``, ``slot``, ``bank``
     - as for a PDCCH entry
   * - ``kind``, ``nu``
     - KindPbch and the hypothesis
   * - ``al``, ``a``, ``c_init``
     - 3, 32 and CELL, from the key
   * - ``stop``
     - checkpoints of K 56 and the thresholds of AL code 3 and the K bin of
       56, read from the window's bank as for PDCCH
   * - ``uci.llr_start``, ``uci.e``
     - 4W and 864, with ``uci.block`` and ``uci.long_crc`` zero
   * - ``cce``
     - zero
   * - ``cons``
     - the construction response

Result walk
~~~~~~~~~~~

A current PBCH result is walked like a PDCCH result, with Begin marking the
entry Walking and ranking the paths. In the next cycle (BchPick) the walk
looks for live paths whose 24-bit syndrome is zero. The core reports the
syndrome against the PBCH constant, so this is the PDCCH check with RNTI 0.
The best of them in the ranking gives the hypothesis metric and its first
32 decided bits in CRC order, reversed so that a'_0 is bit 31. The
hypothesis passes when such a path exists and the entry's LLRs-missing
flag is clear. In BchDone the walk hands the hypothesis to the job table,
counts the record as walked and holds the job index, and then releases the
result and frees the entry. A hypothesis takes three cycles after Begin.

The job table keeps per job a pass bit, a count of passing hypotheses, a
missing bit and the winner's nu, metric, cycles and 32 bits. A hypothesis
that passes replaces the winner when there is none yet, when its metric is
smaller, or when the metrics are equal and its nu is lower. The last rule is
needed because the two cores can finish hypotheses out of nu order. The
count and the missing bit (an OR over the hypotheses walked) are updated
for every hypothesis. A killed walk hands nothing over.

Report
~~~~~~

Report assembly builds the header with KIND 1, UE zero, no hits and, for an
OK job, the TABLE_FULL flag. Beat 1 (``rpt_bdec_t``) carries CELL, LMAX,
MASK and W, and PASS, NU, PASSED and MISSING when the status is OK. A
report that is not OK ends there. For an OK report, assembly asks the
search side's own hps_bch instance for the payload mask while the header
and beat 1 wait on the stream. The instance is the generate side's unit
type: it takes the winner's 32 scrambled bits, CELL and LMAX, reads v from
the two unscrambled SFN positions of the word and answers one cycle later.
In BchMask the answer is XORed onto the winner's bits and bit G(j) of the
result is placed at payload bit i, with j the position of payload bit i in
the interleaving order (``pbch_position``), so that a_0 lands at bit 31.
Beat 2 (``rpt_bdec_result_t``) then gives metric, cycles and payload, or
zero without a pass, and carries ``tlast``. A report is offered at the
earliest two cycles after beat 1 has left.

Abort, overrun and reset
~~~~~~~~~~~~~~~~~~~~~~~~

A kill acts on PBCH jobs as on PDCCH jobs: the job takes the kill's status,
the enumerator drops its lookups, its entries are freed in any state and a
walk of one of them stops before it reaches the job table. A result that
arrives for a freed entry is dropped by its generation bit. Reset clears
the pass bits, counts and missing bits of every job and the report
assembly's request state. The winner's nu, metric, cycles and bits are
data and are read only behind a set pass bit.

Abort and overrun
-----------------

A kill that names the search slot s acts, in the cycle it is broadcast, on
everything that holds a job or entry of slot s:

- Job table. Jobs of slot s with status OK take the kill's status. A job
  accepted in the kill cycle takes it at intake.
- Enumerator. It stops the job and sends its end marker. Lookups of slot s in
  the check stage and in the table's three stages are dropped, while their
  end markers pass.
- Decode table. Every entry of slot s is freed, whatever its state. Its
  consumer list is dropped.
- Dispatch. A construction in progress is flushed with ``cons.flush`` in the
  next cycle, and a command of slot s waiting on ``dec_cmd`` is withdrawn.
- Result walk. A walk of slot s stops at once. Its result is then stale and
  is released by the screen.
- Reports. A job whose header has not been built reports the kill's status
  with no hits and no flags. A job whose header was built keeps its status.

Keys carry the slot, so all consumers of an entry belong to the entry's slot,
and a kill frees a job's entries together with the job. A killed job still
waits for its end marker before it reports, so no lookup names it after its
slot in the job table has been reused.

Reset
-----

Reset clears the job table, the enumerator, every table entry, the dispatch
order, the dispatch stages, the walk and its screen, the record ownership,
the result store's ownership and verdicts, the LLRs-missing flags and report
assembly. The RAMs are
not reset. From the first reset edge
``rpt.valid``, ``dec_cmd.valid``, ``cons.req_valid`` and both result
``ready`` outputs are low. ``job_in.ready`` follows the enumerator's idle
state and space and may be high in reset. hps_slot is reset in the same
cycles and offers no job after the first reset edge, and a job offered after
reset is taken at once.

Decisions
---------

- Lookups dropped after the table fills include those that would have matched
  an open entry. A job's hits are then exactly those of a prefix of its
  candidates, which is simple to state and to check.
- A report with a status other than OK carries no flags. How far the
  enumeration of a killed job went depends on the kill's timing, and the flags
  would say nothing about the job.
- A CCE start listed twice in one AL list of a job is enumerated twice. The
  two candidates share one decode and each reports its own hits, so the hits
  appear twice.
- A dispatch or a withdrawn command drops ``valid`` without ``ready`` only in
  the cycle after a kill of its slot. The checkers allow exactly that.
- The walk serves core 0 first when both results are waiting, as the
  Interface note requires.

Verification
------------

``dv/checkers/hps_srch_port_chk.sv`` and ``hps_srch_inner_chk.sv`` are bound
to the unit. They check the reset outputs, the handshakes on ``rpt``,
``dec_cmd`` and ``cons`` (with the kill and flush exceptions above), that
results are released only while offered, that reports leave in intake order
with the intake's sequence number and epoch, that a token keeps its status and
a report that is not OK carries nothing, the beat count of every report,
that a UCI block flagged for missing LLRs never passes in its verdict or its
report, that every UCI entry whose walk begins has had its flag written since
it was allocated, the
state of entries at dispatch and walk, that the offered head of the dispatch
order names a Pending entry with its generation and key and is exactly the
live head of a model of the order (a FIFO of every allocation, whose head is
dropped in the cycle it is seen stale or taken), that a lookup is refused as
TABLE_FULL only when at most one entry was free at the edge before or the
model holds 128 items, that an entry is taken by the 128th consecutive cycle
in which it is Pending and the dispatcher is idle (the order moves by one item
in each such cycle, and at most 127 items lie ahead of an entry), that no two
open entries share a key, that a kill leaves no entry of its slot, that no hit
is written without a free record, and that no hit is written or dropped right
after hit writes in both of the two cycles before. They also check that the OK
jobs held for one slot carry one epoch, and that an entry taken for
construction has the epoch parity of those jobs.

``hps_srch_formal_chk``, which carries the formal properties as concurrent
SVA, is bound as well (see the Formal verification note).

The testbench in ``dv/unit/srch`` drives the unit with a construction
stand-in, a rate recovery stand-in and two core stand-ins that decode with
the C model and the thresholds of each command, and checks every report
against a reference written in the testbench from the rules above. For PBCH
jobs the stand-ins find the job of each command by bank, first LLR and
cell, check its fields and construction, and decode the hypothesis with the
model's PBCH rate recovery and list decoder, or from a plan (see
``bch_winners``). Every PBCH report is compared with beats built in
``srch_ref.c`` from those results, the flags chosen per hypothesis and the
model's descrambling and de-interleaving. For UCI
jobs the stand-ins find the job of each command by bank, first LLR, E_r and
c_init, check the command's sizes and construction against the model, and
decode the block with the model's rate recovery and UCI list decoder. Every
beat of a UCI report is compared with beats built in ``srch_ref.c`` from the
model's block results and the LLRs-missing flags that the testbench chose for
each block, and the payload of a job whose blocks pass is also compared with
the payload placed. The rate recovery stand-in gives each UCI entry the flag
of its block one cycle after the core has taken it, and each PDCCH entry a
random flag, which must change nothing in the PDCCH reports. Between flags
it drives a random entry and flag with valid low. A model of
the threshold table answers ``stop_rd`` one cycle after the address. Bank 0
holds the reset thresholds and bank 1 a looser set with some checkpoints
off, and every slot gets a random epoch, so both banks are used. Every
decode command is checked for its checkpoint indices and the thresholds of
its window's epoch. Its cases are:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - case
     - what it shows
   * - ``enum``
     - enumeration order (the decode commands follow it), every skip rule,
       SIZE1 equal to SIZE0, counts above 8, tokens, a job with no
       candidates
   * - ``shared``
     - two jobs of different UEs share a candidate: one decode, a hit in
       both reports
   * - ``rnti``
     - CRCs valid under an RNTI the UE does not have or has disabled give no
       hit
   * - ``table_full``
     - 128 entries held by stalling construction, TABLE_FULL on the jobs
       that need a 129th, matching lookups still served before the full point
   * - ``hits_full``
     - 300 hits against 256 records behind a stalled report stream: exactly
       256 reported, HITS_DROPPED on the jobs that lost hits
   * - ``kill_enum``
     - a kill during the enumeration of an 80-candidate job, with jobs of
       another slot around it and a later job of the killed slot
   * - ``kill_cores``
     - a kill while both cores hold overlapping candidates of two jobs
   * - ``early_end``
     - thresholds at 60 % on noise, so most decodes end with every path
       failed and fewer cycles, among decodes with hits and a token
   * - ``reset``
     - reset in traffic, jobs queued during reset and taken as soon as they
       are offered after it
   * - ``uci_single``
     - one-block UCI jobs from A 12 to 1,012, with parity-check bits, n_PC^wm
       at 192 and 193, repetition, and a job whose CRC fails, then A 64 and
       A 1,024 (two blocks), whose block payloads fill whole words
   * - ``uci_two``
     - two-block jobs at A 360 and 1,013, odd A with odd E_r, and A 1,706
       ending at the last LLR of the bank
   * - ``uci_missing``
     - clean one-block and two-block jobs whose blocks are flagged for
       missing LLRs (one block; block 0, block 1 or both of two), between
       two jobs that are not: PASS clear and MISSING set on exactly the
       flagged blocks, metric, cycles and payload of the decode as read
   * - ``uci_invalid``
     - each INVALID rule once, an invalid UE record, and the valid jobs at
       the edges of the rules
   * - ``uci_store_full``
     - six UCI jobs with slow cores, so the fifth waits for a store entry,
       and a PDCCH job behind them
   * - ``uci_mixed``
     - UCI and PDCCH jobs in one window, with PDCCH hits
   * - ``uci_abort``
     - an abort while both blocks of one job are in the two cores, and a
       later job that takes a store entry again
   * - ``uci_overrun``
     - an overrun at a random time over UCI and PDCCH jobs of two windows
   * - ``uci_reset``
     - reset while a UCI block is decoding, and a job taken in the first
       cycle after it
   * - ``bch_masks``
     - real blocks placed with the model's PBCH encoder for every mask size
       from one to eight, L_max 4, 8 and 64, the true nu inside the mask,
       then outside it, a range with noise alone, and the range ending at
       the bank's last LLR with SSB index 63; every passing job must return
       the payload placed
   * - ``bch_winners``
     - planned hypothesis results under three core timings: the least
       metric wins, equal metrics go to the lowest nu, no hypothesis passes,
       hypotheses flagged for missing LLRs never pass whatever their metric,
       a job with every hypothesis flagged, and one hypothesis alone; the
       planned paths include decoys (a failed path with a zero syndrome and
       a live one with the late bits set, both of smaller metric) and an
       equal metric on a higher path
   * - ``bch_invalid``
     - each PBCH INVALID rule once, the valid jobs at the edges (CELL 1,007,
       W 1,832, nu 3 with L_max 4), and a LATE job; no job that does not
       run is decoded
   * - ``bch_table_full``
     - a PDCCH job of 80 candidates and PBCH jobs take the table while
       construction is held, so one job fills it part way through its mask
       and a later one gets no entry; each report must be that of exactly
       the hypotheses decoded, and a job after the drain decodes all eight
   * - ``bch_abort``
     - an abort while both cores hold hypotheses of one job, with jobs of
       another window around it and a later job of the aborted slot
   * - ``bch_overrun``
     - an overrun at a random time over PBCH, UCI and PDCCH jobs of two
       windows
   * - ``bch_mixed``
     - PBCH, UCI and PDCCH jobs in one window on real blocks, and two PBCH
       jobs on one range with different cells, of which only the placed one
       passes
   * - ``random``
     - random UEs, placements, candidate lists, tokens, kills, backpressure
       and decode latencies, two heavy runs (the table may fill) and two
       light ones
