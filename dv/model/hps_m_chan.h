#ifndef HPS_M_CHAN_H
#define HPS_M_CHAN_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* SIZES */
#define HPS_M_CHAN_SNR_MIN (-2000) /* 0.01 dB */
#define HPS_M_CHAN_SNR_MAX 8000

/* GENERATOR STATE */
typedef struct {
  uint32_t a[4];  /* radius generator */
  uint32_t b[4];  /* angle generator */
  uint64_t draws; /* symbol beats since reset */
} hps_m_chan_t;

typedef struct {
  uint32_t mant;  /* sm */
  int32_t shift;  /* st */
} hps_m_chan_sigma_t;

/* TABLES, filled once on first use and constant after that */
typedef struct {
  uint32_t ln_base[256];
  uint32_t ln_slope[256];
  uint32_t ln_exp[33];
  uint32_t sqrt_base[192]; /* index j - 64 */
  uint32_t sqrt_slope[192];
  uint32_t sin_base[256];
  uint32_t sin_slope[256];
  uint32_t sigma_mant[101];
  int32_t sigma_shift[101];
  uint32_t sigma_fine[100];
} hps_m_chan_tables_t;

const hps_m_chan_tables_t *hps_m_chan_tables(void);

/* NOISE SOURCE */
void hps_m_chan_reset(hps_m_chan_t *chan);
uint32_t hps_m_chan_xoshiro(uint32_t state[4]);
uint32_t hps_m_chan_radius(uint32_t a);
uint32_t hps_m_chan_sinq(uint32_t p);
void hps_m_chan_normal(uint32_t a, uint32_t b, int32_t *g_i, int32_t *g_q);
void hps_m_chan_sigma(int snr, hps_m_chan_sigma_t *sigma);
int32_t hps_m_chan_scale(int32_t g, const hps_m_chan_sigma_t *sigma);
void hps_m_chan_draw(hps_m_chan_t *chan, int32_t *g_i, int32_t *g_q);

/* NOISY SYMBOLS AND LOOPBACK */
int16_t hps_m_chan_saturate(int32_t v);
void hps_m_chan_noisy(hps_m_chan_t *chan, const hps_m_chan_sigma_t *sigma, int noise_off,
                      const int16_t *x, int32_t *v);
void hps_m_chan_symbol(hps_m_chan_t *chan, const hps_m_chan_sigma_t *sigma, int noise_off,
                       const int16_t *x, int16_t *y);
void hps_m_chan_job(hps_m_chan_t *chan, const int16_t *iq, int E, int snr, int noise_off,
                    int16_t *y, int32_t *v); /* y or v may be NULL */
int hps_m_chan_loopback(const int32_t *v, int E, uint16_t gain, int cce, int8_t *bank);
void hps_m_chan_normals(hps_m_chan_t *chan, int count, int32_t *g);

#ifdef __cplusplus
}
#endif

#endif
