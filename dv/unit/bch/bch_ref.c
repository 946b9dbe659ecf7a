#include <stdint.h>

#include "../../model/hps_m_gen.h"

#ifdef __cplusplus
extern "C" {
#endif

/* L_max as the descriptor codes it: 0 for 4, 1 for 8, 2 for 64 */
int tb_bch_mask(int interleaved, int cell, int lmax_code) {
  static const int lmax[3] = {4, 8, 64};
  return (int)hps_m_bch_mask((uint32_t)interleaved, cell, lmax[lmax_code]);
}

#ifdef __cplusplus
}
#endif
