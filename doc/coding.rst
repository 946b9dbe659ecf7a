Coding conventions
==================

This note fixes every bit order and rounding rule that the generate chain, the
rate recovery and the decoder share, so that the RTL and the C reference model
agree bit for bit. Citations are to TS 38.211 and TS 38.212.

Payload and CRC
---------------

- A DCI payload of A bits (12 to 140) is held as an unsigned number. Payload
  bit a_0, the first into the CRC, is its most significant bit (bit A - 1).
  K = A + 24.
- The CRC is gCRC24C (TS 38.212 section 5.1), computed over 24 ones followed
  by a_0 to a_(A-1). The ones are not transmitted. The CRC bits p_0 to p_23
  follow the payload, p_0 being the most significant bit of the remainder.
- The 16-bit RNTI is XORed onto p_8 to p_23, RNTI bit 15 onto p_8. We call
  p_0 to p_7 the unmasked CRC bits.
- c = (a_0, ..., a_(A-1), p_0, ..., p_23). CRC interleaving (TS 38.212 section
  5.3.1.1, K_max = 164) gives c'_k = c_Pi(k), with Pi taken from the 164-entry
  pattern for K = 164 by keeping the entries at or above 164 - K and
  subtracting 164 - K.
- The syndrome of a decoded path recomputes the CRC over 24 ones and the
  decoded payload and XORs it with the decoded p_0 to p_23. As a number it is
  s = sum of s_i 2^(23 - i). A path is a hit for RNTI r when s[23:16] = 0 and
  s[15:0] = r.

Code construction
-----------------

We follow TS 38.212 sections 5.3.1 and 5.4.1 with n_max = 9, n_min = 5,
R_min = 1/8 and no parity-check bits.

- n1 = ceil(log2 E) - 1 when 8 E <= 9 2^(ceil(log2 E) - 1) and 16 K < 9 E,
  otherwise n1 = ceil(log2 E). n2 = ceil(log2 8K).
  n = max(min(n1, n2, 9), 5) and N = 2^n.
- E >= N selects repetition. E < N with 16 K <= 7 E selects puncturing.
  Otherwise shortening is used.
- The sub-block interleaver is J(n) = P(i) N/32 + (n mod N/32) with
  i = floor(32 n / N) and P the 32-entry pattern of TS 38.212 table 5.4.1.1-1.
- Puncturing freezes u positions J(n) for n < N - E and positions 0 to T - 1,
  with T = ceil(3N/4 - E/2) when E >= 3N/4 and T = ceil(9N/16 - E/4)
  otherwise. Shortening freezes J(n) for n >= E.
- The information set is the K most reliable remaining positions below N,
  ranked by the reliability sequence of TS 38.212 table 5.3.1.2-1.
- c'_0 to c'_(K-1) are placed at the information positions in ascending
  order, frozen positions are zero, and d = u G_N.

The reliability sequence, the CRC interleaver pattern and the sub-block
interleaver pattern are held in ``hps_rom_pkg``, generated from the py3gpp
package.

Rate matching, scrambling and mapping
-------------------------------------

- y_n = d_J(n). Repetition gives e_k = y_(k mod N), puncturing
  e_k = y_(k + N - E) and shortening e_k = y_k, for k < E = 108 AL.
- f_k = e_k XOR c(k), where c is the Gold sequence of TS 38.211 section 5.2.1
  with N_c = 1600 and c_init = (n_RNTI 2^16 + n_ID) mod 2^31.
- Symbol i carries (f_2i, f_2i+1) with I = 8192 (1 - 2 f_2i) and
  Q = 8192 (1 - 2 f_2i+1).

Channel LLRs
------------

- The channel unit writes 6-bit signed LLRs from -31 to +31. A stream
  source may also send -32, which rate recovery combines like any other
  value. Positive means bit 0. The LLR of f_2i comes from I of symbol i and the LLR
  of f_2i+1 from Q.
- The quantizer computes clamp((v GAIN + 2^15) >>> 16, -31, 31) for a noisy
  component v and the 16-bit unsigned ``GAIN`` register. v is the clean
  component plus its noise before the 16-bit saturation of the symbol
  stream (22 bits signed), so clipping of the symbol stream at low SNR never
  reaches the LLRs. The reset value 0x00F8 maps 8192 to 31. For runs near
  the accuracy point the host sets ``GAIN`` to about 4 2^16 / sigma, which
  puts the LLR noise at 4 steps rms.
- A candidate (AL, cce) occupies E = 108 AL LLRs starting at bank LLR 108 cce.
  Bank word w holds LLRs 4w to 4w + 3, LLR 4w + j in bits 6j + 5 to 6j.

Rate recovery
-------------

- Internal LLRs are 8-bit signed values from -127 to +127.
- Descrambling negates LLR k when c(k) = 1.
- Repetition sums the copies of position n (at most four, for AL 16 at
  N = 512) and clamps the sum to -127..+127. Puncturing gives Y_n = 0 for
  n < N - E and the LLR of k = n - (N - E) otherwise. Shortening gives the LLR
  of k = n for n < E and +127 for n >= E.
- Y_n is the channel LLR of codeword bit d_J(n), so the decoder's channel
  memory is written at address J(n).

List decoder
------------

Arithmetic
~~~~~~~~~~

- Min-sum SC list decoding with L = 8 over 8-bit LLRs.
  f(a, b) = sign(a) sign(b) min(\|a|, \|b|) with sign(0) = +1, and
  g(a, b, u) = clamp(b + (1 - 2u) a, -127, 127). The hard decision is 0 for
  an LLR of zero or more.
- The node of size 2^s sits at stage s, the root at stage n, and leaves
  u_0 to u_(N-1) at stage 0 in natural order. The left child gets f, the right
  child g with the left child's partial sums, and partial sums combine as
  (beta_left XOR beta_right, beta_right).
- A path metric is a 10-bit difference above a common 16-bit base. The full
  metric of a path is the base plus its metric, saturated at 65535. It is the
  value reported, and it never decreases along a decode.
- At the start only path 0 is live, with metric 0 and base 0.
- Penalties are added without saturation. After every metric update the least
  live metric moves into the base: it is added to the base, which saturates
  at 65535, and subtracted from every live path. A difference above 1023
  saturates at 1023, and no other value does. The updates are:

  * A selection. The sorter ranks the candidate metrics saturated at 1023.
    The saturated metric of rank 0 moves into the base, and every survivor
    keeps its candidate metric before saturation less that amount.
  * A Rate-0 node. Every live path adds the penalty of the whole node, and
    then the least of these sums moves into the base.
  * The parity correction of an SPC node. Every live path adds its parity
    penalty (0 for even parity), and then the least sum moves into the base.

- The least live path thus holds 0 after every update. The one exception is a
  selection in which every live candidate metric is 1023 or more: rank 0 then
  keeps its excess over 1023. Failing paths at a checkpoint or a CRC check is
  no metric update and is not followed by normalisation.
- The base never saturates. The metric of a path within a node is at most
  its discrepancy against the node's inputs (the sum of \|alpha| where the
  path's bits differ from the hard decisions), and clamping g only lowers it.
  Every input is at most 127 in magnitude, so at the root a pair of LLRs r and
  r + N/2 adds at most 127 over both children: min(\|a|, \|b|) on the left
  leaves at most max(\|a|, \|b|) - min(\|a|, \|b|) on the right, and otherwise
  the right child alone sees at most 127. The base never exceeds the full
  metric of the least live path, at most 127 N/2 = 65,024 at N = 1,024. The
  model gives exactly 65,024 for a frozen lower half under pairs of +127 and
  -127.

Nodes
~~~~~

The tree is cut into nodes, visited in leaf order. At leaf i the node is the
largest subtree that starts at i (size 2^s, i a multiple of 2^s) of one of
these kinds, tried from the largest size down:

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - kind
     - leaves
     - sizes
   * - Rate-0
     - all frozen
     - 1 to N
   * - REP
     - all frozen but the last
     - 2 to 32
   * - Rate-1
     - all information
     - 2 to 32
   * - SPC
     - all information but the first
     - 4 to 32

A leaf that starts no such subtree is a single bit. The node's inputs
alpha_0 to alpha_(2^s - 1) are the LLRs of its stage for the path, and its
output is the path's partial sums beta_0 to beta_(2^s - 1) at that stage. The
information bits of a node are its information leaves u = beta G in
ascending leaf order, G being the polar transform of the node's size.

- Rate-0. beta is all zeros. Every live path adds the sum of -alpha_i over
  alpha_i < 0 to its metric, without a selection.
- Single bit. Every live path l offers candidate 2l (bit 0) and 2l + 1
  (bit 1), the one that differs from the hard decision with metric
  m_l + \|alpha|, the other with m_l. One selection.
- REP. Candidate 2l is all zeros with m_l plus the sum of -alpha_i over
  alpha_i < 0; candidate 2l + 1 is all ones with m_l plus the sum of alpha_i
  over alpha_i > 0. One selection.
- Rate-1. Each path takes the hard decisions of its own inputs and orders its
  positions by (\|alpha_i|, i) ascending: position r_0 is the least reliable.
  Then T = min(7, 2^s) forks follow, for t = 0 to T - 1. In fork t every live
  path l offers candidate 2l, which keeps its bits, with m_l, and candidate
  2l + 1, which flips bit r_t, with m_l + \|alpha_(r_t)|. One selection per
  fork. A survivor takes its parent's order, bits and flips.
- SPC. Each path takes the hard decisions and orders its positions as for
  Rate-1. When the parity of the hard decisions is odd, bit r_0 is flipped and
  \|alpha_(r_0)| is added to the metric, without a selection. Then
  T = min(8, 2^s) - 1 forks follow, for t = 1 to T. Candidate 2l keeps the
  bits with m_l. Candidate 2l + 1 flips bits r_t and r_0, with
  m_l + \|alpha_(r_t)| + \|alpha_(r_0)| when bit r_0 currently equals its hard
  decision and m_l + \|alpha_(r_t)| - \|alpha_(r_0)| when it does not. The
  term \|alpha_(r_t)| +- \|alpha_(r_0)| is formed first and then added. It is
  never negative, because r_0 is the least reliable position. One selection
  per fork.

Selection
~~~~~~~~~

- Failed paths offer nothing. Live candidates are ranked by (metric,
  candidate index). Survivor r, for r from 0 to 7, is the r-th of them, and
  path r takes its parent's state and the candidate's choice. With fewer than
  8 live candidates the remaining paths fail.
- When no path is live, the decode ends at once with every path failed.

CRC checks during the decode
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- Each path keeps its information bits in CRC order: the information bit
  with index j, counting information leaves in ascending u order from 0, is
  c'_j and is stored as c_Pi(j).
- The unmasked CRC bits p_0 to p_7 are checked as soon as they are decided.
  The interleaver places every CRC bit after all payload bits it covers, so
  the check value of p_i is fixed by bits decided earlier or in the same node.
- A single bit or a REP node whose information bit is an unmasked CRC bit
  p_i: each live path offers only the candidate whose bit equals the path's
  check value, with the usual metric and its usual index (2l for bit 0,
  2l + 1 for bit 1). The other candidate fails and is never offered. The correct path thus survives a wrong-sign LLR with a penalty.
- A Rate-1 or SPC node that holds unmasked CRC bits: the forks run as above.
  After the node's last selection, every live path whose bits contradict the
  check of any unmasked CRC bit of the node fails. No normalisation follows
  this step.

Metric stop
~~~~~~~~~~~

- A decode carries three checkpoints, each an information bit index j_c and a
  threshold on the full metric. The search controller sets
  j_c = (K m_c) >> 4 with m_c = 3, 4 and 6, and takes the thresholds from
  the threshold table of the job's epoch by aggregation level and K bin
  (36 to 63, 64 to 95, 96 to 127, 128 to 164).
- Checkpoint c is taken at the start of the node that decides information
  bit j_c, after every earlier node and its selections and checks. Every live
  path whose full metric exceeds the threshold fails there. Checkpoints that
  meet at one node are taken together: a path fails when its full metric
  exceeds any of their thresholds. A threshold of 0xFFFF never fires.

Result
~~~~~~

The result gives per path the failed flag, the full metric, the syndrome and
the K decided bits in CRC order, and the decode cycle count. Metric,
syndrome and bits are defined for live paths only. A decode that ends early
reports every path failed. The syndrome recomputes the CRC of the
path's bits as in the Payload and CRC section.

UCI mode
--------

A UCI job follows TS 38.212 section 6.3.1 for PUCCH formats 2, 3 and 4. Its
sizes (C, L, K_r, E_r, n_PC and n_PC^wm) and the INVALID rules are those of
the Interface specification, UCI jobs. The rules below fix what that table
leaves open.

Blocks and CRC
~~~~~~~~~~~~~~

- The payload a_0 to a_(A-1) is bit A - 1 down to bit 0 of the staged
  1,728-bit number, as for DCI.
- With two blocks and A odd, one zero filler bit is placed before a_0, and
  block 0 takes the first A'/2 bits of the padded payload. The filler bit is
  covered by the CRC of block 0 like any payload bit.
- The CRC register starts at zero, and no ones are fed before the payload.
  p_0, the first CRC bit after the payload part, is the most significant bit
  of the remainder. CRC6 divides by D^6 + D^5 + 1 and CRC11 by
  D^11 + D^10 + D^9 + D^5 + 1.
- c_r holds the payload part then the CRC, K_r bits. There is no CRC
  interleaving, so c_0 is the first bit placed.

Code construction
~~~~~~~~~~~~~~~~~

- N, the rate-matching mode and the frozen positions follow the Code
  construction section with n_max = 10 and K = K_r, E = E_r. The parity-check
  bits do not count in K.
- The K_r + n_PC most reliable remaining positions form Q_I. The
  n_PC - n_PC^wm least reliable of them carry parity-check bits. With
  n_PC^wm = 1 the last parity-check bit goes to the position of least
  popcount among the K_r most reliable of Q_I, the more reliable one on a
  tie. The other K_r positions of Q_I carry c in ascending order.
- For example A 19, E 64 gives N 64 with parity-check bits at 42, 44 and 49.

Encoding
~~~~~~~~

- The parity-check bit at position n is the XOR of the information bits u_m
  with m < n and m = n mod 5. It is never fed back, so at A 19, E 64 the bit
  u_49 repeats u_44 and is not their XOR.
- d = u G_N. With shortening, d is zero at every shortened position.

Rate matching, scrambling and mapping of a UCI job
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- Each block is selected as a PDCCH codeword is, with E = E_r.
- The coded-bit interleaver takes the least T with T (T + 1) / 2 >= E_r. Row
  i of the triangle holds T - i bits and starts at selected bit
  i T - i (i - 1) / 2. Output bit k of the block is the k-th existing entry
  read down column 0, then column 1, and so on.
- g is block 0's E_r interleaved bits followed by block 1's. Bit j of g is
  scrambled with c(j) of the Gold sequence from
  c_init = n_RNTI 2^15 + n_ID, so block 1 continues the sequence at E_r.
- QPSK maps bits 2i and 2i + 1 to symbol i as for PDCCH. With E_r odd one
  symbol carries the last bit of block 0 and the first of block 1.

Rate recovery of a UCI block
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- Block r reads bank LLRs 4W + r E_r to 4W + (r + 1) E_r - 1 and negates
  LLR j of the job where c(j) = 1.
- Each LLR goes to its selected-bit index through the interleaver, then to
  its circular-buffer position as for PDCCH.
- Repetition copies are added one at a time in bank order, and the sum is
  clamped to -127..+127 after every addition. A copy that arrives after
  the sum has saturated can therefore pull it back, and the result depends on
  the order. A saturated sum of +127 followed by copies -31 and +31 ends at
  127 when added in that order, but at 96 when +31 comes first.
- Punctured positions are 0, shortened positions +127, and the result is
  written at address J(n) as for PDCCH.

List decoding of a UCI block
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each block is decoded on its own by the list decoder above, at N up to 1,024
and K_r up to 1,023, with these changes.

- Information bit j is c_j, because there is no CRC interleaving. The filler
  bit is an ordinary information bit.
- There are no CRC checks during the decode and no metric stop.
- Every path keeps a 5-bit parity register and an L-bit CRC register. Both
  are zero at the start and are copied with the path at every selection. At
  each u position the parity register is rotated once as in TS 38.212 section
  5.3.1.2. A decided information bit is then XORed into bit 0 of the parity
  register and shifted into the CRC register. Frozen and parity-check bits
  feed neither register.
- A parity-check position is always a node of its own, and no Rate-0, REP,
  Rate-1 or SPC node contains one. Its value is bit 0 of the path's parity
  register after the rotation. Every live path adds \|alpha| when its hard
  decision differs from that value, as a Rate-0 node of one leaf would, and
  the least sum then moves into the base. There is no selection.
- The winner is the live path of least path metric among those whose CRC
  register is zero, the lower path on a tie, and the block passes. When no
  live path has a zero register, the block fails and the winner is the live
  path of least path metric.
- The result gives the verdict, the winner's full metric and its K_r bits in
  c order.

Paths are compared by path metric and not by full metric. The base is
common to every path, so the two orders are the same for live paths.
