#include "hps_m_fscl.h"

#include <math.h>
#include <string.h>

#define LIST HPS_M_SCL_LIST
#define STAGES HPS_M_UCI_N_MAX_LOG
#define LEAF_MAX HPS_M_UCI_N_MAX
#define HALF_MAX (LEAF_MAX / 2)
#define KBITS_WORDS ((HPS_M_UCI_K_MAX + 63) / 64)

/* UCI registers */
#define PC_REGISTER_BITS 5
#define UCI_CRC6_POLY 0x21u
#define UCI_CRC11_POLY 0x621u

/* RATE RECOVERY */

/* llr holds the E channel LLRs of f_k, positive for bit 0, and c the Gold
   sequence of the candidate (hps_m_gold). */
void hps_m_frate_recover(const double *llr, const uint8_t *c, const hps_m_cons_t *cons,
                         double *out) {
  int E = cons->E;
  int N = cons->N;

  for (int n = 0; n < N; n++) {
    double y;
    if (cons->mode == HPS_M_MODE_REP) {
      y = 0.0;
      for (int k = n; k < E; k += N) y += c[k] ? -llr[k] : llr[k];
    } else if (cons->mode == HPS_M_MODE_PUNCT) {
      int k = n - (N - E);
      y = k < 0 ? 0.0 : (c[k] ? -llr[k] : llr[k]);
    } else {
      y = n < E ? (c[n] ? -llr[n] : llr[n]) : HPS_M_FSCL_CERTAIN;
    }
    out[hps_m_subblock_index(n, N)] = y;
  }
}

/* llr holds the job's E channel LLRs in bank order. Copies are summed without
   a clamp. */
int hps_m_frate_recover_uci(const double *llr, const hps_m_uci_t *sizes, int block, double *out) {
  const hps_m_ucons_t *cons = &sizes->cons;
  int N = cons->N;
  int E_r = sizes->E_r;
  if (block < 0 || block >= sizes->C || sizes->C * E_r != sizes->E || E_r != cons->E) return -1;
  if (N < 32 || N > HPS_M_UCI_N_MAX) return -1;

  static _Thread_local uint8_t gold[HPS_M_UCI_E_MAX];
  static _Thread_local int32_t index[HPS_M_UCI_E_MAX];
  hps_m_gold(sizes->c_init, sizes->E, gold);
  hps_m_uci_channel_deinterleave_index(E_r, index);

  double y[HPS_M_UCI_N_MAX];
  for (int n = 0; n < N; n++)
    y[n] = (cons->mode == HPS_M_MODE_SHORT && n >= E_r) ? HPS_M_FSCL_CERTAIN : 0.0;
  for (int k = 0; k < E_r; k++) {
    int j = block * E_r + k;
    int position = index[k];
    if (cons->mode == HPS_M_MODE_REP)
      position %= N;
    else if (cons->mode == HPS_M_MODE_PUNCT)
      position += N - E_r;
    y[position] += gold[j] ? -llr[j] : llr[j];
  }
  for (int n = 0; n < N; n++) out[hps_m_subblock_index(n, N)] = y[n];
  return 0;
}

/* DECODER STATE */

typedef struct {
  int n;
  int N;
  int K;
  int A;
  int crc_rule;
  int node_count;
  hps_m_node_t node[LEAF_MAX];
  uint16_t pattern[HPS_M_UCI_K_MAX];
  const double *root;

  /* UCI mode */
  int uci;
  int crc_len;
  uint8_t info[LEAF_MAX];
  uint8_t parity[LIST];
  uint16_t crc[LIST];

  /* PBCH mode: syndrome of the all-zero word, which removes the leading ones */
  uint32_t crc_constant;

  double alpha[LIST][STAGES][HALF_MAX];
  uint8_t alpha_ptr[LIST][STAGES];
  uint8_t beta[LIST][STAGES][HALF_MAX];
  uint8_t beta_ptr[LIST][STAGES];
  uint64_t bits[LIST][KBITS_WORDS];
  double metric[LIST];
  uint8_t failed[LIST];
} fscl_t;

/* One decoder state per thread. It is too large for the stack of a small thread. */
static _Thread_local fscl_t fscl_state;

typedef struct {
  int live;
  double metric;
} fcand_t;

static int count_trailing_zeros(int x) {
  int t = 0;
  while (!(x & 1)) {
    x >>= 1;
    t++;
  }
  return t;
}

static const double *stage_alpha(const fscl_t *d, int path, int stage) {
  return stage == d->n ? d->root : d->alpha[d->alpha_ptr[path][stage]][stage];
}

static int get_bit(const uint64_t *bits, int index) { return (int)((bits[index >> 6] >> (index & 63)) & 1u); }

static void put_bit(uint64_t *bits, int index, int value) {
  uint64_t mask = (uint64_t)1 << (index & 63);
  if (value)
    bits[index >> 6] |= mask;
  else
    bits[index >> 6] &= ~mask;
}

/* F AND G */

static inline double f_op(double a, double b) {
  double magnitude_a = fabs(a);
  double magnitude_b = fabs(b);
  double magnitude = magnitude_a < magnitude_b ? magnitude_a : magnitude_b;
  return (a < 0) != (b < 0) ? -magnitude : magnitude;
}

static void f_stage(const double *restrict parent, double *restrict out, int half) {
  if (half < 8) {
    for (int i = 0; i < half; i++) out[i] = f_op(parent[i], parent[i + half]);
    return;
  }
  for (int block = 0; block < half; block += 8)
    for (int i = block; i < block + 8; i++) out[i] = f_op(parent[i], parent[i + half]);
}

static void g_stage(const double *restrict parent, const uint8_t *restrict left,
                    double *restrict out, int half) {
  if (half < 8) {
    for (int i = 0; i < half; i++)
      out[i] = parent[i + half] + (1 - 2 * left[i]) * parent[i];
    return;
  }
  for (int block = 0; block < half; block += 8)
    for (int i = block; i < block + 8; i++) out[i] = parent[i + half] + (1 - 2 * left[i]) * parent[i];
}

static void descend(fscl_t *d, int path, int stage, int first) {
  int top = d->n;
  if (first != 0) {
    int t = count_trailing_zeros(first);
    g_stage(stage_alpha(d, path, t + 1), d->beta[d->beta_ptr[path][t]][t], d->alpha[path][t],
            1 << t);
    d->alpha_ptr[path][t] = (uint8_t)path;
    top = t;
  }
  for (int s = top - 1; s >= stage; s--) {
    f_stage(stage_alpha(d, path, s + 1), d->alpha[path][s], 1 << s);
    d->alpha_ptr[path][s] = (uint8_t)path;
  }
}

static void ascend(fscl_t *d, int path, int stage, int first, uint8_t *cur) {
  int s = stage;
  int index = first >> stage;
  while (s < d->n && (index & 1)) {
    int half = 1 << s;
    const uint8_t *left = d->beta[d->beta_ptr[path][s]][s];
    for (int i = 0; i < half; i++) {
      uint8_t right = cur[i];
      cur[i + half] = right;
      cur[i] = left[i] ^ right;
    }
    s++;
    index >>= 1;
  }
  if (s < d->n) {
    memcpy(d->beta[path][s], cur, (size_t)1 << s);
    d->beta_ptr[path][s] = (uint8_t)path;
  }
}

static int crc_value(const fscl_t *d, int path, int crc_bit) {
  uint8_t c[HPS_M_K_MAX];
  for (int i = 0; i < d->A; i++) c[i] = (uint8_t)get_bit(d->bits[path], i);
  memset(c + d->A, 0, HPS_M_CRC_LEN);
  uint32_t syndrome = hps_m_syndrome(c, d->A) ^ d->crc_constant;
  return (int)((syndrome >> (HPS_M_CRC_LEN - 1 - crc_bit)) & 1u);
}

/* UCI REGISTERS */

static unsigned parity_shift(unsigned reg) {
  return ((reg >> 1) | (reg << (PC_REGISTER_BITS - 1))) & ((1u << PC_REGISTER_BITS) - 1);
}

static unsigned crc_shift(unsigned reg, int length, unsigned bit) {
  unsigned poly = length == 6 ? UCI_CRC6_POLY : UCI_CRC11_POLY;
  unsigned feedback = ((reg >> (length - 1)) ^ bit) & 1u;
  reg = (reg << 1) & ((1u << length) - 1);
  return feedback ? reg ^ poly : reg;
}

/* As in the bit-exact model: every leaf turns the parity register, and only
   information leaves are fed to it and to the CRC register. */
static void uci_feed(fscl_t *d, int path, int first, int size, const uint8_t *u) {
  unsigned parity = d->parity[path];
  unsigned crc = d->crc[path];
  for (int i = 0; i < size; i++) {
    parity = parity_shift(parity);
    if (!u || !d->info[first + i]) continue;
    parity ^= u[i] & 1u;
    crc = crc_shift(crc, d->crc_len, u[i] & 1u);
  }
  d->parity[path] = (uint8_t)parity;
  d->crc[path] = (uint16_t)crc;
}

/* NODES */

static void rate0(fscl_t *d, int stage, int first) {
  int size = 1 << stage;
  for (int l = 0; l < LIST; l++) {
    if (d->failed[l]) continue;
    const double *alpha = stage_alpha(d, l, stage);
    double sum = 0.0;
    for (int i = 0; i < size; i++)
      if (alpha[i] < 0) sum -= alpha[i];
    d->metric[l] += sum;
    if (d->uci) uci_feed(d, l, first, size, NULL);
  }
}

/* The path's own parity bit, with the penalty of a frozen bit */
static void parity_check(fscl_t *d, int first, uint8_t cur[LIST][LEAF_MAX]) {
  for (int l = 0; l < LIST; l++) {
    if (d->failed[l]) continue;
    int value = (int)(parity_shift(d->parity[l]) & 1u);
    double alpha = stage_alpha(d, l, 0)[0];
    if (value != (alpha < 0)) d->metric[l] += fabs(alpha);
    cur[l][0] = (uint8_t)value;
    uci_feed(d, l, first, 1, NULL);
  }
}

static int split(fscl_t *d, int info_index, int first) {
  int crc_index = d->pattern[info_index];
  int crc_bit = crc_index - d->A;
  int rule = !d->uci && d->crc_rule && crc_bit >= 0 && crc_bit < HPS_M_CRC_UNMASKED;

  fcand_t in[HPS_M_SCL_CANDS];
  for (int l = 0; l < LIST; l++) {
    int want = -1;
    if (rule && !d->failed[l]) want = crc_value(d, l, crc_bit);
    double alpha = stage_alpha(d, l, 0)[0];
    int hard = alpha < 0;
    for (int b = 0; b < 2; b++) {
      int c = 2 * l + b;
      in[c].live = !d->failed[l] && (want < 0 || want == b);
      in[c].metric = d->metric[l] + (b != hard ? fabs(alpha) : 0.0);
    }
  }

  /* Insertion in index order keeps equal metrics ranked by index. */
  int order[HPS_M_SCL_CANDS];
  int count = 0;
  for (int i = 0; i < HPS_M_SCL_CANDS; i++) {
    if (!in[i].live) continue;
    int j = count++;
    for (; j > 0 && in[order[j - 1]].metric > in[i].metric; j--) order[j] = order[j - 1];
    order[j] = i;
  }
  int live = count < LIST ? count : LIST;

  size_t bit_bytes = sizeof(uint64_t) * (size_t)((d->K + 63) / 64);
  uint8_t old_alpha_ptr[LIST][STAGES];
  uint8_t old_beta_ptr[LIST][STAGES];
  uint64_t old_bits[LIST][KBITS_WORDS];
  uint8_t old_parity[LIST];
  uint16_t old_crc[LIST];
  memcpy(old_alpha_ptr, d->alpha_ptr, sizeof(old_alpha_ptr));
  memcpy(old_beta_ptr, d->beta_ptr, sizeof(old_beta_ptr));
  for (int l = 0; l < LIST; l++) memcpy(old_bits[l], d->bits[l], bit_bytes);
  memcpy(old_parity, d->parity, sizeof(old_parity));
  memcpy(old_crc, d->crc, sizeof(old_crc));

  for (int r = 0; r < LIST; r++) {
    if (r >= live) {
      d->failed[r] = 1;
      continue;
    }
    int parent = order[r] >> 1;
    int bit = order[r] & 1;
    memcpy(d->alpha_ptr[r], old_alpha_ptr[parent], STAGES);
    memcpy(d->beta_ptr[r], old_beta_ptr[parent], STAGES);
    memcpy(d->bits[r], old_bits[parent], bit_bytes);
    put_bit(d->bits[r], crc_index, bit);
    d->parity[r] = old_parity[parent];
    d->crc[r] = old_crc[parent];
    d->metric[r] = in[order[r]].metric;
    d->failed[r] = 0;
    if (d->uci) {
      uint8_t u = (uint8_t)bit;
      uci_feed(d, r, first, 1, &u);
    }
  }
  return live;
}

/* DECODE */

static void clear(fscl_t *d) {
  memset(d->alpha_ptr, 0, sizeof(d->alpha_ptr));
  memset(d->beta_ptr, 0, sizeof(d->beta_ptr));
  memset(d->bits, 0, sizeof(d->bits));
  for (int l = 0; l < LIST; l++) d->metric[l] = 0.0;
  memset(d->failed, 1, sizeof(d->failed));
  d->failed[0] = 0;
  memset(d->parity, 0, sizeof(d->parity));
  memset(d->crc, 0, sizeof(d->crc));
}

static int setup(fscl_t *d, const double *llr, const hps_m_cons_t *cons, int A,
                 unsigned node_set, int crc_rule) {
  if (A < HPS_M_A_MIN || A > HPS_M_A_MAX || cons->K != A + HPS_M_CRC_LEN) return -1;
  if (cons->n < HPS_M_N_MIN_LOG || cons->n > HPS_M_N_MAX_LOG) return -1;
  d->n = cons->n;
  d->N = cons->N;
  d->K = cons->K;
  d->A = A;
  d->crc_rule = crc_rule;
  d->root = llr;
  d->uci = 0;
  d->crc_len = 0;
  d->crc_constant = 0;
  d->node_count = hps_m_scl_classify(cons, node_set, d->node);
  uint8_t pattern[HPS_M_K_MAX];
  if (hps_m_crc_il_pattern(d->K, pattern) != d->K) return -1;
  for (int j = 0; j < d->K; j++) d->pattern[j] = pattern[j];
  clear(d);
  return 0;
}

static int setup_uci(fscl_t *d, const double *llr, const hps_m_ucons_t *cons, int crc_len) {
  if (crc_len != 6 && crc_len != 11) return -1;
  if (cons->n < HPS_M_N_MIN_LOG || cons->n > HPS_M_UCI_N_MAX_LOG || cons->N != 1 << cons->n) return -1;
  if (cons->K <= crc_len || cons->K > HPS_M_UCI_K_MAX || cons->K + cons->n_pc > cons->N) return -1;
  d->n = cons->n;
  d->N = cons->N;
  d->K = cons->K;
  d->A = cons->K - crc_len;
  d->crc_rule = 0;
  d->root = llr;
  d->uci = 1;
  d->crc_len = crc_len;
  d->crc_constant = 0;
  d->node_count = hps_m_scl_classify_uci(cons, HPS_M_NODES_BASE, d->node);
  for (int j = 0; j < d->K; j++) d->pattern[j] = (uint16_t)j;
  memcpy(d->info, cons->info, (size_t)d->N);
  clear(d);

  int count = 0;
  for (int i = 0; i < d->N; i++) count += cons->info[i] ? 1 : 0;
  return count == d->K ? 0 : -1;
}

static void run(fscl_t *d, int *leaves) {
  static _Thread_local uint8_t cur[LIST][LEAF_MAX];
  int decided = 0;

  for (int k = 0; k < d->node_count; k++) {
    const hps_m_node_t *node = &d->node[k];
    int stage = node->stage;
    int first = node->first;

    for (int l = 0; l < LIST; l++)
      if (!d->failed[l]) descend(d, l, stage, first);

    if (node->type == HPS_M_NODE_RATE0) {
      rate0(d, stage, first);
      for (int l = 0; l < LIST; l++) memset(cur[l], 0, (size_t)1 << stage);
    } else if (node->type == HPS_M_NODE_PC) {
      parity_check(d, first, cur);
    } else {
      if (split(d, decided, first) == 0) {
        *leaves = first + 1;
        return;
      }
      for (int l = 0; l < LIST; l++) cur[l][0] = (uint8_t)get_bit(d->bits[l], d->pattern[decided]);
      decided++;
    }

    for (int l = 0; l < LIST; l++)
      if (!d->failed[l]) ascend(d, l, stage, first, cur[l]);
  }

  *leaves = d->N;
}

static int report(const fscl_t *d, int leaves, hps_m_fscl_result_t *out) {
  memset(out, 0, sizeof(*out));
  out->leaves = leaves;
  int live = 0;
  for (int l = 0; l < LIST; l++) {
    hps_m_fscl_path_t *path = &out->path[l];
    path->failed = d->failed[l];
    if (path->failed) continue;
    live++;
    path->metric = d->metric[l];
    for (int i = 0; i < d->K; i++) path->bits[i] = (uint8_t)get_bit(d->bits[l], i);
    path->syndrome = hps_m_syndrome(path->bits, d->A) ^ d->crc_constant;
  }
  out->terminated = live == 0;
  return live;
}

int hps_m_fscl_decode(const double *llr, const hps_m_cons_t *cons, int A, unsigned node_set,
                      int crc_rule, hps_m_fscl_result_t *out) {
  fscl_t *d = &fscl_state;
  if (setup(d, llr, cons, A, node_set, crc_rule) != 0) return -1;
  int leaves;
  run(d, &leaves);
  return report(d, leaves, out);
}

int hps_m_fscl_decode_a(const double *llr, const hps_m_cons_t *cons, int A,
                        hps_m_fscl_result_t *out) {
  return hps_m_fscl_decode(llr, cons, A, HPS_M_NODES_BASE, 1, out);
}

/* Frozen subtrees are taken whole as Rate-0 nodes. Under min-sum this gives
   the same list and metrics as decoding them bit by bit, and runs faster. */
int hps_m_fscl_decode_b(const double *llr, const hps_m_cons_t *cons, int A,
                        hps_m_fscl_result_t *out) {
  return hps_m_fscl_decode(llr, cons, A, HPS_M_NODES_BASE, 0, out);
}

/* The path of least metric whose CRC register is zero, else the path of
   least metric, ties to the lower path as in the bit-exact model */
int hps_m_fscl_decode_uci(const double *llr, const hps_m_ucons_t *cons, int crc_len,
                          hps_m_fscl_uci_result_t *out) {
  fscl_t *d = &fscl_state;
  if (setup_uci(d, llr, cons, crc_len) != 0) return -1;
  int leaves;
  run(d, &leaves);

  memset(out, 0, sizeof(*out));
  out->leaves = leaves;
  out->winner = -1;
  int live = 0;
  for (int pass = 1; pass >= 0 && out->winner < 0; pass--)
    for (int l = 0; l < LIST; l++) {
      if (d->failed[l] || (pass && d->crc[l] != 0)) continue;
      if (out->winner < 0 || d->metric[l] < d->metric[out->winner]) {
        out->winner = l;
        out->pass = (uint8_t)pass;
      }
    }
  for (int l = 0; l < LIST; l++) {
    out->failed[l] = d->failed[l];
    if (d->failed[l]) continue;
    live++;
    out->path_metric[l] = d->metric[l];
    out->crc[l] = d->crc[l];
  }
  if (out->winner >= 0) {
    out->metric = d->metric[out->winner];
    for (int i = 0; i < d->K; i++) out->bits[i] = (uint8_t)get_bit(d->bits[out->winner], i);
  }
  return live;
}

int hps_m_fscl_best(const hps_m_fscl_result_t *result, uint16_t rnti) {
  int best = -1;
  for (int l = 0; l < LIST; l++) {
    const hps_m_fscl_path_t *path = &result->path[l];
    if (path->failed) continue;
    if ((path->syndrome >> 16) != 0 || (path->syndrome & 0xFFFFu) != rnti) continue;
    if (best < 0 || path->metric < result->path[best].metric) best = l;
  }
  return best;
}

/* PBCH DECODE */

/* llr holds the job's 864 channel LLRs, positive for bit 0. Copies are summed
   without a clamp. */
void hps_m_frate_recover_bch(const double *llr, int cell, int nu, const hps_m_cons_t *cons,
                             double *out) {
  uint8_t gold[HPS_M_BCH_E];
  hps_m_gold_at((uint32_t)cell, HPS_M_BCH_E * nu, HPS_M_BCH_E, gold);
  hps_m_frate_recover(llr, gold, cons, out);
}

/* Single bits and Rate-0 nodes with the CRC rule, as hps_m_fscl_decode_a */
int hps_m_fscl_decode_bch(const double *llr, const hps_m_cons_t *cons, hps_m_fscl_result_t *out) {
  fscl_t *d = &fscl_state;
  if (setup(d, llr, cons, HPS_M_BCH_A, HPS_M_NODES_BASE, 1) != 0) return -1;
  uint8_t zero[HPS_M_BCH_K] = {0};
  d->crc_constant = hps_m_syndrome(zero, HPS_M_BCH_A);
  int leaves;
  run(d, &leaves);
  return report(d, leaves, out);
}

static uint32_t bch_word(const uint8_t *bits) {
  uint32_t word = 0;
  for (int i = 0; i < HPS_M_BCH_A; i++) word |= (uint32_t)(bits[i] & 1u) << (HPS_M_BCH_A - 1 - i);
  return word;
}

int hps_m_fbch_decode(const double *llr, int cell, int lmax, unsigned mask, int missing,
                      hps_m_fbch_result_t *out) {
  memset(out, 0, sizeof(*out));
  if (hps_m_bch_dec_check(cell, lmax, (int)mask, 0) != HPS_M_BCH_VALID) return -1;
  hps_m_cons_t cons;
  if (hps_m_cons(HPS_M_BCH_K, HPS_M_BCH_E, &cons) != 0) return -1;
  out->missing = (uint8_t)(missing != 0);

  static _Thread_local hps_m_fscl_result_t result;
  for (int nu = 0; nu < HPS_M_BCH_NU_COUNT; nu++) {
    hps_m_fbch_hypothesis_t *hypothesis = &out->hypothesis[nu];
    hypothesis->winner = -1;
    if (!((mask >> nu) & 1u)) continue;
    hypothesis->tried = 1;

    double recovered[HPS_M_N_MAX];
    hps_m_frate_recover_bch(llr, cell, nu, &cons, recovered);
    if (hps_m_fscl_decode_bch(recovered, &cons, &result) < 0) return -1;
    hypothesis->leaves = result.leaves;
    int best = hps_m_fscl_best(&result, 0);
    if (best < 0) continue;

    hypothesis->check = 1;
    hypothesis->winner = (int8_t)best;
    hypothesis->metric = result.path[best].metric;
    hypothesis->scrambled = bch_word(result.path[best].bits);
    if (missing) continue;

    hypothesis->pass = 1;
    out->passed++;
    if (!out->pass || hypothesis->metric < out->metric) {
      out->pass = 1;
      out->nu = (uint8_t)nu;
      out->metric = hypothesis->metric;
    }
  }

  if (!out->pass) return 0;
  out->scrambled = out->hypothesis[out->nu].scrambled;
  out->payload = hps_m_bch_unscramble(out->scrambled, cell, lmax);
  return 0;
}
