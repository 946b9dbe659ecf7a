Known issues
============

Every missed target, failing test, weakness and feature not yet built is
listed here, one line and a reason each. Figures name the make target that
measured them.

Missed targets
--------------

- Noise-only mean decode time with the reset threshold table (``make et``):
  0.936 of a full decode at (A 57, AL 4) and 0.920 at (A 39, AL 16) in the
  RTL, against 0.45. At the accuracy SNR the metrics of noise and of the
  correct path overlap until the unmasked CRC bits, which fall late in decode
  order. The bit-exact model agrees (0.940 and 0.925, ``make study``), and no
  other checkpoint rule we tried in the models (``STUDY_EXPLORE=1``) came
  below 0.903 without passing the FER target. A table set 3 dB above the
  accuracy point meets the target at that operating point (0.343 and 0.385
  in the RTL) but gives a FER near 0.55 if used at the accuracy point.
- Timing of the whole design by synthesis (``make synth``, 1,449,847 cells,
  on the RTL with the UCI decode direction): the estimate misses by 2.0 ps
  on the angle generator of the noise source of hps_chan, and the tool's
  second timing of the whole netlist (estimated wires, ideal clocks) by
  121 ps on a multiply of hps_chan (``u_chan.pipe_tag`` into
  ``u_chan.product_i_s15``). Before the decoder core took the UCI mode the
  two figures were +0.7 ps and -44 ps, after two attempts that moved the
  worst path from hps_srch to hps_chan. hps_chan did not change with the
  UCI decode direction, and every unit meets after its own layout at both
  corners with no router violation and a routed netlist equal to its RTL,
  hps_chan with 97.0 ps (``make pnr-table``, Timing note). Only a layout of
  the whole design would settle it.

- UCI decode cycles at N = 1,024 (``make cycles``): the standard
  constructions take up to 2,080 cycles (K_r 823), above the plan's figure of
  about 2,000, and random information sets, which no UCI code produces, up
  to 5,290. The requirements set no figure for a UCI decode.

Failing tests
-------------

Four top-level lines of the CI set fail and are marked known in the list:
``uloop`` with seeds 1 and 2, ``udec_store`` and ``uci_invalid``. Each holds
a UCI decode job that reads words nothing wrote in the slot (in ``uloop`` a
random decode over a range of a job that only sent symbols, in the other
two a job that reads unwritten words on purpose). The RTL now fails such a
block with MISSING set, as the Interface note requires, while the top-level
model still predicts the old rule (zero LLRs that pass the CRC, MISSING
clear). They will pass once the model predicts the flag, and the top-level
case of a decode after an aborted loopback job (``udec_missing``) is not in
the list yet. These lines, the other top-level lines with UCI decode jobs
(``reconfig``, ``udec_corners``, ``udec_mixed``, ``udec_abort`` and
``udec_reset``, which pass) and ``uci_abort`` (passes) were run in
Verilator only after the change. The long run ``make reconfig-long``, whose
random decodes can read such ranges too, was not rerun.

No row of the mutant table (deliberate test bugs, ``make mutants``) is
waived. Every row that survives its test is proved equivalent by the tool
proof named in its row, and ``make mutants`` runs all of them (Mutant
testing, Proofs). Two of those proofs rest on an
argument outside the tool: the three tasks of m199 and m216 are chained by
hand (each task's result is an assumption of the next), and m20 assumes
that a beat without a symbol is the last of its job, which the rate-matching
checker asserts in simulation only.

Features not fully built or checked
-----------------------------------

- The PDCCH part of ``make study`` was not rerun to its end on the present
  models. A rerun reached the per-cell FER table of AL 16 and was stopped
  for lack of time, so the PDCCH accuracy figures of the README come from
  the study of the release models. The per-cell table that the rerun did
  reach was not compared with the release run. On the present models
  ``make cycles`` gives 798 / 813 / 813 as before, the core test is
  bit-exact to the model, and ``make fer`` gives the same RTL error counts
  as on the release RTL.

- ``make gls-hps_top`` fails. The channel memory of the decoder core
  passes the old word through the clamp of its accumulate path on a plain
  write too, with both bounds at the new value. The result is the new value
  for any old word, but in a four-state run an unknown old word stays
  unknown. Its flops are not reset and load unknown data in the first
  cycles, the PDCCH fill uses plain writes only, and the unknowns reach the
  result valid of core 0 at the end of the first decode (cycle 4,334). A
  plain write that bypasses the clamp would remove it, at the price of a
  new layout and equivalence check of hps_scl_chmem. The ``hps_scl_units``
  case of ``make gls`` runs the memory as RTL and starts it from random
  contents.

- Coverage (``make coverage``) gave 99.5 percent of lines (4,269 of 4,289)
  and 99.4 percent of branches (1,764 of 1,774) over the CI set, with 15
  exclusions and every cover point reached, the UCI decode points included.
  The holes are one arm of the coded-bit interleaver walk in hps_rm (lines
  350 to 356), the function bodies of constant tables in hps_scl_llr (lines
  33 to 42) and hps_scl_chmem (lines 49 and 50) and two lines of hps_rr
  (275 and 276) that synthesis evaluates at elaboration, the saturation of
  the metric base in hps_scl_path (lines 554 and 563, reachable only at
  N = 1,024 and reached by no test), two arms of hps_scl_result (lines 135
  and 384), and one arm each of hps_dci (532) and hps_rm (343). The
  exclusions of the new constant functions were not written.
- The CI run (``.ci/run``) took 46 minutes 16 seconds on the 8-core machine
  here (313 minutes of processor time, with a little other load in its first
  half), against the 40 minutes the team aims at. The test runner now keeps
  every core busy from one pool of job slots, so the run is bound by
  processor time; the event simulator's runs take more than one core each.
  The thirteen proofs of the mutant table, three of them new to the run,
  took 931 s of wall time in all, beside the rows.
  Verilator counts no arm whose body is a bare ``return``, so the seven such
  places in the exclusion list are unmeasured rather than shown reached.
- The formal proof of hps_srch covers UCI jobs of one and two blocks and
  the result store by induction, at 2 jobs and 4 decode entries (tasks
  ``uci`` and ``uci_reuse`` of ``make formal``), but not the payload words
  and verdict values, which only the unit test checks. The LLRs-missing
  flags enter the formal wrapper as free inputs, and no formal property
  covers them.

- The hps_scl unit test checks the 1,000-cycle bound on codes of the block's
  range only. Random information sets at N = 512, which no PDCCH code
  produces, take up to about 1,600 cycles by the decode schedule.

Weaknesses
----------

- The UCI accuracy figures hold at a quantizer step of a tenth of the noise
  rms (``GAIN`` = round(10 x 65536 / sigma)). At the PDCCH step of a quarter,
  the bit-exact model of the segmented pair (A 1,013, E 1,728) gives
  1.13e-2 to 1.21e-2 at 3.02 dB against 1.1e-2, because the quantizer noise
  costs about 0.02 dB on its steep curve (``make study``, the quantizer
  scale run). A host that decodes UCI jobs from its own LLRs must quantize
  them as finely.

- CRC6 with a list of 8 lets wrong payloads through at A 12 to 19: at the
  accuracy point of (A 19, E 320) the bit-exact model passed 142 blocks of
  10^5 with a wrong payload (1.42e-3, about one failed job in seven), the
  floating-point model 151 (``make study``). With CRC11 at (A 1,013,
  E 1,728) it was 4 of 2 x 10^5 blocks. A host must allow for this at A 12
  to 19.
- A UCI decode job that waits for a result-store entry, or for decode-table
  entries for its blocks, holds every search job behind it in its queue.
- The result walk reads an entry's LLRs-missing flag when the walk of its
  result begins and relies on rate recovery having written it in the cycle
  after the hand-off, long before a core can finish. Only the inner checker
  of hps_srch asserts this, in simulation (``a_missing_flag_written``).

- False hits: every survivor satisfies the eight unmasked CRC bits, so only
  the sixteen masked bits reject a wrong path. ``make study`` counted 7 false
  hits in 285,000 noise-only decodes checked against the RNTI, about one in
  100 slots of 96 noise-only decodes.
- No code of the block's range has a single-bit node, so single bits, and
  the CRC rule at a single bit, are reached only by the core's unit test on
  random information sets. A Rate-1 or SPC node whose paths all break an
  unmasked CRC check ends the decode, although a fork that flips two
  positions could have passed the check.
- N = 32 is never decoded by a top-level test, because K >= 36 forces
  N >= 64.
- The number of reports flagged HITS_DROPPED in one window depends on the
  order in which shared decodes store their hits, which the interface leaves
  free, so the top-level test ``table_full`` compares that counter with the
  model's count of flagged headers rather than a fixed value.
- The free hit-record search works on indices two cycles old and skips the
  records written at the last two edges, so a record freed just before it is
  needed can cost a rare extra drop. The walk stores at most one hit in four
  cycles, so the search never meets writes in three cycles running, and the
  inner checker of hps_srch asserts it (``a_hit_spacing``) in every srch and
  top-level test. The formal model has two records, one
  group of the search, so the search over several groups is checked in
  simulation only.
- The decoder core's timing splits between its units count no wire between
  units and one clock latency for all of them. The core is not laid out
  whole, so neither assumption is checked.
- The bound checkers see the master side of APB and of the LLR stream two
  cycles late at a reset, because the top gates those inputs two cycles
  before the unit reset arrives, so the last two cycles before a reset are
  not checked on that side.
- The gate-level runs (``make gls``) keep only port-level assertions, those
  of the port checkers in ``dv/checkers``. Their RAM macro models are our
  own and hold read data as the RAM wrapper's flop array does. The kit's own
  model, which gives unknown data when idle, is not used, so a reliance on
  held read data is not checked at gate level. The top-level gate-level run
  (``make gls-hps_top``) puts the unit netlists under the RTL top, so the
  reset stage and the port gating run as RTL there.
- Verilator's incremental build does not relink a testbench when only a C
  model source changes, so a local rerun in an old build folder can use a
  stale model. CI builds from an empty folder.
