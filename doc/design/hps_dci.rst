hps_dci
=======

hps_dci is the head of the generate chain. It takes one generate job at a time
from hps_slot, checks the descriptor, attaches the RNTI-masked CRC24C to the
payload and interleaves the result into c'. While it works it asks hps_cons
for the job's construction, so the two overlap, and it hands the job, c' and
the construction record to hps_enc together.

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
   * - ``cons``
     - ``hps_cons_if.client``
     - generate client of hps_cons
   * - ``cbits``
     - ``hps_cbits_if.source``
     - job, c' (c'_0 at bit 0, zero from bit K up) and construction record

Normal operation
----------------

A job goes through these steps in the work slot:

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

The CRC input is the 24 ones followed by a_0 to a_(A-1). We place this stream
right-aligned in a 176-bit register, with bit j of the payload number at
stream bit j and the ones at stream bits A to A + 23, and feed it to the CRC
register 16 bits a cycle from the top. The CRC register starts at zero, and
the leading zeros of the stream leave a zero register unchanged, so every job
takes the same 11 cycles whatever A is. Payload bits at and above A are masked
out of the stream and never reach c'.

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

Construction request
~~~~~~~~~~~~~~~~~~~~

The request (K = A + 24, E = 108 << AL code) is raised after the check and held
until hps_cons accepts it. ``rsp_ready`` is high whenever a request is
outstanding, so hps_dci takes the record in the cycle it is offered and never
holds the shared unit. The record is kept in the work slot until the job
leaves.

Special cases
-------------

Descriptor check
~~~~~~~~~~~~~~~~

A job that arrives with status OK is marked INVALID in the check cycle when
any of these holds:

- A < 12 or A > 140
- the AL code is above 4
- K = A + 24 > E = 108 AL (only AL 1 with A > 84 can fail)
- CCE + AL > 75

An invalid job sends no construction request and continues as a token. A UE
that is not valid was already marked INVALID by hps_slot.

Tokens
~~~~~~

A job whose status is not OK, on arrival or after the check, does no work and
sends no construction request. It goes to the output register in the cycle
after it was accepted (or after the check), and its c' and construction
record carry no meaning.

Kill
~~~~

A kill that names the slot of a job in the work slot or the output register
changes an OK status to the kill status at the next clock edge. A job accepted
in the kill cycle is marked as it enters. The work slot then drops its work
and goes straight to the done step.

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
come from flops and are low from the first reset edge. ``job_in.ready`` is
high in the idle state, reset included, and hps_slot is reset in the same
cycles, so no job is offered then. A job in hps_dci at reset is lost, and the
first cycle after reset can accept a new one.

Verification
------------

hps_dci is checked with the rest of the generate front in the testbench under
``dv/unit/dci``, against the C reference model (see the hps_rm note). The bound
checker ``hps_dci_chk`` holds these assertions:

- valid outputs low from the first reset edge
- ``job_in`` and ``cbits`` held while stalled, only the status allowed to move,
  and only from OK to the status of a kill in the previous cycle
- the construction request held until accepted or flushed, ``flush`` a single
  cycle with ``req_valid`` and ``rsp_ready`` low
- a construction record is taken at once or flushed
- requests only for checked descriptors (36 <= K <= 164, K <= E)
- an OK job on ``cbits`` has A in range, c' clear from bit K up, K bits in the
  information set and 5 <= n <= 9
