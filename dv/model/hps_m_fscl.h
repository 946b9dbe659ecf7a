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

#ifdef __cplusplus
}
#endif

#endif
