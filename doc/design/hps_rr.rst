hps_rr
======

hps_rr rate-recovers one candidate at a time. It takes a decode command from
hps_srch, reads the candidate's E LLRs from the search bank, combines,
descrambles and places them in mother-code order, and writes the N values
into the spare half of a core's channel memory at their deinterleaved
addresses. It then hands the command to that core.

Work is done in beats of four y positions. Beat b covers y positions 4b to
4b + 3 and takes one cycle, so a candidate streams in N/4 cycles. A command
is accepted, set up, streamed and handed off in N/4 + 7 cycles when the core's
spare half is free, which is 39, 71 and 135 cycles for N = 128, 256 and 512.
The next command is accepted in the cycle after the hand-off.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 26 50

   * - port
     - interface and modport
     - use
   * - ``slot_bus``
     - ``hps_slot_if.sink``
     - only ``kill`` is used
   * - ``cmd_in``
     - ``hps_dec_cmd_if.sink``
     - decode commands from hps_srch
   * - ``rd0`` to ``rd3``
     - ``hps_llr_rd_if.master``
     - the four read ports of hps_llrbuf, two cycles from address to data
   * - ``chbuf0``, ``chbuf1``
     - ``hps_chbuf_if.writer``
     - spare halves of the two cores' channel memories
   * - ``core_cmd0``, ``core_cmd1``
     - ``hps_dec_cmd_if.source``
     - hand-off of the command to the core that was written

Operation
---------

The unit has one state machine: idle, setup, choose, stream, drain and offer.

- Idle. ``cmd_in.ready`` is high. The command is registered together with
  its first bank word, 27 cce.
- Setup. The read windows of the four copies are computed from the mode, N
  and E, and the four Gold generators are loaded from c_init.
- Choose. The unit waits until a core's ``spare_free`` is high. When both are
  free it takes the core it did not take last time.
- Stream. One beat is issued a cycle. The data returns two cycles later, is
  combined and written in the cycle after that.
- Drain. The last three beats complete.
- Offer. The command is offered to the chosen core until it is taken.

Rate recovery
-------------

Copy j of beat b covers E-domain positions k = 4b + jN to 4b + jN + 3, and
LLR k of the candidate is bank LLR 108 cce + k. Because 108 cce, N and the
punctured length N - E are all multiples of four, every copy of every beat is
one whole bank word, and copy j reads through port j.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - mode
     - copies read in beat b
     - value of position n = 4b + i
   * - repetition
     - copy j while 4b + jN < E, word 27 cce + b + j N/4
     - the sum of the descrambled copies, clamped to -127..+127
   * - puncturing
     - copy 0 once n >= N - E, word 27 cce + b - (N - E)/4
     - 0 for n < N - E, else the descrambled LLR
   * - shortening
     - copy 0 while n < E, word 27 cce + b
     - the descrambled LLR for n < E, else +127

Repetition occurs only at N = 512. K is at least 36, so n2 = ceil(log2 8K) is
at least 9 and N = 512 for every AL of 4 or more, while E = 108 AL is below N
for AL 1 to 4. Repetition is therefore AL 8 (up to 2 copies) and AL 16 (up to
4 copies), with copy j starting at E-domain position 512 j. The checker
asserts that a repetition command has N = 512. Four copies of +-31 sum to at
most +-124, so the clamp never acts on legal input, but it is built.

A channel LLR is sign-extended to 9 bits and negated where c(k) = 1. Position
n is written to address J(n) = P(i) N/32 + (n mod N/32) with i = floor(32 n /
N), P from ``SUBBLOCK_PATTERN`` in ``hps_rom_pkg``, so the four addresses of a
beat are computed independently for any N from 32 to 512. A copy whose read
port does not return ``data_valid`` two cycles after its address contributes
zero, and the checker asserts that this never happens.

Gold sequence
-------------

``hps_rr_gold`` holds four generators, one per copy. Generator j produces
c(k) for k from 512 j on, four bits a cycle, and advances only in beats where
its copy is read. Each generator keeps the two 31-bit states x1 and x2 of TS
38.211 section 5.2.1. The start of generator j is the state after 1600 + 512 j
steps: x1 is a constant, and x2 is a fixed 31 x 31 matrix over GF(2) applied
to c_init. The matrices are computed at elaboration by repeated squaring of
the one-step matrix, so the 1,600-step advance is one level of 31-input XOR
trees, registered in the setup cycle. Four steps a cycle shift each state by
four and compute the four new bits directly from the old state.

Abort, overrun and reset
------------------------

A kill that names the command's slot returns the unit to idle in the cycle it
is broadcast. Reads already issued are ignored, no further writes are made,
and a command being offered is withdrawn. A command accepted in the kill
cycle is dropped. The partial contents of the spare half are left behind.
They are harmless, because the spare half is used only with a command, and
the next command writes every position below its own N.

Reset returns the state machine to idle and clears the pipeline valid bits.
From the first reset edge the read enables, the write enables and both
``core_cmd`` valids are low, and ``cmd_in.ready`` is high in the idle state.

Decisions
---------

- When both spare halves are free the unit alternates between the cores, so
  a light load uses both.
- The command is withdrawn from ``core_cmd`` without ``ready`` only in the
  cycle after a kill of its slot. A core that takes the command in the kill
  cycle applies the kill itself, as the contract requires of every stage.
- The unit works on one command at a time. Its N/4 + 7 cycles are well under
  a decode on the other buffer, so a second command in flight would not
  shorten a window.

Verification
------------

``dv/checkers/hps_rr_chk.sv`` is bound to the unit. It checks the reset
outputs, that the hand-off is held until taken except after a kill, that only
one core is written and offered at a time, that writes go only to a free
spare half, that every position below N is written exactly once and nothing
at or above N before the hand-off, that every read returns data two cycles
later from the command's bank and the candidate's CCE range, and that
repetition comes with N = 512.

The testbench in ``dv/unit/rr`` has a stand-in LLR buffer with the two-cycle
read latency and two stand-in cores whose spare halves are busy for random
times. At every hand-off it compares all N addresses of the written spare
half with the rate recovery of the C model. Its cases are every AL with A on
both sides of the puncturing and shortening boundary (AL 1 with A = 23 and
24, AL 2 with A = 70 and 71) and the first and last CCE, banks of all +31, all
-31 and random +-31 with repetition over four copies and c_init of 0 and
2^31 - 1, and random runs with backpressure, busy spares and kills. The first
case also checks the N/4 + 32 cycle bound.
