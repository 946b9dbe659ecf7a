Formal verification
===================

We prove the job-tracking, epoch and job-index reuse rules of hps_slot and
hps_srch with SymbiYosys. Yosys reads the RTL and the
harnesses through its built-in slang front end, which takes immediate
assertions only, so the harnesses in ``dv/formal`` write every property as an
immediate ``assert`` of one expression. The same properties are written again
as concurrent SVA in two checkers, ``hps_slot_formal_chk`` and
``hps_srch_formal_chk`` in ``dv/checkers``, which are bound into the unit
testbenches and run in both simulators.

Each harness wraps one unit, drives all of its inputs freely and constrains
them only by what the Interface note and the unit notes guarantee. Small
models written from those notes (``hps_slot_formal_timeline``,
``hps_slot_formal_queue``, ``hps_slot_formal_reports`` and
``hps_srch_formal_model``) keep the expected slot, epochs and job records. The
simulation checkers use the same model modules.

Slot sequencer
--------------

``hps_slot_formal`` instantiates hps_slot at a queue depth of 2, or 4 for one
task. The environment it allows:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - input
     - rule
   * - ``slot_strobe``
     - at least 8 cycles apart (the Interface note asks for 64, so the proof
       covers more than the block will see)
   * - pushes and aborts
     - at most one request a cycle, because they all come from one APB
       access; a push only while its queue has room. Requests may come in
       reset, as hps_regs is reset in the same cycles
   * - slot load
     - free before the first load; later only a strobe with no job queued or
       in the dispatch stages may take an armed load
   * - epoch
     - reset to 0; moves by one at the end of a cycle with ``begin_valid``,
       and at no other time
   * - UE snapshot
     - free in every cycle
   * - generate descriptor
     - free, except that KIND is PDCCH or PBCH and ``pay_entry`` is zero
   * - UCI payload port
     - staging words zero, no read and no release
   * - pipelines
     - ``ready`` free; report streams keep AXI4-Stream rules, every header
       carries the source bit and the sequence number of the next job of its
       queue, and no report arrives for a job not yet handed over
   * - reset
     - forced in the first cycle, free afterwards

The models follow strobe processing as the Interface note gives it: the
kill in cycle 1, the new slot and its epoch visible from cycle 3, queued jobs
of tag s that have not ended restamped at the start of slot s, and the window
of tag t open during slot t (generate) or t + 1 (search). A job is queued,
rather than in a dispatch stage, while it is among the last ``gen_count`` (or
``srch_count``) jobs pushed. A job has ended once it was pushed LATE or a
kill for it has gone out. No abort is taken in cycles 0 to 3, so the kill of an
abort taken before the strobe has gone out when the epoch is applied in
cycle 2. The queue model follows one job, whose number is a free constant
of the proof, from push to hand-over, so every job is covered.

.. list-table:: Properties (generate and search queue alike)
   :header-rows: 1
   :widths: 26 74

   * - property
     - statement
   * - ``p_pushed``, ``p_desc``, ``p_seq``, ``p_outstanding``
     - the k-th job handed over is the k-th job pushed, with its descriptor
       unchanged and sequence number k mod 256, so no job is lost, duplicated
       or reordered; at most Depth + 2 jobs are in the unit
   * - ``p_count``, ``p_next_seq``
     - the queue count excludes exactly the two dispatch stages, and the next
       sequence number counts pushes
   * - ``p_epoch``
     - a job carries the epoch stamped at its push, or the epoch of its slot
       if it was still queued and had not ended when that slot began, so an
       aborted job keeps its push epoch wherever its token was
   * - ``p_ok``
     - an OK job is handed over inside its window, with the epoch of its slot
       (generate) or of the slot before (search), no kill for it has gone out,
       and its UE record is valid, or for a PBCH job its fields pass the
       generate checks (search: always)
   * - ``p_late``, ``p_overrun``, ``p_aborted``, ``p_invalid``
     - LATE exactly for a job pushed after its window closed; OVERRUN only
       for a job whose window closed while it was held; ABORTED only after an
       abort of its slot; INVALID only for a job that reached its window with
       an invalid UE record, or for a PBCH generate job with fields that fail
       its checks
   * - ``p_status_code``, ``p_held``
     - the status is one of the five codes; a job waiting for ``ready`` stays
       unchanged except OK turning into ABORTED or OVERRUN
   * - ``p_snapshot``
     - the UE record of an OK or INVALID job is the one read in the cycle
       before it appeared, at its UE and epoch parity, and zero for a PBCH
       job
   * - ``p_no_push_in_strobe``, ``p_no_issue_in_strobe``
     - no push is taken and no entry leaves the ring in cycles 0 to 3 of
       strobe processing, so a push raised in the strobe cycle is judged
       against the new slot and epoch
   * - ``p_progress``
     - a head job whose window is open leaves by the third cycle in which the
       pipeline is ready and neither a strobe nor an abort holds the queue

.. list-table:: Properties (slot timeline and report merge)
   :header-rows: 1
   :widths: 26 74

   * - property
     - statement
   * - ``p_begin_*``, ``p_slot_*``, ``p_load_taken``, ``p_fill_bank``
     - begin cycle, slot start, slot number, loaded flag and fill bank follow
       strobe processing
   * - ``p_push_ready``, ``p_abort_ready``
     - pushes and aborts wait exactly during strobe processing
   * - ``p_kill_*``
     - the kill goes out in cycle 1 of every starting strobe (OVERRUN,
       generate slot s - 1, search slot s - 2) and in the cycle after every
       abort (ABORTED, the aborted slot), and at no other time
   * - ``p_late_event``
     - ``late_event`` pulses exactly with a push judged LATE
   * - ``p_rpt_gen_beat``, ``p_rpt_srch_beat``, ``p_rpt_held_beats``
     - every report beat leaves once, unchanged and in order within its
       source, and packets of the two sources are never mixed
   * - ``p_merge_*``
     - one source is taken at a time, only at packet boundaries; when both
       offer a first beat the source not served last goes first; a beat is
       taken in every cycle after one with ``rpt_out.ready`` high
   * - ``p_rpt_held``, ``p_rpt_reset``, ``p_overrun_event``
     - the merged stream keeps AXI4-Stream rules and is silent from the
       first reset edge;
       ``overrun_event`` marks exactly the OVERRUN headers that leave

All of these are full proofs by k-induction (depth 6, Yices). The harness
carries lemmas (``l_*``) that tie the ring, the dispatch stages, the merge
buffer and the followed job to the models. They are white-box facts that the
solver proves together with the properties, and they are not repeated in the
simulation checker.

.. list-table:: Runs
   :header-rows: 1

   * - task
     - depth of queue
     - method
     - result
   * - ``timeline``
     - 2
     - k-induction
     - proved
   * - ``gen``, ``srch``
     - 2
     - k-induction
     - proved
   * - ``gen4``
     - 4
     - k-induction
     - proved
   * - ``merge``
     - 2
     - k-induction
     - proved
   * - ``cover``
     - 2
     - 24 cycles
     - every cover reached

The cover task reaches a hand-over of each of the five statuses on each
queue, a full queue with both dispatch stages loaded, the progress bound
reached exactly, a merge turn, an OVERRUN report, a reload and a hand-over
during strobe processing. The last one is allowed, because the pipeline that
takes the job applies the kill of cycle 1 to it.
It also reaches an OK PBCH job on each queue and a PBCH generate job handed
over INVALID for its fields. The lemmas state that the two flags a push
writes into the RAM word (no UE, fields failing) match the descriptor stored
beside them, in the ring and in the read stage.

Five one-line faults were put into copies of the RTL to see the properties
fail: a search job pushed in its window taking the current epoch instead of
the previous one, issue not held during strobe processing, the merge always
preferring the generate stream, restamping every queued entry of the tag
whatever its status, and a kill ignoring the slot tag. Each was found by a
property (``p_epoch``, ``p_no_issue_in_strobe``, ``p_merge_turn``,
``p_epoch`` and ``p_aborted``) with a trace of 5 to 11 cycles. The two epoch
faults and the kill fault were run as a bounded check of 24 cycles from
reset with the lemmas removed, where the property fails in cycle 8 on each
queue the fault reaches, and in cycle 9 for the restamp fault (a job aborted
in the cycle before the strobe of its slot). The base case of the proof
does not reach those hand-overs, and its induction step fails on a lemma
instead (``l_watch_ring``, ``l_stamp_open``, ``l_watch_read`` or
``l_watch_out``).

Not proved:

- queue depths other than 2 and 4, and the search queue at depth 4 (same
  module as the generate queue, left out to keep the run short);
- a slot load taken with jobs queued or in flight, which host software must
  not do;
- anything about the descriptor RAM beyond its contents moving unchanged;
- the UCI payload store. We push PDCCH and PBCH jobs only and tie the ``pay`` port
  off, because the payload RAM adds 13,824 bits of state that the queue
  properties do not need, and because a copy holds generate issue for 27
  cycles, which no progress bound of depth 6 can span. The lemma
  ``l_pay_idle`` states that no copy then runs and an entry is free. The
  free list, the copy and the read port are checked by the unit test and the
  bound slot checkers, and ``hps_slot_formal_chk`` in the unit test counts a
  copy as a hold of the generate queue in ``p_progress``.

Search controller
-----------------

``hps_srch_formal`` instantiates hps_srch with 2 jobs, 2 decode entries, 2 hit
records and a candidate ordinal of 2 bits, so a job has at most four consumer
records and the link and hit-list memories have 8 words. The three UCI tasks
use 4 decode entries, because a job of two blocks waits until two entries are
free with room for both in the dispatch order, which 2 entries never give.
The three PBCH tasks keep 2 entries, so a job of three hypotheses also meets
a full table.
Kills, jobs, construction, decode commands, core results, thresholds and the
report stream are free within these rules:

- a job is held until it is taken and changes only its status, from OK to
  ABORTED or OVERRUN;
- a job has at most one start at AL 1 and one at AL 2, and a second size
  for only one of them, so it makes at most three lookups;
- construction accepts one request at a time, answers only an accepted
  request and drops it on ``flush``;
- a core answers each decode command at most once, with its entry and
  generation, and keeps the result until it is released. A kill of the
  command's slot flushes rate recovery and the cores, so a command that has
  not been answered is never answered after it, while a result already
  latched stays until it is released;
- path metrics, decided bits, cycle counts, the construction response and
  the thresholds are held at zero. They only rank paths or are carried into
  commands and hit records, which no property here reads;
- slots, starts, scrambling seeds and RNTIs vary in their lowest bit only,
  syndromes in bits 23 and 0, and the epoch in bit 0. Inside the unit these
  values are carried or compared for equality, so two values of each are
  enough for keys, slots and RNTIs to match or differ;
- jobs are PDCCH jobs, except in the three UCI tasks and the three PBCH
  tasks. In the UCI tasks a job may be PDCCH, UCI or PBCH, and a UCI job has
  any A, E, W and UE record, so one and two blocks, INVALID jobs and reports
  of up to 27 payload beats are all covered. The winner's bits and metric of
  a UCI result are held at zero, because they are only stored and sent. In
  the PBCH tasks a job may be PDCCH or PBCH. A PBCH job has any LMAX and W
  and a MASK of at most three hypotheses (any three of the eight nu, the
  same budget of three lookups), and CELL 0, 1, 1,007 or 1,008, which reach
  both sides of the INVALID rule; CELL is otherwise only carried and
  scrambled with. The reserved kind is never pushed;
- the LLRs-missing flags from rate recovery are free inputs. They only
  reach the verdicts of the result store and the PBCH pass and MISSING
  bits, which no property here reads. With metrics at zero, the PBCH winner
  is chosen by the nu rule alone.

.. list-table:: Properties
   :header-rows: 1
   :widths: 26 74

   * - property
     - statement
   * - ``p_rpt_pending``, ``p_rpt_fields``, ``p_rpt_jobs``
     - the k-th report belongs to the k-th job taken in, with its sequence
       number, slot, UE and epoch; no job reports twice or before it is taken;
       at most 2 jobs are held (counted modulo 256, like the sequence number)
   * - ``p_rpt_status``, ``p_rpt_token``
     - a job that arrives with a status other than OK reports that status; an
       OK job reports OK, or ABORTED or OVERRUN after a kill of that status
       named its slot; a report that is not OK carries no hits and no flags
   * - ``p_rpt_length``, ``p_rpt_header_last``, ``p_rpt_held``,
       ``p_rpt_reset``
     - a report is one header and four beats per hit, ``last`` on the final
       beat, under AXI4-Stream rules
   * - ``p_generation``, ``p_command``, ``p_walk``, ``p_freed``
     - each allocation of an entry flips its generation, sends at most one
       decode command (with that generation and the entry's slot), is walked
       at most once and only after its command, and is freed exactly once, by
       the end of its walk or by a kill of its slot
   * - ``p_reuse_lookups``, ``p_reuse_walk``, ``p_reuse_open``,
       ``p_reuse_record``
     - when a job index is taken in again, no lookup or end marker in flight,
       no walk position, no Pending or Issued entry and no hit record still
       names the job that held it
   * - ``p_reuse_entry``
     - when a job index is taken in again, no entry that is not yet free
       names it as the head or tail of its consumer list
   * - ``p_store_take``, ``p_store_release``, ``p_store_kept``,
       ``p_store_used``
     - a store entry is taken only while free and freed exactly once, by the
       end of the report of the job that took it and in the same cycle as
       that job's slot, and the store's used bits match a model of takes and
       frees
   * - ``p_store_owner_held``, ``p_store_distinct``, ``p_store_reuse``
     - a used store entry belongs to a held job, no job holds two entries,
       and a job index is not taken in again while an entry names it
   * - ``p_uci_alone``
     - no consumer record is appended to an entry with a UCI or PBCH key
   * - ``p_bch_key``, ``p_bch_hit``
     - a PBCH lookup carries its own job and a nu of that job's MASK in the
       CCE field, with the bits above {job, nu} zero, and a lookup of a key
       that is not PDCCH never joins an open entry
   * - ``p_bch_owner``
     - an entry with a PBCH key has a single consumer record (its head is
       its tail), of the job named in its key
   * - ``p_bch_hand``
     - the walk hands a hypothesis only to the job named in its entry's key,
       with the key's nu
   * - ``p_bch_freed``
     - a walk that begins on a PBCH entry has freed it four cycles later,
       unless a kill of its slot came first

The first four groups are full proofs by k-induction (depth 12, Yices). The
harness carries lemmas (``l_*``) that make them inductive:

- report assembly against the framing model (``valid`` only in the header
  and beat states, beats left equal to four per unsent hit less the beat
  index, ``last`` only on the fourth beat of the last hit);
- the job table against the job model (the ring holds exactly the jobs
  taken in and not released, in order, and the followed job sits at its
  place with its fields and a status the model allows);
- entries against the entry model (a Pending entry has no command, an
  Issued one at most one and no walk, a Walking one is the walk's entry);
- the dispatch stages, the command register, the walk and the core results
  name only the current allocation of an entry, and a result that has been
  offered is never the answer to a newer command of its entry;
- the held head of the dispatch order, while live, names a Pending entry
  with the head's generation, key and epoch parity (``l_head``). The head is
  held in flops so that the take depends on flops only (Search controller
  note, Dispatch). Without this lemma the induction step may start from a
  live head that names a free or issued entry, and ``l_disp``,
  ``l_free_low``, ``l_free_high`` and ``l_reuse_open`` fail there, although
  no run from reset reaches such a state;
- the registered free search names a free entry or the one allocated at
  the last edge;
- the end marker of a job travels behind its last lookup and names a job
  that is held and not fully enumerated, and the job under enumeration is
  such a job too (``l_end_*``). Report assembly serves only a job whose end
  marker has passed;
- report assembly of a UCI job against the framing model: no ``last`` on
  the header, beat 1 last exactly when the report is not OK, and the beats
  left of the model equal the payload beats left of the assembly, plus one
  while beat 2 is offered. The assembly counts them down from ceil(A / 64),
  and they never reach zero before the last beat (``l_rpt_uci_*``). The
  assembly's OK flag for a UCI report equals an OK header;
- the followed job is INVALID only when the model marks it as breaking a
  descriptor rule, and a job the model marks so is a UCI job that is either
  not OK or still in the size or check cycle of the enumerator
  (``l_watch_invalid``). The header carries the kind of the head job;
- the enumerator in a UCI state holds a UCI job that is held and not fully
  enumerated, with that job's slot. Its ``live`` flag equals an OK status,
  and the job holds a store entry exactly in the issue state. In the PDCCH
  state the job is a PDCCH job. An OK UCI job that is fully enumerated
  holds a store entry, and one that holds an entry has A from 12 to 1,706
  (``l_uci_enum``, ``l_enum_kind``, ``l_uci_checked``, ``l_uci_done``,
  ``l_uci_size``);
- the store model against the job table: a held job that holds an entry
  names an entry that is used and owned by it, and every used entry is
  owned by a held UCI job that holds an entry and names it
  (``l_uci_store``, ``l_uci_owner``);
- the walk is in its UCI states exactly when its entry has a UCI key
  (``l_walk_kind``);
- every held job and every open entry is of a kind the task pushes
  (``l_kinds``). Without it, induction starts from a head job of another
  kind, which report assembly frames as none of them;
- report assembly of a PBCH job against the framing model: no ``last`` on
  the header, beat 1 last exactly when the report is not OK, the model's
  beats left 2 on beat 1 of an OK report and 1 from then on, and ``last``
  on beat 2. The PBCH states hold a PBCH head job, and the mask is asked for
  at most once a report, only by an OK PBCH report, and answered only in its
  header, beat 1 or mask state (``l_rpt_bch_*``);
- the enumerator in a PBCH state holds a PBCH job that is held and not fully
  enumerated, with that job's slot, ``live`` equal to an OK status, and
  while it issues, hypotheses left that are all in the job's MASK
  (``l_bch_enum``). A followed job the model marks INVALID may also be a
  PBCH job that is not OK or in the check cycle (``l_watch_invalid``), and
  the walk is in its PBCH states exactly when its entry has a PBCH key
  (``l_walk_kind``);
- without PBCH jobs, the enumerator, the walk and report assembly never
  enter their PBCH states, report assembly has no mask request pending and
  the search side's hps_bch holds no answer (``l_no_bch``);
- with PDCCH jobs only, the enumerator, the walk and report assembly stay in
  their PDCCH states, every live key, held job and stage carries KIND 0, the
  store is empty, and the model holds no UCI framing or INVALID expectation
  (``l_pdcch_*``).

These lemmas are white-box facts that the solver proves together with the
properties. Only ``l_head`` is repeated in simulation, without the parity,
by ``a_disp_current`` of the inner checker (Search controller note,
Verification); the others are not.

The reuse group is a full proof by induction of depth 1 (Bitwuzla). Its task
takes the lemmas above as assumptions. This is sound because each of the four
other PDCCH tasks proves all of them on the same harness, and none of those
tasks assumes anything of the reuse task. A pass of the reuse task therefore
counts only together with passes of the other four, as ``make formal``
requires. The same holds for ``uci_reuse``, whose assumptions the ``uci``
task proves.

The reuse task proves its own lemmas (``l_reuse_*``) together with the group.
They rest on a list model, ``hps_srch_formal_lists``, which follows the
commits, walk steps and frees of the decode table. It marks every consumer
record that is on the list of a live entry and has not been walked, with that
entry and its rank in the list (the number of records appended to the
allocation before it). For each job it keeps an ordinal floor, one above the
ordinal of the last lookup of the job that reached the commit stage. The
lemmas state the following:

- every lookup and end marker between the enumeration and the commit stage
  names a job that is held and not fully enumerated, carries the slot of
  that job and an ordinal at or above its floor, and follows the older
  lookups of its job with a higher ordinal; an end marker travels with the
  last lookup of its job;
- a key match carried by stage 1, stage 2 or the allocation bypass still
  names an open entry with the key of the lookup, and the early key compare
  of the bypass (``s2_repeat``) equals the compare of stage 2's key with the
  key of the last allocation whenever there was one (``l_reuse_repeat``);
- a marked record belongs to a job that is held and OK, sits on an entry
  with the slot of that job and has an ordinal below the floor of the job,
  so a new lookup never takes the place of a marked record;
- for a held OK job, the lookups committed equal the records walked plus
  the records still marked, so a job released with all its records walked
  has none marked;
- the marked records of an entry have the ranks from its first rank to its
  next rank, the tail has the last of them, an open entry has rank 0 at its
  head, and every marked record but the last links, through the link memory
  with the registered write applied, to the record of the next rank;
- from Eval to List the walk stands on the first marked record of its
  entry, in Next the link of its position leads to that record, and at
  Release none is left. A walked position is no longer marked and its job
  is held by the walk, the link read under way returns the link of the
  position, and no link write targets it;
- the head and the tail of the walking entry are marked or name a job held
  by the walk;
- while a report is under way its job has no marked record and is fully
  enumerated, and every hit record in use belongs to a held job;
- a job makes at most three lookups, counted from the state of the
  enumeration, so its ordinals and counters never wrap. These lemmas
  (``l_reuse_shape``, ``l_reuse_budget``, ``l_reuse_budget_new`` and
  ``l_reuse_ordinals``) depend on the job rules of the harness;
- a UCI job issues block 0 as its first lookup and block 1 only behind it,
  and an entry with a UCI or PBCH key has exactly one record, so its head is
  its tail (``l_reuse_uci_*``). The list model counts a UCI record as walked
  in the cycle in which the walk writes its verdict, and a PBCH record in
  the cycle in which the walk hands its hypothesis over;
- a PBCH job in its check cycle has not issued, and while it issues, its
  hypotheses left are at most three and not none; the lookup budget counts
  them (``l_reuse_bch_issue``, ``l_reuse_budget``).

With UCI jobs the same lemmas make every group inductive. The ``uci`` task
proves the report, status, framing, entry and store groups and
``p_uci_alone`` together with all lemmas except the list lemmas by
k-induction of depth 12 (Yices), and ``uci_reuse`` proves the reuse group
and the list lemmas by induction of depth 1 (Bitwuzla). Both take PDCCH, UCI
and PBCH jobs mixed, so they also cover every PDCCH trace of the harness,
and the PDCCH tasks stay for their ``l_pdcch_*`` lemmas. The ``uci_cover`` task
shows that the UCI states are reached: block 1 of a two-block job issued
(``c_uci_two``, cycle 7), the report of an INVALID job (``c_uci_invalid``,
cycle 11), a store entry freed by the report of a killed job
(``c_uci_release``, cycle 14), the end of the walk of a block
(``c_uci_walk``, cycle 18) and the last payload beat of an OK report
(``c_uci_ok``, cycle 31). The unit test checks the payload words, which
the proof does not read, and ``hps_srch_formal_chk`` carries the store group
and ``p_uci_alone`` as concurrent SVA at the full sizes.

A copy of the RTL whose report assembly sets ``last`` when two payload beats
are left instead of one passes the base case of the ``uci`` task, whose 12
cycles from reset reach no payload beat, and fails its induction step on
``p_rpt_length`` and ``l_rpt_uci_payload``. A bounded run of 18 cycles from
reset cannot reach that beat either.

With PBCH jobs the same scheme holds. The ``bch`` task proves the report,
status, framing, entry and store groups, ``p_uci_alone`` and the PBCH group
(``p_bch_*``) together with all lemmas except the list lemmas by k-induction
of depth 12 (Yices), and ``bch_reuse`` proves the reuse group and the list
lemmas by induction of depth 1 (Bitwuzla), with the other lemmas assumed,
which ``bch`` proves. Both take PDCCH and PBCH jobs mixed at 2 entries,
where a job of three hypotheses meets a full table, and the ``uci`` and
``uci_reuse`` tasks prove the same groups with all three kinds mixed at 4
entries. So every job, PBCH jobs included, reports at most once, in job
order, with its sequence number, slot and epoch and a status the rules
allow; a PBCH report has the header, beat 1 and, when OK, beat 2 with
``last``; a PBCH hypothesis has an entry of its own whose only record is
its own job's, and no lookup ever joins it; the entry is freed exactly
once, by the end of its walk or by a kill, and within four cycles of the
start of its walk; and the job index is not reused while anything still
names it. No property states that a job reports at all (no progress bound
for the search controller). The
``bch_cover`` task reaches the report of an INVALID PBCH job, of a PBCH job
killed after intake and a PBCH entry freed by a kill at cycle 10, a PBCH
entry open beside a PDCCH entry at cycle 11, and beat 2 of an OK PBCH
report after two hypotheses were walked and both passed (``c_bch_two``,
``c_bch_pass``) at cycle 26.

The CCE field of a PBCH key holds {job, nu}, which takes the job index width
plus 3 bits: 7 bits at the unit's 16 jobs, exactly the width of the field.
The harness and ``hps_srch_formal_chk`` stop the elaboration with an error
when the sum exceeds the field, as it does at 32 jobs, and ``p_bch_key``
checks every PBCH lookup against it. ``hps_srch_formal_chk`` carries the
PBCH group as concurrent SVA at the full sizes, run in the unit test.

Each new property was seen to fail on a copy of the RTL with one fault, in
a bounded run of the ``bch`` harness of 30 cycles without the lemmas. The
last three runs kept only the properties of their row (for the report row
``p_rpt_pending``, ``p_rpt_fields`` and ``p_rpt_jobs``):

.. list-table::
   :header-rows: 1
   :widths: 50 30 20

   * - fault
     - property that fails
     - cycle
   * - the key of a hypothesis holds nu without the job
     - ``p_bch_key``
     - 8
   * - the same, and lookups of PBCH keys compared and joined as PDCCH
       ones (with ``p_bch_key``, ``p_bch_owner`` and ``p_bch_hand`` left
       out)
     - ``p_uci_alone``; without it ``p_bch_hit``
     - 11; 11
   * - the walk hands over bits 3 to 1 of the CCE field as nu
     - ``p_bch_hand``
     - 16
   * - beat 2 of an OK PBCH report without ``last``
     - ``p_rpt_length``
     - 18
   * - report assembly back to idle after beat 2, without releasing the job
     - ``p_rpt_fields``
     - 20
   * - the walk of a hypothesis loops in its PBCH states instead of
       releasing the entry
     - ``p_bch_freed``
     - 18

Each new lemma was also seen to fail: a copy of the harness with a wrong
form of each (the opposite ``last`` on a PBCH header or beat 2, beats left
2 on every beat 1, ``bch_ok`` clear in the mask state, the PBCH states
holding a UCI job, the answer of hps_bch taken in the header or beat 1
only, ``live`` always set in the PBCH states of the enumerator, a followed
INVALID PBCH job never in its check cycle, the walk's PBCH states reduced
to the first, at most two hypotheses left, a lookup budget one lower, two
records on a PBCH entry, and no PBCH job among the kinds allowed) failed
every one of them in a bounded run of 24 cycles that goes on after a
failure.

When a job is taken in, its index is neither occupied in the ring nor held
by the walk. By these lemmas no lookup, marked record, list head or tail,
walk position or hit record can then name it, which is the reuse group.

A copy of the RTL that frees the job index at the report without the hold
by the walk (see the Search controller note, Jobs) fails ``p_reuse_entry``
in a bounded run at cycle 19 and in the unit test on seed 3, and with it the
induction step of the reuse task fails on ``p_reuse_entry``.

.. list-table:: Runs
   :header-rows: 1

   * - task
     - method
     - result
   * - ``reports``, ``status``, ``framing``, ``entries``
     - k-induction, depth 12
     - proved
   * - ``reuse``
     - induction, depth 1, with the lemmas of the four tasks above assumed
     - proved
   * - ``uci``
     - k-induction, depth 12, PDCCH, UCI and PBCH jobs, 4 entries
     - proved
   * - ``uci_reuse``
     - induction, depth 1, with the lemmas of ``uci`` assumed
     - proved
   * - ``uci_cover``
     - 32 cycles, 4 entries
     - every UCI cover reached
   * - ``bch``
     - k-induction, depth 12, PDCCH and PBCH jobs, 2 entries
     - proved
   * - ``bch_reuse``
     - induction, depth 1, with the lemmas of ``bch`` assumed
     - proved
   * - ``bch_cover``
     - 40 cycles, 2 entries
     - every PBCH cover reached (the last at cycle 26)
   * - ``cover``
     - 24 cycles
     - every cover reached

The cover task reaches an OK report, a report of a job killed after intake
and an entry freed by a kill in 8 cycles, two jobs sharing one decode and a
job index taken in again in 10, and a report with a hit in 21.

Running
-------

``make formal`` runs both SymbiYosys files from ``dv/formal``, which share the
make job slots (``FORMAL_JOBS``, by default the number of cores, or in the CI
set the slots of the test runner's pool), and leaves the work folders in
``build/formal`` (``hps_slot_TASK`` and ``hps_srch_TASK``, each with its log
and any trace). The target fails when a task fails or ends undecided, or
when a proof file runs past ``FORMAL_TIMEOUT`` (1,800 s). In the
CI run of ``.ci/run`` on the 8-core machine here, beside the other lines of
the test list, the whole target took 408 s of wall time, and its last task
to end was ``bch_cover`` of hps_srch. All six tasks of hps_slot passed with
``make -j2 formal-hps_slot`` in 2 minutes of wall time and 3.5 minutes of
processor time under a load of 3 to 5. Run one at a time under the same load,
``gen4`` took 2 minutes of processor time, ``srch`` and ``gen`` about 40
seconds each, and ``timeline``, ``merge`` and ``cover`` under 15 seconds each.
All twelve tasks of hps_srch passed with ``make -j2 formal-hps_srch`` in 4.5
minutes of wall time under a load of about 9. Run alone, one or two at a time,
``bch`` took 23 seconds, ``bch_cover`` 1.5 minutes and ``bch_reuse`` under
half a minute of wall time. A single task runs as shown below.

.. code-block:: none

   make formal
   cd dv/formal && sby -f --prefix ../../build/formal/hps_slot hps_slot.sby gen
   cd dv/formal && sby -f --prefix ../../build/formal/hps_srch hps_srch.sby reuse
   cd dv/formal && sby -f --prefix ../../build/formal/hps_srch hps_srch.sby uci
   cd dv/formal && sby -f --prefix ../../build/formal/hps_srch hps_srch.sby bch

Both checkers are bound in the unit testbenches of their units. In
simulation, ``hps_slot_formal_chk`` follows every job in flight instead of
one (128 records at the full queue depth), and ``hps_srch_formal_chk`` every
job held, at the full sizes of the unit (16 jobs, 128 entries, 256 hit
records, 7-bit ordinals). ``hps_srch_formal_chk`` also carries the list
model and the list lemmas, except the lookup budget of the harness. At the
full sizes the model follows 2048 record nodes, so each lemma over the whole
table is a single assertion that loops over the records, entries or jobs.
``hps_slot_formal_chk`` also states the environment rules that its
models rely on (strobes not closer than strobe processing, one request a
cycle, reload only when idle, report headers in order) as assumptions, so a
testbench that breaks them is reported.
