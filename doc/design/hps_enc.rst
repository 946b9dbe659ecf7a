hps_enc
=======

hps_enc places c' on the information set and computes d = u G_N, 64 bits of
u a cycle. Like hps_dci it has a work slot and an output register, so it
encodes one job while the previous one waits for hps_rm.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 20 62

   * - port
     - modport
     - use
   * - ``slot_bus``
     - ``hps_slot_if.sink``
     - only ``kill`` is used
   * - ``cbits``
     - ``hps_cbits_if.sink``
     - job, c' and construction record from hps_dci
   * - ``codeword``
     - ``hps_cw_if.source``
     - job, construction record and d (d_0 at bit 0, zero from bit N up)

Normal operation
----------------

The 512 positions of u are handled as eight chunks of 64, chunk j holding
positions 64j to 64j + 63. A job with N <= 64 uses chunk 0 only, a job with
N = 512 all eight. Each chunk goes through three pipeline stages:

- rank inside each group of eight positions, and the group totals
- rank inside the chunk, and the chunk total
- u bits: an information position of rank r takes bit r of the remaining c',
  and the remaining c' then shifts down by the chunk total

The fourth stage applies the six butterfly stages inside the chunk and writes
the chunk into the 512-bit buffer. When the last chunk is written, the output
register takes the buffer with the three cross-chunk stages applied. Chunk c
of d is the XOR of every buffer chunk whose index has all the bits of c set.

We always apply the full 512-point transform. Because u is zero from N up,
positions below N hold u_N G_N and positions from N up stay zero, for N = 32
as well as N = 512.

A job takes N/64 issue cycles (one for N <= 64), four pipeline cycles and one
cycle into the output register, so 13 cycles for N = 512 and 6 for N <= 64.

Special cases
-------------

A token skips the chunk pipeline and reaches the output register in the cycle
after it was accepted. Its codeword carries no meaning.

A kill that names the slot of the job in the work slot or the output register
changes an OK status to the kill status at the next edge, as in hps_dci. A job
killed in the work slot drops the chunks in flight and goes to the output
register as a token.

``codeword.valid`` is low from the first reset edge. ``cbits.ready`` is high
in the idle state, reset included, and hps_dci is reset in the same cycles.

Verification
------------

hps_enc is checked in the generate front testbench (see the hps_rm note),
where every codeword of an OK job is compared with ``hps_m_polar_encode`` as
it leaves. The bound checker ``hps_enc_chk`` holds:

- valid outputs low from the first reset edge
- ``codeword`` held while stalled, the status moving only on a kill
- an OK codeword clear from bit N up
