#include <math.h>
#include <stdint.h>
#include <string.h>

/* The model sources are compiled here, so that a simulator that builds C
   sources as C++ takes them too. */
#ifdef __cplusplus
#define _Thread_local thread_local
#define restrict __restrict
#endif

#include "../model/hps_m_gen.c"
#include "../model/hps_m_scl.c"

#ifdef __cplusplus
extern "C" {
#endif

#define CASE_SLOTS 128

enum {
  CASE_RANDOM = 0,
  CASE_SMALL = 1,
  CASE_CODEWORD = 2,
  CASE_EXTREME = 3,
  CASE_SATURATED = 4
};

typedef struct {
  int valid;
  int A;
  int K;
  int E;
  hps_m_cons_t cons;
  int8_t llr[HPS_M_N_MAX];
  uint8_t c[HPS_M_K_MAX];
  hps_m_scl_stop_t stop;
  int mark;  /* leaf from which the model records a split */
  hps_m_scl_result_t ref;
  int node_count;
  hps_m_node_t node[HPS_M_N_MAX];
  uint8_t node_crc[HPS_M_N_MAX];  /* node decides an unmasked CRC bit */
  int issue[HPS_M_N_MAX];
  int final[HPS_M_N_MAX];
  int bch;  /* a PBCH hypothesis, see PBCH CASES */
} tb_case_t;

static tb_case_t cases[CASE_SLOTS];

/* STIMULUS RANDOM SOURCE */

static uint64_t rng_state = 1;

static uint64_t rng_next(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return rng_state;
}

static int rng_below(int bound) { return (int)(rng_next() % (uint64_t)bound); }

static double rng_gauss(void) {
  double u1 = ((double)(rng_next() >> 11) + 1.0) / 9007199254740993.0;
  double u2 = (double)(rng_next() >> 11) / 9007199254740992.0;
  return sqrt(-2.0 * log(u1)) * cos(6.283185307179586 * u2);
}

static int clamp_llr(int value) {
  if (value > HPS_M_LLR_MAX) return HPS_M_LLR_MAX;
  if (value < -HPS_M_LLR_MAX) return -HPS_M_LLR_MAX;
  return value;
}

void tb_seed(int seed) {
  rng_state = 0x9E3779B97F4A7C15ull ^ (uint64_t)(uint32_t)seed * 0xD1B54A32D192ED03ull;
  if (rng_state == 0) rng_state = 1;
  for (int i = 0; i < 8; i++) rng_next();
}

static tb_case_t *case_of(int id) { return &cases[id % CASE_SLOTS]; }

/* CODEWORDS */

static void encode(tb_case_t *t, uint8_t *d) {
  uint8_t payload[HPS_M_A_MAX];
  uint8_t c_il[HPS_M_K_MAX];
  uint16_t rnti = (uint16_t)rng_below(65536);
  for (int i = 0; i < t->A; i++) payload[i] = (uint8_t)rng_below(2);
  hps_m_crc_attach(payload, t->A, rnti, t->c);
  hps_m_crc_interleave(t->c, t->K, c_il);
  hps_m_polar_encode(c_il, &t->cons, d);
}

/* Codeword LLRs through the mother-code view of rate matching: punctured
   positions read zero, shortened ones full confidence, repeated ones the
   clamped sum of their copies. sigma is in units of the 6-bit LLR scale. */
static void codeword_llr(tb_case_t *t, double amplitude, double sigma) {
  uint8_t d[HPS_M_N_MAX];
  int N = t->cons.N;
  encode(t, d);

  for (int n = 0; n < N; n++) {
    int position = hps_m_subblock_index(n, N);
    int sign = d[position] ? -1 : 1;
    int y = 0;
    if (t->cons.mode == HPS_M_MODE_PUNCT && n < N - t->E) {
      y = 0;
    } else if (t->cons.mode == HPS_M_MODE_SHORT && n >= t->E) {
      y = HPS_M_LLR_MAX;
    } else {
      for (int k = n; k < t->E; k += N) {
        int llr = (int)lround(sign * amplitude + sigma * rng_gauss());
        if (llr > HPS_M_CHAN_LLR_MAX) llr = HPS_M_CHAN_LLR_MAX;
        if (llr < -HPS_M_CHAN_LLR_MAX) llr = -HPS_M_CHAN_LLR_MAX;
        y += llr;
        if (t->cons.mode != HPS_M_MODE_REP) break;
      }
    }
    t->llr[position] = (int8_t)clamp_llr(y);
  }
}

/* Every LLR at one limit, 124 as four repeated copies of 31 give, or 127.
   A share of them has the wrong sign. */
static void saturated_llr(tb_case_t *t, int wrong_percent) {
  uint8_t d[HPS_M_N_MAX];
  int magnitude = rng_below(2) ? 124 : HPS_M_LLR_MAX;
  encode(t, d);
  for (int i = 0; i < t->cons.N; i++) {
    int sign = d[i] ? -1 : 1;
    if (rng_below(100) < wrong_percent) sign = -sign;
    t->llr[i] = (int8_t)(sign * magnitude);
  }
}

static void fill_llr(tb_case_t *t, int kind, int noise_milli) {
  int N = t->cons.N;
  switch (kind) {
    case CASE_SMALL:
      for (int i = 0; i < N; i++) t->llr[i] = (int8_t)(rng_below(9) - 4);
      break;
    case CASE_CODEWORD:
      codeword_llr(t, 20.0, noise_milli / 1000.0);
      break;
    case CASE_EXTREME:
      for (int i = 0; i < N; i++) {
        int pick = rng_below(5);
        t->llr[i] = (int8_t)(pick == 0 ? 0 : pick == 1 ? 127 : pick == 2 ? -127 : rng_below(255) - 127);
      }
      break;
    case CASE_SATURATED:
      saturated_llr(t, noise_milli / 400);
      break;
    default:
      for (int i = 0; i < N; i++) t->llr[i] = (int8_t)(rng_below(255) - 127);
      break;
  }
}

/* RANDOM INFORMATION SETS */

/* Aligned blocks of random kinds over 2^n positions, trimmed or filled to
   exactly K. With upper set the lower half stays frozen. */
static void random_set(uint8_t *info, int n, int K, int upper) {
  int N = 1 << n;
  int start = upper ? N / 2 : 0;
  for (int leaf = start; leaf < N;) {
    int top = leaf == 0 ? n : count_trailing_zeros(leaf);
    if (top > 6) top = 6;
    int size = 1 << rng_below(top + 1);
    int style = rng_below(5);
    for (int i = 0; i < size; i++) {
      int bit = style == 1 || (style == 2 && i == size - 1) || (style == 3 && i > 0) ||
                (style == 4 && rng_below(2));
      info[leaf + i] = (uint8_t)bit;
    }
    leaf += size;
  }

  int ones = 0;
  for (int i = 0; i < N; i++) ones += info[i];
  while (ones > K) {
    int i = start + rng_below(N - start);
    if (info[i]) {
      info[i] = 0;
      ones--;
    }
  }
  while (ones < K) {
    int i = start + rng_below(N - start);
    if (!info[i]) {
      info[i] = 1;
      ones++;
    }
  }
}

/* A random information set of K positions as random_set draws it. */
static void random_info(hps_m_cons_t *cons, int n, int K, int upper) {
  int N = 1 << n;
  memset(cons, 0, sizeof(*cons));
  cons->n = n;
  cons->N = N;
  cons->K = K;
  cons->E = N;
  cons->mode = HPS_M_MODE_SHORT;

  random_set(cons->info, n, K, upper);
  for (int i = 0, j = 0; i < N; i++)
    if (cons->info[i]) cons->info_pos[j++] = (uint16_t)i;
}

/* CASES */

static void default_stop(tb_case_t *t) {
  t->stop.count = HPS_M_STOP_POINTS;
  for (int c = 0; c < HPS_M_STOP_POINTS; c++) {
    t->stop.after[c] = (uint16_t)((t->K * hps_m_stop_sixteenths[c]) >> 4);
    t->stop.threshold[c] = HPS_M_STOP_OFF;
  }
}

static void case_nodes(tb_case_t *t) {
  uint8_t pattern[HPS_M_K_MAX];
  hps_m_crc_il_pattern(t->K, pattern);
  t->node_count = hps_m_scl_classify(&t->cons, HPS_M_NODES_FAST, t->node);
  hps_m_scl_schedule(&t->cons, t->node, t->node_count, t->issue, t->final);
  for (int k = 0, j = 0; k < t->node_count; k++) {
    int count = hps_m_scl_node_info(&t->node[k]);
    t->node_crc[k] = 0;
    for (int q = j; q < j + count; q++)
      if (pattern[q] >= t->A && pattern[q] < t->A + HPS_M_CRC_UNMASKED) t->node_crc[k] = 1;
    j += count;
  }
}

static int finish_case(tb_case_t *t) {
  case_nodes(t);
  if (hps_m_scl_decode_split(t->llr, &t->cons, t->A, &t->stop, t->mark, &t->ref) < 0) return -1;
  t->valid = 1;
  return t->cons.n;
}

/* Builds case id for A and E and returns n, or -1 when the pair has no code. */
int tb_case_new(int id, int A, int E, int kind, int noise_milli) {
  tb_case_t *t = case_of(id);
  memset(t, 0, sizeof(*t));
  t->A = A;
  t->K = A + HPS_M_CRC_LEN;
  t->E = E;
  if (hps_m_cons(t->K, E, &t->cons) != 0) return -1;
  fill_llr(t, kind, noise_milli);
  default_stop(t);
  return finish_case(t);
}

/* The same on a random information set of size 2^n */
int tb_case_free(int id, int A, int n, int upper, int kind, int noise_milli) {
  tb_case_t *t = case_of(id);
  memset(t, 0, sizeof(*t));
  t->A = A;
  t->K = A + HPS_M_CRC_LEN;
  if (n < HPS_M_N_MIN_LOG || n > HPS_M_N_MAX_LOG || t->K > (1 << n)) return -1;
  if (upper && t->K > (1 << n) / 2) upper = 0;
  random_info(&t->cons, n, t->K, upper);
  t->E = t->cons.N;
  fill_llr(t, kind, noise_milli);
  default_stop(t);
  return finish_case(t);
}

/* PENALTIES PAST THE METRIC RANGE
   style 0: AL 16 repetition at low SNR, so that the frozen leaves ahead of the
   first information bit add up on the one live path.
   style 1: the same run from a directed pattern. The first 64 channel LLRs
   are -127 and the others large and positive, so every f below the root
   keeps the first 64 positions negative.
   style 2: N = 512 with information leaves 120 to 127, a frozen run from
   leaf 128 to 511 - (K - 8) and information to the end. Stage 8 takes -90
   to -110 at positions 128 to 255, so the Rate-0 node at leaf 128 reads
   about -100 on every lane for every path, and small values elsewhere in the lower
   half, so the forks at leaf 120 keep several paths. Channel LLRs 256 to 383
   are large and positive, 384 to 511 are 127. Stage 8 stays above -127 so
   that g does not clip, which would give every path the same full metric.
   The model records the first split at or after leaf 0, or 256 for style 2.
   Returns n, or -1 when the draw has no code. */
int tb_case_split(int id, int A, int style, int noise_milli) {
  tb_case_t *t = case_of(id);
  memset(t, 0, sizeof(*t));
  t->A = A;
  t->K = A + HPS_M_CRC_LEN;
  if (style == 2) {
    int N = HPS_M_N_MAX;
    memset(&t->cons, 0, sizeof(t->cons));
    t->cons.n = HPS_M_N_MAX_LOG;
    t->cons.N = N;
    t->cons.K = t->K;
    t->cons.E = N;
    t->cons.mode = HPS_M_MODE_SHORT;
    for (int i = 120; i < 128; i++) t->cons.info[i] = 1;
    for (int i = N - (t->K - 8); i < N; i++) t->cons.info[i] = 1;
    for (int i = 0, j = 0; i < N; i++)
      if (t->cons.info[i]) t->cons.info_pos[j++] = (uint16_t)i;
    t->E = N;
    for (int i = 0; i < N / 4; i++) t->llr[i] = (int8_t)(rng_below(41) - 20);
    for (int i = N / 4; i < N / 2; i++) t->llr[i] = (int8_t)(-90 - rng_below(21));
    for (int i = N / 2; i < 3 * N / 4; i++) t->llr[i] = (int8_t)(21 + rng_below(20));
    for (int i = 3 * N / 4; i < N; i++) t->llr[i] = (int8_t)(20 + rng_below(41));
    t->mark = 256;
  } else {
    t->E = HPS_M_LLRS_PER_CCE * 16;
    if (hps_m_cons(t->K, t->E, &t->cons) != 0 || t->cons.n != HPS_M_N_MAX_LOG) return -1;
    if (style == 0) {
      codeword_llr(t, 20.0, noise_milli / 1000.0);
    } else {
      for (int i = 0; i < t->cons.N; i++)
        t->llr[i] = (int8_t)(i < 64 ? -HPS_M_LLR_MAX : 60 + rng_below(68));
    }
    t->mark = 0;
  }
  default_stop(t);
  return finish_case(t);
}

/* A split is usable when the run ahead of it moved more than 1023 into the
   base and some parent keeps both children, each within 1023 of rank 0 and
   with different metrics. */
int tb_split_usable(int id) {
  const hps_m_scl_split_t *split = &case_of(id)->ref.split;
  hps_m_cand_t in[HPS_M_SCL_CANDS];
  hps_m_cand_t out[HPS_M_SCL_LIST];
  uint8_t survives[HPS_M_SCL_CANDS] = {0};
  if (split->selection < 0 || split->base - split->prior <= HPS_M_SCL_PM_MAX) return 0;
  for (int c = 0; c < HPS_M_SCL_CANDS; c++) {
    in[c].live = split->live[c];
    in[c].metric = split->wide[c] > HPS_M_SCL_PM_MAX ? HPS_M_SCL_PM_MAX : split->wide[c];
    in[c].index = (uint8_t)c;
  }
  hps_m_sort16(in, out);
  for (int r = 0; r < HPS_M_SCL_LIST; r++)
    if (out[r].live) survives[out[r].index] = 1;
  for (int l = 0; l < HPS_M_SCL_LIST; l++) {
    int keep = 2 * l, flip = 2 * l + 1;
    if (!survives[keep] || !survives[flip]) continue;
    if (split->wide[keep] == split->wide[flip]) continue;
    if (split->wide[keep] - split->least >= HPS_M_SCL_PM_MAX) continue;
    if (split->wide[flip] - split->least >= HPS_M_SCL_PM_MAX) continue;
    return 1;
  }
  return 0;
}

int tb_split_selection(int id) { return case_of(id)->ref.split.selection; }
int tb_split_leaf(int id) { return case_of(id)->ref.split.leaf; }
int tb_split_base(int id) { return (int)case_of(id)->ref.split.base; }
int tb_split_prior(int id) { return (int)case_of(id)->ref.split.prior; }
int tb_split_least(int id) { return case_of(id)->ref.split.least; }
int tb_split_live(int id, int c) { return case_of(id)->ref.split.live[c]; }
int tb_split_wide(int id, int c) { return case_of(id)->ref.split.wide[c]; }

/* Sets a checkpoint and decodes the case again */
int tb_case_stop(int id, int point, int index, int threshold) {
  tb_case_t *t = case_of(id);
  t->stop.after[point] = (uint16_t)index;
  t->stop.threshold[point] = (uint16_t)threshold;
  if (t->bch) return hps_m_scl_decode_bch(t->llr, &t->cons, &t->stop, &t->ref);
  return hps_m_scl_decode_split(t->llr, &t->cons, t->A, &t->stop, t->mark, &t->ref);
}

int tb_case_stop_index(int id, int point) { return case_of(id)->stop.after[point]; }
int tb_case_stop_threshold(int id, int point) { return case_of(id)->stop.threshold[point]; }
int tb_stop_reset(int al_code, int K, int point) {
  return hps_m_stop_reset[al_code][hps_m_stop_k_bin(K)][point];
}

int tb_case_mode(int id) { return case_of(id)->cons.mode; }
int tb_case_info(int id, int position) { return case_of(id)->cons.info[position]; }
int tb_case_llr(int id, int position) { return case_of(id)->llr[position]; }

/* Payload bits of the transmitted word, CRC order, for codeword cases. */
int tb_case_sent(int id, int position) { return case_of(id)->c[position]; }

/* NODES AND THEIR CYCLES */

int tb_node_count(int id) { return case_of(id)->node_count; }
int tb_node_type(int id, int k) { return case_of(id)->node[k].type; }
int tb_node_stage(int id, int k) { return case_of(id)->node[k].stage; }
int tb_node_leaf(int id, int k) { return case_of(id)->node[k].first; }
int tb_node_crc(int id, int k) { return case_of(id)->node_crc[k]; }
int tb_node_issue(int id, int k) { return case_of(id)->issue[k]; }
int tb_node_final(int id, int k) { return case_of(id)->final[k]; }

/* The node that the information order table holds back, or -1 */
int tb_table_node(int id) {
  tb_case_t *t = case_of(id);
  for (int k = 0; k < t->node_count; k++) {
    int ready = k == 0 ? FIRST_ISSUE : t->final[k - 1] + node_next(&t->node[k - 1]);
    if (t->issue[k] > ready) return k;
  }
  return -1;
}

/* Cycles by which the table holds that node back */
int tb_table_wait(int id) {
  tb_case_t *t = case_of(id);
  int k = tb_table_node(id);
  if (k < 0) return 0;
  return t->issue[k] - (k == 0 ? FIRST_ISSUE : t->final[k - 1] + node_next(&t->node[k - 1]));
}

/* REFERENCE DECODE */

int tb_ref_failed(int id, int path) { return case_of(id)->ref.path[path].failed; }
int tb_ref_metric(int id, int path) { return case_of(id)->ref.path[path].metric; }
int tb_ref_syndrome(int id, int path) { return (int)case_of(id)->ref.path[path].syndrome; }
int tb_ref_bit(int id, int path, int position) { return case_of(id)->ref.path[path].bits[position]; }
int tb_ref_terminated(int id) { return case_of(id)->ref.terminated; }
int tb_ref_cycles(int id) { return case_of(id)->ref.cycles; }

/* REFERENCE SELECTION */

static hps_m_cand_t sort_in[HPS_M_SCL_CANDS];
static hps_m_cand_t sort_out[HPS_M_SCL_LIST];

void tb_sort_set(int index, int live, int metric) {
  sort_in[index].live = (uint8_t)live;
  sort_in[index].metric = (uint16_t)metric;
  sort_in[index].index = (uint8_t)index;
}

void tb_sort_run(void) { hps_m_sort16(sort_in, sort_out); }
int tb_sort_live(int rank) { return sort_out[rank].live; }
int tb_sort_index(int rank) { return sort_out[rank].index; }
int tb_sort_metric(int rank) { return sort_out[rank].metric; }

/* PBCH CASES
   A job of random cell, L_max, SSB index, SFN bits and payload is coded by
   the model's generate side into the 864 LLRs of a bank range, and one
   hypothesis nu is rate recovered from them into the case's decoder LLRs.
   style 0 sends no noise, style 1 adds noise at snr_centi (hundredths of a
   dB, sigma and GAIN as in the decoder study), style 2 leaves every LLR of
   the range zero. The GAIN of every style follows snr_centi. With wrong set
   nu is another hypothesis that L_max has. The case decodes with the reset
   stop table of AL 8, K 56, or with no stop. The model's job decode gives
   the hypothesis verdict. */
enum { BCH_CLEAN = 0, BCH_NOISE = 1, BCH_ZERO = 2 };

typedef struct {
  hps_m_bch_t job;
  hps_m_bch_code_t coded;
  int nu;
  int8_t bank[HPS_M_BCH_E];
  hps_m_bch_result_t verdict;
} tb_bch_t;

static tb_bch_t bch_cases[CASE_SLOTS];

static tb_bch_t *bch_of(int id) { return &bch_cases[id % CASE_SLOTS]; }

int tb_bch_case(int id, int lmax, int style, int snr_centi, int wrong, int stop_on) {
  tb_case_t *t = case_of(id);
  tb_bch_t *b = bch_of(id);
  memset(t, 0, sizeof(*t));
  memset(b, 0, sizeof(*b));
  b->job.mib = (uint32_t)rng_below(1 << 24);
  b->job.sfn4 = rng_below(16);
  b->job.hrf = rng_below(2);
  b->job.lmax = lmax;
  b->job.ssb = rng_below(lmax);
  b->job.kssb = lmax == 64 ? 0 : rng_below(2);
  b->job.cell = rng_below(HPS_M_BCH_CELL_MAX + 1);
  if (hps_m_encode_bch(&b->job, &b->coded) != HPS_M_BCH_VALID) return -1;

  int hypotheses = lmax == 4 ? 4 : HPS_M_BCH_NU_COUNT;
  b->nu = b->coded.nu;
  if (wrong) b->nu = (b->coded.nu + 1 + rng_below(hypotheses - 1)) % hypotheses;

  double sigma = HPS_M_SYMBOL_AMPLITUDE * pow(10.0, -snr_centi / 2000.0);
  long gain = lround(4.0 * 65536.0 / sigma);
  if (gain < 1) gain = 1;
  if (gain > 65535) gain = 65535;
  for (int k = 0; k < HPS_M_BCH_E; k++) {
    double x = b->coded.iq[k];
    if (style == BCH_NOISE) x += sigma * rng_gauss();
    b->bank[k] = style == BCH_ZERO ? 0 : hps_m_quantize((int32_t)lround(x), (uint16_t)gain);
  }

  t->bch = 1;
  t->A = HPS_M_BCH_A;
  t->K = HPS_M_BCH_K;
  t->E = HPS_M_BCH_E;
  t->cons = b->coded.cons;
  memcpy(t->c, b->coded.c, sizeof(b->coded.c));
  if (hps_m_bch_rate_recover(b->bank, 0, b->job.cell, b->nu, &t->cons, t->llr) != 0) return -1;
  if (stop_on) {
    hps_m_stop_setup(hps_m_stop_reset, HPS_M_BCH_AL, HPS_M_BCH_K, &t->stop);
  } else {
    default_stop(t);
  }
  case_nodes(t);
  if (hps_m_scl_decode_bch(t->llr, &t->cons, &t->stop, &t->ref) < 0) return -1;
  if (hps_m_bch_decode(b->bank, b->job.cell, lmax, 1u << b->nu, 0, &t->stop, &b->verdict) != 0)
    return -1;
  t->valid = 1;
  return t->cons.n;
}

int tb_bch_nu(int id) { return bch_of(id)->nu; }
int tb_bch_true_nu(int id) { return bch_of(id)->coded.nu; }
int tb_bch_sent(int id) { return (int)bch_of(id)->coded.scrambled; }
int tb_bch_check(int id) {
  tb_bch_t *b = bch_of(id);
  return b->verdict.hypothesis[b->nu].check;
}
int tb_bch_winner(int id) {
  tb_bch_t *b = bch_of(id);
  return b->verdict.hypothesis[b->nu].winner;
}
int tb_bch_metric(int id) {
  tb_bch_t *b = bch_of(id);
  return b->verdict.hypothesis[b->nu].metric;
}
int tb_bch_scrambled(int id) {
  tb_bch_t *b = bch_of(id);
  return (int)b->verdict.hypothesis[b->nu].scrambled;
}

/* UCI CASES */

enum { UCI_ZERO = 5 };  /* every LLR zero, so every path ties */

typedef struct {
  int valid;
  int A;  /* 0 on a random information set */
  int E;
  int block;
  int crc_len;
  int free_set;
  hps_m_uci_t job;  /* sizes, construction and coded bits of the job */
  int8_t bank[HPS_M_BANK_LLRS];
  int8_t llr[HPS_M_UCI_N_MAX];
  uint8_t c[HPS_M_UCI_K_MAX];
  hps_m_scl_uci_result_t ref;
  int node_count;
  hps_m_node_t node[HPS_M_UCI_N_MAX];
  int32_t walk[HPS_M_UCI_E_MAX];  /* codeword position of bank LLR k of the block */
} tb_uci_t;

static tb_uci_t uci_cases[CASE_SLOTS];

static tb_uci_t *uci_of(int id) { return &uci_cases[id % CASE_SLOTS]; }

static int channel_llr(int sign, double amplitude, double sigma) {
  int llr = (int)lround(sign * amplitude + sigma * rng_gauss());
  if (llr > HPS_M_CHAN_LLR_MAX) llr = HPS_M_CHAN_LLR_MAX;
  if (llr < -HPS_M_CHAN_LLR_MAX) llr = -HPS_M_CHAN_LLR_MAX;
  return llr;
}

/* Decoder LLRs drawn directly, for kinds that no channel gives */
static int direct_llr(tb_uci_t *t, int kind) {
  int N = t->job.cons.N;
  switch (kind) {
    case CASE_SMALL:
      for (int i = 0; i < N; i++) t->llr[i] = (int8_t)(rng_below(9) - 4);
      return 1;
    case CASE_EXTREME:
      for (int i = 0; i < N; i++) {
        int pick = rng_below(5);
        t->llr[i] = (int8_t)(pick == 0 ? 0 : pick == 1 ? 127 : pick == 2 ? -127 : rng_below(255) - 127);
      }
      return 1;
    case CASE_RANDOM:
      for (int i = 0; i < N; i++) t->llr[i] = (int8_t)(rng_below(255) - 127);
      return 1;
    case UCI_ZERO:
      memset(t->llr, 0, sizeof(t->llr));
      return 1;
    default:
      return 0;
  }
}

static int finish_uci(tb_uci_t *t) {
  t->node_count = hps_m_scl_classify_uci(&t->job.cons, HPS_M_NODES_FAST, t->node);
  if (hps_m_scl_decode_uci(t->llr, &t->job.cons, t->crc_len, &t->ref) < 0) return -1;
  t->valid = 1;
  return t->job.cons.n;
}

/* Bank LLR k of the block lands on the codeword position its interleaver
   row and column, the rate-matching mode and the sub-block deinterleave give. */
static void uci_walk(tb_uci_t *t) {
  const hps_m_ucons_t *cons = &t->job.cons;
  int E_r = t->job.E_r;
  int N = cons->N;
  int side = 0;
  while (side * (side + 1) / 2 < E_r) side++;
  int k = 0;
  for (int column = 0; column < side; column++)
    for (int row = 0; row < side - column; row++) {
      int position = row * side - row * (row - 1) / 2 + column;
      if (position >= E_r) continue;
      if (cons->mode == HPS_M_MODE_REP)
        position &= N - 1;
      else if (cons->mode == HPS_M_MODE_PUNCT)
        position += N - E_r;
      t->walk[k++] = hps_m_subblock_index(position, N);
    }
}

/* A UCI job of A and E with its LLRs at word W of a bank, decoded as block
   block. Channel kinds go through the bank and the model's rate recovery.
   Returns n, or -1 when the job is INVALID or has no such block. */
int tb_uci_job(int id, int A, int E, int block, int kind, int noise_milli) {
  tb_uci_t *t = uci_of(id);
  uint8_t payload[HPS_M_UCI_A_MAX];
  memset(t, 0, sizeof(*t));
  int W = 0;
  if (hps_m_uci_sizes(A, E, 0, &t->job) != HPS_M_UCI_VALID) return -1;
  if (block >= t->job.C) return -1;
  W = rng_below((HPS_M_BANK_LLRS - E) / 4 + 1);
  for (int i = 0; i < A; i++) payload[i] = (uint8_t)rng_below(2);
  if (hps_m_encode_uci(payload, A, E, W, (uint16_t)rng_below(65536), (uint16_t)rng_below(1024),
                       &t->job) != HPS_M_UCI_VALID)
    return -1;
  t->A = A;
  t->E = E;
  t->block = block;
  t->crc_len = t->job.L;
  memcpy(t->c, t->job.c[block], (size_t)t->job.K);

  if (!direct_llr(t, kind)) {
    double sigma = noise_milli / 1000.0;
    for (int k = 0; k < E; k++) {
      int sign = t->job.f[k] ? -1 : 1;
      if (kind == CASE_SATURATED)
        t->bank[4 * W + k] = (int8_t)(sign * HPS_M_CHAN_LLR_MAX * (rng_below(100) < noise_milli / 400 ? -1 : 1));
      else
        t->bank[4 * W + k] = (int8_t)channel_llr(sign, 20.0, sigma);
    }
    if (hps_m_uci_rate_recover(t->bank, &t->job, block, t->llr) != 0) return -1;
  }
  uci_walk(t);
  return finish_uci(t);
}

/* K + n_pc positions of a random set of 2^n positions, in aligned blocks of
   random kinds as for PDCCH. The parity-check positions are drawn from the
   frozen ones, with shared set when they must share one residue mod 5.
   With upper set the lower half stays frozen. */
static int random_uci_info(hps_m_ucons_t *cons, int n, int K, int n_pc, int shared, int upper) {
  int N = 1 << n;
  int start = upper ? N / 2 : 0;
  memset(cons, 0, sizeof(*cons));
  cons->n = n;
  cons->N = N;
  cons->K = K;
  cons->E = N;
  cons->mode = HPS_M_MODE_SHORT;
  cons->n_pc = n_pc;

  random_set(cons->info, n, K, upper);

  int placed = 0;
  for (int guard = 0; placed < n_pc && guard < 100000; guard++) {
    int i = start + rng_below(N - start);
    if (shared && placed > 0) {
      int first = -1;
      for (int p = 0; p < N && first < 0; p++)
        if (cons->pc[p]) first = p;
      i = first + 5 * (1 + rng_below(8)) * (rng_below(2) ? 1 : -1);
      if (i < 0 || i >= N) continue;
    }
    if (cons->info[i] || cons->pc[i]) continue;
    cons->pc[i] = 1;
    placed++;
  }
  if (placed < n_pc) return -1;
  for (int i = 0, j = 0; i < N; i++)
    if (cons->info[i]) cons->info_pos[j++] = (uint16_t)i;
  return 0;
}

/* A block of K_r bits with an L-bit CRC on a random set of 2^n positions,
   with n_pc parity-check bits. */
int tb_uci_free(int id, int n, int K, int crc_len, int n_pc, int shared, int upper, int kind,
                int noise_milli) {
  tb_uci_t *t = uci_of(id);
  uint8_t u[HPS_M_UCI_N_MAX];
  uint8_t d[HPS_M_UCI_N_MAX];
  memset(t, 0, sizeof(*t));
  if (n < HPS_M_N_MIN_LOG || n > HPS_M_UCI_N_MAX_LOG || K <= crc_len || K > HPS_M_UCI_K_MAX ||
      K + n_pc > (1 << n))
    return -1;
  if (upper && K + n_pc > (1 << n) / 2) upper = 0;
  if (random_uci_info(&t->job.cons, n, K, n_pc, shared, upper) != 0) return -1;
  t->free_set = 1;
  t->crc_len = crc_len;
  t->job.K = K;
  t->job.E_r = t->job.E = 1 << n;
  t->job.C = 1;
  t->job.L = crc_len;
  t->job.c_init = (uint32_t)rng_below(1 << 30);
  t->E = 1 << n;

  for (int i = 0; i < K - crc_len; i++) t->c[i] = (uint8_t)rng_below(2);
  hps_m_uci_crc(t->c, K - crc_len, crc_len, t->c + K - crc_len);
  hps_m_uci_polar_encode(t->c, &t->job.cons, u, d);
  if (!direct_llr(t, kind)) {
    double sigma = noise_milli / 1000.0;
    int magnitude = rng_below(2) ? 124 : HPS_M_LLR_MAX;
    for (int i = 0; i < t->job.cons.N; i++) {
      int sign = d[i] ? -1 : 1;
      if (kind == CASE_SATURATED) {
        if (rng_below(100) < noise_milli / 400) sign = -sign;
        t->llr[i] = (int8_t)(sign * magnitude);
      } else {
        t->llr[i] = (int8_t)clamp_llr(channel_llr(sign, 20.0, sigma));
      }
    }
  }
  return finish_uci(t);
}

/* Command fields */
int tb_uci_k(int id) { return uci_of(id)->job.K; }
int tb_uci_a(int id) { return uci_of(id)->A; }
int tb_uci_e_r(int id) { return uci_of(id)->job.E_r; }
int tb_uci_crc_len(int id) { return uci_of(id)->crc_len; }
int tb_uci_blocks(int id) { return uci_of(id)->job.C; }
int tb_uci_block(int id) { return uci_of(id)->block; }
int tb_uci_llr_start(int id) {
  tb_uci_t *t = uci_of(id);
  return 4 * t->job.W + t->block * t->job.E_r;
}
int tb_uci_c_init(int id) { return (int)uci_of(id)->job.c_init; }
int tb_uci_mode(int id) { return uci_of(id)->job.cons.mode; }
int tb_uci_n_pc(int id) { return uci_of(id)->job.cons.n_pc; }
int tb_uci_n_pc_wm(int id) { return uci_of(id)->job.cons.n_pc_wm; }
int tb_uci_info(int id, int position) { return uci_of(id)->job.cons.info[position]; }
int tb_uci_pc(int id, int position) { return uci_of(id)->job.cons.pc[position]; }
int tb_uci_llr(int id, int position) { return uci_of(id)->llr[position]; }
int tb_uci_sent(int id, int position) { return uci_of(id)->c[position]; }

/* 1 when two parity-check positions share a residue mod 5 */
int tb_uci_shared_residue(int id) {
  const hps_m_ucons_t *cons = &uci_of(id)->job.cons;
  int seen[5] = {0};
  for (int i = 0; i < cons->N; i++)
    if (cons->pc[i] && seen[i % 5]++) return 1;
  return 0;
}

/* Rate recovery writes: bank LLR k of the block, descrambled, and its position.
   A shortened position is written at full confidence. */
int tb_uci_walk_position(int id, int k) { return uci_of(id)->walk[k]; }
int tb_uci_walk_value(int id, int k) {
  tb_uci_t *t = uci_of(id);
  static uint8_t gold[HPS_M_UCI_E_MAX];
  static uint32_t gold_init = 0xFFFFFFFFu;
  static int gold_length = -1;
  int index = t->block * t->job.E_r + k;
  if (gold_init != t->job.c_init || gold_length != t->job.E) {
    hps_m_gold(t->job.c_init, t->job.E, gold);
    gold_init = t->job.c_init;
    gold_length = t->job.E;
  }
  int value = t->bank[4 * t->job.W + index];
  return gold[index] ? -value : value;
}
int tb_uci_shortened(int id, int position) {
  const hps_m_ucons_t *cons = &uci_of(id)->job.cons;
  if (cons->mode != HPS_M_MODE_SHORT || uci_of(id)->free_set) return 0;
  for (int y = cons->E; y < cons->N; y++)
    if (hps_m_subblock_index(y, cons->N) == position) return 1;
  return 0;
}

/* Nodes */
int tb_uci_node_count(int id) { return uci_of(id)->node_count; }
int tb_uci_node_type(int id, int k) { return uci_of(id)->node[k].type; }
int tb_uci_node_stage(int id, int k) { return uci_of(id)->node[k].stage; }

/* Reference decode */
int tb_uci_pass(int id) { return uci_of(id)->ref.pass; }
int tb_uci_winner(int id) { return uci_of(id)->ref.winner; }
int tb_uci_metric(int id) { return uci_of(id)->ref.metric; }
int tb_uci_bit(int id, int position) { return uci_of(id)->ref.bits[position]; }
int tb_uci_cycles(int id) { return uci_of(id)->ref.cycles; }
int tb_uci_saturations(int id) { return uci_of(id)->ref.saturations; }

/* 1 when another live path of the winner's verdict has the winner's metric,
   so the lower path number decides */
int tb_uci_tie(int id) {
  const hps_m_scl_uci_result_t *ref = &uci_of(id)->ref;
  int w = ref->winner;
  if (w < 0) return 0;
  for (int l = 0; l < HPS_M_SCL_LIST; l++) {
    if (l == w || ref->failed[l]) continue;
    if (ref->pass && ref->crc[l] != 0) continue;
    if (ref->path_metric[l] == ref->path_metric[w]) return 1;
  }
  return 0;
}

#ifdef __cplusplus
}
#endif
