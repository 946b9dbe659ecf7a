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

- Bit-exact model FER of the segmented UCI pair (A 1,013, E 1,728, two
  blocks of N 1,024, ``make study``): 1.212e-2 (1,212 of 10^5 jobs, 95 percent
  interval 1.145e-2 to 1.282e-2) at 3.02 dB, where the floating-point model
  gives 1.007e-2, against 1.1e-2. On the same draws the bit-exact model has
  about 20 percent more errors than the floating-point one, which is worth
  about 0.025 dB. No block clipped a metric difference, decoding with single
  bits and Rate-0 nodes instead of the fast nodes gave the same error count,
  and a sweep of the LLR scale between 4 and 8 steps per unit showed no
  trend, so the cause is not found. The parity-check pair (A 19, E 320) meets
  with 0.979e-2.
- UCI decode cycles at N = 1,024 (``make cycles``): the standard
  constructions take up to 2,080 cycles (K_r 823), above the plan's figure of
  about 2,000, and random information sets, which no UCI code produces, up
  to 5,290. The requirements set no figure for a UCI decode.

Failing tests
-------------

No test of the CI set fails. Two rows of the mutant table (deliberate test
bugs, ``make mutants``) are waived, the most the mutant rule allows. Each
survives with no test that kills it and no proof, and is equivalent by the
argument its row gives (Mutant testing, Results).

- m20 (hps_chan) captures the loopback LLR pair on every retire. The pair is
  read only by the write of the odd symbol that follows, and no other beat
  retires in between. A proof would need a miter of the whole channel unit.
- m199 (hps_scl_llr) loads the operand registers of the LLR unit also in
  cycles without a valid step. The processing elements read them only in a
  valid step that is not a bypass, and every such step follows a load of
  both copies from the same inputs. A proof needs a miter of the LLR unit
  with one RAM stand-in shared by the LLR macros of both copies.

Three proofs of the mutant table are too long for the CI run and run alone.
The proof of m142 (hps_cons) passed in 1,297 s on one core on the RTL before
the search port of hps_cons took UCI requests and was not rerun
(``make mutant-proofs ID=m142``). The eqy proof of m24 (hps_enc) passed on
the release encoder, but the UCI encoder gives it 35,552 partitions and it
had not ended after 40 minutes (``make mutant-proofs ID=m24``), so m24 is
proven on the release RTL only. The proof of m72 (hps_scl_crc) was restated
for the UCI mode of the CRC unit: its walk and seq tasks pass, and the
induction of its crc task had not ended after 19 minutes on a loaded
machine (``make mutant-proofs ID=m72``). The proofs of m24, m72 and m142 are
therefore not settled on the current RTL.

Features not fully built or checked
-----------------------------------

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
- The CI run (``.ci/run``) took 50 minutes 45 seconds on the 8-core machine
  here, with a little other load, against the 40 minutes the team aims at.
  The new UCI lines of the decoder core and the top level, the UCI task of
  the formal proof of hps_srch and the 41 new mutant rows added about 20
  minutes.
  Verilator counts no arm whose body is a bare ``return``, so the seven such
  places in the exclusion list are unmeasured rather than shown reached.
- Not rerun on the RTL with the UCI decode direction: ``make fer`` (the PDCCH
  pairs and the two new UCI pairs), ``make et``, ``make reconfig-long`` (whose
  load now carries UCI jobs), ``make gls``, ``make gls-hps_top`` and
  ``make synth`` of the whole design. The decoder core changed, so the FER
  and decode-time figures of the README predate it. The core test is
  bit-exact to the model for both kinds and ``make cycles`` gives
  798 / 813 / 813.
- Layout at both corners with the equivalence check was redone for hps_rr,
  hps_regs, hps_cons and hps_srch on their final RTL, and for
  hps_scl_chmem on its RTL before the last change of its read enable (the
  pass-through step of a whole-tree node). The other units of the decoder
  core that changed (hps_scl_llr, hps_scl_ps, hps_scl_pe, hps_scl_seq,
  hps_scl_nodes, hps_scl_crc, hps_scl_path, hps_scl_result and
  hps_scl_ctrl) have synthesis estimates that meet on their final RTL
  (Timing note) but were not laid out again.
- The UCI task of the formal proof of hps_srch is bounded at 18 cycles from
  reset (``make formal``). It reaches the report of an INVALID job, the
  release of a killed job's store entry and the end of a one-block walk, but
  not an OK report or a two-block job, which only the simulations check. The
  induction lemmas cover PDCCH jobs only.

- The hps_scl unit test checks the 1,000-cycle bound on codes of the block's
  range only. Random information sets at N = 512, which no PDCCH code
  produces, take up to about 1,600 cycles by the decode schedule.

Weaknesses
----------

- CRC6 with a list of 8 lets wrong payloads through at A 12 to 19: at the
  accuracy point of (A 19, E 320) the bit-exact model passed 142 blocks of
  10^5 with a wrong payload (1.42e-3, about one failed job in seven), the
  floating-point model 151 (``make study``). With CRC11 at (A 1,013,
  E 1,728) it was 4 of 2 x 10^5 blocks. A host must allow for this at A 12
  to 19.
- A UCI decode job that waits for a result-store entry, or for decode-table
  entries for its blocks, holds every search job behind it in its queue.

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
