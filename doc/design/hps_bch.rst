hps_bch
=======

hps_bch computes the 32-bit scrambling mask of a PBCH payload (TS 38.212,
7.1.2) from N_ID^cell, L_max and the interleaved payload. It reads v from the
payload's own unscrambled SFN bits, the 3rd and 2nd LSB, so it gives the same
mask for an interleaved payload and for its scrambled form. hps_dci holds one
instance for the generate direction, and the search controller can hold
another for the decode direction.

The unit answers every request in the next cycle from a response register.
It can take one request a cycle while the response is taken, although a PBCH
job needs only one mask.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 18 64

   * - port
     - modport
     - use
   * - ``port``
     - ``hps_bch_if.server``
     - request of the interleaved payload (a'_0 at bit 31), N_ID^cell and
       the L_max code, and the response of the mask (s_0 at bit 31)

``req_ready`` is high when the response register is empty or being emptied,
from the second cycle after reset on. ``rsp_valid`` rises in the cycle after
the request was taken and stays up with the mask until ``rsp_ready``.

Normal operation
----------------

The mask bits are c(j + vM), j = 0 to M - 1, laid on the scrambled positions
of the interleaved payload in order. M is 29 for L_max 4 and 8, and 26 for
L_max 64. The Gold sequence starts at index 1,600 + vM, so there are seven
distinct offsets from 1,600 to 1,687.

We keep the two m-sequences as 31-bit states whose bit i is x(n + i). After
a jump to n = 1,600 + vM the low M bits of x1 xor x2 are the M mask bits, so
no stepping is needed after the jump. For each of the eight pairs of L_max
class and v:

- the x1 state at the offset is a constant, since x1 starts at 1
- the x2 state is a constant 31 x 31 matrix times c_init, and c_init =
  N_ID^cell has only its ten low bits set, so each state bit is the parity of
  at most ten cell bits
- the mask is that state placed on the scrambled positions, a fixed wiring

The matrices are built at elaboration by repeated squaring of the one-step
matrix, as in the descrambler of hps_rr. The request then selects one of the
eight masks by the L_max class and v and registers it. At 600 MHz in ASAP7
this is far inside the period (see Timing below).

The unscrambled positions are fixed by G. They take mask 0 and do not
advance j.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - payload bit
     - G index
     - position in the interleaved payload
   * - half-frame bit
     - 10
     - 0
   * - SFN 3rd LSB
     - 7
     - 6
   * - SFN 2nd LSB
     - 8
     - 24
   * - SSB index 6th, 5th, 4th bit (L_max 64 only)
     - 11 to 13
     - 5, 3, 2

v is bit 25 (position 6) times two plus bit 7 (position 24) of the request.
The L_max code 3 is never sent, and the unit treats it as L_max 4 or 8.

In the generate chain
~~~~~~~~~~~~~~~~~~~~~

hps_dci raises its request at the end of the check cycle of a PBCH job, and
the mask comes back two cycles later. The mask adds these two cycles to the
preparation of c', which then takes 29 cycles from acceptance. The
construction of the PBCH code (N = 512) is requested in the same check cycle
and takes longer, so the mask is hidden behind the construction of the job.

Reset
-----

``rsp_valid`` is low from the first reset edge. ``req_ready`` is low in
reset and in the first cycle after it, because the port opens from a flop
that the reset clears, so no request is taken while the unit is in reset. A
response that was owed at reset is lost. The mask register holds data only
and is not reset.

Verification
------------

The testbench under ``dv/unit/bch`` checks every mask against
``hps_m_bch_mask`` of the C model. It sends 4,144 requests: four for every
L_max, v and cell class (N_ID^cell 0, 1,007 and random), then 4,000 random
ones. Random bursts hold the request valid and the response ready for
back-to-back requests, and elsewhere both sides pause at random. Three resets
land while a request waits or a response is owed, and each is followed by a
request in the first cycle after reset. The test fails when an L_max, v and
cell class goes unchecked, when a request is neither answered nor lost to a
reset, and on any assertion of the bound checker.

The bound checker ``hps_bch_chk`` holds these assertions:

- ``rsp_valid`` and ``req_ready`` low in the cycle after a reset cycle
- a waiting request and a waiting response held unchanged
- a response in the cycle after each request, never one that is not owed,
  and at most one owed
- the unscrambled positions of every mask clear, for the L_max of its request

Timing
------

The layout at 600 MHz has 500 cells and 289.5 ps of setup slack at the slow
corner (``make pnr PNR_TOP=hps_bch``, corners by ``make pnr-table``). The
worst path runs from the cell input of the port through the parity tree into
the mask register.
