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
  97 ps on the hit table of hps_srch (``u_srch.u_table.order_read[4]`` into
  ``u_srch.u_table.changed[32]``), with 1,296,384 cells (``make synth``).
  The estimate of the same run meets with 0.008 ps, on the noise multiply
  of hps_chan, and every unit meets after layout at both corners with no
  router violation and a routed netlist equal to its RTL, hps_srch with
  190.1 ps (``make pnr-table``, Timing note). Only a layout of the whole
  design would settle it.

Failing tests
-------------

On the first integration of the UCI generate chain three top-level tests
fail in both simulators (Verification, Results):

- uci_segment (seed 2): the UCI job of A 1,012 at E 1,086 never sends a
  symbol and ends OVERRUN, because hps_dci counts the payload windows of a
  1,012-bit block one bit too narrow. The later hps_dci that widens the
  count passes the test.
- regs (seed 11) and strobe_apb (seed 1): the hps_enc checker's assertion
  a_pdcch_one_block fails early in the run. Both pass with the later hps_dci
  and hps_enc.

No other test of the CI set fails. Five rows of the mutant table (deliberate test
bugs, ``make mutants``) survive with no test that kills them and no proof,
and are listed in the table as known gaps. Each looks equivalent for the
reason its row gives, and none is waived.

- m20 (hps_chan) rests on an equivalence argument, not a proof.
- m58 (hps_chan_amp) and m72 (hps_scl_crc) change a reset value that no
  later cycle reads before it is written. Their proofs from reset would need
  the channel unit and the decoder core around them. The rows m48 and m80
  of the job queue, m40 of the register banks and m27 of the register file
  are proven (Mutant testing, Results).
- m73 (hps_scl_crc) reloads the CRC window in every cycle without a load and
  holds it in a load cycle. Its window differs only in the cycle after a
  node's final step is read, and no unit reads the window before the step's
  output stage, two cycles later. The decoder core test checks that timing
  in every cycle (over 10,000 window reads a run), but the argument spans
  the decoder core, which no proof of ours reaches.
- m74 (hps_scl_llr) zeroes operand b of a single-row source stage, which the
  processing elements of stages below 5 never read.

Features not fully built or checked
-----------------------------------

- Coverage (``make coverage``) gave 100.0 percent of lines and of branches
  over the CI set, with 17 exclusions and every cover point reached.
  Verilator counts no arm whose body is a bare ``return``, so the seven such
  places in the exclusion list are unmeasured rather than shown reached.
- The hps_scl unit test checks the 1,000-cycle bound on codes of the block's
  range only. Random information sets at N = 512, which no PDCCH code
  produces, take up to about 1,600 cycles by the decode schedule.

Weaknesses
----------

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
  needed can cost a rare extra drop. The formal model has two records, one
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
