#ifndef HPS_M_TOP_H
#define HPS_M_TOP_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* TIMING OF THE BLOCK AS SEEN AT ITS PORTS */
#define HPS_TOP_STROBE_HOLD 4   /* cycles of strobe processing, the strobe cycle included */
#define HPS_TOP_KILL_SLACK 2    /* cycles after an ABORT write completes in which a report may still escape */
#define HPS_TOP_QUEUE_DEPTH 64
#define HPS_TOP_DECODE_TABLE 128
#define HPS_TOP_HIT_RECORDS 256
#define HPS_TOP_UCI_STORE 4     /* result store entries of UCI decode jobs */

/* STATUS CODES */
#define HPS_TOP_OK 0
#define HPS_TOP_ABORTED 1
#define HPS_TOP_OVERRUN 2
#define HPS_TOP_LATE 3
#define HPS_TOP_INVALID 4

/* SETUP AND EVENTS, each with the cycle it happened in */
void hps_top_init(int seed);
void hps_top_reset(long long cycle);
int hps_top_apb(long long start, long long end, int write, int addr, int data, int strb,
                int pslverr, int prdata);
void hps_top_strobe(long long cycle);
int hps_top_llr_beat(long long cycle, int tdata, int tuser, int tlast);
void hps_top_dispatch(int is_search, int seq, long long cycle);
void hps_top_unit_report(int is_search, int seq, int status, long long cycle);
void hps_top_chan_beat(int seq, int index, long long cycle);
void hps_top_pay_entry(int seq, int entry, long long cycle);
void hps_top_pay_release(int entry, long long cycle);
int hps_top_clear_range(int first, int last);
int hps_top_sym_beat(long long cycle, int tdata, int tuser, int tlast);
int hps_top_rpt_beat(long long cycle, long long data, int last);
const char *hps_top_report_text(void);
int hps_top_finish(long long cycle);
void hps_top_assert_fail(const char *text);

/* INTERRUPT, FLAGS AND CORE EVENTS */
int hps_top_irq_expected(long long cycle);
int hps_top_irq_sample(long long cycle, int irq);
int hps_top_flag_reports(int flag);
int hps_top_both_finishes(void);
int hps_top_hits(void);
int hps_top_udec_found(void);
int hps_top_both_finish(long long cycle, int slot, int code0, int cce0, int a0, int c_init0,
                        int code1, int cce1, int a1, int c_init1);

/* COVER POINTS, filled in by hps_top_finish */
int hps_top_cover_points(void);
const char *hps_top_cover_name(int index);
long long hps_top_cover_count(int index);

/* STATE FOR THE TESTBENCH */
int hps_top_outstanding(void);
int hps_top_gain(void);
int hps_top_slot(void);
int hps_top_slot_loaded(void);
int hps_top_errors(void);
int hps_top_checks(void);
const char *hps_top_message(void);
int hps_top_note_count(void);
const char *hps_top_note(int index);

/* EQUALIZER AND DEMAPPER MODEL: the current llr command stages a candidate */
int hps_top_eq_stage(void);
int hps_top_eq_words(int slot);
int hps_top_eq_word(int slot, int index);
void hps_top_eq_clear(int slot);

/* NOISE SAMPLES OF THE SYMBOL STREAM */
int hps_top_noise_open(const char *path);
void hps_top_noise_close(void);

/* UNIT CHECKS FOR THE MONITORS */
void hps_mon_clear(void);
void hps_mon_put(int index, int word);
int hps_mon_get(int index);
const char *hps_mon_message(void);
int hps_mon_cbits(int a, int rnti);
int hps_mon_cons(int k, int e);
int hps_mon_encode(int n_log2);
int hps_mon_rate_match(int n_log2, int mode, int al_code, int c_init);
int hps_mon_quantize(int x, int gain);
int hps_mon_bank_word(int bank, int word, int slot);
int hps_mon_rate_recover(int slot, int al_code, int cce, int a, int c_init);
int hps_mon_decode(int a, int n_log2);
int hps_mon_cfg(int epoch, int ue);
int hps_mon_stop(int slot, int al_code, int k);
int hps_mon_ucons(int k, int e);
int hps_mon_uci(int seq, int epoch, int block);
int hps_mon_udec(int slot, int llr_start, int e_r, int block, int c_init);
int hps_mon_udecode(int k, int e, int crc_len);
int hps_mon_bch(int seq);
int hps_mon_bdec(int slot, int llr_start, int c_init, int nu);
int hps_mon_bdecode(void);

#ifdef __cplusplus
}
#endif

#endif
