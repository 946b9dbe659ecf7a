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

- Channel LLRs are 6-bit signed values from -31 to +31; -32 never occurs.
  Positive means bit 0. The LLR of f_2i comes from I of symbol i and the LLR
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

- Min-sum SC list decoding with L = 8 over 8-bit LLRs.
  f(a, b) = sign(a) sign(b) min(|a|, |b|) with sign(0) = +1, and
  g(a, b, u) = clamp(b + (1 - 2u) a, -127, 127). The hard decision is 0 for
  an LLR of zero or more.
- The node of size 2^s sits at stage s, the root at stage n, and leaves
  u_0 to u_(N-1) at stage 0 in natural order. The left child gets f, the right
  child g with the left child's partial sums, and partial sums combine as
  (beta_left XOR beta_right, beta_right).
- A Rate-0 node is a maximal subtree whose leaves are all frozen, of any size
  from 1 to N. It decides all zeros and adds the sum of |alpha_i| over its
  inputs with alpha_i < 0 to the path metric, without a split. Every other
  leaf is decoded as a single bit. Rate-1, REP and SPC nodes are not in this
  build.
- At an information bit every live path l offers candidate 2l (bit 0) and
  2l + 1 (bit 1), with metric m_l plus |alpha| when the bit differs from the
  hard decision. Failed paths offer nothing.
- Live candidates are ranked by (metric, candidate index). Survivor r, for r
  from 0 to 7, is the r-th of them, and path r takes its parent's state and the
  new bit. With fewer than 8 live candidates the remaining paths fail.
- After every selection the smallest live metric is subtracted from every
  live path and added to a common 16-bit base, which saturates at 65535. Path
  metrics are 10 bits and saturate at 1023 when a penalty is added. The full
  metric of a path is the base plus its metric. It is the value reported, and
  it never decreases along a decode.
- At the start only path 0 is live, with metric 0 and base 0.
- Each path keeps its information bits in CRC order: the bit decided at
  information position j, in ascending u order, is c'_j and is stored as
  c_Pi(j).
- At an unmasked CRC bit p_i (i < 8), whose value the path's payload bits
  already fix, each live path offers only the candidate whose bit equals its
  CRC value, with the usual penalty when that bit differs from the hard
  decision. The contradicting candidate fails and is never offered. The
  correct path thus survives a wrong-sign LLR with a penalty. The interleaver
  places every CRC bit after all payload bits it covers, so the value is known
  when the bit is decided.
- When all 8 paths have failed, the decode stops with no survivor.
- The result gives per path the failed flag, the full metric, the syndrome and
  the K decided bits in CRC order, and the decode cycle count.
