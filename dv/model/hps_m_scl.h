#ifndef HPS_M_SCL_H
#define HPS_M_SCL_H

#include <stdint.h>

#include "hps_m_gen.h"

#ifdef __cplusplus
extern "C" {
#endif

/* SIZES */
#define HPS_M_SCL_LIST 8
#define HPS_M_SCL_CANDS (2 * HPS_M_SCL_LIST)
#define HPS_M_SCL_PM_MAX 1023
#define HPS_M_SCL_FULL_MAX 65535

/* NODES */
typedef enum {
  HPS_M_NODE_RATE0 = 0,
  HPS_M_NODE_BIT = 1,
  HPS_M_NODE_RATE1 = 2,
  HPS_M_NODE_REP = 3,
  HPS_M_NODE_SPC = 4,
  HPS_M_NODE_PC = 5  /* UCI parity-check bit */
} hps_m_node_type_t;

/* Node sets for the classifier. The decoder uses HPS_M_NODES_FAST.
   HPS_M_NODES_BASE (Rate-0 subtrees and single bits) is kept for comparison,
   and HPS_M_NODES_LEAF makes every leaf its own node. */
#define HPS_M_NODES_BASE 0u
#define HPS_M_NODES_RATE1 1u
#define HPS_M_NODES_REP 2u
#define HPS_M_NODES_SPC 4u
#define HPS_M_NODES_FAST (HPS_M_NODES_RATE1 | HPS_M_NODES_REP | HPS_M_NODES_SPC)
#define HPS_M_NODES_LEAF 8u

#define HPS_M_NODE_STAGE_MAX 5  /* REP, Rate-1 and SPC nodes up to 32 leaves */
#define HPS_M_RATE1_FORKS 7
#define HPS_M_SPC_FORKS 7

typedef struct {
  uint8_t type;    /* hps_m_node_type_t */
  uint8_t stage;   /* node size is 1 << stage */
  uint16_t first;  /* first leaf */
} hps_m_node_t;

/* SORTER */
typedef struct {
  uint8_t live;
  uint16_t metric;  /* 10 bits */
  uint8_t index;    /* 2 * path + bit */
} hps_m_cand_t;

/* METRIC STOP */
#define HPS_M_STOP_POINTS 3
#define HPS_M_STOP_AL_CODES 5
#define HPS_M_STOP_K_BINS 4
#define HPS_M_STOP_OFF 0xFFFFu

typedef struct {
  int count;
  uint16_t after[HPS_M_STOP_POINTS];      /* information bit index j_c */
  uint16_t threshold[HPS_M_STOP_POINTS];  /* a path fails when its full metric exceeds this */
} hps_m_scl_stop_t;

/* Checkpoint c comes after (K * hps_m_stop_sixteenths[c]) >> 4 information bits. */
extern const uint8_t hps_m_stop_sixteenths[HPS_M_STOP_POINTS];
extern const uint16_t
    hps_m_stop_reset[HPS_M_STOP_AL_CODES][HPS_M_STOP_K_BINS][HPS_M_STOP_POINTS];

/* SPLIT RECORD
   Candidates of the first selection at or after a given leaf: metrics before
   saturation above the base, the base before that selection and after the
   one before it, and rank 0's saturated metric */
typedef struct {
  int selection;  /* number of the selection in the decode, or -1 */
  int leaf;       /* first leaf of its node */
  uint32_t base;
  uint32_t prior;
  uint16_t least;
  uint8_t live[HPS_M_SCL_CANDS];
  uint16_t wide[HPS_M_SCL_CANDS];
} hps_m_scl_split_t;

/* RESULT */
typedef struct {
  uint8_t failed;
  uint16_t metric;                /* base plus path metric */
  uint32_t syndrome;              /* 24 bits */
  uint8_t bits[HPS_M_K_MAX];      /* CRC order, c_0 = a_0 first */
} hps_m_scl_path_t;

typedef struct {
  hps_m_scl_path_t path[HPS_M_SCL_LIST];
  int leaves;       /* N, or where an early end stopped the decode */
  int terminated;   /* every path failed */
  int saturations;  /* differences clipped at 1023 */
  int cycles;       /* decode cycle count of the core */
  hps_m_scl_split_t split;
} hps_m_scl_result_t;

int hps_m_scl_classify(const hps_m_cons_t *cons, unsigned node_set, hps_m_node_t *nodes);
int hps_m_scl_node_info(const hps_m_node_t *node);   /* information bits decided */
int hps_m_scl_node_forks(const hps_m_node_t *node);  /* selections */
void hps_m_sort16(const hps_m_cand_t in[HPS_M_SCL_CANDS], hps_m_cand_t out[HPS_M_SCL_LIST]);

int hps_m_scl_decode(const int8_t *llr, const hps_m_cons_t *cons, int A,
                     hps_m_scl_result_t *out);
int hps_m_scl_schedule(const hps_m_cons_t *cons, const hps_m_node_t *nodes, int count,
                       int *issue, int *final);
int hps_m_scl_decode_nodes(const int8_t *llr, const hps_m_cons_t *cons, int A, unsigned node_set,
                           const hps_m_scl_stop_t *stop, hps_m_scl_result_t *out);
int hps_m_scl_decode_stop(const int8_t *llr, const hps_m_cons_t *cons, int A,
                          const hps_m_scl_stop_t *stop, hps_m_scl_result_t *out);
int hps_m_scl_decode_split(const int8_t *llr, const hps_m_cons_t *cons, int A,
                           const hps_m_scl_stop_t *stop, int leaf, hps_m_scl_result_t *out);
int hps_m_scl_trace(const int8_t *llr, const hps_m_cons_t *cons, int A, const uint8_t *c,
                    uint16_t *trace, hps_m_scl_result_t *out);
int hps_m_scl_best(const hps_m_scl_result_t *result, uint16_t rnti);

/* UCI MODE */
typedef struct {
  uint8_t pass;                         /* the winner's CRC register is zero */
  int8_t winner;                        /* path */
  uint16_t metric;                      /* the winner's base plus path metric */
  uint8_t bits[HPS_M_UCI_K_MAX];        /* c order, K_r used */
  uint8_t failed[HPS_M_SCL_LIST];
  uint16_t path_metric[HPS_M_SCL_LIST]; /* base plus path metric */
  uint16_t crc[HPS_M_SCL_LIST];         /* CRC register, zero when the path checks */
  int leaves;
  int saturations;
  int cycles;
} hps_m_scl_uci_result_t;

int hps_m_scl_classify_uci(const hps_m_ucons_t *cons, unsigned node_set, hps_m_node_t *nodes);
/* one block; crc_len is L, 6 or 11; returns the live paths, or -1 */
int hps_m_scl_decode_uci(const int8_t *llr, const hps_m_ucons_t *cons, int crc_len,
                         hps_m_scl_uci_result_t *out);

/* PBCH MODE
   A decode job of 864 LLRs tries one hypothesis per nu named in its mask, in
   nu order. Each is a decode of A 32 at AL 8 whose CRC has no leading ones:
   path syndromes come without them, and the CRC rule holds for p_0 to p_7. A
   hypothesis checks when a path that has not failed has a zero syndrome,
   and passes when it checks and every LLR word of the job was valid. The
   passing hypothesis of least full metric wins, the lower nu on a tie. */
typedef struct {
  uint8_t tried;       /* nu named in the mask */
  uint8_t check;       /* a live path has a zero syndrome */
  uint8_t pass;        /* check, and no LLR word missing */
  int8_t winner;       /* the least-metric such path, or -1 */
  uint16_t metric;     /* its full metric, 0 without one */
  uint32_t scrambled;  /* its 32 payload bits as decoded, c_0 at bit 31 */
  hps_m_scl_result_t result;
} hps_m_bch_hypothesis_t;

typedef struct {
  uint8_t pass;        /* a hypothesis passed */
  uint8_t nu;          /* the winner, 0 without one */
  uint8_t passed;      /* hypotheses that passed */
  uint8_t missing;     /* the job's missing flag as given */
  uint16_t metric;     /* the winner's full metric */
  int cycles;          /* the winner's decode cycles */
  uint32_t scrambled;  /* the winner's bits before descrambling */
  uint32_t payload;    /* payload order, a_0 at bit 31 */
  hps_m_bch_hypothesis_t hypothesis[HPS_M_BCH_NU_COUNT];
} hps_m_bch_result_t;

/* one hypothesis from its N = 512 recovered LLRs; returns the live paths, or -1 */
int hps_m_scl_decode_bch(const int8_t *llr, const hps_m_cons_t *cons, const hps_m_scl_stop_t *stop,
                         hps_m_scl_result_t *out);
/* llr holds the job's 864 LLRs as read from word W on, lmax is 4, 8 or 64,
   missing is set when a word of the range was not valid, and stop may be
   NULL; returns 0, or -1 for a job that is INVALID */
int hps_m_bch_decode(const int8_t *llr, int cell, int lmax, unsigned mask, int missing,
                     const hps_m_scl_stop_t *stop, hps_m_bch_result_t *out);

int hps_m_stop_k_bin(int K);
int hps_m_stop_al_code(int al);
void hps_m_stop_setup(const uint16_t table[][HPS_M_STOP_K_BINS][HPS_M_STOP_POINTS], int al,
                      int K, hps_m_scl_stop_t *stop);

#ifdef __cplusplus
}
#endif

#endif
