#include <stdint.h>
#include <string.h>

#include "../../model/hps_m_gen.h"

#ifdef __cplusplus
extern "C" {
#endif

static hps_m_dci_t reference;

/* Payload words hold a_0 at bit A-1 of the whole number, word 0 lowest */
int tb_gen_encode(int a, int al, int rnti, int n_rnti, int n_id, int word0, int word1, int word2,
                  int word3, int word4) {
  uint32_t words[5] = {(uint32_t)word0, (uint32_t)word1, (uint32_t)word2, (uint32_t)word3,
                       (uint32_t)word4};
  uint8_t payload[HPS_M_A_MAX];
  hps_m_payload_from_words(words, a, payload);
  return hps_m_encode_dci(payload, a, (uint16_t)rnti, (uint16_t)n_rnti, (uint16_t)n_id, al,
                          &reference);
}

int tb_gen_n_log2(void) { return reference.cons.n; }
int tb_gen_mode(void) { return reference.cons.mode; }
int tb_gen_info(int position) { return reference.cons.info[position] & 1; }
int tb_gen_c_il(int index) { return reference.c_il[index] & 1; }
int tb_gen_d(int index) { return reference.d[index] & 1; }
int tb_gen_f(int index) { return reference.f[index] & 1; }

#ifdef __cplusplus
}
#endif
