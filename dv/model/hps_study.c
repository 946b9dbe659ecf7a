#include <math.h>
#include <pthread.h>
#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>
#include <unistd.h>

#include "hps_m_chan.h"
#include "hps_m_fscl.h"
#include "hps_m_gen.h"
#include "hps_m_scl.h"

/* SETTINGS */
#define STUDY_RNTI 0x4E21
#define STUDY_N_RNTI 0x4E21
#define STUDY_N_ID 301
#define STUDY_SEED 0x4850533153434C31ull
#define CHUNK 250
#define SIXTEENTHS 17
#define NOISE_RMS 4.0        /* LLR units of noise per component at the quantizer output */
/* UCI jobs take a finer quantizer step. At 4 steps the step noise costs the
   segmented pair about 0.02 dB, which is 20 percent more errors on its steep
   curve (STUDY_UCI_SCALE=1 measures it on shared draws). */
#define UCI_NOISE_RMS 10.0
#define STOP_BUDGET 8.0e-4   /* signal frames lost to the stop, union over checkpoints */
#define TAIL_KEEP 512
#define START_CYCLES 8       /* cost model: decode start and result hand-off */
#define SORT_CYCLES 3
#define THREADS_MAX 64

static const int al_list[HPS_M_STOP_AL_CODES] = {1, 2, 4, 8, 16};
static int thread_count = 8;
static uint64_t job_counter;

/* RANDOM NUMBERS */

typedef struct {
  uint64_t s[4];
  int has_spare;
  double spare;
} rng_t;

static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

static uint64_t rng_next(rng_t *rng) {
  uint64_t *s = rng->s;
  uint64_t result = rotl(s[1] * 5, 7) * 9;
  uint64_t t = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl(s[3], 45);
  return result;
}

static uint64_t splitmix64(uint64_t *state) {
  uint64_t z = (*state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static void rng_seed(rng_t *rng, uint64_t stream) {
  uint64_t state = STUDY_SEED ^ (stream * 0xD1B54A32D192ED03ull);
  for (int i = 0; i < 4; i++) rng->s[i] = splitmix64(&state);
  rng->has_spare = 0;
}

static double uniform(rng_t *rng) { return (double)(rng_next(rng) >> 11) * 0x1.0p-53; }

static double gauss(rng_t *rng) {
  if (rng->has_spare) {
    rng->has_spare = 0;
    return rng->spare;
  }
  double u1 = 1.0 - uniform(rng);
  double u2 = uniform(rng);
  double radius = sqrt(-2.0 * log(u1));
  rng->spare = radius * sin(2.0 * M_PI * u2);
  rng->has_spare = 1;
  return radius * cos(2.0 * M_PI * u2);
}

/* COST MODEL */

static int fg_cycles(int stage) { return ((1 << stage) + 31) / 32; }

static int node_cycles(const hps_m_node_t *node, int n) {
  int stage = node->stage;
  int size = 1 << stage;
  int cycles = 0;
  int top = n;
  if (node->first != 0) {
    top = __builtin_ctz(node->first);
    cycles += fg_cycles(top);
  }
  for (int s = top - 1; s >= stage; s--) cycles += fg_cycles(s);

  switch (node->type) {
    case HPS_M_NODE_RATE0:
      return cycles + 1;
    case HPS_M_NODE_BIT:
      return cycles + SORT_CYCLES;
    case HPS_M_NODE_REP:
      return cycles + 1 + SORT_CYCLES;
    case HPS_M_NODE_RATE1:
      return cycles + fg_cycles(stage) + SORT_CYCLES * (size < 7 ? size : 7);
    default:
      return cycles + fg_cycles(stage) + SORT_CYCLES * (size < 8 ? size : 8);
  }
}

/* cost[leaf] is the cycle count of a decode that ends before that leaf. */
static void cost_table(const hps_m_cons_t *cons, unsigned node_set, int *cost) {
  hps_m_node_t nodes[HPS_M_N_MAX];
  int count = hps_m_scl_classify(cons, node_set, nodes);
  int total = START_CYCLES;
  int k = 0;
  for (int leaf = 0; leaf <= cons->N; leaf++) {
    while (k < count && nodes[k].first < leaf) total += node_cycles(&nodes[k++], cons->n);
    cost[leaf] = total;
  }
}

/* A checkpoint is taken at the start of the node that decides its bit. */
static void stop_leaves(const hps_m_cons_t *cons, int *stop_leaf) {
  hps_m_node_t nodes[HPS_M_N_MAX];
  int count = hps_m_scl_classify(cons, HPS_M_NODES_FAST, nodes);
  int j = 0;
  for (int k = 0; k < count; k++) {
    int end = nodes[k].first + (1 << nodes[k].stage);
    while (j < cons->K && cons->info_pos[j] < end) stop_leaf[j++] = nodes[k].first;
  }
  stop_leaf[cons->K] = cons->N;
}

/* CODES */

typedef struct {
  int A;
  int al;
  int K;
  int E;
  hps_m_cons_t cons;
  uint32_t c_init;
  uint8_t gold[HPS_M_E_MAX];
  int cost_base[HPS_M_N_MAX + 1];
  int cost_fast[HPS_M_N_MAX + 1];
  int info_leaf[HPS_M_K_MAX + 1];
  int stop_leaf[HPS_M_K_MAX + 1];  /* first leaf of the node that decides bit j */
  hps_m_scl_stop_t stop;
  double snr;
  double fer_b;
} code_t;

static int code_setup(code_t *code, int A, int al) {
  memset(code, 0, sizeof(*code));
  code->A = A;
  code->al = al;
  code->K = A + HPS_M_CRC_LEN;
  code->E = HPS_M_LLRS_PER_CCE * al;
  if (code->K > code->E || hps_m_cons(code->K, code->E, &code->cons) != 0) return -1;
  code->c_init = hps_m_c_init(STUDY_N_RNTI, STUDY_N_ID);
  hps_m_gold(code->c_init, code->E, code->gold);
  cost_table(&code->cons, HPS_M_NODES_BASE, code->cost_base);
  cost_table(&code->cons, HPS_M_NODES_FAST, code->cost_fast);
  for (int j = 0; j < code->K; j++) code->info_leaf[j] = code->cons.info_pos[j];
  code->info_leaf[code->K] = code->cons.N;
  stop_leaves(&code->cons, code->stop_leaf);
  code->stop.count = 0;
  return 0;
}

static int sixteenth_index(const code_t *code, int m) { return (code->K * m) >> 4; }

static uint16_t gain_for(double sigma, double rms) {
  long gain = lround(rms * 65536.0 / sigma);
  return (uint16_t)(gain < 1 ? 1 : gain > 65535 ? 65535 : gain);
}

/* FRAMES */

typedef struct {
  uint8_t payload[HPS_M_A_MAX];
  uint8_t c[HPS_M_K_MAX];
  int16_t iq[HPS_M_E_MAX];
  double channel[HPS_M_E_MAX];
  int8_t bank[HPS_M_E_MAX];
  int8_t bank_wide[HPS_M_E_MAX];
  int8_t llr[HPS_M_N_MAX];
  int8_t llr_wide[HPS_M_N_MAX];
  double fllr[HPS_M_N_MAX];
} frame_t;

static void make_signal(const code_t *code, rng_t *rng, frame_t *frame) {
  uint8_t c_il[HPS_M_K_MAX];
  uint8_t d[HPS_M_N_MAX];
  uint8_t e[HPS_M_E_MAX];
  uint8_t f[HPS_M_E_MAX];
  for (int i = 0; i < code->A; i++) frame->payload[i] = (uint8_t)(rng_next(rng) >> 63);
  hps_m_crc_attach(frame->payload, code->A, STUDY_RNTI, frame->c);
  hps_m_crc_interleave(frame->c, code->K, c_il);
  hps_m_polar_encode(c_il, &code->cons, d);
  hps_m_rate_match(d, &code->cons, code->E, e);
  hps_m_scramble(e, code->E, code->c_init, f);
  hps_m_qpsk(f, code->E, frame->iq);
}

/* A receive path that clips I and Q to 16 bits before the quantizer, used
   only to measure what such a limit would cost. */
static int8_t quantize_clipped(long x, uint16_t gain) {
  long clipped = x > 32767 ? 32767 : x < -32768 ? -32768 : x;
  return hps_m_quantize((int32_t)clipped, gain);
}

enum { WANT_FLOAT = 1, WANT_WIDE = 2 };

static void channel(const code_t *code, int signal, double sigma, uint16_t gain, unsigned want,
                    rng_t *rng, frame_t *frame) {
  double scale = 2.0 * HPS_M_SYMBOL_AMPLITUDE / (sigma * sigma);
  for (int k = 0; k < code->E; k++) {
    double x = (signal ? frame->iq[k] : 0.0) + sigma * gauss(rng);
    frame->channel[k] = scale * x;
    long rounded = lround(x);
    frame->bank[k] = hps_m_quantize((int32_t)rounded, gain);
    if (want & WANT_WIDE) frame->bank_wide[k] = quantize_clipped(rounded, gain);
  }
  hps_m_rate_recover(frame->bank, 0, code->al, code->K, code->A, code->c_init, &code->cons,
                     frame->llr);
  if (want & WANT_WIDE)
    hps_m_rate_recover(frame->bank_wide, 0, code->al, code->K, code->A, code->c_init,
                       &code->cons, frame->llr_wide);
  if (want & WANT_FLOAT) hps_m_frate_recover(frame->channel, code->gold, &code->cons, frame->fllr);
}

static double sigma_of(double snr) { return HPS_M_SYMBOL_AMPLITUDE * pow(10.0, -snr / 20.0); }

/* PARALLEL RUNNER */

typedef void (*chunk_fn)(void *context, long chunk, rng_t *rng);

typedef struct {
  chunk_fn function;
  void *context;
  long chunks;
  long next;
  uint64_t stream;
} pool_t;

static void *pool_worker(void *argument) {
  pool_t *pool = argument;
  for (;;) {
    long chunk = __atomic_fetch_add(&pool->next, 1, __ATOMIC_RELAXED);
    if (chunk >= pool->chunks) break;
    rng_t rng;
    rng_seed(&rng, (pool->stream << 24) + (uint64_t)chunk);
    pool->function(pool->context, chunk, &rng);
  }
  return NULL;
}

static void run_pool(chunk_fn function, void *context, long chunks) {
  pool_t pool = {function, context, chunks, 0, ++job_counter};
  pthread_t threads[THREADS_MAX];
  int count = thread_count < chunks ? thread_count : (int)chunks;
  for (int t = 0; t < count; t++) pthread_create(&threads[t], NULL, pool_worker, &pool);
  for (int t = 0; t < count; t++) pthread_join(threads[t], NULL);
}

/* FRAME ERROR RUNS */

enum { DEC_B, DEC_A, DEC_X, DEC_XS, DEC_W, DEC_COUNT };
#define BIT(k) (1u << (k))
static const char *decoder_name[DEC_COUNT] = {"float (b)", "float (a)", "bit-exact",
                                              "bit-exact + stop", "bit-exact, clipped I/Q"};

/* cycles counts the fast-node cost model, so it means something for the
   bit-exact decoders only */
typedef struct {
  long frames;
  long errors[DEC_COUNT];
  long hits[DEC_COUNT];
  long lost_x;
  double cycles[DEC_COUNT];
  long ok_x;
  long saturated_ok;
  long best_over;
  long best_max;
} tally_t;

typedef struct {
  const code_t *code;
  double sigma;
  double rms;
  unsigned decoders;
  int signal;
  long frames;
  tally_t *tally;
} fer_job_t;

static int fscl_right(const hps_m_fscl_result_t *result, const uint8_t *c, int K) {
  int best = hps_m_fscl_best(result, STUDY_RNTI);
  return best >= 0 && memcmp(result->path[best].bits, c, (size_t)K) == 0;
}

static int scl_right(const hps_m_scl_result_t *result, const uint8_t *c, int K) {
  int best = hps_m_scl_best(result, STUDY_RNTI);
  return best >= 0 && memcmp(result->path[best].bits, c, (size_t)K) == 0;
}

static void fer_chunk(void *context, long chunk, rng_t *rng) {
  fer_job_t *job = context;
  const code_t *code = job->code;
  tally_t *tally = &job->tally[chunk];
  memset(tally, 0, sizeof(*tally));
  frame_t *frame = calloc(1, sizeof(frame_t));
  hps_m_fscl_result_t *fresult = malloc(sizeof(*fresult));
  hps_m_scl_result_t *result = malloc(sizeof(*result));
  uint16_t gain = gain_for(job->sigma, job->rms);
  long first = chunk * CHUNK;
  long last = first + CHUNK < job->frames ? first + CHUNK : job->frames;

  for (long i = first; i < last; i++) {
    if (job->signal) make_signal(code, rng, frame);
    unsigned want = (job->decoders & (BIT(DEC_B) | BIT(DEC_A)) ? WANT_FLOAT : 0) |
                    (job->decoders & BIT(DEC_W) ? WANT_WIDE : 0);
    channel(code, job->signal, job->sigma, gain, want, rng, frame);
    int right[DEC_COUNT] = {0};
    for (int k = 0; k < DEC_COUNT; k++) {
      if (!(job->decoders & (1u << k))) continue;
      int leaves;
      int hit;
      if (k <= DEC_A) {
        if (k == DEC_B)
          hps_m_fscl_decode_b(frame->fllr, &code->cons, code->A, fresult);
        else
          hps_m_fscl_decode_a(frame->fllr, &code->cons, code->A, fresult);
        right[k] = fscl_right(fresult, frame->c, code->K);
        hit = hps_m_fscl_best(fresult, STUDY_RNTI) >= 0;
        leaves = fresult->leaves;
      } else {
        const int8_t *llr = k == DEC_W ? frame->llr_wide : frame->llr;
        hps_m_scl_decode_stop(llr, &code->cons, code->A, k == DEC_XS ? &code->stop : NULL, result);
        right[k] = scl_right(result, frame->c, code->K);
        hit = hps_m_scl_best(result, STUDY_RNTI) >= 0;
        leaves = result->leaves;
        if (k == DEC_X && job->signal) {
          int best = hps_m_scl_best(result, STUDY_RNTI);
          if (right[k]) {
            tally->ok_x++;
            if (result->saturations) tally->saturated_ok++;
          }
          if (best >= 0) {
            int metric = result->path[best].metric;
            if (metric > HPS_M_SCL_PM_MAX) tally->best_over++;
            if (metric > tally->best_max) tally->best_max = metric;
          }
        }
      }
      tally->errors[k] += !right[k];
      tally->hits[k] += hit;
      tally->cycles[k] += code->cost_fast[leaves];
    }
    if (right[DEC_X] && !right[DEC_XS]) tally->lost_x++;
    tally->frames++;
  }
  free(frame);
  free(fresult);
  free(result);
}

static tally_t fer_run(const code_t *code, double snr, double rms, unsigned decoders, int signal,
                       long frames) {
  long chunks = (frames + CHUNK - 1) / CHUNK;
  fer_job_t job = {code, sigma_of(snr), rms, decoders, signal, frames,
                   calloc((size_t)chunks, sizeof(tally_t))};
  run_pool(fer_chunk, &job, chunks);
  tally_t total;
  memset(&total, 0, sizeof(total));
  for (long c = 0; c < chunks; c++) {
    tally_t *part = &job.tally[c];
    total.frames += part->frames;
    for (int k = 0; k < DEC_COUNT; k++) {
      total.errors[k] += part->errors[k];
      total.hits[k] += part->hits[k];
      total.cycles[k] += part->cycles[k];
    }
    total.lost_x += part->lost_x;
    total.ok_x += part->ok_x;
    total.saturated_ok += part->saturated_ok;
    total.best_over += part->best_over;
    if (part->best_max > total.best_max) total.best_max = part->best_max;
  }
  free(job.tally);
  return total;
}

static double rate(long count, long frames) { return frames ? (double)count / frames : 0.0; }

/* SNR SEARCH */

static double fer_b(const void *code, double snr, long frames) {
  tally_t tally = fer_run(code, snr, NOISE_RMS, BIT(DEC_B), 1, frames);
  return rate(tally.errors[DEC_B], tally.frames);
}

typedef struct {
  int count;
  double snr[16];
  double fer[16];
  long frames[16];
} curve_t;

typedef double (*fer_fn)(const void *code, double snr, long frames);

static double measure(fer_fn fer_at, const void *code, curve_t *curve, double snr, long frames) {
  double fer = fer_at(code, snr, frames);
  if (curve->count < 16) {
    curve->snr[curve->count] = snr;
    curve->fer[curve->count] = fer;
    curve->frames[curve->count] = frames;
    curve->count++;
  }
  return fer;
}

/* Weighted fit of log10 FER against SNR, each point weighted by its error
   count, solved for FER 1e-2 and rounded to 0.01 dB. */
static double predict(const curve_t *curve) {
  double sw = 0, sx = 0, sy = 0, sxx = 0, sxy = 0;
  for (int i = 0; i < curve->count; i++) {
    double errors = curve->fer[i] * curve->frames[i];
    if (errors < 1.0 || curve->fer[i] > 0.5) continue;
    double w = errors < 1000.0 ? errors : 1000.0;
    double x = curve->snr[i];
    double y = log10(curve->fer[i]);
    sw += w;
    sx += w * x;
    sy += w * y;
    sxx += w * x * x;
    sxy += w * x * y;
  }
  double slope = (sw * sxy - sx * sy) / (sw * sxx - sx * sx);
  if (!(slope < -0.5)) slope = -0.5;
  if (slope < -8.0) slope = -8.0;
  double snr = sx / sw + (-2.0 - sy / sw) / slope;
  return round(snr * 100.0) / 100.0;
}

/* Brackets FER 1e-2 with short runs in 1 dB steps, then refines by the fit
   until the run at the final frame count lands within 10% of 1e-2. */
static void search_snr(fer_fn fer_at, const void *code, double guess, long coarse, long fine,
                       long final, double *snr_found, double *fer_found) {
  curve_t curve = {0, {0}, {0}, {0}};
  double low = guess;
  while (measure(fer_at, code, &curve, low, coarse) <= 1e-2) low -= 1.0;
  double high = low + 1.0;
  while (measure(fer_at, code, &curve, high, coarse) > 1e-2) high += 1.0;
  low = high - 1.0;
  measure(fer_at, code, &curve, low + 1.0 / 3.0, fine);
  measure(fer_at, code, &curve, low + 2.0 / 3.0, fine);

  double best_snr = 0.0;
  double best_distance = HUGE_VAL;
  double best_fer = 0.0;
  for (int round_index = 0; round_index < 4; round_index++) {
    double snr = predict(&curve);
    int repeat = 0;
    for (int i = 0; i < curve.count; i++)
      if (curve.frames[i] == final && curve.snr[i] == snr) repeat = 1;
    if (repeat) break;
    double fer = measure(fer_at, code, &curve, snr, final);
    double distance = fabs(log10(fer > 0.0 ? fer : 1e-6) + 2.0);
    if (distance < best_distance) {
      best_distance = distance;
      best_snr = snr;
      best_fer = fer;
    }
    if (fer >= 0.9e-2 && fer <= 1.1e-2) break;
  }
  *snr_found = best_snr;
  *fer_found = best_fer;
}

static void find_snr(code_t *code, double guess, long coarse, long fine, long final) {
  search_snr(fer_b, code, guess, coarse, fine, final, &code->snr, &code->fer_b);
}

/* METRIC TRACES */

/* Signal frames give the correct path's metric (forced decisions) and whether
   the list without the stop decodes the frame. Noise frames give the best
   metric of the free-running list and where the CRC rule ended it. A job
   keeps the metric at the checkpoint sixteenths, or before every information
   bit for rules that place checkpoints anywhere. */
typedef struct {
  const code_t *code;
  double sigma;
  int signal;
  long frames;
  int width;         /* 0: the SIXTEENTHS checkpoints, else the first width positions */
  uint16_t *trace;   /* frames x SIXTEENTHS or frames x width */
  uint8_t *right;
  int16_t *leaves;
} trace_job_t;

static void trace_chunk(void *context, long chunk, rng_t *rng) {
  trace_job_t *job = context;
  const code_t *code = job->code;
  frame_t *frame = malloc(sizeof(frame_t));
  hps_m_scl_result_t *result = malloc(sizeof(*result));
  uint16_t trace[HPS_M_K_MAX + 1];
  uint16_t gain = gain_for(job->sigma, NOISE_RMS);
  long first = chunk * CHUNK;
  long last = first + CHUNK < job->frames ? first + CHUNK : job->frames;

  for (long i = first; i < last; i++) {
    if (job->signal) make_signal(code, rng, frame);
    channel(code, job->signal, job->sigma, gain, 0, rng, frame);
    if (job->signal) {
      hps_m_scl_trace(frame->llr, &code->cons, code->A, frame->c, trace, NULL);
      hps_m_scl_decode(frame->llr, &code->cons, code->A, result);
      job->right[i] = (uint8_t)scl_right(result, frame->c, code->K);
      job->leaves[i] = (int16_t)code->cons.N;
    } else {
      hps_m_scl_trace(frame->llr, &code->cons, code->A, NULL, trace, result);
      job->right[i] = 0;
      job->leaves[i] = (int16_t)result->leaves;
    }
    if (job->width)
      memcpy(&job->trace[i * job->width], trace, sizeof(uint16_t) * (size_t)job->width);
    else
      for (int m = 0; m < SIXTEENTHS; m++)
        job->trace[i * SIXTEENTHS + m] = trace[sixteenth_index(code, m)];
  }
  free(frame);
  free(result);
}

static trace_job_t trace_run(const code_t *code, double snr, int signal, long frames,
                             int width) {
  trace_job_t job = {code,
                     sigma_of(snr),
                     signal,
                     frames,
                     width,
                     malloc(sizeof(uint16_t) * (size_t)frames * (size_t)(width ? width : SIXTEENTHS)),
                     malloc((size_t)frames),
                     malloc(sizeof(int16_t) * (size_t)frames)};
  run_pool(trace_chunk, &job, (frames + CHUNK - 1) / CHUNK);
  return job;
}

static void trace_free(trace_job_t *job) {
  free(job->trace);
  free(job->right);
  free(job->leaves);
}

/* THRESHOLD TABLE */

/* A code standing for its (AL, K bin) cell. The tails hold the largest
   correct-path metrics at every sixteenth, descending, over the frames the
   list decodes without the stop. */
typedef struct {
  code_t code;
  int cell_al;
  int cell_bin;
  long signal_frames;
  double fer_x;
  uint16_t tail[SIXTEENTHS][TAIL_KEEP];
  trace_job_t noise;
} rep_t;

static int compare_u16_desc(const void *a, const void *b) {
  return (int)*(const uint16_t *)b - (int)*(const uint16_t *)a;
}

static void keep_tails(rep_t *rep, const trace_job_t *job) {
  long frames = job->frames;
  uint16_t *column = malloc(sizeof(uint16_t) * (size_t)(frames + TAIL_KEEP));
  long right = 0;
  for (long i = 0; i < frames; i++) right += job->right[i];
  for (int m = 0; m < SIXTEENTHS; m++) {
    long count = 0;
    for (long i = 0; i < frames; i++)
      if (job->right[i]) column[count++] = job->trace[i * SIXTEENTHS + m];
    while (count < TAIL_KEEP) column[count++] = 0;
    qsort(column, (size_t)count, sizeof(uint16_t), compare_u16_desc);
    memcpy(rep->tail[m], column, sizeof(uint16_t) * TAIL_KEEP);
  }
  rep->signal_frames = frames;
  rep->fer_x = rate(frames - right, frames);
  free(column);
}

static long allowed_frames(const rep_t *rep, double budget) {
  long allowed = (long)floor(budget * rep->signal_frames);
  return allowed >= TAIL_KEEP ? TAIL_KEEP - 1 : allowed;
}

typedef struct {
  int count;
  int sixteenths[4];
} points_t;

/* Each checkpoint of a cell gets an equal share of the loss budget, and the
   cell takes the largest threshold of its codes. */
static void cell_thresholds(const rep_t *reps, int rep_count, const points_t *points, int al_code,
                            int bin, uint16_t *threshold) {
  int found = 0;
  for (int c = 0; c < points->count; c++) threshold[c] = 0;
  for (int r = 0; r < rep_count; r++) {
    const rep_t *rep = &reps[r];
    if (rep->cell_al != al_code || rep->cell_bin != bin) continue;
    found = 1;
    long allowed = allowed_frames(rep, STOP_BUDGET / points->count);
    for (int c = 0; c < points->count; c++) {
      uint16_t t = rep->tail[points->sixteenths[c]][allowed];
      if (t > threshold[c]) threshold[c] = t;
    }
  }
  if (!found)
    for (int c = 0; c < points->count; c++) threshold[c] = HPS_M_STOP_OFF;
}

/* Noise-only decode time from free-running traces: the decode ends at the
   first checkpoint whose threshold the best metric exceeds, or where the CRC
   rule ended the list. */
static double offline_fraction(const rep_t *rep, const points_t *points, const uint16_t *threshold) {
  const code_t *code = &rep->code;
  const trace_job_t *noise = &rep->noise;
  double sum = 0.0;
  for (long i = 0; i < noise->frames; i++) {
    int leaves = noise->leaves[i];
    for (int c = 0; c < points->count; c++) {
      int m = points->sixteenths[c];
      if (noise->trace[i * SIXTEENTHS + m] > threshold[c]) {
        int stop_leaf = code->stop_leaf[sixteenth_index(code, m)];
        if (stop_leaf < leaves) leaves = stop_leaf;
        break;
      }
    }
    sum += code->cost_fast[leaves];
  }
  return sum / noise->frames / code->cost_fast[code->cons.N];
}

/* Mean offline noise-only time over the codes, each with its cell's table */
static double score_points(const rep_t *reps, int rep_count, const points_t *points) {
  double score = 0.0;
  for (int r = 0; r < rep_count; r++) {
    uint16_t threshold[4];
    cell_thresholds(reps, rep_count, points, reps[r].cell_al, reps[r].cell_bin, threshold);
    score += offline_fraction(&reps[r], points, threshold);
  }
  return score / rep_count;
}

static double choose_points(const rep_t *reps, int rep_count, int count, points_t *best) {
  double best_score = HUGE_VAL;
  points_t points = {count, {0}};
  for (int mask = 1; mask < (1 << 16); mask++) {
    if (__builtin_popcount((unsigned)mask) != count) continue;
    int c = 0;
    for (int m = 0; m < 16; m++)
      if (mask & (1 << m)) points.sixteenths[c++] = m;
    double score = score_points(reps, rep_count, &points);
    if (score < best_score) {
      best_score = score;
      *best = points;
    }
  }
  return best_score;
}

static void apply_stop(code_t *code, const points_t *points, const uint16_t *threshold) {
  code->stop.count = points->count;
  for (int c = 0; c < points->count; c++) {
    code->stop.after[c] = (uint16_t)sixteenth_index(code, points->sixteenths[c]);
    code->stop.threshold[c] = threshold[c];
  }
}

static void build_rep(rep_t *rep, long signal_frames, long noise_frames) {
  trace_job_t signal = trace_run(&rep->code, rep->code.snr, 1, signal_frames, 0);
  keep_tails(rep, &signal);
  trace_free(&signal);
  rep->noise = trace_run(&rep->code, rep->code.snr, 0, noise_frames, 0);
}

static int first_unmasked_crc(const code_t *code) {
  uint8_t pattern[HPS_M_K_MAX];
  hps_m_crc_il_pattern(code->K, pattern);
  for (int j = 0; j < code->K; j++)
    if (pattern[j] >= code->A && pattern[j] < code->A + HPS_M_CRC_UNMASKED) return j;
  return code->K;
}

/* QUICK CHECKS */

static int passed;
static int failed;

static void check(int condition, const char *format, ...) __attribute__((format(printf, 2, 3)));

static void check(int condition, const char *format, ...) {
  va_list arguments;
  va_start(arguments, format);
  printf(condition ? "PASS " : "FAIL ");
  vprintf(format, arguments);
  printf("\n");
  va_end(arguments);
  if (condition)
    passed++;
  else
    failed++;
}

static void naive_sort16(const hps_m_cand_t in[16], hps_m_cand_t out[8]) {
  memset(out, 0, sizeof(hps_m_cand_t) * 8);
  for (int i = 0; i < 16; i++) {
    if (!in[i].live) continue;
    int rank = 0;
    for (int j = 0; j < 16; j++) {
      if (!in[j].live || j == i) continue;
      if (in[j].metric < in[i].metric || (in[j].metric == in[i].metric && in[j].index < in[i].index))
        rank++;
    }
    if (rank < 8) out[rank] = in[i];
  }
}

static void check_sorter(void) {
  rng_t rng;
  rng_seed(&rng, 1);
  int mismatches = 0;
  for (int trial = 0; trial < 20000; trial++) {
    hps_m_cand_t in[16];
    hps_m_cand_t out[8];
    hps_m_cand_t expected[8];
    int spread = 1 + (int)(rng_next(&rng) % 1024);
    for (int i = 0; i < 16; i++) {
      in[i].live = (uint8_t)((rng_next(&rng) % 4) != 0);
      in[i].metric = (uint16_t)(rng_next(&rng) % (uint64_t)spread);
      in[i].index = (uint8_t)i;
    }
    hps_m_sort16(in, out);
    naive_sort16(in, expected);
    for (int r = 0; r < 8; r++) {
      if (out[r].live != expected[r].live) mismatches++;
      else if (out[r].live && (out[r].metric != expected[r].metric || out[r].index != expected[r].index))
        mismatches++;
    }
  }
  check(mismatches == 0, "hps_m_sort16 matches rank counting on 20000 random sets (%d mismatches)",
        mismatches);
}

/* Every unmasked CRC bit must come after each payload bit it depends on in
   decode order, or the CRC rule would read undecided bits. */
static void check_crc_order(void) {
  int violations = 0;
  for (int A = HPS_M_A_MIN; A <= HPS_M_A_MAX; A++) {
    int K = A + HPS_M_CRC_LEN;
    uint8_t pattern[HPS_M_K_MAX];
    int position[HPS_M_K_MAX];
    hps_m_crc_il_pattern(K, pattern);
    for (int j = 0; j < K; j++) position[pattern[j]] = j;
    uint8_t c[HPS_M_K_MAX];
    memset(c, 0, sizeof(c));
    uint32_t base = hps_m_syndrome(c, A);
    for (int i = 0; i < A; i++) {
      c[i] = 1;
      uint32_t delta = hps_m_syndrome(c, A) ^ base;
      c[i] = 0;
      for (int q = 0; q < HPS_M_CRC_UNMASKED; q++)
        if (((delta >> (23 - q)) & 1u) && position[A + q] < position[i]) violations++;
    }
  }
  check(violations == 0, "unmasked CRC bits follow their payload bits for A = 12..140 (%d violations)",
        violations);
}

static void check_clean(void) {
  static const int sweep[] = {12, 20, 31, 39, 57, 64, 81, 100, 120, 140};
  frame_t *frame = malloc(sizeof(frame_t));
  hps_m_scl_result_t *result = malloc(sizeof(*result));
  hps_m_fscl_result_t *fresult_a = malloc(sizeof(*fresult_a));
  hps_m_fscl_result_t *fresult_b = malloc(sizeof(*fresult_b));
  rng_t rng;
  rng_seed(&rng, 2);
  int cases = 0;
  int wrong = 0;
  int disagree = 0;
  int stopped = 0;
  for (int a = 0; a < HPS_M_STOP_AL_CODES; a++) {
    for (size_t s = 0; s < sizeof(sweep) / sizeof(sweep[0]); s++) {
      code_t code;
      if (code_setup(&code, sweep[s], al_list[a]) != 0) continue;
      hps_m_stop_setup(hps_m_stop_reset, code.al, code.K, &code.stop);
      for (int trial = 0; trial < 4; trial++) {
        make_signal(&code, &rng, frame);
        for (int k = 0; k < code.E; k++) {
          frame->bank[k] = hps_m_quantize(frame->iq[k], HPS_M_GAIN_RESET);
          frame->channel[k] = frame->iq[k] > 0 ? 8.0 : -8.0;
        }
        hps_m_rate_recover(frame->bank, 0, code.al, code.K, code.A, code.c_init, &code.cons,
                           frame->llr);
        hps_m_frate_recover(frame->channel, code.gold, &code.cons, frame->fllr);

        hps_m_scl_decode(frame->llr, &code.cons, code.A, result);
        hps_m_fscl_decode_a(frame->fllr, &code.cons, code.A, fresult_a);
        hps_m_fscl_decode_b(frame->fllr, &code.cons, code.A, fresult_b);
        wrong += !scl_right(result, frame->c, code.K) + !fscl_right(fresult_a, frame->c, code.K) +
                 !fscl_right(fresult_b, frame->c, code.K);

        int best_x = hps_m_scl_best(result, STUDY_RNTI);
        int best_a = hps_m_fscl_best(fresult_a, STUDY_RNTI);
        if (best_x < 0 || best_a < 0 || best_x != best_a || result->path[best_x].metric != 0 ||
            fresult_a->path[best_a].metric != 0.0 ||
            memcmp(result->path[best_x].bits, fresult_a->path[best_a].bits, (size_t)code.K))
          disagree++;

        hps_m_scl_decode_stop(frame->llr, &code.cons, code.A, &code.stop, result);
        stopped += !scl_right(result, frame->c, code.K);
        cases++;
      }
    }
  }
  check(wrong == 0, "clean frames decode right in bit-exact, (a) and (b) over %d frames (%d wrong)",
        cases, wrong);
  check(disagree == 0, "bit-exact and (a) pick the same path with metric 0 on clean frames (%d differences)",
        disagree);
  check(stopped == 0, "the reset stop table keeps every clean frame (%d lost)", stopped);
  free(frame);
  free(result);
  free(fresult_a);
  free(fresult_b);
}

/* Decoder (b) takes frozen subtrees whole. Under min-sum that must give the
   list of a decoder that takes every leaf on its own. */
static void check_rate0(void) {
  static const int codes[3][2] = {{57, 4}, {39, 16}, {100, 1}};
  static const double snr[3] = {-3.3, -10.4, 8.0};
  frame_t *frame = malloc(sizeof(frame_t));
  hps_m_fscl_result_t *merged = malloc(sizeof(*merged));
  hps_m_fscl_result_t *leaf = malloc(sizeof(*leaf));
  rng_t rng;
  rng_seed(&rng, 3);
  int differences = 0;
  int frames = 0;
  for (int t = 0; t < 3; t++) {
    code_t code;
    code_setup(&code, codes[t][0], codes[t][1]);
    for (int i = 0; i < 100; i++) {
      make_signal(&code, &rng, frame);
      channel(&code, 1, sigma_of(snr[t]), gain_for(sigma_of(snr[t]), NOISE_RMS), WANT_FLOAT, &rng,
              frame);
      hps_m_fscl_decode_b(frame->fllr, &code.cons, code.A, merged);
      hps_m_fscl_decode(frame->fllr, &code.cons, code.A, HPS_M_NODES_LEAF, 0, leaf);
      for (int l = 0; l < HPS_M_SCL_LIST; l++) {
        const hps_m_fscl_path_t *x = &merged->path[l];
        const hps_m_fscl_path_t *y = &leaf->path[l];
        if (x->failed != y->failed ||
            (!x->failed && (memcmp(x->bits, y->bits, (size_t)code.K) ||
                            fabs(x->metric - y->metric) > 1e-9 * (1.0 + fabs(y->metric))))) {
          differences++;
          break;
        }
      }
      frames++;
    }
  }
  check(differences == 0, "(b) with Rate-0 nodes keeps the bit-by-bit list on %d noisy frames (%d differ)",
        frames, differences);
  free(frame);
  free(merged);
  free(leaf);
}

typedef struct {
  int A;
  int al;
  double snr;
} pair_t;

/* FER 1e-2 points of decoder (b) found by the full study. */
static const pair_t pairs[2] = {{57, 4, -3.26}, {39, 16, -10.43}};

static void check_fer(void) {
  for (int p = 0; p < 2; p++) {
    code_t code;
    code_setup(&code, pairs[p].A, pairs[p].al);
    hps_m_stop_setup(hps_m_stop_reset, code.al, code.K, &code.stop);
    long frames = 4000;
    tally_t at = fer_run(&code, pairs[p].snr, NOISE_RMS, BIT(DEC_B) | BIT(DEC_X) | BIT(DEC_XS), 1,
                         frames);
    double b = rate(at.errors[DEC_B], frames);
    double x = rate(at.errors[DEC_X], frames);
    check(b >= 0.4e-2 && b <= 2.0e-2, "(A %d, AL %d) at %.2f dB: FER (b) %.4f within 0.004..0.02",
          code.A, code.al, pairs[p].snr, b);
    check(x <= 3.5e-2, "(A %d, AL %d) at %.2f dB: FER bit-exact %.4f at most 0.035", code.A,
          code.al, pairs[p].snr, x);
    check(at.lost_x <= 12, "(A %d, AL %d): the stop loses %ld of %ld frames (at most 12)", code.A,
          code.al, at.lost_x, frames);

    tally_t above = fer_run(&code, pairs[p].snr + 3.0, NOISE_RMS, BIT(DEC_B) | BIT(DEC_X), 1, 2000);
    check(above.errors[DEC_B] == 0 && above.errors[DEC_X] == 0,
          "(A %d, AL %d) 3 dB higher: no errors in 2000 frames (b %ld, bit-exact %ld)", code.A,
          code.al, above.errors[DEC_B], above.errors[DEC_X]);
    tally_t below = fer_run(&code, pairs[p].snr - 4.0, NOISE_RMS, BIT(DEC_B) | BIT(DEC_X), 1, 1000);
    check(rate(below.errors[DEC_B], 1000) > 0.3 && rate(below.errors[DEC_X], 1000) > 0.3,
          "(A %d, AL %d) 4 dB lower: FER above 0.3 (b %.3f, bit-exact %.3f)", code.A, code.al,
          rate(below.errors[DEC_B], 1000), rate(below.errors[DEC_X], 1000));

    tally_t noise = fer_run(&code, pairs[p].snr, NOISE_RMS, BIT(DEC_XS), 0, 2000);
    double fraction = noise.cycles[DEC_XS] / noise.frames / code.cost_fast[code.cons.N];
    check(fraction > 0.0 && fraction < 1.0 && noise.hits[DEC_XS] <= 2,
          "(A %d, AL %d) noise only: mean decode time %.3f of a full decode, %ld false hits",
          code.A, code.al, fraction, noise.hits[DEC_XS]);
  }
}

static void check_uci(void);

static int quick(void) {
  check_sorter();
  check_crc_order();
  check_clean();
  check_rate0();
  check_fer();
  check_uci();
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}

/* FULL STUDY */

static struct timespec study_start;

static double elapsed(void) {
  struct timespec now;
  clock_gettime(CLOCK_MONOTONIC, &now);
  return (now.tv_sec - study_start.tv_sec) + 1e-9 * (now.tv_nsec - study_start.tv_nsec);
}

static const char *mode_name(const code_t *code) {
  return code->cons.mode == HPS_M_MODE_REP     ? "rep"
         : code->cons.mode == HPS_M_MODE_PUNCT ? "punct"
                                               : "short";
}

static const double al_guess[HPS_M_STOP_AL_CODES] = {4.0, 0.0, -3.0, -7.0, -10.0};

/* Three codes per cell: the ends of the K bin and K = 81 or the middle. */
static int rep_list(int *A, int *al_code, int *bin) {
  static const int bin_k[HPS_M_STOP_K_BINS][2] = {{36, 63}, {64, 95}, {96, 127}, {128, 164}};
  int count = 0;
  for (int a = 0; a < HPS_M_STOP_AL_CODES; a++) {
    int E = HPS_M_LLRS_PER_CCE * al_list[a];
    for (int b = 0; b < HPS_M_STOP_K_BINS; b++) {
      int low = bin_k[b][0];
      int high = bin_k[b][1] < E ? bin_k[b][1] : E;
      if (low > high) continue;
      int ks[3] = {low, b == 1 ? 81 : (low + high) / 2, high};
      for (int i = 0; i < 3; i++) {
        if (i > 0 && ks[i] == ks[i - 1]) continue;
        A[count] = ks[i] - HPS_M_CRC_LEN;
        al_code[count] = a;
        bin[count] = b;
        count++;
      }
    }
  }
  return count;
}

typedef struct {
  long pair_frames;
  long search_final;
  long genie_frames;
  long noise_frames;
  long check_frames;
} sizes_t;

static void study_pairs(code_t *pair_code, const sizes_t *sizes) {
  printf("FER 1e-2 points of decoder (b)\n");
  for (int p = 0; p < 2; p++) {
    code_t *code = &pair_code[p];
    code_setup(code, pairs[p].A, pairs[p].al);
    find_snr(code, pairs[p].snr + 0.5, 2000, 10000, sizes->pair_frames);
    printf("  A %3d AL %2d K %3d N %3d %-5s  SNR %6.2f dB  FER (b) %.5f over %ld frames\n", code->A,
           code->al, code->K, code->cons.N, mode_name(code), code->snr, code->fer_b,
           sizes->pair_frames);
  }
  printf("  [%.0f s]\n\n", elapsed());

  static const double rms_list[] = {3, 4, 5, 6, 8, 10};
  long frames = sizes->pair_frames / 5;
  printf("Bit-exact FER against the quantizer scale, %ld frames per entry\n", frames);
  printf("  (noise rms in LLR units: quantizer as specified / I/Q clipped to 16 bits first)\n");
  for (int p = 0; p < 2; p++) {
    printf("  A %3d AL %2d at %.2f dB:", pair_code[p].A, pair_code[p].al, pair_code[p].snr);
    for (size_t r = 0; r < sizeof(rms_list) / sizeof(rms_list[0]); r++) {
      tally_t t = fer_run(&pair_code[p], pair_code[p].snr, rms_list[r], BIT(DEC_X) | BIT(DEC_W), 1,
                          frames);
      printf("  %.0f: %.4f/%.4f", rms_list[r], rate(t.errors[DEC_X], t.frames),
             rate(t.errors[DEC_W], t.frames));
    }
    printf("\n");
  }
  printf("  [%.0f s]\n\n", elapsed());
}

static void print_tables(const points_t *points,
                         uint16_t table[][HPS_M_STOP_K_BINS][HPS_M_STOP_POINTS]) {
  int mismatch = 0;
  for (int c = 0; c < HPS_M_STOP_POINTS; c++)
    if (points->sixteenths[c] != hps_m_stop_sixteenths[c]) mismatch++;
  for (int a = 0; a < HPS_M_STOP_AL_CODES; a++)
    for (int b = 0; b < HPS_M_STOP_K_BINS; b++)
      for (int c = 0; c < HPS_M_STOP_POINTS; c++)
        if (table[a][b][c] != hps_m_stop_reset[a][b][c]) mismatch++;

  printf("Stop table, bit-exact full metric, checkpoints at information bit (K * m) >> 4, m =");
  for (int c = 0; c < HPS_M_STOP_POINTS; c++) printf(" %d", points->sixteenths[c]);
  printf("\n  K bins: 36..63, 64..95, 96..127, 128..164\n");
  for (int a = 0; a < HPS_M_STOP_AL_CODES; a++) {
    printf("  AL %2d:", al_list[a]);
    for (int b = 0; b < HPS_M_STOP_K_BINS; b++) {
      printf("  {");
      for (int c = 0; c < HPS_M_STOP_POINTS; c++) {
        if (table[a][b][c] == HPS_M_STOP_OFF)
          printf("%s  off", c ? "," : "");
        else
          printf("%s %4u", c ? "," : "", table[a][b][c]);
      }
      printf(" }");
    }
    printf("\n");
  }
  if (mismatch)
    printf("Reset table in hps_m_scl.c DIFFERS from this derivation in %d entries\n\n", mismatch);
  else
    printf("Reset table in hps_m_scl.c matches this derivation\n\n");
}

static void study_noise(rep_t *reps, int rep_count, long frames) {
  printf("Noise-only decode time over a full decode (fast-node cost model), %ld frames per code\n",
         frames);
  printf("  %2s %3s %7s %4s | %6s %6s | %5s\n", "AL", "K", "SNR", "full", "stop", "none",
         "CRC");
  double worst = 0.0;
  double mean = 0.0;
  double mean_free = 0.0;
  long hits = 0;
  long total = 0;
  for (int r = 0; r < rep_count; r++) {
    code_t *code = &reps[r].code;
    tally_t t = fer_run(code, code->snr, NOISE_RMS, BIT(DEC_X) | BIT(DEC_XS), 0, frames);
    double full = code->cost_fast[code->cons.N];
    double fraction = t.cycles[DEC_XS] / t.frames / full;
    double fraction_free = t.cycles[DEC_X] / t.frames / full;
    int leaf = code->stop_leaf[first_unmasked_crc(code)];
    printf("  %2d %3d %7.2f %4.0f | %6.3f %6.3f | %5.3f\n", code->al, code->K, code->snr, full,
           fraction, fraction_free, code->cost_fast[leaf] / full);
    if (fraction > worst) worst = fraction;
    mean += fraction / rep_count;
    mean_free += fraction_free / rep_count;
    hits += t.hits[DEC_XS];
    total += t.frames;
  }
  printf("  bit-exact + stop: mean %.3f, worst %.3f; without the stop: mean %.3f\n", mean, worst,
         mean_free);
  printf("  false hits for the RNTI on noise, bit-exact + stop: %ld of %ld (%.2e)\n  [%.0f s]\n\n",
         hits, total, rate(hits, total), elapsed());
}

static void study_loss(rep_t *reps, int rep_count, long frames) {
  printf("Signal frames lost to the stop at each code's own FER 1e-2 point, %ld frames per code\n",
         frames);
  long lost = 0;
  long total = 0;
  double worst = 0.0;
  for (int r = 0; r < rep_count; r++) {
    code_t *code = &reps[r].code;
    tally_t t = fer_run(code, code->snr, NOISE_RMS, BIT(DEC_X) | BIT(DEC_XS), 1, frames);
    printf("  AL %2d K %3d: bit-exact FER %.4f, with the stop %.4f, lost %3ld\n", code->al, code->K,
           rate(t.errors[DEC_X], t.frames), rate(t.errors[DEC_XS], t.frames), t.lost_x);
    lost += t.lost_x;
    total += t.frames;
    if (rate(t.lost_x, t.frames) > worst) worst = rate(t.lost_x, t.frames);
  }
  printf("  lost overall %.5f, worst code %.5f\n  [%.0f s]\n\n", rate(lost, total), worst,
         elapsed());
}

static void study_pair_runs(code_t *pair_code, const points_t *points,
                            uint16_t table[][HPS_M_STOP_K_BINS][HPS_M_STOP_POINTS], long frames) {
  printf("The two pairs at the FER 1e-2 point of (b), %ld frames, one channel draw for all decoders\n",
         frames);
  for (int p = 0; p < 2; p++) {
    code_t *code = &pair_code[p];
    int al_code = hps_m_stop_al_code(code->al);
    int bin = hps_m_stop_k_bin(code->K);
    apply_stop(code, points, table[al_code][bin]);
    tally_t t = fer_run(code, code->snr, NOISE_RMS, BIT(DEC_COUNT) - 1, 1, frames);
    printf("  A %d AL %d at %.2f dB\n", code->A, code->al, code->snr);
    for (int k = 0; k < DEC_COUNT; k++)
      printf("    %-24s FER %.5f (%ld)\n", decoder_name[k], rate(t.errors[k], t.frames), t.errors[k]);
    printf("    lost to the stop: %ld\n", t.lost_x);

    tally_t noise = fer_run(code, code->snr, NOISE_RMS, BIT(DEC_B) | BIT(DEC_X) | BIT(DEC_XS), 0,
                            frames / 5);
    printf("    noise only, %ld frames: time with the stop %.3f, without %.3f\n", noise.frames,
           noise.cycles[DEC_XS] / noise.frames / code->cost_fast[code->cons.N],
           noise.cycles[DEC_X] / noise.frames / code->cost_fast[code->cons.N]);
    printf("    false hits on noise: (b) %ld, bit-exact %ld, bit-exact + stop %ld\n",
           noise.hits[DEC_B], noise.hits[DEC_X], noise.hits[DEC_XS]);
  }
  printf("  [%.0f s]\n\n", elapsed());
}

/* The pair codes with traces taken at the accuracy point and 1 to 3 dB above
   it, for tables set for a higher operating point. The noise-only frames
   keep the same noise rms in LLR units at every offset. */
#define OFFSETS 4

static rep_t *offset_reps(const code_t *pair_code, const sizes_t *sizes) {
  rep_t *reps = calloc(2 * OFFSETS, sizeof(rep_t));
  for (int p = 0; p < 2; p++)
    for (int offset = 0; offset < OFFSETS; offset++) {
      rep_t *rep = &reps[p * OFFSETS + offset];
      rep->code = pair_code[p];
      rep->code.snr = pair_code[p].snr + offset;
      build_rep(rep, sizes->genie_frames, sizes->noise_frames);
    }
  return reps;
}

static double offset_time(const rep_t *rep, const points_t *points) {
  uint16_t threshold[4];
  cell_thresholds(rep, 1, points, rep->cell_al, rep->cell_bin, threshold);
  return offline_fraction(rep, points, threshold);
}

/* The checkpoints are sixteenths fixed in the decoder, so one set serves the
   reset table and every table written later. Among the sets within 0.005 of
   the best estimate at the accuracy point, we take the one whose worse pair
   has the shortest noise-only time with tables set 3 dB above the accuracy
   point. */
static points_t choose_global(const rep_t *reps, int rep_count, const rep_t *above) {
  static const int reset_marks[HPS_M_STOP_POINTS] = {7, 12, 14};
  points_t all[560];
  double at_point[560];
  double at_three[560];
  int count = 0;
  double best_point = HUGE_VAL;
  for (int x = 0; x < 16; x++)
    for (int y = x + 1; y < 16; y++)
      for (int z = y + 1; z < 16; z++) {
        points_t *points = &all[count];
        points->count = HPS_M_STOP_POINTS;
        points->sixteenths[0] = x;
        points->sixteenths[1] = y;
        points->sixteenths[2] = z;
        at_point[count] = score_points(reps, rep_count, points);
        at_three[count] = fmax(offset_time(&above[OFFSETS - 1], points),
                               offset_time(&above[2 * OFFSETS - 1], points));
        if (at_point[count] < best_point) best_point = at_point[count];
        count++;
      }
  int chosen = -1;
  int best = -1;
  int reset = -1;
  for (int t = 0; t < count; t++) {
    if (at_point[t] == best_point && best < 0) best = t;
    if (at_point[t] <= best_point + 0.005 && (chosen < 0 || at_three[t] < at_three[chosen]))
      chosen = t;
    if (all[t].sixteenths[0] == reset_marks[0] && all[t].sixteenths[1] == reset_marks[1] &&
        all[t].sixteenths[2] == reset_marks[2])
      reset = t;
  }
  printf("Checkpoint sets, offline noise-only time: mean over all codes at the accuracy point,\n"
         "then the pairs with tables set for +0 to +3 dB\n");
  const int rows[3] = {best, chosen, reset};
  const char *names[3] = {"best at the accuracy point", "chosen", "m 7, 12, 14"};
  for (int r = 0; r < 3; r++) {
    int t = rows[r];
    printf("  %-28s m = %2d %2d %2d: %.3f |", names[r], all[t].sixteenths[0], all[t].sixteenths[1],
           all[t].sixteenths[2], at_point[t]);
    for (int i = 0; i < 2 * OFFSETS; i++) printf(" %.3f", offset_time(&above[i], &all[t]));
    printf("\n");
  }
  printf("\n");
  return all[chosen];
}

/* Tables set for an operating point above the accuracy SNR with the chosen
   checkpoints, each pair on its own, checked by decoding at that point and
   at the accuracy point. */
static void study_offset(const rep_t *above, const points_t *points, long frames) {
  printf("Stop set for a higher operating SNR, checkpoints m = %d %d %d, %ld frames per run\n",
         points->sixteenths[0], points->sixteenths[1], points->sixteenths[2], frames);
  printf("  %-12s %7s %-16s %-7s %-18s %s\n", "code", "dB", "thresholds", "noise",
         "FER / lost there", "FER / lost at the accuracy point");
  for (int p = 0; p < 2; p++)
    for (int offset = 0; offset < OFFSETS; offset++) {
      const rep_t *rep = &above[p * OFFSETS + offset];
      code_t *code = calloc(1, sizeof(code_t));
      *code = rep->code;
      uint16_t threshold[4];
      cell_thresholds(rep, 1, points, rep->cell_al, rep->cell_bin, threshold);
      apply_stop(code, points, threshold);
      tally_t noise = fer_run(code, code->snr, NOISE_RMS, BIT(DEC_XS), 0, frames);
      tally_t signal = fer_run(code, code->snr, NOISE_RMS, BIT(DEC_X) | BIT(DEC_XS), 1, frames);
      double accuracy_snr = above[p * OFFSETS].code.snr;
      tally_t at_point = fer_run(code, accuracy_snr, NOISE_RMS, BIT(DEC_X) | BIT(DEC_XS), 1, frames);
      char name[32];
      char limits[40];
      snprintf(name, sizeof(name), "A %d AL %d", code->A, code->al);
      snprintf(limits, sizeof(limits), "%u %u %u", threshold[0], threshold[1], threshold[2]);
      printf("  %-12s %+7.2f %-16s %-7.3f %.5f / %-8ld %.5f / %ld\n", name, code->snr, limits,
             noise.cycles[DEC_XS] / noise.frames / code->cost_fast[code->cons.N],
             rate(signal.errors[DEC_XS], signal.frames), signal.lost_x,
             rate(at_point.errors[DEC_XS], at_point.frames), at_point.lost_x);
      free(code);
    }
  printf("  [%.0f s]\n\n", elapsed());
}

static void study_saturation(const rep_t *reps, int rep_count, long frames) {
  const code_t *code = NULL;
  for (int r = 0; r < rep_count; r++)
    if (reps[r].code.al == 16 && reps[r].code.K == 81) code = &reps[r].code;
  if (!code) return;
  printf("Metric saturation, AL 16 K 81 at %.2f dB, %ld frames, no stop\n", code->snr, frames);
  static const double rms_check[] = {NOISE_RMS, 10.0};
  for (int i = 0; i < 2; i++) {
    tally_t t = fer_run(code, code->snr, rms_check[i], BIT(DEC_X), 1, frames);
    printf("  noise rms %4.1f: FER %.4f, best full metric above 1023 in %ld frames (%.4f), "
           "largest %ld, decoded frames with a clipped path metric %ld of %ld\n",
           rms_check[i], rate(t.errors[DEC_X], t.frames), t.best_over, rate(t.best_over, t.frames),
           t.best_max, t.saturated_ok, t.ok_x);
  }
  printf("  [%.0f s]\n\n", elapsed());
}

static int compare_u16_asc(const void *a, const void *b) {
  return (int)*(const uint16_t *)a - (int)*(const uint16_t *)b;
}

/* Correct-path metric on signal frames against the list's best metric on
   noise-only frames, at the pair's accuracy point. */
static void study_separation(const code_t *pair_code, long frames) {
  printf("Correct-path metric on signal frames against the list's best metric on noise, %ld frames each\n",
         frames);
  printf("  (bit-exact full metric at the node of information bit (K * m) >> 4; signal over the frames the list decodes)\n");
  uint16_t *values = malloc(sizeof(uint16_t) * (size_t)frames);
  uint16_t *noise_values = malloc(sizeof(uint16_t) * (size_t)frames);
  for (int p = 0; p < 2; p++) {
    const code_t *code = &pair_code[p];
    trace_job_t signal = trace_run(code, code->snr, 1, frames, 0);
    trace_job_t noise = trace_run(code, code->snr, 0, frames, 0);
    printf("  A %d AL %d at %.2f dB, first unmasked CRC bit is information bit %d\n", code->A,
           code->al, code->snr, first_unmasked_crc(code));
    printf("    %2s %4s | signal %5s %6s | noise %6s %6s %5s | noise above the signal 99.9%%\n", "m",
           "bit", "mean", "99.9%", "10%", "50%", "ended");
    for (int m = 0; m <= 16; m += 2) {
      long count = 0;
      long ended = 0;
      double signal_sum = 0.0;
      for (long i = 0; i < frames; i++) {
        if (signal.right[i]) {
          values[count++] = signal.trace[i * SIXTEENTHS + m];
          signal_sum += signal.trace[i * SIXTEENTHS + m];
        }
        noise_values[i] = noise.trace[i * SIXTEENTHS + m];
        ended += noise_values[i] == HPS_M_SCL_FULL_MAX;
      }
      qsort(values, (size_t)count, sizeof(uint16_t), compare_u16_asc);
      qsort(noise_values, (size_t)frames, sizeof(uint16_t), compare_u16_asc);
      uint16_t limit = values[(long)(0.999 * (count - 1))];
      long above = 0;
      for (long i = 0; i < frames; i++) above += noise_values[i] > limit;
      printf("    %2d %4d | %12.1f %6u | %12u %6u %5.3f | %.3f\n", m, sixteenth_index(code, m),
             signal_sum / count, limit, noise_values[frames / 10], noise_values[frames / 2],
             rate(ended, frames), rate(above, frames));
    }
    trace_free(&signal);
    trace_free(&noise);
  }
  free(values);
  free(noise_values);
  printf("  [%.0f s]\n\n", elapsed());
}

static void study_cycles(void) {
  printf("Full decode cycles of the cost model at N = 512 (AL 4)\n ");
  for (int K = 36; K <= 164; K += 16) {
    code_t code;
    code_setup(&code, K - HPS_M_CRC_LEN, 4);
    printf(" K %3d: %4d/%-4d", K, code.cost_base[code.cons.N], code.cost_fast[code.cons.N]);
  }
  printf("  (Rate-0 and single bits / with Rate-1, REP and SPC)\n\n");
}

static int full(const sizes_t *sizes) {
  clock_gettime(CLOCK_MONOTONIC, &study_start);
  printf("Decoder study: %d threads, seed 0x%016llx\n", thread_count, (unsigned long long)STUDY_SEED);
  printf("GAIN = round(%.1f * 65536 / sigma), sigma = 8192 * 10^(-SNR/20), noise rms %.1f LLR units\n",
         NOISE_RMS, NOISE_RMS);
  printf("Stop budget %.1e of signal frames per cell, split evenly over %d checkpoints\n\n",
         STOP_BUDGET, HPS_M_STOP_POINTS);
  study_cycles();

  code_t pair_code[2];
  study_pairs(pair_code, sizes);

  int rep_A[64];
  int rep_al[64];
  int rep_bin[64];
  int rep_count = rep_list(rep_A, rep_al, rep_bin);
  rep_t *reps = calloc((size_t)rep_count, sizeof(rep_t));
  printf("Codes per (AL, K bin) cell: FER 1e-2 point of (b) over %ld frames, %ld signal frames with\n"
         "the correct path's metric, %ld noise-only frames with the list's best metric\n",
         sizes->search_final, sizes->genie_frames, sizes->noise_frames);
  for (int r = 0; r < rep_count; r++) {
    rep_t *rep = &reps[r];
    code_setup(&rep->code, rep_A[r], al_list[rep_al[r]]);
    rep->cell_al = rep_al[r];
    rep->cell_bin = rep_bin[r];
    find_snr(&rep->code, al_guess[rep_al[r]] + (rep->code.K - 60) / 25.0, 1000, 3000,
             sizes->search_final);
    build_rep(rep, sizes->genie_frames, sizes->noise_frames);
    printf("  AL %2d K %3d bin %d N %3d %-5s SNR %6.2f FER (b) %.4f bit-exact %.4f  correct-path metric: 99.9%% %5u end [%.0f s]\n",
           rep->code.al, rep->code.K, rep->cell_bin, rep->code.cons.N, mode_name(&rep->code),
           rep->code.snr, rep->code.fer_b, rep->fer_x,
           rep->tail[16][allowed_frames(rep, 1e-3)], elapsed());
    fflush(stdout);
  }
  printf("\n");

  for (int count = 1; count <= 4; count++) {
    points_t candidate;
    double score = choose_points(reps, rep_count, count, &candidate);
    printf("Best %d checkpoint(s) at the accuracy point, offline estimate: m =", count);
    for (int c = 0; c < count; c++) printf(" %d", candidate.sixteenths[c]);
    printf(", mean noise-only time %.3f\n", score);
  }
  printf("\n");

  rep_t *above = offset_reps(pair_code, sizes);
  for (int i = 0; i < 2 * OFFSETS; i++) {
    above[i].cell_al = hps_m_stop_al_code(above[i].code.al);
    above[i].cell_bin = hps_m_stop_k_bin(above[i].code.K);
  }
  points_t points = choose_global(reps, rep_count, above);
  printf("  [%.0f s]\n\n", elapsed());

  uint16_t table[HPS_M_STOP_AL_CODES][HPS_M_STOP_K_BINS][HPS_M_STOP_POINTS];
  for (int a = 0; a < HPS_M_STOP_AL_CODES; a++)
    for (int b = 0; b < HPS_M_STOP_K_BINS; b++)
      cell_thresholds(reps, rep_count, &points, a, b, table[a][b]);
  print_tables(&points, table);
  for (int r = 0; r < rep_count; r++)
    apply_stop(&reps[r].code, &points, table[reps[r].cell_al][reps[r].cell_bin]);

  study_noise(reps, rep_count, sizes->check_frames);
  study_loss(reps, rep_count, sizes->check_frames);
  study_pair_runs(pair_code, &points, table, sizes->pair_frames);
  study_offset(above, &points, sizes->check_frames);
  study_saturation(reps, rep_count, sizes->pair_frames / 2);
  study_separation(pair_code, sizes->genie_frames / 2);
  printf("Study done in %.0f s\n", elapsed());

  for (int i = 0; i < 2 * OFFSETS; i++) trace_free(&above[i].noise);
  free(above);
  for (int r = 0; r < rep_count; r++) trace_free(&reps[r].noise);
  free(reps);
  return 0;
}

/* OTHER STOP RULES */

/* One code at one SNR: signal metrics sorted per position over the frames the
   list decodes, and the noise traces. */
typedef struct {
  const code_t *code;
  int width;
  long signal_frames;
  long right;
  uint16_t *sorted;
  trace_job_t signal;
  trace_job_t noise;
  int stop_leaf[HPS_M_K_MAX + 1];
} bench_t;

static void bench_build(bench_t *bench, const code_t *code, double snr, long signal_frames,
                        long noise_frames) {
  memset(bench, 0, sizeof(*bench));
  bench->code = code;
  bench->width = code->K + 1;
  bench->signal = trace_run(code, snr, 1, signal_frames, code->K + 1);
  bench->noise = trace_run(code, snr, 0, noise_frames, code->K + 1);
  bench->signal_frames = signal_frames;
  for (long i = 0; i < signal_frames; i++) bench->right += bench->signal.right[i];
  bench->sorted = malloc(sizeof(uint16_t) * (size_t)bench->width * (size_t)(bench->right + 1));
  for (int j = 0; j < bench->width; j++) {
    uint16_t *column = &bench->sorted[(size_t)j * (size_t)(bench->right + 1)];
    long count = 0;
    for (long i = 0; i < signal_frames; i++)
      if (bench->signal.right[i]) column[count++] = bench->signal.trace[i * bench->width + j];
    column[count] = 0;
    qsort(column, (size_t)count, sizeof(uint16_t), compare_u16_desc);
  }
  for (int j = 0; j < bench->width; j++) bench->stop_leaf[j] = code->stop_leaf[j];
}

static void bench_free(bench_t *bench) {
  free(bench->sorted);
  trace_free(&bench->signal);
  trace_free(&bench->noise);
}

static uint16_t bench_threshold(const bench_t *bench, int position, double share) {
  long allowed = (long)floor(share * bench->signal_frames);
  if (allowed >= bench->right) return 0;
  return bench->sorted[(size_t)position * (size_t)(bench->right + 1) + (size_t)allowed];
}

typedef struct {
  int count;
  int position[HPS_M_STOP_POINTS];
  uint16_t threshold[HPS_M_STOP_POINTS];
  double time;
  double lost;
} rule_t;

static double bench_time(const bench_t *bench, const rule_t *rule) {
  const code_t *code = bench->code;
  double sum = 0.0;
  for (long i = 0; i < bench->noise.frames; i++) {
    const uint16_t *trace = &bench->noise.trace[i * bench->width];
    int leaves = bench->noise.leaves[i];
    for (int c = 0; c < rule->count; c++)
      if (trace[rule->position[c]] > rule->threshold[c]) {
        if (bench->stop_leaf[rule->position[c]] < leaves) leaves = bench->stop_leaf[rule->position[c]];
        break;
      }
    sum += code->cost_fast[leaves];
  }
  return sum / bench->noise.frames / code->cost_fast[code->cons.N];
}

static double bench_lost(const bench_t *bench, const rule_t *rule) {
  long lost = 0;
  for (long i = 0; i < bench->signal_frames; i++) {
    if (!bench->signal.right[i]) continue;
    const uint16_t *trace = &bench->signal.trace[i * bench->width];
    for (int c = 0; c < rule->count; c++)
      if (trace[rule->position[c]] > rule->threshold[c]) {
        lost++;
        break;
      }
  }
  return rate(lost, bench->signal_frames);
}

/* Shares of the loss budget per checkpoint, tried for every placement. */
static const double budget_split[][HPS_M_STOP_POINTS] = {
    {1.0 / 3, 1.0 / 3, 1.0 / 3}, {0.1, 0.1, 0.8}, {0.1, 0.8, 0.1}, {0.8, 0.1, 0.1},
    {0.2, 0.3, 0.5},            {0.5, 0.3, 0.2}, {0.0, 0.5, 0.5}, {0.0, 0.0, 1.0}};
#define SPLITS ((int)(sizeof(budget_split) / sizeof(budget_split[0])))

/* Best three checkpoints among the given positions for one code and budget. */
static rule_t bench_search(const bench_t *bench, const int *positions, int count, double budget) {
  rule_t best = {0, {0}, {0}, HUGE_VAL, 0.0};
  rule_t rule = {HPS_M_STOP_POINTS, {0}, {0}, 0.0, 0.0};
  for (int x = 0; x < count; x++)
    for (int y = x + 1; y < count; y++)
      for (int z = y + 1; z < count; z++) {
        rule.position[0] = positions[x];
        rule.position[1] = positions[y];
        rule.position[2] = positions[z];
        for (int s = 0; s < SPLITS; s++) {
          for (int c = 0; c < HPS_M_STOP_POINTS; c++)
            rule.threshold[c] = bench_threshold(bench, rule.position[c], budget * budget_split[s][c]);
          rule.time = bench_time(bench, &rule);
          if (rule.time < best.time) best = rule;
        }
      }
  if (best.count) best.lost = bench_lost(bench, &best);
  return best;
}

static rule_t sixteenths_rule(const bench_t *bench, const int *sixteenths, double budget) {
  rule_t rule = {HPS_M_STOP_POINTS, {0}, {0}, 0.0, 0.0};
  for (int c = 0; c < HPS_M_STOP_POINTS; c++) {
    rule.position[c] = sixteenth_index(bench->code, sixteenths[c]);
    rule.threshold[c] = bench_threshold(bench, rule.position[c], budget / HPS_M_STOP_POINTS);
  }
  rule.time = bench_time(bench, &rule);
  rule.lost = bench_lost(bench, &rule);
  return rule;
}

/* Decodes fresh frames with the rule to confirm the offline estimate. */
static void confirm_rule(code_t *code, double snr, const rule_t *rule, long frames, double *time,
                         double *fer, long *lost) {
  code->stop.count = rule->count;
  for (int c = 0; c < rule->count; c++) {
    code->stop.after[c] = (uint16_t)rule->position[c];
    code->stop.threshold[c] = rule->threshold[c];
  }
  tally_t noise = fer_run(code, snr, NOISE_RMS, BIT(DEC_XS), 0, frames / 5);
  tally_t signal = fer_run(code, snr, NOISE_RMS, BIT(DEC_X) | BIT(DEC_XS), 1, frames);
  *time = noise.cycles[DEC_XS] / noise.frames / code->cost_fast[code->cons.N];
  *fer = rate(signal.errors[DEC_XS], signal.frames);
  *lost = signal.lost_x;
}

static void print_rule(const char *name, const code_t *code, const rule_t *rule) {
  printf("    %-34s j =", name);
  for (int c = 0; c < rule->count; c++) printf(" %3d", rule->position[c]);
  printf("  (m ~");
  for (int c = 0; c < rule->count; c++) printf(" %4.1f", 16.0 * rule->position[c] / code->K);
  printf(")  thresholds");
  for (int c = 0; c < rule->count; c++) printf(" %5u", rule->threshold[c]);
  printf("  time %.3f  lost %.5f\n", rule->time, rule->lost);
}

static void explore(long signal_frames, long noise_frames, long confirm_frames) {
  clock_gettime(CLOCK_MONOTONIC, &study_start);
  printf("Other stop rules at the two pairs: %ld signal frames (correct-path metric), %ld noise\n"
         "frames (free list), decode time in fast-node cost-model cycles\n\n",
         signal_frames, noise_frames);
  int reset_marks[HPS_M_STOP_POINTS];
  for (int c = 0; c < HPS_M_STOP_POINTS; c++) reset_marks[c] = hps_m_stop_sixteenths[c];
  for (int p = 0; p < 2; p++) {
    code_t *code = calloc(1, sizeof(code_t));
    code_setup(code, pairs[p].A, pairs[p].al);
    bench_t bench;
    bench_build(&bench, code, pairs[p].snr, signal_frames, noise_frames);
    double fer_x = rate(signal_frames - bench.right, signal_frames);
    double margin = 1.1e-2 - fer_x;
    int crc_after[HPS_M_CRC_UNMASKED];
    uint8_t pattern[HPS_M_K_MAX];
    hps_m_crc_il_pattern(code->K, pattern);
    int crc_count = 0;
    for (int j = 0; j < code->K; j++)
      if (pattern[j] >= code->A && pattern[j] < code->A + HPS_M_CRC_UNMASKED) crc_after[crc_count++] = j + 1;
    int sixteenth_positions[16];
    for (int m = 0; m < 16; m++) sixteenth_positions[m] = sixteenth_index(code, m);
    int any_positions[HPS_M_K_MAX];
    for (int j = 0; j < code->K; j++) any_positions[j] = j;
    double noise_free = 0.0;
    for (long i = 0; i < bench.noise.frames; i++) noise_free += code->cost_fast[bench.noise.leaves[i]];
    noise_free /= bench.noise.frames * (double)code->cost_fast[code->cons.N];

    printf("  A %d AL %d at %.2f dB: bit-exact FER %.5f, margin to 1.1e-2 %.5f, noise time without the stop %.3f\n",
           code->A, code->al, pairs[p].snr, fer_x, margin, noise_free);
    printf("    unmasked CRC bits decided before information bits");
    for (int c = 0; c < crc_count; c++) printf(" %d", crc_after[c]);
    printf(" of %d\n", code->K);

    /* the study's budget, the margin to the model target and the margin to
       the RTL target of 1.5e-2 */
    double budgets[3] = {STOP_BUDGET, margin > STOP_BUDGET ? margin : STOP_BUDGET,
                         1.5e-2 - fer_x};
    for (int b = 0; b < 3; b++) {
      printf("   budget %.5f\n", budgets[b]);
      rule_t rules[4];
      rules[0] = sixteenths_rule(&bench, reset_marks, budgets[b]);
      rules[1] = bench_search(&bench, sixteenth_positions, 16, budgets[b]);
      rules[2] = bench_search(&bench, crc_after, crc_count, budgets[b]);
      rules[3] = bench_search(&bench, any_positions, code->K, budgets[b]);
      static const char *names[4] = {"reset sixteenths, equal shares", "best sixteenths and shares",
                                     "right after unmasked CRC bits", "anywhere"};
      for (int r = 0; r < 4; r++) {
        print_rule(names[r], code, &rules[r]);
        double time;
        double fer;
        long lost;
        confirm_rule(code, pairs[p].snr, &rules[r], confirm_frames, &time, &fer, &lost);
        printf("      decoded with the stop: noise time %.3f, FER %.5f, lost %ld of %ld\n", time, fer,
               lost, confirm_frames);
      }
    }
    bench_free(&bench);
    free(code);
    printf("  [%.0f s]\n\n", elapsed());
  }
}

/* UCI PAIRS */

#define UCI_CHUNK 50

typedef struct {
  int A;
  int E;
  double start;  /* first SNR of the search */
  double snr;    /* FER 1e-2 point of the floating-point model found by the full study */
} uci_pair_t;

static const uci_pair_t uci_pairs[2] = {{19, 320, -5.0, -6.68}, {1013, 1728, 3.0, 3.02}};

typedef struct {
  hps_m_uci_t sizes;  /* W = 0, coded fields unused */
  double snr;
  double fer;
} uci_code_t;

static int uci_code_setup(uci_code_t *code, int A, int E) {
  memset(code, 0, sizeof(*code));
  if (hps_m_uci_sizes(A, E, 0, &code->sizes) != HPS_M_UCI_VALID) return -1;
  code->sizes.n_rnti = STUDY_N_RNTI;
  code->sizes.n_id = STUDY_N_ID;
  code->sizes.c_init = hps_m_uci_c_init(STUDY_N_RNTI, STUDY_N_ID);
  return 0;
}

typedef struct {
  uint8_t payload[HPS_M_UCI_A_MAX];
  hps_m_uci_t job;
  int32_t v[HPS_M_UCI_E_MAX];
  int8_t bank[HPS_M_BANK_LLRS];
  double channel[HPS_M_UCI_E_MAX];
  int8_t llr[HPS_M_UCI_N_MAX];
  double fllr[HPS_M_UCI_N_MAX];
  hps_m_scl_uci_result_t result;
  hps_m_fscl_uci_result_t fresult;
} uci_frame_t;

enum { UCI_FLOAT, UCI_EXACT, UCI_DECODERS };
static const char *uci_decoder_name[UCI_DECODERS] = {"float", "bit-exact"};

typedef struct {
  long jobs;
  long blocks;
  long errors[UCI_DECODERS];      /* jobs with a failed CRC or a wrong payload */
  long false_pass[UCI_DECODERS];  /* blocks whose CRC passed with a wrong payload */
  long saturated;                 /* bit-exact blocks with a clipped metric difference */
  long cycles_max;
} uci_tally_t;

typedef struct {
  const uci_code_t *code;
  double snr;
  double rms;
  int noise_off;
  unsigned decoders;
  long jobs;
  uci_tally_t *tally;
} uci_run_t;

/* The filler bit is dropped from the report, so it is not compared. */
static int uci_block_right(const hps_m_uci_t *job, int block, const uint8_t *bits) {
  int first = block == 0 ? job->filler : 0;
  int part = (job->A + job->filler) / job->C;
  return memcmp(bits + first, job->c[block] + first, (size_t)(part - first)) == 0;
}

/* The channel unit's generators run from a state drawn from the chunk's
   stream, so every chunk sees its own noise whatever the thread. */
static void uci_chan_seed(hps_m_chan_t *chan, rng_t *rng) {
  for (int i = 0; i < 4; i++) {
    chan->a[i] = (uint32_t)(rng_next(rng) >> 32);
    chan->b[i] = (uint32_t)(rng_next(rng) >> 32);
  }
  chan->draws = 0;
}

static void uci_payload(const uci_code_t *code, rng_t *rng, uint8_t *payload) {
  for (int i = 0; i < code->sizes.A; i++) payload[i] = (uint8_t)(rng_next(rng) >> 63);
}

static void uci_chunk(void *context, long chunk, rng_t *rng) {
  uci_run_t *run = context;
  const hps_m_uci_t *sizes = &run->code->sizes;
  uci_tally_t *tally = &run->tally[chunk];
  memset(tally, 0, sizeof(*tally));
  uci_frame_t *frame = malloc(sizeof(*frame));
  hps_m_chan_t chan;
  uci_chan_seed(&chan, rng);
  int centi = (int)lround(run->snr * 100.0);
  double sigma = sigma_of(centi / 100.0);
  uint16_t gain = gain_for(sigma, run->rms);
  double scale = 2.0 * HPS_M_SYMBOL_AMPLITUDE / (sigma * sigma);
  long first = chunk * UCI_CHUNK;
  long last = first + UCI_CHUNK < run->jobs ? first + UCI_CHUNK : run->jobs;

  for (long i = first; i < last; i++) {
    uci_payload(run->code, rng, frame->payload);
    hps_m_encode_uci(frame->payload, sizes->A, sizes->E, 0, sizes->n_rnti, sizes->n_id, &frame->job);
    hps_m_chan_job(&chan, frame->job.iq, sizes->E, centi, run->noise_off, NULL, frame->v);
    for (int k = 0; k < sizes->E; k++) {
      frame->bank[k] = hps_m_quantize(frame->v[k], gain);
      frame->channel[k] = scale * frame->v[k];
    }

    int wrong[UCI_DECODERS] = {0};
    for (int block = 0; block < sizes->C; block++) {
      if (run->decoders & BIT(UCI_FLOAT)) {
        hps_m_frate_recover_uci(frame->channel, &frame->job, block, frame->fllr);
        hps_m_fscl_decode_uci(frame->fllr, &sizes->cons, sizes->L, &frame->fresult);
        int right = uci_block_right(&frame->job, block, frame->fresult.bits);
        wrong[UCI_FLOAT] |= !frame->fresult.pass || !right;
        tally->false_pass[UCI_FLOAT] += frame->fresult.pass && !right;
      }
      if (run->decoders & BIT(UCI_EXACT)) {
        hps_m_uci_rate_recover(frame->bank, &frame->job, block, frame->llr);
        hps_m_scl_decode_uci(frame->llr, &sizes->cons, sizes->L, &frame->result);
        int right = uci_block_right(&frame->job, block, frame->result.bits);
        wrong[UCI_EXACT] |= !frame->result.pass || !right;
        tally->false_pass[UCI_EXACT] += frame->result.pass && !right;
        tally->saturated += frame->result.saturations > 0;
        if (frame->result.cycles > tally->cycles_max) tally->cycles_max = frame->result.cycles;
      }
    }
    for (int d = 0; d < UCI_DECODERS; d++) tally->errors[d] += wrong[d];
    tally->blocks += sizes->C;
    tally->jobs++;
  }
  free(frame);
}

static uci_tally_t uci_run_scaled(const uci_code_t *code, double snr, double rms, int noise_off,
                                  unsigned decoders, long jobs) {
  long chunks = (jobs + UCI_CHUNK - 1) / UCI_CHUNK;
  uci_run_t run = {code, snr, rms, noise_off, decoders, jobs,
                   calloc((size_t)chunks, sizeof(uci_tally_t))};
  run_pool(uci_chunk, &run, chunks);
  uci_tally_t total;
  memset(&total, 0, sizeof(total));
  for (long c = 0; c < chunks; c++) {
    const uci_tally_t *part = &run.tally[c];
    total.jobs += part->jobs;
    total.blocks += part->blocks;
    for (int d = 0; d < UCI_DECODERS; d++) {
      total.errors[d] += part->errors[d];
      total.false_pass[d] += part->false_pass[d];
    }
    total.saturated += part->saturated;
    if (part->cycles_max > total.cycles_max) total.cycles_max = part->cycles_max;
  }
  free(run.tally);
  return total;
}

static uci_tally_t uci_run(const uci_code_t *code, double snr, int noise_off, unsigned decoders,
                           long jobs) {
  return uci_run_scaled(code, snr, UCI_NOISE_RMS, noise_off, decoders, jobs);
}

static double uci_fer_float(const void *code, double snr, long jobs) {
  uci_tally_t tally = uci_run(code, snr, 0, BIT(UCI_FLOAT), jobs);
  printf("    %6.2f dB: float FER %.5f over %ld jobs\n", snr, rate(tally.errors[UCI_FLOAT], jobs),
         jobs);
  fflush(stdout);
  return rate(tally.errors[UCI_FLOAT], tally.jobs);
}

/* BINOMIAL INTERVALS */

static double binomial_at_most(long k, long n, double p) {
  if (p <= 0.0) return 1.0;
  if (p >= 1.0) return k >= n ? 1.0 : 0.0;
  double sum = 0.0;
  double log_p = log(p);
  double log_q = log1p(-p);
  for (long i = 0; i <= k; i++)
    sum += exp(lgamma(n + 1.0) - lgamma(i + 1.0) - lgamma(n - i + 1.0) + i * log_p + (n - i) * log_q);
  return sum;
}

/* Clopper-Pearson interval at 95% */
static void binomial_interval(long k, long n, double *low, double *high) {
  *low = 0.0;
  *high = 1.0;
  if (k > 0) {
    double a = 0.0, b = (double)k / n;
    for (int step = 0; step < 60; step++) {
      double p = 0.5 * (a + b);
      if (1.0 - binomial_at_most(k - 1, n, p) < 0.025) a = p;
      else b = p;
    }
    *low = 0.5 * (a + b);
  }
  if (k < n) {
    double a = (double)k / n, b = 1.0;
    for (int step = 0; step < 60; step++) {
      double p = 0.5 * (a + b);
      if (binomial_at_most(k, n, p) > 0.025) a = p;
      else b = p;
    }
    *high = 0.5 * (a + b);
  }
}

static void print_rate(const char *name, long count, long trials) {
  double low, high;
  binomial_interval(count, trials, &low, &high);
  printf("    %-34s %.3e (%ld of %ld), 95%% interval %.3e to %.3e\n", name, rate(count, trials), count,
         trials, low, high);
}

/* UCI STUDY */

static const char *uci_mode_name(const hps_m_ucons_t *cons) {
  return cons->mode == HPS_M_MODE_REP     ? "repetition"
         : cons->mode == HPS_M_MODE_PUNCT ? "puncturing"
                                          : "shortening";
}

static void uci_describe(const uci_code_t *code) {
  const hps_m_uci_t *sizes = &code->sizes;
  printf("  A %d E %d: %d block(s), filler %d, K_r %d, E_r %d, N %d, %s, CRC%d, n_PC %d, n_PC^wm %d\n",
         sizes->A, sizes->E, sizes->C, sizes->filler, sizes->K, sizes->E_r, sizes->cons.N,
         uci_mode_name(&sizes->cons), sizes->L, sizes->cons.n_pc, sizes->cons.n_pc_wm);
}

static int uci_study(long final_jobs) {
  clock_gettime(CLOCK_MONOTONIC, &study_start);
  printf("UCI decoder study: %d threads, seed 0x%016llx, L = %d\n", thread_count,
         (unsigned long long)STUDY_SEED, HPS_M_SCL_LIST);
  printf("QPSK with the channel unit's noise at sigma = 8192 * 10^(-SNR/20), SNR in 0.01 dB,\n"
         "GAIN = round(%.1f * 65536 / sigma), UCI_RNTI 0x%04X, UCI_NID %d\n\n", UCI_NOISE_RMS,
         STUDY_N_RNTI, STUDY_N_ID);

  uci_code_t *codes = calloc(2, sizeof(uci_code_t));
  printf("Pairs\n");
  for (int p = 0; p < 2; p++) {
    uci_code_setup(&codes[p], uci_pairs[p].A, uci_pairs[p].E);
    uci_describe(&codes[p]);
  }
  printf("\n");

  printf("FER 1e-2 points of the floating-point model, %ld jobs at the last point\n", final_jobs);
  for (int p = 0; p < 2; p++) {
    uci_code_t *code = &codes[p];
    printf("  A %d E %d\n", code->sizes.A, code->sizes.E);
    search_snr(uci_fer_float, code, uci_pairs[p].start, 1000, 10000, final_jobs, &code->snr,
               &code->fer);
    long errors = lround(code->fer * final_jobs);
    printf("  A %d E %d: SNR %.2f dB\n", code->sizes.A, code->sizes.E, code->snr);
    print_rate("float FER", errors, final_jobs);
    printf("  [%.0f s]\n", elapsed());
  }
  printf("\n");

  printf("Both models at that point, %ld fresh jobs, one channel draw for both\n", final_jobs);
  for (int p = 0; p < 2; p++) {
    uci_code_t *code = &codes[p];
    uci_tally_t t = uci_run(code, code->snr, 0, BIT(UCI_FLOAT) | BIT(UCI_EXACT), final_jobs);
    printf("  A %d E %d at %.2f dB\n", code->sizes.A, code->sizes.E, code->snr);
    for (int d = 0; d < UCI_DECODERS; d++) {
      char name[64];
      snprintf(name, sizeof name, "%s FER", uci_decoder_name[d]);
      print_rate(name, t.errors[d], t.jobs);
    }
    for (int d = 0; d < UCI_DECODERS; d++) {
      char name[64];
      snprintf(name, sizeof name, "%s CRC%d pass, wrong payload", uci_decoder_name[d], code->sizes.L);
      print_rate(name, t.false_pass[d], t.blocks);
    }
    printf("    bit-exact blocks with a clipped metric difference %ld of %ld, longest decode %ld cycles\n",
           t.saturated, t.blocks, t.cycles_max);
    printf("  [%.0f s]\n", elapsed());
  }
  printf("\n");

  printf("UCI study done in %.0f s\n", elapsed());
  free(codes);
  return 0;
}

/* UCI LLR SCALE */

static const double uci_scale_list[] = {4, 6, 8, 10, 12, 16};
#define UCI_SCALES ((int)(sizeof(uci_scale_list) / sizeof(uci_scale_list[0])))

typedef struct {
  long jobs;
  long float_errors;
  long errors[UCI_SCALES];
  long exact_only[UCI_SCALES];  /* jobs the floating-point model decodes right */
  long float_only[UCI_SCALES];
  long saturated[UCI_SCALES];
} uci_scale_tally_t;

typedef struct {
  const uci_code_t *code;
  double snr;
  long jobs;
  uci_scale_tally_t *tally;
} uci_scale_run_t;

/* One channel draw per job, decoded by the floating-point model and by the
   bit-exact model at every quantizer scale of the list */
static void uci_scale_chunk(void *context, long chunk, rng_t *rng) {
  uci_scale_run_t *run = context;
  const hps_m_uci_t *sizes = &run->code->sizes;
  uci_scale_tally_t *tally = &run->tally[chunk];
  memset(tally, 0, sizeof(*tally));
  uci_frame_t *frame = malloc(sizeof(*frame));
  hps_m_chan_t chan;
  uci_chan_seed(&chan, rng);
  int centi = (int)lround(run->snr * 100.0);
  double sigma = sigma_of(centi / 100.0);
  double scale = 2.0 * HPS_M_SYMBOL_AMPLITUDE / (sigma * sigma);
  long first = chunk * UCI_CHUNK;
  long last = first + UCI_CHUNK < run->jobs ? first + UCI_CHUNK : run->jobs;

  for (long i = first; i < last; i++) {
    uci_payload(run->code, rng, frame->payload);
    hps_m_encode_uci(frame->payload, sizes->A, sizes->E, 0, sizes->n_rnti, sizes->n_id, &frame->job);
    hps_m_chan_job(&chan, frame->job.iq, sizes->E, centi, 0, NULL, frame->v);
    for (int k = 0; k < sizes->E; k++) frame->channel[k] = scale * frame->v[k];

    int float_wrong = 0;
    for (int block = 0; block < sizes->C; block++) {
      hps_m_frate_recover_uci(frame->channel, &frame->job, block, frame->fllr);
      hps_m_fscl_decode_uci(frame->fllr, &sizes->cons, sizes->L, &frame->fresult);
      float_wrong |= !frame->fresult.pass || !uci_block_right(&frame->job, block, frame->fresult.bits);
    }
    tally->float_errors += float_wrong;

    for (int s = 0; s < UCI_SCALES; s++) {
      uint16_t gain = gain_for(sigma, uci_scale_list[s]);
      for (int k = 0; k < sizes->E; k++) frame->bank[k] = hps_m_quantize(frame->v[k], gain);
      int wrong = 0;
      for (int block = 0; block < sizes->C; block++) {
        hps_m_uci_rate_recover(frame->bank, &frame->job, block, frame->llr);
        hps_m_scl_decode_uci(frame->llr, &sizes->cons, sizes->L, &frame->result);
        wrong |= !frame->result.pass || !uci_block_right(&frame->job, block, frame->result.bits);
        tally->saturated[s] += frame->result.saturations > 0;
      }
      tally->errors[s] += wrong;
      tally->exact_only[s] += wrong && !float_wrong;
      tally->float_only[s] += !wrong && float_wrong;
    }
    tally->jobs++;
  }
  free(frame);
}

static int uci_scale_study(long jobs) {
  clock_gettime(CLOCK_MONOTONIC, &study_start);
  printf("UCI quantizer scale study: %d threads, seed 0x%016llx, L = %d\n", thread_count,
         (unsigned long long)STUDY_SEED, HPS_M_SCL_LIST);
  printf("GAIN = round(rms * 65536 / sigma) for the bit-exact model, %ld jobs per pair,\n"
         "one channel draw per job for every decoder\n\n", jobs);

  uci_code_t *code = malloc(sizeof(uci_code_t));
  for (int p = 0; p < 2; p++) {
    const uci_pair_t *pair = &uci_pairs[p];
    uci_code_setup(code, pair->A, pair->E);
    uci_describe(code);

    long chunks = (jobs + UCI_CHUNK - 1) / UCI_CHUNK;
    uci_scale_run_t run = {code, pair->snr, jobs, calloc((size_t)chunks, sizeof(uci_scale_tally_t))};
    run_pool(uci_scale_chunk, &run, chunks);
    uci_scale_tally_t total;
    memset(&total, 0, sizeof(total));
    for (long c = 0; c < chunks; c++) {
      const uci_scale_tally_t *part = &run.tally[c];
      total.jobs += part->jobs;
      total.float_errors += part->float_errors;
      for (int s = 0; s < UCI_SCALES; s++) {
        total.errors[s] += part->errors[s];
        total.exact_only[s] += part->exact_only[s];
        total.float_only[s] += part->float_only[s];
        total.saturated[s] += part->saturated[s];
      }
    }
    free(run.tally);

    printf("  at %.2f dB\n", pair->snr);
    print_rate("float FER", total.float_errors, total.jobs);
    for (int s = 0; s < UCI_SCALES; s++) {
      char name[64];
      snprintf(name, sizeof name, "bit-exact FER, rms %.0f", uci_scale_list[s]);
      print_rate(name, total.errors[s], total.jobs);
      printf("      wrong in the bit-exact model only %ld, in the float model only %ld, "
             "blocks with a clipped metric difference %ld\n",
             total.exact_only[s], total.float_only[s], total.saturated[s]);
    }
    printf("  [%.0f s]\n", elapsed());
  }
  free(code);
  return 0;
}

/* UCI QUICK CHECKS */

static void check_uci(void) {
  static const int clean_sizes[][2] = {{12, 36}, {19, 64}, {19, 320}, {200, 1728}, {1013, 1728}, {1706, 1728}};
  uci_code_t *code = malloc(sizeof(uci_code_t));
  int wrong = 0;
  int jobs = 0;
  for (size_t s = 0; s < sizeof(clean_sizes) / sizeof(clean_sizes[0]); s++) {
    uci_code_setup(code, clean_sizes[s][0], clean_sizes[s][1]);
    uci_tally_t t = uci_run(code, 20.0, 1, BIT(UCI_FLOAT) | BIT(UCI_EXACT), 20);
    wrong += (int)(t.errors[UCI_FLOAT] + t.errors[UCI_EXACT]);
    jobs += (int)t.jobs;
  }
  check(wrong == 0, "clean UCI jobs of six sizes decode right in the float and bit-exact models (%d of %d wrong)",
        wrong, 2 * jobs);

  for (int p = 0; p < 2; p++) {
    const uci_pair_t *pair = &uci_pairs[p];
    uci_code_setup(code, pair->A, pair->E);
    long jobs_at = p == 0 ? 4000 : 2000;
    uci_tally_t at = uci_run(code, pair->snr, 0, BIT(UCI_FLOAT) | BIT(UCI_EXACT), jobs_at);
    double fer_float = rate(at.errors[UCI_FLOAT], at.jobs);
    double fer_exact = rate(at.errors[UCI_EXACT], at.jobs);
    check(fer_float >= 0.4e-2 && fer_float <= 2.0e-2,
          "(UCI A %d, E %d) at %.2f dB: float FER %.4f within 0.004..0.02 over %ld jobs", pair->A,
          pair->E, pair->snr, fer_float, at.jobs);
    check(fer_exact <= 3.5e-2, "(UCI A %d, E %d) at %.2f dB: bit-exact FER %.4f at most 0.035", pair->A,
          pair->E, pair->snr, fer_exact);

    uci_tally_t above = uci_run(code, pair->snr + 3.0, 0, BIT(UCI_FLOAT) | BIT(UCI_EXACT), 1000);
    check(above.errors[UCI_FLOAT] == 0 && above.errors[UCI_EXACT] == 0,
          "(UCI A %d, E %d) 3 dB higher: no errors in 1000 jobs (float %ld, bit-exact %ld)", pair->A,
          pair->E, above.errors[UCI_FLOAT], above.errors[UCI_EXACT]);
    uci_tally_t below = uci_run(code, pair->snr - 4.0, 0, BIT(UCI_FLOAT) | BIT(UCI_EXACT), 500);
    check(rate(below.errors[UCI_FLOAT], 500) > 0.3 && rate(below.errors[UCI_EXACT], 500) > 0.3,
          "(UCI A %d, E %d) 4 dB lower: FER above 0.3 (float %.3f, bit-exact %.3f)", pair->A, pair->E,
          rate(below.errors[UCI_FLOAT], 500), rate(below.errors[UCI_EXACT], 500));
  }
  free(code);
}

/* PBCH STUDY */

#define BCH_CHUNK 50
#define BCH_MASK_FULL 0xFFu
#define BCH_LMAX 8

typedef struct {
  hps_m_cons_t cons;
  hps_m_scl_stop_t stop;  /* reset table at AL 8, K 56 */
  int full_cycles;        /* a decode that runs to the end */
  double snr;
  double fer;
} bch_code_t;

static void bch_code_setup(bch_code_t *code) {
  memset(code, 0, sizeof(*code));
  hps_m_cons(HPS_M_BCH_K, HPS_M_BCH_E, &code->cons);
  hps_m_stop_setup(hps_m_stop_reset, 8, HPS_M_BCH_K, &code->stop);
  hps_m_node_t nodes[HPS_M_N_MAX];
  int issue[HPS_M_N_MAX];
  int final[HPS_M_N_MAX];
  int count = hps_m_scl_classify(&code->cons, HPS_M_NODES_FAST, nodes);
  code->full_cycles = hps_m_scl_schedule(&code->cons, nodes, count, issue, final);
}

enum { BCH_FLOAT, BCH_EXACT, BCH_FREE, BCH_DECODERS };
static const char *bch_decoder_name[BCH_DECODERS] = {"float", "bit-exact", "bit-exact, no stop"};

typedef struct {
  long jobs;
  long errors[BCH_DECODERS];      /* no pass, a wrong payload or a wrong nu */
  long false_pass[BCH_DECODERS];  /* a pass with a wrong payload or nu, or any pass without signal */
  long passed_extra[BCH_DECODERS];  /* signal jobs where a wrong hypothesis passed too */
  long lost;                      /* right without the stop, wrong with it */
  long hypotheses;
  long stopped;                   /* bit-exact hypotheses ended before the last leaf */
  double cycles;                  /* bit-exact decode cycles, summed over hypotheses */
  long cycles_max;
} bch_tally_t;

typedef struct {
  const bch_code_t *code;
  double snr;
  int signal;
  unsigned decoders;
  long jobs;
  bch_tally_t *tally;
} bch_run_t;

typedef struct {
  hps_m_bch_code_t coded;
  int8_t bank[HPS_M_BCH_E];
  double channel[HPS_M_BCH_E];
  hps_m_bch_result_t result;
  hps_m_fbch_result_t fresult;
} bch_frame_t;

static void bch_chunk(void *context, long chunk, rng_t *rng) {
  bch_run_t *run = context;
  bch_tally_t *tally = &run->tally[chunk];
  memset(tally, 0, sizeof(*tally));
  bch_frame_t *frame = malloc(sizeof(*frame));
  double sigma = sigma_of(run->snr);
  uint16_t gain = gain_for(sigma, NOISE_RMS);
  double scale = 2.0 * HPS_M_SYMBOL_AMPLITUDE / (sigma * sigma);
  long first = chunk * BCH_CHUNK;
  long last = first + BCH_CHUNK < run->jobs ? first + BCH_CHUNK : run->jobs;

  for (long i = first; i < last; i++) {
    uint64_t draw = rng_next(rng);
    hps_m_bch_t job = {(uint32_t)(draw & 0xFFFFFFu), (int)((draw >> 24) & 15u), (int)((draw >> 28) & 1u),
                       (int)((draw >> 29) & 7u), (int)((draw >> 32) & 1u), BCH_LMAX,
                       (int)((draw >> 33) % (HPS_M_BCH_CELL_MAX + 1))};
    hps_m_encode_bch(&job, &frame->coded);
    for (int k = 0; k < HPS_M_BCH_E; k++) {
      double x = (run->signal ? frame->coded.iq[k] : 0.0) + sigma * gauss(rng);
      frame->channel[k] = scale * x;
      frame->bank[k] = hps_m_quantize((int32_t)lround(x), gain);
    }

    int right_of[BCH_DECODERS] = {0};
    for (int d = 0; d < BCH_DECODERS; d++) {
      if (!(run->decoders & BIT(d))) continue;
      int pass, nu, passed;
      uint32_t payload;
      if (d == BCH_FLOAT) {
        hps_m_fbch_decode(frame->channel, job.cell, BCH_LMAX, BCH_MASK_FULL, 0, &frame->fresult);
        pass = frame->fresult.pass;
        nu = frame->fresult.nu;
        passed = frame->fresult.passed;
        payload = frame->fresult.payload;
      } else {
        hps_m_bch_decode(frame->bank, job.cell, BCH_LMAX, BCH_MASK_FULL, 0,
                         d == BCH_EXACT ? &run->code->stop : NULL, &frame->result);
        pass = frame->result.pass;
        nu = frame->result.nu;
        passed = frame->result.passed;
        payload = frame->result.payload;
        for (int h = 0; h < HPS_M_BCH_NU_COUNT && d == BCH_EXACT; h++) {
          const hps_m_scl_result_t *one = &frame->result.hypothesis[h].result;
          tally->hypotheses++;
          tally->stopped += one->leaves < run->code->cons.N;
          tally->cycles += one->cycles;
          if (one->cycles > tally->cycles_max) tally->cycles_max = one->cycles;
        }
      }
      int right = run->signal && pass && nu == frame->coded.nu && payload == frame->coded.payload;
      right_of[d] = right;
      tally->errors[d] += !right;
      tally->false_pass[d] += pass && !right;
      tally->passed_extra[d] += run->signal && passed > 1;
    }
    tally->lost += right_of[BCH_FREE] && !right_of[BCH_EXACT];
    tally->jobs++;
  }
  free(frame);
}

static bch_tally_t bch_run(const bch_code_t *code, double snr, int signal, unsigned decoders,
                           long jobs) {
  long chunks = (jobs + BCH_CHUNK - 1) / BCH_CHUNK;
  bch_run_t run = {code, snr, signal, decoders, jobs, calloc((size_t)chunks, sizeof(bch_tally_t))};
  run_pool(bch_chunk, &run, chunks);
  bch_tally_t total;
  memset(&total, 0, sizeof(total));
  for (long c = 0; c < chunks; c++) {
    const bch_tally_t *part = &run.tally[c];
    total.jobs += part->jobs;
    for (int d = 0; d < BCH_DECODERS; d++) {
      total.errors[d] += part->errors[d];
      total.false_pass[d] += part->false_pass[d];
      total.passed_extra[d] += part->passed_extra[d];
    }
    total.lost += part->lost;
    total.hypotheses += part->hypotheses;
    total.stopped += part->stopped;
    total.cycles += part->cycles;
    if (part->cycles_max > total.cycles_max) total.cycles_max = part->cycles_max;
  }
  free(run.tally);
  return total;
}

static double bch_fer_float(const void *code, double snr, long jobs) {
  bch_tally_t tally = bch_run(code, snr, 1, BIT(BCH_FLOAT), jobs);
  printf("    %6.2f dB: float FER %.5f over %ld jobs\n", snr, rate(tally.errors[BCH_FLOAT], jobs), jobs);
  fflush(stdout);
  return rate(tally.errors[BCH_FLOAT], tally.jobs);
}

static void bch_print_rates(const bch_tally_t *t) {
  for (int d = 0; d < BCH_DECODERS; d++) {
    char name[64];
    snprintf(name, sizeof name, "%s FER", bch_decoder_name[d]);
    print_rate(name, t->errors[d], t->jobs);
  }
  for (int d = 0; d < BCH_DECODERS; d++) {
    char name[64];
    snprintf(name, sizeof name, "%s, wrong pass", bch_decoder_name[d]);
    print_rate(name, t->false_pass[d], t->jobs);
  }
  printf("    signal jobs where a wrong hypothesis passed too: float %ld, bit-exact %ld, without the stop %ld\n",
         t->passed_extra[BCH_FLOAT], t->passed_extra[BCH_EXACT], t->passed_extra[BCH_FREE]);
  printf("    jobs the bit-exact model decodes right without the stop and wrong with it: %ld\n", t->lost);
}

static int bch_study(long jobs, long sweep_jobs) {
  clock_gettime(CLOCK_MONOTONIC, &study_start);
  bch_code_t *code = malloc(sizeof(bch_code_t));
  bch_code_setup(code);
  printf("PBCH decoder study: %d threads, seed 0x%016llx, L = %d\n", thread_count,
         (unsigned long long)STUDY_SEED, HPS_M_SCL_LIST);
  printf("A %d, K %d, E %d, N %d with repetition, L_max %d, mask 0x%02X, random MIB, SFN, cell and true nu\n",
         HPS_M_BCH_A, HPS_M_BCH_K, HPS_M_BCH_E, code->cons.N, BCH_LMAX, BCH_MASK_FULL);
  printf("GAIN = round(%.1f * 65536 / sigma), sigma = 8192 * 10^(-SNR/20); bit-exact model with the\n"
         "reset stop table of AL 8, K 56 (thresholds %u, %u, %u after information bits %u, %u, %u)\n\n",
         NOISE_RMS, code->stop.threshold[0], code->stop.threshold[1], code->stop.threshold[2],
         code->stop.after[0], code->stop.after[1], code->stop.after[2]);

  printf("FER against SNR, %ld jobs per point, one channel draw for both models\n", sweep_jobs);
  for (double snr = -9.0; snr <= -5.0 + 1e-9; snr += 1.0) {
    bch_tally_t t = bch_run(code, snr, 1, BIT(BCH_FLOAT) | BIT(BCH_EXACT), sweep_jobs);
    printf("  %6.2f dB: float %.3e (%ld), bit-exact %.3e (%ld), false passes %ld / %ld\n", snr,
           rate(t.errors[BCH_FLOAT], t.jobs), t.errors[BCH_FLOAT], rate(t.errors[BCH_EXACT], t.jobs),
           t.errors[BCH_EXACT], t.false_pass[BCH_FLOAT], t.false_pass[BCH_EXACT]);
    fflush(stdout);
  }
  printf("  [%.0f s]\n\n", elapsed());

  printf("FER 1e-2 point of the floating-point model, %ld jobs at the last point\n", jobs);
  search_snr(bch_fer_float, code, -7.0, sweep_jobs / 4, sweep_jobs, jobs, &code->snr, &code->fer);
  printf("  SNR %.2f dB\n  [%.0f s]\n\n", code->snr, elapsed());

  printf("Both models at that point, %ld fresh jobs, one channel draw for both\n", jobs);
  bch_tally_t at = bch_run(code, code->snr, 1, BIT(BCH_FLOAT) | BIT(BCH_EXACT) | BIT(BCH_FREE), jobs);
  bch_print_rates(&at);
  printf("  [%.0f s]\n\n", elapsed());

  printf("Noise-only jobs, %ld jobs with the full mask, at the same sigma and GAIN\n", jobs);
  bch_tally_t noise = bch_run(code, code->snr, 0, BIT(BCH_FLOAT) | BIT(BCH_EXACT) | BIT(BCH_FREE), jobs);
  for (int d = 0; d < BCH_DECODERS; d++) {
    char name[64];
    snprintf(name, sizeof name, "%s, false pass", bch_decoder_name[d]);
    print_rate(name, noise.false_pass[d], noise.jobs);
  }
  print_rate("bit-exact hypotheses ended early", noise.stopped, noise.hypotheses);
  double mean = noise.hypotheses ? noise.cycles / noise.hypotheses : 0.0;
  printf("    bit-exact decode cycles per hypothesis: mean %.1f, longest %ld, a full decode %d "
         "(mean %.1f%% of it)\n", mean, noise.cycles_max, code->full_cycles,
         100.0 * mean / code->full_cycles);
  printf("  [%.0f s]\n\n", elapsed());

  printf("PBCH study done in %.0f s\n", elapsed());
  free(code);
  return 0;
}

int main(void) {
  long cores = sysconf(_SC_NPROCESSORS_ONLN);
  const char *threads = getenv("STUDY_THREADS");
  thread_count = threads ? atoi(threads) : (int)(cores > 0 ? cores : 8);
  if (thread_count < 1) thread_count = 1;
  if (thread_count > THREADS_MAX) thread_count = THREADS_MAX;

  hps_m_chan_tables();

  const char *quick_mode = getenv("STUDY_QUICK");
  if (quick_mode && atoi(quick_mode)) return quick();
  const char *short_mode = getenv("STUDY_SHORT");
  int reduced = short_mode && atoi(short_mode);
  const char *uci_mode = getenv("STUDY_UCI");
  if (uci_mode && atoi(uci_mode)) return uci_study(reduced ? 10000 : 100000);
  const char *pbch_mode = getenv("STUDY_PBCH");
  if (pbch_mode && atoi(pbch_mode)) return reduced ? bch_study(4000, 2000) : bch_study(100000, 20000);
  const char *scale_mode = getenv("STUDY_UCI_SCALE");
  if (scale_mode && atoi(scale_mode)) return uci_scale_study(reduced ? 20000 : 100000);
  const char *explore_mode = getenv("STUDY_EXPLORE");
  if (explore_mode && atoi(explore_mode)) {
    long scale = reduced ? 5 : 1;
    explore(20000 / scale, 2000 / scale, 10000 / scale);
    return 0;
  }

  static const sizes_t full_sizes = {100000, 5000, 25000, 2000, 5000};
  static const sizes_t short_sizes = {4000, 2000, 4000, 500, 1000};
  return full(reduced ? &short_sizes : &full_sizes);
}
