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

/* UCI jobs: the payload is passed one 32-bit staging word at a time */
static hps_m_uci_t uci_reference;
static uint32_t uci_words[HPS_M_UCI_PAYLOAD_WORDS];

void tb_front_uci_word(int index, int value) { uci_words[index] = (uint32_t)value; }

/* 0 for a valid descriptor, else the number of the INVALID rule broken */
int tb_front_uci_encode(int a, int e, int w, int n_rnti, int n_id) {
  static uint8_t payload[HPS_M_UCI_PAYLOAD_BITS];
  memset(&uci_reference, 0, sizeof uci_reference);
  if (hps_m_uci_sizes(a, e, w, &uci_reference) != 0) {
    return hps_m_uci_sizes(a, e, w, &uci_reference);
  }
  hps_m_uci_payload_from_words(uci_words, a, payload);
  return hps_m_encode_uci(payload, a, e, w, (uint16_t)n_rnti, (uint16_t)n_id, &uci_reference);
}

int tb_front_uci_blocks(void) { return uci_reference.C; }
int tb_front_uci_filler(void) { return uci_reference.filler; }
int tb_front_uci_crc_length(void) { return uci_reference.L; }
int tb_front_uci_k(void) { return uci_reference.K; }
int tb_front_uci_e_r(void) { return uci_reference.E_r; }
int tb_front_uci_n_log2(void) { return uci_reference.cons.n; }
int tb_front_uci_mode(void) { return uci_reference.cons.mode; }
int tb_front_uci_info(int position) { return uci_reference.cons.info[position] & 1; }
int tb_front_uci_pc(int position) { return uci_reference.cons.pc[position] & 1; }
int tb_front_uci_c(int block, int index) { return uci_reference.c[block][index] & 1; }
int tb_front_uci_d(int block, int index) { return uci_reference.d[block][index] & 1; }
int tb_front_uci_g(int index) { return uci_reference.g[index] & 1; }
int tb_front_uci_f(int index) { return uci_reference.f[index] & 1; }

/* PBCH jobs: L_max as the descriptor codes it, 0 for 4, 1 for 8, 2 for 64 */
static hps_m_bch_code_t bch_reference;

int tb_front_bch_encode(int mib, int sfn4, int hrf, int ssb, int kssb, int lmax_code, int cell) {
  static const int lmax[3] = {4, 8, 64};
  hps_m_bch_t job = {(uint32_t)mib, sfn4, hrf, ssb, kssb, lmax[lmax_code % 3], cell};
  return hps_m_encode_bch(&job, &bch_reference);
}

int tb_front_bch_nu(void) { return bch_reference.nu; }
int tb_front_bch_n_log2(void) { return bch_reference.cons.n; }
int tb_front_bch_mode(void) { return bch_reference.cons.mode; }
int tb_front_bch_info(int position) { return bch_reference.cons.info[position] & 1; }
int tb_front_bch_c_il(int index) { return bch_reference.c_il[index] & 1; }
int tb_front_bch_d(int index) { return bch_reference.d[index] & 1; }
int tb_front_bch_f(int index) { return bch_reference.f[index] & 1; }

#ifdef __cplusplus
}
#endif
