hps_enc
=======

hps_enc places c' on the information set and computes d = u G_N, 64 bits of
u a cycle. For UCI it also sets the parity-check bits of u. It encodes one
code block per beat of ``cbits``, so a segmented UCI job passes as two beats.
Like hps_dci it has a work slot and an output register, so it encodes one
block while the previous one waits for hps_rm.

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
     - job, block sizes, block index, c' and construction record from hps_dci
   * - ``codeword``
     - ``hps_cw_if.source``
     - the same job fields and d (d_0 at bit 0, zero from bit N up)

Normal operation
----------------

The 1,024 positions of u are handled as 16 chunks of 64, chunk j holding
positions 64j to 64j + 63. A block with N <= 64 uses chunk 0 only, a block
with N = 1,024 all 16. Each chunk goes through three pipeline stages:

- rank inside each group of eight positions, and the group totals
- rank inside the chunk, and the chunk total
- u bits: an information position of rank r takes bit r of the remaining c',
  and the remaining c' then shifts down by the chunk total

The fourth stage adds the parity-check bits, applies the six butterfly stages
inside the chunk and writes the chunk into the 1,024-bit buffer. When the last
chunk is written, the output register takes the buffer with the four
cross-chunk stages applied. Chunk c of d is the XOR of every buffer chunk
whose index has all the bits of c set.

We always apply the full 1,024-point transform. Because u is zero from N up,
positions below N hold u_N G_N and positions from N up stay zero, for N = 32
as well as N = 1,024.

A block takes N/64 issue cycles (one for N <= 64), four pipeline cycles and
one cycle into the output register, so 21 cycles for N = 1,024, 13 for
N = 512 and 6 for N <= 64. PDCCH jobs take the same cycles as before the UCI
mode was added.

Parity-check bits
~~~~~~~~~~~~~~~~~

The parity-check register of TS 38.212, 5.3.1.2 is fed by information bits
only, and a parity-check bit is read out and never fed back. So the bit at
position n is the XOR of the information bits u_m with m < n and
m = n mod 5. We keep five running XORs, one per residue relative to the chunk
base. Inside a chunk, the bit at position p takes the running XOR of residue
p mod 5 and the XOR of the chunk's information bits below p with the same
residue. Because 64 = 4 mod 5, the five running XORs rotate by one place from
one chunk to the next. The ``pc`` mask of the construction record marks the
positions, and PDCCH records have it clear.

Special cases
-------------

The block fields (``blk``, ``block``, ``last``) pass from ``cbits`` to
``codeword`` unchanged. The two blocks of a segmented job are encoded one
after the other with the same construction record.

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
where every codeword of an OK job is compared with the C model as it leaves,
``hps_m_encode_dci`` for PDCCH and ``hps_m_encode_uci`` for UCI. For every
UCI block the testbench also inverts the RTL codeword and checks each
parity-check bit of u against the XOR of the earlier information bits with
its residue, and every frozen bit against zero. The directed case A 19,
E 64 (N 64, parity-check positions 42, 44 and 49) has a_3 and a_6 different.

The bound checker ``hps_enc_chk`` holds:

- valid outputs low from the first reset edge
- ``codeword`` held while stalled, the status moving only on a kill
- an OK codeword clear from bit N up
- information and parity-check masks disjoint on an OK input
- a PDCCH codeword as a single block 0 with ``last`` set and no parity-check
  positions
- block 1 only right after a block 0 without ``last``
