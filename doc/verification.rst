Verification
============

What is run where, what it showed and what was not run. Each figure names the
make target that produced it. The mutant run has its own note (Mutant
testing), the proofs theirs (Formal verification) and layout its own
(Timing).

Where each check runs
---------------------

CI (``.ci/run``) runs ``make lint``, ``make test``, ``make coverage`` and
``make elab``. ``make test`` runs the list ``dv/tests/ci.txt``: every unit and
top-level test in Verilator and again in the team's event simulator from a
random start state, the model checks, then one at a time the make lines
(quick decoder study, gate-level run of hps_sort, formal proofs, mutants).
Everything else runs by hand.

.. list-table::
   :header-rows: 1
   :widths: 34 30 16

   * - check
     - make target
     - where
   * - Verilator ``-Wall`` and slang on ``rtl/hps.f``
     - ``make lint``
     - CI
   * - unit tests: cons, gen_front (hps_dci, hps_cons, hps_enc, hps_rm with
       PDCCH, UCI and PBCH jobs),
       dci (hps_dci with hps_cons, PBCH jobs included), bch (the PBCH
       scrambling mask), regs, slot, scl (PDCCH decodes),
       scl_uci (UCI decodes mixed with PDCCH ones), scl_unknown (PDCCH
       decodes with the whole core started from unknown values in the event
       simulator), sort, chan, llrbuf, srch
       (seeds 1, 3, 4), rr and the user test of the whole block
     - ``make test``, ``make test UNIT=NAME``
     - CI
   * - top-level tests (Tests below)
     - ``make test``, ``make test TEST=NAME SEED=N``
     - CI
   * - ROM, model, register header and noise statistics checks (Python)
     - ``make test``
     - CI
   * - UCI coding of the C model against py3gpp and against a second
       implementation written from TS 38.212 alone (``uci_spec``), the UCI
       model's self-check (``model_uci``) and the UCI mode of both list
       decoder models (``model_scl_uci``)
     - ``make test UNIT=NAME``
     - CI
   * - PBCH coding of the C model against a second implementation written
       from TS 38.212 (7.1) and TS 38.211 (7.3.3.1) alone (``bch_spec``),
       itself checked against py3gpp nrBCH and nrPBCH where they apply: every
       v and half-frame value, every nu of L_max 4, 8 and 64, nonzero SSB
       index and k_SSB bits, MIB SFN bits, cells 0, 1 and 1,007
     - ``make test UNIT=bch_spec``
     - CI
   * - PBCH decode mode of both list decoder models against py3gpp
       ``nrBCHDecode`` at L_max 8, the hypothesis and winner rules, the
       missing flag and a bit-exact reading of every hypothesis
       (``model_scl_bch``)
     - ``make test UNIT=model_scl_bch``
     - CI
   * - line, branch and cover-point coverage of the last ``make test``
     - ``make coverage``
     - CI
   * - structural lint by the synthesis tool (no latch, loop, undriven or
       multiply driven net)
     - ``make elab``
     - CI
   * - quick decoder study
     - ``make study-quick``
     - CI
   * - formal proofs of hps_slot and hps_srch
     - ``make formal``
     - CI
   * - mutant table and its equivalence proofs
     - ``make mutants``, ``make mutant-proofs``
     - CI
   * - gate-level unit test of hps_sort
     - ``make gls-hps_sort``
     - CI
   * - decoder study, 10^5 frames per point
     - ``make study``
     - by hand
   * - decode cycles of every A at N = 512
     - ``make cycles``
     - by hand
   * - RTL FER and noise-only decode time
     - ``make fer``, ``make et``
     - by hand
   * - 200 slots at full load
     - ``make reconfig-long SIMS=event``
     - by hand
   * - other gate-level runs
     - ``make gls``, ``make gls-hps_top``
     - by hand
   * - synthesis, layout and equivalence of the routed netlists
     - ``make synth``, ``make pnr``, ``make pnr PNR_TOP=UNIT``, ``make pnr-table``
     - by hand

``make test`` runs every build and run from one pool of ``JOBS`` slots (the
number of cores by default) and prints the results in list order, each with
the seconds its run took. The list puts the longest lines first. The make
lines start once the top-level testbench is built and take further slots
from the same pool through the make jobserver, so the formal tasks, mutant
rows and proofs run beside the simulations. The two simulators of a line run
as separate jobs. ``SIMS=verilator`` or ``SIMS=event``
runs one simulator, ``PLUSARGS`` adds plusargs and ``TIMEOUT`` (1,800 s)
bounds a run. The longest runs of the set, reconfig and uloop in Verilator
with coverage counters, take about 550 to 580 s on a lightly loaded machine
and passed 900 s under a load of 20, which was the bound before. A run passes when it exits 0, prints a pass line and prints no
failure; any failed check, bound assertion or watchdog fails it.

Testbenches
-----------

- Top level: ``hps_tb`` drives ``hps_top`` from a case file in
  ``dv/tests/cases`` (the commands of the Interface note and testbench
  directives) and checks every report, symbol and LLR read against a
  transaction-level reference model in C (``dv/model``), which never reads
  the RTL. Monitors on the interfaces between units check each unit's output
  against the same bit-exact functions, so a failure names its unit.
  Checkers bound into ``hps_top`` check the stream and APB rules, the reset
  rules of the Interface note and the job invariants (one report per job,
  in push order, with its epoch). Where the Interface note lets an outcome
  depend on when two requests meet, the model accepts exactly the set of
  outcomes it allows. Symbols are checked exactly, noise included. The seed
  sets the backpressure of the sinks (0 to 40 percent), the gaps of the LLR
  source (0 to 30 percent) and the equalizer's noise.
- Units: each unit test (``dv/unit``, ``dv/scl``) checks its unit against the
  bit-exact model functions. The unit checkers in ``dv/checkers`` are split
  into port and inner checkers for the gate-level runs.
- UCI generate jobs: the top model codes each job with ``hps_m_encode_uci``
  under the UCI word of its epoch's record and keeps the staging words and
  the eight payload entries. An entry stays held until the monitor sees its
  release on ``pay``, and releases must come in queue order. Where a push
  meets a release, the model accepts either outcome. The chain's monitors
  check per block the block sizes, c, the information and parity-check
  sets, the codeword, every bit pair after scrambling and every loopback
  word, with two zero LLRs after the last one of a job whose E is not a
  multiple of 4.
- UCI decode jobs: the top model rate-recovers every block from its model
  of the bank with ``hps_m_uci_rate_recover`` and decodes it with
  ``hps_m_scl_decode_uci``, then checks beat 1, the verdicts, metrics and
  cycles of beat 2 and the payload beats, with the filler bit removed. The
  search unit's monitor checks each block command (sizes, construction,
  scrambling), the rate-recovery monitor replays the clears and
  accumulate writes of the channel memory against the model's LLRs, and
  the core monitor decodes every UCI result again from those LLRs. The
  result store is seen only as delay, so the reports are checked for order
  and content alone.
- PBCH decode jobs: the top model reads the job's 216 words from its model
  of the bank, takes the MISSING flag from their valid bits and decodes
  every hypothesis of the mask with ``hps_m_bch_decode`` under the stop
  table of AL 8, K 56 of the job's epoch, then checks both beats of the
  report. Where the decode table may be full it accepts ``TABLE_FULL`` with
  the result of any proper prefix of the mask in nu order, and only then.
  A decode of the words of a PBCH loopback job at 3 dB or more, or without
  noise, must return that job's payload and nu. The search unit's monitor
  checks that each hypothesis command belongs to a decode job of its window
  (cell, start word and a nu of the mask) and carries A 32, AL 8 and the
  construction and checkpoints of a PDCCH candidate of that code. The
  rate-recovery monitor compares the channel half with
  ``hps_m_bch_rate_recover`` for the command's nu, and the core monitor
  decodes every PBCH result again with ``hps_m_scl_decode_bch``. Hypothesis
  order within a job is seen only through the report.
- Both simulators start the block from a random state
  (``+verilator+rand+reset+2`` with ``--x-initial unique`` in Verilator, a
  random two-state start of the unit in the event simulator).

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 14 6 80

   * - test
     - seed
     - what it checks
   * - loopback
     - 7
     - configuration, commit, a loopback job and its search; 14 candidates
       of every AL and rate-matching mode, each searched at both sizes
   * - shared
     - 3
     - two UEs sharing candidates and decodes, also when pushed after
       dispatch
   * - rnti
     - 5
     - a CRC valid under an RNTI the UE lacks gives no hit; K > E skipped
   * - regs
     - 11
     - reset values, access types, unmapped addresses, full queues, flag
       counters, reset in mid-traffic
   * - stream
     - 13
     - future, past and overlong LLR packets, reset in mid-packet
   * - abort
     - 13
     - abort of in-flight and queued jobs, also while both cores decode
   * - overrun
     - 17
     - overrun and late jobs, INVALID descriptors, commit and pushes in the
       strobe cycle
   * - symbols
     - 17
     - symbol packets under backpressure, truncated by abort and overrun
   * - reconfig
     - 3
     - 3 slots at the budget's load with a commit every slot, and a UCI
       generate job and two UCI decode jobs beside it in every slot
   * - abort_random
     - 1
     - random traffic of 8 slots with aborts at random cycles
   * - noise
     - 5
     - 174 jobs of 864 symbols at 3, 10 and 20 dB, every noisy symbol
       against the model (``+noise_file=PATH`` writes the samples)
   * - budget
     - 1, 2
     - 96 decodes in the window; last report within 60,000 cycles of the
       strobe (seed 2 with ``+rpt_stall=50``)
   * - both_finish
     - 1
     - both cores finish in one cycle with shared consumers
   * - abort_stall
     - 1
     - a report held across an abort, a strobe and the next window's walks
   * - table_full
     - 1
     - ``HITS_DROPPED`` and ``TABLE_FULL``, their counters and ``irq``
   * - abort_cores
     - 1
     - abort while both cores decode nested candidates
   * - abort_reset
     - 1
     - reset while both cores decode, an access and a beat in reset
   * - reset_traffic
     - 1
     - three resets in mid-traffic, each followed by a full loop
   * - strobe_apb
     - 1
     - accesses 1 cycle before to 4 cycles after the strobe
   * - abort_epoch
     - 1
     - jobs of a slot aborted 39, 8, 3, 2 and 1 cycles before the strobe
       that begins it, which applies a commit, report the epoch of their
       push, both the tokens that left the queue before the strobe and those
       still queued (search tokens behind a waiting search job). Jobs pushed
       for the slot after the abort, and jobs whose abort is taken in cycle
       4, report the new epoch
   * - loopback512
     - 1
     - N = 512 with A = 140 and every node kind, two through noise
   * - et
     - 1
     - the metric stop ends a noise-only decode, matched to the model
   * - ugen
     - 1, 2
     - 8 slots of random traffic with 3 UCI generate jobs per slot (E up to
       3,200, one in four with noise) among PDCCH generate jobs and searches,
       at 35 percent symbol backpressure
   * - uci_coding
     - 1
     - n_PC^wm off and on (A 13 and 12 at E 208), A 19 at E 64 with a_3 and
       a_6 different, A 12 at E 36, puncturing and shortening at N = 1,024
       (A 426 and 427 at E 1,000), E / 2 odd, a job ending at the last LLR
       of the bank, A 12 at E 8,192 and A 1,706 at E 8,192; every bank is
       read back by searches over all CCEs
   * - uci_segment
     - 2
     - A 359 and 360 at E 1,088, E 1,086 and 1,088 at A 360, A 1,012 and
       1,013, odd A with a symbol across the two blocks (A 361, E 1,090) and
       K_r = E_r at A 1,706
   * - uci_invalid
     - 1
     - each INVALID rule of the UCI form next to a valid job, among PDCCH
       jobs, for generate and for decode jobs
   * - uci_payload
     - 1
     - eight waiting UCI jobs hold every payload entry, a ninth push fails
       while a PDCCH push goes in; the entries come free as the jobs and the
       LATE, INVALID and aborted tokens pass, and eight pushes succeed again
   * - uci_abort
     - 3, 4
     - aborts at seven points of the trip of two UCI jobs mixed with PDCCH
       jobs, each bank then searched over the cleared ranges; an overrun of a
       two-block job at 90 percent backpressure
   * - uci_common
     - 1
     - a UE on a common search space (n_RNTI 0) whose UCI fields differ from
       its PDCCH fields, over two epochs with a change of the UCI word
   * - uci_reset
     - 1
     - a reset with six payload entries held and an LLR packet under way, an
       access in the first cycle after it, then eight pushes that all find
       an entry
   * - uloop
     - 1, 2
     - 8 slots of random UCI generate jobs over the whole range of A and E
       (E up to 8,192 in four slots, up to 2,048 in the others), decoded again
       in the slot after, without noise or at 30 dB and more; every decode
       that reads a loopback job's words must return its payload
   * - udec_corners
     - 1
     - the corners of uci_coding and uci_segment decoded again, a failed
       CRC, a two-block job whose block 1 was overwritten, the INVALID rules,
       and a common-search-space UE with its PDCCH search in the same window
   * - udec_mixed
     - 1
     - UCI decode and PDCCH search jobs pushed in turn into one window, then
       the budget's 96 decodes with two UCI generate and three UCI decode jobs
       beside them; last report within 75,000 cycles of the strobe
   * - udec_store
     - 1
     - eight UCI decode jobs in one window, four with two blocks, behind a
       report sink stalled 70 percent of the time
   * - udec_abort
     - 1
     - abort while both blocks of one job are on the two cores, a push after
       the abort, a LATE push, and six long jobs overrun by the window's end
   * - udec_reset
     - 1
     - reset during a UCI block decode and an LLR packet, an access and a
       beat in the first cycle after it, then UCI decodes from a new slot load
   * - udec_missing
     - 1
     - UCI decodes of a range cleared by an aborted loopback job, of a range
       nothing wrote, of a written range an aborted job partly cleared, and
       of a range written before a reset; each must report MISSING with PASS
       clear, and jobs over valid words must find their payload
   * - bgen
     - 1
     - PBCH generate jobs of every L_max among PDCCH and UCI generate jobs
       and PDCCH searches, with noise, loopback, symbols and backpressure,
       and a PDCCH loopback job over PBCH words; then four random slots of
       PBCH jobs with random fields, a fifth of them INVALID
   * - bgen_corners
     - 1
     - every v with both half-frame values, every nu of L_max 4, SSB index
       63 at L_max 64, the k_SSB bit, N_ID^cell 0 and 1,007, MIB SFN bits
       nonzero, a job ending at the last LLR of the bank (W = 1,832)
   * - bgen_invalid
     - 1
     - each INVALID rule of the PBCH generate and decode forms between valid
       jobs, LMAX code 3 in both, the pushes refused with pslverr (KIND 3 on
       both queues), a PBCH decode push that is taken, and a decode of words
       nothing wrote
   * - bgen_abort
     - 1
     - aborts at three points of PBCH loopback jobs among PDCCH jobs, a push
       after the abort, a LATE push, and an overrun at 90 percent
       backpressure, each bank searched over the cleared words
   * - bgen_reset
     - 1
     - reset while PBCH jobs send symbols and loopback LLRs and an LLR packet
       is under way, an access and a beat in the first cycle after it, then
       PBCH jobs from a new slot load
   * - bdec
     - 1
     - PBCH loopback jobs with random cells, L_max, SSB indices, SFN values
       and noise beside PDCCH jobs, decoded in the next slot with full,
       single and random masks and over random words
   * - bdec_corners
     - 1
     - the true nu at 7 with a full mask, a single wrong nu (FAIL), L_max 4
       and 64, two jobs on one W with different cells in one window, a job
       at the bank's last LLR and a noise-only job with a full mask
   * - bdec_load
     - 1
     - two PBCH and two UCI decode jobs over the stream's bank beside the
       96-decode PDCCH load, every report within one slot
   * - bdec_table
     - 1
     - PBCH jobs behind 124 PDCCH decodes, so that a full decode table skips
       hypotheses (``TABLE_FULL``), then the same jobs with the table free
   * - bdec_abort
     - 1
     - abort while both cores decode PBCH hypotheses, a push after it, a
       LATE push, eight full-mask jobs overrun by the window's end, and a
       reset in mid-decode followed by PBCH jobs from a new slot load
   * - bdec_missing
     - 1
     - PBCH decodes of a range cleared by an aborted PBCH loopback job, of a
       range nothing wrote, of a range an aborted UCI job partly cleared and
       of a range written before a reset, each MISSING with PASS clear
   * - reconfig_long
     - 1
     - 200 slots at full load with UCI jobs beside it; its own target,
       outside the CI set

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 36 40 24

   * - item
     - result
     - make target
   * - CI set (unit, top-level and model lines)
     - every line passes in both simulators
     - ``make test``
   * - last report after the measured strobe, 96 decodes
     - 14,058 cycles (seed 1); 13,037 with the report sink stalled half the
       time (seed 2), against 60,000
     - ``make test TEST=budget SEED=1``, ``SEED=2 PLUSARGS=+rpt_stall=50``
   * - both cores finishing in one cycle
     - once in each of the two windows, with a third UE consuming both
     - ``make test TEST=both_finish``
   * - noise of the RTL source at 8 / 12 / 20 / 30 dB, 100,224 samples
       each from the channel unit test
     - variance ratio 0.994 / 1.004 / 0.998 / 1.003, within 2 percent;
       normality passes
     - ``make test`` (``py noise``)
   * - decode cycles at N = 512, every A from 12 to 140, AL 4 / 8 / 16
     - worst 798 / 813 / 813, against 1,000
     - ``make cycles``
   * - UCI decode cycles at N = 1,024 by K_r class, standard constructions
     - worst 829 (K_r 64 to 127), 1,334 (128 to 255), 1,863 (256 to 511),
       2,080 (512 to 1,023); random information sets up to 5,290 (known
       issues)
     - ``make cycles``
   * - RTL FER at the accuracy point of each pair, loopback through the
       channel unit, every report checked against the model
     - PDCCH (A 57, AL 4) 19 of 2,016 and (A 39, AL 16) 20 of 2,000; UCI
       (A 19, E 320) 22 of 2,000 and (A 1,013, E 1,728) 22 of 2,000, both
       with LLRs at 10 steps of noise rms (the latter gave 24 of 2,000 at
       4 steps before); each below the limit of 1.5e-2
     - ``make fer``
   * - PBCH FER, (A 32, E 864), 2,000 jobs with the full mask of L_max 8
       at -7.99 dB
     - 24 of 2,000 jobs wrong (1.20e-2), below the limit of 1.5e-2; two
       jobs had more than one hypothesis passing; every report checked
       against the model; 13 minutes in Verilator
     - ``make fer``
   * - PBCH false passes and decode cycles per hypothesis, 2,000 noise-only
       jobs with the full mask
     - 1 false pass in 2,000 jobs (5.0e-4), as the model predicted for
       that job; 16,000 hypotheses, mean 369.1 cycles, longest 398 (0.927);
       12 minutes in Verilator
     - ``make pbch-noise``
   * - noise-only mean decode time over the longest decode of the same
       code, (A 57, AL 4) / (A 39, AL 16), 512 and 501 noise-only decodes
       among signal ones
     - 0.936 / 0.920 with the reset table, against 0.45 (missed, known
       issues); 0.343 / 0.385 with the table set 3 dB above the accuracy
       point, measured at that point
     - ``make et``
   * - UCI rate recovery of one block
     - ceil(E_r / 4) + 26 cycles, plus ceil((N - E_r) / 4) when shortened;
       2,074 for E_r 8,192
     - ``make test UNIT=rr``
   * - 200 slots at full load with UCI and PBCH jobs beside it, event
       simulator
     - 15,225,238 cycles; 1,200 generate (200 UCI, 200 PBCH), 1,600 search,
       400 UCI decode and 200 PBCH decode reports, all OK, no overrun, 82.2
       million checks; 19 minutes
     - ``make reconfig-long SIMS=event``
   * - line and branch coverage over the CI set
     - 4,609 of 4,617 lines and 1,878 of 1,886 branches (99.8 and 99.6
       percent), 25 exclusions with reasons; every cover point below
       reached. The holes are listed in the known issues
     - ``make coverage``
   * - formal proofs
     - every task proved, the UCI jobs, the PBCH decode jobs and the result
       store of hps_srch by induction, and every UCI and PBCH cover reached
       (Formal verification note); 18 tasks passed, none failed, in the
       CI run
     - ``make formal``
   * - mutants
     - 232 rows: 218 killed, 14 proven equivalent by proofs that the run
       runs, none waived (Mutant testing note)
     - ``make mutants``
   * - gate-level runs
     - every case passes from unknown register values, hps_top included
       (table below)
     - ``make gls``, ``make gls-hps_top``

The CI set, coverage, ``make cycles``, the mutant run, ``make fer``,
``make et``, ``make reconfig-long`` and the gate-level runs were run on the
RTL before the LLRs-missing flag. With the flag we ran the unit tests of
hps_llrbuf, hps_rr and hps_srch in both simulators, the top-level lines
with UCI decode jobs in Verilator (``udec_corners``, ``udec_abort`` and
``udec_reset`` also in the event simulator), ``make formal-hps_srch``, the
six mutant rows of the flag, the gate-level cases hps_llrbuf and hps_srch,
and line and branch coverage of the three unit tests, which reach every
changed line. The rest of the CI set was not rerun.

Simulation speed of the whole block with the full testbench, for reconfig
(184,199 cycles): 37 s in Verilator on one thread, about 5,000 cycles a
second, and 21 s in the event simulator after a 5 s compile, about 8,800
cycles a second. Mostly idle slots run faster, about 10,800 cycles a second
of processor time in the 200-slot run. The Verilator build of the top-level
testbench takes about 5 minutes, and the coverage counters roughly double
the processor time of a run (``COVERAGE=0`` builds without them, as the long
targets do).

Gate level
----------

``make gls`` runs unit tests on netlists of synthesis in the event simulator,
in four states with every register and RAM word unknown at the start, with
the kit's cell models and no timing, to show that no control state relies on
an initial value. The ``hps_scl_units`` case puts the netlists of
hps_scl_ctrl and hps_scl_path into the RTL of the rest of the decoder core.
``make gls-hps_top`` runs the top-level loopback on the netlists of all
eleven units under the RTL of ``hps_top``, which holds only the registered
reset copies and the gating of the port handshakes; the flat netlist of
``make synth`` has no unit interfaces for the monitors. Units with interface
ports run behind adapters in ``dv/gls``, the RAM macros on our own models
there, and only the port checkers are bound (the inner checkers read
signals a netlist does not have). The bound reset checker of the top asserts
that every control output (``pready``, ``pslverr``, ``irq``, each
``tvalid``, ``tready`` and ``tlast``) is known from the point where the
reset rules define it, which only such a run from unknown values can fail.

.. list-table:: ``make gls`` and ``make gls-hps_top``, ``GLS_SEED=1``, elapsed seconds on a shared machine
   :header-rows: 1

   * - case
     - netlists (cells)
     - synthesis (s)
     - simulation (s)
     - result
   * - hps_sort
     - hps_sort (6,698)
     - 5
     - 2
     - pass, 15,926 checks
   * - hps_regs
     - hps_regs (38,235)
     - 36
     - 3
     - pass, 645,455 checks
   * - hps_llrbuf
     - hps_llrbuf (28,187)
     - 24
     - 3
     - pass, 16,443 words and 89,448 reads, each with its valid bit
   * - hps_slot
     - hps_slot (32,976), hps_regs in RTL
     - 62
     - 9
     - pass, 836,923 checks
   * - hps_srch
     - hps_srch (114,862)
     - 90
     - 32
     - pass, 32 passed and 0 failed
   * - hps_scl_units
     - hps_scl_ctrl and hps_scl_path (162,080)
     - 525
     - 893
     - pass, 819 checks of the core test
   * - hps_top
     - all eleven units (894,014 with the core counted once)
     - 773
     - 162
     - pass, loopback seed 1, 30,995 cycles and 192,285 checks

The ``hps_top`` row is a run on the final RTL, beside other runs. Before both
output ``tlast`` were gated by ``tvalid`` it failed the known-output checks:
each ``tlast`` was unknown from the end of reset to the first beat of its
stream, because it comes from flops without a reset. The other rows are the
run of ``make gls`` on earlier RTL, the cases one after the other at low
priority beside a CI run, which stretched the times of the later cases.
``make gls`` was not run again after the changes for the whole-design timing
(Timing note), which touched hps_scl_path of the ``hps_scl_units`` case. A plain write of the
channel memory takes its value without the old word, so a position that was
never written before does not make the written value unknown. Both the
``hps_scl_units`` case, where the memory runs as RTL, and ``hps_top``, where
it is part of the core's netlist, start it unknown like every other register.
Before that change ``hps_top`` failed at cycle 4,334, when the unknown old
words of the PDCCH fill reached the result valid of core 0. The line
``scl_unknown`` of the CI set keeps this checked in RTL (Mutant testing,
m231 and m234). It runs PDCCH decodes only. The UCI part of the core test
(``+test=uci``, seed 2) was run once by hand in the same way and passed
(312 checks), but it is not in the CI set.

A copy of hps_regs without the reset of ``IRQ_ENABLE`` failed its case at
the first read of the register after reset, with unknown read data.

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
   * - ``uci_gen_ok``, ``uci_gen_aborted``, ``uci_gen_overrun``,
       ``uci_gen_late``, ``uci_gen_invalid``
     - UCI generate reports with each status
   * - ``uci_two_blocks``, ``uci_filler``, ``uci_parity_check``,
       ``uci_parity_check_wm``
     - UCI jobs with two blocks, with the filler bit, with parity-check bits
       and with the minimum row-weight bit
   * - ``uci_repetition``, ``uci_puncturing``, ``uci_shortening``,
       ``uci_n1024``
     - UCI blocks of each rate-matching mode and of N = 1,024
   * - ``uci_symbol_straddles``, ``uci_tail_word``, ``uci_bank_end``
     - UCI symbols across the two blocks, loopback jobs with a half-written
       last word and jobs ending at the last LLR of the bank
   * - ``uci_truncated``, ``uci_loopback_cleared``
     - UCI symbol packets truncated and UCI loopback ranges cleared
   * - ``uci_push_no_entry``
     - UCI pushes refused for want of a payload entry
   * - ``udec_ok``, ``udec_aborted``, ``udec_overrun``, ``udec_late``,
       ``udec_invalid``
     - UCI decode reports with each status
   * - ``udec_two_blocks``, ``udec_block_pass``, ``udec_block_fail``,
       ``udec_pass_and_fail``
     - OK UCI decode reports with two blocks, blocks whose CRC checked and
       blocks whose CRC failed, and a job with one of each
   * - ``udec_filler``, ``udec_parity_check_wm``, ``udec_repetition``,
       ``udec_puncturing``, ``udec_shortening``, ``udec_n1024``,
       ``udec_a12_e36``, ``udec_bank_end``
     - UCI decodes with the filler bit, with the minimum row-weight bit, of
       each rate-matching mode, of N = 1,024, of A 12 at E 36 and of a job
       ending at the last LLR of the bank
   * - ``udec_store_full``
     - a UCI decode job dispatched while four earlier ones have not finished
       their reports, so that it waits for a result store entry
   * - ``udec_blocks_both_cores``
     - both blocks of one UCI decode job on the two cores at once
   * - ``udec_with_pdcch``, ``udec_loopback_found``
     - UCI decode jobs in a window with an OK PDCCH search, and UCI decodes
       that returned the payload of the loopback job in their words
   * - ``pbch_gen_ok``, ``pbch_gen_aborted``, ``pbch_gen_overrun``,
       ``pbch_gen_late``, ``pbch_gen_invalid``
     - PBCH generate reports with each status
   * - ``pbch_loop_aborted``, ``pbch_loop_overrun``
     - PBCH loopback jobs aborted and overrun, whose words are cleared
   * - ``pbch_lmax4``, ``pbch_lmax8``, ``pbch_lmax64``, ``pbch_v0``,
       ``pbch_v1``, ``pbch_v2``, ``pbch_v3``, ``pbch_hrf0``, ``pbch_hrf1``
     - OK PBCH generate reports of each L_max, each v and each half-frame
       bit
   * - ``pbch_kssb``, ``pbch_ssb63``, ``pbch_cell0``, ``pbch_cell1007``,
       ``pbch_bank_end``
     - OK PBCH generate reports with the k_SSB bit, with SSB index 63 at
       L_max 64, with N_ID^cell 0 and 1,007, and loopback jobs ending at the
       last LLR of the bank
   * - ``pbch_invalid_cell``, ``pbch_invalid_lmax``, ``pbch_invalid_ssb``,
       ``pbch_invalid_kssb``, ``pbch_invalid_w``
     - INVALID PBCH generate reports for each rule
   * - ``bdec_ok``, ``bdec_aborted``, ``bdec_overrun``, ``bdec_late``,
       ``bdec_invalid``
     - PBCH decode reports with each status
   * - ``bdec_lmax4``, ``bdec_lmax8``, ``bdec_lmax64``, ``bdec_full_mask``,
       ``bdec_single_mask``
     - OK PBCH decode reports of each L_max, with every nu of L_max in the
       mask and with one nu
   * - ``bdec_pass``, ``bdec_fail``, ``bdec_missing``, ``bdec_table_full``
     - OK PBCH decode reports with PASS set, with PASS clear, with MISSING
       set and with ``TABLE_FULL``
   * - ``bdec_loopback_found``
     - PBCH decodes that returned the payload and nu of the loopback job in
       their words

Coverage
--------

Every Verilator binary of the CI set counts lines, branches and cover
properties (``--coverage-line --coverage-user --coverage-per-instance``), so
``make test`` collects the counters as it runs. The figures cover the files
of ``rtl/hps.f``; sources under ``dv/`` get no line counters. ``make
coverage`` merges the counters of the last ``make test``, writes annotated
sources to ``$(BUILD)/coverage/annotated/`` and runs ``dv/coverage/check.py``,
which prints every hole and fails below 90 percent of lines or branches, on
an unreached cover point, on a run that left no counters, and on an
exclusion without a reason or that no longer matches its text or any
counter. Each of these failures was tried once on changed copies of the
counters and ended with status 1.

Exclusions (``dv/coverage/exclusions.txt``) are of four kinds: constant
functions run only at elaboration; arms whose body is a bare ``return``,
which Verilator 5.052 never counts, so they are unmeasured rather than
reached; ``default`` arms of complete cases; and arms that legal traffic
never takes (a retired beat without a symbol in mid-job in hps_chan, a
combined LLR below -127 in hps_rr).

Not run or not covered
----------------------

- No code of the block's range holds a single-bit node, so no top-level
  decode runs one; the decoder core's unit test reaches them on random
  information sets.
- ``TABLE_FULL_COUNT`` is checked only up to 3. No test writes a flag
  counter or clears its status bit in the cycle in which a flagged header
  leaves.
- The budget figure is measured with the candidates that the budget names,
  whose wrong-size decodes end early; a window of 96 full decodes at
  N = 512 is not measured.
- ``make reconfig-long`` has run to its end only in the event simulator.
- The FER and decode-time figures of the RTL (``make fer``, ``make et``) are
  not part of CI; the CI test ``et`` only checks that the metric stop fires
  and matches the model.
- The gate-level runs keep only port-level assertions and use our own RAM
  models, which hold read data as the RAM wrapper does.
- The common metric base of hps_scl_path saturating at ``BaseMax`` is never
  reached, and no input can reach it: each pair of root LLRs adds at most
  127 to any path metric, so the base stays at or below 65,024 (Coding
  conventions, List decoder). Its two lines are excluded from coverage.
