hps_rm
======

hps_rm turns the codewords of a job into its E rate-matched, scrambled bits
and hands them to hps_chan as QPSK bit pairs, one pair a cycle. It holds one
job at a time, with up to two codewords in two 1,024-bit buffers, and takes
the next job from hps_enc once the last beat of the current one has been
taken. A PDCCH job has one codeword. A segmented UCI job has two, and block 1
is taken while block 0 is read out. A PBCH job is rate matched as a PDCCH job
of AL 8 (E 864, N 512 with repetition) and differs only in where its Gold
sequence starts.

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
   * - ``codeword``
     - ``hps_cw_if.sink``
     - job, block sizes, construction record and codeword from hps_enc
   * - ``sym``
     - ``hps_sym_if.source``
     - one beat a cycle to hps_chan

Beats
-----

.. list-table::
   :header-rows: 1
   :widths: 22 12 10 56

   * - beat
     - has_symbol
     - last
     - content
   * - pair i of an OK job
     - 1
     - i = E/2 - 1
     - ``bits`` = {f_2i, f_2i+1}, status OK
   * - token
     - 0
     - 1
     - ``bits`` zero, the job's status
   * - closing beat of a killed job
     - 0
     - 1
     - ``bits`` zero, the kill status

An OK job sends exactly E/2 beats (54 for AL 1, 864 for AL 16, up to 4,096
for UCI). Every beat
carries the whole job. The job fields stay the same over all beats of a job
and the status is the one the job had when the beat was formed, so a beat
waiting on ``sym.ready`` never changes.

Normal operation
----------------

After a job is accepted, one prepare cycle loads the Gold registers and the y
index, and pairs then issue one a cycle into a four-stage pipeline:

- y positions n and n + 1 of the two bits, and their Gold bits
- codeword positions J(n) and J(n + 1)
- the 64-bit codeword chunk that holds each position
- the bit itself, XORed with its Gold bit, into the output register

The whole pipeline advances when the output register is empty or its beat is
taken, so backpressure stops it without a skid buffer. The y index starts at
N - E for puncturing and 0 otherwise and steps by two. With repetition it
wraps from N - 2 to 0, and E and N are both even, so the two bits of a pair
never straddle the wrap.

The sub-block interleaver is computed per position: with shift = n - 5,
J(y) = P(y >> shift) << shift | (y mod 2^shift), P from ``hps_rom_pkg``.

The pipeline works on the index k of a bit in the selected sequence e of its
block. The second stage forms y = (k + offset) mod N, with offset N - E_r
for puncturing and 0 otherwise. Because N is a power of two the modulo is a
mask, which also makes repetition wrap. For PDCCH, k runs from 0 to E - 1 in
order, so this is the y walk of the release.

UCI blocks
~~~~~~~~~~

UCI bits leave in the order of the coded-bit interleaver of TS 38.212,
5.4.1.3. Its triangle has side T, the least T with T(T + 1)/2 >= E_r. The
selected bits fill the rows in order, row i holding T - i of them, and are
read column by column. We find T after the job is accepted by a binary
search over a table of the 128 triangle sizes, one bit a cycle, so a UCI job
spends seven cycles in this search before its prepare cycle.

The walk keeps the index k of lane 0, its row length T - i, the rows left
below it in its column and the column. One row down adds T - i to k. A step
leaves the column when no row is left below or the next index reaches E_r,
and then goes to the top of the next column, whose index is the column
number. Two steps are made each cycle, and the four ways to make them (down
and down, down then next column, next column then down, two columns) are
evaluated side by side, so no step waits for the one before.

A count of the bits left in the block ends it. When one bit is left, lane 1
takes bit 0 of block 1 and the walk goes on at row 1 of block 1, so one
symbol carries the last bit of block 0 and the first of block 1. This happens
when E_r is odd. A pair that needs block 1 waits until its codeword has been
taken.

Gold sequence
~~~~~~~~~~~~~

x1 and x2 are 31-bit registers with x(k) at bit 0. The state of x1 after 1,600
steps from its fixed start is a constant. The state of x2 after 1,600 steps is
M c_init, with M the 31 x 31 matrix over GF(2) whose column j is the state
reached from unit state j, and both constants are built at elaboration. The
prepare cycle applies M to c_init from the job's UE snapshot,
(n_RNTI 2^16 + n_ID) mod 2^31 for PDCCH and UCI_RNTI 2^15 + UCI_NID for UCI.
The sequence runs over the whole job, so block 1 of a UCI job goes on where
block 0 ended.

A PBCH job starts at index 1,600 + 864 nu with c_init = N_ID^cell, where nu
is the two LSBs of the SSB index for L_max 4 and its three LSBs otherwise.
nu is latched when the job is accepted. x1 then takes one of eight constant
states, and x2 the product of one of eight jump matrices with the cell. The
cell has ten bits, so each matrix has ten columns (31 x 10 over GF(2)), and
both tables are built at elaboration by stepping the registers. The prepare
cycle selects the matrix by nu, ANDs each column with its cell bit and XORs
the ten columns, which is shallower than the 31-column product of the other
kinds, so a PBCH job keeps the single prepare cycle. Each pair then takes c(2i) from bit 0 and c(2i + 1) from
bit 1 of x1 XOR x2, and both registers step twice.

Throughput
~~~~~~~~~~

A PDCCH or PBCH job occupies hps_rm for E/2 + 6 cycles with ``sym.ready`` high: one
to accept, one to prepare, E/2 issue cycles and four pipeline cycles, and its
last beat must be taken before the next job is accepted. A UCI job adds the
seven search cycles, E/2 + 13 in all, provided block 1 arrives before block 0
has been read out. hps_dci, hps_cons and
hps_enc work on the following jobs meanwhile, so the generate front sends a
slot of jobs at one pair a cycle with 6 cycles between jobs. The testbench
measures this gap on every job of its sweep.

Special cases
-------------

Tokens
~~~~~~

A job whose status is not OK when it reaches the issue step sends one beat
with ``has_symbol`` and ``bits`` clear and ``last`` set, carrying its status.

Kill
~~~~

A kill that names the slot of the OK job in hps_rm, or of a job accepted in
the kill cycle, sets the kill status at the next edge. The pairs already in
the pipeline behind the output register are dropped, and a beat that is in the
output register stays there until taken. The next beat is then the closing
beat, and no more pairs of the job follow.

A job closed early still takes its block 1 from hps_enc, without reading it,
before the next job is accepted.

We decided one exception. When the beat in the output register at the kill is
the job's last pair, that beat ends the job and no closing beat follows,
because the packet is already complete. hps_chan sees the same kill and
decides itself what the job reports.

Reset
~~~~~

``sym.valid`` is low from the first reset edge, and ``codeword.ready`` is high
in the idle state, reset included. A job in hps_rm at reset is lost with its
partial packet.

Verification
------------

The testbench under ``dv/unit/dci`` connects hps_dci, hps_cons, hps_enc and
hps_rm as in hps_top, and drives the second port of hps_cons with the client
model of the hps_cons testbench. Expected values come from
``hps_m_encode_dci`` and ``hps_m_encode_uci`` of the C reference model over
DPI, and ``hps_m_encode_bch`` for PBCH jobs. It checks c' and the
construction at ``cbits``, d at ``codeword`` and
every beat at ``sym`` against f, block by block, plus the job fields, the
status and the framing of every job. The testbench models the UCI payload
memory of the slot sequencer, binds an entry to each UCI job as it is
offered, and checks that each UCI job frees its entry exactly once.

- Sweep: every A from 12 to 140 at every AL with K <= E, back to back with a
  ready sink, which is where the gap between jobs is measured. The test fails
  if a gap reaches 100 cycles.
- Random phase: 400 jobs with random A, AL, CCE, n_ID and n_RNTI, bad
  descriptors of each kind (A out of range, AL code 5 to 7, CCE + AL of 76
  and above), tokens of every status, gaps, 25% backpressure, two resets in
  mid-traffic with the job held on ``job_in`` over the reset, and kills. Kills
  land at random cycles, at scheduled times up to 150 cycles after a job's
  dispatch (so that they meet it in hps_dci, hps_cons and hps_enc), and on
  the cycle where a last pair waits in the output register.
- UCI cases: A 19 with E 64 (parity-check bits that share a residue), the
  parity-check boundary at E 208 (A 12 and 13), A 12 with E 36, the
  segmentation boundaries (A 359 and 360 at E 1,088, E 1,086 at A 360,
  A 1,012 and 1,013), E_r odd with two blocks (E 1,090 and 2,002, and A 1,705
  at E 4,094), the puncturing and shortening boundary at N = 1,024 (A 426 and
  427 at E 1,000), the most repetition (A 12, E 8,192), A 1,706 at E 8,192, a
  job that ends at the last LLR of the bank and one invalid descriptor.
- PBCH jobs back to back with a ready sink: every nu of L_max 4, 8 and 64,
  each with cell 0, cell 1,007 and a random cell, and SSB 63 at L_max 64,
  with random MIB, SFN4, half-frame and k_SSB bits. The gap between jobs is
  measured as in the sweep, and the cycles from the codeword accept to the
  first pair in hps_rm are measured for PDCCH and PBCH jobs. The test fails
  if a PBCH job needs more of them than a PDCCH job, and unless every nu of
  every L_max has been sent whole. Both take 6 cycles and the PBCH gap is 6
  cycles, as for PDCCH (``make test UNIT=gen_front``).
- A quarter of the random phase is UCI jobs, mostly short, a tenth with E up
  to 8,192, 5% with broken descriptors, under the same kills, resets and
  backpressure. A further share of about 11% is PBCH jobs with random fields,
  tokens of every status among them.
- For a job killed in flight the testbench requires that at most one pair is
  taken after the kill, and only if it was waiting in the output register at
  the kill, that the job then ends with a closing beat carrying the kill
  status, and that no closing beat follows a last pair that was waiting. An
  invalid job killed before its check may report either INVALID or the kill
  status.

The bound checker ``hps_rm_chk`` holds:

- valid outputs low from the first reset edge
- ``sym`` held while stalled
- pairs only with status OK, exactly E/2 of them per OK job with ``last`` on
  the final one
- codeword blocks taken in order, block 1 only right after block 0, no new
  job while a job is open, and ``codeword.ready`` high while block 1 is due
- a beat without a pair has ``last`` set, a status other than OK and zero
  ``bits``
- the job fields unchanged between beats of one job
