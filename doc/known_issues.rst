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
- Timing of the whole design by the synthesis tool's second timing of the
  whole netlist (estimated wires, ideal clocks): the clock is missed by
  44 ps on the amplitude multiply of hps_chan (``u_chan.u_amp.fine_factor_s5``
  into ``u_chan.u_amp.product_s6``), with 1,299,413 cells (``make synth``).
  Two attempts were made: the dispatch path of hps_srch that missed by 97 ps
  was registered, after which the noise multiply of hps_chan led with
  -118 ps and then the amplitude multiply with -44 ps. The estimate of the
  same run meets with 0.7 ps, and every unit meets after layout at both
  corners with no router violation and a routed netlist equal to its RTL,
  hps_chan with 97.0 ps on that path (``make pnr-table``, Timing note). Only
  a layout of the whole design would settle it.

Failing tests
-------------

No test of the CI set fails. Two rows of the mutant table (deliberate test
bugs, ``make mutants``) are waived, the most the mutant rule allows. Each
survives with no test that kills it and no proof, and is equivalent by the
argument its row gives (Mutant testing, Results).

- m20 (hps_chan) captures the loopback LLR pair on every retire. The pair is
  read only by the write of the odd symbol that follows, and no other beat
  retires in between. A proof would need a miter of the whole channel unit.
- m73 (hps_scl_crc) reloads the CRC window in every cycle without a load and
  holds it in a load cycle. Its window differs only in the cycle after a
  node's final step is read, and no unit reads the window before the step's
  output stage, two cycles later. The decoder core test checks that timing
  in every cycle (over 10,000 window reads a run), but the argument spans
  the decoder core, which no proof of ours reaches.

Two proofs of the mutant table are too long for the CI run and run alone.
The proof of m142 (hps_cons) passed in 1,297 s on one core
(``make mutant-proofs ID=m142``). The eqy proof of m24 (hps_enc) passed on
the release encoder, but the UCI encoder gives it 35,552 partitions and it
had not ended after 40 minutes (``make mutant-proofs ID=m24``), so m24 is
proven on the release RTL only and its proof on the current RTL is not
settled.

Features not fully built or checked
-----------------------------------

- Coverage (``make coverage``) gave 99.8 percent of lines (3,532 of 3,539)
  and 99.9 percent of branches (1,452 of 1,453) over the CI set, with 17
  exclusions and every cover point reached, the UCI points included. The
  holes are one arm of the coded-bit interleaver walk in hps_rm (lines 350
  to 356, the step that skips two columns at once), which no UCI job of the
  CI set reaches.
  Verilator counts no arm whose body is a bare ``return``, so the seven such
  places in the exclusion list are unmeasured rather than shown reached.
- ``make fer``, ``make et``, ``make reconfig-long``, ``make gls`` and
  ``make gls-hps_top`` were not rerun after the operand of hps_scl_llr that
  no processing element read was removed and the UCI generate chain was
  added. The decoder core test stays bit-exact to the model and
  ``make cycles`` gives 798 / 813 / 813 as before.
- The hps_scl unit test checks the 1,000-cycle bound on codes of the block's
  range only. Random information sets at N = 512, which no PDCCH code
  produces, take up to about 1,600 cycles by the decode schedule.

Weaknesses
----------

- CRC6 with a list of 8 lets wrong payloads through at A 12 to 19: the list
  decoder models passed 3 wrong payloads among about 14 passes at A 19,
  E 64 and a noise sigma of 1.5 (``make test UNIT=model_scl_uci``, noisy
  case). The UCI decode reports will need a false-pass figure at those
  sizes.
- Repeated UCI LLRs are summed in bank order with saturation after every
  addition (Coding conventions, Rate recovery of a UCI block). Rate recovery
  in the RTL must add same-cycle copies in the same order, not summed first
  and saturated once, or a sum that saturates can differ from the model's.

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
