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

enum { CASE_RANDOM = 0, CASE_SMALL = 1, CASE_CODEWORD = 2, CASE_EXTREME = 3 };

typedef struct {
  int valid;
  int A;
  int K;
  int E;
  hps_m_cons_t cons;
  int8_t llr[HPS_M_N_MAX];
  uint8_t c[HPS_M_K_MAX];
  hps_m_scl_result_t ref;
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

/* Codeword LLRs through the mother-code view of rate matching: punctured
   positions read zero, shortened ones full confidence, repeated ones the
   clamped sum of their copies. sigma is in units of the 6-bit LLR scale. */
static void codeword_llr(tb_case_t *t, double amplitude, double sigma) {
  uint8_t payload[HPS_M_A_MAX];
  uint8_t c_il[HPS_M_K_MAX];
  uint8_t d[HPS_M_N_MAX];
  int N = t->cons.N;
  uint16_t rnti = (uint16_t)rng_below(65536);

  for (int i = 0; i < t->A; i++) payload[i] = (uint8_t)rng_below(2);
  hps_m_crc_attach(payload, t->A, rnti, t->c);
  hps_m_crc_interleave(t->c, t->K, c_il);
  hps_m_polar_encode(c_il, &t->cons, d);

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

/* CASES */

/* Builds case id for A and E and returns n, or -1 when the pair has no code. */
int tb_case_new(int id, int A, int E, int kind, int noise_milli) {
  tb_case_t *t = &cases[id % CASE_SLOTS];
  memset(t, 0, sizeof(*t));
  t->A = A;
  t->K = A + HPS_M_CRC_LEN;
  t->E = E;
  if (hps_m_cons(t->K, E, &t->cons) != 0) return -1;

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
    default:
      for (int i = 0; i < N; i++) t->llr[i] = (int8_t)(rng_below(255) - 127);
      break;
  }

  if (hps_m_scl_decode(t->llr, &t->cons, A, &t->ref) < 0) return -1;
  t->valid = 1;
  return t->cons.n;
}

int tb_case_mode(int id) { return cases[id % CASE_SLOTS].cons.mode; }
int tb_case_info(int id, int position) { return cases[id % CASE_SLOTS].cons.info[position]; }
int tb_case_llr(int id, int position) { return cases[id % CASE_SLOTS].llr[position]; }

/* Payload bits of the transmitted word, CRC order, for codeword cases. */
int tb_case_sent(int id, int position) { return cases[id % CASE_SLOTS].c[position]; }

/* REFERENCE DECODE */

int tb_ref_failed(int id, int path) { return cases[id % CASE_SLOTS].ref.path[path].failed; }
int tb_ref_metric(int id, int path) { return cases[id % CASE_SLOTS].ref.path[path].metric; }
int tb_ref_syndrome(int id, int path) { return (int)cases[id % CASE_SLOTS].ref.path[path].syndrome; }
int tb_ref_bit(int id, int path, int position) {
  return cases[id % CASE_SLOTS].ref.path[path].bits[position];
}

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

/* SMALLEST FULL METRIC BEFORE EACH INFORMATION BIT */

static uint16_t trace[HPS_M_K_MAX + 1];

int tb_ref_trace(int id, int j) {
  tb_case_t *t = &cases[id % CASE_SLOTS];
  if (j == 0) hps_m_scl_trace(t->llr, &t->cons, t->A, NULL, trace, NULL);
  return trace[j];
}

#ifdef __cplusplus
}
#endif
