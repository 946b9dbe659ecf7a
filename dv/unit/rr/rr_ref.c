#include <stdint.h>
#include <string.h>

#include "../../model/hps_m_gen.h"

/* The testbench calls these over DPI, and Verilator compiles this file as C++. */
#ifdef __cplusplus
extern "C" {
#endif

#define BANKS 2

static int8_t bank[BANKS][HPS_M_BANK_LLRS];
static uint8_t word_valid[BANKS][HPS_M_BANK_LLRS / 4];
static int8_t expected[HPS_M_UCI_N_MAX];
static hps_m_uci_t uci;
static uint32_t state = 1;

static uint32_t next_random(void) {
  state ^= state << 13;
  state ^= state >> 17;
  state ^= state << 5;
  return state;
}

/* Fill 0 random, 1 all +31, 2 all -31, 3 random extremes, 4 all -32, which a
   stream source can send although the channel unit never does. */
void rr_bank_fill(int b, int seed, int fill) {
  state = (uint32_t)seed * 2654435761u + 7u;
  memset(word_valid[b], 1, sizeof(word_valid[b]));
  for (int i = 0; i < HPS_M_BANK_LLRS; i++) {
    int value;
    if (fill == 1)
      value = HPS_M_CHAN_LLR_MAX;
    else if (fill == 2)
      value = -HPS_M_CHAN_LLR_MAX;
    else if (fill == 3)
      value = (next_random() & 1u) ? HPS_M_CHAN_LLR_MAX : -HPS_M_CHAN_LLR_MAX;
    else if (fill == 4)
      value = -HPS_M_CHAN_LLR_MAX - 1;
    else
      value = (int)(next_random() % 63u) - HPS_M_CHAN_LLR_MAX;
    bank[b][i] = (int8_t)value;
  }
}

int rr_bank_word(int b, int w) { return (int)hps_m_bank_word(&bank[b][4 * w]); }

/* Clears the valid bit of word w. The buffer reads such a word as four zero
   LLRs, so the expected rate recovery reads zeros there too. */
void rr_bank_invalidate(int b, int w) {
  word_valid[b][w] = 0;
  memset(&bank[b][4 * w], 0, 4);
}

int rr_bank_valid(int b, int w) { return word_valid[b][w]; }

/* The LLRs-missing flag of an entry that reads LLRs first to first + count - 1:
   1 when any word holding one of them is not valid. */
int rr_expect_missing(int b, int first, int count) {
  for (int w = first / 4; w <= (first + count - 1) / 4; w++)
    if (!word_valid[b][w]) return 1;
  return 0;
}

/* Expected channel memory of one candidate; returns N or -1. */
int rr_expect(int b, int al_code, int cce, int a, int c_init) {
  hps_m_cons_t cons;
  int al = 1 << al_code;
  int K = a + HPS_M_CRC_LEN;
  if (hps_m_cons(K, HPS_M_LLRS_PER_CCE * al, &cons) != 0) return -1;
  memset(expected, 0, sizeof(expected));
  if (hps_m_rate_recover(bank[b], cce, al, K, a, (uint32_t)c_init, &cons, expected) != 0)
    return -1;
  return cons.N;
}

/* Expected channel memory of PBCH hypothesis nu from word W; returns N or -1. */
int rr_bch_expect(int b, int w, int cell, int nu) {
  hps_m_cons_t cons;
  if (hps_m_cons(HPS_M_BCH_K, HPS_M_BCH_E, &cons) != 0) return -1;
  memset(expected, 0, sizeof(expected));
  if (hps_m_bch_rate_recover(bank[b], w, cell, nu, &cons, expected) != 0) return -1;
  return cons.N;
}

int rr_expect_llr(int i) { return expected[i]; }

int rr_cons_n_log2(int k, int e) {
  hps_m_cons_t cons;
  return hps_m_cons(k, e, &cons) == 0 ? cons.n : -1;
}

int rr_cons_mode(int k, int e) {
  hps_m_cons_t cons;
  return hps_m_cons(k, e, &cons) == 0 ? cons.mode : -1;
}

/* Sizes of a UCI job (A, E, W); returns the model's INVALID code, 0 when valid. */
int rr_uci_sizes(int a, int e, int w) { return hps_m_uci_sizes(a, e, w, &uci); }

int rr_uci_blocks(void) { return uci.C; }
int rr_uci_e_r(void) { return uci.E_r; }
int rr_uci_n_log2(void) { return uci.cons.n; }
int rr_uci_mode(void) { return uci.cons.mode; }
int rr_uci_long_crc(void) { return uci.L == 11; }

/* Expected channel memory of block r of the job last sized; returns N or -1. */
int rr_uci_expect(int b, int block, int c_init) {
  uci.c_init = (uint32_t)c_init;
  memset(expected, 0, sizeof(expected));
  if (hps_m_uci_rate_recover(bank[b], &uci, block, expected) != 0) return -1;
  return uci.cons.N;
}

#ifdef __cplusplus
}
#endif
