#ifndef HPS_M_FSCL_H
#define HPS_M_FSCL_H

#include <stdint.h>

#include "hps_m_gen.h"
#include "hps_m_scl.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Stands in for +infinity at shortened positions. */
#define HPS_M_FSCL_CERTAIN 1.0e12

typedef struct {
  uint8_t failed;
  double metric;
  uint32_t syndrome;
  uint8_t bits[HPS_M_K_MAX];  /* CRC order */
} hps_m_fscl_path_t;

typedef struct {
  hps_m_fscl_path_t path[HPS_M_SCL_LIST];
  int leaves;
  int terminated;
} hps_m_fscl_result_t;

void hps_m_frate_recover(const double *llr, const uint8_t *c, const hps_m_cons_t *cons,
                         double *out);

int hps_m_fscl_decode(const double *llr, const hps_m_cons_t *cons, int A, unsigned node_set,
                      int crc_rule, hps_m_fscl_result_t *out);
int hps_m_fscl_decode_a(const double *llr, const hps_m_cons_t *cons, int A,
                        hps_m_fscl_result_t *out);
int hps_m_fscl_decode_b(const double *llr, const hps_m_cons_t *cons, int A,
                        hps_m_fscl_result_t *out);
int hps_m_fscl_best(const hps_m_fscl_result_t *result, uint16_t rnti);

/* UCI MODE */
typedef struct {
  uint8_t pass;                       /* the winner's CRC register is zero */
  int8_t winner;
  double metric;
  uint8_t bits[HPS_M_UCI_K_MAX];      /* c order, K_r used */
  uint8_t failed[HPS_M_SCL_LIST];
  double path_metric[HPS_M_SCL_LIST];
  uint16_t crc[HPS_M_SCL_LIST];
  int leaves;
} hps_m_fscl_uci_result_t;

/* block r of a job from its E channel LLRs, positive for bit 0 */
int hps_m_frate_recover_uci(const double *llr, const hps_m_uci_t *sizes, int block, double *out);
/* single bits and Rate-0 nodes, as hps_m_fscl_decode_b */
int hps_m_fscl_decode_uci(const double *llr, const hps_m_ucons_t *cons, int crc_len,
                          hps_m_fscl_uci_result_t *out);

/* PBCH MODE, with the rules of hps_m_bch_decode */
typedef struct {
  uint8_t tried;
  uint8_t check;
  uint8_t pass;
  int8_t winner;
  double metric;
  uint32_t scrambled;  /* c_0 at bit 31 */
  int leaves;
} hps_m_fbch_hypothesis_t;

typedef struct {
  uint8_t pass;
  uint8_t nu;
  uint8_t passed;
  uint8_t missing;
  double metric;
  uint32_t scrambled;
  uint32_t payload;    /* payload order, a_0 at bit 31 */
  hps_m_fbch_hypothesis_t hypothesis[HPS_M_BCH_NU_COUNT];
} hps_m_fbch_result_t;

void hps_m_frate_recover_bch(const double *llr, int cell, int nu, const hps_m_cons_t *cons,
                             double *out);
int hps_m_fscl_decode_bch(const double *llr, const hps_m_cons_t *cons, hps_m_fscl_result_t *out);
int hps_m_fbch_decode(const double *llr, int cell, int lmax, unsigned mask, int missing,
                      hps_m_fbch_result_t *out);

#ifdef __cplusplus
}
#endif

#endif
