#include "hps_m_gen.h"

#include <string.h>

#include "hps_rom.h"

#define CRC24C_POLY 0xB2B117u /* x^24 term implied */
#define CRC24C_MASK 0xFFFFFFu
#define GOLD_MASK 0x7FFFFFFFu

/* PAYLOAD AND CRC */

void hps_m_payload_from_words(const uint32_t *words, int A, uint8_t *bits) {
  for (int i = 0; i < A; i++) {
    int position = A - 1 - i;
    bits[i] = (uint8_t)((words[position >> 5] >> (position & 31)) & 1u);
  }
}

void hps_m_payload_to_words(const uint8_t *bits, int A, uint32_t *words) {
  memset(words, 0, sizeof(uint32_t) * (size_t)((A + 31) / 32));
  for (int i = 0; i < A; i++) {
    int position = A - 1 - i;
    if (bits[i] & 1) words[position >> 5] |= 1u << (position & 31);
  }
}

static uint32_t crc24c_step(uint32_t reg, unsigned bit) {
  unsigned feedback = ((reg >> 23) ^ bit) & 1u;
  reg = (reg << 1) & CRC24C_MASK;
  return feedback ? reg ^ CRC24C_POLY : reg;
}

/* The 24 leading ones are fed bit by bit. Preloading the register with ones is
   not the same thing for this register form. */
static uint32_t dci_crc(const uint8_t *payload, int A) {
  uint32_t reg = 0;
  for (int i = 0; i < HPS_M_CRC_LEN; i++) reg = crc24c_step(reg, 1u);
  for (int i = 0; i < A; i++) reg = crc24c_step(reg, payload[i] & 1u);
  return reg;
}

void hps_m_crc_attach(const uint8_t *payload, int A, uint16_t rnti, uint8_t *c) {
  uint32_t parity = dci_crc(payload, A) ^ rnti;
  for (int i = 0; i < A; i++) c[i] = payload[i] & 1u;
  for (int i = 0; i < HPS_M_CRC_LEN; i++) c[A + i] = (uint8_t)((parity >> (23 - i)) & 1u);
}

int hps_m_crc_il_pattern(int K, uint8_t *pattern) {
  if (K < 1 || K > HPS_ROM_CRC_IL_PATTERN_LEN) return -1;
  int offset = HPS_ROM_CRC_IL_PATTERN_LEN - K;
  int k = 0;
  for (int m = 0; m < HPS_ROM_CRC_IL_PATTERN_LEN; m++) {
    if (hps_rom_crc_il_pattern[m] >= offset)
      pattern[k++] = (uint8_t)(hps_rom_crc_il_pattern[m] - offset);
  }
  return k;
}

void hps_m_crc_interleave(const uint8_t *c, int K, uint8_t *c_il) {
  uint8_t pattern[HPS_M_K_MAX];
  hps_m_crc_il_pattern(K, pattern);
  for (int k = 0; k < K; k++) c_il[k] = c[pattern[k]];
}

void hps_m_crc_deinterleave(const uint8_t *c_il, int K, uint8_t *c) {
  uint8_t pattern[HPS_M_K_MAX];
  hps_m_crc_il_pattern(K, pattern);
  for (int k = 0; k < K; k++) c[pattern[k]] = c_il[k];
}

uint32_t hps_m_syndrome(const uint8_t *c, int A) {
  uint32_t received = 0;
  for (int i = 0; i < HPS_M_CRC_LEN; i++) received |= (uint32_t)(c[A + i] & 1u) << (23 - i);
  return dci_crc(c, A) ^ received;
}

/* CODE CONSTRUCTION */

static int ceil_log2(int x) {
  int m = 0;
  while ((1 << m) < x) m++;
  return m;
}

int hps_m_subblock_index(int n, int N) {
  int block = N / 32;
  return hps_rom_subblock_pattern[(32 * n) / N] * block + n % block;
}

int hps_m_cons(int K, int E, hps_m_cons_t *cons) {
  memset(cons, 0, sizeof(*cons));
  if (K < 1 || K > HPS_M_K_MAX || E < K || E > HPS_M_E_MAX) return -1;

  int m = ceil_log2(E);
  int n1 = m;
  if (8 * E <= 9 * (1 << (m - 1)) && 16 * K < 9 * E) n1 = m - 1;
  int n2 = ceil_log2(8 * K);
  int n = n1 < n2 ? n1 : n2;
  if (n > HPS_M_N_MAX_LOG) n = HPS_M_N_MAX_LOG;
  if (n < HPS_M_N_MIN_LOG) n = HPS_M_N_MIN_LOG;
  int N = 1 << n;

  cons->K = K;
  cons->E = E;
  cons->n = n;
  cons->N = N;

  /* rate-matching frozen set */
  if (E >= N) {
    cons->mode = HPS_M_MODE_REP;
  } else if (16 * K <= 7 * E) {
    cons->mode = HPS_M_MODE_PUNCT;
    for (int i = 0; i < N - E; i++) cons->rm_frozen[hps_m_subblock_index(i, N)] = 1;
    int T = (4 * E >= 3 * N) ? (3 * N - 2 * E + 3) / 4 : (9 * N - 4 * E + 15) / 16;
    for (int i = 0; i < T; i++) cons->rm_frozen[i] = 1;
  } else {
    cons->mode = HPS_M_MODE_SHORT;
    for (int i = E; i < N; i++) cons->rm_frozen[hps_m_subblock_index(i, N)] = 1;
  }

  /* K most reliable of the rest */
  int taken = 0;
  for (int r = HPS_ROM_REL_SEQ_LEN - 1; r >= 0 && taken < K; r--) {
    int position = hps_rom_rel_seq[r];
    if (position >= N || cons->rm_frozen[position]) continue;
    cons->info[position] = 1;
    taken++;
  }
  if (taken < K) return -1;

  int j = 0;
  for (int i = 0; i < N; i++)
    if (cons->info[i]) cons->info_pos[j++] = (uint16_t)i;
  return 0;
}

/* POLAR ENCODER */

void hps_m_polar_encode(const uint8_t *c_il, const hps_m_cons_t *cons, uint8_t *d) {
  int N = cons->N;
  memset(d, 0, (size_t)N);
  for (int j = 0; j < cons->K; j++) d[cons->info_pos[j]] = c_il[j] & 1u;

  for (int half = 1; half < N; half <<= 1)
    for (int base = 0; base < N; base += 2 * half)
      for (int i = base; i < base + half; i++) d[i] ^= d[i + half];
}

/* GOLD SEQUENCE */

uint32_t hps_m_c_init(uint16_t n_rnti, uint16_t n_id) {
  return (((uint32_t)n_rnti << 16) + n_id) & GOLD_MASK;
}

void hps_m_gold(uint32_t c_init, int length, uint8_t *c) {
  uint32_t x1 = 1;
  uint32_t x2 = c_init & GOLD_MASK;
  for (int step = 0; step < HPS_M_GOLD_ADVANCE + length; step++) {
    if (step >= HPS_M_GOLD_ADVANCE) c[step - HPS_M_GOLD_ADVANCE] = (uint8_t)((x1 ^ x2) & 1u);
    uint32_t new1 = (x1 ^ (x1 >> 3)) & 1u;
    uint32_t new2 = (x2 ^ (x2 >> 1) ^ (x2 >> 2) ^ (x2 >> 3)) & 1u;
    x1 = (x1 >> 1) | (new1 << 30);
    x2 = (x2 >> 1) | (new2 << 30);
  }
}

/* RATE MATCHING AND MAPPING */

int hps_m_rate_match(const uint8_t *d, const hps_m_cons_t *cons, int E, uint8_t *e) {
  if (E != cons->E) return -1;
  int N = cons->N;
  uint8_t y[HPS_M_N_MAX];
  for (int n = 0; n < N; n++) y[n] = d[hps_m_subblock_index(n, N)];

  for (int k = 0; k < E; k++) {
    if (cons->mode == HPS_M_MODE_REP)
      e[k] = y[k % N];
    else if (cons->mode == HPS_M_MODE_PUNCT)
      e[k] = y[k + N - E];
    else
      e[k] = y[k];
  }
  return 0;
}

void hps_m_scramble(const uint8_t *e, int E, uint32_t c_init, uint8_t *f) {
  uint8_t c[HPS_M_E_MAX];
  hps_m_gold(c_init, E, c);
  for (int k = 0; k < E; k++) f[k] = (e[k] ^ c[k]) & 1u;
}

void hps_m_qpsk(const uint8_t *f, int E, int16_t *iq) {
  for (int k = 0; k < E; k++)
    iq[k] = (int16_t)(f[k] ? -HPS_M_SYMBOL_AMPLITUDE : HPS_M_SYMBOL_AMPLITUDE);
}

int hps_m_encode_dci(const uint8_t *payload, int A, uint16_t rnti, uint16_t n_rnti,
                     uint16_t n_id, int al, hps_m_dci_t *out) {
  memset(out, 0, sizeof(*out));
  if (A < HPS_M_A_MIN || A > HPS_M_A_MAX) return -1;
  if (al != 1 && al != 2 && al != 4 && al != 8 && al != 16) return -1;

  int K = A + HPS_M_CRC_LEN;
  int E = HPS_M_LLRS_PER_CCE * al;
  if (hps_m_cons(K, E, &out->cons) != 0) return -1;

  out->A = A;
  out->K = K;
  out->E = E;
  out->al = al;
  out->rnti = rnti;
  out->n_rnti = n_rnti;
  out->n_id = n_id;
  out->c_init = hps_m_c_init(n_rnti, n_id);

  hps_m_crc_attach(payload, A, rnti, out->c);
  hps_m_crc_interleave(out->c, K, out->c_il);
  hps_m_polar_encode(out->c_il, &out->cons, out->d);
  hps_m_rate_match(out->d, &out->cons, E, out->e);
  hps_m_scramble(out->e, E, out->c_init, out->f);
  hps_m_qpsk(out->f, E, out->iq);
  return 0;
}

/* QUANTIZER AND BANK WORDS */

int8_t hps_m_quantize(int32_t v, uint16_t gain) {
  int64_t scaled = (int64_t)v * gain + (1 << 15);
  int64_t llr = scaled >= 0 ? scaled >> 16 : -((-scaled + 0xFFFF) >> 16);
  if (llr > HPS_M_CHAN_LLR_MAX) llr = HPS_M_CHAN_LLR_MAX;
  if (llr < -HPS_M_CHAN_LLR_MAX) llr = -HPS_M_CHAN_LLR_MAX;
  return (int8_t)llr;
}

void hps_m_demap(const int16_t *iq, int E, uint16_t gain, int8_t *llr) {
  for (int k = 0; k < E; k++) llr[k] = hps_m_quantize(iq[k], gain);
}

uint32_t hps_m_bank_word(const int8_t *llr) {
  uint32_t word = 0;
  for (int j = 0; j < 4; j++) word |= ((uint32_t)llr[j] & 0x3Fu) << (6 * j);
  return word;
}

void hps_m_bank_unword(uint32_t word, int8_t *llr) {
  for (int j = 0; j < 4; j++) {
    int value = (int)((word >> (6 * j)) & 0x3Fu);
    llr[j] = (int8_t)(value >= 32 ? value - 64 : value);
  }
}

/* RATE RECOVERY */

int hps_m_rate_recover(const int8_t *bank, int cce, int al, int K, int A, uint32_t c_init,
                       const hps_m_cons_t *cons, int8_t *llr) {
  int E = HPS_M_LLRS_PER_CCE * al;
  if (al != 1 && al != 2 && al != 4 && al != 8 && al != 16) return -1;
  if (E != cons->E || K != cons->K || A + HPS_M_CRC_LEN != K) return -1;
  if (cce < 0 || cce + al > HPS_M_CCE_COUNT) return -1;

  uint8_t c[HPS_M_E_MAX];
  int lambda[HPS_M_E_MAX];
  hps_m_gold(c_init, E, c);
  const int8_t *window = bank + HPS_M_LLRS_PER_CCE * cce;
  for (int k = 0; k < E; k++) lambda[k] = c[k] ? -window[k] : window[k];

  int N = cons->N;
  for (int n = 0; n < N; n++) {
    int y;
    if (cons->mode == HPS_M_MODE_REP) {
      y = 0;
      for (int k = n; k < E; k += N) y += lambda[k];
      if (y > HPS_M_LLR_MAX) y = HPS_M_LLR_MAX;
      if (y < -HPS_M_LLR_MAX) y = -HPS_M_LLR_MAX;
    } else if (cons->mode == HPS_M_MODE_PUNCT) {
      y = n < N - E ? 0 : lambda[n - (N - E)];
    } else {
      y = n < E ? lambda[n] : HPS_M_LLR_MAX;
    }
    llr[hps_m_subblock_index(n, N)] = (int8_t)y;
  }
  return 0;
}

/* UCI PAYLOAD AND SIZES */

#define UCI_CRC6_POLY 0x21u   /* D^6 + D^5 + 1, top term implied */
#define UCI_CRC11_POLY 0x621u /* D^11 + D^10 + D^9 + D^5 + 1 */
#define UCI_PC_REGISTER 5

void hps_m_uci_payload_from_words(const uint32_t *words, int A, uint8_t *bits) {
  hps_m_payload_from_words(words, A, bits);
}

void hps_m_uci_payload_to_words(const uint8_t *bits, int A, uint32_t *words) {
  hps_m_payload_to_words(bits, A, words);
}

int hps_m_uci_sizes(int A, int E, int W, hps_m_uci_t *out) {
  memset(out, 0, sizeof(*out));
  out->A = A;
  out->E = E;
  out->W = W;

  if (A < HPS_M_UCI_A_MIN || A > HPS_M_UCI_A_MAX) return HPS_M_UCI_BAD_A;
  if ((E & 1) || E < HPS_M_UCI_E_MIN || E > HPS_M_UCI_E_MAX) return HPS_M_UCI_BAD_E;
  if (W < 0 || 4 * W + E > HPS_M_BANK_LLRS) return HPS_M_UCI_BAD_W;

  int C = (A >= HPS_M_UCI_A_SEG_LONG || (A >= HPS_M_UCI_A_SEG_SHORT && E >= HPS_M_UCI_E_SEG)) ? 2 : 1;
  int padded = C * ((A + C - 1) / C);
  out->C = C;
  out->filler = padded - A;
  out->L = A >= HPS_M_UCI_A_CRC11 ? 11 : 6;
  out->K = padded / C + out->L;
  out->E_r = E / C;

  int n_pc = A < HPS_M_UCI_A_CRC11 ? HPS_M_UCI_PC_BITS : 0;
  int n_pc_wm = n_pc > 0 && out->E_r - out->K + 3 > HPS_M_UCI_PC_WM_LIMIT;
  out->cons.n_pc = n_pc;
  out->cons.n_pc_wm = n_pc_wm;
  if (out->K + n_pc > out->E_r) return HPS_M_UCI_BAD_RATE;

  if (hps_m_uci_cons(out->K, out->E_r, n_pc, n_pc_wm, &out->cons) != 0) return -1;
  return HPS_M_UCI_VALID;
}

uint32_t hps_m_uci_c_init(uint16_t n_rnti, uint16_t n_id) {
  return (((uint32_t)n_rnti << 15) + n_id) & GOLD_MASK;
}

void hps_m_uci_crc(const uint8_t *bits, int length, int L, uint8_t *crc) {
  uint32_t poly = L == 6 ? UCI_CRC6_POLY : UCI_CRC11_POLY;
  uint32_t mask = (1u << L) - 1;
  uint32_t reg = 0;
  for (int i = 0; i < length; i++) {
    unsigned feedback = ((reg >> (L - 1)) ^ bits[i]) & 1u;
    reg = (reg << 1) & mask;
    if (feedback) reg ^= poly;
  }
  for (int i = 0; i < L; i++) crc[i] = (uint8_t)((reg >> (L - 1 - i)) & 1u);
}

/* UCI CODE CONSTRUCTION */

static int popcount(unsigned x) {
  int count = 0;
  for (; x; x &= x - 1) count++;
  return count;
}

int hps_m_uci_cons(int K, int E_r, int n_pc, int n_pc_wm, hps_m_ucons_t *cons) {
  memset(cons, 0, sizeof(*cons));
  if (K < 1 || K > HPS_M_UCI_K_MAX || n_pc < 0 || n_pc_wm < 0 || n_pc_wm > n_pc) return -1;
  if (E_r < K + n_pc || E_r > HPS_M_UCI_E_MAX) return -1;

  int m = ceil_log2(E_r);
  int n1 = m;
  if (8 * E_r <= 9 * (1 << (m - 1)) && 16 * K < 9 * E_r) n1 = m - 1;
  int n2 = ceil_log2(8 * K);
  int n = n1 < n2 ? n1 : n2;
  if (n > HPS_M_UCI_N_MAX_LOG) n = HPS_M_UCI_N_MAX_LOG;
  if (n < HPS_M_N_MIN_LOG) n = HPS_M_N_MIN_LOG;
  int N = 1 << n;

  cons->K = K;
  cons->E = E_r;
  cons->n = n;
  cons->N = N;
  cons->n_pc = n_pc;
  cons->n_pc_wm = n_pc_wm;

  /* rate-matching frozen set */
  if (E_r >= N) {
    cons->mode = HPS_M_MODE_REP;
  } else if (16 * K <= 7 * E_r) {
    cons->mode = HPS_M_MODE_PUNCT;
    for (int i = 0; i < N - E_r; i++) cons->rm_frozen[hps_m_subblock_index(i, N)] = 1;
    int T = (4 * E_r >= 3 * N) ? (3 * N - 2 * E_r + 3) / 4 : (9 * N - 4 * E_r + 15) / 16;
    for (int i = 0; i < T; i++) cons->rm_frozen[i] = 1;
  } else {
    cons->mode = HPS_M_MODE_SHORT;
    for (int i = E_r; i < N; i++) cons->rm_frozen[hps_m_subblock_index(i, N)] = 1;
  }

  /* K + n_PC most reliable, most reliable first */
  uint16_t chosen[HPS_M_UCI_N_MAX];
  int wanted = K + n_pc;
  int taken = 0;
  for (int r = HPS_ROM_REL_SEQ_LEN - 1; r >= 0 && taken < wanted; r--) {
    int position = hps_rom_rel_seq[r];
    if (position >= N || cons->rm_frozen[position]) continue;
    chosen[taken++] = (uint16_t)position;
  }
  if (taken < wanted) return -1;

  /* parity-check positions */
  for (int i = 0; i < n_pc - n_pc_wm; i++) cons->pc[chosen[wanted - 1 - i]] = 1;
  if (n_pc_wm) {
    int best = 0;
    for (int i = 1; i < K; i++)
      if (popcount(chosen[i]) < popcount(chosen[best])) best = i;
    cons->pc[chosen[best]] = 1;
  }

  for (int i = 0; i < wanted; i++)
    if (!cons->pc[chosen[i]]) cons->info[chosen[i]] = 1;
  int j = 0;
  for (int i = 0; i < N; i++)
    if (cons->info[i]) cons->info_pos[j++] = (uint16_t)i;
  return j == K ? 0 : -1;
}

/* UCI ENCODER AND RATE MATCHING */

/* Only information bits feed the register. A parity-check bit is read out and
   never written back, so two parity-check bits of one residue mod 5 do not see
   each other. */
void hps_m_uci_polar_encode(const uint8_t *c, const hps_m_ucons_t *cons, uint8_t *u, uint8_t *d) {
  int N = cons->N;
  uint8_t reg[UCI_PC_REGISTER] = {0};
  int k = 0;
  for (int i = 0; i < N; i++) {
    uint8_t first = reg[0];
    for (int s = 0; s < UCI_PC_REGISTER - 1; s++) reg[s] = reg[s + 1];
    reg[UCI_PC_REGISTER - 1] = first;

    if (cons->info[i]) {
      u[i] = c[k++] & 1u;
      reg[0] ^= u[i];
    } else if (cons->pc[i]) {
      u[i] = reg[0];
    } else {
      u[i] = 0;
    }
  }

  memcpy(d, u, (size_t)N);
  for (int half = 1; half < N; half <<= 1)
    for (int base = 0; base < N; base += 2 * half)
      for (int i = base; i < base + half; i++) d[i] ^= d[i + half];
}

int hps_m_uci_rate_match(const uint8_t *d, const hps_m_ucons_t *cons, uint8_t *e) {
  int N = cons->N;
  int E_r = cons->E;
  if (N < 32 || N > HPS_M_UCI_N_MAX || E_r < 1 || E_r > HPS_M_UCI_E_MAX) return -1;

  uint8_t y[HPS_M_UCI_N_MAX];
  for (int n = 0; n < N; n++) y[n] = d[hps_m_subblock_index(n, N)];

  for (int k = 0; k < E_r; k++) {
    if (cons->mode == HPS_M_MODE_REP)
      e[k] = y[k % N];
    else if (cons->mode == HPS_M_MODE_PUNCT)
      e[k] = y[k + N - E_r];
    else
      e[k] = y[k];
  }
  return 0;
}

static int uci_interleaver_side(int E_r) {
  int T = 0;
  while (T * (T + 1) / 2 < E_r) T++;
  return T;
}

/* Row i of the triangle holds T - i bits and starts at e index
   i T - i (i - 1) / 2. Reading goes down each column in turn. */
void hps_m_uci_channel_deinterleave_index(int E_r, int32_t *index) {
  int T = uci_interleaver_side(E_r);
  int k = 0;
  for (int column = 0; column < T; column++)
    for (int row = 0; row < T - column; row++) {
      int position = row * T - row * (row - 1) / 2 + column;
      if (position < E_r) index[k++] = position;
    }
}

void hps_m_uci_channel_interleave(const uint8_t *e, int E_r, uint8_t *g) {
  int T = uci_interleaver_side(E_r);
  int k = 0;
  for (int column = 0; column < T; column++)
    for (int row = 0; row < T - column; row++) {
      int position = row * T - row * (row - 1) / 2 + column;
      if (position < E_r) g[k++] = e[position];
    }
}

/* UCI JOB */

int hps_m_encode_uci(const uint8_t *payload, int A, int E, int W, uint16_t n_rnti,
                     uint16_t n_id, hps_m_uci_t *out) {
  int status = hps_m_uci_sizes(A, E, W, out);
  if (status != HPS_M_UCI_VALID) return status;
  out->n_rnti = n_rnti;
  out->n_id = n_id;
  out->c_init = hps_m_uci_c_init(n_rnti, n_id);

  int part = (A + out->filler) / out->C;
  int source = -out->filler;
  for (int r = 0; r < out->C; r++) {
    uint8_t *c = out->c[r];
    for (int k = 0; k < part; k++, source++) c[k] = source < 0 ? 0 : payload[source] & 1u;
    hps_m_uci_crc(c, part, out->L, c + part);

    hps_m_uci_polar_encode(c, &out->cons, out->u[r], out->d[r]);
    hps_m_uci_rate_match(out->d[r], &out->cons, out->e[r]);
    hps_m_uci_channel_interleave(out->e[r], out->E_r, out->g + r * out->E_r);
  }

  uint8_t gold[HPS_M_UCI_E_MAX];
  hps_m_gold(out->c_init, E, gold);
  for (int k = 0; k < E; k++) out->f[k] = (out->g[k] ^ gold[k]) & 1u;
  hps_m_qpsk(out->f, E, out->iq);
  return HPS_M_UCI_VALID;
}

/* UCI RATE RECOVERY */

static int saturate_llr(int value) {
  if (value > HPS_M_LLR_MAX) return HPS_M_LLR_MAX;
  if (value < -HPS_M_LLR_MAX) return -HPS_M_LLR_MAX;
  return value;
}

/* Copies are added one at a time in bank order, and the sum saturates after
   every addition. Once a sum has saturated the order matters, so rate recovery
   in the RTL must add the copies in the same order. */
int hps_m_uci_rate_recover(const int8_t *bank, const hps_m_uci_t *sizes, int block,
                           int8_t *llr) {
  const hps_m_ucons_t *cons = &sizes->cons;
  int N = cons->N;
  int E_r = sizes->E_r;
  if (block < 0 || block >= sizes->C || sizes->C * E_r != sizes->E) return -1;
  if (E_r != cons->E || sizes->K != cons->K || N < 32 || N > HPS_M_UCI_N_MAX) return -1;
  if (sizes->W < 0 || 4 * sizes->W + sizes->E > HPS_M_BANK_LLRS) return -1;

  uint8_t gold[HPS_M_UCI_E_MAX];
  hps_m_gold(sizes->c_init, sizes->E, gold);

  int offset = block * E_r;
  const int8_t *window = bank + 4 * sizes->W + offset;
  int y[HPS_M_UCI_N_MAX];
  for (int n = 0; n < N; n++)
    y[n] = (cons->mode == HPS_M_MODE_SHORT && n >= E_r) ? HPS_M_LLR_MAX : 0;

  int T = uci_interleaver_side(E_r);
  int k = 0;
  for (int column = 0; column < T; column++)
    for (int row = 0; row < T - column; row++) {
      int position = row * T - row * (row - 1) / 2 + column;
      if (position >= E_r) continue;
      int lambda = gold[offset + k] ? -window[k] : window[k];
      k++;

      if (cons->mode == HPS_M_MODE_REP)
        position %= N;
      else if (cons->mode == HPS_M_MODE_PUNCT)
        position += N - E_r;
      y[position] = saturate_llr(y[position] + lambda);
    }

  for (int n = 0; n < N; n++) llr[hps_m_subblock_index(n, N)] = (int8_t)y[n];
  return 0;
}

/* PBCH PAYLOAD */

#define BCH_SFN_BITS 10
#define BCH_HRF_SLOT 10
#define BCH_LAST_SLOT 11
#define BCH_OTHER_SLOT 14
#define BCH_SFN_3RD_SLOT 7   /* SFN bits go to G(0) up, so the 3rd LSB lands at G(7) */
#define BCH_SFN_2ND_SLOT 8
#define BCH_MIB_BITS 24

/* TS 38.212 Table 7.1.1-1 */
static const uint8_t bch_pattern[HPS_M_BCH_A] = {
  16, 23, 18, 17, 8, 30, 10, 6, 24, 7, 0, 5, 3, 2, 1, 4,
  9, 11, 12, 13, 14, 15, 19, 20, 21, 22, 25, 26, 27, 28, 29, 31
};

static unsigned word_bit(uint32_t word, int position) {
  return (word >> (HPS_M_BCH_A - 1 - position)) & 1u;
}

static uint32_t bit_word(unsigned bit, int position) {
  return (uint32_t)(bit & 1u) << (HPS_M_BCH_A - 1 - position);
}

/* interleaved position of payload bit i */
static int bch_destination(int i) {
  if (i >= 1 && i <= 6) return bch_pattern[i - 1];
  if (i >= BCH_MIB_BITS && i < BCH_MIB_BITS + 4) return bch_pattern[6 + i - BCH_MIB_BITS];
  if (i == BCH_MIB_BITS + 4) return bch_pattern[BCH_HRF_SLOT];
  if (i > BCH_MIB_BITS + 4) return bch_pattern[BCH_LAST_SLOT + i - BCH_MIB_BITS - 5];
  int other = i == 0 ? 0 : i - 6;
  return bch_pattern[BCH_OTHER_SLOT + other];
}

int hps_m_bch_check(const hps_m_bch_t *job, int W) {
  if (job->cell < 0 || job->cell > HPS_M_BCH_CELL_MAX) return HPS_M_BCH_BAD_CELL;
  if (job->lmax != 4 && job->lmax != 8 && job->lmax != 64) return HPS_M_BCH_BAD_LMAX;
  if (job->ssb < 0 || job->ssb >= job->lmax) return HPS_M_BCH_BAD_SSB;
  if (job->kssb && job->lmax == 64) return HPS_M_BCH_BAD_KSSB;
  if (W < 0 || 4 * W + HPS_M_BCH_E > HPS_M_BANK_LLRS) return HPS_M_BCH_BAD_W;
  return HPS_M_BCH_VALID;
}

int hps_m_bch_dec_check(int cell, int lmax, int mask, int W) {
  if (cell < 0 || cell > HPS_M_BCH_CELL_MAX) return HPS_M_BCH_BAD_CELL;
  if (lmax != 4 && lmax != 8 && lmax != 64) return HPS_M_BCH_BAD_LMAX;
  int allowed = lmax == 4 ? 0x0F : 0xFF;
  if ((mask & 0xFF) == 0 || (mask & ~allowed)) return HPS_M_BCH_BAD_MASK;
  if (W < 0 || 4 * W + HPS_M_BCH_E > HPS_M_BANK_LLRS) return HPS_M_BCH_BAD_W;
  return HPS_M_BCH_VALID;
}

uint32_t hps_m_bch_payload(const hps_m_bch_t *job) {
  uint32_t last = job->lmax == 64 ? (uint32_t)(job->ssb >> 3) & 7u : (uint32_t)(job->kssb & 1) << 2;
  return (job->mib & 0xFFFFFFu) << 8 | ((uint32_t)job->sfn4 & 15u) << 4 |
         ((uint32_t)job->hrf & 1u) << 3 | last;
}

uint32_t hps_m_bch_interleave(uint32_t payload, int lmax) {
  (void)lmax;
  uint32_t interleaved = 0;
  for (int i = 0; i < HPS_M_BCH_A; i++) interleaved |= bit_word(word_bit(payload, i), bch_destination(i));
  return interleaved;
}

uint32_t hps_m_bch_deinterleave(uint32_t interleaved, int lmax) {
  (void)lmax;
  uint32_t payload = 0;
  for (int i = 0; i < HPS_M_BCH_A; i++) payload |= bit_word(word_bit(interleaved, bch_destination(i)), i);
  return payload;
}

/* PBCH SCRAMBLING AND CRC */

void hps_m_gold_at(uint32_t c_init, int start, int length, uint8_t *c) {
  uint32_t x1 = 1;
  uint32_t x2 = c_init & GOLD_MASK;
  int first = HPS_M_GOLD_ADVANCE + start;
  for (int step = 0; step < first + length; step++) {
    if (step >= first) c[step - first] = (uint8_t)((x1 ^ x2) & 1u);
    uint32_t new1 = (x1 ^ (x1 >> 3)) & 1u;
    uint32_t new2 = (x2 ^ (x2 >> 1) ^ (x2 >> 2) ^ (x2 >> 3)) & 1u;
    x1 = (x1 >> 1) | (new1 << 30);
    x2 = (x2 >> 1) | (new2 << 30);
  }
}

uint32_t hps_m_bch_mask(uint32_t interleaved, int cell, int lmax) {
  int M = lmax == 64 ? HPS_M_BCH_M_LONG : HPS_M_BCH_M_SHORT;
  int v = 2 * (int)word_bit(interleaved, bch_pattern[BCH_SFN_3RD_SLOT]) +
          (int)word_bit(interleaved, bch_pattern[BCH_SFN_2ND_SLOT]);
  uint8_t c[HPS_M_BCH_A];
  hps_m_gold_at((uint32_t)cell, v * M, M, c);

  uint32_t mask = 0;
  int j = 0;
  for (int position = 0; position < HPS_M_BCH_A; position++) {
    int kept = position == bch_pattern[BCH_HRF_SLOT] || position == bch_pattern[BCH_SFN_3RD_SLOT] ||
               position == bch_pattern[BCH_SFN_2ND_SLOT];
    for (int k = 0; k < 3 && lmax == 64; k++) kept |= position == bch_pattern[BCH_LAST_SLOT + k];
    if (!kept) mask |= bit_word(c[j++], position);
  }
  return mask;
}

uint32_t hps_m_bch_unscramble(uint32_t scrambled, int cell, int lmax) {
  return hps_m_bch_deinterleave(scrambled ^ hps_m_bch_mask(scrambled, cell, lmax), lmax);
}

/* zero initial register and no leading ones, unlike the DCI CRC */
uint32_t hps_m_bch_crc(uint32_t scrambled) {
  uint32_t reg = 0;
  for (int i = 0; i < HPS_M_BCH_A; i++) reg = crc24c_step(reg, word_bit(scrambled, i));
  return reg;
}

void hps_m_bch_cprime(const hps_m_bch_t *job, uint8_t cprime[HPS_M_BCH_K]) {
  uint32_t interleaved = hps_m_bch_interleave(hps_m_bch_payload(job), job->lmax);
  uint32_t scrambled = interleaved ^ hps_m_bch_mask(interleaved, job->cell, job->lmax);
  uint32_t parity = hps_m_bch_crc(scrambled);
  uint8_t c[HPS_M_BCH_K];
  for (int i = 0; i < HPS_M_BCH_A; i++) c[i] = (uint8_t)word_bit(scrambled, i);
  for (int i = 0; i < HPS_M_CRC_LEN; i++) c[HPS_M_BCH_A + i] = (uint8_t)((parity >> (23 - i)) & 1u);
  hps_m_crc_interleave(c, HPS_M_BCH_K, cprime);
}

int hps_m_bch_nu(int ssb, int lmax) {
  return lmax == 4 ? ssb & 3 : ssb & 7;
}

/* PBCH JOB */

int hps_m_encode_bch(const hps_m_bch_t *job, hps_m_bch_code_t *out) {
  memset(out, 0, sizeof(*out));
  int status = hps_m_bch_check(job, 0);
  if (status != HPS_M_BCH_VALID) return status;
  if (hps_m_cons(HPS_M_BCH_K, HPS_M_BCH_E, &out->cons) != 0) return -1;

  out->nu = hps_m_bch_nu(job->ssb, job->lmax);
  out->payload = hps_m_bch_payload(job);
  out->interleaved = hps_m_bch_interleave(out->payload, job->lmax);
  out->mask = hps_m_bch_mask(out->interleaved, job->cell, job->lmax);
  out->scrambled = out->interleaved ^ out->mask;
  uint32_t parity = hps_m_bch_crc(out->scrambled);
  for (int i = 0; i < HPS_M_BCH_A; i++) out->c[i] = (uint8_t)word_bit(out->scrambled, i);
  for (int i = 0; i < HPS_M_CRC_LEN; i++) out->c[HPS_M_BCH_A + i] = (uint8_t)((parity >> (23 - i)) & 1u);
  hps_m_crc_interleave(out->c, HPS_M_BCH_K, out->c_il);

  hps_m_polar_encode(out->c_il, &out->cons, out->d);
  hps_m_rate_match(out->d, &out->cons, HPS_M_BCH_E, out->e);
  uint8_t gold[HPS_M_BCH_E];
  hps_m_gold_at((uint32_t)job->cell, HPS_M_BCH_E * out->nu, HPS_M_BCH_E, gold);
  for (int k = 0; k < HPS_M_BCH_E; k++) out->f[k] = (out->e[k] ^ gold[k]) & 1u;
  hps_m_qpsk(out->f, HPS_M_BCH_E, out->iq);
  return HPS_M_BCH_VALID;
}

/* PBCH RATE RECOVERY */

/* The AL 8 geometry of PDCCH: copy j of position n is LLR 4W + n + 512 j, and
   the copies are added before one saturation. */
int hps_m_bch_rate_recover(const int8_t *bank, int W, int cell, int nu, const hps_m_cons_t *cons,
                           int8_t *llr) {
  if (W < 0 || 4 * W + HPS_M_BCH_E > HPS_M_BANK_LLRS || nu < 0 || nu >= HPS_M_BCH_NU_COUNT) return -1;
  if (cons->K != HPS_M_BCH_K || cons->E != HPS_M_BCH_E || cons->mode != HPS_M_MODE_REP) return -1;

  uint8_t gold[HPS_M_BCH_E];
  hps_m_gold_at((uint32_t)cell, HPS_M_BCH_E * nu, HPS_M_BCH_E, gold);
  const int8_t *window = bank + 4 * W;
  int N = cons->N;
  for (int n = 0; n < N; n++) {
    int y = 0;
    for (int k = n; k < HPS_M_BCH_E; k += N) y += gold[k] ? -window[k] : window[k];
    llr[hps_m_subblock_index(n, N)] = (int8_t)saturate_llr(y);
  }
  return 0;
}
