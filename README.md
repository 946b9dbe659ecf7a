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
make synth                      # whole-design synthesis and its timing
make pnr                        # layout of every unit, table, gate-level top case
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
| 96 decodes (48 candidates, two sizes), last report after the strobe | 60,000 | 14,058; 13,031 with report backpressure in Verilator and 13,027 in the event simulator (13,020 in Verilator before the timing changes of the decoder core and the channel unit; the report stall pattern is drawn by the testbench, and the event simulator's figure did not move) | `make test TEST=budget SEED=1` (and `SEED=2`) |
| bit-exact model FER at the float FER 1e-2 point, (A 57, AL 4) / (A 39, AL 16), 10^5 frames | 1.1e-2 | 0.921e-2 / 0.900e-2 on the present models, whose PDCCH study output is the release models' line for line | `make study` |
| RTL FER at the same points, loopback through the channel unit | 1.5e-2 over 2,000 frames | 0.94e-2 (19 of 2,016) / 1.00e-2 (20 of 2,000), every report and hit checked against the model | `make fer` |
| noise-only mean decode time, RTL, reset table, at the accuracy point | 45% | 93.6% / 92.0% (missed) | `make et` |
| noise-only mean decode time, RTL, table set 3 dB above the accuracy point, measured at that point | 45% | 34.3% / 38.5% | `make et` |
| noise variance of the RTL source, 8 / 12 / 20 / 30 dB | within 2% | 0.994 / 1.004 / 0.998 / 1.003 | `make test` (noise check) |
| 200 slots at full load with a commit every slot and UCI and PBCH jobs beside the load, event simulator | no job lost, duplicated or mixed-epoch, no overrun | passes on the final RTL: 15,225,238 cycles, 1,200 generate (200 of them UCI and 200 PBCH), 1,600 search, 400 UCI decode and 200 PBCH decode reports, all OK, no overrun, 82.2 million checks | `make reconfig-long SIMS=event` |
| layout of every unit at 600 MHz, WC and BC corners (22 units, the decoder core by its own units) | no negative slack, no router violation, routed netlist equal to RTL | met for every unit, each on its final RTL: no router or antenna fault, no slew, load or fan-out violation, both delays on every port, every endpoint timed; least setup slack hps_scl_path 15.2 ps (WC), least hold slack hps_scl_llr 4.2 ps (BC); one unit at a time, not one run of plain `make pnr` (known issues) | `make pnr`, `make pnr PNR_TOP=UNIT`, `make pnr-table` |
| whole design, synthesis at 600 MHz, final RTL | no negative slack | missed: estimate -21.1 ps and the tool's verdict, which times the whole netlist, -226 ps (1,433,725 cells); the best run, on the RTL before the multiplies of hps_chan were split, gave +0.6 ps and -117 ps (known issues) | `make synth` |
| line / branch coverage of the RTL over the CI set | 90% / 90% | 99.8% / 99.6% (4,609 of 4,617 lines and 1,878 of 1,886 branches, 25 exclusions with reasons; holes listed in the known issues), every cover point of the plan reached, the PBCH points included | `make coverage` |
| formal proofs of hps_slot and hps_srch | complete proofs | every task proved, the UCI jobs and the result store of hps_srch by induction at 2 jobs and 4 decode entries, its PBCH decode jobs at 2 jobs and 2 or 4 entries with up to three hypotheses | `make formal` |
| mutants (deliberate test bugs), 232 rows, every RTL file with logic at least two and every file that the UCI mode, the plain write of the channel memory, the PBCH mode and the restamp rule of the job queue changed with rows on its changed lines | every row killed or proved equivalent, at most two waived with reasons | 218 killed, 14 proved equivalent by tool proofs that the mutant run runs, none waived | `make mutants` (proofs: `make mutant-proofs`; one row: `make mutants ID=ROW`) |
| unit tests on synthesized netlists from unknown register values (hps_regs, hps_slot, hps_srch, hps_llrbuf, hps_sort, and hps_scl_ctrl with hps_scl_path in the core test) | pass | 6 passed, 0 failed, on the final RTL, the channel memory of the core case unknown at the start like every other register | `make gls` |
| top-level loopback on the netlists of every unit, under the RTL top (the flat netlist of the whole design has no unit boundaries, where the testbench's monitors feed the model), from unknown register values, every control output known out of reset | pass | passes on the final RTL: 894,014 cells with the core counted once, synthesis 773 s, simulation 162 s, no control output unknown from the end of reset | `make gls-hps_top` (also run by `make pnr`) |
| simulation speed of the whole block | | about 5,000 cycles/s (Verilator), 8,800 cycles/s (event simulator) | `make test TEST=reconfig` |
| UCI coding of the C model against py3gpp (CRC6, CRC11, encoding at N = 1,024, repetition rate matching) and against a second implementation written from TS 38.212 alone (segmentation, parity-check bits, N selection, puncturing and shortening at N = 1,024, coded-bit interleaver, concatenation, scrambling seed) | no disagreement | 20,512 checks passed, none failed | `make test UNIT=uci_spec` |
| UCI generate and decode jobs at the top level, every symbol, loopback LLR and report against the model | pass | pass in both simulators (16 top-level lines), the LLRs-missing flag included (`udec_missing`) | `make test` |
| UCI decode cycles at N = 1,024, worst of the standard constructions, K_r 512 to 1,023 | near 2,000 (plan; no figure in the requirements) | 2,080 (K_r 823), above the plan; random information sets take up to 5,290 | `make cycles` |
| UCI rate recovery of one block | about E_r/4 + N/4 cycles (plan) | ceil(E_r/4) + 26 cycles, plus ceil((N - E_r)/4) when shortened; 2,074 cycles for E_r 8,192 | `make test UNIT=rr` |
| bit-exact model FER at the float FER 1e-2 point, UCI (A 19, E 320) / (A 1,013, E 1,728), 10^5 jobs | 1.1e-2 | 0.945e-2 / 1.030e-2, LLRs quantized at 10 steps of noise rms (see known issues) | `make study` |
| RTL FER of the UCI pairs, loopback through the channel unit, LLRs at 10 steps of noise rms | 1.5e-2 over 2,000 jobs | 1.10e-2 (22 of 2,000) / 1.10e-2 (22 of 2,000), every decode report checked against the model | `make fer` |
| PBCH coding of the C model against py3gpp (nrBCH, nrPBCH, nrBCHDecode at L_max 8) and against a second implementation written from TS 38.212 (7.1) and TS 38.211 (7.3.3.1) alone (every v and nu, L_max 4, 8 and 64, SSB index and k_SSB bits) | no disagreement | 13,895 and 4,495 checks passed, none failed | `make test UNIT=model_bch`, `UNIT=bch_spec` |
| PBCH generate and decode jobs at the top level, every symbol, loopback LLR and report against the model | pass | pass in both simulators (11 top-level lines: random PBCH jobs among PDCCH and UCI traffic, every v with both half-frame values, L_max 4, 8 and 64, INVALID rules, abort, overrun and reset, loopback decodes with random masks, the true nu at 7, a wrong single nu, two cells on one W, the 96-decode load, a full decode table, LLRs missing) | `make test` |
| PBCH float FER 1e-2 point, (A 32, E 864), full L_max 8 mask, random true nu, 10^5 jobs | | -7.99 dB (float FER 0.994e-2) | `make study` |
| PBCH bit-exact model FER at that point, 10^5 jobs | 1.1e-2 | 1.110e-2 (missed by 10 jobs; see known issues) | `make study` |
| PBCH RTL FER at that point, loopback through the channel unit | 1.5e-2 over 2,000 jobs | 1.20e-2 (24 of 2,000), every report checked against the model; 2 jobs had a second hypothesis pass | `make fer` |
| PBCH false passes of noise-only jobs with the full L_max 8 mask | none set; measured | bit-exact model 23 of 10^5 (2.3e-4); RTL 1 of 2,000 (5.0e-4), the job the model predicted | `make study`, `make pbch-noise` |
| PBCH noise-only decode time per hypothesis | none set; measured | bit-exact model 369.2 cycles mean, 398 at most (92.8% of a full decode); RTL 369.1 cycles mean, 398 at most, over 16,000 hypotheses | `make study`, `make pbch-noise` |
| PBCH rate recovery of one hypothesis | hidden behind a decode | 135 cycles | `make test UNIT=rr` |

The decoder study figures come from the models. The RTL FER, noise-only
decode-time and PBCH noise figures (`make fer`, `make et`, `make pbch-noise`)
and `make reconfig-long` were measured before the timing changes of the
decoder core and the channel unit and were not run again (known issues).
`make cycles` and the budget runs were repeated on the final RTL, and the
decode cycles came out unchanged. The layouts and the gate-level top case
were made on the final RTL.

The whole design is far over 40,000 cells, so `make pnr` lays it out unit
by unit from one config and constraint file, and hps_scl, about
533,000 cells, by its own units (hps_sort, hps_scl_path, hps_scl_llr,
hps_scl_pe, hps_scl_chmem, hps_scl_nodes, hps_scl_seq, hps_scl_crc,
hps_scl_ctrl, hps_scl_ps, hps_scl_result). Signals between the core's units
leave a register or have one split of the period in the constraints, listed
in the Timing note. `make pnr` goes on past a unit that misses and fails at
the end, naming every unit that missed; each unit's layout is checked for
setup and hold slack at both corners, router and antenna faults, slew, load
and fan-out limits, both delays on every port, untimed endpoints and the
equivalence of the routed netlist, and the gate-level top case checks that
every control output is known out of reset. The logic of `hps_top` itself
(the reset stage and the port gates) lies in no layout.
`make reconfig-long` is measured in the event simulator;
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
