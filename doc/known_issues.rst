Known issues
============

Every missed target, failing test, weakness and feature not yet built is
listed here, one line and a reason each. Figures name the make target that
measured them.

Features not yet built
----------------------

- Rate-1, REP and SPC nodes in the decoder core. The core decodes with Rate-0
  nodes and single bits. Its node sequencer takes new node kinds as new
  classifier trees.
- The metric stop at checkpoints and its host-writable threshold table. The
  reset values are derived (Decoder study, ``make study``) and held in the
  model, but the register range 0x800 to 0xBFF is reserved and answers with
  ``pslverr``. Without the stop, early termination cannot occur in the RTL,
  because the CRC rule never empties the list.
- Partial CRC checks beyond the eight unmasked CRC bits.
- Coverage collection (line and branch coverage in Verilator) is not set up.
  The testbench prints its cover counts but no coverage report is made.
- The FER run of the RTL (2,000 frames per pair) and the 96-decode slot
  budget run have not been written. The 200-slot reconfiguration run
  (``make reconfig-long``) has passed in the event simulator only; it has not
  been run in Verilator.
- hps_srch is checked by formal only to a bound of 20 cycles at two jobs
  and two entries; a full proof is not done. ``make formal`` is not yet in
  the CI set, and the formal checkers are not yet bound in the unit
  testbenches.

Missed targets
--------------

- Decode latency at N = 512 (``make cycles``): 410, 796 and 1,373 cycles for
  K = 36, 81 and 164 (1,400 at AL 8 and 16), against 1,000. Rate-1 and SPC
  nodes are needed for large K. The study's cost model puts K = 164 at 551
  cycles with them.
- Noise-only mean decode time (``make study``): 0.961 of a full decode in the
  bit-exact model with the metric stop, against 0.45. At the accuracy SNR the
  best metric on noise cannot be told from the correct path's metric before
  the first unmasked CRC bit, which comes at 26% to 57% of a decode, and the
  CRC rule never fails a path. With the table set 3 dB above the accuracy
  point the time falls to 0.35 and 0.37.
- Timing of the whole design (``make synth``): 925,379 cells, -577 ps by the
  synthesis estimate, on the Rate-0 penalty sum of ``hps_scl_pe`` (32 LLRs
  added in one cycle), which needs a pipeline stage; the next paths, in
  hps_regs, are to be judged again after that fix. Every unit, hps_scl
  included (+77 ps setup), was laid out at 600 MHz with positive setup and
  hold slack and proved equal to its RTL (``make pnr PNR_TOP=unit``, Timing
  note). The whole design has not been laid
  out.

Failing tests
-------------

- ``abort`` (seed 13) fails in the event simulator: the bound hps_sort
  latency assertion fires at an abort flush in cycle 23,913. The same run
  passes in Verilator, and the scoreboard sees no wrong report. Whether the
  design or the assertion's reset and flush handling is at fault has not been
  analysed.

- ``make formal``: the hps_srch property ``p_reuse_entry`` fails at cycle 19.
  A job index is reused once all its consumer records are walked, while the
  decode entry that held its last record is still walking a later job's
  record and its list head still names the old index. The specification says
  the index is reused only after the last entry that names it is freed.
  Whether the rule or the RTL changes has not been decided. The same
  property fails in the hps_srch unit test on seeds 3, 4 and 8 when its
  checker is bound, so that checker is not yet bound.

Weaknesses
----------

- False hits: because every survivor satisfies the eight unmasked CRC bits,
  only the sixteen masked bits reject a wrong path. The study measured
  0.86e-4 false hits per noise-only candidate and RNTI (``make study``),
  about one false hit in 30 slots of 96 noise-only decodes checked against
  four RNTIs.
- N = 32 is never decoded by any test, because K >= 36 forces N >= 64. A
  mutant on the N = 32 read row of the core survives for that reason.
- The decode table and the hit memory are never filled at the top level, so
  ``TABLE_FULL`` and ``HITS_DROPPED`` are checked only in the hps_srch unit
  test.
- Both cores finishing in the same cycle, and an abort during a stalled
  search report, are reached at the top level only by chance.
- ``irq`` is not checked against ``IRQ_STATUS`` and ``IRQ_ENABLE`` at the top
  level.
- ``pready`` depends combinationally on ``slot_strobe``, so that no access
  completes in the strobe cycle. The port constraints must allow for this
  path.
- ``s_axis_llr_tready`` depends combinationally on ``s_axis_llr_tuser``,
  because a beat of a later slot is held at the port.
