#include <stdint.h>
#include <string.h>

#include "../../model/hps_m_gen.h"

#ifdef __cplusplus
extern "C" {
#endif

static uint32_t staged[HPS_M_UCI_PAYLOAD_WORDS];
static hps_m_uci_t reference;

/* 32-bit staging word w holds payload number bits 32 w + 31..32 w */
void tb_uci_stage(int word, int value) { staged[word] = (uint32_t)value; }

int tb_uci_encode(int a, int e, int w) {
  uint8_t payload[HPS_M_UCI_PAYLOAD_BITS];
  memset(payload, 0, sizeof(payload));
  if (a >= HPS_M_UCI_A_MIN && a <= HPS_M_UCI_A_MAX) hps_m_uci_payload_from_words(staged, a, payload);
  return hps_m_encode_uci(payload, a, e, w, 0, 0, &reference);
}

int tb_uci_blocks(void) { return reference.C; }
int tb_uci_filler(void) { return reference.filler; }
int tb_uci_crc_length(void) { return reference.L; }
int tb_uci_k(void) { return reference.K; }
int tb_uci_e_r(void) { return reference.E_r; }
int tb_uci_n_log2(void) { return reference.cons.n; }
int tb_uci_mode(void) { return reference.cons.mode; }
int tb_uci_c(int block, int index) { return reference.c[block][index] & 1; }
int tb_uci_info(int position) { return reference.cons.info[position] & 1; }
int tb_uci_pc(int position) { return reference.cons.pc[position] & 1; }

/* PBCH jobs: L_max as the descriptor codes it, 0 for 4, 1 for 8, 2 for 64 */
static uint8_t bch_reference[56];

void tb_bch_cprime(int mib, int sfn4, int hrf, int ssb, int kssb, int lmax_code, int cell) {
  static const int lmax[3] = {4, 8, 64};
  hps_m_bch_t job = {(uint32_t)mib, sfn4, hrf, ssb, kssb, lmax[lmax_code], cell};
  hps_m_bch_cprime(&job, bch_reference);
}

int tb_bch_c(int index) { return bch_reference[index] & 1; }

#ifdef __cplusplus
}
#endif
