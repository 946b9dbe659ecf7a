#include "hps_m_scl.h"

#include <string.h>

#define LIST HPS_M_SCL_LIST
#define STAGES HPS_M_N_MAX_LOG
#define HALF_MAX (HPS_M_N_MAX / 2)
#define KBITS_WORDS 3

/* STOP TABLE RESET VALUES */

const uint8_t hps_m_stop_sixteenths[HPS_M_STOP_POINTS] = {7, 12, 14};

/* Set at each cell's FER 1e-2 point with GAIN = round(4 * 65536 / sigma). */
const uint16_t hps_m_stop_reset[HPS_M_STOP_AL_CODES][HPS_M_STOP_K_BINS][HPS_M_STOP_POINTS] = {
    {{77, 80, 80}, {38, 41, 41}, {13, 14, 14}, {HPS_M_STOP_OFF, HPS_M_STOP_OFF, HPS_M_STOP_OFF}},
    {{203, 206, 206}, {142, 146, 147}, {92, 96, 96}, {58, 65, 66}},
    {{497, 500, 500}, {384, 393, 393}, {297, 309, 309}, {256, 263, 263}},
    {{742, 748, 748}, {619, 630, 631}, {495, 515, 516}, {429, 439, 441}},
    {{1040, 1048, 1048}, {901, 916, 916}, {715, 742, 743}, {608, 622, 624}},
};

/* NODE CLASSIFIER */

static void classify(const uint8_t *info, int stage, int first, unsigned node_set,
                     hps_m_node_t *nodes, int *count) {
  int size = 1 << stage;
  int ones = 0;
  for (int i = first; i < first + size; i++) ones += info[i] ? 1 : 0;

  int type = -1;
  if (ones == 0 && (stage == 0 || !(node_set & HPS_M_NODES_LEAF)))
    type = HPS_M_NODE_RATE0;
  else if (stage == 0)
    type = HPS_M_NODE_BIT;
  else if ((node_set & HPS_M_NODES_RATE1) && ones == size)
    type = HPS_M_NODE_RATE1;
  else if ((node_set & HPS_M_NODES_REP) && ones == 1 && info[first + size - 1])
    type = HPS_M_NODE_REP;
  else if ((node_set & HPS_M_NODES_SPC) && stage >= 2 && ones == size - 1 && !info[first])
    type = HPS_M_NODE_SPC;

  if (type >= 0) {
    nodes[*count].type = (uint8_t)type;
    nodes[*count].stage = (uint8_t)stage;
    nodes[*count].first = (uint16_t)first;
    (*count)++;
    return;
  }
  classify(info, stage - 1, first, node_set, nodes, count);
  classify(info, stage - 1, first + size / 2, node_set, nodes, count);
}

int hps_m_scl_classify(const hps_m_cons_t *cons, unsigned node_set, hps_m_node_t *nodes) {
  int count = 0;
  classify(cons->info, cons->n, 0, node_set, nodes, &count);
  return count;
}

/* SORTER */

void hps_m_sort16(const hps_m_cand_t in[HPS_M_SCL_CANDS], hps_m_cand_t out[HPS_M_SCL_LIST]) {
  uint32_t key[HPS_M_SCL_CANDS];
  int count = 0;
  for (int i = 0; i < HPS_M_SCL_CANDS; i++) {
    if (!in[i].live) continue;
    uint32_t value = ((uint32_t)in[i].metric << 8) | in[i].index;
    int j = count++;
    for (; j > 0 && key[j - 1] > value; j--) key[j] = key[j - 1];
    key[j] = value;
  }
  memset(out, 0, sizeof(hps_m_cand_t) * HPS_M_SCL_LIST);
  for (int r = 0; r < count && r < HPS_M_SCL_LIST; r++) {
    out[r].live = 1;
    out[r].metric = (uint16_t)(key[r] >> 8);
    out[r].index = (uint8_t)(key[r] & 0xFFu);
  }
}

/* DECODER STATE */

typedef struct {
  int n;
  int N;
  int K;
  int A;
  int node_count;
  hps_m_node_t node[HPS_M_N_MAX];
  uint8_t pattern[HPS_M_K_MAX];  /* c index of information bit j */
  const int8_t *root;

  int8_t alpha[LIST][STAGES][HALF_MAX];
  uint8_t alpha_ptr[LIST][STAGES];
  uint8_t beta[LIST][STAGES][HALF_MAX];  /* left child partial sums */
  uint8_t beta_ptr[LIST][STAGES];
  uint64_t bits[LIST][KBITS_WORDS];
  uint16_t metric[LIST];
  uint8_t failed[LIST];
  uint32_t base;
  int saturations;
} scl_t;

/* One decoder state per thread. It is too large for the stack of a small thread. */
static _Thread_local scl_t scl_state;

static int count_trailing_zeros(int x) {
  int t = 0;
  while (!(x & 1)) {
    x >>= 1;
    t++;
  }
  return t;
}

static const int8_t *stage_alpha(const scl_t *d, int path, int stage) {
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

static uint32_t full_metric(const scl_t *d, int path) {
  uint32_t full = d->base + d->metric[path];
  return full > HPS_M_SCL_FULL_MAX ? HPS_M_SCL_FULL_MAX : full;
}

/* F AND G */

static inline int f_op(int a, int b) {
  int magnitude_a = a < 0 ? -a : a;
  int magnitude_b = b < 0 ? -b : b;
  int magnitude = magnitude_a < magnitude_b ? magnitude_a : magnitude_b;
  return (a ^ b) < 0 ? -magnitude : magnitude;
}

static inline int g_op(int a, int b, int u) {
  int value = b + (u ? -a : a);
  value = value > HPS_M_LLR_MAX ? HPS_M_LLR_MAX : value;
  return value < -HPS_M_LLR_MAX ? -HPS_M_LLR_MAX : value;
}

/* Blocks of 16 keep the loops vectorizable at -O2. */
static void f_stage(const int8_t *restrict parent, int8_t *restrict out, int half) {
  if (half < 16) {
    for (int i = 0; i < half; i++) out[i] = (int8_t)f_op(parent[i], parent[i + half]);
    return;
  }
  for (int block = 0; block < half; block += 16)
    for (int i = block; i < block + 16; i++) out[i] = (int8_t)f_op(parent[i], parent[i + half]);
}

static void g_stage(const int8_t *restrict parent, const uint8_t *restrict left,
                    int8_t *restrict out, int half) {
  if (half < 16) {
    for (int i = 0; i < half; i++) out[i] = (int8_t)g_op(parent[i], parent[i + half], left[i]);
    return;
  }
  for (int block = 0; block < half; block += 16)
    for (int i = block; i < block + 16; i++)
      out[i] = (int8_t)g_op(parent[i], parent[i + half], left[i]);
}

static void descend(scl_t *d, int path, int stage, int first) {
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

/* The node's partial sums arrive in cur and are combined in place while the
   node is a right child. The result is stored as a left child, or dropped at
   the root. */
static void ascend(scl_t *d, int path, int stage, int first, uint8_t *cur) {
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

/* CRC */

static int crc_value(const scl_t *d, int path, int crc_bit) {
  uint8_t c[HPS_M_K_MAX];
  for (int i = 0; i < d->A; i++) c[i] = (uint8_t)get_bit(d->bits[path], i);
  memset(c + d->A, 0, HPS_M_CRC_LEN);
  uint32_t syndrome = hps_m_syndrome(c, d->A);
  return (int)((syndrome >> (HPS_M_CRC_LEN - 1 - crc_bit)) & 1u);
}

/* NODE PROCESSING */

static void rate0(scl_t *d, int stage) {
  int size = 1 << stage;
  for (int l = 0; l < LIST; l++) {
    if (d->failed[l]) continue;
    const int8_t *alpha = stage_alpha(d, l, stage);
    uint32_t sum = d->metric[l];
    for (int i = 0; i < size; i++)
      if (alpha[i] < 0) sum += (uint32_t)(-alpha[i]);
    if (sum > HPS_M_SCL_PM_MAX) {
      sum = HPS_M_SCL_PM_MAX;
      d->saturations++;
    }
    d->metric[l] = (uint16_t)sum;
  }
}

/* Returns the number of live paths after the split. */
static int split(scl_t *d, int info_index, const uint8_t *force) {
  int crc_index = d->pattern[info_index];
  int crc_bit = crc_index - d->A;
  int rule = crc_bit >= 0 && crc_bit < HPS_M_CRC_UNMASKED;

  hps_m_cand_t in[HPS_M_SCL_CANDS];
  uint8_t clipped[HPS_M_SCL_CANDS];
  for (int l = 0; l < LIST; l++) {
    int want = -1;
    if (force)
      want = force[crc_index] & 1;
    else if (rule && !d->failed[l])
      want = crc_value(d, l, crc_bit);
    int alpha = stage_alpha(d, l, 0)[0];
    int hard = alpha < 0;
    int magnitude = alpha < 0 ? -alpha : alpha;
    for (int b = 0; b < 2; b++) {
      int c = 2 * l + b;
      uint32_t metric = d->metric[l] + (uint32_t)(b != hard ? magnitude : 0);
      clipped[c] = metric > HPS_M_SCL_PM_MAX;
      in[c].live = (uint8_t)(!d->failed[l] && (want < 0 || want == b));
      in[c].metric = (uint16_t)(clipped[c] ? HPS_M_SCL_PM_MAX : metric);
      in[c].index = (uint8_t)c;
    }
  }

  hps_m_cand_t out[LIST];
  hps_m_sort16(in, out);

  uint8_t old_alpha_ptr[LIST][STAGES];
  uint8_t old_beta_ptr[LIST][STAGES];
  uint64_t old_bits[LIST][KBITS_WORDS];
  memcpy(old_alpha_ptr, d->alpha_ptr, sizeof(old_alpha_ptr));
  memcpy(old_beta_ptr, d->beta_ptr, sizeof(old_beta_ptr));
  memcpy(old_bits, d->bits, sizeof(old_bits));

  int live = 0;
  for (int r = 0; r < LIST; r++) {
    if (!out[r].live) {
      d->failed[r] = 1;
      continue;
    }
    int parent = out[r].index >> 1;
    int bit = out[r].index & 1;
    memcpy(d->alpha_ptr[r], old_alpha_ptr[parent], STAGES);
    memcpy(d->beta_ptr[r], old_beta_ptr[parent], STAGES);
    memcpy(d->bits[r], old_bits[parent], sizeof(old_bits[0]));
    put_bit(d->bits[r], crc_index, bit);
    d->metric[r] = out[r].metric;
    d->failed[r] = 0;
    if (clipped[out[r].index]) d->saturations++;
    live++;
  }
  if (live == 0) return 0;

  /* normalisation */
  uint16_t smallest = out[0].metric;
  for (int r = 0; r < LIST; r++)
    if (!d->failed[r]) d->metric[r] = (uint16_t)(d->metric[r] - smallest);
  d->base += smallest;
  if (d->base > HPS_M_SCL_FULL_MAX) d->base = HPS_M_SCL_FULL_MAX;
  return live;
}

static uint16_t smallest_full(const scl_t *d) {
  uint32_t smallest = HPS_M_SCL_FULL_MAX;
  for (int l = 0; l < LIST; l++)
    if (!d->failed[l] && full_metric(d, l) < smallest) smallest = full_metric(d, l);
  return (uint16_t)smallest;
}

static int metric_stop(scl_t *d, const hps_m_scl_stop_t *stop, int decided) {
  int live = 0;
  for (int c = 0; c < stop->count; c++) {
    if (stop->after[c] != decided) continue;
    for (int l = 0; l < LIST; l++)
      if (!d->failed[l] && full_metric(d, l) > stop->threshold[c]) d->failed[l] = 1;
  }
  for (int l = 0; l < LIST; l++) live += !d->failed[l];
  return live;
}

/* DECODE */

static int setup(scl_t *d, const int8_t *llr, const hps_m_cons_t *cons, int A) {
  if (A < HPS_M_A_MIN || A > HPS_M_A_MAX || cons->K != A + HPS_M_CRC_LEN) return -1;
  if (cons->n < HPS_M_N_MIN_LOG || cons->n > HPS_M_N_MAX_LOG) return -1;
  d->n = cons->n;
  d->N = cons->N;
  d->K = cons->K;
  d->A = A;
  d->root = llr;
  d->node_count = hps_m_scl_classify(cons, HPS_M_NODES_BASE, d->node);
  if (hps_m_crc_il_pattern(d->K, d->pattern) != d->K) return -1;

  memset(d->alpha_ptr, 0, sizeof(d->alpha_ptr));
  memset(d->beta_ptr, 0, sizeof(d->beta_ptr));
  memset(d->bits, 0, sizeof(d->bits));
  memset(d->metric, 0, sizeof(d->metric));
  memset(d->failed, 1, sizeof(d->failed));
  d->failed[0] = 0;
  d->base = 0;
  d->saturations = 0;
  return 0;
}

static int run(scl_t *d, const hps_m_scl_stop_t *stop, const uint8_t *force, uint16_t *trace,
               int *leaves) {
  uint8_t cur[LIST][HPS_M_N_MAX];
  int decided = 0;

  for (int k = 0; k < d->node_count; k++) {
    const hps_m_node_t *node = &d->node[k];
    int stage = node->stage;
    int first = node->first;

    if (node->type == HPS_M_NODE_BIT) {
      if (trace) trace[decided] = smallest_full(d);
      if (stop && metric_stop(d, stop, decided) == 0) {
        *leaves = first;
        return 0;
      }
    }

    for (int l = 0; l < LIST; l++)
      if (!d->failed[l]) descend(d, l, stage, first);

    if (node->type == HPS_M_NODE_RATE0) {
      rate0(d, stage);
      for (int l = 0; l < LIST; l++) memset(cur[l], 0, (size_t)1 << stage);
    } else {
      if (split(d, decided, force) == 0) {
        *leaves = first + 1;
        return 0;
      }
      for (int l = 0; l < LIST; l++) cur[l][0] = (uint8_t)get_bit(d->bits[l], d->pattern[decided]);
      decided++;
    }

    for (int l = 0; l < LIST; l++)
      if (!d->failed[l]) ascend(d, l, stage, first, cur[l]);
  }

  if (trace) trace[decided] = smallest_full(d);
  *leaves = d->N;
  if (stop && metric_stop(d, stop, decided) == 0) return 0;
  return 1;
}

static void report(const scl_t *d, int leaves, hps_m_scl_result_t *out) {
  memset(out, 0, sizeof(*out));
  out->leaves = leaves;
  out->saturations = d->saturations;
  int live = 0;
  for (int l = 0; l < LIST; l++) {
    hps_m_scl_path_t *path = &out->path[l];
    path->failed = d->failed[l];
    if (path->failed) continue;
    live++;
    path->metric = (uint16_t)full_metric(d, l);
    for (int i = 0; i < d->K; i++) path->bits[i] = (uint8_t)get_bit(d->bits[l], i);
    path->syndrome = hps_m_syndrome(path->bits, d->A);
  }
  out->terminated = live == 0;
}

int hps_m_scl_decode_stop(const int8_t *llr, const hps_m_cons_t *cons, int A,
                          const hps_m_scl_stop_t *stop, hps_m_scl_result_t *out) {
  scl_t *d = &scl_state;
  if (setup(d, llr, cons, A) != 0) return -1;
  int leaves;
  run(d, stop, NULL, NULL, &leaves);
  report(d, leaves, out);

  int live = 0;
  for (int l = 0; l < LIST; l++) live += !out->path[l].failed;
  return live;
}

int hps_m_scl_decode(const int8_t *llr, const hps_m_cons_t *cons, int A,
                     hps_m_scl_result_t *out) {
  return hps_m_scl_decode_stop(llr, cons, A, NULL, out);
}

/* With c given, every information bit is forced to c, so path 0 carries the
   metric the correct path would have in the list. Without c the list runs
   free. trace[j] is the smallest full metric before information bit j, and
   trace[K] the one at the end. A list that dies early leaves 65535 behind. */
int hps_m_scl_trace(const int8_t *llr, const hps_m_cons_t *cons, int A, const uint8_t *c,
                    uint16_t *trace, hps_m_scl_result_t *out) {
  scl_t *d = &scl_state;
  if (setup(d, llr, cons, A) != 0) return -1;
  for (int j = 0; j <= d->K; j++) trace[j] = HPS_M_SCL_FULL_MAX;
  int leaves;
  run(d, NULL, c, trace, &leaves);
  if (out) report(d, leaves, out);
  return d->saturations;
}

int hps_m_scl_best(const hps_m_scl_result_t *result, uint16_t rnti) {
  int best = -1;
  for (int l = 0; l < LIST; l++) {
    const hps_m_scl_path_t *path = &result->path[l];
    if (path->failed) continue;
    if ((path->syndrome >> 16) != 0 || (path->syndrome & 0xFFFFu) != rnti) continue;
    if (best < 0 || path->metric < result->path[best].metric) best = l;
  }
  return best;
}

/* STOP TABLE */

int hps_m_stop_k_bin(int K) {
  if (K < 64) return 0;
  if (K < 96) return 1;
  if (K < 128) return 2;
  return 3;
}

int hps_m_stop_al_code(int al) {
  for (int code = 0; code < HPS_M_STOP_AL_CODES; code++)
    if (al == 1 << code) return code;
  return -1;
}

void hps_m_stop_setup(const uint16_t table[][HPS_M_STOP_K_BINS][HPS_M_STOP_POINTS], int al,
                      int K, hps_m_scl_stop_t *stop) {
  int code = hps_m_stop_al_code(al);
  int bin = hps_m_stop_k_bin(K);
  stop->count = HPS_M_STOP_POINTS;
  for (int c = 0; c < HPS_M_STOP_POINTS; c++) {
    stop->after[c] = (uint16_t)((K * hps_m_stop_sixteenths[c]) >> 4);
    stop->threshold[c] = code < 0 ? HPS_M_STOP_OFF : table[code][bin][c];
  }
}
