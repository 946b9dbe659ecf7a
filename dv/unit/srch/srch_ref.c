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
  for (int i = 0; i < 32 && 32 * word + i < HPS_M_N_MAX; i++)
    if (cons->info[32 * word + i]) value |= 1u << i;
  return (int)value;
}

/* UCI DECODE JOBS
   The testbench names each UCI job it pushes, and a decode command is matched
   to its job by bank, first LLR, E_r and c_init. Block results come from the
   model's rate recovery and list decoder on the bank as it is at the first
   decode, and the expected report beats are built from them. */

#define UCI_JOBS 64

typedef struct {
  int b;
  int a;
  int e;
  int w;
  uint16_t n_rnti;
  uint16_t n_id;
  uint8_t payload[HPS_M_UCI_A_MAX];
  int decoded[2];
  int missing[2]; /* a word of the block is taken as not valid */
  hps_m_scl_uci_result_t result[2];
} uci_job_t;

static uci_job_t uci_jobs[UCI_JOBS];
static int uci_count;
static hps_m_uci_t uci_sizes;

void srch_uci_clear(void) { uci_count = 0; }

int srch_uci_job(int b, int a, int e, int w, int n_rnti, int n_id) {
  if (uci_count == UCI_JOBS) return -1;
  uci_job_t *job = &uci_jobs[uci_count];
  memset(job, 0, sizeof(*job));
  job->b = b;
  job->a = a;
  job->e = e;
  job->w = w;
  job->n_rnti = (uint16_t)n_rnti;
  job->n_id = (uint16_t)n_id;
  /* a job pushed again over the same LLRs expects the payload placed there */
  for (int i = 0; i < uci_count; i++) {
    const uci_job_t *other = &uci_jobs[i];
    if (other->b == b && other->a == a && other->e == e && other->w == w &&
        other->n_rnti == job->n_rnti && other->n_id == job->n_id)
      memcpy(job->payload, other->payload, sizeof(job->payload));
  }
  return uci_count++;
}

/* Encodes a random payload of the job into its bank at LLR 4W; every flips-th
   LLR is negated and halved to add errors. */
int srch_uci_place(int h, int seed, int flips) {
  static hps_m_uci_t uci;
  static int8_t llr[HPS_M_UCI_E_MAX];
  uci_job_t *job = &uci_jobs[h];
  noise_state = (uint32_t)seed * 2246822519u + 7u;
  for (int i = 0; i < job->a; i++) job->payload[i] = (uint8_t)(next_random() & 1u);
  if (hps_m_encode_uci(job->payload, job->a, job->e, job->w, job->n_rnti, job->n_id, &uci) != 0)
    return -1;
  hps_m_demap(uci.iq, uci.E, HPS_M_GAIN_RESET, llr);
  for (int k = 0; k < uci.E; k++) {
    int value = llr[k];
    if (flips > 0 && (int)(next_random() % (uint32_t)flips) == 0) value = -value / 2;
    bank[job->b][4 * job->w + k] = (int8_t)value;
  }
  cache_drop_bank(job->b);
  for (int i = 0; i < uci_count; i++)
    if (uci_jobs[i].b == job->b) uci_jobs[i].decoded[0] = uci_jobs[i].decoded[1] = 0;
  return 0;
}

static int uci_setup(const uci_job_t *job) {
  if (hps_m_uci_sizes(job->a, job->e, job->w, &uci_sizes) != HPS_M_UCI_VALID) return -1;
  uci_sizes.n_rnti = job->n_rnti;
  uci_sizes.n_id = job->n_id;
  uci_sizes.c_init = hps_m_uci_c_init(job->n_rnti, job->n_id);
  return 0;
}

static const hps_m_scl_uci_result_t *uci_block(int h, int block) {
  uci_job_t *job = &uci_jobs[h];
  int8_t llr[HPS_M_UCI_N_MAX];
  if (!job->decoded[block]) {
    if (uci_setup(job) != 0) return NULL;
    if (hps_m_uci_rate_recover(bank[job->b], &uci_sizes, block, llr) != 0) return NULL;
    if (hps_m_scl_decode_uci(llr, &uci_sizes.cons, uci_sizes.L, &job->result[block]) < 0)
      return NULL;
    job->decoded[block] = 1;
  }
  return &job->result[block];
}

/* Marks block r of job h as read with a word not valid. */
void srch_uci_set_missing(int h, int block) { uci_jobs[h].missing[block] = 1; }

int srch_uci_missing(int h, int block) { return uci_jobs[h].missing[block]; }

/* The job a command belongs to, or -1. */
int srch_uci_find(int b, int llr_start, int block, int e_r, int c_init) {
  for (int h = 0; h < uci_count; h++) {
    const uci_job_t *job = &uci_jobs[h];
    if (job->b != b || uci_setup(job) != 0) continue;
    if (block >= uci_sizes.C || uci_sizes.E_r != e_r) continue;
    if (4 * job->w + block * e_r != llr_start || uci_sizes.c_init != (uint32_t)c_init) continue;
    return h;
  }
  return -1;
}

/* Sizes and construction of a job: 0 K_r, 1 long CRC, 2 n, 3 mode, 4 C. */
int srch_uci_size(int h, int item) {
  if (uci_setup(&uci_jobs[h]) != 0) return -1;
  switch (item) {
    case 0: return uci_sizes.K;
    case 1: return uci_sizes.L == 11;
    case 2: return uci_sizes.cons.n;
    case 3: return uci_sizes.cons.mode;
    default: return uci_sizes.C;
  }
}

int srch_uci_cons_word(int h, int pc, int word) {
  uint32_t value = 0;
  if (uci_setup(&uci_jobs[h]) != 0) return 0;
  const uint8_t *set = pc ? uci_sizes.cons.pc : uci_sizes.cons.info;
  for (int i = 0; i < 32; i++)
    if (set[32 * word + i]) value |= 1u << i;
  return (int)value;
}

/* Result of a block: 0 pass, 1 metric, 2 cycles; -1 when the model fails. */
int srch_uci_res(int h, int block, int item) {
  const hps_m_scl_uci_result_t *out = uci_block(h, block);
  if (out == NULL) return -1;
  if (item == 0) return out->pass;
  if (item == 1) return out->metric;
  return out->cycles;
}

/* Bit i of the word is c_(32 word + i) of the block's winner, zero from K_r. */
int srch_uci_res_bits(int h, int block, int word) {
  const hps_m_scl_uci_result_t *out = uci_block(h, block);
  uint32_t value = 0;
  if (out == NULL || uci_setup(&uci_jobs[h]) != 0) return 0;
  for (int i = 0; i < 32; i++) {
    int index = 32 * word + i;
    if (index < uci_sizes.K && out->bits[index]) value |= 1u << i;
  }
  return (int)value;
}

/* 1 when every block passed and the decoded payload is the one placed. */
int srch_uci_recovered(int h) {
  const uci_job_t *job = &uci_jobs[h];
  if (uci_setup(job) != 0) return 0;
  int part = (job->a + uci_sizes.filler) / uci_sizes.C;
  int source = -uci_sizes.filler;
  for (int r = 0; r < uci_sizes.C; r++) {
    const hps_m_scl_uci_result_t *out = uci_block(h, r);
    if (out == NULL || !out->pass || job->missing[r]) return 0;
    for (int k = 0; k < part; k++, source++)
      if (source >= 0 && out->bits[k] != job->payload[source]) return 0;
  }
  return 1;
}

/* Beat n of the report of an OK job, n from 1; payload beats follow beat 2. The
   payload is rebuilt as the A-bit number with a_0 at bit A - 1: the bits of
   block 0 come first in a, its filler is skipped, and block 1 follows. */
int srch_uci_beats(int h) { return 2 + (uci_jobs[h].a + 63) / 64; }

int64_t srch_uci_beat(int h, int n) {
  const uci_job_t *job = &uci_jobs[h];
  uint64_t value = 0;
  if (uci_setup(job) != 0) return 0;
  int two = uci_sizes.C == 2;
  const hps_m_scl_uci_result_t *out0 = uci_block(h, 0);
  const hps_m_scl_uci_result_t *out1 = two ? uci_block(h, 1) : NULL;
  if (out0 == NULL || (two && out1 == NULL)) return 0;
  if (n == 1) {
    int missing1 = two && job->missing[1];
    value = (uint64_t)job->a | (uint64_t)job->e << 11 | (uint64_t)job->w << 25 |
            (uint64_t)two << 36 | (uint64_t)(out0->pass && !job->missing[0]) << 37 |
            (uint64_t)(two ? out1->pass && !missing1 : 0) << 38 |
            (uint64_t)job->missing[0] << 39 | (uint64_t)missing1 << 40;
  } else if (n == 2) {
    value = (uint64_t)out0->metric | (uint64_t)(out0->cycles & 0xFFFF) << 16;
    if (two) value |= (uint64_t)out1->metric << 32 | (uint64_t)(out1->cycles & 0xFFFF) << 48;
  } else {
    uint8_t a_bits[HPS_M_UCI_A_MAX];
    int part = (job->a + uci_sizes.filler) / uci_sizes.C;
    int index = 0;
    for (int r = 0; r <= two; r++) {
      const hps_m_scl_uci_result_t *out = r ? out1 : out0;
      for (int k = r == 0 ? uci_sizes.filler : 0; k < part; k++) a_bits[index++] = out->bits[k];
    }
    for (int i = 0; i < 64; i++) {
      int position = 64 * (n - 3) + i;
      if (position < job->a && a_bits[job->a - 1 - position]) value |= 1ull << i;
    }
  }
  return (int64_t)value;
}

/* UCI construction answer: 0 n, 1 mode, then info words from 2, pc words after. */
static hps_m_ucons_t ucons_last;
static int ucons_k = -1;
static int ucons_e = -1;

int srch_ucons(int k, int e, int item) {
  if (k != ucons_k || e != ucons_e) {
    int n_pc = k <= 25 ? HPS_M_UCI_PC_BITS : 0;
    int n_pc_wm = n_pc > 0 && e - k + 3 > HPS_M_UCI_PC_WM_LIMIT;
    if (hps_m_uci_cons(k, e, n_pc, n_pc_wm, &ucons_last) != 0) return -1;
    ucons_k = k;
    ucons_e = e;
  }
  if (item == 0) return ucons_last.n;
  if (item == 1) return ucons_last.mode;
  const uint8_t *set = item < 2 + HPS_M_UCI_N_MAX / 32 ? ucons_last.info : ucons_last.pc;
  int word = (item - 2) % (HPS_M_UCI_N_MAX / 32);
  uint32_t value = 0;
  for (int i = 0; i < 32; i++)
    if (set[32 * word + i]) value |= 1u << i;
  return (int)value;
}

/* INVALID rule check of the model: 0 valid, else the first rule broken. */
int srch_uci_check(int a, int e, int w) {
  static hps_m_uci_t sizes;
  return hps_m_uci_sizes(a, e, w, &sizes);
}

/* PBCH DECODE JOBS
   A hypothesis decode is matched to its job by bank, first LLR and cell, and
   takes nu from the command. Its result comes from the model's PBCH rate
   recovery and list decoder on the bank, or, for a job in synthetic mode,
   from a plan per nu: the paths are drawn from a hash, and a passing plan
   puts one live path of the planned metric with a zero syndrome among
   decoys that must not win (a failed path with a zero syndrome, a live one
   with the eight late bits set, and a live one with a nonzero low part, all
   of smaller metric). */

#define BCH_JOBS 64

typedef struct {
  int b;
  int w;
  int cell;
  int lmax_code;
  int mask;
  int missing[HPS_M_BCH_NU_COUNT];
  int synthetic;
  int plan_pass[HPS_M_BCH_NU_COUNT];
  int plan_metric[HPS_M_BCH_NU_COUNT];
  int placed;
  uint32_t payload;
  int nu;
  uint64_t beat[3];
} bch_job_t;

static bch_job_t bch_jobs[BCH_JOBS];
static int bch_count;

static int lmax_of(int code) { return code == 0 ? 4 : code == 1 ? 8 : code == 2 ? 64 : 0; }

void srch_bch_clear(void) { bch_count = 0; }

int srch_bch_job(int b, int cell, int lmax_code, int mask, int w) {
  if (bch_count == BCH_JOBS) return -1;
  bch_job_t *job = &bch_jobs[bch_count];
  memset(job, 0, sizeof(*job));
  job->b = b;
  job->cell = cell;
  job->lmax_code = lmax_code;
  job->mask = mask;
  job->w = w;
  return bch_count++;
}

/* INVALID rules of the model: 0 valid, else the first rule broken. */
int srch_bch_check(int h) {
  const bch_job_t *job = &bch_jobs[h];
  return hps_m_bch_dec_check(job->cell, lmax_of(job->lmax_code), job->mask, job->w);
}

void srch_bch_set_missing(int h, int nu) { bch_jobs[h].missing[nu] = 1; }

void srch_bch_plan(int h, int nu, int pass, int metric) {
  bch_jobs[h].synthetic = 1;
  bch_jobs[h].plan_pass[nu] = pass;
  bch_jobs[h].plan_metric[nu] = metric;
}

/* Encodes a random MIB with the given SSB index at LLR 4W; every flips-th
   LLR is negated and halved. */
int srch_bch_place(int h, int seed, int ssb, int flips) {
  static hps_m_bch_code_t code;
  int8_t llr[HPS_M_BCH_E];
  bch_job_t *job = &bch_jobs[h];
  hps_m_bch_t bch;
  noise_state = (uint32_t)seed * 2654435761u + 11u;
  bch.mib = next_random() & 0xFFFFFFu;
  bch.sfn4 = (int)(next_random() & 15u);
  bch.hrf = (int)(next_random() & 1u);
  bch.lmax = lmax_of(job->lmax_code);
  bch.ssb = ssb;
  bch.kssb = bch.lmax == 64 ? 0 : (int)(next_random() & 1u);
  bch.cell = job->cell;
  if (hps_m_encode_bch(&bch, &code) != HPS_M_BCH_VALID) return -1;
  hps_m_demap(code.iq, HPS_M_BCH_E, HPS_M_GAIN_RESET, llr);
  for (int k = 0; k < HPS_M_BCH_E; k++) {
    int value = llr[k];
    if (flips > 0 && (int)(next_random() % (uint32_t)flips) == 0) value = -value / 2;
    bank[job->b][4 * job->w + k] = (int8_t)value;
  }
  cache_drop_bank(job->b);
  job->placed = 1;
  job->payload = code.payload;
  job->nu = code.nu;
  return 0;
}

int srch_bch_find(int b, int llr_start, int c_init) {
  for (int h = bch_count - 1; h >= 0; h--)
    if (bch_jobs[h].b == b && 4 * bch_jobs[h].w == llr_start && bch_jobs[h].cell == c_init) return h;
  return -1;
}

int srch_bch_missing(int h, int nu) { return bch_jobs[h].missing[nu]; }

static void bch_synthesize(const bch_job_t *job, int nu, hps_m_scl_result_t *out, int *cycles) {
  noise_state = (uint32_t)(job->b * 7919 + job->w * 104729 + nu * 1299709) ^ (uint32_t)job->cell;
  if (noise_state == 0) noise_state = 1;
  memset(out, 0, sizeof(*out));
  int metric = job->plan_metric[nu];
  for (int l = 0; l < HPS_M_SCL_LIST; l++) {
    hps_m_scl_path_t *path = &out->path[l];
    uint32_t draw = next_random();
    path->failed = (draw & 3u) == 0;
    path->metric = (uint16_t)(metric + 1 + (int)((draw >> 2) % 200u));
    path->syndrome = (next_random() & 0xFFFFFEu) | 1u;
    for (int i = 0; i < HPS_M_BCH_K; i++) path->bits[i] = (uint8_t)(next_random() & 1u);
  }
  int winner = (int)(next_random() & 7u);
  int decoy = (winner + 1 + (int)(next_random() % 7u)) & 7;
  out->path[decoy].failed = 1;
  out->path[decoy].syndrome = 0;
  out->path[decoy].metric = (uint16_t)(metric > 0 ? metric - 1 : 0);
  decoy = (decoy + 1) & 7;
  if (decoy != winner) {
    out->path[decoy].failed = 0;
    out->path[decoy].syndrome = (next_random() & 0xFF0000u) | 0x10000u;
    out->path[decoy].metric = (uint16_t)(metric > 0 ? metric - 1 : 0);
  }
  if (job->plan_pass[nu]) {
    out->path[winner].failed = 0;
    out->path[winner].syndrome = 0;
    out->path[winner].metric = (uint16_t)metric;
    /* an equal metric on a higher path must lose to the lower index */
    int twin = (int)(next_random() & 7u);
    if (twin > winner && (next_random() & 1u)) {
      out->path[twin].failed = 0;
      out->path[twin].syndrome = 0;
      out->path[twin].metric = (uint16_t)metric;
    }
  }
  *cycles = (int)(100 + nu * 37 + (next_random() & 0x3FFu));
}

/* One hypothesis as a cache entry, so that srch_res_* read it. */
int srch_bch_decode(int b, int llr_start, int cell, int nu, int t0, int t1, int t2) {
  uint16_t threshold[HPS_M_STOP_POINTS] = {(uint16_t)t0, (uint16_t)t1, (uint16_t)t2};
  int h = srch_bch_find(b, llr_start, cell);
  if (h < 0 || nu < 0 || nu >= HPS_M_BCH_NU_COUNT) return -1;
  const bch_job_t *job = &bch_jobs[h];
  int al_code = -1 - nu;
  for (int i = 0; i < cache_count; i++) {
    cached_t *entry = &cache[i];
    if (entry->used && entry->bank == b && entry->al_code == al_code && entry->cce == llr_start &&
        entry->c_init == (uint32_t)cell &&
        (job->synthetic || memcmp(entry->threshold, threshold, sizeof(threshold)) == 0))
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
  if (job->synthetic) {
    bch_synthesize(job, nu, &entry->result, &entry->cycles);
  } else {
    hps_m_cons_t cons;
    int8_t llr[HPS_M_N_MAX];
    if (hps_m_cons(HPS_M_BCH_K, HPS_M_BCH_E, &cons) != 0) return -1;
    if (hps_m_bch_rate_recover(bank[b], llr_start / 4, cell, nu, &cons, llr) != 0) return -1;
    hps_m_scl_stop_t stop;
    stop.count = HPS_M_STOP_POINTS;
    for (int c = 0; c < HPS_M_STOP_POINTS; c++) {
      stop.after[c] = (uint16_t)((HPS_M_BCH_K * hps_m_stop_sixteenths[c]) >> 4);
      stop.threshold[c] = threshold[c];
    }
    if (hps_m_scl_decode_bch(llr, &cons, &stop, &entry->result) < 0) return -1;
    entry->cycles = entry->result.leaves;
  }
  entry->used = 1;
  entry->bank = b;
  entry->al_code = al_code;
  entry->cce = llr_start;
  entry->a = HPS_M_BCH_A;
  entry->c_init = (uint32_t)cell;
  return slot;
}

/* The expected beats 1 and 2 of an OK report whose first tried hypotheses
   in nu order are the ones decoded (all of them unless the table filled).
   Returns the number of hypotheses in the mask, or -1. */
int srch_bch_expect(int h, int tried, int t0, int t1, int t2) {
  bch_job_t *job = &bch_jobs[h];
  int pass = 0, nu_best = 0, passed = 0, missing = 0, count = 0;
  int metric_best = 0, cycles_best = 0;
  uint32_t bits_best = 0;
  for (int nu = 0; nu < HPS_M_BCH_NU_COUNT; nu++) {
    if (!((job->mask >> nu) & 1)) continue;
    if (count++ >= tried) continue;
    int c = srch_bch_decode(job->b, 4 * job->w, job->cell, nu, t0, t1, t2);
    if (c < 0) return -1;
    const hps_m_scl_result_t *out = &cache[c].result;
    missing |= job->missing[nu];
    int best = -1;
    for (int l = 0; l < HPS_M_SCL_LIST; l++) {
      if (out->path[l].failed || out->path[l].syndrome != 0) continue;
      if (best < 0 || out->path[l].metric < out->path[best].metric) best = l;
    }
    if (best < 0 || job->missing[nu]) continue;
    passed++;
    if (!pass || out->path[best].metric < metric_best) {
      pass = 1;
      nu_best = nu;
      metric_best = out->path[best].metric;
      cycles_best = cache[c].cycles & 0xFFFF;
      bits_best = 0;
      for (int i = 0; i < HPS_M_BCH_A; i++)
        bits_best |= (uint32_t)(out->path[best].bits[i] & 1u) << (HPS_M_BCH_A - 1 - i);
    }
  }
  uint32_t payload = pass ? hps_m_bch_unscramble(bits_best, job->cell, lmax_of(job->lmax_code)) : 0;
  job->beat[1] = (uint64_t)job->cell | (uint64_t)job->lmax_code << 10 | (uint64_t)job->mask << 12 |
                 (uint64_t)job->w << 20 | (uint64_t)pass << 31 | (uint64_t)nu_best << 32 |
                 (uint64_t)passed << 35 | (uint64_t)missing << 39;
  job->beat[2] = pass ? (uint64_t)metric_best | (uint64_t)cycles_best << 16 | (uint64_t)payload << 32 : 0;
  job->beat[0] = pass && job->placed && nu_best == job->nu && payload == job->payload;
  return count;
}

/* Beat 1 or 2 from the last srch_bch_expect, or with n = 0 whether the
   winner is the placed hypothesis with the placed payload. */
int64_t srch_bch_beat(int h, int n) { return (int64_t)bch_jobs[h].beat[n]; }

int srch_c_init(int n_rnti, int n_id) { return (int)hps_m_c_init((uint16_t)n_rnti, (uint16_t)n_id); }

#ifdef __cplusplus
}
#endif
