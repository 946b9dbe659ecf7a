hps_rr
======

hps_rr rate-recovers one decode command at a time. It takes the command from
hps_srch, reads the command's LLRs from the search bank, descrambles them and
places them in mother-code order in the spare half of a core's channel
memory, at their sub-block deinterleaved addresses. It then hands the
command to that core. A PDCCH command is one candidate, and a PBCH command
is one nu hypothesis of a PBCH decode job. A UCI command is one code block,
and the two blocks of a segmented job are two commands that can go to
different cores.

The kinds share the read ports, the Gold generators, the write register
and the hand-off, and differ in how they walk the LLRs:

- A PDCCH candidate is worked in beats of four y positions. Each beat reads
  up to four repetition copies, one per read port, and writes four finished
  values with plain writes. A PBCH hypothesis is worked the same way, as a
  candidate of AL 8 whose LLRs start at bank word W.
- A UCI block is worked in bank order, four LLRs a cycle. Each LLR is added
  into its position with an accumulate write, because its copies can arrive
  any number of cycles apart.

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
   * - ``missing_out``
     - ``hps_missing_if.source``
     - LLRs-missing flag of the command's entry, to hps_srch

Operation
---------

The unit has one state machine.

.. list-table::
   :header-rows: 1
   :widths: 14 14 72

   * - state
     - kinds
     - action
   * - idle
     - all
     - ``cmd_in.ready`` is high. The command is registered, and with it the
       first bank word, 27 cce for PDCCH and W for PBCH.
   * - setup
     - all
     - The Gold generators are loaded from c_init, for PBCH at the start of
       nu. For PDCCH and PBCH the read windows of the four copies are
       computed from the mode, N and E.
   * - search
     - UCI
     - 18 cycles. The interleaver triangle is sized and generator 0 is moved
       to the block's start in the sequence.
   * - choose
     - all
     - The unit waits until a core's ``spare_free`` is high. When both are
       free it takes the core it did not take last time.
   * - clear
     - UCI
     - One clear of the spare half is issued.
   * - fill
     - UCI
     - With shortening, plain writes of +127 are issued for buffer positions
       E_r to N - 1, four a cycle.
   * - stream
     - all
     - One beat or four LLRs are issued a cycle. The data returns two cycles
       later, is combined and written in the cycle after that.
   * - drain
     - all
     - The last writes leave the pipeline.
   * - offer
     - all
     - The command is offered to the chosen core until it is taken.

The clear and the plain writes of a UCI block travel the same three
pipeline stages as its accumulate writes, so the memory sees them in the
order of the write contract of ``hps_chbuf_if``. The command is offered once
its last write has left the unit. The memory's own pipeline has emptied by
the core's first root read, as the memory guarantees.

PDCCH candidates
----------------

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
asserts that a PDCCH repetition command has N = 512. Four copies of +-31 sum
to at most +-124, so the clamp never acts on legal input, but it is built.

A channel LLR is sign-extended to 9 bits and negated where c(k) = 1. Position
n is written to address J(n) = P(i) N/32 + (n mod N/32) with i = floor(32 n /
N), P from ``SUBBLOCK_PATTERN`` in ``hps_rom_pkg``, so the four addresses of a
beat are computed independently for any N from 32 to 1,024. A copy whose read
port does not return ``data_valid`` two cycles after its address contributes
zero, and the checker asserts that this never happens.

PBCH hypotheses
---------------

A PBCH hypothesis carries K 56, E 864 and N 512 with repetition, AL code 3,
c_init = N_ID^cell, its nu (0 to 7) and uci.llr_start = 4W. Its cce field is
ignored. Coded bit i is bank LLR 4W + i, so the command's first bank word is
W instead of 27 cce, and the geometry is that of a PDCCH candidate of AL 8:

- copy 0 reads words W to W + 127 in beats 0 to 127,
- copy 1 reads words W + 128 to W + 215 in beats 0 to 87,
- each position n is the saturated sum of its descrambled copies, written
  to J(n).

W can be any word from 0 to 1,832, which is why the first word is taken
from the command and not from a CCE. Only generators 0 and 1 are read. The
checker asserts that a PBCH command has AL code 3, N 512 with repetition, a
whole-word start, 4W + 864 within the bank and a cell of 1,007 or less.

UCI blocks
----------

Block r of a job holds bank LLRs llr_start to llr_start + E_r - 1, with
llr_start = 4W + r E_r. Block 1 starts inside a word when E_r is not a
multiple of four, so every cycle reads two neighbouring words on ports 0
and 1 and takes the four LLRs that follow the block's offset in the first.
Port 1 is enabled only when a live LLR lies in its word, so a block that ends
at the bank's last LLR reads nothing past it. Ports 2 and 3 are idle.

LLR j of the block is negated where c(r E_r + j) = 1 and sign-extended to
8 bits. Its selected-bit index e comes from the coded-bit interleaver walk,
and its buffer position from the rate-matching mode:

- repetition: y = e masked to N - 1, because N is a power of two
- puncturing: y = e + N - E_r
- shortening: y = e

The LLR is written to address J(y) with an accumulate write on the port of
its lane, so the four LLRs of a cycle are on ports 0 to 3 in bank order. The
memory then adds the copies of a position in exactly the order of the model,
with saturation after every addition, even when two copies fall in one cycle
or in adjacent cycles (A 12, E 36, N 32, where f6 and f8 both land on y1). The
clear leaves every position no LLR reaches at zero, which is the punctured
value. Shortened positions are written with +127 before the first LLR.

Interleaver walk
----------------

The triangle has side T, the least integer with T(T+1)/2 >= E_r, so T <= 128.
Row r holds T - r cells and starts at index s(r) = rT - r(r - 1)/2. The
Z = T(T+1)/2 - E_r cells past E_r are the last cells of the row order. With
u the least integer with u(u+1)/2 >= Z, row R = T - u holds only its first
C_R = u(u+1)/2 - Z cells and later rows are empty. Column c therefore holds

- R + 1 cells for c < C_R,
- R cells for C_R <= c < u,
- T - c cells for c >= u.

The search state finds T and u by binary search over a 7-bit side, seven
cycles each, with a 7 x 8-bit multiply and a compare per cycle. There is no
divide and no table.

The walk keeps the current column c, the cells left in it, the current index
e = s(r) + c and the steps d, 2d - 1, 3d - 3 and 4d - 6 with d = T - r, so the
four lanes of a cycle add a step to e while they stay in the column. Lanes
past the end of the column start at e = c + 1 + s(q) in row q of the next
column, with s(q) for q = 0 to 3 formed from T alone. Every column has four
cells or more up to column T - 4 (R is at least 4 for E_r of 18 or more), so a
cycle reaches two columns ahead only at the narrow end of the triangle,
where the lengths are 3, 2 and 1.

Gold sequence
-------------

``hps_rr_gold`` holds four generators. Each keeps the two 31-bit states x1
and x2 of TS 38.211 section 5.2.1 and steps four bits a cycle, advancing only
in cycles where its copy or block is read. Generator j is loaded with the
state after 1600 + 512 j steps: x1 is a constant, and x2 is a fixed 31 x 31
matrix over GF(2) applied to c_init. The matrices are computed at elaboration
by repeated squaring of the one-step matrix.

A PBCH hypothesis starts at index 1,600 + 864 nu, so generator j of
hypothesis nu is loaded with the state after 1,600 + 864 nu + 512 j steps,
for j = 0 and 1. The unit holds these 16 starts as constants: eight x1
states and eight x2 matrices per generator, selected by nu. Because the cell
fits in ten bits, each x2 matrix has ten columns, so the load is a small
XOR network and a multiplexer in the setup state. The largest offset is
1,600 + 7 x 864 + 512 = 8,160 steps. Generators 2 and 3 keep the PDCCH load,
and a PBCH hypothesis never reads them.

A PDCCH candidate uses generator j for copy j, and so does a PBCH
hypothesis. A UCI block uses generator 0 alone. For block 1, the search state moves it on by E_r steps, one
power-of-two jump a cycle for each set bit of E_r, with jump matrices for
1 to 4,096 steps. The checker asserts that block 1 has E_r of 4,096 or less,
which the segmentation rule ensures.

Cycles
------

From acceptance to hand-off with a free core, a PDCCH candidate takes
N/4 + 7 cycles (39, 71 and 135 cycles for N = 128, 256 and 512). A PBCH
hypothesis takes 135 cycles, as a candidate of N = 512, which hides behind
a decode of about 800 cycles on the other core. The case "PBCH cases" of
the testbench measures it (the line ``PBCH: ... at most 135 cycles``). A UCI block
takes ceil(E_r/4) + 26 cycles with repetition or puncturing, and
ceil((N - E_r)/4) + ceil(E_r/4) + 26 with shortening. The next command is
accepted in the cycle after the hand-off.

We measured these figures with ``make test UNIT=rr SIMS=verilator
COVERAGE=0 BUILD=<folder>``. The case "UCI cycles" of the testbench prints
one line per block.

.. list-table::
   :header-rows: 1
   :widths: 12 12 12 12 20 12

   * - A
     - E
     - E_r
     - N
     - mode
     - cycles
   * - 12
     - 8,192
     - 8,192
     - 256
     - repetition
     - 2,074
   * - 359
     - 8,192
     - 8,192
     - 1,024
     - repetition
     - 2,074
   * - 1,706
     - 8,192
     - 4,096
     - 1,024
     - repetition
     - 1,050 each block
   * - 12
     - 36
     - 36
     - 32
     - repetition
     - 35
   * - 426
     - 1,000
     - 1,000
     - 1,024
     - puncturing
     - 276
   * - 427
     - 1,000
     - 1,000
     - 1,024
     - shortening
     - 282
   * - 300
     - 600
     - 600
     - 1,024
     - shortening
     - 282

The most repetition at E_r 8,192 is N = 256 (A 12). N = 32 needs E_r of 36 or
less, because n1 = ceil(log2 E_r) or one less.

LLRs-missing flag
-----------------

Every read port returns the valid bit of the word it read beside the data,
and a word that is not valid reads as zero LLRs. The unit keeps one flag per
command, cleared in the setup state and set by any returned word whose valid
bit is clear. It is a running OR of the four returned valid bits into one
flop, so the words of a block are never reduced in one cycle.

In the cycle after a core takes the command, ``missing_out`` carries the
command's entry and the flag for one cycle. The last read returns before the
drain ends, so the flag covers every word the command read. For a UCI block
these are the words that hold bank LLRs llr_start to llr_start + E_r - 1, and
for a PDCCH candidate the words of its CCEs. A PBCH hypothesis reads all 216
words W to W + 215, copy 1 from word W + 128. The unit sets the flag for
every kind alike. hps_srch applies it to UCI and PBCH entries, because PDCCH
keeps the rule that a word not valid reads as zero LLRs.

A kill can leave up to two reads in flight. They return before the next
command reaches its setup state, where the flag is cleared, so they never
count for the next command.

Abort, overrun and reset
------------------------

A kill that names the command's slot returns the unit to idle in the cycle it
is broadcast. Reads already issued are ignored, no further writes or clears
are made, and a command being offered is withdrawn. A command accepted in
the kill cycle is dropped. The partial contents of the spare half are left
behind. They are harmless, because the spare half is used only with a
command. The next PDCCH or PBCH command writes every position below its
own N, and the next UCI command clears the half first.

Reset returns the state machine to idle and clears the pipeline valid bits.
From the first reset edge the read enables, the clears, the write enables,
both ``core_cmd`` valids and ``missing_out.valid`` are low, and
``cmd_in.ready`` is high in the idle state.

Decisions
---------

- When both spare halves are free the unit alternates between the cores, so
  a light load and the two blocks of a segmented job use both.
- The command is withdrawn from ``core_cmd`` without ``ready`` only in the
  cycle after a kill of its slot. A core that takes the command in the kill
  cycle applies the kill itself, as the contract requires of every stage.
- The unit works on one command at a time. A UCI block of E_r 8,192 keeps it
  busy for about 2,100 cycles, which overlaps the other core's decode.
- We accumulate in the memory rather than sum copies in the unit. At E_r
  8,192 and N 256 a position has 32 copies, and the copies of one position
  are up to E_r/4 cycles apart in bank order.
- The search state costs 18 cycles a block. It avoids a divide, a square
  root and a table of 128 triangle numbers.

Verification
------------

``dv/checkers/hps_rr_chk.sv`` is bound to the unit. It checks the reset
outputs, that the hand-off is held until taken except after a kill, that only
one core is written and offered at a time, that writes go only to a free
spare half, and that every read returns data two cycles later from the
command's bank. For PDCCH and PBCH it checks that every position below N is written
exactly once with plain writes and nothing at or above N before the hand-off,
and that reads on every port stay in the candidate's CCE range or the
hypothesis's 216 words. It checks that PDCCH repetition comes with N = 512,
that a PBCH hypothesis reads only ports 0 and 1 with copy 1 from word
W + 128 on, and the PBCH command fields given above. For UCI it checks one clear before any write and no write in the
clear cycle, plain writes on distinct positions and before the first
accumulate write, no position at or above N, reads inside the block's words,
and block 1 within reach of the Gold jumps. For the LLRs-missing flag it
checks that no read is in flight while a command is offered, that the flag
follows every hand-off by one cycle with the command's entry, and that it
equals the checker's own OR over the valid bits returned since the command
was accepted.

The testbench in ``dv/unit/rr`` has a stand-in LLR buffer with the two-cycle
read latency, valid bits and zero data for words that are not valid, and two
stand-in cores whose spare halves are busy for random times. Each stand-in channel memory is a model of the write contract of
``hps_chbuf_if``. At every hand-off the testbench compares all N addresses of
the written spare half with the rate recovery of the C model, and for UCI
also checks that the half was cleared after the command was accepted and
nothing at or above N was written. Every hand-off is followed by a flag check
against the reference in ``rr_ref.c``, which sets the flag when any word of
the command's LLR range is not valid. Its cases are:

- PDCCH: every AL with A on both sides of the puncturing and shortening
  boundary (AL 1 with A = 23 and 24, AL 2 with A = 70 and 71) and the first
  and last CCE, banks of all +31, all -31, all -32 and random +-31 with
  repetition over four copies and c_init of 0 and 2^31 - 1, and random runs
  with backpressure, busy spares and kills.
- UCI: A 12 with E 36, block 1 at each offset in a word (E/2 odd gives
  offsets 1 and 3), jobs that end at the bank's last LLR, the most
  repetition, E_r 8,192 at N 1,024, the puncturing and shortening boundary
  at N 1,024 (A 426 and 427 at E 1,000), the segmentation boundaries,
  saturated banks with repetition, and random (A, E, W) over the whole range
  with both blocks of segmented jobs.
- PDCCH and UCI commands back to back, with backpressure, busy spares and
  kills of random slots, and eight random words of the banks not valid.
- PBCH (``+test=pbch``): every nu at cells 0, 1,007 and random and at W 0,
  1,832 and random, back to back with PDCCH candidates of AL 8 and UCI
  blocks between them, each hypothesis with a random cce field. Then all
  eight nu on banks of all +31, all -31, all -32 and random +-31, and two
  random runs of PBCH, PDCCH and UCI commands with backpressure, busy
  spares, kills of random slots and eight random words not valid. The
  expected channel half is ``hps_m_bch_rate_recover`` of the C model.
- Missing words (``+test=missing``): UCI blocks with a word not valid at
  their first, last and a middle word and one with all words valid, a
  two-block job whose shared word is not valid (both blocks flagged), two
  two-block jobs with one block flagged each, and PDCCH candidates flagged
  at their first word, the last word of the second repetition copy and a
  middle word, beside two that are not, and PBCH hypotheses flagged at
  their first word, their last word and a middle word of each copy, beside
  two that are not (one of them at W 1,832). The case also checks the count
  of flags set and clear.

A run fails when a rate-matching mode has no UCI block.
