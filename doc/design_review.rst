Design review
=============

The plan was reviewed twice by engineers who had no part in it, working from
the requirements and the plan alone. Each row is a failing case they could
show, its severity, what we changed, and the test or run that covers it. Rows
R1 to R13 come from the first review and rows S1 to S6 from the second. Rows
T1 to T5 come from a third review of the fast-node rules, the metric stop and
the threshold table. Rows C1 to C4 come from a reading of the RTL once every
feature was built. Rows U1 to U5 come from a review of the plan for the UCI
mode, and rows B1 and B2 from a review of the plan for the PBCH mode.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - Noise-only candidate at A = 57, AL 4: the unmasked CRC bits fall late
       in decode order and the list refills between checks, so the mean
       decode time stays near 0.7 to 1.0 of a full decode against 0.45.
     - high
     - CRC rule at unmasked CRC bits, plus a metric stop at checkpoints with a
       threshold table set from the floating-point model.
     - ``make et`` (noise-only decode time in the RTL 0.936 and 0.920 with
       the reset table, missed; 0.343 and 0.385 with a table set 3 dB above
       the accuracy point); top test ``et``
   * - R2
     - ``sizes=39,100`` with ``al1=0,1``: (AL 1, A 100) gives K = 124 > E = 108
       and construction stalls both pipelines.
     - high
     - hps_srch skips and flags every (AL, size) pair with A + 24 > 108 AL;
       INVALID for K > E applies to generate jobs only; hps_cons asserts
       K <= E.
     - top test ``rnti`` (AL 1 with sizes 39 and 100), hps_srch unit test
       (every skip rule)
   * - R3
     - Both cores finish two cycles apart; while core 0's consumers are
       walked, core 1 starts its next decode and its path registers no longer
       hold the result.
     - medium
     - Each core latches its result in a result register that hps_srch
       releases.
     - hps_scl unit test (back-to-back decodes with the result register
       held); top test ``both_finish`` (both cores finish in the same cycle
       with a shared consumer, checked by the core monitor)
   * - R4
     - Two UEs on a common search space push jobs ten cycles apart; the first
       job's entry is already dispatched and the second decodes it again.
     - medium
     - A lookup matches any entry whose result walk has not begun.
     - top test ``shared``, hps_srch unit test
   * - R5
     - Abort while one generate job sends symbols and another is queued: the
       queued job's ABORTED report overtakes the first job's report.
     - medium
     - Every job goes down its pipeline as a token and reports from its end.
     - top tests ``abort`` and ``overrun``
   * - R6
     - Abort during enumeration: the enumerator keeps allocating, the job
       reports twice or a stale entry feeds a reused index; a job in the
       dispatch register escapes; a whole-unit flush of hps_cons kills a job
       of another slot.
     - high
     - Abort and overrun act by slot tag at every stage including the dispatch
       register, enumerator, walk and report assembly; hps_cons flushes per
       client; results carry a generation bit; a job index is reused only when
       its last entry is freed.
     - top tests ``abort`` (both cores holding overlapping candidates) and
       ``abort_random``, hps_srch unit test (kill during enumeration), formal
       proof of the job-index reuse group of hps_srch (``make formal``)
   * - R7
     - Commit every slot: a search job still queued two strobes later needs
       an epoch no longer held; a job aborted before its slot has no epoch;
       LATE and OVERRUN overlap.
     - high
     - Epoch and status in the tag flops of every entry; LATE means pushed
       after the window closed, OVERRUN means the window closed while queued
       or in flight.
     - top tests ``reconfig`` and ``overrun``, hps_slot unit test, formal
       proof of hps_slot (``make formal``)
   * - R8
     - Overrun while the symbol stream is stalled: dropping ``tvalid`` breaks
       AXI4-Stream, and the next job's symbols join the open packet.
     - medium
     - Symbols leave through a two-beat output buffer. The symbols in the
       buffer are delivered, then one extra beat with ``tlast`` and the
       truncated bit and no further symbols. ``tuser`` carries the sequence
       number, and the report counts the symbols the packet carried, the
       extra beat not included.
     - top test ``symbols``, hps_chan unit test
   * - R9
     - A loopback job at AL 16 is aborted after 400 symbols and a search of
       that slot decodes the partial codeword.
     - medium
     - An aborted or overrun loopback job clears the valid bits of its CCE
       range in one cycle.
     - top test ``abort`` (loopback job aborted, then a search of the same
       candidate)
   * - R10
     - Reset in mid-packet with the source not reset: every later LLR lands
       shifted.
     - medium
     - The slot number on every beat and a first-beat bit; after reset beats
       are dropped until a first beat.
     - top test ``stream``, hps_llrbuf unit test
   * - R11
     - The 200-slot reconfiguration run and the FER runs cannot fit a
       ten-minute CI test.
     - high
     - Long runs are their own make targets; CI runs short versions;
       simulator speed is measured at the first top-level test.
     - ``make reconfig-long`` (200 slots at full load, passed in the event
       simulator in 15,179,668 cycles; the Verilator run had not finished at
       the time of writing); simulation speed in the Verification note
   * - R12
     - At FER 1e-2 over 2,000 frames a 30-error limit fails by chance 1.3% of
       the time for an exact match.
     - medium
     - SNR point from 10^5 floating-point frames; the bit-exact model at
       1.1e-2 or less over 10^5 frames; RTL frames match the model bit for
       bit.
     - ``make study`` (10^5 frames of each model); ``make fer`` (2,000
       RTL frames per pair, each matched to the model)
   * - R13
     - A 16x16 multiply followed by an add does not fit 1.667 ns at the slow
       corner.
     - medium
     - Every multiply in hps_chan with two operands wider than a byte is
       formed over two stages, partial products by byte and then their sum,
       and a job-level factor that feeds one (sigma, shift, ``GAIN``) is read
       from the job table a stage ahead, so no select over the jobs sits in
       front of it.
     - layout of hps_chan at 600 MHz at both corners, routed netlist equal
       to the RTL (``make pnr PNR_TOP=hps_chan``, Timing note); the timing
       of the whole netlist by ``make synth`` no longer names a multiply of
       hps_chan but still misses on other units (known issues)
   * - S1
     - At an unmasked CRC bit the hard-decision rule drops the correct path
       whenever that LLR has the wrong sign, and a floating-point reference
       with the same rule hides the loss.
     - high
     - Each path offers only the candidate that agrees with its CRC value,
       with the usual penalty; the reference SNR comes from a plain
       floating-point CRC-aided list decoder.
     - ``make study``; hps_scl unit test (bit-exact against the model with
       the rule)
   * - S2
     - Metric-stop thresholds indexed by N and K serve AL 4, 8 and 16 with one
       value although repetition combining scales the metrics.
     - high
     - The table is indexed by aggregation level and K bin; thresholds are
       derived for every level.
     - ``make study`` (thresholds for every level); hps_scl unit test
       (metric stop bit-exact against the model); register and top tests
       ``regs`` and ``et``
   * - S3
     - A push that completes in the strobe cycle is stamped with the old
       epoch, or escapes the late check.
     - high
     - No APB access completes during strobe processing, so the push is
       judged against the new slot and epoch; pushes and dispatch wait for
       the tag compares.
     - top test ``overrun`` (push in the strobe cycle), hps_slot unit test
   * - S4
     - After a reset the slot counter restarts at 0 and LLR packets tagged
       with system slot numbers wait for about 150 ms.
     - high
     - ``SLOT_LOAD`` loads the counter at a strobe; until then strobes are
       ignored and LLR beats are accepted and dropped.
     - top tests ``stream`` and ``regs``
   * - S5
     - A search report stalled across the strobe that closes its window, or
       across an abort, has no defined outcome: its status is already sent
       and its hit records may be reused.
     - medium
     - The status is fixed when the header is offered; hit records are freed
       after ``tlast``.
     - top tests ``overrun`` (report held across a strobe) and
       ``abort_stall`` (abort while a search report is stalled)
   * - S6
     - AL 16 frames near the accuracy point reach path metrics above 1,023,
       every candidate saturates and the list chooses by index.
     - medium
     - Metrics are 10-bit differences above a 16-bit common base that takes
       the smallest live metric after every selection.
     - ``make study`` (saturation count), hps_scl unit test (normalisation
       bit-exact against the model)
   * - T1
     - Checkpoints at 7, 12 and 14 sixteenths of K: the first comes after 54%
       to 69% of a full decode's cycles, so even a stop of every noise-only
       decode there leaves the mean above 0.45.
     - high
     - Checkpoints moved to 3, 4 and 6 sixteenths and the table derived
       again with the fast-node model. At the accuracy point the noise and
       signal metrics still overlap, so the reset table misses the target
       (listed); a table set 3 dB higher meets it.
     - ``make study``, ``make et``
   * - T2
     - K = 50 at AL 16: a single live path crosses 253 frozen leaves before
       the first selection, its metric saturates at 1,023 and a later fork
       loses the flip penalty.
     - medium
     - None. Normalisation stays tied to selections, because the bit-exact
       FER at the AL 16 accuracy pair is within the model target with this
       rule. Listed as a weakness.
     - ``make study`` (saturation count)
   * - T3
     - SPC fork from a saturated metric with r_0 already flipped: adding
       \|alpha(r_t)| with saturation and then subtracting \|alpha(r_0)| lowers
       the metric.
     - medium
     - The term \|alpha(r_t)| +- \|alpha(r_0)| is formed first and added once
       with saturation (Coding conventions, List decoder).
     - hps_scl unit test (saturated LLRs, bit-exact against the model),
       bound checker (full metrics never decrease)
   * - T4
     - A decode handed to code construction in the cycle of a commit copy
       reads a threshold bank that the copy overwrites, while the Epochs
       rule says nothing after dispatch reads the register file.
     - medium
     - The Epochs section names the threshold read as the one exception; a
       hand-off that meets the copy belongs to a window that the same
       strobe closes, so its decode is flushed with status OVERRUN.
     - hps_srch unit test (thresholds of each command against a two-bank
       table model), top test ``reconfig`` (commit every slot at full
       load)
   * - T5
     - No code of the block's range has a single-bit node, and an SPC node
       whose paths all break an unmasked CRC check ends the decode although
       flipping two positions would have passed it.
     - low
     - Kept. The post-node check removes only paths that could never be a
       hit. Single bits stay, because the node rules reach them on other
       information sets.
     - hps_scl unit test and the model check (random information sets
       reach single bits and every node kind)
   * - C1
     - The port ``rst_n`` fans out unbuffered to every control register and
       is ANDed into handshakes inside units (``pready``, ``pslverr``,
       ``sym.ready`` and ``m_axis_sym_tvalid`` of hps_chan). Three of the
       worst paths of the whole-design estimate start at it, and a reset net
       used as logic cannot be buffered as a reset.
     - high
     - The port is registered once at the top and once more per unit
       (``hps_reset_stage``), no unit uses its reset in combinational logic,
       and the port handshakes are gated by ``rst_n`` at the top only. The
       Interface specification, Reset, states the port rules in cycles.
     - ``make synth`` (no reset path among the failing ones); top test
       ``reset_traffic`` and the bound port checker ``hps_tb_reset_chk`` in
       every top-level test; ``abort_reset``
   * - C2
     - The decoder core's glue logic (result formatting with eight payload
       shifters, completion and drop) lies in no unit layout, and the path
       from the leaf LLR through the penalty negation into the sorter's
       compare composes to -19 ps from the unit layouts.
     - high
     - The glue moved into the core's units, so ``hps_scl`` only connects
       them. The leaf penalty is registered in hps_scl_pe. Every unlatched
       signal between the core's units has one timing split in the
       constraints, listed in the Timing note.
     - ``make pnr PNR_TOP=UNIT`` for every unit of the core at both corners
       with equivalence, ``make pnr-table``
   * - C3
     - A single live path before the first fork (AL 16, low SNR, a long
       frozen run) saturates at 1,023, and the first fork then compares two
       saturated candidates and loses the flip penalty. A Rate-0 node whose
       penalty exceeds the headroom does the same to every live path.
     - high
     - The least live metric moves into the common base after every metric
       update (a selection, a Rate-0 node, an SPC parity penalty), with a
       node's row penalties summed wide and normalised once at its end.
     - hps_scl unit test (frozen runs past 1,023 on the one live path, a
       Rate-0 node of 128 leaves between forks, each bit-exact to the model,
       with the children of the first fork checked to differ by the flip
       penalty); ``make study``, ``make fer``, ``make cycles``
   * - C4
     - hps_scl_path keeps a signal (``leaf_valid``) that only the testbench
       reads.
     - low
     - Removed. The core testbench's metric trace reads the candidate valid
       through its bind.
     - ``make lint``
   * - U1
     - A 19, E 64 (N 64, parity-check bits at u 42, 44 and 49, where 44 and
       49 share residue 4 mod 5): with parity-check bits fed back into the
       cyclic register, u 49 = a 3 xor a 6 xor u 44 is always 0, so 8 of 64
       coded bits differ from a conformant device. Loopback passes because
       both sides share the error.
     - high
     - Only information bits feed the register, in the encoder, the C model
       and each path of the list decoder model. A parity-check bit is read
       out and never fed back.
     - ``make test UNIT=uci_spec`` (the C model against an implementation
       written from TS 38.212 alone, A 19 E 64 with a 3 != a 6);
       ``UNIT=model_uci``; ``UNIT=gen_front`` (hps_enc against the model,
       with a recount of every parity-check bit); top test ``uci_coding``;
       ``UNIT=model_scl_uci`` (the sent path wins at A 19, E 64);
       ``UNIT=scl_uci`` (parity-check leaves in the core, residues shared);
       top test ``udec_corners`` (A 19, E 64 with a 3 != a 6 decoded)
   * - U2
     - A 12, E 36 (N 32 with repetition, T 8): in bank order f6 and f8 both
       land on y1, one cycle apart at four LLRs a cycle, so an accumulate
       write pipelined over two cycles reads y1 before the first sum is
       written and loses a copy.
     - medium
     - The channel memory takes four accumulate writes a cycle and adds them
       in cycle order, then port order, with saturation after every
       addition, as the C model does (Coding conventions, Rate recovery of a
       UCI block). Writes of one cycle to one position are folded into one
       step before the read, and the write of the cycle before is forwarded.
     - ``make test UNIT=rr`` (A 12, E 36 against the model and a model of the
       write contract); ``UNIT=scl_uci`` (accumulate writes in bank order,
       every root read checked against the contract); top test
       ``udec_corners`` (A 12, E 36 decoded, every channel write replayed)
   * - U3
     - ``cfg ue=2 rnti=0x4e21 nid=301`` on a common search space (n_RNTI 0),
       then a UCI job for UE 2: scrambling with the PDCCH fields uses c_init
       301 where the device uses 20,001 x 2^15 + 301, so about half the LLRs
       flip sign.
     - medium
     - The UE record gains a UCI word (``UE_UCI``) with its own n_RNTI and
       n_ID, committed with the record.
     - top test ``uci_common`` (a common-search-space UE whose UCI fields
       differ from its PDCCH fields, every symbol and LLR checked); top test
       ``udec_corners`` (the same kind of UE decoded); ``make test UNIT=regs``
   * - U4
     - A channel half of 1,024 x 8 bits in a one-port macro: rate recovery
       needs four scattered read-modify-writes a cycle while the root reads
       64 LLRs a cycle, so an E_r 8,192 block takes over 8,400 cycles
       instead of about 2,300.
     - medium
     - The channel memory stays as banked flop arrays of at most 4,096 bits
       with four accumulate write ports.
     - Each half is two banks of 4,096 bits in flops (Decoder core note).
       Rate recovery of an E_r 8,192 block takes 2,074 cycles at N 256 and
       at N 1,024 (``make test UNIT=rr``, Rate recovery note). The channel
       memory meets 600 MHz after layout at both corners with 116.5 ps of
       setup slack, its routed netlist equal to the RTL (``make pnr
       PNR_TOP=hps_scl_chmem``, Timing note).
   * - U5
     - The planned n_PC^wm boundary tests (192 and 194) pass an
       implementation that tests for 194 or more; 193 is reachable with
       A 12, E 208.
     - low
     - Test 192 (A 13, E 208) and 193 (A 12, E 208).
     - top tests ``uci_coding`` and ``udec_corners`` (both decoded);
       ``make test UNIT=uci_spec``, ``UNIT=model_uci``, ``UNIT=cons``
   * - B1
     - A UCI loopback job (``ugen ... loop=1``) is aborted, so the valid bits
       of its range are cleared, and a ``udec`` of that range reads zero
       LLRs. CRC6 and CRC11 start from zero, so the all-zero word is a
       codeword: the decode ends with metric 0 on the all-zero payload and
       the block passes. The same holds for a range never written in the
       slot and for one read after a reset. (The PBCH case of the finding,
       ``bgen ... loop=1`` aborted and a ``bdec`` of the 864 zero LLRs
       passing every hypothesis, is handled with the PBCH mode.)
     - high
     - The LLR buffer returns each word's valid bit on its read ports. hps_rr
       ORs the bits that are clear over every word it reads for an entry, a
       running flag, and hands the flag to hps_srch per decode-table entry.
       A UCI block with the flag set never passes: its report has PASS0 or
       PASS1 clear and MISSING0 or MISSING1 set. PDCCH keeps its rule, since
       the 24 leading ones make the all-zero word no codeword.
     - ``make test UNIT=llrbuf`` (the valid bit of every read against the
       reference); ``UNIT=rr`` case missing words (a word not valid at the
       first, last and a middle word of a block, a word shared by the two
       blocks, PDCCH candidates, each flag against the reference);
       ``UNIT=srch`` case ``uci_missing`` (PASS clear and MISSING set for
       one block and for either or both of two); top test ``udec_missing``
   * - B1 (PBCH)
     - The PBCH case of the same finding: ``bgen slot=1200 pci=301 lmax=8
       ssb=5 llr=1024 loop=1`` is aborted, and ``bdec slot=1200 pci=301
       lmax=8 ssb=0xff llr=1024`` reads 864 zero LLRs. Every metric is 0, the
       all-zero path survives, and because the PBCH CRC starts from zero with
       no leading ones every hypothesis passes and the report gives a
       made-up MIB.
     - high
     - The same flag per decode-table entry serves PBCH hypotheses: a
       hypothesis with any of its 216 words not valid never passes, and the
       report has PASS clear and MISSING set.
     - ``make test UNIT=model_scl_bch`` (864 zero LLRs pass every
       hypothesis with the flag clear and fail with it set); ``UNIT=rr``
       (PBCH hypotheses with a word not valid in each copy); ``UNIT=srch``
       (PBCH jobs with flagged entries); top tests ``bdec_missing`` (a range
       cleared by an aborted loopback job, a range never written and one read
       after a reset) and ``bgen_invalid`` (a decode of words nothing wrote)
   * - B2
     - A generate job with ``mib=0x1a2b3c sfn=10``: MIB bits 1 to 6 are
       001101, so the block sends SFN 218 while the command reads as SFN 10.
     - low
     - The job carries the SFN's four LSBs only (SFN4, 0 to 15, in
       ``GEN_DESC5`` bits 19:16), and the six MSBs travel in the MIB as
       given.
     - ``make test UNIT=regs`` (the PBCH generate form unpacked field by
       field); ``make test UNIT=gen_front`` (random MIB bits, every symbol
       against the model); ``make test UNIT=dci`` (PBCH jobs whose MIB SFN
       bits are never all zero, c' checked against the model); ``make test
       UNIT=model_bch``
