Design
======

Haapsalu-SCL is two pipelines that meet at the receive LLR buffer. The
generate pipeline takes a DCI job from the generate queue, attaches and
interleaves the CRC, builds the polar code, encodes, rate matches, scrambles,
maps to QPSK, adds calibrated noise, sends the symbols out and, in loopback,
writes 6-bit LLRs into the buffer. The search pipeline takes a search job from
the search queue, enumerates its candidates, decodes each distinct candidate
once on one of two list decoder cores, checks the CRC against every RNTI of
the UE and reports. One clock at 600 MHz and one synchronous reset serve the
whole block.

The ports, registers, packet layouts and the outcome of every collision are
given in the Interface note. Bit orders, rounding and the decoder's rules are
given in the Coding conventions note. Each unit has a note of its own under
``doc/design``.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - unit
     - job
     - storage
   * - hps_regs
     - APB4 slave, shadow bank and two active banks of UE records, epoch
       counter, commit arming, slot load, job staging and push, counters and
       interrupt
     - flops
   * - hps_slot
     - slot counter, generate and search queues of 64 entries, dispatch by
       window, epoch stamps, abort and overrun marking and broadcast, report
       merge
     - two descriptor RAMs, tags in flops
   * - hps_dci
     - CRC24C over 24 ones and the payload, RNTI mask, CRC interleaving,
       construction request; PBCH payload, interleaving and CRC24C without
       the ones
     - flops
   * - hps_bch (in hps_dci)
     - PBCH payload scrambling mask from Gold sequence jumps, one a cycle
     - flops
   * - hps_cons
     - N, rate-matching mode and the information set, 8 reliability entries a
       cycle, two clients
     - flops
   * - hps_enc
     - places c' at the information positions and encodes 64 bits a cycle
     - 512-bit buffer
   * - hps_rm
     - sub-block interleaver, bit selection, Gold scrambling, one QPSK bit pair
       a cycle
     - 512-bit buffer
   * - hps_chan
     - uniform generators, Box-Muller, noise scaling from the SNR, symbol
       stream, quantizer, loopback writes, generate reports
     - flops
   * - hps_llrbuf
     - two banks of 8,192 LLRs, four read ports, one write port shared by the
       stream and loopback, valid bits
     - 8 single-port RAMs of 2,048 x 24
   * - hps_rr
     - rate recovery into the spare channel buffer of a core
     - flops
   * - hps_scl (two)
     - SC list decoder, 8 paths by 32 f/g elements, lazy copy, CRC rule, early
       termination, result register
     - flops
   * - hps_sort (one per core)
     - pipelined 16-to-8 selection
     - flops
   * - hps_srch
     - enumeration, decode table with deduplication, dispatch, RNTI check, hit
       memory, reports in job order
     - decode table in flops, hit RAM

Units talk through SystemVerilog interfaces with modports (``rtl/if``). The
top level, ``hps_top``, has flat ports only. RAMs sit behind one single-port
and one two-port wrapper (``rtl/common``). Arrays over 4,096 bits map to the
kit's macros when ``HPS_RAM_MACROS`` is defined for synthesis, and smaller
ones stay flops. Every unit has a checker module in ``dv/checkers`` that is
bound to it and carries its handshake and invariant assertions.

Reset
-----

The port ``rst_n`` is registered once in hps_top and then once more for each
unit, in the reset stage ``hps_reset_stage`` (``rtl/common``). Every unit,
each of the two cores included, has its own copy and sees the reset exactly
two cycles after the port. All units enter and leave reset in the same
cycles, which the handshakes between them rely on. The copies carry the
``keep`` attribute so that synthesis does not join them into one register,
and each reset net stays small enough to be buffered as a reset.

No unit uses its reset in combinational logic:

- Valid outputs, and every handshake output that reaches a port, come from
  flops that the reset clears. They are low from the first reset edge.
- Ready outputs between units may be high in reset (``state == Idle``), as
  the other end is in reset too.
- ``s_axis_llr_tready`` is a flop of hps_llrbuf that first rises one cycle
  after the unit leaves reset.

The copies lag the port, so hps_top gates the port handshakes with the port
``rst_n`` itself. ``pready``, ``s_axis_llr_tready``, ``m_axis_sym_tvalid`` and
``m_axis_rpt_tvalid`` are ANDed with it on the way out, and ``psel``,
``s_axis_llr_tvalid``, both output ``tready`` and ``slot_strobe`` on the way
in. These gates are the only combinational use of the reset. No port then
offers or accepts a transfer in a reset cycle, and no unit acts on a
transfer that the port did not make. The gates cover the two cycles before
the unit flops take their reset values, which is why the reset must last at
least three cycles. The cycle rules at the ports are given in the Interface
note, section Reset.

Jobs and tokens
---------------

Every job yields exactly one report with the epoch of its entry, and the
reports of one queue leave in queue order. We keep the order by sending every
job, even one that will not run, down its pipeline. A job whose status is not
OK travels as a token, does no work and reports from the end of the pipeline,
behind every earlier job. Generate reports come from hps_chan and search
reports from hps_srch, and hps_slot merges the two streams at packet
boundaries.

Abort and overrun act by slot tag. hps_slot marks the queued entries with a
parallel compare of all 64 tags and broadcasts a kill (status, generate slot,
search slot) for one cycle. Every stage that holds a job applies it to the job
it will hold after that clock edge, so a job that moves between stages in the
kill cycle is not missed. A killed job stops its work and continues as a
token. hps_cons flushes one client at a time. The cores' results carry the
generation bit of their decode-table entry, so a result for a freed entry is
dropped.

Decisions
---------

The plan left the following open. We settled them as stated, each for the
reason given.

- The slot counter is loaded by ``SLOT_LOAD`` at a strobe, and strobes are
  ignored until the first load. A source that keeps running across a reset
  tags its packets with system slot numbers, and without a load the LLR input
  and the queues would wait for the counter to catch up.
- Strobe processing lasts four cycles, during which no APB access completes.
  A commit, shadow write, push or abort in the strobe cycle is therefore seen
  after the strobe and is judged against the new slot and epoch, and every tag
  compare of the strobe is done before the next push or dispatch.
- The status of a search report is fixed when its header is offered. A
  stalled report cannot then be changed by a strobe or an abort, and its hits
  stay in the hit memory until ``tlast`` transfers, so the merge in hps_slot
  never waits for a packet that will not end.
- Path metrics are held as 10-bit differences above a 16-bit common base, and
  the smallest live metric moves into the base after every selection. AL 16
  frames near the accuracy point carry correct-path metrics above 1,023, and
  with plain saturation every candidate would tie at 1,023 and the list would
  choose by index.
- At an unmasked CRC bit each path offers only the candidate that agrees with
  its CRC value, with the usual penalty. Taking the hard decision there would
  drop the correct path whenever noise flips that one LLR.
- The metric-stop threshold table is indexed by aggregation level and a K bin.
  The level fixes N, and repetition combining at AL 8 and 16 scales the
  metrics, so one table per (N, K) cannot serve AL 4, 8 and 16.
- A UE whose second size equals its first is searched once per candidate, so
  the report does not repeat a hit.
- Loopback writes take the LLR buffer's write port ahead of the stream, which
  waits one cycle. Loopback cannot wait without stalling the generate chain.
- The noise source draws one complex sample per symbol produced, so its
  sequence depends only on the symbols since reset and the model can follow
  it.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - item
     - target
     - plan
   * - one decode, N = 512, LLRs ready
     - 1,000 cycles
     - about 300 cycles of f and g, 100 of node overhead and at most 150
       splits at 3 cycles, once Rate-1, REP and SPC nodes are in
   * - 96 decodes of 48 candidates at two sizes
     - 60,000 cycles with rate recovery
     - 48 decodes per core; construction and rate recovery run ahead on the
       spare buffer
   * - noise-only mean decode time
     - 45% of a full decode
     - metric stop at checkpoints and the CRC rule
   * - FER at the floating-point 1e-2 point
     - at most 1.5e-2 over 2,000 frames
     - SNR point from 10^5 floating-point frames, the bit-exact model at
       1.1e-2 or less over 10^5 frames, RTL frames matching the model bit for
       bit
   * - clock
     - 600 MHz at the slow corner
     - every multiply in its own stage, long compares and parity trees
       pipelined

The measured figures, with the make target that produced each, are in the
README and in the Known issues note.

Memories
--------

.. list-table::
   :header-rows: 1

   * - memory
     - size
     - kind
   * - LLR banks
     - 2 banks x 4 replicas x 2,048 x 24 bits
     - single-port macros, a bank is read or written, never both
   * - generate queue
     - 64 x 212 bits
     - two-port wrapper
   * - search queue
     - 64 x 356 bits
     - two-port wrapper
   * - UCI payload memory (in hps_slot)
     - 8 x 1,728 bits
     - two-port wrapper, two tiles of 128 x 64 bits
   * - hit RAM
     - 256 records
     - RAM wrapper
   * - UCI result store (in hps_srch)
     - 4 entries, 128 x 64 bits of payload and per block verdict, metric and
       cycles
     - two-port wrapper for the payload, flops for the rest
   * - LLR arrays of each core
     - 8 paths x 2 x 64 x 256 bits
     - two-port wrapper (register-file macros)
   * - other core arrays, the channel memory included
     - 4,096 bits or less each
     - flops
