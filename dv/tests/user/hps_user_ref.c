#include <stdint.h>

#include "../../model/hps_m_gen.h"

#ifdef __cplusplus
extern "C" {
#endif

static hps_m_dci_t encoded;

/* Symbols of a generate job with NOISE_OFF; returns E, or -1 for a bad descriptor */
int hps_user_encode(int p0, int p1, int p2, int p3, int p4, int a, int rnti, int n_rnti,
                    int n_id, int al) {
  uint32_t words[5] = {(uint32_t)p0, (uint32_t)p1, (uint32_t)p2, (uint32_t)p3, (uint32_t)p4};
  uint8_t payload[HPS_M_A_MAX];
  if (a < HPS_M_A_MIN || a > HPS_M_A_MAX) return -1;
  hps_m_payload_from_words(words, a, payload);
  if (hps_m_encode_dci(payload, a, (uint16_t)rnti, (uint16_t)n_rnti, (uint16_t)n_id, al,
                       &encoded) != 0)
    return -1;
  return encoded.E;
}

/* tdata of symbol i: I in bits 15:0, Q in bits 31:16 */
int hps_user_symbol(int i) {
  uint32_t in_phase = (uint16_t)encoded.iq[2 * i];
  uint32_t quadrature = (uint16_t)encoded.iq[2 * i + 1];
  return (int)(in_phase | (quadrature << 16));
}

#ifdef __cplusplus
}
#endif
