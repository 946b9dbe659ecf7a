#include "hps_m_fscl.h"

#include <math.h>
#include <string.h>

#define LIST HPS_M_SCL_LIST
#define STAGES HPS_M_N_MAX_LOG
#define HALF_MAX (HPS_M_N_MAX / 2)
#define KBITS_WORDS 3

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

/* DECODER STATE */

typedef struct {
  int n;
  int N;
  int K;
  int A;
  int crc_rule;
  int node_count;
  hps_m_node_t node[HPS_M_N_MAX];
  uint8_t pattern[HPS_M_K_MAX];
  const double *root;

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
  uint32_t syndrome = hps_m_syndrome(c, d->A);
  return (int)((syndrome >> (HPS_M_CRC_LEN - 1 - crc_bit)) & 1u);
}

/* NODES */

static void rate0(fscl_t *d, int stage) {
  int size = 1 << stage;
  for (int l = 0; l < LIST; l++) {
    if (d->failed[l]) continue;
    const double *alpha = stage_alpha(d, l, stage);
    double sum = 0.0;
    for (int i = 0; i < size; i++)
      if (alpha[i] < 0) sum -= alpha[i];
    d->metric[l] += sum;
  }
}

static int split(fscl_t *d, int info_index) {
  int crc_index = d->pattern[info_index];
  int crc_bit = crc_index - d->A;
  int rule = d->crc_rule && crc_bit >= 0 && crc_bit < HPS_M_CRC_UNMASKED;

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

  uint8_t old_alpha_ptr[LIST][STAGES];
  uint8_t old_beta_ptr[LIST][STAGES];
  uint64_t old_bits[LIST][KBITS_WORDS];
  memcpy(old_alpha_ptr, d->alpha_ptr, sizeof(old_alpha_ptr));
  memcpy(old_beta_ptr, d->beta_ptr, sizeof(old_beta_ptr));
  memcpy(old_bits, d->bits, sizeof(old_bits));

  for (int r = 0; r < LIST; r++) {
    if (r >= live) {
      d->failed[r] = 1;
      continue;
    }
    int parent = order[r] >> 1;
    int bit = order[r] & 1;
    memcpy(d->alpha_ptr[r], old_alpha_ptr[parent], STAGES);
    memcpy(d->beta_ptr[r], old_beta_ptr[parent], STAGES);
    memcpy(d->bits[r], old_bits[parent], sizeof(old_bits[0]));
    put_bit(d->bits[r], crc_index, bit);
    d->metric[r] = in[order[r]].metric;
    d->failed[r] = 0;
  }
  return live;
}

/* DECODE */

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
  d->node_count = hps_m_scl_classify(cons, node_set, d->node);
  if (hps_m_crc_il_pattern(d->K, d->pattern) != d->K) return -1;

  memset(d->alpha_ptr, 0, sizeof(d->alpha_ptr));
  memset(d->beta_ptr, 0, sizeof(d->beta_ptr));
  memset(d->bits, 0, sizeof(d->bits));
  for (int l = 0; l < LIST; l++) d->metric[l] = 0.0;
  memset(d->failed, 1, sizeof(d->failed));
  d->failed[0] = 0;
  return 0;
}

static void run(fscl_t *d, int *leaves) {
  uint8_t cur[LIST][HPS_M_N_MAX];
  int decided = 0;

  for (int k = 0; k < d->node_count; k++) {
    const hps_m_node_t *node = &d->node[k];
    int stage = node->stage;
    int first = node->first;

    for (int l = 0; l < LIST; l++)
      if (!d->failed[l]) descend(d, l, stage, first);

    if (node->type == HPS_M_NODE_RATE0) {
      rate0(d, stage);
      for (int l = 0; l < LIST; l++) memset(cur[l], 0, (size_t)1 << stage);
    } else {
      if (split(d, decided) == 0) {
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
    path->syndrome = hps_m_syndrome(path->bits, d->A);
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
