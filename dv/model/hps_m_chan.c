#include "hps_m_chan.h"

#include <math.h>
#include <string.h>

#include "hps_m_gen.h"

static const uint32_t SEED_A[4] = {0x6A09E667u, 0xBB67AE85u, 0x3C6EF372u, 0xA54FF53Au};
static const uint32_t SEED_B[4] = {0x510E527Fu, 0x9B05688Cu, 0x1F83D9ABu, 0x5BE0CD19u};

/* TABLES */

static hps_m_chan_tables_t table;
static int table_ready;

static uint32_t round_half_up(double value) { return (uint32_t)floor(value + 0.5); }

static void fill_tables(void) {
  uint32_t ln_base[257];
  for (int i = 0; i <= 256; i++) ln_base[i] = round_half_up(16777216.0 * 2.0 * log1p(i / 256.0));
  for (int i = 0; i < 256; i++) {
    table.ln_base[i] = ln_base[i];
    table.ln_slope[i] = ln_base[i + 1] - ln_base[i];
  }
  for (int z = 0; z <= 32; z++) table.ln_exp[z] = round_half_up(16777216.0 * 2.0 * (z + 1) * log(2.0));

  uint32_t sqrt_base[193];
  for (int j = 64; j < 256; j++) sqrt_base[j - 64] = round_half_up(32768.0 * sqrt(j / 64.0));
  sqrt_base[192] = 65536;
  for (int k = 0; k < 192; k++) {
    table.sqrt_base[k] = sqrt_base[k];
    table.sqrt_slope[k] = sqrt_base[k + 1] - sqrt_base[k];
  }

  const double pi = 3.14159265358979323846;
  uint32_t sin_base[257];
  for (int i = 0; i < 256; i++) sin_base[i] = round_half_up(32768.0 * sin(pi * i / 512.0));
  sin_base[256] = 32768;
  for (int i = 0; i < 256; i++) {
    table.sin_base[i] = sin_base[i];
    table.sin_slope[i] = sin_base[i + 1] - sin_base[i];
  }

  for (int w = 0; w <= 100; w++) {
    double sigma = 8192.0 * pow(10.0, -(w - 20) / 20.0);
    int shift = 0;
    while (sigma * ldexp(1.0, shift - 13) < 32768.0) shift++;
    while (sigma * ldexp(1.0, shift - 13) >= 65536.0) shift--;
    table.sigma_shift[w] = shift;
    table.sigma_mant[w] = round_half_up(sigma * ldexp(1.0, shift - 13));
  }
  for (int h = 0; h < 100; h++) table.sigma_fine[h] = round_half_up(32768.0 * pow(10.0, -h / 2000.0));
  table_ready = 1;
}

const hps_m_chan_tables_t *hps_m_chan_tables(void) {
  if (!table_ready) fill_tables();
  return &table;
}

/* GENERATORS */

static uint32_t rotl32(uint32_t value, int amount) {
  return (value << amount) | (value >> (32 - amount));
}

uint32_t hps_m_chan_xoshiro(uint32_t state[4]) {
  uint32_t out = rotl32(state[0] + state[3], 7) + state[0];
  uint32_t t = state[1] << 9;
  state[2] ^= state[0];
  state[3] ^= state[1];
  state[1] ^= state[2];
  state[0] ^= state[3];
  state[2] ^= t;
  state[3] = rotl32(state[3], 11);
  return out;
}

void hps_m_chan_reset(hps_m_chan_t *chan) {
  memcpy(chan->a, SEED_A, sizeof(SEED_A));
  memcpy(chan->b, SEED_B, sizeof(SEED_B));
  chan->draws = 0;
}

/* BOX-MULLER */

static int leading_zeros(uint64_t value, int width) {
  int count = 0;
  for (int bit = width - 1; bit >= 0 && !((value >> bit) & 1u); bit--) count++;
  return count;
}

uint32_t hps_m_chan_radius(uint32_t a) {
  const hps_m_chan_tables_t *rom = hps_m_chan_tables();

  uint64_t v = 2 * (uint64_t)a + 1;
  int z = leading_zeros(v, 33);
  uint32_t f = (uint32_t)((v << z) & 0xFFFFFFFFu);
  uint32_t i = f >> 24;
  uint64_t t = (f >> 8) & 0xFFFFu;
  int64_t e = (int64_t)rom->ln_exp[z] - rom->ln_base[i] - (int64_t)((rom->ln_slope[i] * t) >> 16);

  int q = leading_zeros((uint64_t)e, 30) >> 1;
  uint64_t m = (uint64_t)e << (2 * q);
  uint32_t j = (uint32_t)(m >> 22);
  uint64_t tq = (m >> 6) & 0xFFFFu;
  uint32_t s = rom->sqrt_base[j - 64] + (uint32_t)((rom->sqrt_slope[j - 64] * tq) >> 16);
  return s >> q;
}

uint32_t hps_m_chan_sinq(uint32_t p) {
  const hps_m_chan_tables_t *rom = hps_m_chan_tables();
  uint32_t i = p >> 22;
  uint64_t step = 2 * ((p >> 7) & 0x7FFFu) + 1;
  return rom->sin_base[i] + (uint32_t)((rom->sin_slope[i] * step) >> 16);
}

void hps_m_chan_normal(uint32_t a, uint32_t b, int32_t *g_i, int32_t *g_q) {
  uint64_t r = hps_m_chan_radius(a);
  uint32_t quadrant = b >> 30;
  uint32_t p = b & 0x3FFFFFFFu;
  uint32_t sine = hps_m_chan_sinq(p);
  uint32_t cosine = hps_m_chan_sinq(p ^ 0x3FFFFFFFu);

  uint32_t mag_i = (quadrant & 1u) ? sine : cosine;
  uint32_t mag_q = (quadrant & 1u) ? cosine : sine;
  int neg_i = quadrant == 1 || quadrant == 2;
  int neg_q = quadrant >= 2;

  int32_t abs_i = (int32_t)((r * mag_i + (1u << 14)) >> 15);
  int32_t abs_q = (int32_t)((r * mag_q + (1u << 14)) >> 15);
  *g_i = neg_i ? -abs_i : abs_i;
  *g_q = neg_q ? -abs_q : abs_q;
}

/* NOISE AMPLITUDE */

void hps_m_chan_sigma(int snr, hps_m_chan_sigma_t *sigma) {
  const hps_m_chan_tables_t *rom = hps_m_chan_tables();
  if (snr < HPS_M_CHAN_SNR_MIN) snr = HPS_M_CHAN_SNR_MIN;
  if (snr > HPS_M_CHAN_SNR_MAX) snr = HPS_M_CHAN_SNR_MAX;
  int x = snr - HPS_M_CHAN_SNR_MIN;
  int w = x / 100;
  int h = x - 100 * w;
  sigma->mant = (uint32_t)(((uint64_t)rom->sigma_mant[w] * rom->sigma_fine[h]) >> 15);
  sigma->shift = rom->sigma_shift[w];
}

/* The rounding works on the magnitude and the sign is applied after it, so
   positive and negative noise round the same way. */
int32_t hps_m_chan_scale(int32_t g, const hps_m_chan_sigma_t *sigma) {
  uint64_t magnitude = (uint64_t)(g < 0 ? -(int64_t)g : g);
  int64_t n = (int64_t)((magnitude * sigma->mant + (1ull << (sigma->shift - 1))) >> sigma->shift);
  return (int32_t)(g < 0 ? -n : n);
}

void hps_m_chan_draw(hps_m_chan_t *chan, int32_t *g_i, int32_t *g_q) {
  uint32_t a = hps_m_chan_xoshiro(chan->a);
  uint32_t b = hps_m_chan_xoshiro(chan->b);
  chan->draws++;
  hps_m_chan_normal(a, b, g_i, g_q);
}

/* SYMBOLS */

int16_t hps_m_chan_saturate(int32_t v) {
  if (v > 32767) return 32767;
  if (v < -32768) return -32768;
  return (int16_t)v;
}

void hps_m_chan_noisy(hps_m_chan_t *chan, const hps_m_chan_sigma_t *sigma, int noise_off,
                      const int16_t *x, int32_t *v) {
  int32_t g[2];
  hps_m_chan_draw(chan, &g[0], &g[1]);
  for (int part = 0; part < 2; part++)
    v[part] = noise_off ? x[part] : (int32_t)x[part] + hps_m_chan_scale(g[part], sigma);
}

void hps_m_chan_symbol(hps_m_chan_t *chan, const hps_m_chan_sigma_t *sigma, int noise_off,
                       const int16_t *x, int16_t *y) {
  int32_t v[2];
  hps_m_chan_noisy(chan, sigma, noise_off, x, v);
  for (int part = 0; part < 2; part++) y[part] = hps_m_chan_saturate(v[part]);
}

void hps_m_chan_job(hps_m_chan_t *chan, const int16_t *iq, int E, int snr, int noise_off,
                    int16_t *y, int32_t *v) {
  hps_m_chan_sigma_t sigma;
  hps_m_chan_sigma(snr, &sigma);
  for (int k = 0; k + 1 < E; k += 2) {
    int32_t pair[2];
    hps_m_chan_noisy(chan, &sigma, noise_off, iq + k, pair);
    for (int part = 0; part < 2; part++) {
      if (y) y[k + part] = hps_m_chan_saturate(pair[part]);
      if (v) v[k + part] = pair[part];
    }
  }
}

/* LOOPBACK */

/* Quantize v, never the saturated y. At low SNR with a small GAIN the 16-bit
   clip would otherwise cap the LLRs well below 31. */
int hps_m_chan_loopback(const int32_t *v, int E, uint16_t gain, int cce, int8_t *bank) {
  if (cce < 0 || HPS_M_LLRS_PER_CCE * cce + E > HPS_M_LLRS_PER_CCE * HPS_M_CCE_COUNT) return -1;
  int8_t *window = bank + HPS_M_LLRS_PER_CCE * cce;
  for (int k = 0; k < E; k++) window[k] = hps_m_quantize(v[k], gain);
  return 0;
}

void hps_m_chan_normals(hps_m_chan_t *chan, int count, int32_t *g) {
  for (int k = 0; k < count; k++) hps_m_chan_draw(chan, &g[2 * k], &g[2 * k + 1]);
}
