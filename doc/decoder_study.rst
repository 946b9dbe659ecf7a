List decoder study
==================

Three C models of the list decoder live in ``dv/model``. We used them to
check the decoder rules of the Coding conventions against the accuracy and
early-termination targets, and to set the reset values of the metric-stop
threshold table. Every result in this note comes from ``make study``.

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
     - Rate-0 nodes and single bits, CRC rule at p_0 to p_7
     - optional, thresholds in full-metric units
     - every path's failed flag, full metric, syndrome and K bits
   * - (a), ``hps_m_fscl.c``
     - double, no saturation
     - as the bit-exact model
     - optional, thresholds in LLR units
     - as the bit-exact model
   * - (b), ``hps_m_fscl.c``
     - double, no saturation
     - plain CRC-aided list, no CRC rule
     - none
     - best path whose 24-bit CRC passes under the RNTI

All three use L = 8, min-sum f and penalties of ``|alpha|``. The bit-exact model is
the reference for hps_scl and hps_sort and follows the Coding conventions,
List decoder section. We add the points below, which verification needs.

- ``hps_m_scl_classify`` turns the information bitmap into a list of nodes
  (type, stage, first leaf) in decode order. The decoder only walks that list,
  so Rate-1, REP and SPC nodes need a new node type in the walk and nothing
  else. The bit-exact decoder takes the base set (Rate-0 nodes and single
  bits).
- ``hps_m_sort16`` is the reference selection for the hps_sort testbench.
  Output r is the r-th live candidate by (metric, index). Outputs past the
  live count are not live and carry zeros.
- Checkpoint c is taken just before information bit j_c = (K m_c) >> 4 is
  decided (counting from 0), after every frozen leaf in front of it. A live
  path whose full metric exceeds the threshold fails there, and the decode
  ends if none is left. A threshold of 0xFFFF never fires.
- The result counts the leaves reached: N after a full decode, i + 1 when the
  split at leaf i leaves no path, and the first leaf of information bit j_c
  when checkpoint c does.
- Normalisation follows selections only, so until the first split the full
  metric is path 0's own metric and cannot pass 1,023.
- Decoder (b) takes frozen subtrees whole as Rate-0 nodes. Under min-sum this
  gives the same list and metrics as decoding them leaf by leaf, which the
  quick check confirms on 300 noisy frames.

Channel
-------

We follow the Coding conventions from payload to LLR with the models in
``hps_m_gen.c``, with random payloads, RNTI and n_RNTI 0x4E21, n_ID 301, and
the candidate at CCE 0.

- QPSK at amplitude 8192 and Gaussian noise per component with sigma =
  8192 10^(-SNR/20), so SNR is Es/N0 in dB.
- The bit-exact path rounds x + n and quantizes it unsaturated, as hps_chan
  does, with GAIN = round(4 x 65536 / sigma). The noise then has an
  rms of 4 LLR units. Rate recovery is ``hps_m_rate_recover``.
- The float path uses the unquantized LLR 2 x 8192 (x + n) / sigma^2, rate
  recovery in double, and 10^12 at shortened positions.
- Noise comes from xoshiro256** seeded through splitmix64 from a fixed seed,
  one stream per block of 250 frames, with Box-Muller in double precision. The
  results do not depend on the number of threads.

The noise rms of 4 LLR units is a choice with a large effect at AL 16.
Repetition adds up to four copies of a 6-bit LLR and every g stage can double
a magnitude, so with a larger scale the 8-bit internal LLRs saturate on the
reliable bits and the list loses the information. Below 4 the quantization
step starts to show. At AL 4 the scale hardly matters within the spread of
20,000 frames.

.. list-table:: Bit-exact FER against the noise rms in LLR units, 20,000 frames per entry (make study)
   :header-rows: 1

   * - rms
     - 3
     - 4
     - 5
     - 6
     - 8
     - 10
   * - A 57, AL 4, -3.26 dB
     - 0.98e-2
     - 0.84e-2
     - 0.89e-2
     - 0.88e-2
     - 0.88e-2
     - 0.76e-2
   * - A 39, AL 16, -10.43 dB
     - 0.95e-2
     - 0.89e-2
     - 1.06e-2
     - 1.50e-2
     - 3.36e-2
     - 6.67e-2
   * - same, I and Q clipped to 16 bits first
     - 3.16e-2
     - 1.97e-2
     - 1.98e-2
     - 2.35e-2
     - 3.75e-2
     - 6.59e-2

Accuracy
--------

We took A = 57 at AL 4 (K = 81, N = 512, puncturing) and A = 39 at AL 16
(K = 63, N = 512, repetition). Each SNR point is where decoder (b) gives FER
1e-2, found by bracketing and a fit of log FER and confirmed at 0.01 dB
resolution over 10^5 frames, where (b) gave 1.050e-2 and 1.059e-2. The table
below comes from a second run of 10^5 frames, in which all decoders of a row
saw the same channel draws.

.. list-table:: FER at the FER 1e-2 point of (b), 10^5 frames (make study)
   :header-rows: 1

   * - pair
     - SNR
     - (b)
     - (a)
     - (a) + stop
     - bit-exact
     - bit-exact + stop
     - bit-exact, I and Q clipped to 16 bits
   * - A 57, AL 4
     - -3.26 dB
     - 1.050e-2
     - 0.787e-2
     - 0.793e-2
     - 0.889e-2
     - 0.889e-2
     - 0.892e-2
   * - A 39, AL 16
     - -10.43 dB
     - 1.099e-2
     - 0.907e-2
     - 0.913e-2
     - 1.000e-2
     - 1.000e-2
     - 2.161e-2

- The bit-exact model meets the 1.1e-2 target at both pairs. The CRC rule is
  worth more than the quantization costs. It keeps the correct path through a
  wrong-sign LLR at an unmasked CRC bit, and puts (a) 17% to 25% below (b).
- The last column shows why the quantizer works on the unsaturated noisy
  component. At -10.43 dB sigma is 27,200, so x + n clipped to 16 bits would
  saturate at 1.2 sigma and more than double the FER at AL 16.
- Across the 57 codes of the next section the bit-exact FER at the FER 1e-2
  point of (b) was 0.21e-2 to 1.23e-2. Those points and FERs rest on 10^4
  frames each, about 10%, so they do not test the target code by code.

Metric stop
-----------

The table is indexed by aggregation level and K bin (36 to 63, 64 to 95, 96 to
127, 128 to 164) and holds three thresholds on the full metric. The
checkpoints are m = 7, 12 and 14 sixteenths of K for every cell.

.. list-table:: Reset values of the threshold table, full-metric units, GAIN = round(4 x 65536 / sigma) (make study)
   :header-rows: 1

   * - AL
     - K 36..63
     - K 64..95
     - K 96..127
     - K 128..164
   * - 1
     - 77, 80, 80
     - 38, 41, 41
     - 13, 14, 14
     - 0xFFFF (no such code)
   * - 2
     - 203, 206, 206
     - 142, 146, 147
     - 92, 96, 96
     - 58, 65, 66
   * - 4
     - 497, 500, 500
     - 384, 393, 393
     - 297, 309, 309
     - 256, 263, 263
   * - 8
     - 742, 748, 748
     - 619, 630, 631
     - 495, 515, 516
     - 429, 439, 441
   * - 16
     - 1040, 1048, 1048
     - 901, 916, 916
     - 715, 742, 743
     - 608, 622, 624

We set the table as follows.

- Every cell is represented by three codes: the ends of its K bin and K = 81
  or the middle of the bin. AL 1 reaches K = 108 only.
- Each code runs at its own FER 1e-2 point of (b), found as above with 10^4
  frames at the last point.
- Over 5 x 10^4 signal frames per code we take the correct path's full metric
  at every checkpoint, by decoding with every information bit forced to the
  transmitted one, and whether the bit-exact list decodes the frame without
  the stop. Only frames the list decodes can be lost to the stop.
- Each checkpoint gets a third of a loss budget of 8 x 10^-4. Its threshold
  is the smallest value exceeded by no more than that share of all frames,
  counting only the frames the list decodes. The cell takes the largest
  threshold of its codes.
- The checkpoints minimise the estimated noise-only decode time over all 57
  codes, estimated from 4,000 noise-only frames per code. Two checkpoints
  estimate 0.965 and four 0.960, against 0.961 for three.

The thresholds hold for the quantizer scale above. The metric scales with
GAIN, so a host that programs a different scale, or an operating point other
than the accuracy SNR, must rewrite the table.

Model (a) takes the same checkpoints with thresholds in LLR units, set from
the correct path's metric over all frames.

.. list-table:: Thresholds of model (a), LLR units (make study)
   :header-rows: 1

   * - AL
     - K 36..63
     - K 64..95
     - K 96..127
     - K 128..164
   * - 1
     - 39.9, 40.7, 40.7
     - 30.0, 32.8, 33.1
     - 18.0, 18.7, 18.7
     - none
   * - 2
     - 68.4, 69.9, 70.0
     - 66.7, 69.4, 69.5
     - 55.9, 59.7, 60.6
     - 43.9, 49.9, 50.0
   * - 4
     - 120.2, 121.9, 122.3
     - 121.4, 126.4, 126.8
     - 119.4, 123.7, 123.7
     - 114.2, 117.0, 117.1
   * - 8
     - 135.0, 136.9, 137.1
     - 138.0, 142.4, 142.4
     - 137.9, 143.3, 143.3
     - 137.7, 139.9, 139.9
   * - 16
     - 136.4, 139.4, 139.4
     - 137.8, 143.0, 143.0
     - 139.1, 143.3, 143.3
     - 136.8, 139.9, 140.0

We then counted the signal frames that the list decodes without the stop and
loses with it, on fresh frames at each code's own FER 1e-2 point.

.. list-table:: Signal frames lost to the stop (make study)
   :header-rows: 1

   * - frames
     - bit-exact
     - (a)
   * - 57 codes, 10^4 frames each
     - 1.7e-4 overall, 8e-4 for the worst code (AL 16, K 128)
     - 0.7e-4 overall
   * - A 57, AL 4, 10^5 frames
     - 0
     - 6e-5
   * - A 39, AL 16, 10^5 frames
     - 0
     - 6e-5

Noise-only decode time
----------------------

We measured decode time in cycles of the cost model below, on candidates whose
LLRs are pure noise at the same sigma and GAIN as the code's FER 1e-2 point.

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

A decode that ends is charged every node whose first leaf lies below the
leaves reached. The fast figures keep the decisions of the bit-exact model and
charge the node costs of a decoder with Rate-1, REP and SPC nodes, with a node
charged whole when the decode ends inside it. This assumes that those nodes
reproduce the bit-by-bit list, which holds under min-sum with L - 1 splits for
Rate-1 and L splits for SPC, away from CRC bits.

.. list-table:: Full decode in cycles of the cost model, N = 512 (make study)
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
     - 189
     - 269
     - 326
     - 383
     - 398
     - 434
     - 473
     - 500
     - 551

.. list-table:: Mean noise-only decode time over a full decode, 10^4 frames per code, reset table (make study)
   :header-rows: 1

   * - AL
     - codes
     - bit-exact, mean (worst)
     - bit-exact, fast nodes, mean (worst)
     - (a), mean
     - first unmasked CRC bit
   * - 1
     - 9
     - 0.927 (1.000)
     - 0.899 (1.000)
     - 0.929
     - 0.26 to 0.42
   * - 2
     - 12
     - 0.951 (0.999)
     - 0.964 (1.000)
     - 0.944
     - 0.30 to 0.48
   * - 4
     - 12
     - 0.968 (1.000)
     - 0.993 (1.000)
     - 0.956
     - 0.39 to 0.56
   * - 8
     - 12
     - 0.976 (0.999)
     - 0.996 (1.000)
     - 0.957
     - 0.39 to 0.57
   * - 16
     - 12
     - 0.976 (1.000)
     - 0.996 (1.000)
     - 0.956
     - 0.39 to 0.57

The target of 45% is not met. The mean over all codes is 0.961 with Rate-0
nodes and single bits and 0.973 with the faster nodes, so the stop saves about
4% where 55% was asked for. The last column gives the time at which the first
unmasked CRC bit is decided, in the base cost model.

- The CRC rule never fails a path, because every path has one candidate that
  agrees with its CRC value. The list cannot die on a CRC bit, and without
  the stop every noise-only decode of the 57 codes ran to the end.
- The first unmasked CRC bit comes at 26% to 57% of a full decode, and at 32%
  to 73% with the faster nodes. Evidence from the CRC cannot arrive earlier.
- Before that bit, the list's best metric on noise is not separable from the
  correct path's metric on signal frames at the accuracy SNR. The table below
  shows the two pairs. Before that bit at most 0.1% of noise frames lie above
  the signal's 99.9% point. The share grows only once unmasked CRC bits have
  been decided, because each forced bit charges a noise path ``|alpha|`` half
  the time.

.. list-table:: Correct-path metric on signal frames and best metric on noise, bit-exact full metric after (K m) >> 4 information bits, 25,000 frames each (make study)
   :header-rows: 1

   * - pair
     - m
     - signal, mean
     - signal, 99.9% of decoded frames
     - noise, median
     - noise above the signal 99.9%
   * - A 57, AL 4 (first unmasked CRC bit after 28 bits)
     - 4
     - 236.9
     - 316
     - 258
     - 0.000
   * - 
     - 8
     - 249.4
     - 341
     - 293
     - 0.001
   * - 
     - 12
     - 250.3
     - 344
     - 302
     - 0.035
   * - 
     - 14
     - 250.3
     - 344
     - 367
     - 0.674
   * - A 39, AL 16 (first unmasked CRC bit after 20 bits)
     - 4
     - 672.1
     - 852
     - 743
     - 0.001
   * - 
     - 8
     - 704.0
     - 902
     - 814
     - 0.014
   * - 
     - 12
     - 708.5
     - 911
     - 942
     - 0.672
   * - 
     - 14
     - 708.7
     - 911
     - 942
     - 0.672

The stop works once the table is set for an operating point above the
accuracy SNR, because the correct path's metric falls with SNR while the
noise-only metric at a fixed noise rms does not. With each pair's table set
3 dB above its accuracy point the noise-only time is 0.35 and 0.37.

.. list-table:: Stop set for a higher operating point, pair codes alone, 10^4 noise and signal frames per row (make study)
   :header-rows: 1

   * - pair
     - SNR
     - checkpoints m
     - thresholds
     - noise-only time, base (fast)
     - signal FER, frames lost
   * - A 57, AL 4
     - -3.26 dB
     - 8, 10, 13
     - 346, 346, 351
     - 0.916 (0.957)
     - 0.83e-2, 4
   * - A 57, AL 4
     - -2.26 dB
     - 8, 11, 13
     - 323, 323, 323
     - 0.878 (0.934)
     - 0, 3
   * - A 57, AL 4
     - -1.26 dB
     - 4, 6, 8
     - 271, 275, 279
     - 0.624 (0.668)
     - 0, 4
   * - A 57, AL 4
     - -0.26 dB
     - 1, 2, 4
     - 138, 208, 227
     - 0.346 (0.329)
     - 0, 11
   * - A 39, AL 16
     - -10.43 dB
     - 9, 11, 12
     - 928, 936, 936
     - 0.912 (0.958)
     - 0.87e-2, 2
   * - A 39, AL 16
     - -9.43 dB
     - 6, 11, 12
     - 829, 845, 845
     - 0.817 (0.899)
     - 0.04e-2, 3
   * - A 39, AL 16
     - -8.43 dB
     - 4, 6, 11
     - 718, 738, 745
     - 0.586 (0.635)
     - 0.01e-2, 7
   * - A 39, AL 16
     - -7.43 dB
     - 2, 3, 4
     - 599, 599, 667
     - 0.369 (0.395)
     - 0, 4

The loss counts of this table come from 10^4 frames against a budget of 8
frames, so they are coarse. One row, 3 dB above the A 57 point, lost 11.

Path metric range
-----------------

We decoded A = 57 at AL 16 (K = 81) at its FER 1e-2 point, -9.31 dB, over
5 x 10^4 frames without the stop, at two quantizer scales.

.. list-table:: Metric range at AL 16, K 81, -9.31 dB (make study)
   :header-rows: 1

   * - noise rms
     - FER
     - best full metric above 1,023
     - largest best full metric
     - decoded frames with a clipped path metric
   * - 4
     - 0.72e-2
     - none
     - 836
     - 0 of 49,641
   * - 10
     - 5.85e-2
     - 94% of frames
     - 2,054
     - 5 of 47,075

At a noise rms of 10 a plain 10-bit metric would saturate in nearly every
frame, and even the normalised metric clipped a path in 5 decoded frames. At
the scale we chose no path clipped and the best full metric of this code
stayed below 1,023. The correct path's full metric does pass 1,023 at AL 16
with short payloads. At K = 36 its 99.9% point at the end of the decode is
1,027, and the thresholds of that cell lie above 1,023 as well.

False hits
----------

The CRC rule spends the eight unmasked CRC bits on the search, so every
surviving path passes them and only the sixteen masked bits are left to
reject a wrong path. A noise-only candidate then gives a hit for a given RNTI
with a probability of about 8 x 2^-16, or 1.2 x 10^-4. We measured 49 hits in
570,000 noise-only decodes with the stop (0.86 x 10^-4), somewhat below that
estimate. Decoder (b), which checks all 24 bits at the end, gave one hit in
40,000. A slot of 96 noise-only decodes, each checked against four RNTIs, will
then see a false hit about once in 20 slots at the estimate, or once in 30 at
the measured rate.

Running the study
-----------------

``make study`` runs the whole study on every core (``STUDY_THREADS`` sets the
number of threads). It took 33 minutes on a shared 8-core machine. With ``STUDY_SHORT=1`` the same steps run on a tenth of the frames or
less. ``make study-quick`` runs the same program with ``STUDY_QUICK=1`` in a
few seconds and checks:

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
  below a full decode.

It ends with ``N passed, M failed`` and exits non-zero on a failure.
