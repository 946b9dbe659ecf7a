# Haapsalu-SCL

A 5G NR PDCCH polar subsystem for a network-test instrument, in hand-written
SystemVerilog. It generates reference PDCCH (DCI CRC with interleaving, polar
encoding, rate matching, scrambling, QPSK and calibrated AWGN) and blindly
decodes received candidates on two CRC-aided SC list decoder cores (L = 8,
N up to 512). One clock (600 MHz target in ASAP7), one synchronous reset,
APB4 control and AXI4-Stream data.

```
             APB4                      slot_strobe
               |                            |
          +----v----+   UE records     +----v----+
          | hps_regs|----------------->| hps_slot|--> m_axis_rpt
          +---------+  pushes, abort   +--+---+--+
                                 gen jobs |   | search jobs       ^ reports
      +-----------------------------------+   +-----------+       |
      v                                                   v       |
 +---------+  +----------+  +---------+  +--------+  +----------+ |
 | hps_dci |->| hps_enc  |->| hps_rm  |->|hps_chan|  | hps_srch |-+
 +----+----+  +----------+  +---------+  +-+----+-+  +-+------^-+
      |  +----------+                      |    |      |      |
      +->| hps_cons |<---------------------)----)------+      | results
         +----------+          m_axis_sym <+    | loopback    |
 s_axis_llr ---------------------------->+------v-----+  +----+-----+
                                          | hps_llrbuf |->| hps_rr   |
                                          +------------+  +--+----+--+
                                                             v    v
                                                    +---------+ +---------+
                                                    | hps_scl | | hps_scl |
                                                    | +sort   | | +sort   |
                                                    +---------+ +---------+
```

## Features

- DCI CRC24C with RNTI mask and CRC interleaving, polar code construction
  (repetition, puncturing, shortening), encoding, rate matching, Gold
  scrambling and QPSK mapping per TS 38.212 and TS 38.211
- AWGN source with the SNR set per job in 0.01 dB steps, 6-bit LLR quantizer
  and loopback into the receive buffer
- Receive LLR buffer of two ping-pong banks of 8,192 LLRs with per-word valid
  bits and slot-tagged stream framing
- Blind search with candidate deduplication, two list decoder cores (L = 8),
  RNTI check and reports in job order
- Slot-timed job queues with epochs, so that configuration commits never mix
  two epochs in one job; abort, overrun and late-job handling with exactly one
  report per job

The ports, registers and packet formats are in `doc/interface.rst`, the
design in `doc/design.rst` and `doc/design/`, and the verification plan in
`doc/verification.rst`. Known issues and missed targets are listed in
`doc/known_issues.rst`. The register header for host software is
`sw/hps_regs.h`.

## Use

```
make lint                       # Verilator -Wall and slang on rtl/hps.f
make test                       # the CI set
make coverage                   # line, branch and cover point figures of the last make test
make test TEST=loopback SEED=7  # one top-level test
make elab                       # structural lint by the synthesis tool
make study                      # decoder study (long)
make cycles                     # decode cycles of every A at N = 512
make et                         # noise-only decode time in the RTL (long)
make fer                        # RTL FER, 2,000 frames per pair (long)
make formal                     # formal proofs of hps_slot and hps_srch
```

The tool flow (simulator, synthesis, place and route, equivalence) and the
versions it was run with are described in `tools/README.rst`.

## Measured results

Only figures that were measured are listed, each with the make target that
produced it.

| item | target | measured | make target |
|---|---|---|---|
| decode cycles, N = 512, every A from 12 to 140 at AL 4 / 8 / 16 (worst) | 1,000 | 798 / 813 / 813 | `make cycles` |
| 96 decodes (48 candidates, two sizes), last report after the strobe | 60,000 | 14,058; 13,027 with report backpressure | `make test TEST=budget SEED=1` (and `SEED=2`) |
| bit-exact model FER at the float FER 1e-2 point, (A 57, AL 4) / (A 39, AL 16), 10^5 frames | 1.1e-2 | 0.921e-2 / 0.900e-2 | `make study` |
| RTL FER at the same points, loopback through the channel unit | 1.5e-2 over 2,000 frames | 0.94e-2 (19 of 2,016) / 1.00e-2 (20 of 2,000), every frame matched to the model | `make fer` |
| noise-only mean decode time, RTL, reset table, at the accuracy point | 45% | 93.6% / 92.0% (missed) | `make et` |
| noise-only mean decode time, RTL, table set 3 dB above the accuracy point, measured at that point | 45% | 34.3% / 38.5% | `make et` |
| noise variance of the RTL source, 8 / 12 / 20 / 30 dB | within 2% | 0.994 / 1.004 / 0.998 / 1.003 | `make test` (noise check) |
| unit layouts at 600 MHz, slow and fast corners, units changed last | no negative slack | hps_regs +186 / +21 ps, hps_slot +164 / +19 ps, hps_sort +166 / +24 ps (setup / hold), each routed netlist equal to its RTL | `make pnr PNR_TOP=unit` |
| decoder core laid out by its eleven units | no negative slack | worst hps_scl_pe +18.8 / +33.7 ps, every routed netlist equal to its RTL (Timing note) | `make pnr PNR_TOP=unit` |
| hps_scl whole, synthesis estimate at 600 MHz | no negative slack | +0.1 ps (513,013 cells) | `make synth-hps_scl` |
| whole design, synthesis estimate at 600 MHz | no negative slack | -478 ps (missed, see known issues) | `make synth` |
| line / branch coverage of the RTL over the CI set | 90% / 90% | 99.6% / 99.2% (3,025 of 3,037 lines, 1,219 of 1,229 branches, 14 exclusions with reasons), every cover point of the plan reached | `make coverage` |
| formal proofs of hps_slot and hps_srch | complete proofs | every task proved, none bounded | `make formal` |
| 200 slots at full load with a commit every slot | no job lost, duplicated or mixed-epoch, no overrun | passed in the event simulator (15,179,668 cycles, 2,400 reports, all OK); Verilator run not finished | `make reconfig-long` |
| simulation speed of the whole block | | about 5,000 cycles/s (Verilator), 8,800 cycles/s (event simulator) | `make test TEST=reconfig` |

The whole design is far over 40,000 cells, so it is laid out unit by unit
from one config and constraint file (`make pnr-units`), and hps_scl, about
513,000 cells, by its own units (hps_sort, hps_scl_path, hps_scl_llr,
hps_scl_pe, hps_scl_chmem, hps_scl_nodes, hps_scl_seq, hps_scl_crc,
hps_scl_ctrl, hps_scl_ps, hps_scl_result). Paths between those units and the
core's own glue logic are covered only by the estimate of `make
synth-hps_scl`. The layouts of the other units are those of the Timing note.
The mutant results are in `doc/mutants.rst` and the formal results in
`doc/formal.rst`. `doc/known_issues.rst` lists every open item.
