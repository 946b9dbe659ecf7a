#include <string.h>

#include "../../model/hps_m_gen.h"

#ifdef __cplusplus
extern "C" {
#endif

static hps_m_cons_t reference;
static hps_m_ucons_t uci_reference;

int tb_cons_ref(int k, int e, int *n_log2, int *mode) {
  int status = hps_m_cons(k, e, &reference);
  *n_log2 = reference.n;
  *mode = reference.mode;
  return status;
}

/* Bit i of word w is position 32 w + i */
int tb_cons_info_word(int word) {
  unsigned value = 0;
  for (int bit = 0; bit < 32; bit++) value |= (unsigned)(reference.info[32 * word + bit] & 1u) << bit;
  return (int)value;
}

int tb_ucons_ref(int k, int e, int n_pc, int n_pc_wm, int *n_log2, int *mode) {
  int status = hps_m_uci_cons(k, e, n_pc, n_pc_wm, &uci_reference);
  *n_log2 = uci_reference.n;
  *mode = uci_reference.mode;
  return status;
}

static int uci_word(const uint8_t *bits, int word) {
  unsigned value = 0;
  for (int bit = 0; bit < 32; bit++) {
    int position = 32 * word + bit;
    if (position < uci_reference.N) value |= (unsigned)(bits[position] & 1u) << bit;
  }
  return (int)value;
}

int tb_ucons_info_word(int word) { return uci_word(uci_reference.info, word); }
int tb_ucons_pc_word(int word) { return uci_word(uci_reference.pc, word); }

#ifdef __cplusplus
}
#endif
