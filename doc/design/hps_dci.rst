hps_dci
=======

hps_dci is the head of the generate chain. It takes one generate job at a time
from hps_slot and checks the descriptor. For a PDCCH job it attaches the
RNTI-masked CRC24C to the payload and interleaves the result into c'. For a
PBCH job it builds the 32-bit payload from the descriptor, interleaves and
scrambles it, and then treats it as the PDCCH payload of A 32 at AL 8 with
no leading ones and no RNTI mask. For a UCI job it reads the payload from the payload memory of hps_slot, splits it
into one or two code blocks and attaches CRC6 or CRC11 to each. While it
works it asks hps_cons for the job's construction, so the two overlap, and it
hands the job, the bits and the construction record to hps_enc together, one
beat per code block.

The unit has a work slot and an output register. The work slot holds the job
being prepared and the output register the finished job waiting for hps_enc.
A job moves from the first to the second as soon as the second is free or is
being emptied, so hps_dci accepts a new job while hps_enc still has not taken
the last one.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 18 64

   * - port
     - modport
     - use
   * - ``slot_bus``
     - ``hps_slot_if.sink``
     - only ``kill`` is used
   * - ``job_in``
     - ``hps_gen_job_if.sink``
     - job with descriptor, UE snapshot, epoch, sequence number and status
   * - ``pay``
     - ``hps_pay_if.reader``
     - UCI payload reads (data two cycles after ``rd_en``) and entry release
   * - ``cons``
     - ``hps_gen_cons_if.client``
     - generate client of hps_cons
   * - ``cbits``
     - ``hps_cbits_if.source``
     - job, block sizes, block index, last flag, bits (c'_0 or c_0 at bit 0,
       zero from bit K up) and construction record

Normal operation
----------------

A PDCCH job goes through these steps in the work slot:

.. list-table::
   :header-rows: 1
   :widths: 16 12 72

   * - step
     - cycles
     - work
   * - check
     - 1
     - descriptor check, CRC stream and interleaver keep mask set up; the
       construction request is raised at the end of this cycle
   * - CRC
     - 11
     - 16 stream bits a cycle through the CRC24C register
   * - link
     - 1
     - RNTI mask applied, the 164-bit word permuted by the pattern ROM
   * - interleave
     - 12
     - 16 pattern entries a cycle compacted into c', then the last group
       enters c'
   * - done
     - 1 or more
     - waits for the construction record and a free output register

``cbits.valid`` rises 27 cycles after the cycle in which the job was
accepted, provided the construction record is back by then and the output
register is free. The request reaches an idle hps_cons two cycles after
acceptance, so with hps_cons idle the record is the later of the two only for
N = 256 and 512, and ``cbits.valid`` then rises N/8 + 12 cycles after
acceptance at most.

CRC
~~~

The CRC input is the 24 ones followed by a_0 to a_(A-1), without the ones for
a PBCH job. We place this stream
right-aligned in a 176-bit register, with bit j of the payload number at
stream bit j and the ones at stream bits A to A + 23, and feed it to the CRC
register 16 bits a cycle from the top. The CRC register starts at zero, and
the leading zeros of the stream leave a zero register unchanged, so every job
takes the same 11 cycles whatever A is. Payload bits at and above A are masked
out of the stream and never reach c'.

The CRC24C of PDCCH and PBCH, the CRC6 and the CRC11 of UCI all use one CRC
step function of generic width, called with the width, polynomial and input
bits of each.

Interleaving
~~~~~~~~~~~~

c_i sits at bit K - 1 - i of the number {payload, p}, with p the 24 masked CRC
bits. Written as a 164-bit word w = {payload[139:0], p[23:0]}, entry m of the
K = 164 pattern P therefore reads bit 163 - P(m) of w for every K. The entries
that the standard drops for K < 164 (those with P(m) < 164 - K) are exactly
the ones that would read a bit at or above K. So the link step is a fixed
wiring of w, and the interleave step keeps entry m when P(m) + K >= 164 and
packs the kept entries in order of m.

Packing runs from the top of the pattern down, 16 entries a cycle. Each group
is packed within itself, and c' is shifted up by the number kept while the
group enters at bit 0. After 11 groups c'_0 is at bit 0 and c'_(K-1) at bit
K - 1, with zeros above.

PBCH jobs
~~~~~~~~~

A PBCH job leaves hps_dci as a PDCCH job of A 32 at AL 8: the work slot sets
A to 32, the AL code to 3 and the RNTI to 0 as it accepts the job, so the
construction request (K 56, E 864), hps_enc and the E of hps_rm need nothing
of their own. The PBCH fields of the descriptor go on unchanged for the
later units. The payload field holds the scrambled payload (a'_0 ... at bit
31, zero above) once the mask is in, and the field the job came with if a
kill reached the job first. The steps are those of a PDCCH job with one more:

.. list-table::
   :header-rows: 1
   :widths: 16 12 72

   * - step
     - cycles
     - work
   * - check
     - 1
     - the construction request and the mask request are raised at the end
   * - mask
     - 2
     - hps_bch takes the request and answers in the next cycle; the
       scrambled payload is written into the payload field and the CRC stream
   * - CRC, link, interleave
     - 24
     - as for PDCCH
   * - done
     - 1 or more
     - waits for the construction record and a free output register

The payload is a-bar_0 to a-bar_31: the 24 MIB bits, the SFN's 4th to 1st LSB
from SFN4, the half-frame bit, and the SSB index's 6th to 4th bits at L_max
64 or else kssb and two zero bits. It is interleaved by wiring into a', bit
i going to position G(j) as the coding rules place it. G puts the last three
bits at G(11) to G(13) for every L_max, so one wiring serves all three.
hps_bch gives the mask from a', N_ID^cell and L_max (see hps_bch), and the
scrambled word replaces the CRC stream, right-aligned with no ones, so the
CRC24C starts from a zero register over the 32 bits alone. The RNTI of 0
leaves the CRC unmasked in the link step.

c' of a PBCH job is ready 29 cycles after acceptance. The construction of
N = 512 takes longer, so the mask costs no time at the output.

UCI jobs
~~~~~~~~

A UCI job takes these steps:

.. list-table::
   :header-rows: 1
   :widths: 16 12 72

   * - step
     - cycles
     - work
   * - check
     - 1
     - range checks of A, E and W, block sizes registered
   * - size
     - 1
     - K_r + n_PC <= E_r; the construction request is raised at the end
   * - block start
     - 1
     - window count, read start and alignment of the block; CRC and build
       registers cleared
   * - read
     - U + 5
     - U + 1 payload words read, U windows through the CRC and into the
       build register, with U = ceil(A'/C / 64)
   * - CRC
     - 1
     - the CRC written after the last window
   * - align
     - 0 to 14
     - the build register shifted down by the pad, 8 bits or 1 bit a cycle
   * - done
     - 1 or more
     - waits for the construction record and a free output register

A two-block job then starts block 1 in the cycle after block 0 has left for
the output register, so block 1 is built while hps_enc takes block 0. Both
blocks carry the same sizes and the same construction record. A block of
A' / C bits takes at most 38 cycles, 16 windows, 5 cycles of read latency
and pipeline and 14 of alignment.

The sizes follow the coding rules of the specification: two blocks when
A >= 1,013 or when A >= 360 and E >= 1,088, a zero filler bit at the head of
block 0 when a two-block A is odd, CRC11 from A = 20 on, K_r = A'/C + L and
E_r = E / C. Halving is a shift, so no divider is needed.

Payload windows
~~~~~~~~~~~~~~~

The payload entry holds the 1,728-bit payload number with a_0 at bit A - 1.
Seen as the A'-bit number whose top bit is the filler, block 0 is bits A'/2
to A' - 1 and block 1 is bits 0 to A'/2 - 1, each with its first bit at the
top. We read each block in 64-bit windows that end at the block's lowest bit,
from the top word down:

- every word read is masked to the bits below the block's top (A for block 0
  and a single block, A'/2 for block 1), which removes the bits above A, the
  filler position and, for block 1, the bits of block 0
- a window is the 128-bit pair of the last two words shifted down by the
  block's lowest bit modulo 64, so only block 0 of a two-block job needs a
  shift other than zero
- words at or above the top word are not read and count as zero

The CRC register starts at zero, so the zeros above the block in its first
window leave it unchanged, and every window but the first is full payload.
Each window updates the CRC6 and CRC11 registers 64 bits a cycle, and is
written bit-reversed into word t of a 1,088-bit build register, for the t-th
window. The CRC follows in the word after the last window. This places c_i at
build bit i + pad, with pad = 64 U - A'/C, and the align step shifts the pad
out. Build words above the CRC word were cleared at block start, so the bits
from K_r up are zero.

Payload entry
~~~~~~~~~~~~~

A UCI job pulses ``release_valid`` with its entry exactly once, one cycle
after its last beat enters the output register. That is the beat of block 1,
the beat of a single block, or the only beat of a job whose status is not OK,
whether it arrived so, failed the check or was killed during a read. A PDCCH
job never reads and never releases. A reset drops a release in flight, which
is harmless because hps_slot frees every entry in the same reset.

Construction request
~~~~~~~~~~~~~~~~~~~~

The request (PDCCH with K = A + 24 and E = 108 << AL code, or UCI with K_r
and E_r) is raised after the check and held until hps_cons accepts it. A UCI
job sends one request, which serves both blocks. ``rsp_ready`` is high whenever a request is
outstanding, so hps_dci takes the record in the cycle it is offered and never
holds the shared unit. The record is kept in the work slot until the job
leaves.

Special cases
-------------

Descriptor check
~~~~~~~~~~~~~~~~

A PDCCH job that arrives with status OK is marked INVALID in the check cycle
when any of these holds:

- A < 12 or A > 140
- the AL code is above 4
- K = A + 24 > E = 108 AL (only AL 1 with A > 84 can fail)
- CCE + AL > 75

A UCI job is marked INVALID in the size cycle when A is outside 12 to 1,706,
E is odd or outside 18 to 8,192, 4W + E > 8,192 or K_r + n_PC > E_r.

An invalid job sends no construction request and continues as a token. A UE
that is not valid was already marked INVALID by hps_slot. hps_dci checks
nothing of a PBCH job, whose rules hps_slot applies at dispatch.

Tokens
~~~~~~

A job whose status is not OK, on arrival or after the check, does no work and
sends no construction request. It goes to the output register in the cycle
after it was accepted (or after the check), and its bits and construction
record carry no meaning. A UCI token is one beat with ``last`` set. A UCI job
killed after its block 0 has left ends with a block 1 token, so every job
ends with exactly one beat with ``last`` set.

Kill
~~~~

A kill that names the slot of a job in the work slot or the output register
changes an OK status to the kill status at the next clock edge. A job accepted
in the kill cycle is marked as it enters. The work slot then drops its work
and goes straight to the done step. Payload reads in flight are dropped.

A mask request to hps_bch is never withdrawn. A PBCH job killed while its
mask is requested or owed still takes the response and drops it, and
``job_in.ready`` stays low until it has, so a mask always belongs to the
job in hand. This delays the next job by at most two cycles.

If the construction request of the killed job was raised or accepted and its
record not yet taken, hps_dci pulses ``flush`` for one cycle in the cycle after
the kill, with ``req_valid`` and ``rsp_ready`` low. hps_cons drops the request
whether it was pending, in progress or waiting with its record. A kill in the
cycle the record is taken needs no flush.

We decided that the descriptor check sits in hps_dci one cycle after the
job is accepted. A kill that reaches the job in that cycle or the one before
wins over INVALID, as the first status other than OK is the one kept.

Reset
~~~~~

``cbits.valid``, ``cons.req_valid``, ``cons.rsp_ready`` and ``cons.flush``
come from flops and are low from the first reset edge, and so are the
request and ``rsp_ready`` of the mask port. hps_bch shares the reset. ``job_in.ready`` is
high in the idle state, reset included, and hps_slot is reset in the same
cycles, so no job is offered then. A job in hps_dci at reset is lost, and the
first cycle after reset can accept a new one.

Verification
------------

The testbench under ``dv/unit/dci`` runs hps_dci with hps_cons against the C
reference model: ``hps_m_encode_dci`` for c' of PDCCH jobs and for the
construction of PBCH jobs, ``hps_m_bch_cprime`` for c' of PBCH jobs, and
``hps_m_encode_uci`` for the c arrays, sizes and construction of UCI jobs.
It models the payload memory with its two-cycle read and fills every entry
with random bits above A, which must never reach c. The jobs are a directed
list followed by 700 random ones:

- A 12 with E 36, A 19 with E 64, A 13 and 12 with E 208, A 12 with E 8,192
- the segmentation boundaries (A 359, 360 and 361 at E 1,088, A 360 at
  E 1,086, A 1,012 and 1,013), odd A, E/2 odd (A 400, E 1,090), A 1,706 and
  1,705 at E 8,192
- a job ending at the last LLR of the bank, and every INVALID rule
- PBCH jobs at every L_max, v and half-frame bit, with both kssb values below
  L_max 64, the SSB index 63 at L_max 64, N_ID^cell 0 and 1,007, and MIB SFN
  bits never all zero

The random jobs are 35 percent PDCCH, 13 percent PBCH and the rest UCI. A
PBCH beat must also carry A 32, AL code 3, RNTI 0, its PBCH fields unchanged
and the payload field given above. Half of the PBCH jobs that meet a full
output register in their check cycle are killed in the cycle their mask
request goes out, with the output held, so their mask comes back after the
kill, and the test fails if no job was killed so.

The test adds random gaps, backpressure with stalls of up to 60 cycles, LATE
and INVALID tokens, kills timed within a job's stay or at its acceptance, two
resets in mid-traffic and search requests on the second port of hps_cons. It checks every beat in order, the block index
and last flag, one release per UCI job, and fails a job that neither ends nor
is killed within 3,000 cycles. The generate front test under the same folder
runs PDCCH jobs on through hps_enc and hps_rm.

The bound checker ``hps_dci_chk`` holds these assertions:

- valid outputs low from the first reset edge
- ``job_in`` and ``cbits`` held while stalled, only the status allowed to move,
  and only from OK to the status of a kill in the previous cycle
- the construction request held until accepted or flushed, ``flush`` a single
  cycle with ``req_valid`` and ``rsp_ready`` low
- a construction record is taken at once or flushed
- requests only for checked descriptors (36 <= K <= 164 and K <= E for PDCCH,
  K_r + n_PC <= E_r for UCI)
- payload reads and releases only for the entry of the UCI job in hand, reads
  below word 27, one release before the next job is accepted, none for PDCCH
- an OK PDCCH beat has A in range, c' clear from bit K up, K bits in the
  information set, no parity-check bit and 5 <= n <= 9, and is the job's only
  beat
- an OK UCI beat has its bits clear from K_r up, K_r bits in the information
  set, 5 <= n <= 10, a zero filler bit in block 0 and ``last`` on its final
  block, and a beat without ``last`` is followed by block 1 of the same job
- a job is accepted only with no mask requested or owed, a mask request is
  raised only for a PBCH job, and a mask is taken in the cycle it is offered
- a PBCH construction request has K 56 and E 864, and a PBCH beat carries A
  32, AL code 3 and RNTI 0
