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
- Timing of the whole design by synthesis (``make synth``, which fails).
  On the final RTL the estimate's latest path misses by 21.1 ps
  (``u_srch.u_table.s1_equal`` into ``s2_entry``) and the tool's verdict,
  which times the whole netlist with the wires of the estimate in full,
  misses by 226 ps (``u_dci.pick_keep_q`` into ``u_dci.packed_bits_q``).
  Four changes to the RTL this round (Timing note, Results) shortened every
  path that a run named, in the decoder core, hps_cons and hps_chan, and
  each run then named a path in another unit. The best figures were an
  estimate of +0.6 ps (met) with a verdict of -117 ps, on the RTL before the
  multiplies of hps_chan were split, and a verdict of -65 ps with an
  estimate of -8.3 ps one change earlier. Every path named meets after its
  own unit's layout at both corners. Only a layout of the whole design
  would settle the timing of the whole, and none was made.

- UCI decode cycles at N = 1,024 (``make cycles``): the standard
  constructions take up to 2,080 cycles (K_r 823), above the plan's figure of
  about 2,000, and random information sets, which no UCI code produces, up
  to 5,290. The requirements set no figure for a UCI decode.

- PBCH accuracy of the bit-exact model (``make study``, PBCH part): 1.110e-2
  (1,110 of 10^5 jobs, interval 1.046e-2 to 1.177e-2) at -7.99 dB, where the
  floating-point model with the same full mask and decode rules gives
  0.994e-2, against the model target of 1.1e-2. The stop lost no job. The
  floating-point reference keeps the CRC rule of the cores, which makes it
  stronger than the PDCCH reference (decoder (b)), so the margin the PDCCH
  pairs had is not there. The RTL run of 2,000 PBCH jobs (``make fer``)
  met the accuracy target with 24 wrong jobs (1.20e-2), so the shortfall is
  one of the model's own target only.

Failing tests
-------------

These cases of the CI set fail in Verilator and are marked known in their
lines. The mark covers the Verilator run only, so the event simulator's run
of each line must pass:

- ``scl_pbch`` seed 3 (the core test's PBCH part): Verilator stops at the
  early-end assertion ``a_dead_complete`` during a PDCCH decode that the
  part mixes in (A 106, N 512, a random information set with random
  checkpoints, an early end by the model), before its result is compared.
  The assertion also stops ``+test=random +cases=1500`` at seed 4 of the
  same testbench built on the RTL before the PBCH mode, again on a random
  set with random checkpoints, so the PBCH change is not its cause. Every
  result compared before the stop matched the model, and the event
  simulator runs the line, and 1,500 such decodes of its own random draw,
  with no assertion failure. Whether the RTL completes such a decode late
  or the assertion is evaluated differently in Verilator has not been
  settled. Seed 1 of the line passes in both simulators.

No row of the mutant table (deliberate test bugs, ``make mutants``) is
waived. Every row that survives its test is proved equivalent by the tool
proof named in its row, and ``make mutants`` runs all of them (Mutant
testing, Proofs). Two of those proofs rest on an
argument outside the tool: the three tasks of m199 and m216 are chained by
hand (each task's result is an assumption of the next), and m20 assumes
that a beat without a symbol is the last of its job, which the rate-matching
checker asserts in simulation only. m235 is chained the same way: its table
task assumes, at 2 jobs and 4 decode entries, the form of the enumerator's
rule that the table can see, and the step from the rule that its enum task
proves to that form (a valid stage 1 holds the lookup of the cycle before)
is read from the RTL, not proved.

Features not fully built or checked
-----------------------------------

- The logic of ``hps_top`` itself, 13 reset flops and the port gates, lies
  in no unit layout. It is timed only in the whole-design synthesis and
  simulated as RTL in the gate-level top case.
- No full run of plain ``make pnr`` was made on the final RTL. Every unit
  was laid out once with ``make pnr PNR_TOP=UNIT``: the 18 units whose RTL
  did not change afterwards at three cores each, and hps_scl_path,
  hps_scl_pe, hps_cons and hps_chan on the final RTL at two cores each. The
  constraint reports of the first 18 were written afterwards by ``make
  pnr-corners`` with the final hook. ``make pnr-table`` over all 22 layouts
  and ``make gls-hps_top`` on the final RTL are given in the Timing note.
- ``make fer``, ``make et``, ``make pbch-noise`` and ``make
  reconfig-long`` were not run again after the row sums of hps_scl_pe, the
  parity minimum and the registered parity-add select of hps_scl_path and
  the pipeline of hps_chan changed. The new row sums matched the old ones on two million
  random rows and lane masks in a simulation of both forms side by side, and
  the parity minimum and the lightest row of hps_cons were proved equal to
  the old chains by a SAT check; neither check is in the repository.
  ``make cycles`` and the budget runs were repeated.
- ``make gls`` was not run again after hps_scl_path changed; its
  ``hps_scl_units`` case holds that unit's netlist.
- The mutant table has no row on the new ``tlast`` gates of ``hps_top``. A
  gate removed survives every CI test, because only a run from unknown
  values leaves a stale ``tlast`` high; a ``tlast`` held high is caught by
  the reset checker.

- The formal proof of the search controller (``make formal-hps_srch``)
  covers PBCH decode jobs at 2 jobs, with at most three hypotheses a job
  (tasks ``bch``, ``bch_reuse``, ``uci`` and ``uci_reuse``), but does not
  read the winner, the payload, PASSED or MISSING, which only the unit test
  checks. With metrics held at zero the winner rule is not exercised beyond
  its nu tie-break.
- A PBCH report's MISSING bit is the OR of the LLRs-missing flags of the
  hypotheses that were decoded. When a full decode table skips every
  hypothesis of a job, MISSING stays clear whatever the range holds.
- Coverage (``make coverage``) over the CI set of the final RTL gave 99.8
  percent of lines (4,609 of 4,617) and 99.6 percent of branches (1,878 of
  1,886), with 25 exclusions, each with its reason, and every cover point
  of the plan reached, the PBCH points included. The holes are one arm of
  the coded-bit interleaver walk in hps_rm (lines 410 to 416) and arms at
  hps_rm 403 and 551, hps_srch_enum 225, hps_srch_rpt 329 and 424, hps_dci
  591 and hps_scl_result 135 and 384. Verilator counts no arm whose body is
  a bare ``return``, so the nine such places in the exclusion list are
  unmeasured rather than shown reached.
- A full ``.ci/run`` on a clean clone with an empty HOME took 1,650 s
  (27.5 minutes) on the 8-core machine here, lint, tests, coverage and elab
  included, so the 40-minute aim is met. The mutant run took 1,630 s of it,
  beside the other lines, and took all 16 of its unchanged copies from the
  runs of the test list. Its rows took 3,340 s of simulator time, the kill
  of m506 by the report time-out of the search test alone 429 s.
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
- PBCH false passes: a PBCH hypothesis is rejected by the sixteen late CRC
  bits alone, so a noise-only job with the full mask of L_max 8 passed 23
  times in 10^5 jobs in the bit-exact model (2.3e-4), and at the accuracy
  point a wrong hypothesis passed beside the true one in 23 of 10^5 signal
  jobs, which the report shows as PASSED above 1 (``make study``, PBCH
  part). The metric stop cut none of them. The floating-point model, which
  has no stop, passed more (72 noise-only jobs, 103 signal jobs), so the
  model test checks the single passing hypothesis at high SNR in the
  bit-exact model only and bounds the float model's extra passes. The RTL
  passed 1 of 2,000 noise-only jobs (``make pbch-noise``).
- PBCH noise-only decode time: a hypothesis takes 92.8% of a full decode on
  average in the bit-exact model (``make study``, PBCH part) and 369.1 of
  398 cycles in the RTL (``make pbch-noise``), and a job with the full mask
  of L_max 8 runs eight of them. The requirements set no figure for it.
- py3gpp 0.6.0 checks the PBCH decode at L_max 8 only. Its ``nrBCHDecode``
  is given the descrambled LLRs of the true nu, and it returns no SSB index
  or k_SSB bits, so the nu search and the last three payload bits are
  checked against the job that the model's generate side coded.
- The interface gives MISSING clear for a PBCH decode job whose every
  hypothesis was skipped for a full decode table, but the top model accepts
  either value there, so no top-level test checks that rule. The search
  controller's unit test does.
- The top model cannot tell how many hypotheses a full decode table let
  run, so where the table may be full it accepts the result of any proper
  prefix of the mask with ``TABLE_FULL``. ``bdec_table`` requires only that
  one report is flagged.
- The search monitor checks each PBCH hypothesis command on its own: it
  must belong to a decode job of its window whose mask names its nu. That
  the hypotheses of a job run in nu order, each once, is seen only through
  the report and the prefix rule above.
- The rate-recovery monitor replays the channel writes of a PBCH
  hypothesis as plain writes, as for a PDCCH candidate, because the core
  decodes a PBCH command in PDCCH mode. A PBCH rate recovery that relied on
  the accumulate writes of UCI blocks would show as a monitor failure.
- The top model leaves the LLR words of an overrun loopback job undecided
  until the testbench sees the valid-bit clear of its range, and empty after
  it. It does not use the rule that the clear lands before the job's report
  header, so a search of that slot that read the words earlier would be
  checked against empty words.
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
- The commit bypass of the decode table is never taken inside hps_srch,
  because the enumerator never issues a PDCCH lookup with the key of the
  lookup in the cycle before (m235, Mutant testing). It guards the table
  alone, and no test of the CI set can reach it.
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
- The line ``scl_unknown``, which starts the whole decoder core from
  unknown values in the event simulator, runs PDCCH decodes only. The UCI
  decodes, whose fill begins with a clear, were run that way once by hand
  and passed, but no CI line repeats it.
- The gate-level runs (``make gls``) keep only port-level assertions, those
  of the port checkers in ``dv/checkers``. Their RAM macro models are our
  own and hold read data as the RAM wrapper's flop array does. The kit's own
  model, which gives unknown data when idle, is not used, so a reliance on
  held read data is not checked at gate level. The top-level gate-level run
  (``make gls-hps_top``) puts the unit netlists under the RTL top, so the
  reset stage and the port gating run as RTL there.
- ``GAIN`` is taken by a generate job when its first beat enters the
  channel unit, while the top model takes it at dispatch. The interface
  lets a write made between those points reach the job or not, and no test
  writes ``GAIN`` while a generate job is in flight.
- The invariant checker of the testbench keeps the slot epochs it saw
  before a reset. After a reset and a new ``SLOT_LOAD`` it accepts for a
  job either its push epoch or the epoch that its slot had before the
  reset. No directed test pushes a search job tagged the slot before the
  first loaded slot, so the rule that such a job keeps epoch 0 is checked
  only where random traffic reaches it.
- Verilator's incremental build does not relink a testbench when only a C
  model source changes, so a local rerun in an old build folder can use a
  stale model. CI builds from an empty folder.
