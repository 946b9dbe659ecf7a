#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "../../model/hps_m_gen.h"
#include "../../model/hps_m_scl.h"

/* The testbench calls these over DPI, and Verilator compiles this file as C++. */
#ifdef __cplusplus
extern "C" {
#endif

#define BANKS 2
#define CACHE_SIZE 1024

/* LLR BANKS */

static int8_t bank[BANKS][HPS_M_BANK_LLRS];
static uint32_t noise_state = 1;

static uint32_t next_random(void) {
  noise_state ^= noise_state << 13;
  noise_state ^= noise_state >> 17;
  noise_state ^= noise_state << 5;
  return noise_state;
}

/* DECODE CACHE */

typedef struct {
  int used;
  int bank;
  int al_code;
  int cce;
  int a;
  uint32_t c_init;
  uint16_t threshold[HPS_M_STOP_POINTS];
  hps_m_scl_result_t result;
  int cycles;
} cached_t;

static cached_t cache[CACHE_SIZE];
static int cache_count;

static void cache_drop_bank(int b) {
  for (int i = 0; i < cache_count; i++)
    if (cache[i].bank == b) cache[i].used = 0;
}

void srch_bank_noise(int b, int seed, int amplitude) {
  noise_state = (uint32_t)seed * 2654435761u + 1u;
  for (int i = 0; i < HPS_M_BANK_LLRS; i++)
    bank[b][i] = (int8_t)((int)(next_random() % (uint32_t)(2 * amplitude + 1)) - amplitude);
  cache_drop_bank(b);
}

/* Places an encoded DCI at (AL, cce); every flips-th LLR is negated to add errors. */
int srch_bank_place(int b, int al_code, int cce, int a, int rnti, int n_rnti, int n_id, int w0,
                    int w1, int w2, int w3, int w4, int flips) {
  static hps_m_dci_t dci;
  uint32_t words[5] = {(uint32_t)w0, (uint32_t)w1, (uint32_t)w2, (uint32_t)w3, (uint32_t)w4};
  uint8_t payload[HPS_M_A_MAX];
  int8_t llr[HPS_M_E_MAX];
  int al = 1 << al_code;

  hps_m_payload_from_words(words, a, payload);
  if (hps_m_encode_dci(payload, a, (uint16_t)rnti, (uint16_t)n_rnti, (uint16_t)n_id, al, &dci) != 0)
    return -1;
  hps_m_demap(dci.iq, dci.E, HPS_M_GAIN_RESET, llr);
  for (int k = 0; k < dci.E; k++) {
    int value = llr[k];
    if (flips > 0 && (int)(next_random() % (uint32_t)flips) == 0) value = -value / 2;
    bank[b][HPS_M_LLRS_PER_CCE * cce + k] = (int8_t)value;
  }
  cache_drop_bank(b);
  return 0;
}

/* SYNTHETIC RESULTS
   With a bank in synthetic mode a decode returns paths drawn from a hash of the key:
   ties, failed paths, syndromes equal to the pool's RNTIs and syndromes with
   nonzero unmasked bits, which real decodes of clean codewords seldom give. */

static int synthetic[BANKS];
static uint16_t pool[4];

void srch_synthetic(int b, int on, int r0, int r1, int r2, int r3) {
  synthetic[b] = on;
  pool[0] = (uint16_t)r0;
  pool[1] = (uint16_t)r1;
  pool[2] = (uint16_t)r2;
  pool[3] = (uint16_t)r3;
  cache_drop_bank(b);
}

static void synthesize(int b, int al_code, int cce, int a, uint32_t c_init,
                       hps_m_scl_result_t *out, int *cycles) {
  static const uint16_t metrics[4] = {40, 40, 41, 300};
  noise_state = (uint32_t)(b * 7919 + al_code * 104729 + cce * 1299709 + a * 15485863) ^ c_init;
  if (noise_state == 0) noise_state = 1;
  memset(out, 0, sizeof(*out));
  for (int l = 0; l < HPS_M_SCL_LIST; l++) {
    hps_m_scl_path_t *path = &out->path[l];
    uint32_t draw = next_random();
    path->failed = (draw & 3u) == 0;
    path->metric = metrics[(draw >> 2) & 3u];
    uint32_t kind = (draw >> 4) & 7u;
    uint16_t rnti = pool[(draw >> 8) & 3u];
    if (kind < 5)
      path->syndrome = rnti;
    else if (kind == 5)
      path->syndrome = ((next_random() & 0xFFu) | 1u) << 16 | rnti;
    else
      path->syndrome = next_random() & 0xFFFFFFu;
    for (int i = 0; i < a + HPS_M_CRC_LEN; i++) path->bits[i] = (uint8_t)(next_random() & 1u);
  }
  *cycles = (int)(next_random() & 0xFFFFu);
}

/* DECODE
   The metric stop takes the three thresholds given, at the checkpoints that
   the model derives from K. */

int srch_decode(int b, int al_code, int cce, int a, int c_init, int t0, int t1, int t2) {
  uint16_t threshold[HPS_M_STOP_POINTS] = {(uint16_t)t0, (uint16_t)t1, (uint16_t)t2};
  for (int i = 0; i < cache_count; i++) {
    cached_t *entry = &cache[i];
    if (entry->used && entry->bank == b && entry->al_code == al_code && entry->cce == cce &&
        entry->a == a && entry->c_init == (uint32_t)c_init &&
        memcmp(entry->threshold, threshold, sizeof(threshold)) == 0)
      return i;
  }

  int slot = -1;
  for (int i = 0; i < cache_count; i++)
    if (!cache[i].used) slot = i;
  if (slot < 0) {
    if (cache_count == CACHE_SIZE) return -1;
    slot = cache_count++;
  }

  cached_t *entry = &cache[slot];
  memcpy(entry->threshold, threshold, sizeof(threshold));
  if (synthetic[b]) {
    synthesize(b, al_code, cce, a, (uint32_t)c_init, &entry->result, &entry->cycles);
    entry->used = 1;
    entry->bank = b;
    entry->al_code = al_code;
    entry->cce = cce;
    entry->a = a;
    entry->c_init = (uint32_t)c_init;
    return slot;
  }
  hps_m_cons_t cons;
  int8_t llr[HPS_M_N_MAX];
  int al = 1 << al_code;
  int K = a + HPS_M_CRC_LEN;
  if (hps_m_cons(K, HPS_M_LLRS_PER_CCE * al, &cons) != 0) return -1;
  if (hps_m_rate_recover(bank[b], cce, al, K, a, (uint32_t)c_init, &cons, llr) != 0) return -1;
  hps_m_scl_stop_t stop;
  stop.count = HPS_M_STOP_POINTS;
  for (int c = 0; c < HPS_M_STOP_POINTS; c++) {
    stop.after[c] = (uint16_t)((K * hps_m_stop_sixteenths[c]) >> 4);
    stop.threshold[c] = threshold[c];
  }
  if (hps_m_scl_decode_stop(llr, &cons, a, &stop, &entry->result) < 0) return -1;
  entry->used = 1;
  entry->bank = b;
  entry->al_code = al_code;
  entry->cce = cce;
  entry->a = a;
  entry->c_init = (uint32_t)c_init;
  entry->cycles = entry->result.leaves;
  return slot;
}

int srch_res_failed(int h, int path) { return cache[h].result.path[path].failed; }
int srch_res_metric(int h, int path) { return cache[h].result.path[path].metric; }
int srch_res_syndrome(int h, int path) { return (int)cache[h].result.path[path].syndrome; }
int srch_res_cycles(int h) { return cache[h].cycles; }
int srch_res_terminated(int h) { return cache[h].result.terminated; }

/* Information bits decided before checkpoint c of a decode with K bits. */
int srch_stop_after(int k, int c) { return (k * hps_m_stop_sixteenths[c]) >> 4; }

/* Bit i of the result word is decided bit 32 word + i in CRC order. */
int srch_res_bits(int h, int path, int word) {
  uint32_t value = 0;
  int K = cache[h].a + HPS_M_CRC_LEN;
  for (int i = 0; i < 32; i++) {
    int index = 32 * word + i;
    if (index < K && cache[h].result.path[path].bits[index]) value |= 1u << i;
  }
  return (int)value;
}

/* CONSTRUCTION */

static hps_m_cons_t cons_last;
static int cons_k = -1;
static int cons_e = -1;

static const hps_m_cons_t *cons_of(int k, int e) {
  if (k != cons_k || e != cons_e) {
    hps_m_cons(k, e, &cons_last);
    cons_k = k;
    cons_e = e;
  }
  return &cons_last;
}

int srch_cons_n_log2(int k, int e) { return cons_of(k, e)->n; }
int srch_cons_mode(int k, int e) { return cons_of(k, e)->mode; }

int srch_cons_info(int k, int e, int word) {
  const hps_m_cons_t *cons = cons_of(k, e);
  uint32_t value = 0;
  for (int i = 0; i < 32; i++)
    if (cons->info[32 * word + i]) value |= 1u << i;
  return (int)value;
}

int srch_c_init(int n_rnti, int n_id) { return (int)hps_m_c_init((uint16_t)n_rnti, (uint16_t)n_id); }

#ifdef __cplusplus
}
#endif
