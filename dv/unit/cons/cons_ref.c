#include <string.h>

#include "../../model/hps_m_gen.h"

#ifdef __cplusplus
extern "C" {
#endif

static hps_m_cons_t reference;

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

#ifdef __cplusplus
}
#endif
