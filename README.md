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
make test TEST=loopback SEED=7  # one top-level test
make elab                       # structural lint by the synthesis tool
make study                      # decoder study (long)
```

The tool flow (simulator, synthesis, place and route, equivalence) and the
versions it was run with are described in `tools/README.rst`.

## Measured results

Only figures that were measured are listed, each with the make target that
produced it.

| item | target | measured | make target |
|---|---|---|---|
| decode cycles, N = 512, K = 36 / 81 / 164 | 1,000 | 410 / 796 / 1,373 (missed for large K) | `make cycles` |
| bit-exact model FER at the float FER 1e-2 point, (A 57, AL 4) / (A 39, AL 16), 10^5 frames | 1.1e-2 | 0.89e-2 / 1.00e-2 | `make study` |
| noise-only mean decode time (model, with the metric stop) | 45% | 96% (missed; stop not in the RTL) | `make study` |
| noise variance of the RTL source, 8 / 12 / 20 / 30 dB | within 2% | 0.994 / 1.004 / 0.998 / 1.003 | `make test` (noise check) |
| mutants killed | 30, at most 2 waived | 26 killed, 4 shown equivalent, 0 waived | `make mutants` |
| unit layouts at 600 MHz, slow and fast corners | no negative slack | met for all 12 units (worst: hps_scl +77 ps setup), each routed netlist equal to its RTL | `make pnr PNR_TOP=unit` |
| whole design, synthesis estimate at 600 MHz | no negative slack | -577 ps (Rate-0 penalty sum of the core, missed) | `make synth` |
| simulation speed of the whole block | | about 5,000 cycles/s (Verilator), 8,800 cycles/s (event simulator) | `make test TEST=reconfig` |

The 200-slot reconfiguration run (15.2 million cycles, a commit every slot)
passed in the event simulator with no job lost, duplicated or mixed and no
overrun (`make reconfig-long`); it has not been run in Verilator. RTL FER over
2,000 frames, the 96-decode slot budget and the early-termination figure of
the RTL have not been measured yet. `doc/known_issues.rst` lists every open item.
