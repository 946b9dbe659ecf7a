#include "hps_m_scl.h"

#include <string.h>

#define LIST HPS_M_SCL_LIST
#define STAGES HPS_M_UCI_N_MAX_LOG
#define LEAF_MAX HPS_M_UCI_N_MAX
#define HALF_MAX (LEAF_MAX / 2)
#define KBITS_WORDS ((HPS_M_UCI_K_MAX + 63) / 64)
#define NODE_MAX (1 << HPS_M_NODE_STAGE_MAX)

/* UCI registers */
#define PC_REGISTER_BITS 5
#define UCI_CRC6_POLY 0x21u   /* D^6 + D^5 + 1, top term implied */
#define UCI_CRC11_POLY 0x621u /* D^11 + D^10 + D^9 + D^5 + 1 */

/* STOP TABLE RESET VALUES */

const uint8_t hps_m_stop_sixteenths[HPS_M_STOP_POINTS] = {3, 4, 6};

/* Set at each cell's FER 1e-2 point with GAIN = round(4 * 65536 / sigma). */
const uint16_t hps_m_stop_reset[HPS_M_STOP_AL_CODES][HPS_M_STOP_K_BINS][HPS_M_STOP_POINTS] = {
    {{50, 69, 69}, {35, 36, 36}, {12, 13, 13}, {HPS_M_STOP_OFF, HPS_M_STOP_OFF, HPS_M_STOP_OFF}},
    {{159, 174, 191}, {121, 125, 133}, {75, 76, 76}, {54, 56, 57}},
    {{427, 451, 471}, {309, 365, 379}, {259, 259, 297}, {216, 229, 250}},
    {{658, 681, 710}, {509, 590, 613}, {438, 438, 490}, {370, 388, 415}},
    {{943, 968, 1007}, {743, 872, 897}, {633, 633, 705}, {529, 552, 596}},
};

/* NODE CLASSIFIER */

static int node_kind(const uint8_t *info, const uint8_t *pc, int stage, int first,
                     unsigned node_set) {
  int size = 1 << stage;
  int ones = 0;
  int checks = 0;
  for (int i = first; i < first + size; i++) {
    ones += info[i] ? 1 : 0;
    if (pc) checks += pc[i] ? 1 : 0;
  }

  /* A parity-check bit is always a leaf of its own. */
  if (checks > 0) return stage == 0 ? HPS_M_NODE_PC : -1;
  if (ones == 0 && (stage == 0 || !(node_set & HPS_M_NODES_LEAF))) return HPS_M_NODE_RATE0;
  if (stage == 0) return HPS_M_NODE_BIT;
  if (stage > HPS_M_NODE_STAGE_MAX) return -1;
  if ((node_set & HPS_M_NODES_RATE1) && ones == size) return HPS_M_NODE_RATE1;
  if ((node_set & HPS_M_NODES_REP) && ones == 1 && info[first + size - 1]) return HPS_M_NODE_REP;
  if ((node_set & HPS_M_NODES_SPC) && stage >= 2 && ones == size - 1 && !info[first])
    return HPS_M_NODE_SPC;
  return -1;
}

/* Top-down, so the first kind found at a leaf is the largest subtree that
   starts there. */
static void classify(const uint8_t *info, const uint8_t *pc, int stage, int first,
                     unsigned node_set, hps_m_node_t *nodes, int *count) {
  int type = node_kind(info, pc, stage, first, node_set);
  if (type >= 0) {
    nodes[*count].type = (uint8_t)type;
    nodes[*count].stage = (uint8_t)stage;
    nodes[*count].first = (uint16_t)first;
    (*count)++;
    return;
  }
  classify(info, pc, stage - 1, first, node_set, nodes, count);
  classify(info, pc, stage - 1, first + (1 << stage) / 2, node_set, nodes, count);
}

int hps_m_scl_classify(const hps_m_cons_t *cons, unsigned node_set, hps_m_node_t *nodes) {
  int count = 0;
  classify(cons->info, NULL, cons->n, 0, node_set, nodes, &count);
  return count;
}

int hps_m_scl_classify_uci(const hps_m_ucons_t *cons, unsigned node_set, hps_m_node_t *nodes) {
  int count = 0;
  classify(cons->info, cons->pc, cons->n, 0, node_set, nodes, &count);
  return count;
}

int hps_m_scl_node_info(const hps_m_node_t *node) {
  int size = 1 << node->stage;
  switch (node->type) {
    case HPS_M_NODE_RATE0:
    case HPS_M_NODE_PC:
      return 0;
    case HPS_M_NODE_RATE1:
      return size;
    case HPS_M_NODE_SPC:
      return size - 1;
    default:
      return 1;
  }
}

int hps_m_scl_node_forks(const hps_m_node_t *node) {
  int size = 1 << node->stage;
  switch (node->type) {
    case HPS_M_NODE_RATE0:
    case HPS_M_NODE_PC:
      return 0;
    case HPS_M_NODE_RATE1:
      return size < HPS_M_RATE1_FORKS ? size : HPS_M_RATE1_FORKS;
    case HPS_M_NODE_SPC:
      return (size < HPS_M_SPC_FORKS + 1 ? size : HPS_M_SPC_FORKS + 1) - 1;
    default:
      return 1;
  }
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
  int words;  /* decided bit words in use */
  int node_count;
  hps_m_node_t node[LEAF_MAX];
  uint16_t pattern[HPS_M_UCI_K_MAX];  /* c index of information bit j */
  const int8_t *root;

  /* UCI mode */
  int uci;
  int crc_len;
  uint8_t info[LEAF_MAX];
  uint8_t parity[LIST];  /* 5-bit cyclic register, u_n sits in bit 0 */
  uint16_t crc[LIST];

  /* PBCH mode: syndrome of the all-zero word, which removes the leading ones */
  uint32_t crc_constant;

  int8_t alpha[LIST][STAGES][HALF_MAX];
  uint8_t alpha_ptr[LIST][STAGES];
  uint8_t beta[LIST][STAGES][HALF_MAX];  /* left child partial sums */
  uint8_t beta_ptr[LIST][STAGES];
  uint64_t bits[LIST][KBITS_WORDS];
  uint16_t metric[LIST];
  uint8_t failed[LIST];
  uint32_t base;
  int saturations;
  int cycles;
  int selections;
  int node_first;  /* first leaf of the node in progress */
  int mark;        /* leaf from which the next selection is recorded, or -1 */
  uint32_t prior;  /* base after the last selection */
  hps_m_scl_split_t split;

  /* node in progress, per path */
  uint8_t word[LIST][NODE_MAX];   /* partial sums at the node's stage */
  uint8_t hard[LIST][NODE_MAX];
  uint8_t order[LIST][NODE_MAX];  /* positions by (|alpha|, index) ascending */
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

static int magnitude_of(int value) { return value < 0 ? -value : value; }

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

/* u = x G and x = u G for the same transform */
static void polar_transform(uint8_t *x, int size) {
  for (int half = 1; half < size; half <<= 1)
    for (int block = 0; block < size; block += 2 * half)
      for (int i = block; i < block + half; i++) x[i] ^= x[i + half];
}

/* CRC */

static int crc_value(const scl_t *d, int path, int crc_bit) {
  uint8_t c[HPS_M_K_MAX];
  for (int i = 0; i < d->A; i++) c[i] = (uint8_t)get_bit(d->bits[path], i);
  memset(c + d->A, 0, HPS_M_CRC_LEN);
  uint32_t syndrome = hps_m_syndrome(c, d->A) ^ d->crc_constant;
  return (int)((syndrome >> (HPS_M_CRC_LEN - 1 - crc_bit)) & 1u);
}

/* Unmasked CRC bit number of information bit j, or -1 */
static int checked_crc_bit(const scl_t *d, int info_index) {
  if (d->uci) return -1;
  int crc_bit = d->pattern[info_index] - d->A;
  return crc_bit >= 0 && crc_bit < HPS_M_CRC_UNMASKED ? crc_bit : -1;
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

/* Every leaf turns the parity register once. Only information leaves are
   XORed into it and fed to the CRC register, so a parity-check bit is never
   fed back. u is NULL for a node without information leaves. */
static void uci_feed(scl_t *d, int path, int first, int size, const uint8_t *u) {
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

/* SELECTION */

/* A difference to the least live metric saturates at 1023 and is counted. */
static uint16_t clip(scl_t *d, uint32_t difference) {
  if (difference <= HPS_M_SCL_PM_MAX) return (uint16_t)difference;
  d->saturations++;
  return HPS_M_SCL_PM_MAX;
}

/* The sorter ranks the saturated metric; wide keeps the sum before saturation. */
static void offer(hps_m_cand_t *in, uint32_t *wide, int c, int live, uint32_t metric) {
  wide[c] = metric;
  in[c].live = (uint8_t)live;
  in[c].metric = (uint16_t)(metric > HPS_M_SCL_PM_MAX ? HPS_M_SCL_PM_MAX : metric);
  in[c].index = (uint8_t)c;
}

static void record_split(scl_t *d, const hps_m_cand_t *in, const uint32_t *wide,
                         const hps_m_cand_t *out) {
  hps_m_scl_split_t *split = &d->split;
  split->selection = d->selections;
  split->leaf = d->node_first;
  split->base = d->base;
  split->prior = d->prior;
  split->least = out[0].live ? out[0].metric : 0;
  for (int c = 0; c < HPS_M_SCL_CANDS; c++) {
    split->live[c] = in[c].live;
    split->wide[c] = (uint16_t)wide[c];
  }
  d->mark = -1;
}

/* Survivor r takes its parent's pointer rows, decided bits and node state,
   and choice[r] receives the candidate's bit. The saturated metric of rank 0
   moves into the base, and each survivor keeps its candidate metric before
   saturation less that amount. Returns the live count. */
static int select_paths(scl_t *d, const hps_m_cand_t *in, const uint32_t *wide,
                        uint8_t *choice) {
  hps_m_cand_t out[LIST];
  hps_m_sort16(in, out);
  if (d->mark >= 0 && d->node_first >= d->mark) record_split(d, in, wide, out);
  d->selections++;

  size_t bit_bytes = sizeof(uint64_t) * (size_t)d->words;
  uint8_t old_alpha_ptr[LIST][STAGES];
  uint8_t old_beta_ptr[LIST][STAGES];
  uint64_t old_bits[LIST][KBITS_WORDS];
  uint8_t old_word[LIST][NODE_MAX];
  uint8_t old_hard[LIST][NODE_MAX];
  uint8_t old_order[LIST][NODE_MAX];
  uint8_t old_parity[LIST];
  uint16_t old_crc[LIST];
  memcpy(old_alpha_ptr, d->alpha_ptr, sizeof(old_alpha_ptr));
  memcpy(old_beta_ptr, d->beta_ptr, sizeof(old_beta_ptr));
  for (int l = 0; l < LIST; l++) memcpy(old_bits[l], d->bits[l], bit_bytes);
  memcpy(old_parity, d->parity, sizeof(old_parity));
  memcpy(old_crc, d->crc, sizeof(old_crc));
  memcpy(old_word, d->word, sizeof(old_word));
  memcpy(old_hard, d->hard, sizeof(old_hard));
  memcpy(old_order, d->order, sizeof(old_order));

  uint16_t least = out[0].live ? out[0].metric : 0;
  int live = 0;
  for (int r = 0; r < LIST; r++) {
    choice[r] = 0;
    if (!out[r].live) {
      d->failed[r] = 1;
      continue;
    }
    int parent = out[r].index >> 1;
    choice[r] = out[r].index & 1;
    memcpy(d->alpha_ptr[r], old_alpha_ptr[parent], STAGES);
    memcpy(d->beta_ptr[r], old_beta_ptr[parent], STAGES);
    memcpy(d->bits[r], old_bits[parent], bit_bytes);
    d->parity[r] = old_parity[parent];
    d->crc[r] = old_crc[parent];
    memcpy(d->word[r], old_word[parent], NODE_MAX);
    memcpy(d->hard[r], old_hard[parent], NODE_MAX);
    memcpy(d->order[r], old_order[parent], NODE_MAX);
    d->metric[r] = clip(d, wide[out[r].index] - least);
    d->failed[r] = 0;
    live++;
  }
  if (live == 0) return 0;

  d->base += least;
  if (d->base > HPS_M_SCL_FULL_MAX) d->base = HPS_M_SCL_FULL_MAX;
  d->prior = d->base;
  return live;
}

/* After penalties without a selection, sum[l] holds each live path's metric
   plus its penalty, unsaturated. The least live sum moves into the base. */
static void normalise(scl_t *d, const uint32_t *sum) {
  uint32_t least = 0;
  int found = 0;
  for (int l = 0; l < LIST; l++) {
    if (d->failed[l]) continue;
    if (!found || sum[l] < least) least = sum[l];
    found = 1;
  }
  for (int l = 0; l < LIST; l++)
    if (!d->failed[l]) d->metric[l] = clip(d, sum[l] - least);
  d->base += least;
  if (d->base > HPS_M_SCL_FULL_MAX) d->base = HPS_M_SCL_FULL_MAX;
}

/* NODE KINDS */

static void rate0(scl_t *d, int stage) {
  int size = 1 << stage;
  uint32_t sum[LIST];
  for (int l = 0; l < LIST; l++) {
    sum[l] = d->metric[l];
    if (d->failed[l]) continue;
    const int8_t *alpha = stage_alpha(d, l, stage);
    for (int i = 0; i < size; i++)
      if (alpha[i] < 0) sum[l] += (uint32_t)(-alpha[i]);
    if (d->uci) uci_feed(d, l, d->node_first, size, NULL);
  }
  normalise(d, sum);
}

/* A parity-check leaf takes the path's own parity bit like a frozen bit,
   without a selection. */
static void parity_check(scl_t *d) {
  uint32_t sum[LIST];
  for (int l = 0; l < LIST; l++) {
    sum[l] = d->metric[l];
    if (d->failed[l]) continue;
    int value = (int)(parity_shift(d->parity[l]) & 1u);
    int alpha = stage_alpha(d, l, 0)[0];
    if (value != (alpha < 0)) sum[l] += (uint32_t)magnitude_of(alpha);
    d->word[l][0] = (uint8_t)value;
    uci_feed(d, l, d->node_first, 1, NULL);
  }
  normalise(d, sum);
}

/* Single bits and REP nodes decide information bit j with one selection.
   cost[l][b] is the penalty of bit b. */
static int one_bit(scl_t *d, int stage, int info_index, const uint8_t *force,
                   uint32_t cost[LIST][2]) {
  int crc_index = d->pattern[info_index];
  int crc_bit = checked_crc_bit(d, info_index);

  hps_m_cand_t in[HPS_M_SCL_CANDS];
  uint32_t wide[HPS_M_SCL_CANDS];
  for (int l = 0; l < LIST; l++) {
    int want = -1;
    if (force)
      want = force[crc_index] & 1;
    else if (crc_bit >= 0 && !d->failed[l])
      want = crc_value(d, l, crc_bit);
    for (int b = 0; b < 2; b++)
      offer(in, wide, 2 * l + b, !d->failed[l] && (want < 0 || want == b),
            d->metric[l] + cost[l][b]);
  }

  uint8_t choice[LIST];
  int live = select_paths(d, in, wide, choice);
  int size = 1 << stage;
  for (int r = 0; r < LIST; r++) {
    if (d->failed[r]) continue;
    put_bit(d->bits[r], crc_index, choice[r]);
    memset(d->word[r], choice[r], (size_t)size);
    if (d->uci) {
      uint8_t u[NODE_MAX] = {0};
      u[size - 1] = choice[r];
      uci_feed(d, r, d->node_first, size, u);
    }
  }
  return live;
}

static int single_bit(scl_t *d, int info_index, const uint8_t *force) {
  uint32_t cost[LIST][2];
  for (int l = 0; l < LIST; l++) {
    int alpha = d->failed[l] ? 0 : stage_alpha(d, l, 0)[0];
    int hard = alpha < 0;
    cost[l][hard] = 0;
    cost[l][!hard] = (uint32_t)magnitude_of(alpha);
  }
  return one_bit(d, 0, info_index, force, cost);
}

static int repetition(scl_t *d, int stage, int info_index, const uint8_t *force) {
  uint32_t cost[LIST][2];
  for (int l = 0; l < LIST; l++) {
    cost[l][0] = cost[l][1] = 0;
    if (d->failed[l]) continue;
    const int8_t *alpha = stage_alpha(d, l, stage);
    for (int i = 0; i < 1 << stage; i++) {
      if (alpha[i] < 0) cost[l][0] += (uint32_t)(-alpha[i]);
      if (alpha[i] > 0) cost[l][1] += (uint32_t)alpha[i];
    }
  }
  return one_bit(d, stage, info_index, force, cost);
}

/* Hard decisions and reliability order of every live path */
static void prepare(scl_t *d, int stage) {
  int size = 1 << stage;
  for (int l = 0; l < LIST; l++) {
    if (d->failed[l]) continue;
    const int8_t *alpha = stage_alpha(d, l, stage);
    for (int i = 0; i < size; i++) {
      d->hard[l][i] = alpha[i] < 0;
      d->word[l][i] = d->hard[l][i];
      int j = i;
      for (; j > 0 && magnitude_of(alpha[d->order[l][j - 1]]) > magnitude_of(alpha[i]); j--)
        d->order[l][j] = d->order[l][j - 1];
      d->order[l][j] = (uint8_t)i;
    }
  }
}

/* flip_zero selects the SPC fork, which also flips position r_0 */
static int fork_step(scl_t *d, int stage, int t, int flip_zero) {
  hps_m_cand_t in[HPS_M_SCL_CANDS];
  uint32_t wide[HPS_M_SCL_CANDS];
  for (int l = 0; l < LIST; l++) {
    uint32_t penalty = 0;
    if (!d->failed[l]) {
      const int8_t *alpha = stage_alpha(d, l, stage);
      int position = d->order[l][t];
      int zero = d->order[l][0];
      penalty = (uint32_t)magnitude_of(alpha[position]);
      if (flip_zero) {
        if (d->word[l][zero] == d->hard[l][zero])
          penalty += (uint32_t)magnitude_of(alpha[zero]);
        else
          penalty -= (uint32_t)magnitude_of(alpha[zero]);
      }
    }
    offer(in, wide, 2 * l, !d->failed[l], d->metric[l]);
    offer(in, wide, 2 * l + 1, !d->failed[l], d->metric[l] + penalty);
  }

  uint8_t choice[LIST];
  int live = select_paths(d, in, wide, choice);
  for (int r = 0; r < LIST; r++) {
    if (d->failed[r] || !choice[r]) continue;
    d->word[r][d->order[r][t]] ^= 1u;
    if (flip_zero) d->word[r][d->order[r][0]] ^= 1u;
  }
  return live;
}

static int rate1(scl_t *d, int stage) {
  int size = 1 << stage;
  int forks = size < HPS_M_RATE1_FORKS ? size : HPS_M_RATE1_FORKS;
  prepare(d, stage);
  int live = 1;
  for (int t = 0; t < forks && live; t++) live = fork_step(d, stage, t, 0);
  return live;
}

static int spc(scl_t *d, int stage) {
  int size = 1 << stage;
  int forks = (size < HPS_M_SPC_FORKS + 1 ? size : HPS_M_SPC_FORKS + 1) - 1;
  prepare(d, stage);
  uint32_t sum[LIST];
  for (int l = 0; l < LIST; l++) {
    sum[l] = d->metric[l];
    if (d->failed[l]) continue;
    int parity = 0;
    for (int i = 0; i < size; i++) parity ^= d->hard[l][i];
    if (!parity) continue;
    int zero = d->order[l][0];
    d->word[l][zero] ^= 1u;
    sum[l] += (uint32_t)magnitude_of(stage_alpha(d, l, stage)[zero]);
  }
  normalise(d, sum);
  int live = 1;
  for (int t = 1; t <= forks && live; t++) live = fork_step(d, stage, t, 1);
  return live;
}

/* A forced node takes the sent bits at once, with the penalty of every
   position that differs from its hard decision and one selection. */
static int forced(scl_t *d, int stage, int info_index, int frozen_first, const uint8_t *force) {
  int size = 1 << stage;
  uint8_t target[NODE_MAX];
  for (int i = 0; i < size; i++)
    target[i] = (uint8_t)(frozen_first && i == 0 ? 0 : force[d->pattern[info_index++]] & 1);
  polar_transform(target, size);

  hps_m_cand_t in[HPS_M_SCL_CANDS];
  uint32_t wide[HPS_M_SCL_CANDS];
  for (int l = 0; l < LIST; l++) {
    uint32_t penalty = 0;
    if (!d->failed[l]) {
      const int8_t *alpha = stage_alpha(d, l, stage);
      for (int i = 0; i < size; i++)
        if (target[i] != (alpha[i] < 0)) penalty += (uint32_t)magnitude_of(alpha[i]);
    }
    offer(in, wide, 2 * l, !d->failed[l], d->metric[l] + penalty);
    offer(in, wide, 2 * l + 1, 0, 0);
  }
  uint8_t choice[LIST];
  int live = select_paths(d, in, wide, choice);
  for (int r = 0; r < LIST; r++)
    if (!d->failed[r]) memcpy(d->word[r], target, (size_t)size);
  return live;
}

/* Stores the information bits of a Rate-1 or SPC node in CRC order, then
   fails every path that contradicts an unmasked CRC bit of the node. */
static int finish_node(scl_t *d, int stage, int info_index, int frozen_first) {
  int size = 1 << stage;
  int live = 0;
  for (int l = 0; l < LIST; l++) {
    if (d->failed[l]) continue;
    uint8_t u[NODE_MAX];
    memcpy(u, d->word[l], (size_t)size);
    polar_transform(u, size);
    for (int i = frozen_first; i < size; i++)
      put_bit(d->bits[l], d->pattern[info_index + i - frozen_first], u[i]);
    if (d->uci) uci_feed(d, l, d->node_first, size, u);
  }
  for (int l = 0; l < LIST; l++) {
    if (d->failed[l]) continue;
    for (int j = info_index; j < info_index + size - frozen_first; j++) {
      int crc_bit = checked_crc_bit(d, j);
      if (crc_bit >= 0 && crc_value(d, l, crc_bit) != get_bit(d->bits[l], d->pattern[j])) {
        d->failed[l] = 1;
        break;
      }
    }
    live += !d->failed[l];
  }
  return live;
}

/* METRIC STOP */

static uint16_t smallest_full(const scl_t *d) {
  uint32_t smallest = HPS_M_SCL_FULL_MAX;
  for (int l = 0; l < LIST; l++)
    if (!d->failed[l] && full_metric(d, l) < smallest) smallest = full_metric(d, l);
  return (uint16_t)smallest;
}

/* Checkpoints on information bits decided to decided + count - 1 */
static int metric_stop(scl_t *d, const hps_m_scl_stop_t *stop, int decided, int count) {
  int live = 0;
  for (int c = 0; c < stop->count; c++) {
    if (stop->after[c] < decided || stop->after[c] >= decided + count) continue;
    for (int l = 0; l < LIST; l++)
      if (!d->failed[l] && full_metric(d, l) > stop->threshold[c]) d->failed[l] = 1;
  }
  for (int l = 0; l < LIST; l++) live += !d->failed[l];
  return live;
}

/* DECODE CYCLES */

/* Cycles from the start to the first step, and to the first step of a node
   with information bits, which waits for the information order table */
#define FIRST_ISSUE 3
#define TABLE_READY 23
#define ROW_WIDTH 32
#define ROW_GAP 2
#define WINNER_PICK 4  /* winner and partial-sum registers, then the walk's transform and compaction stages */
#define PICK_WIDTH 32  /* payload positions walked a cycle */

static int stage_rows(int stage) { return stage <= 5 ? 1 : (1 << stage) / ROW_WIDTH; }

/* Cycles from the final step to the next node's first step (next) and to a
   complete result when the node is the last (last) */
static int node_next(const hps_m_node_t *node) {
  switch (node->type) {
    case HPS_M_NODE_RATE0:
    case HPS_M_NODE_PC:
      return 3;
    case HPS_M_NODE_BIT:
      return 6;
    case HPS_M_NODE_REP:
      return 8;
    default:
      return 4 * hps_m_scl_node_forks(node) + 7;
  }
}

static int node_last(const hps_m_node_t *node) {
  int split_end = node->type == HPS_M_NODE_BIT || node->type == HPS_M_NODE_REP;
  return node_next(node) + (split_end ? 3 : 4);
}

/* Cycle of the node's final step, given the cycle of its first step */
static int node_final(int n, const hps_m_node_t *node, int issue) {
  int top = node->first == 0 ? n - 1 : count_trailing_zeros(node->first);
  int cycle = issue + stage_rows(node->stage) - 1;
  for (int t = node->stage + 1; t <= top; t++)
    cycle += stage_rows(t) + (stage_rows(t) > 1 ? ROW_GAP : 0);
  return cycle;
}

/* First and final step of every node of a decode that runs to the end,
   counted from the start. Returns the result's cycle count. */
int hps_m_scl_schedule(const hps_m_cons_t *cons, const hps_m_node_t *nodes, int count,
                       int *issue, int *final) {
  int next = FIRST_ISSUE;
  int cycles = 0;
  for (int k = 0; k < count; k++) {
    if (hps_m_scl_node_info(&nodes[k]) > 0 && next < TABLE_READY) next = TABLE_READY;
    issue[k] = next;
    final[k] = node_final(cons->n, &nodes[k], next);
    next = final[k] + node_next(&nodes[k]);
    cycles = final[k] + node_last(&nodes[k]);
  }
  return cycles;
}

/* DECODE */

static void clear(scl_t *d) {
  d->words = (d->K + 63) / 64;
  memset(d->alpha_ptr, 0, sizeof(d->alpha_ptr));
  memset(d->beta_ptr, 0, sizeof(d->beta_ptr));
  memset(d->bits, 0, sizeof(d->bits));
  memset(d->metric, 0, sizeof(d->metric));
  memset(d->failed, 1, sizeof(d->failed));
  memset(d->word, 0, sizeof(d->word));
  memset(d->hard, 0, sizeof(d->hard));
  memset(d->order, 0, sizeof(d->order));
  d->failed[0] = 0;
  d->base = 0;
  d->saturations = 0;
  d->cycles = 0;
  d->selections = 0;
  d->node_first = 0;
  d->mark = -1;
  d->prior = 0;
  memset(&d->split, 0, sizeof(d->split));
  d->split.selection = -1;
  memset(d->parity, 0, sizeof(d->parity));
  memset(d->crc, 0, sizeof(d->crc));
}

static int setup(scl_t *d, const int8_t *llr, const hps_m_cons_t *cons, int A,
                 unsigned node_set) {
  if (A < HPS_M_A_MIN || A > HPS_M_A_MAX || cons->K != A + HPS_M_CRC_LEN) return -1;
  if (cons->n < HPS_M_N_MIN_LOG || cons->n > HPS_M_N_MAX_LOG) return -1;
  d->n = cons->n;
  d->N = cons->N;
  d->K = cons->K;
  d->A = A;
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

/* In UCI mode information bit j is c_j, and the CRC covers the whole block. */
static int setup_uci(scl_t *d, const int8_t *llr, const hps_m_ucons_t *cons, int crc_len) {
  if (crc_len != 6 && crc_len != 11) return -1;
  if (cons->n < HPS_M_N_MIN_LOG || cons->n > HPS_M_UCI_N_MAX_LOG || cons->N != 1 << cons->n) return -1;
  if (cons->K <= crc_len || cons->K > HPS_M_UCI_K_MAX || cons->K + cons->n_pc > cons->N) return -1;
  d->n = cons->n;
  d->N = cons->N;
  d->K = cons->K;
  d->A = cons->K - crc_len;
  d->root = llr;
  d->uci = 1;
  d->crc_len = crc_len;
  d->crc_constant = 0;
  d->node_count = hps_m_scl_classify_uci(cons, HPS_M_NODES_FAST, d->node);
  for (int j = 0; j < d->K; j++) d->pattern[j] = (uint16_t)j;
  memcpy(d->info, cons->info, (size_t)d->N);
  clear(d);

  int count = 0;
  for (int i = 0; i < d->N; i++) count += cons->info[i] ? 1 : 0;
  return count == d->K ? 0 : -1;
}

static int run(scl_t *d, const hps_m_scl_stop_t *stop, const uint8_t *force, uint16_t *trace,
               int *leaves) {
  uint8_t cur[LEAF_MAX];
  int decided = 0;
  int issue = FIRST_ISSUE;
  int final = 0;

  for (int k = 0; k < d->node_count; k++) {
    const hps_m_node_t *node = &d->node[k];
    int stage = node->stage;
    int first = node->first;
    int size = 1 << stage;
    int count = hps_m_scl_node_info(node);

    /* UCI decodes in payload order and has no table to wait for. */
    if (count > 0 && issue < TABLE_READY && !d->uci) issue = TABLE_READY;
    final = node_final(d->n, node, issue);
    issue = final + node_next(node);
    d->cycles = final + node_last(node);

    /* The core takes checkpoints after the descent, so an early end there
       completes 5 cycles after the final step. */
    if (count > 0) {
      if (trace)
        for (int j = decided; j < decided + count; j++) trace[j] = smallest_full(d);
      if (stop && metric_stop(d, stop, decided, count) == 0) {
        *leaves = first;
        d->cycles = final + 5;
        return 0;
      }
    }

    for (int l = 0; l < LIST; l++)
      if (!d->failed[l]) descend(d, l, stage, first);
    d->node_first = first;

    int live = 1;
    int frozen_first = node->type == HPS_M_NODE_SPC;
    switch (node->type) {
      case HPS_M_NODE_RATE0:
        rate0(d, stage);
        break;
      case HPS_M_NODE_PC:
        parity_check(d);
        break;
      case HPS_M_NODE_BIT:
        live = single_bit(d, decided, force);
        break;
      case HPS_M_NODE_REP:
        live = repetition(d, stage, decided, force);
        break;
      default:
        if (force)
          live = forced(d, stage, decided, frozen_first, force);
        else if (node->type == HPS_M_NODE_RATE1)
          live = rate1(d, stage);
        else
          live = spc(d, stage);
        if (live) live = finish_node(d, stage, decided, frozen_first);
        break;
    }
    if (live == 0) {
      *leaves = first + size;
      return 0;
    }
    decided += count;

    for (int l = 0; l < LIST; l++) {
      if (d->failed[l]) continue;
      /* A Rate-0 node can be larger than the node word. */
      if (node->type == HPS_M_NODE_RATE0)
        memset(cur, 0, (size_t)size);
      else
        memcpy(cur, d->word[l], (size_t)size);
      ascend(d, l, stage, first, cur);
    }
  }

  if (trace) trace[decided] = smallest_full(d);
  *leaves = d->N;
  return 1;
}

static void report(const scl_t *d, int leaves, hps_m_scl_result_t *out) {
  memset(out, 0, sizeof(*out));
  out->leaves = leaves;
  out->saturations = d->saturations;
  out->cycles = d->cycles;
  out->split = d->split;
  int live = 0;
  for (int l = 0; l < LIST; l++) {
    hps_m_scl_path_t *path = &out->path[l];
    path->failed = d->failed[l];
    if (path->failed) continue;
    live++;
    path->metric = (uint16_t)full_metric(d, l);
    for (int i = 0; i < d->K; i++) path->bits[i] = (uint8_t)get_bit(d->bits[l], i);
    path->syndrome = hps_m_syndrome(path->bits, d->A) ^ d->crc_constant;
  }
  out->terminated = live == 0;
}

static int decode_marked(const int8_t *llr, const hps_m_cons_t *cons, int A, unsigned node_set,
                         const hps_m_scl_stop_t *stop, int mark, hps_m_scl_result_t *out) {
  scl_t *d = &scl_state;
  if (setup(d, llr, cons, A, node_set) != 0) return -1;
  d->mark = mark;
  int leaves;
  run(d, stop, NULL, NULL, &leaves);
  report(d, leaves, out);

  int live = 0;
  for (int l = 0; l < LIST; l++) live += !out->path[l].failed;
  return live;
}

int hps_m_scl_decode_nodes(const int8_t *llr, const hps_m_cons_t *cons, int A, unsigned node_set,
                           const hps_m_scl_stop_t *stop, hps_m_scl_result_t *out) {
  return decode_marked(llr, cons, A, node_set, stop, -1, out);
}

int hps_m_scl_decode_split(const int8_t *llr, const hps_m_cons_t *cons, int A,
                           const hps_m_scl_stop_t *stop, int leaf, hps_m_scl_result_t *out) {
  return decode_marked(llr, cons, A, HPS_M_NODES_FAST, stop, leaf, out);
}

int hps_m_scl_decode_stop(const int8_t *llr, const hps_m_cons_t *cons, int A,
                          const hps_m_scl_stop_t *stop, hps_m_scl_result_t *out) {
  return hps_m_scl_decode_nodes(llr, cons, A, HPS_M_NODES_FAST, stop, out);
}

int hps_m_scl_decode(const int8_t *llr, const hps_m_cons_t *cons, int A,
                     hps_m_scl_result_t *out) {
  return hps_m_scl_decode_nodes(llr, cons, A, HPS_M_NODES_FAST, NULL, out);
}

/* With c given, every information bit is forced to c, so path 0 carries the
   metric the correct path would have in the list. Without c the list runs
   free. trace[j] is the smallest full metric at the start of the node that
   decides information bit j, and trace[K] the one at the end. A list that
   dies early leaves 65535 behind. */
int hps_m_scl_trace(const int8_t *llr, const hps_m_cons_t *cons, int A, const uint8_t *c,
                    uint16_t *trace, hps_m_scl_result_t *out) {
  scl_t *d = &scl_state;
  if (setup(d, llr, cons, A, HPS_M_NODES_FAST) != 0) return -1;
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

/* UCI DECODE */

/* The winner is the path of least metric among those whose CRC register is
   zero, or among all live paths when none is. Path metrics are compared
   rather than full metrics, because at N = 1,024 the base can saturate. */
static void report_uci(const scl_t *d, int leaves, hps_m_scl_uci_result_t *out) {
  memset(out, 0, sizeof(*out));
  out->leaves = leaves;
  out->saturations = d->saturations;
  out->cycles = d->cycles + WINNER_PICK + d->N / PICK_WIDTH;
  out->winner = -1;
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
    out->path_metric[l] = (uint16_t)full_metric(d, l);
    out->crc[l] = d->crc[l];
  }
  if (out->winner < 0) return;
  out->metric = out->path_metric[out->winner];
  for (int i = 0; i < d->K; i++) out->bits[i] = (uint8_t)get_bit(d->bits[out->winner], i);
}

int hps_m_scl_decode_uci(const int8_t *llr, const hps_m_ucons_t *cons, int crc_len,
                         hps_m_scl_uci_result_t *out) {
  scl_t *d = &scl_state;
  if (setup_uci(d, llr, cons, crc_len) != 0) return -1;
  int leaves;
  run(d, NULL, NULL, NULL, &leaves);
  report_uci(d, leaves, out);

  int live = 0;
  for (int l = 0; l < LIST; l++) live += !d->failed[l];
  return live;
}

/* PBCH DECODE */

int hps_m_scl_decode_bch(const int8_t *llr, const hps_m_cons_t *cons, const hps_m_scl_stop_t *stop,
                         hps_m_scl_result_t *out) {
  scl_t *d = &scl_state;
  if (setup(d, llr, cons, HPS_M_BCH_A, HPS_M_NODES_FAST) != 0) return -1;
  uint8_t zero[HPS_M_BCH_K] = {0};
  d->crc_constant = hps_m_syndrome(zero, HPS_M_BCH_A);
  int leaves;
  run(d, stop, NULL, NULL, &leaves);
  report(d, leaves, out);

  int live = 0;
  for (int l = 0; l < LIST; l++) live += !out->path[l].failed;
  return live;
}

static uint32_t bch_word(const uint8_t *bits) {
  uint32_t word = 0;
  for (int i = 0; i < HPS_M_BCH_A; i++) word |= (uint32_t)(bits[i] & 1u) << (HPS_M_BCH_A - 1 - i);
  return word;
}

int hps_m_bch_decode(const int8_t *llr, int cell, int lmax, unsigned mask, int missing,
                     const hps_m_scl_stop_t *stop, hps_m_bch_result_t *out) {
  memset(out, 0, sizeof(*out));
  if (hps_m_bch_dec_check(cell, lmax, (int)mask, 0) != HPS_M_BCH_VALID) return -1;
  hps_m_cons_t cons;
  if (hps_m_cons(HPS_M_BCH_K, HPS_M_BCH_E, &cons) != 0) return -1;
  out->missing = (uint8_t)(missing != 0);

  for (int nu = 0; nu < HPS_M_BCH_NU_COUNT; nu++) {
    hps_m_bch_hypothesis_t *hypothesis = &out->hypothesis[nu];
    hypothesis->winner = -1;
    if (!((mask >> nu) & 1u)) continue;
    hypothesis->tried = 1;

    int8_t recovered[HPS_M_N_MAX];
    if (hps_m_bch_rate_recover(llr, 0, cell, nu, &cons, recovered) != 0) return -1;
    if (hps_m_scl_decode_bch(recovered, &cons, stop, &hypothesis->result) < 0) return -1;
    int best = hps_m_scl_best(&hypothesis->result, 0);
    if (best < 0) continue;

    hypothesis->check = 1;
    hypothesis->winner = (int8_t)best;
    hypothesis->metric = hypothesis->result.path[best].metric;
    hypothesis->scrambled = bch_word(hypothesis->result.path[best].bits);
    if (missing) continue;

    /* Strictly less, so that a tie keeps the lower nu */
    hypothesis->pass = 1;
    out->passed++;
    if (!out->pass || hypothesis->metric < out->metric) {
      out->pass = 1;
      out->nu = (uint8_t)nu;
      out->metric = hypothesis->metric;
    }
  }

  if (!out->pass) return 0;
  const hps_m_bch_hypothesis_t *winner = &out->hypothesis[out->nu];
  out->cycles = winner->result.cycles;
  out->scrambled = winner->scrambled;
  out->payload = hps_m_bch_unscramble(winner->scrambled, cell, lmax);
  return 0;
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
