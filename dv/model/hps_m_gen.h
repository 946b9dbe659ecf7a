#ifndef HPS_M_GEN_H
#define HPS_M_GEN_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* SIZES */
#define HPS_M_A_MIN 12
#define HPS_M_A_MAX 140
#define HPS_M_CRC_LEN 24
#define HPS_M_CRC_UNMASKED 8
#define HPS_M_K_MAX (HPS_M_A_MAX + HPS_M_CRC_LEN)
#define HPS_M_N_MIN_LOG 5
#define HPS_M_N_MAX_LOG 9
#define HPS_M_N_MAX (1 << HPS_M_N_MAX_LOG)
#define HPS_M_LLRS_PER_CCE 108
#define HPS_M_AL_MAX 16
#define HPS_M_E_MAX (HPS_M_LLRS_PER_CCE * HPS_M_AL_MAX)
#define HPS_M_CCE_COUNT 75 /* CCEs in a slot */
#define HPS_M_BANK_LLRS 8192
#define HPS_M_SYMBOL_AMPLITUDE 8192
#define HPS_M_GAIN_RESET 0x00F8
#define HPS_M_CHAN_LLR_MAX 31
#define HPS_M_LLR_MAX 127
#define HPS_M_GOLD_ADVANCE 1600

/* CODE CONSTRUCTION */
typedef enum {
  HPS_M_MODE_REP = 0,
  HPS_M_MODE_PUNCT = 1,
  HPS_M_MODE_SHORT = 2
} hps_m_mode_t;

typedef struct {
  int32_t K;
  int32_t E;
  int32_t n;
  int32_t N;
  int32_t mode;                      /* hps_m_mode_t */
  uint8_t info[HPS_M_N_MAX];         /* 1 at information positions of u, N entries used */
  uint8_t rm_frozen[HPS_M_N_MAX];    /* 1 where rate matching freezes u */
  uint16_t info_pos[HPS_M_K_MAX];    /* ascending, K entries used */
} hps_m_cons_t;

/* ENCODED DCI */
typedef struct {
  int32_t A;
  int32_t K;
  int32_t E;
  int32_t al;
  uint16_t rnti;
  uint16_t n_rnti;
  uint16_t n_id;
  uint32_t c_init;
  hps_m_cons_t cons;
  uint8_t c[HPS_M_K_MAX];            /* payload then CRC, RNTI applied */
  uint8_t c_il[HPS_M_K_MAX];         /* after CRC interleaving */
  uint8_t d[HPS_M_N_MAX];            /* codeword */
  uint8_t e[HPS_M_E_MAX];            /* rate matched */
  uint8_t f[HPS_M_E_MAX];            /* scrambled */
  int16_t iq[HPS_M_E_MAX];           /* I of symbol i at 2i, Q at 2i + 1 */
} hps_m_dci_t;

/* PAYLOAD AND CRC */
void hps_m_payload_from_words(const uint32_t *words, int A, uint8_t *bits);
void hps_m_payload_to_words(const uint8_t *bits, int A, uint32_t *words);
void hps_m_crc_attach(const uint8_t *payload, int A, uint16_t rnti, uint8_t *c);
int hps_m_crc_il_pattern(int K, uint8_t *pattern);
void hps_m_crc_interleave(const uint8_t *c, int K, uint8_t *c_il);
void hps_m_crc_deinterleave(const uint8_t *c_il, int K, uint8_t *c);
uint32_t hps_m_syndrome(const uint8_t *c, int A);

/* CONSTRUCTION AND ENCODING */
int hps_m_subblock_index(int n, int N);
int hps_m_cons(int K, int E, hps_m_cons_t *cons);
void hps_m_polar_encode(const uint8_t *c_il, const hps_m_cons_t *cons, uint8_t *d);

/* RATE MATCHING, SCRAMBLING, MAPPING */
uint32_t hps_m_c_init(uint16_t n_rnti, uint16_t n_id);
void hps_m_gold(uint32_t c_init, int length, uint8_t *c);
int hps_m_rate_match(const uint8_t *d, const hps_m_cons_t *cons, int E, uint8_t *e);
void hps_m_scramble(const uint8_t *e, int E, uint32_t c_init, uint8_t *f);
void hps_m_qpsk(const uint8_t *f, int E, int16_t *iq);
int hps_m_encode_dci(const uint8_t *payload, int A, uint16_t rnti, uint16_t n_rnti,
                     uint16_t n_id, int al, hps_m_dci_t *out);

/* RECEIVE SIDE */
int8_t hps_m_quantize(int32_t v, uint16_t gain); /* v before the 16-bit saturation */
void hps_m_demap(const int16_t *iq, int E, uint16_t gain, int8_t *llr);
uint32_t hps_m_bank_word(const int8_t *llr);
void hps_m_bank_unword(uint32_t word, int8_t *llr);
int hps_m_rate_recover(const int8_t *bank, int cce, int al, int K, int A, uint32_t c_init,
                       const hps_m_cons_t *cons, int8_t *llr);

/* UCI CODING, TS 38.212 6.3.1 */
#define HPS_M_UCI_A_MIN 12
#define HPS_M_UCI_A_MAX 1706
#define HPS_M_UCI_K_MAX 1023
#define HPS_M_UCI_N_MAX_LOG 10
#define HPS_M_UCI_N_MAX (1 << HPS_M_UCI_N_MAX_LOG)
#define HPS_M_UCI_E_MIN 18
#define HPS_M_UCI_E_MAX 8192
#define HPS_M_UCI_PAYLOAD_BITS 1728
#define HPS_M_UCI_PAYLOAD_WORDS 54 /* 32-bit staging words */
#define HPS_M_UCI_A_SEG_LONG 1013  /* two blocks from this A on */
#define HPS_M_UCI_A_SEG_SHORT 360  /* two blocks from this A when E >= HPS_M_UCI_E_SEG */
#define HPS_M_UCI_E_SEG 1088
#define HPS_M_UCI_A_CRC11 20       /* CRC6 and parity-check bits below */
#define HPS_M_UCI_PC_BITS 3
#define HPS_M_UCI_PC_WM_LIMIT 192  /* E_r - K_r + 3 above this adds n_PC^wm */

/* results of hps_m_uci_sizes, in the order the rules are checked */
enum {
  HPS_M_UCI_VALID = 0,
  HPS_M_UCI_BAD_A = 1,    /* A outside 12 to 1,706 */
  HPS_M_UCI_BAD_E = 2,    /* E odd or outside 18 to 8,192 */
  HPS_M_UCI_BAD_W = 3,    /* 4W + E above the bank */
  HPS_M_UCI_BAD_RATE = 4  /* K_r + n_PC above E_r */
};

typedef struct {
  int32_t K;                             /* K_r, payload part plus CRC */
  int32_t E;                             /* E_r */
  int32_t n;
  int32_t N;
  int32_t mode;                          /* hps_m_mode_t */
  int32_t n_pc;
  int32_t n_pc_wm;
  uint8_t info[HPS_M_UCI_N_MAX];         /* 1 at the K positions of c */
  uint8_t pc[HPS_M_UCI_N_MAX];           /* 1 at parity-check positions */
  uint8_t rm_frozen[HPS_M_UCI_N_MAX];    /* 1 where rate matching freezes u */
  uint16_t info_pos[HPS_M_UCI_K_MAX];    /* ascending, K entries used */
} hps_m_ucons_t;

typedef struct {
  int32_t A;
  int32_t E;
  int32_t W;                             /* first bank word of the job's LLRs */
  int32_t C;                             /* code blocks, 1 or 2 */
  int32_t filler;                        /* 1 when block 0 starts with a zero filler bit */
  int32_t L;                             /* CRC length, 6 or 11 */
  int32_t K;                             /* K_r */
  int32_t E_r;
  uint16_t n_rnti;
  uint16_t n_id;
  uint32_t c_init;
  hps_m_ucons_t cons;
  uint8_t c[2][HPS_M_UCI_K_MAX];         /* block r: filler, payload part, CRC */
  uint8_t u[2][HPS_M_UCI_N_MAX];         /* encoder input with parity-check bits */
  uint8_t d[2][HPS_M_UCI_N_MAX];         /* codeword */
  uint8_t e[2][HPS_M_UCI_E_MAX];         /* selected bits, before the coded-bit interleaver */
  uint8_t g[HPS_M_UCI_E_MAX];            /* both blocks interleaved and concatenated */
  uint8_t f[HPS_M_UCI_E_MAX];            /* scrambled */
  int16_t iq[HPS_M_UCI_E_MAX];           /* I of symbol i at 2i, Q at 2i + 1 */
} hps_m_uci_t;

/* payload a_0 is bit A - 1 of the 1,728-bit little-endian number in words */
void hps_m_uci_payload_from_words(const uint32_t *words, int A, uint8_t *bits);
void hps_m_uci_payload_to_words(const uint8_t *bits, int A, uint32_t *words);
/* sizes and construction of (A, E, W); HPS_M_UCI_VALID, or the first INVALID rule broken */
int hps_m_uci_sizes(int A, int E, int W, hps_m_uci_t *out);
uint32_t hps_m_uci_c_init(uint16_t n_rnti, uint16_t n_id);
void hps_m_uci_crc(const uint8_t *bits, int length, int L, uint8_t *crc);
int hps_m_uci_cons(int K, int E_r, int n_pc, int n_pc_wm, hps_m_ucons_t *cons);
void hps_m_uci_polar_encode(const uint8_t *c, const hps_m_ucons_t *cons, uint8_t *u, uint8_t *d);
int hps_m_uci_rate_match(const uint8_t *d, const hps_m_ucons_t *cons, uint8_t *e);
void hps_m_uci_channel_interleave(const uint8_t *e, int E_r, uint8_t *g);
void hps_m_uci_channel_deinterleave_index(int E_r, int32_t *index); /* g index -> e index */
int hps_m_encode_uci(const uint8_t *payload, int A, int E, int W, uint16_t n_rnti,
                     uint16_t n_id, hps_m_uci_t *out);
/* LLRs of block r of a UCI job in a bank into the N decoder LLRs (positive means 0);
   sizes comes from hps_m_uci_sizes with c_init filled in */
int hps_m_uci_rate_recover(const int8_t *bank, const hps_m_uci_t *sizes, int block,
                           int8_t *llr);

/* PBCH CODING, TS 38.212 7.1 AND TS 38.211 7.3.3.1 */
#define HPS_M_BCH_A 32
#define HPS_M_BCH_K (HPS_M_BCH_A + HPS_M_CRC_LEN)
#define HPS_M_BCH_E 864
#define HPS_M_BCH_AL 8             /* the rate recovery geometry of a PDCCH candidate */
#define HPS_M_BCH_WORDS (HPS_M_BCH_E / 4)
#define HPS_M_BCH_CELL_MAX 1007
#define HPS_M_BCH_NU_COUNT 8
#define HPS_M_BCH_M_SHORT 29       /* payload Gold bits per v, L_max 4 or 8 */
#define HPS_M_BCH_M_LONG 26        /* the same for L_max 64 */

/* results of the PBCH checks, in the order the rules are checked */
enum {
  HPS_M_BCH_VALID = 0,
  HPS_M_BCH_BAD_CELL = 1,  /* N_ID^cell above 1,007 */
  HPS_M_BCH_BAD_LMAX = 2,  /* L_max not 4, 8 or 64 */
  HPS_M_BCH_BAD_SSB = 3,   /* generate: SSB index not below L_max */
  HPS_M_BCH_BAD_KSSB = 4,  /* generate: kssb set with L_max 64 */
  HPS_M_BCH_BAD_MASK = 5,  /* decode: empty mask, or a nu that L_max does not have */
  HPS_M_BCH_BAD_W = 6      /* 4W + 864 above the bank */
};

typedef struct {
  uint32_t mib;   /* 24 bits, a_0 at bit 23 */
  int sfn4;       /* the SFN's four LSBs */
  int hrf;
  int ssb;        /* SSB index */
  int kssb;       /* MSB of k_SSB */
  int lmax;       /* 4, 8 or 64 */
  int cell;       /* N_ID^cell */
} hps_m_bch_t;

typedef struct {
  int32_t nu;
  uint32_t payload;                  /* a_0 at bit 31, as every word below */
  uint32_t interleaved;
  uint32_t mask;
  uint32_t scrambled;
  hps_m_cons_t cons;
  uint8_t c[HPS_M_BCH_K];            /* scrambled payload then CRC */
  uint8_t c_il[HPS_M_BCH_K];         /* after CRC interleaving */
  uint8_t d[HPS_M_N_MAX];            /* codeword */
  uint8_t e[HPS_M_BCH_E];            /* rate matched */
  uint8_t f[HPS_M_BCH_E];            /* scrambled */
  int16_t iq[HPS_M_BCH_E];           /* I of symbol i at 2i, Q at 2i + 1 */
} hps_m_bch_code_t;

/* c(start) to c(start + length - 1) of the Gold sequence, counted from index 1,600 */
void hps_m_gold_at(uint32_t c_init, int start, int length, uint8_t *c);
int hps_m_bch_check(const hps_m_bch_t *job, int W);
int hps_m_bch_dec_check(int cell, int lmax, int mask, int W);
uint32_t hps_m_bch_payload(const hps_m_bch_t *job);
uint32_t hps_m_bch_interleave(uint32_t payload, int lmax);
uint32_t hps_m_bch_deinterleave(uint32_t interleaved, int lmax);
/* v is read from the unscrambled SFN positions of its argument, so a scrambled
   word gives the same mask */
uint32_t hps_m_bch_mask(uint32_t interleaved, int cell, int lmax);
uint32_t hps_m_bch_crc(uint32_t scrambled);
void hps_m_bch_cprime(const hps_m_bch_t *job, uint8_t cprime[HPS_M_BCH_K]);
int hps_m_bch_nu(int ssb, int lmax);
int hps_m_encode_bch(const hps_m_bch_t *job, hps_m_bch_code_t *out);
/* payload in payload order from the 32 decoded bits before the CRC */
uint32_t hps_m_bch_unscramble(uint32_t scrambled, int cell, int lmax);
/* the 864 LLRs from bank word W into the N = 512 decoder LLRs for hypothesis nu */
int hps_m_bch_rate_recover(const int8_t *bank, int W, int cell, int nu, const hps_m_cons_t *cons,
                           int8_t *llr);

#ifdef __cplusplus
}
#endif

#endif
