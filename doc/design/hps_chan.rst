hps_chan
========

hps_chan is the end of the generate chain. It takes QPSK bit pairs from
hps_rm, maps them to 16-bit I and Q, adds Gaussian noise scaled from the
job's SNR, and sends the symbols on ``m_axis_sym``. In loopback it also
quantizes I and Q to 6-bit LLRs and writes them into the fill bank of
hps_llrbuf. Every job, token or not, leaves hps_chan as one generate report.

The datapath is one pipeline of fixed depth that moves as a whole. A beat
enters it when hps_rm offers one and the pipeline advances, and it leaves at
the retire stage, where the symbol goes to a two-entry output buffer and the
LLR word to ``loop_wr``. The pipeline advances whenever the retire stage is
empty or its beat can leave, so backpressure on the symbol stream stalls the
chain back to hps_rm. The decision to advance looks only at registered state
(the fill level of the output buffer), so the chain runs at one symbol a
cycle without a path from ``m_axis_sym_tready`` into the pipeline enables.

Job-level fields do not travel with the beats. A job table of four entries
holds, per job, the fields of the report, the flags, ``GAIN``, the noise
amplitude and the job's status. A beat carries only its bit pair, its
has-symbol and last flags and the index of its job's entry. A job takes an
entry when its first beat enters and frees it when its report has left, so
reports leave in job order straight from the table.

Noise source
------------

The noise source is a fixed-point Box-Muller transform over two xoshiro128++
generators. This section gives every width and rounding step so that a C model
can reproduce the RTL bit for bit. All quantities are integers. ``>>`` is a
right shift that discards the shifted-out bits (floor for the non-negative
values where it is used), and ``lzc_w(v)`` is the number of leading zero bits
of v as a w-bit number.

Generators
~~~~~~~~~~

Two generators, A and B, each hold 128 bits of state as four 32-bit words
s[0] to s[3] and run the xoshiro128++ algorithm. One step returns a 32-bit
output computed from the state before the update::

   out  = rotl32(s[0] + s[3], 7) + s[0]        (mod 2^32)
   t    = s[1] << 9                            (mod 2^32)
   s[2] ^= s[0];  s[3] ^= s[1];  s[1] ^= s[2];  s[0] ^= s[3]
   s[2] ^= t;     s[3] = rotl32(s[3], 11)

The reset loads the state from constants, the eight initial hash words of
SHA-256:

.. list-table::
   :header-rows: 1

   * - generator
     - s[0]
     - s[1]
     - s[2]
     - s[3]
   * - A (radius)
     - 0x6A09E667
     - 0xBB67AE85
     - 0x3C6EF372
     - 0xA54FF53A
   * - B (angle)
     - 0x510E527F
     - 0x9B05688C
     - 0x1F83D9AB
     - 0x5BE0CD19

There is no reseed. The state changes only by a draw and by reset, and it
carries over from one job to the next.

In the RTL the state register of each generator runs one step ahead, so
that a draw can register the first sum of the next output, s[0] + s[3], from
it. Both sums of the output function are kept in halves of 16 bits: the low
half with its carry, and the high half with and without that carry. The
generator registers the halves of the first sum, stage 0 forms those of the
second from them with one select, and stage 1 selects the output, so no
stage holds more than a select and one 16-bit add. Reset loads s[0] of the
seeds and the halves of their sum into the output registers and the state
after one step into the state register, which the RTL derives from the seeds
at elaboration.

A draw steps A and B once each and gives one complex sample. Exactly one draw
is made for every beat that hps_chan accepts from hps_rm with ``has_symbol``
set, whatever the job's flags (noise off, loopback, symbol output) and even
when a kill in the same cycle or later discards that symbol. Token and closing
beats (``has_symbol`` clear) make no draw, and a stalled cycle makes no draw.
Sample number k since reset therefore uses the k-th outputs a_k of A and b_k
of B, and the noise sequence depends only on the number of symbol beats
accepted since reset. Its I noise goes to that beat's I and its Q noise to
that beat's Q.

Radius
~~~~~~

The radius r = sqrt(-2 ln u) uses u = (2a + 1) / 2^33, which is never 0 or 1.
r is unsigned with 13 fraction bits.

::

   v   = 2 a + 1                               33 bits, never zero
   z   = lzc_33(v)                             0..32
   f   = (v << z) mod 2^32                     fraction below the leading one
   i   = f >> 24                               8 bits
   t   = (f >> 8) mod 2^16                     16 bits
   e   = LN_EXP[z] - LN_BASE[i] - ((LN_SLOPE[i] t) >> 16)
                                               -2 ln u, 6.24 bits, 1 <= e < 2^30
   q   = lzc_30(e) >> 1                        0..14
   m   = e << 2q                               30 bits, m >> 28 in 1..3
   j   = m >> 22                               64..255
   tq  = (m >> 6) mod 2^16
   s   = SQRT_BASE[j] + ((SQRT_SLOPE[j] tq) >> 16)
   r   = s >> q                                3.13 bits, r < 2^16

Angle
~~~~~

The angle is theta = (pi/2) (qd + (p + 1/2) / 2^30) with qd = b >> 30 and
p = b mod 2^30. The quarter-wave table is read once at p for the sine and once
at the bitwise complement of p for the cosine. Because of the half-step
offset the complement gives exactly pi/2 minus the angle, so both magnitudes
come from the same interpolation.

::

   sinq(p) = SIN_BASE[p >> 22] + ((SIN_SLOPE[p >> 22] (2 ((p >> 7) mod 2^15) + 1)) >> 16)
   S   = sinq(p)                               0..32768, 1.15 bits
   C   = sinq(p XOR (2^30 - 1))

.. list-table::
   :header-rows: 1

   * - qd
     - I magnitude
     - I sign
     - Q magnitude
     - Q sign
   * - 0
     - C
     - +
     - S
     - +
   * - 1
     - S
     - -
     - C
     - +
   * - 2
     - C
     - -
     - S
     - -
   * - 3
     - S
     - +
     - C
     - -

Standard normal components
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each component is kept as a magnitude with 13 fraction bits and a separate
sign, rounded half up::

   g_I = (r mag_I + 2^14) >> 15                16 bits
   g_Q = (r mag_Q + 2^14) >> 15

Noise amplitude
~~~~~~~~~~~~~~~

The per-component sigma is 8192 10^(-SNR/20) LSBs of the 16-bit I and Q. The
job's SNR is a signed 16-bit count of 0.01 dB. It is clamped to -20.00 dB to
+80.00 dB and split into whole decibels and hundredths, and two table reads
and one multiply give a 16-bit mantissa and a shift::

   x   = clamp(snr, -2000, 8000) + 2000        0..10000
   w   = x / 100                               0..100, whole dB = w - 20
   h   = x - 100 w                             0..99, hundredths
   sm  = (SIGMA_MANT[w] SIGMA_FINE[h]) >> 15   16 bits, 29238..65535
   st  = SIGMA_SHIFT[w]                        12..29

so that sigma is close to sm 2^(13 - st). The RTL forms w as (x 5243) >> 19,
which equals x / 100 for every x from 0 to 10000. The amplitude is computed
once per job when its first beat enters.

Noisy symbol
~~~~~~~~~~~~

For symbol bits (f_2i, f_2i+1) the clean components are
x_I = 8192 (1 - 2 f_2i) and x_Q = 8192 (1 - 2 f_2i+1). For each component
with magnitude g and sign from the table above::

   n   = (g sm + 2^(st - 1)) >> st             20 bits, unsigned
   v   = x + sign n                            22 bits, signed
   y   = clamp(v, -32768, 32767)               sent on m_axis_sym

With ``NOISE_OFF`` set, v = x and the draw is still made.

The noise is Gaussian within the limits of the transform. The radius reaches
sqrt(66 ln 2), about 6.77 sigma. Saturation of y sets in where 8192 plus
6.77 sigma exceeds 32767, so statistical tests of the noise use SNRs of 7.1 dB
and above.

Tables
~~~~~~

The tables are constants in ``hps_chan_rom_pkg``, generated by
``rtl/gen/gen_chan_rom.py``. round(v) is floor(v + 1/2) of the real value. The
generator checks that no entry lies within 10^-4 of a rounding tie, so a
double-precision evaluation of these formulas reproduces every entry. The
package stores the square-root tables at index j - 64 and pads every table to
a power of two with copies of its last entry, so that no read index is
undefined.

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - table
     - index
     - entry
   * - LN_BASE
     - i = 0..255
     - round(2^24 2 ln(1 + i/256))
   * - LN_SLOPE
     - i = 0..255
     - LN_BASE[i + 1] - LN_BASE[i], with LN_BASE[256] from the same formula
       (17 bits)
   * - LN_EXP
     - z = 0..32
     - round(2^24 2 (z + 1) ln 2)
   * - SQRT_BASE
     - j = 64..255
     - round(2^15 sqrt(j / 64))
   * - SQRT_SLOPE
     - j = 64..255
     - SQRT_BASE[j + 1] - SQRT_BASE[j], SQRT_BASE[256] = 65536 (8 bits)
   * - SIN_BASE
     - i = 0..255
     - round(2^15 sin(pi i / 512))
   * - SIN_SLOPE
     - i = 0..255
     - SIN_BASE[i + 1] - SIN_BASE[i], SIN_BASE[256] = 32768 (8 bits)
   * - SIGMA_SHIFT
     - w = 0..100
     - the st for which 8192 10^(-(w - 20)/20) 2^(st - 13) lies in
       [32768, 65536)
   * - SIGMA_MANT
     - w = 0..100
     - round(8192 10^(-(w - 20)/20) 2^(SIGMA_SHIFT[w] - 13))
   * - SIGMA_FINE
     - h = 0..99
     - round(2^15 10^(-h/2000))

Quantizer and loopback words
----------------------------

With ``LOOPBACK`` set each component is quantized from v, ahead of the
saturation of the symbol stream, as the Coding conventions note gives::

   llr = clamp((v GAIN + 2^15) >>> 16, -31, 31)

``GAIN`` is the value taken when the job's first beat entered hps_chan, so a
write to ``GAIN`` applies from the next job whose first beat arrives after
it. The symbol stream still carries y, and only the LLRs see the unclipped
noise.

We split v at bit 16 into a signed high part of 6 bits and an unsigned low
part of 16 bits. The high part is multiplied by ``GAIN`` in one stage, and
the low part in two, by byte of ``GAIN``. Because the split falls on the
quantizer shift, the stage after them adds the high product to the upper 16
bits of the low product, with bit 15 of the low product as the rounding
carry. The result equals the rule exactly.

Symbols pair up into words. Symbol i of the job goes to fill bank word
F + i/2, with the LLRs of I and Q of the even symbol in LLR slots 0 and 1
and those of the odd symbol in slots 2 and 3. The first word F is 27 cce for
PDCCH and the descriptor's W for UCI and PBCH, so bit j of such a job is LLR
4W + j of the bank. A PDCCH job has 54 AL symbols and a PBCH job 432, so
every word is full. The word is
offered on ``loop_wr`` in the cycle its odd symbol retires, straight from the
retire stage, so hps_llrbuf files it under the fill bank of that very cycle.

A UCI job with E/2 odd ends on an even symbol. Its last word is offered in
the cycle that symbol retires, with the two upper LLR slots zero. The job's
words are W to W + ceil(E/4) - 1, and the amplitude pipeline computes that
range for the clear beside the CCE range of PDCCH jobs. A PBCH job takes
E = 864 in that rule, whatever its descriptor's E field holds, so its range
is W to W + 215. Its AL, CCE and E fields are never read.

Symbol stream and reports
-------------------------

.. list-table:: Symbol beat
   :header-rows: 1

   * - field
     - value
   * - ``tdata[15:0]``
     - I, signed
   * - ``tdata[31:16]``
     - Q, signed
   * - ``tuser[7:0]``
     - job sequence number
   * - ``tuser[8]``
     - truncated, set only on the closing beat of a cut packet
   * - ``tlast``
     - last symbol of the job, or the closing beat

A job with ``SYM_OUT`` set opens its packet with its first symbol. The report
has two beats, ``rpt_header_t`` (is_search 0, hit_count 0, only the TRUNCATED
flag used, KIND from the descriptor) and ``rpt_gen_t``, or ``rpt_ugen_t``
(symbols, A, E and W) for a UCI job, or ``rpt_bgen_t`` (symbols, CELL, LMAX,
SSB and W) for a PBCH job. Its ``symbols`` field counts the symbols of the
job that retired while the job was OK, which is E / 2 for a job that ran to
the end. The count does not depend on ``SYM_OUT`` and ``LOOPBACK``. A report
leaves once the job's last beat has retired and its range clear, if any, has
left, so it may overtake the job's last symbols while they wait in the output
buffer.

Kills and tokens
----------------

A job stops being OK in one of three ways, and hps_chan applies each to every
table entry whose report header has not yet been offered, including the entry
taken in that cycle:

- The kill broadcast names the job's slot in ``kill.gen_slot`` (with
  ``kill.gen_en``).
- A beat arrives from hps_rm with a status other than OK. This covers a kill
  that hps_rm saw before the job's first beat reached hps_chan.
- The current slot is no longer the job's slot while ``slot_loaded`` is high.
  The job is then marked OVERRUN at once, which is the overrun rule applied
  locally. It keeps the job's words out of the next slot's fill bank even if
  the broadcast came later than the slot change.

A status other than OK is never changed, and the first one wins. A header
loaded into the report register in the kill cycle already carries the new
status. Once the header has been offered the status is final, as the Interface
note requires. The effects of a kill are these:

- Symbols of a killed job that are still inside the pipeline are discarded at
  the retire stage. They were drawn and are not counted in ``symbols``.
- A symbol that retired before the kill, or in the kill cycle itself, is
  delivered, whether it waits in the output buffer or not.
- When the job's last beat retires (the closing beat from hps_rm, or the last
  symbol if the kill came after hps_rm had finished), a packet that was opened
  and not yet closed gets one closing beat with ``tlast`` and ``tuser[8]`` set
  and ``tdata`` zero, and the report's TRUNCATED flag is set. A job whose
  packet never opened sends no beat. A job killed after its last symbol
  retired keeps its whole packet, reports the kill status and has TRUNCATED
  clear.
- A loopback job that has written at least one word, counting a word written
  in the kill cycle, raises ``clear_valid`` for its whole word range,
  27 cce to 27 (cce + AL) - 1, or W to W + ceil(E/4) - 1 for UCI, or
  W to W + 215 for PBCH, in the bank of its own slot
  (``clear_bank`` = slot mod 2). This holds also for a job that has finished
  retiring but whose report waits. A kill can hit several such jobs at once,
  so requests collect in a pending mask and one clear leaves per cycle, oldest
  job first. A lone clear appears in the cycle after the kill, and the clear
  of a job always appears before its report header is offered. The clear does
  not wait for the job's beats to drain, so backpressure on the symbol stream
  cannot delay it.

A token (status other than OK at dispatch) reaches hps_chan as a single beat
with ``has_symbol`` clear and ``last`` set. It takes a table entry, makes no
draw, sends no symbol and reports its status with ``symbols`` zero.

Reset clears the job table, the pipeline valid bits, the output buffer, the
report register and the generator state. A packet in progress ends without
``tlast`` and jobs in flight give no report. The first cycle after reset
accepts a beat.

Throughput
----------

The pipeline takes one beat a cycle across job boundaries. The job table
holds four jobs from their first beat until their report has left, so a run
of tokens, which occupy the pipeline for its full depth, passes at about four
jobs per 29 cycles. A PDCCH job of symbols has at least 54 beats, so two entries
already cover the pipeline depth and its report, and the table never stalls
a stream of real jobs. The shortest UCI job has 9 symbols, and four entries
hold such jobs for the 36 cycles of four of them, which covers the pipeline
depth and the report of the first.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - modport or direction
     - use
   * - ``slot_bus``
     - ``hps_slot_if.sink``
     - current slot and ``slot_loaded`` for the overrun check, kill broadcast
   * - ``csr``
     - ``hps_csr_if.chan``
     - ``GAIN``
   * - ``sym``
     - ``hps_sym_if.sink``
     - bit pairs and jobs from hps_rm
   * - ``m_axis_sym_*``
     - out, ``tready`` in
     - symbol stream
   * - ``loop_wr``
     - ``hps_llr_wr_if.source``
     - loopback words and range clears, a low ``ready`` stalls the pipeline
   * - ``rpt``
     - ``hps_rpt_if.source``
     - generate reports

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - stage
     - work
   * - accept
     - beat into stage 0, generators step and register the halves of
       s[0] + s[3] of the next output, halves of the second sum of both
       generators, job entry taken on a first beat
   * - 1
     - generator outputs a and b selected from the halves
   * - 2
     - lzc_33(v), quarter-wave table reads for S and C
   * - 3
     - normalize v, slope products of S and C
   * - 4
     - ln table reads, S and C sums
   * - 5
     - ln slope partial products by byte of the fraction, LN_EXP[z] -
       LN_BASE[i]
   * - 6
     - ln slope product
   * - 7
     - e
   * - 8
     - lzc_30(e)
   * - 9
     - normalize e
   * - 10
     - square-root table reads
   * - 11
     - square-root slope product
   * - 12
     - s
   * - 13
     - r, I and Q magnitudes and signs selected
   * - 14
     - r mag partial products by byte of the magnitude
   * - 15
     - r mag products
   * - 16
     - g_I, g_Q rounded, the job's sm and st read
   * - 17
     - g sm partial products by byte of sm
   * - 18
     - g sm products
   * - 19
     - products shifted right by st - 1
   * - 20
     - n rounded
   * - 21
     - x plus or minus n, the job's ``NOISE_OFF`` read
   * - 22
     - saturation of y to 16 bits, noise-off select of v and y, the job's
       ``GAIN`` read
   * - 23
     - product of the high part of v with ``GAIN``, partial products of the
       low part by byte of ``GAIN``
   * - 24
     - low product
   * - 25
     - high and low products added with the rounding carry
   * - 26
     - LLR clamp, the job's first word read, retire stage
   * - retire
     - symbol to the output buffer, LLR word to ``loop_wr``, report state

Every multiply of two operands wider than a byte is split over two stages:
partial products against the bytes of one operand, then their sum. A 16 x 16
multiply between flops takes about 1.5 ns at the slow corner and misses the
clock in the timing of the whole design.

The amplitude of a job is computed by a separate pipeline of eight stages
started when the job's first beat is accepted, and is written into the job's
entry long before its first beat reaches stage 15.

A job-level field that feeds arithmetic is read from the job table one stage
ahead of its use, into a register of the beat's next stage, so that the
select over the four entries does not sit in front of a multiply or an add.
Such a field is written at allocation (``NOISE_OFF``, ``GAIN``) or by the
amplitude pipeline and does not change while the job's beats are in the
pipeline, so the early read gives the same value.

Verification
------------

The unit testbench in ``dv/unit/chan`` rebuilds the tables from their formulas
in real arithmetic and checks every symbol, loopback word, range clear and
report against that model. It runs with random backpressure on all outputs and
covers tokens, random ``GAIN`` values, SNRs beyond both clamps, loopback jobs
at AL 16 at -10.4 dB and -10 dB with ``GAIN`` near 4 2^16 / sigma, aborts at
random points of a job (also in the cycle of a loopback write, after the last
symbol while the report waits, and in the cycle a header is loaded), overruns
by a slot change ahead of the broadcast, and resets in mid-job followed by a
beat in the first cycle after reset. UCI jobs are mixed into the random and
abort phases, and a directed phase runs E of 18, 20, 1,086, 1,088, 8,190 and
8,192 from W = 0, at the end of the bank and at a random W, so that both the
full and the partial last word are written, then a UCI token and a UCI job
right behind a PDCCH job. A last phase aborts or overruns single UCI jobs at
random points, including their last symbols. PBCH jobs, whose PDCCH and UCI
fields the testbench fills at random, are mixed into the random and abort
phases too. A directed phase runs them from W = 0, from W = 1,832 (the range
ends at the bank's last LLR) and from random words, among UCI and PDCCH
jobs and with a PBCH token, and a final phase aborts or overruns single PBCH
jobs, the first four at W = 1,832 after their eighth word, so that both
kinds of clear reach the bank's last word. The testbench fails if no PBCH
clear of either status and none that ends at the last word was seen. The expected status of every
job follows
from whether its header was offered before the kill, and every clear is
checked for its range, bank and cycle. In the two low-SNR jobs about a fifth
of the LLRs would change if y were quantized instead of v, and the testbench
fails if fewer than a tenth would.

With ``+noise_file`` the testbench first draws 100,224 samples at each of 8,
12, 20 and 30 dB, starting from reset, so the file is the same for every seed
and simulator. ``dv/py/test_noise.py`` checks each SNR. The variance ratios
are 0.994, 1.004, 0.998 and 1.003, and the D'Agostino-Pearson and
Kolmogorov-Smirnov p-values are all above 0.1.

Decisions
---------

- One draw per symbol beat, not per cycle, so a C model needs only the count
  of accepted symbol beats and not the stall pattern.
- u = (2a + 1) / 2^33 needs no adder and excludes 0 and 1. The half-step angle
  offset makes the cosine an exact mirror of the sine.
- The SNR is clamped to -20 dB and +80 dB. Below -20 dB the 16-bit symbols are
  saturated anyway, and above +80 dB sigma is under one LSB.
- ``GAIN`` is sampled per job, so one job is never quantized with two gains.
- The quantizer takes v rather than y. Near the accuracy point of AL 16 the
  16-bit clamp cuts the noise at about 1.2 sigma, and clipped LLRs would
  raise the decoder's frame error rate.
- The 22 x 16 bit product is formed from a 6 x 17 product of the high part
  and two 16 x 8 partial products of the low part, so that no multiply is
  wider than 16 x 8 beside a 6-bit operand, and each stage after them holds
  one add, as 600 MHz requires.
- A packet that never opened is not closed.
- A finished loopback job that is killed before its report is offered also
  clears its words, so no search can find the codeword of a job reported as
  aborted or overrun.
- A job is overrun locally when the slot moves on, so that its loopback words
  cannot reach the next fill bank whatever the broadcast's latency.
- ``hps_llr_wr_if`` carries ``clear_bank``, because an overrun job's words lie
  in the bank of the slot that just ended, which is no longer the fill bank
  when the overrun arrives.
