List decoder study
==================

Three C models of the list decoder in ``dv/model`` check the decoder rules of
the Coding conventions against the accuracy and early-termination targets and
set the checkpoints and reset values of the metric-stop threshold table. Two
of them also measure the accuracy of the UCI mode. Every result comes from
``make study`` unless a section names another target.

Models
------

.. list-table::
   :header-rows: 1
   :widths: 16 24 20 20 20

   * - model
     - arithmetic
     - nodes and CRC
     - metric stop
     - result
   * - bit-exact, ``hps_m_scl.c``
     - 8-bit LLRs, 10-bit path metrics above a 16-bit base
     - Rate-0, REP, Rate-1 and SPC nodes and single bits, CRC rule at p_0 to
       p_7
     - optional, thresholds in full-metric units
     - every path's failed flag, full metric, syndrome and K bits
   * - (a), ``hps_m_fscl.c``
     - double, no saturation
     - Rate-0 nodes and single bits, CRC rule at p_0 to p_7
     - none
     - as the bit-exact model
   * - (b), ``hps_m_fscl.c``
     - double, no saturation
     - plain CRC-aided list, no CRC rule
     - none
     - best path whose 24-bit CRC passes under the RNTI

All three use L = 8, min-sum f and penalties of ``|alpha|``. The bit-exact
model is the reference for hps_scl and hps_sort and follows the Coding
conventions, List decoder section, with these points:

- ``hps_m_scl_classify`` turns the information bitmap into a list of nodes
  (type, stage, first leaf) in decode order, and the decoder only walks that
  list. The base set (Rate-0 nodes and single bits) is kept for the cost
  model and for model (a).
- ``hps_m_sort16`` is the reference selection for the hps_sort testbench.
  Output r is the r-th live candidate by (metric, index). Outputs past the
  live count are not live and carry zeros.
- Checkpoint c is taken at the start of the node that decides information
  bit j_c = (K m_c) >> 4 (counting from 0). A live path whose full metric
  exceeds the threshold fails there, and the decode ends if none is left. A
  threshold of 0xFFFF never fires.
- The result counts the leaves reached: N after a full decode, the end of
  the node after which no path is live, or the first leaf of the checkpoint's
  node when the stop ends the decode.
- Every metric update (a selection, a Rate-0 node, an SPC parity correction)
  moves the least live metric into the base, so a full metric saturates
  only where a path trails the least live path by more than 1,023. The
  result counts these clipped differences.
- Decoder (b) takes frozen subtrees whole as Rate-0 nodes, which under
  min-sum gives the same list and metrics as decoding them leaf by leaf.

Channel
-------

From payload to LLR as the Coding conventions, with the models in
``hps_m_gen.c``: random payloads, RNTI and n_RNTI 0x4E21, n_ID 301, the
candidate at CCE 0.

- QPSK at amplitude 8192 and Gaussian noise per component with sigma =
  8192 10^(-SNR/20), so SNR is Es/N0 in dB.
- The bit-exact path rounds x + n and quantizes it unsaturated, as hps_chan
  does, with GAIN = round(4 x 65536 / sigma). The noise then has an
  rms of 4 LLR units. Rate recovery is ``hps_m_rate_recover``.
- The float path uses the unquantized LLR 2 x 8192 (x + n) / sigma^2, rate
  recovery in double, and 10^12 at shortened positions.
- Noise comes from xoshiro256** seeded through splitmix64 from a fixed seed,
  one stream per block of 250 frames, with Box-Muller in double precision,
  so results do not depend on the number of threads.

The noise is kept at 4 LLR units rms. The bit-exact FER hardly depends on the
scale between 3 and 8, but clipping I and Q to 16 bits before the quantizer
doubles it at AL 16.

.. list-table:: Bit-exact FER against the noise rms in LLR units, 20,000 frames per entry
   :header-rows: 1

   * - rms
     - 3
     - 4
     - 5
     - 6
     - 8
     - 10
   * - A 57, AL 4, -3.26 dB
     - 1.03e-2
     - 0.90e-2
     - 0.93e-2
     - 0.95e-2
     - 0.92e-2
     - 0.80e-2
   * - A 39, AL 16, -10.44 dB
     - 1.00e-2
     - 0.89e-2
     - 0.83e-2
     - 0.97e-2
     - 0.93e-2
     - 1.19e-2
   * - A 39, AL 16, I and Q clipped to 16 bits first
     - 3.31e-2
     - 2.04e-2
     - 1.95e-2
     - 2.14e-2
     - 2.19e-2
     - 2.14e-2

Accuracy
--------

Two pairs: A = 57 at AL 4 (K = 81, N = 512, puncturing) and A = 39 at AL 16
(K = 63, N = 512, repetition). Each SNR point is where decoder (b) gives FER
1e-2, found by bracketing and a fit of log FER at 0.01 dB resolution with
10^5 frames at the last point: -3.26 dB and -10.43 or -10.44 dB depending on
the draw, good to about 0.02 dB. All decoders of a row saw the same channel
draws.

.. list-table:: FER at the FER 1e-2 point of (b), 10^5 frames
   :header-rows: 1

   * - pair
     - SNR
     - (b)
     - (a)
     - bit-exact
     - bit-exact + stop
     - bit-exact, I and Q clipped to 16 bits
   * - A 57, AL 4
     - -3.26 dB
     - 1.041e-2
     - 0.807e-2
     - 0.921e-2
     - 0.921e-2
     - 0.927e-2
   * - A 39, AL 16
     - -10.44 dB
     - 1.068e-2
     - 0.851e-2
     - 0.900e-2
     - 0.900e-2
     - 2.136e-2

- The bit-exact model meets the model target of 1.1e-2 at both pairs, with
  and without the reset threshold table. The stop lost none of the
  2 x 10^5 frames.
- The CRC rule (a wrong-sign LLR at an unmasked CRC bit no longer loses the
  correct path) puts (a) about 20% below (b), more than quantization and the
  node rules cost.
- The quantizer works on the unsaturated noisy component. At -10.44 dB sigma
  is 27,200, and x + n clipped to 16 bits would saturate at 1.2 sigma.
- Across the 57 codes of the next section the bit-exact FER at the FER 1e-2
  point of (b) was 0.24e-2 to 1.24e-2 (points from 5,000 frames, FERs from
  25,000, so not a test of the target code by code).

Metric stop
-----------

The table is indexed by aggregation level and K bin (36 to 63, 64 to 95, 96 to
127, 128 to 164) and holds three thresholds on the full metric. The
checkpoints are m = 3, 4 and 6 sixteenths of K for every cell.

.. list-table:: Reset values of the threshold table, full-metric units, GAIN = round(4 x 65536 / sigma)
   :header-rows: 1

   * - AL
     - K 36..63
     - K 64..95
     - K 96..127
     - K 128..164
   * - 1
     - 50, 69, 69
     - 35, 36, 36
     - 12, 13, 13
     - 0xFFFF (no such code)
   * - 2
     - 159, 174, 191
     - 121, 125, 133
     - 75, 76, 76
     - 54, 56, 57
   * - 4
     - 427, 451, 471
     - 309, 365, 379
     - 259, 259, 297
     - 216, 229, 250
   * - 8
     - 658, 681, 710
     - 509, 590, 613
     - 438, 438, 490
     - 370, 388, 415
   * - 16
     - 943, 968, 1,007
     - 743, 872, 897
     - 633, 633, 705
     - 529, 552, 596

Method:

- Every cell is represented by three codes: the ends of its K bin and K = 81
  or the middle of the bin. AL 1 reaches K = 108 only.
- Each code runs at its own FER 1e-2 point of (b), found as above with 5,000
  frames at the last point.
- Over 25,000 signal frames per code we take the correct path's full metric
  at every checkpoint, by decoding with every information bit forced to the
  transmitted one, and whether the bit-exact list decodes the frame without
  the stop. Only frames the list decodes can be lost to the stop.
- Each checkpoint gets a third of a loss budget of 8 x 10^-4. Its threshold
  is the smallest value exceeded by no more than that share of all frames,
  counting only the frames the list decodes. The cell takes the largest
  threshold of its codes.
- The checkpoints are fixed sixteenths in the decoder, so one set serves
  the reset table and every table the host writes. At the accuracy point
  every set gives nearly the same noise-only time (best m = 5, 9, 14: 0.917
  over the 57 codes). Of the sets within 0.005 of the best, m = 3, 4, 6 is
  fastest for the worse pair with a table set 3 dB above the accuracy point:
  0.919 at the accuracy point, 0.352 and 0.391 for the two pairs 3 dB above
  it (m = 7, 12, 14: 0.632 and 0.641).

The thresholds hold for this quantizer scale. The metric scales with GAIN,
so a host that programs another scale or operating point must rewrite the
table. On fresh frames at each code's own FER 1e-2 point, 5,000 per code, the
stop lost 1.5 x 10^-4 of the signal frames overall; the worst code, AL 2 with
K = 36, lost 5 frames (10^-3), within the spread of a budget of 4 frames.

Noise-only decode time
----------------------

Decode time in cycles of the cost model below, on candidates whose LLRs are
pure noise at the sigma and GAIN of the code's FER 1e-2 point. The decisions
come from the bit-exact model, and each node it enters is charged whole.

.. list-table:: Cost model
   :header-rows: 1
   :widths: 40 60

   * - step
     - cycles
   * - decode start and result hand-off
     - 8
   * - f or g stage with 2^s outputs
     - ceil(2^s / 32)
   * - LLRs of a node at stage s
     - f stages n - 1 down to s from the root for the first node, otherwise g
       at stage t, the number of trailing zeros of the first leaf, then f
       stages t - 1 down to s
   * - single information bit
     - its LLRs plus 3 for the sort
   * - Rate-0 node
     - its LLRs plus 1
   * - REP node
     - its LLRs plus 1 plus 3
   * - Rate-1 node of 2^s leaves
     - its LLRs plus ceil(2^s / 32) plus 3 min(7, 2^s)
   * - SPC node of 2^s leaves
     - its LLRs plus ceil(2^s / 32) plus 3 min(8, 2^s)
   * - partial sums, checkpoint compare
     - 0, overlapped with the next node

.. list-table:: Full decode in cycles of the cost model, N = 512
   :header-rows: 1

   * - K
     - 36
     - 52
     - 68
     - 84
     - 100
     - 116
     - 132
     - 148
     - 164
   * - Rate-0 and single bits
     - 323
     - 424
     - 522
     - 629
     - 694
     - 792
     - 872
     - 958
     - 1026
   * - with Rate-1, REP and SPC
     - 206
     - 269
     - 326
     - 386
     - 401
     - 437
     - 476
     - 500
     - 551

.. list-table:: Mean noise-only decode time over a full decode, 5,000 frames per code, reset table
   :header-rows: 1

   * - AL
     - codes
     - with the stop, mean (worst)
     - without the stop, mean
     - first unmasked CRC bit
   * - 1
     - 9
     - 0.769 (0.865)
     - 0.769
     - 0.22 to 0.49
   * - 2
     - 12
     - 0.903 (0.995)
     - 0.903
     - 0.36 to 0.56
   * - 4
     - 12
     - 0.961 (0.997)
     - 0.962
     - 0.47 to 0.70
   * - 8
     - 12
     - 0.962 (0.998)
     - 0.962
     - 0.47 to 0.70
   * - 16
     - 12
     - 0.962 (0.998)
     - 0.962
     - 0.47 to 0.70

The reset table misses the target of 45%: 0.919 over all codes with and
without the stop, 0.940 and 0.925 for the two pairs over 20,000 noise-only
frames each. The last column is the time at which the node of the first
unmasked CRC bit starts.

- The time saved comes from the CRC checks of Rate-1 and SPC nodes, which
  empty the list on noise in 88% of the decodes of both pairs, at the node
  of the last unmasked CRC bits (bits 60 to 64 of 81 for A 57), late in the
  decode. A single bit or REP node never fails a path there, since every
  path has one candidate that agrees with the CRC value.
- Before the unmasked CRC bits, the best metric on noise is not separable
  from the correct path's metric on signal at the accuracy SNR (table
  below), so the stop adds nothing.

.. list-table:: Correct-path metric on signal frames and best metric on noise, bit-exact full metric at the node of information bit (K m) >> 4, 12,500 frames each
   :header-rows: 1

   * - pair
     - m
     - signal, mean
     - signal, 99.9% of decoded frames
     - noise, median
     - noise lists already ended
     - noise above the signal 99.9%
   * - A 57, AL 4 (first unmasked CRC bit is bit 28)
     - 4
     - 234.6
     - 311
     - 255
     - 0.000
     - 0.000
   * -
     - 8
     - 249.4
     - 335
     - 291
     - 0.005
     - 0.008
   * -
     - 12
     - 250.4
     - 340
     - 300
     - 0.036
     - 0.042
   * -
     - 14
     - 250.4
     - 340
     - ended
     - 0.883
     - 0.885
   * - A 39, AL 16 (first unmasked CRC bit is bit 20)
     - 4
     - 673.2
     - 850
     - 744
     - 0.000
     - 0.001
   * -
     - 8
     - 705.0
     - 905
     - 811
     - 0.019
     - 0.025
   * -
     - 12
     - 710.2
     - 920
     - ended
     - 0.886
     - 0.894

Other stop rules
----------------

``STUDY_EXPLORE=1`` searches other placements of three checkpoints (any
sixteenths with any split of the budget, right after unmasked CRC bits, or at
any information bit) at the two pairs. Its last run was made before
normalisation followed every metric update and has not been repeated. No rule
came near 45% (best 0.903 at a FER of 1.6e-2), so the placement rule of the
Coding conventions stays.

Stop set for a higher operating point
-------------------------------------

The correct path's metric falls with SNR while the noise-only metric at a
fixed noise rms does not, so the stop works with a table set above the
accuracy SNR. Each row takes the pair's own thresholds at that point (m = 3,
4, 6, set as for the reset table) and decodes 5,000 noise-only and 5,000
signal frames there and 5,000 signal frames at the accuracy point.

.. list-table:: Pair tables for a higher operating point, m = 3, 4, 6, 5,000 frames per run
   :header-rows: 1

   * - pair
     - SNR
     - thresholds
     - noise-only time
     - FER there, frames lost
     - FER at the accuracy point
   * - A 57, AL 4
     - -3.26 dB
     - 278, 318, 331
     - 0.940
     - 1.18e-2, 0
     - 1.00e-2
   * - A 57, AL 4
     - -2.26 dB
     - 266, 306, 310
     - 0.938
     - 0.10e-2, 2
     - 1.52e-2
   * - A 57, AL 4
     - -1.26 dB
     - 246, 268, 272
     - 0.722
     - 0.04e-2, 2
     - 13.3e-2
   * - A 57, AL 4
     - -0.26 dB
     - 210, 237, 237
     - 0.348
     - 0.02e-2, 1
     - 55.2e-2
   * - A 39, AL 16
     - -10.44 dB
     - 743, 868, 912
     - 0.925
     - 0.86e-2, 4
     - 1.00e-2
   * - A 39, AL 16
     - -9.44 dB
     - 700, 806, 838
     - 0.903
     - 0.08e-2, 4
     - 2.34e-2
   * - A 39, AL 16
     - -8.44 dB
     - 643, 718, 745
     - 0.641
     - 0.02e-2, 1
     - 26.9e-2
   * - A 39, AL 16
     - -7.44 dB
     - 605, 670, 687
     - 0.391
     - 0.04e-2, 2
     - 59.5e-2

A table set 3 dB above the accuracy point meets the 45% target at both pairs
(0.348 and 0.391) and loses 1 and 2 of 5,000 signal frames there, but at the
accuracy point it loses most frames (FER 0.55 and 0.59). No single table
meets both targets at the accuracy SNR.

Path metric range
-----------------

A = 57 at AL 16 (K = 81) at its FER 1e-2 point, -9.33 dB, 5 x 10^4 frames
without the stop, at two quantizer scales.

.. list-table:: Metric range at AL 16, K 81, -9.33 dB
   :header-rows: 1

   * - noise rms
     - FER
     - best full metric above 1,023
     - largest best full metric
     - decoded frames with a clipped difference
   * - 4
     - 0.85e-2
     - none
     - 877
     - 0 of 49,573
   * - 10
     - 0.99e-2
     - 99% of frames
     - 2,099
     - 0 of 49,504

At a noise rms of 10 a plain 10-bit metric would saturate in nearly every
frame; with normalisation after every metric update no path of a decoded
frame trailed the least live path by more than 1,023 at either scale. At the
chosen scale the best full metric of this code stays below 1,023. The
correct path's full metric does pass 1,023 at AL 16 with short payloads: at
K = 36 its 99.9% point at the end of the decode is 1,017, and the last
threshold of that cell is 1,007.

False hits
----------

The CRC rule spends the eight unmasked CRC bits on the search, so only the
sixteen masked bits reject a wrong path: a surviving noise-only list gives a
hit for a given RNTI with probability at most 8 x 2^-16 (1.2 x 10^-4). Most
noise-only lists end at the CRC checks, and 285,000 noise-only decodes with
the reset table gave 7 hits (2.5 x 10^-5). Over the two pairs, 40,000
noise-only frames gave no hit in (b), the bit-exact model or the bit-exact
model with the stop. A slot of 96 noise-only decodes, each checked against
four RNTIs, sees a false hit about once in 100 slots at the measured rate.

Top-level runs
--------------

Two targets repeat the measurements on the RTL through the top level, in
Verilator, with testbench directives that expand into plain commands.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - target
     - run
   * - ``make et``
     - ``noise_search`` slots of each pair, signal candidates at the first
       CCE positions and noise-only candidates (``llr ... noise``, 4 LLR
       steps rms) after them, searched together. et_reset runs 512
       noise-only candidates of A 57 at AL 4 and 501 of A 39 at AL 16 at the
       accuracy points with the reset table, and et_above the same 3 dB
       higher with the pair tables of the previous section. The target
       prints, per code, the mean decode cycles of the noise-only candidates
       over the longest decode of the same code, taken from the core results.
   * - ``make fer``
     - ``fer`` slots of loopback generate jobs at every CCE position with the
       channel unit's noise, each searched blind in the next slot, which
       closes as soon as its reports are in: 2,016 frames of A 57 at AL 4 at
       -3.26 dB and 2,000 of A 39 at AL 16 at -10.43 dB, with the reset
       table. A frame is right when the search reports its RNTI, candidate,
       size and payload. The target fails when a FER is above 1.5e-2.

The CI test ``et`` runs 16 noise-only candidates of A 57 at AL 4 with the
table set 3 dB above the accuracy point and fails unless the stop ends at
least one noise-only decode; like every top-level test it compares every
core result with the bit-exact model.

The RTL figures come from seed 1 in Verilator. The full decode is the longest
decode of a signal candidate of the same code.

.. list-table:: Noise-only decode cycles in the RTL (make et)
   :header-rows: 1

   * - run
     - pair
     - noise-only decodes
     - mean cycles
     - full decode
     - ratio
   * - et_reset, accuracy point, reset table
     - A 57, AL 4
     - 512
     - 511.1
     - 546
     - 0.936
   * - 
     - A 39, AL 16
     - 501
     - 405.6
     - 441
     - 0.920
   * - et_above, 3 dB higher, pair tables
     - A 57, AL 4
     - 512
     - 187.2
     - 546
     - 0.343
   * - 
     - A 39, AL 16
     - 501
     - 170.0
     - 441
     - 0.385

The ratios agree with the cost-model estimates (0.940, 0.925, 0.348 and
0.391): the reset table misses 45% at the accuracy point, and the tables set
3 dB above it meet it there. The stop ended 1,010 of the 1,013 noise-only
decodes of et_above and none of et_reset.

.. list-table:: Frame error rate in the RTL at the FER 1e-2 point of (b), reset table (make fer)
   :header-rows: 1

   * - pair
     - SNR
     - frames
     - frame errors
     - FER
     - target
   * - A 57, AL 4
     - -3.26 dB
     - 2,016
     - 19
     - 0.94e-2
     - met
   * - A 39, AL 16
     - -10.43 dB
     - 2,000
     - 20
     - 1.00e-2
     - met

Every decode of these runs matched the bit-exact model in every path's
failed flag, full metric, syndrome and bits, and every hit in its payload
and metric.

UCI mode
--------

We measure the UCI decode at two (A, E) pairs with the floating-point model
(``hps_m_frate_recover_uci`` and ``hps_m_fscl_decode_uci``, single bits and
Rate-0 nodes) and the bit-exact model (``hps_m_uci_rate_recover`` and
``hps_m_scl_decode_uci``), both with L = 8. ``STUDY_UCI=1`` runs these steps,
and ``make study`` runs them after the PDCCH study.

.. list-table:: UCI pairs
   :header-rows: 1

   * - A
     - E
     - blocks
     - K_r
     - E_r
     - N
     - rate matching
     - CRC
     - n_PC, n_PC^wm
   * - 19
     - 320
     - 1
     - 25
     - 320
     - 256
     - repetition
     - CRC6
     - 3, 1
   * - 1,013
     - 1,728
     - 2, filler bit in block 0
     - 518
     - 864
     - 1,024
     - shortening
     - CRC11
     - 0, 0

- A 19 is the largest payload with CRC6 and parity-check bits, and at E 320
  every parity-check rule is used (E_r - K_r + 3 is 298) while 64 of the
  256 coded bits are sent twice, so rate recovery accumulates.
- A 1,013 is the smallest payload that is split at any E and is odd, so
  block 0 carries the filler bit, and at E 1,728 each block is shortened from
  N = 1,024 to 864 bits at a code rate of 0.6.

The channel is that of the PDCCH study with one change: the noise comes from
the model of the channel unit (``hps_m_chan_job``), so the SNR moves in
0.01 dB steps and the noise has the fixed-point shape the RTL produces. Its
generator state is drawn from the study's stream for every block of 50 jobs.
The LLRs are placed at W = 0 with GAIN = round(10 x 65536 / sigma), a finer
step than the PDCCH study's (below), and c_init comes from UCI_RNTI 0x4E21
and UCI_NID 301. A job is wrong when a block fails
its CRC or the payload without the filler bit differs from the one sent.

The SNR point is found as for the PDCCH pairs, from the floating-point
model, with 10^5 jobs at the last point. Both models then decode 10^5 fresh
jobs there on the same channel draws. Intervals are 95% Clopper-Pearson.

.. list-table:: UCI FER at the FER 1e-2 point of the floating-point model, 10^5 jobs per run
   :header-rows: 1

   * - pair
     - SNR
     - float, last search run
     - float
     - bit-exact
     - bit-exact at most 1.1e-2
   * - A 19, E 320
     - -6.68 dB
     - 1.035e-2 (1,035), 0.973e-2 to 1.100e-2
     - 0.950e-2 (950), 0.891e-2 to 1.012e-2
     - 0.945e-2 (945), 0.886e-2 to 1.007e-2
     - met
   * - A 1,013, E 1,728
     - 3.02 dB
     - 0.993e-2 (993), 0.933e-2 to 1.056e-2
     - 1.007e-2 (1,007), 0.946e-2 to 1.071e-2
     - 1.030e-2 (1,030), 0.968e-2 to 1.095e-2
     - met

.. list-table:: Blocks whose CRC passed with a wrong payload, same runs
   :header-rows: 1

   * - pair
     - blocks
     - float
     - bit-exact
   * - A 19, E 320 (CRC6)
     - 10^5
     - 151 (1.51e-3), 1.28e-3 to 1.77e-3
     - 143 (1.43e-3), 1.21e-3 to 1.68e-3
   * - A 1,013, E 1,728 (CRC11)
     - 2 x 10^5
     - 4 (2.0e-5), 0.5e-5 to 5.1e-5
     - 2 (1.0e-5), 0.1e-5 to 3.6e-5

The quantizer step was chosen by ``STUDY_UCI_SCALE=1`` (the last run of
``make study``), which decodes 10^5 jobs per pair at the SNR above with the
floating-point model and with the bit-exact model at six steps, all from one
channel draw per job. Its own draws give the float FER in the first column.

.. list-table:: Bit-exact UCI FER against the noise rms in LLR units, 10^5 jobs on shared draws
   :header-rows: 1

   * - pair
     - float
     - 4
     - 6
     - 8
     - 10
     - 12
     - 16
   * - A 19, E 320, -6.68 dB
     - 1.006e-2
     - 1.043e-2
     - 1.016e-2
     - 1.018e-2
     - 1.020e-2
     - 1.038e-2
     - 1.199e-2
   * - A 1,013, E 1,728, 3.02 dB
     - 0.954e-2
     - 1.134e-2
     - 1.012e-2
     - 0.990e-2
     - 0.991e-2
     - 0.993e-2
     - 1.071e-2

- At 4 steps, the PDCCH study's scale, the segmented pair has 310 jobs
  wrong in the bit-exact model only and 130 in the float model only. The
  quantizer adds noise of 1/12 of a step squared, about 0.02 dB at 4 steps,
  and the curve falls 3 to 4 decades per dB there, so that alone explains
  the excess. At 10 steps the counts are 103 and 66. Above 12 steps the
  6-bit bank clips at 31 and errors rise again.
- Every extra error of the bit-exact model is a correct path dropped from
  the list, at the same leaves where the float model loses it, and no block
  clipped a metric difference. A trial copy of the bit-exact model with
  16-bit LLRs, not kept, decided every job of a 5 x 10^4 run as the model
  does, so the decoder's own widths cost nothing here.
- Scales checked on draws of their own, as in an earlier version of this
  study, spread by about 7 % at 20,000 jobs and hide a 15 % effect.
- With CRC6 about one failed job in seven passes its CRC with a wrong
  payload, which a host must allow for at A 12 to 19. With CRC11 it is 4 in
  2 x 10^5 blocks.

``make fer`` repeats both pairs on the RTL with fer_uci_a19_e320 and
fer_uci_a1013_e1728: 2,000 loopback generate jobs with random payloads
(``ugen`` with ``snr_db`` at the SNR above and GAIN at 10 steps as above, written by the
``ufer`` directive of the command text), each decoded by ``udec`` in the next
slot, 8 jobs a slot at A 19 and 4 at A 1,013. The target takes every command
and decode report from the log and counts a job as right when its status is
OK, every block passed and the payload equals the one of the ``ugen`` command
with the same slot and W. It fails unless every job gave exactly one report
and the FER is at most 1.5e-2.

Running the study
-----------------

``make study`` runs the whole study on every core (``STUDY_THREADS`` sets the
number of threads). The PDCCH part took 29 minutes on two threads of a
shared 8-core machine, the UCI part 16 minutes and the quantizer scale run
15 minutes, each on three threads. On a lightly loaded machine the PDCCH
part takes under 7 minutes on two threads.

The PDCCH part was rerun to its end on the present models and, beside it
with the same seed and two threads, on the study program of the release
models. The two outputs agree line for line (every per-cell point and FER,
the checkpoint tables, the scale run, both pairs and the early-termination
figures), so the PDCCH figures of this note and of the README hold for the
present models.
``STUDY_SHORT=1`` runs the same steps on a tenth of the frames or less,
``STUDY_EXPLORE=1`` the search for other stop rules. ``make study-quick``
(CI) runs the same program with ``STUDY_QUICK=1`` in about a minute and
checks:

- ``hps_m_sort16`` against plain rank counting on 20,000 random sets;
- that every unmasked CRC bit follows the payload bits it covers, for A = 12
  to 140;
- clean frames at every AL and ten values of A decoded right by all three
  models, the bit-exact model and (a) on the same path with metric 0, and
  none lost to the reset table;
- decoder (b) against leaf-by-leaf decoding on 300 noisy frames;
- at both pairs, FER (b) between 0.4e-2 and 2e-2 and bit-exact FER at most
  3.5e-2 over 4,000 frames, no errors 3 dB higher and FER above 0.3 4 dB
  lower, at most 12 frames lost to the stop, and a noise-only decode time
  below a full decode;
- clean UCI jobs of six sizes decoded right by both UCI models;
- at both UCI pairs, float FER between 0.4e-2 and 2e-2 and bit-exact FER at
  most 3.5e-2 over 4,000 (A 19) and 2,000 (A 1,013) jobs, no errors over
  1,000 jobs 3 dB higher and FER above 0.3 over 500 jobs 4 dB lower.

It ends with ``N passed, M failed`` and exits non-zero on a failure.
