# Haapsalu-SCL

A 5G NR PDCCH polar subsystem for a network-test instrument, in hand-written
SystemVerilog. It generates reference PDCCH (DCI CRC with interleaving, polar
encoding, rate matching, scrambling, QPSK and calibrated AWGN) and blindly
decodes received candidates on two CRC-aided SC list decoder cores (L = 8,
N up to 512 for PDCCH). One clock (600 MHz target in ASAP7), one synchronous
reset, APB4 control and AXI4-Stream data.

Release 1.0 is the PDCCH block. Since then the block has gained uplink
control information (UCI) polar coding per TS 38.212 (6.3.1) in both
directions, with N up to 1,024, segmentation and the coded-bit interleaver:
UCI generate jobs turn a payload into symbols and loopback LLRs, and UCI
decode jobs turn LLRs of the receive buffer into a payload on the same two
cores. It has also gained the broadcast channel (PBCH) mode of TS 38.212
(7.1) and TS 38.211 (7.3.3.1) in both directions: PBCH generate jobs turn a
MIB and its timing bits into the 432 symbols of an SS/PBCH block, and PBCH
decode jobs try the SSB index hypotheses of a mask on the cores and report
the MIB, the timing bits and the hypothesis found. Targets that are missed
are marked below and listed with their best figures in
`doc/known_issues.rst`.

```
             APB4                      slot_strobe
               |                            |
          +----v----+   UE records     +----v----+
          | hps_regs|----------------->| hps_slot|--> m_axis_rpt
          +---------+  pushes, abort,  +--+---+--+
               staged UCI payloads        |   |                   |
                                 gen jobs |   | search jobs       ^ reports
      +-----------------------------------+   +-----------+       |
      v                                                   v       |
 +---------+  +----------+  +---------+  +--------+  +----------+ |
 | hps_dci |->| hps_enc  |->| hps_rm  |->|hps_chan|  | hps_srch |-+
 +----+----+  +----------+  +---------+  +-+----+-+  +-+------^-+
      |  +----------+                      |    |      |      |  UCI result
      +->| hps_cons |<---------------------)----)------+      |  store in
         +----------+          m_axis_sym <+    | loopback    |  hps_srch
 s_axis_llr ---------------------------->+------v-----+  +----+-----+
                                          | hps_llrbuf |->| hps_rr   |
                                          +------------+  +--+----+--+
                                                             v    v
                                                    +---------+ +---------+
                                                    | hps_scl | | hps_scl |
                                                    | +sort   | | +sort   |
                                                    +---------+ +---------+
```

hps_bch, the PBCH payload scrambling unit, has one instance inside hps_dci
and one inside hps_srch.

## Features

- DCI CRC24C with RNTI mask and CRC interleaving, polar code construction
  (repetition, puncturing, shortening), encoding, rate matching, Gold
  scrambling and QPSK mapping per TS 38.212 and TS 38.211
- AWGN source with the SNR set per job in 0.01 dB steps, 6-bit LLR quantizer
  and loopback into the receive buffer
- Receive LLR buffer of two ping-pong banks of 8,192 LLRs with per-word valid
  bits and slot-tagged stream framing
- Blind search with candidate deduplication, two fast simplified SC list
  decoder cores (L = 8; Rate-0, Rate-1, repetition and SPC nodes; partial CRC
  checks and a metric stop), RNTI check and reports in job order
- Path metrics normalised after every metric update, so that only a path
  more than 1,023 behind the best live one saturates
- Slot-timed job queues with epochs, so that configuration commits never mix
  two epochs in one job; abort, overrun and late-job handling with exactly one
  report per job
- UCI generate jobs: payloads of 12 to 1,706 bits staged over APB into a
  payload memory of 8 entries, CRC6 or CRC11, parity-check bits (with the
  minimum row-weight bit), segmentation into two code blocks with the filler
  bit, N up to 1,024 with repetition, puncturing or shortening, the
  triangular coded-bit interleaver, PUCCH scrambling from the UE record's
  own UCI word, QPSK symbols and loopback LLRs from any word of the bank
- UCI decode jobs: LLRs read from any word of the bank, descrambled,
  deinterleaved and accumulated with saturation into the channel memory
  (four writes that add a cycle), both cores at N up to 1,024 with
  parity-check leaves, per-path parity and CRC registers and the winner's
  payload recovered by the polar transform, the two blocks of a segmented
  job on both cores at once, and a result store of four jobs that keeps
  reports in job order; a block that reads an LLR word not valid (cleared
  by an aborted loopback job, never written or read after a reset) never
  passes and is flagged LLRs missing in its report
- PBCH generate jobs: a descriptor with the MIB, the SFN's four LSBs, the
  half-frame bit, the SSB index, k_SSB, L_max and the cell, checked at
  dispatch without a UE record, payload interleaving and scrambling by a
  unit of its own (hps_bch), CRC24C without leading ones, the PDCCH code of
  A 32 at AL 8, the channel Gold sequence started at 1,600 + 864 nu, and
  loopback LLRs from any word of the bank
- PBCH decode jobs: one decode per hypothesis of the mask, never shared,
  read with the AL 8 repetition geometry from any word of the bank and
  descrambled from 1,600 + 864 nu, the cores' CRC checks without the leading
  ones, the passing hypothesis of least metric as winner, its payload
  descrambled and de-interleaved, and the LLRs-missing rule of UCI blocks

The ports, registers and packet formats, the UCI and PBCH modes included, are in `doc/interface.rst`, the
design in `doc/design.rst` and `doc/design/`, and the verification note in
`doc/verification.rst`. Known issues and missed targets are listed in
`doc/known_issues.rst`. The register header for host software is
`sw/hps_regs.h`.

## Use

```
make lint                       # Verilator -Wall and slang on rtl/hps.f
make test                       # the CI set
make coverage                   # line, branch and cover point figures of the last make test
make test TEST=loopback SEED=7  # one top-level test
make test TEST=ugen SEED=1      # random UCI generate jobs among PDCCH traffic
make test UNIT=uci_spec         # UCI coding of the model against TS 38.212 and py3gpp
make elab                       # structural lint by the synthesis tool
make study                      # decoder study (long)
make cycles                     # decode cycles of every A at N = 512, UCI at N = 1,024, PBCH
make test TEST=uloop SEED=1     # UCI generate then decode in loopback
make test TEST=bdec SEED=1      # PBCH generate then decode in loopback
make test UNIT=bch_spec         # PBCH coding of the model against TS 38.212 and py3gpp
make et                         # noise-only decode time in the RTL (long)
make fer                        # RTL FER, 2,000 frames per pair (long)
make pbch-noise                 # false passes of 2,000 noise-only PBCH jobs (long)
make formal                     # formal proofs of hps_slot and hps_srch
make mutants                    # the mutant table of deliberate test bugs
make mutant-proofs              # equivalence proofs of the mutant table
make reconfig-long              # 200 slots at full load (long)
make gls                        # unit tests on synthesized netlists
make gls-hps_top                # top-level loopback on the unit netlists
make synth                      # whole-design synthesis estimate
make pnr PNR_TOP=UNIT           # layout of one unit, then equivalence
make pnr-table                  # one table of every unit's layout
```

The tool flow (simulator, synthesis, place and route, equivalence) and the
versions it was run with are described in `tools/README.rst`.

## Measured results

Only figures that were measured are listed, each with the make target that
produced it. Missed targets are marked.

| item | target | measured | make target |
|---|---|---|---|
| decode cycles, N = 512, every A from 12 to 140 at AL 4 / 8 / 16 (worst) | 1,000 | 798 / 813 / 813 | `make cycles` |
| PBCH decode cycles of one hypothesis (A 32 at AL 8, N = 512), worst of 60 clean, noisy and wrong-nu hypotheses | 1,000 | 398, the count of a decode that runs to the end | `make cycles` |
| 96 decodes (48 candidates, two sizes), last report after the strobe | 60,000 | 14,058; 13,037 with report backpressure | `make test TEST=budget SEED=1` (and `SEED=2`) |
| bit-exact model FER at the float FER 1e-2 point, (A 57, AL 4) / (A 39, AL 16), 10^5 frames | 1.1e-2 | 0.921e-2 / 0.900e-2 on the present models, whose PDCCH study output is the release models' line for line | `make study` |
| RTL FER at the same points, loopback through the channel unit | 1.5e-2 over 2,000 frames | 0.94e-2 (19 of 2,016) / 1.00e-2 (20 of 2,000), every report and hit checked against the model | `make fer` |
| noise-only mean decode time, RTL, reset table, at the accuracy point | 45% | 93.6% / 92.0% (missed) | `make et` |
| noise-only mean decode time, RTL, table set 3 dB above the accuracy point, measured at that point | 45% | 34.3% / 38.5% | `make et` |
| noise variance of the RTL source, 8 / 12 / 20 / 30 dB | within 2% | 0.994 / 1.004 / 0.998 / 1.003 | `make test` (noise check) |
| 200 slots at full load with a commit every slot and UCI jobs beside the load, event simulator | no job lost, duplicated or mixed-epoch, no overrun | passes: 15,221,930 cycles, 1,000 generate (200 of them UCI), 1,600 search and 400 UCI decode reports, all OK, no overrun, 81.3 million checks | `make reconfig-long SIMS=event` |
| layout of every unit at 600 MHz, WC and BC corners (22 units, the decoder core by its own units) | no negative slack, no router violation, routed netlist equal to RTL | met for every unit, each on its final RTL; least setup slack hps_scl_path 12.7 ps (WC), least hold slack hps_scl_llr 4.2 ps (BC) | `make pnr PNR_TOP=UNIT`, `make pnr-table` |
| whole design, synthesis estimate at 600 MHz | no negative slack | -7.7 ps (1,427,758 cells) on `u_scl1.u_path.fork_spc` into `u_scl1.u_path.norm_before` of the decoder core (missed); the tool's second timing of the whole netlist misses by 116 ps on the 17 x 16 slope multiply of the noise source of hps_chan (missed); best of two attempts, see known issues | `make synth` |
| line / branch coverage of the RTL over the CI set | 90% / 90% | 99.5% / 99.4% (4,269 of 4,289 lines and 1,764 of 1,774 branches, 15 exclusions with reasons; holes listed in the known issues), every cover point of the plan reached, the UCI decode points included; measured before five further exclusions and the line `scl_unknown`, not rerun since | `make coverage` |
| formal proofs of hps_slot and hps_srch | complete proofs | every task proved, the UCI jobs and the result store of hps_srch by induction at 2 jobs and 4 decode entries, its PBCH decode jobs at 2 jobs and 2 or 4 entries with up to three hypotheses | `make formal` |
| mutants (deliberate test bugs), 231 rows, every RTL file with logic at least two and every file that the UCI mode, the plain write of the channel memory and the PBCH mode changed with rows on its changed lines | every row killed or proved equivalent, at most two waived with reasons | 217 killed, 14 proved equivalent by tool proofs that the mutant run runs, none waived; the rows drawn for the PBCH mode, the LLRs-missing flag and the channel memory were run one at a time or in small tables on their final RTL, and every row in the CI run (see below) | `make mutants` (proofs: `make mutant-proofs`; one row: `make mutants ID=ROW`) |
| unit tests on synthesized netlists from unknown register values (hps_regs, hps_slot, hps_srch, hps_llrbuf, hps_sort, and hps_scl_ctrl with hps_scl_path in the core test) | pass | every case passes, the channel memory of the core case unknown at the start like every other register | `make gls` |
| top-level loopback on the netlists of every unit, under the RTL top (the flat netlist of the whole design has no unit boundaries, where the testbench's monitors feed the model) | pass | passes: loopback seed 1, 30,995 cycles, 192,285 checks; 1,425,563 cells with both cores, synthesis 9 minutes, simulation 2 minutes | `make gls-hps_top` |
| simulation speed of the whole block | | about 5,000 cycles/s (Verilator), 8,800 cycles/s (event simulator) | `make test TEST=reconfig` |
| UCI coding of the C model against py3gpp (CRC6, CRC11, encoding at N = 1,024, repetition rate matching) and against a second implementation written from TS 38.212 alone (segmentation, parity-check bits, N selection, puncturing and shortening at N = 1,024, coded-bit interleaver, concatenation, scrambling seed) | no disagreement | 20,512 checks passed, none failed | `make test UNIT=uci_spec` |
| UCI generate jobs at the top level, every symbol, loopback LLR and report against the model (random jobs, coding and segmentation corners, INVALID rules, full payload memory, abort, overrun, reset) | pass | pass (9 top-level lines, both simulators) | `make test` |
| UCI decode jobs at the top level, every report against the model (loopback of random (A, E) over the whole range, every coding corner decoded, UCI and PDCCH jobs in one window with the 96-decode load, a full result store, abort with both blocks on both cores, overrun, reset in mid-decode) | pass | passed (7 top-level lines, both simulators) before the LLRs-missing flag; `uloop` (both seeds), `udec_store` and `uci_invalid` now fail (known) until the top-level model predicts the flag, the others pass in Verilator | `make test` |
| UCI decode cycles at N = 1,024, worst of the standard constructions, K_r 512 to 1,023 | near 2,000 (plan; no figure in the requirements) | 2,080 (K_r 823), above the plan; random information sets take up to 5,290 | `make cycles` |
| UCI rate recovery of one block | about E_r/4 + N/4 cycles (plan) | ceil(E_r/4) + 26 cycles, plus ceil((N - E_r)/4) when shortened; 2,074 cycles for E_r 8,192 | `make test UNIT=rr` |
| bit-exact model FER at the float FER 1e-2 point, UCI (A 19, E 320) / (A 1,013, E 1,728), 10^5 jobs | 1.1e-2 | 0.945e-2 / 1.030e-2, LLRs quantized at 10 steps of noise rms (see known issues) | `make study` |
| RTL FER of the UCI pairs, loopback through the channel unit | 1.5e-2 over 2,000 jobs | 1.10e-2 (22 of 2,000) with LLRs at 10 steps of noise rms / 1.20e-2 (24 of 2,000) at 4 steps, the step used before, not yet rerun at 10; every decode report checked against the model | `make fer` |

The FER, decode-time, 200-slot and gate-level figures were measured on the
RTL with the UCI decode direction, and the whole-design synthesis on the RTL
with the PBCH loopback of hps_chan. The PDCCH
FER and decode-time figures came out as on the release RTL, with the same
error counts and ratios.

The whole design is far over 40,000 cells, so it is laid out unit by unit
from one config and constraint file (`make pnr-units`), and hps_scl, about
533,000 cells, by its own units (hps_sort, hps_scl_path, hps_scl_llr,
hps_scl_pe, hps_scl_chmem, hps_scl_nodes, hps_scl_seq, hps_scl_crc,
hps_scl_ctrl, hps_scl_ps, hps_scl_result). Signals between the core's units
leave a register or have one split of the period in the constraints, listed
in the Timing note. `make reconfig-long` is measured in the event simulator;
it is not run in Verilator.

CI runs lint, the test set (every unit and top-level test in Verilator and
again in the event simulator from a random start state, the gate-level run
of hps_sort, the quick decoder study, formal and the mutant run with its proofs), coverage
and elab. The long runs (`make study`, `make fer`, `make et`,
`make reconfig-long`), the other gate-level runs (`make gls`,
`make gls-hps_top`), synthesis and layout run by hand. The mutant results
are in `doc/mutants.rst`, the formal results in `doc/formal.rst` and the
timing results in `doc/timing.rst`. `doc/known_issues.rst` lists every open
item.
