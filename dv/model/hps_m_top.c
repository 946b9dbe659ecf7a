#include "hps_m_top.h"

#include <math.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "hps_m_chan.h"
#include "hps_m_cmd.h"
#include "hps_m_gen.h"
#include "hps_m_scl.h"

/* REGISTER MAP */
#define REG_ID 0x000
#define REG_STATUS 0x004
#define REG_IRQ_STATUS 0x008
#define REG_IRQ_ENABLE 0x00C
#define REG_SLOT 0x010
#define REG_SLOT_LOAD 0x014
#define REG_EPOCH 0x018
#define REG_COMMIT 0x01C
#define REG_ABORT 0x020
#define REG_GAIN 0x024
#define REG_LLR_DROP_COUNT 0x028
#define REG_OVERRUN_COUNT 0x02C
#define REG_LATE_COUNT 0x030
#define REG_SEQUENCE 0x034
#define REG_TABLE_FULL_COUNT 0x038
#define REG_HITS_DROPPED_COUNT 0x03C
#define REG_GEN_DESC 0x100
#define REG_GEN_PUSH 0x120
#define REG_SRCH_DESC 0x140
#define REG_SRCH_PUSH 0x170
#define REG_UCI_PAYLOAD 0x200
#define REG_SHADOW_UE 0x400
#define REG_ACTIVE_UE 0x600
#define REG_SHADOW_STOP 0x800
#define REG_ACTIVE_STOP 0xA00
#define STOP_AL_STRIDE 0x40
#define STOP_BIN_STRIDE 0x10
#define UE_STRIDE 0x20
#define ID_VALUE 0x48505301u

#define IRQ_PUSH_FULL 0x01u
#define IRQ_LLR_DROP 0x02u
#define IRQ_LATE_COMMIT 0x04u
#define IRQ_OVERRUN 0x08u
#define IRQ_ADDR_ERROR 0x10u
#define IRQ_TABLE_FULL 0x20u
#define IRQ_HITS_DROPPED 0x40u
#define IRQ_ALL 0x7Fu
#define IRQ_BITS 7
#define IRQ_SETTLE 8 /* cycles an event may take to reach IRQ_STATUS and irq */

#define UE_COUNT 8
#define UE_WORDS 6
#define GEN_WORDS 8
#define SRCH_WORDS 12
#define AL_CODES 5
#define STARTS_PER_AL 8
#define BANK_LLRS 8192
#define BANK_WORDS 2048
#define CCE_COUNT 75
#define LLRS_PER_CCE 108
#define KIND_SHIFT 30 /* two-bit KIND at 31:30 of the descriptor words */
#define KIND_PDCCH 0
#define KIND_PBCH 1
#define KIND_UCI 2
#define KIND_RESERVED 3
#define UCI_PAYLOAD_REGS 54
#define UCI_ENTRIES 8
#define UCI_COPY_CYCLES 27 /* 64-bit payload words copied after a UCI push */
#define UCI_FREE_SETTLE 3  /* cycles before a released entry is surely free for a push */

/* REPORT HEADER FLAGS */
#define HEADER_SEARCH_BIT 3
#define HEADER_TABLE_FULL_BIT 49
#define HEADER_HITS_DROPPED_BIT 50
#define HEADER_KIND_SHIFT 61 /* two-bit KIND at 62:61 */
#define FLAG_TABLE_FULL 0
#define FLAG_HITS_DROPPED 1
#define FLAG_COUNTERS 2

#define IMAGES 4
#define EPOCH_HISTORY 16
#define SLOT_HISTORY 16
#define MESSAGES 256
#define MESSAGE_LEN 512
#define NOTES 64
#define RPT_BEATS_MAX (1 + 4 * 512)

/* word states of a slot image */
#define WORD_EMPTY 0
#define WORD_STREAM 1
#define WORD_LOOP 2
#define WORD_UNSURE 3

static const uint32_t ue_masks[UE_WORDS] = {0x03FF00F1u, 0x0000FFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu,
                                            0x0000FFFFu, 0x03FFFFFFu};
/* fields of every descriptor form */
static const uint32_t gen_masks[GEN_WORDS] = {0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu,
                                              0xFFFFFFFFu, 0xFFFFFFFFu, 0x3FFFFFFFu,
                                              0x3FFFFFFFu, 0xC007FFFFu};
static const uint32_t srch_masks[SRCH_WORDS] = {0xC007FFFFu, 0x3FFFFFFFu, 0x7F7F7FFFu,
                                                0x7F7F7F7Fu, 0x7F7F7F7Fu, 0x7F7F7F7Fu,
                                                0x7F7F7F7Fu, 0x7F7F7F7Fu, 0x7F7F7F7Fu,
                                                0x7F7F7F7Fu, 0x7F7F7F7Fu, 0x7F7F7F7Fu};

/* TYPES */

typedef struct {
  int valid;
  int rnti_valid;
  int nid;
  int nrnti;
  int rnti[4];
  int size[2];
  int uci_rnti;
  int uci_nid;
} ue_t;

typedef struct {
  long long from;
  long long until;
  int status;
} kill_t;

typedef struct {
  int is_search;
  int seq;
  int slot;
  int ue;
  uint32_t desc[SRCH_WORDS];
  long long push_cycle;
  int push_epoch;
  int late;
  long long restamp_cycle;
  int restamp_epoch;
  int kill_count;
  kill_t kill[4];
  long long dispatch_cycle;
  long long unit_cycle;
  int gain;
  int unit_status;
  int loop_applied;
  int loop_status;   /* the outcome its loopback words were set by */
  int cleared;       /* the block cleared the valid bits of its range */
  int framed;  /* counted as a frame of a frame error run */
  int reported;
  int checked;
  int status;  /* as reported */
  /* symbol packet */
  int sym_beats;
  int sym_closed;
  int sym_truncated;
  int16_t *sym_iq;  /* observed noisy I and Q, 2 per symbol */
  int16_t *chan_iq; /* noisy I and Q from the noise model, 2 per symbol drawn */
  int32_t *chan_v;  /* the same before the 16-bit saturation, as the quantizer takes them */
  int chan_draws;
  /* report kept for a deferred check */
  long long *beats;
  int beat_count;
  /* UCI payload and its entry in the payload memory */
  int kind;
  uint32_t payload[UCI_PAYLOAD_REGS];
  int pay_entry;     /* -1 until known */
  unsigned pay_choices;
  long long pay_release;
  /* encoded job, kept for the epoch it was encoded with */
  void *coded;
  int coded_epoch;
  int coded_status;
} job_t;

typedef struct {
  int slot;
  int in_use;
  int8_t llr[BANK_LLRS];
  uint8_t state[BANK_WORDS];
} image_t;

typedef struct {
  int slot;
  int used;
  int words;
  int8_t llr[BANK_LLRS];
} eq_packet_t;

typedef struct {
  int key_al;
  int key_cce;
  int key_a;
  uint32_t key_c_init;
  hps_m_scl_result_t result;
  int8_t llr[HPS_M_N_MAX];
  hps_m_cons_t cons;
  int cycles;  /* first reported cycle count, -1 unknown */
} decode_t;

typedef struct {
  int rnti;
  int al_code;
  int cce;
  int a;
  int size_index;
  int metric;
  uint32_t payload[5];
  int decode;  /* index into the window's decode list */
} hit_t;

typedef struct {
  int slot;
  int count;
  int capacity;
  decode_t *list;
} window_t;

typedef uint16_t stop_table_t[HPS_M_STOP_AL_CODES][HPS_M_STOP_K_BINS][HPS_M_STOP_POINTS];

/* Counter of search report headers with one flag. A header leaving in the
   take cycle of an access is not yet in a read, and adds one to a write. */
typedef struct {
  uint32_t value;
  uint32_t before;  /* value before the last header */
  long long cycle;  /* cycle the last header left */
} flag_count_t;

typedef struct {
  /* register file */
  uint32_t shadow[UE_COUNT][UE_WORDS];
  uint32_t active[2][UE_COUNT][UE_WORDS];
  uint32_t history[EPOCH_HISTORY][UE_COUNT][UE_WORDS];
  int history_epoch[EPOCH_HISTORY];
  stop_table_t stop_shadow;
  stop_table_t stop_active[2];
  stop_table_t stop_history[EPOCH_HISTORY];
  uint32_t gen_desc[GEN_WORDS];
  uint32_t srch_desc[SRCH_WORDS];
  uint32_t gen_raw[GEN_WORDS];  /* staging words as written, undefined bits kept */
  uint32_t srch_raw[SRCH_WORDS];
  int epoch;
  int commit_armed;
  int commit_target;
  int slot_loaded;
  int slot;
  int previous_slot;
  int slot_load_armed;
  int slot_load_value;
  int slot_epoch[SLOT_HISTORY];
  int slot_epoch_tag[SLOT_HISTORY];
  long long slot_start_cycle;
  int gain;
  uint32_t irq_status;
  uint32_t irq_unsure;
  uint32_t irq_enable;
  long long irq_changed;                /* last cycle the model moved IRQ_STATUS or IRQ_ENABLE */
  long long irq_set_cycle[IRQ_BITS];
  uint32_t llr_drop_count;
  int llr_drop_unsure;
  uint32_t late_count;
  uint32_t overrun_base;
  long long overrun_base_cycle;
  flag_count_t flag_count[FLAG_COUNTERS];
  int gen_seq;
  int srch_seq;
  uint32_t uci_stage[UCI_PAYLOAD_REGS];
  int pay_owner[UCI_ENTRIES];            /* job index, -1 when free */
  long long pay_release[UCI_ENTRIES];    /* cycle the entry was last released */
  long long copy_end;                    /* last cycle of the payload copy */
  char report_text[40000];

  /* jobs of both queues, in push order */
  job_t *jobs;
  int job_count;
  int job_capacity;
  int gen_next;   /* first gen job without a report */
  int srch_next;

  /* LLR stream framing */
  int llr_seen_first;
  int llr_open;
  int llr_slot;
  int llr_word;
  long long strobe_cycle;
  int held;         /* a beat of a later slot taken into the port register */
  int held_slot;
  int held_word;
  int8_t held_llr[4];

  image_t image[IMAGES];
  eq_packet_t eq[IMAGES];
  window_t window[IMAGES];

  /* report being received */
  long long rpt[RPT_BEATS_MAX];
  int rpt_count;

  /* symbol packet being received */
  int sym_job;

  uint64_t random_state;
  FILE *noise_file;
  hps_m_chan_t chan;  /* noise source, one draw per symbol beat hps_chan accepts */
  int chan_known;     /* every draw since reset was seen */

  char message[MESSAGES][MESSAGE_LEN];
  int message_head;
  int message_count;
  int errors;
  int checks;
  char note[NOTES][MESSAGE_LEN];
  int note_count;
} model_t;

static model_t *top;

/* run totals, kept across port resets */
static int total_status[2][8];
static int total_hits;
static int total_truncated;
static int total_loop_checks;
static int total_metric_checks;
static int total_flag_reports[4]; /* OK search reports with SKIPPED, TABLE_FULL, HITS_DROPPED */
static int total_both_finish;      /* both cores finishing in one cycle with a shared consumer */
static long long total_irq_checks;
static int total_frames;           /* loopback frames searched, and those without their hit */
static int total_frame_errors;
static int total_noise_decodes;    /* decodes of noise-only candidates, and those the stop ended */
static int total_noise_stops;
static int noise_stop_wanted;      /* a noise-only candidate was staged with stop */
static int total_udec_status[8];
static int total_udec_found;       /* UCI loopback payloads decoded again */
static int total_bdec_status[8];

/* COVER POINTS, printed one a line as "cover NAME COUNT" */
enum {
  COVER_GEN_OK,
  COVER_GEN_ABORTED,
  COVER_GEN_OVERRUN,
  COVER_GEN_LATE,
  COVER_GEN_INVALID,
  COVER_SEARCH_OK,
  COVER_SEARCH_ABORTED,
  COVER_SEARCH_OVERRUN,
  COVER_SEARCH_LATE,
  COVER_SEARCH_INVALID,
  COVER_HIT_AL1,
  COVER_HIT_AL2,
  COVER_HIT_AL4,
  COVER_HIT_AL8,
  COVER_HIT_AL16,
  COVER_HIT_REPETITION,
  COVER_HIT_PUNCTURING,
  COVER_HIT_SHORTENING,
  COVER_HIT_AL1_LAST_PUNCTURING,
  COVER_HIT_AL1_FIRST_SHORTENING,
  COVER_HIT_AL2_LAST_PUNCTURING,
  COVER_HIT_AL2_FIRST_SHORTENING,
  COVER_SHARED_DECODE,
  COVER_SKIPPED,
  COVER_RNTI_NOT_CONFIGURED,
  COVER_TABLE_FULL,
  COVER_HITS_DROPPED,
  COVER_BOTH_FINISH,
  COVER_TRUNCATED_ABORTED,
  COVER_TRUNCATED_OVERRUN,
  COVER_COMMIT_IN_STROBE,
  COVER_PUSH_IN_STROBE,
  COVER_LATE_COMMIT,
  COVER_PUSH_FULL_GEN,
  COVER_PUSH_FULL_SEARCH,
  COVER_UNMAPPED_ACCESS,
  COVER_LLR_DROP_BEFORE_START,
  COVER_LLR_DROP_AFTER_LAST,
  COVER_LLR_DROP_PAST_SLOT,
  COVER_LLR_DROP_PAST_WORD,
  COVER_UCI_OK,
  COVER_UCI_ABORTED,
  COVER_UCI_OVERRUN,
  COVER_UCI_LATE,
  COVER_UCI_INVALID,
  COVER_UCI_TWO_BLOCKS,
  COVER_UCI_FILLER,
  COVER_UCI_PARITY,
  COVER_UCI_PARITY_WM,
  COVER_UCI_REPETITION,
  COVER_UCI_PUNCTURING,
  COVER_UCI_SHORTENING,
  COVER_UCI_N1024,
  COVER_UCI_STRADDLE,
  COVER_UCI_TAIL,
  COVER_UCI_BANK_END,
  COVER_UCI_TRUNCATED,
  COVER_UCI_CLEARED,
  COVER_UCI_NO_ENTRY,
  COVER_UDEC_OK,
  COVER_UDEC_ABORTED,
  COVER_UDEC_OVERRUN,
  COVER_UDEC_LATE,
  COVER_UDEC_INVALID,
  COVER_UDEC_TWO_BLOCKS,
  COVER_UDEC_BLOCK_PASS,
  COVER_UDEC_BLOCK_FAIL,
  COVER_UDEC_PASS_AND_FAIL,
  COVER_UDEC_FILLER,
  COVER_UDEC_PARITY_WM,
  COVER_UDEC_REPETITION,
  COVER_UDEC_PUNCTURING,
  COVER_UDEC_SHORTENING,
  COVER_UDEC_N1024,
  COVER_UDEC_A12_E36,
  COVER_UDEC_BANK_END,
  COVER_UDEC_STORE_FULL,
  COVER_UDEC_WITH_PDCCH,
  COVER_UDEC_LOOPBACK,
  COVER_UDEC_MISSING,
  COVER_KIND_RESERVED,
  COVER_PBCH_OK,
  COVER_PBCH_ABORTED,
  COVER_PBCH_OVERRUN,
  COVER_PBCH_LATE,
  COVER_PBCH_INVALID,
  COVER_PBCH_LMAX4,
  COVER_PBCH_LMAX8,
  COVER_PBCH_LMAX64,
  COVER_PBCH_V0,
  COVER_PBCH_V1,
  COVER_PBCH_V2,
  COVER_PBCH_V3,
  COVER_PBCH_HRF0,
  COVER_PBCH_HRF1,
  COVER_PBCH_KSSB,
  COVER_PBCH_SSB63,
  COVER_PBCH_CELL0,
  COVER_PBCH_CELL1007,
  COVER_PBCH_INVALID_CELL,
  COVER_PBCH_INVALID_LMAX,
  COVER_PBCH_INVALID_SSB,
  COVER_PBCH_INVALID_KSSB,
  COVER_PBCH_INVALID_W,
  COVER_PBCH_BANK_END,
  COVER_PBCH_LOOP_ABORTED,
  COVER_PBCH_LOOP_OVERRUN,
  COVER_BDEC_OK,
  COVER_BDEC_ABORTED,
  COVER_BDEC_OVERRUN,
  COVER_BDEC_LATE,
  COVER_BDEC_INVALID,
  COVER_BDEC_LMAX4,
  COVER_BDEC_LMAX8,
  COVER_BDEC_LMAX64,
  COVER_BDEC_FULL_MASK,
  COVER_BDEC_SINGLE_MASK,
  COVER_BDEC_PASS,
  COVER_BDEC_FAIL,
  COVER_BDEC_MISSING,
  COVER_BDEC_TABLE_FULL,
  COVER_BDEC_LOOPBACK,
  COVER_POINTS
};

static const char *const cover_names[COVER_POINTS] = {
    "report_gen_ok",
    "report_gen_aborted",
    "report_gen_overrun",
    "report_gen_late",
    "report_gen_invalid",
    "report_search_ok",
    "report_search_aborted",
    "report_search_overrun",
    "report_search_late",
    "report_search_invalid",
    "hit_al1",
    "hit_al2",
    "hit_al4",
    "hit_al8",
    "hit_al16",
    "hit_repetition",
    "hit_puncturing",
    "hit_shortening",
    "hit_al1_last_puncturing",
    "hit_al1_first_shortening",
    "hit_al2_last_puncturing",
    "hit_al2_first_shortening",
    "shared_decode",
    "skipped_candidate",
    "rnti_not_configured",
    "table_full_ok",
    "hits_dropped_ok",
    "both_finish",
    "truncated_aborted",
    "truncated_overrun",
    "commit_in_strobe",
    "push_in_strobe",
    "late_commit",
    "push_full_gen",
    "push_full_search",
    "unmapped_access",
    "llr_drop_before_start",
    "llr_drop_after_last",
    "llr_drop_past_slot",
    "llr_drop_past_word",
    "uci_gen_ok",
    "uci_gen_aborted",
    "uci_gen_overrun",
    "uci_gen_late",
    "uci_gen_invalid",
    "uci_two_blocks",
    "uci_filler",
    "uci_parity_check",
    "uci_parity_check_wm",
    "uci_repetition",
    "uci_puncturing",
    "uci_shortening",
    "uci_n1024",
    "uci_symbol_straddles",
    "uci_tail_word",
    "uci_bank_end",
    "uci_truncated",
    "uci_loopback_cleared",
    "uci_push_no_entry",
    "udec_ok",
    "udec_aborted",
    "udec_overrun",
    "udec_late",
    "udec_invalid",
    "udec_two_blocks",
    "udec_block_pass",
    "udec_block_fail",
    "udec_pass_and_fail",
    "udec_filler",
    "udec_parity_check_wm",
    "udec_repetition",
    "udec_puncturing",
    "udec_shortening",
    "udec_n1024",
    "udec_a12_e36",
    "udec_bank_end",
    "udec_store_full",
    "udec_with_pdcch",
    "udec_loopback_found",
    "udec_missing",
    "kind_reserved_refused",
    "pbch_gen_ok",
    "pbch_gen_aborted",
    "pbch_gen_overrun",
    "pbch_gen_late",
    "pbch_gen_invalid",
    "pbch_lmax4",
    "pbch_lmax8",
    "pbch_lmax64",
    "pbch_v0",
    "pbch_v1",
    "pbch_v2",
    "pbch_v3",
    "pbch_hrf0",
    "pbch_hrf1",
    "pbch_kssb",
    "pbch_ssb63",
    "pbch_cell0",
    "pbch_cell1007",
    "pbch_invalid_cell",
    "pbch_invalid_lmax",
    "pbch_invalid_ssb",
    "pbch_invalid_kssb",
    "pbch_invalid_w",
    "pbch_bank_end",
    "pbch_loop_aborted",
    "pbch_loop_overrun",
    "bdec_ok",
    "bdec_aborted",
    "bdec_overrun",
    "bdec_late",
    "bdec_invalid",
    "bdec_lmax4",
    "bdec_lmax8",
    "bdec_lmax64",
    "bdec_full_mask",
    "bdec_single_mask",
    "bdec_pass",
    "bdec_fail",
    "bdec_missing",
    "bdec_table_full",
    "bdec_loopback_found",
};

static long long cover_count[COVER_POINTS];

static void judge_ready(void);
static void llr_drop(long long cycle, int unsure);

/* MESSAGES */

static void fail(const char *format, ...) {
  top->errors++;
  if (top->message_count == MESSAGES) return;
  int index = (top->message_head + top->message_count) % MESSAGES;
  va_list args;
  va_start(args, format);
  vsnprintf(top->message[index], MESSAGE_LEN, format, args);
  va_end(args);
  top->message_count++;
}

static void note(const char *format, ...) {
  if (top->note_count == NOTES) return;
  va_list args;
  va_start(args, format);
  vsnprintf(top->note[top->note_count], MESSAGE_LEN, format, args);
  va_end(args);
  top->note_count++;
}

static void check(int condition, const char *format, ...) {
  top->checks++;
  if (condition) return;
  top->errors++;
  if (top->message_count == MESSAGES) return;
  int index = (top->message_head + top->message_count) % MESSAGES;
  va_list args;
  va_start(args, format);
  vsnprintf(top->message[index], MESSAGE_LEN, format, args);
  va_end(args);
  top->message_count++;
}

const char *hps_top_message(void) {
  static char out[MESSAGE_LEN];
  if (!top || top->message_count == 0) return "";
  snprintf(out, sizeof out, "%s", top->message[top->message_head]);
  top->message_head = (top->message_head + 1) % MESSAGES;
  top->message_count--;
  return out;
}

int hps_top_errors(void) { return top ? top->errors : 0; }
int hps_top_checks(void) { return top ? top->checks : 0; }
int hps_top_note_count(void) { return top ? top->note_count : 0; }
const char *hps_top_note(int index) {
  return top && index >= 0 && index < top->note_count ? top->note[index] : "";
}

/* SMALL HELPERS */

static int slot_diff(int a, int b) { return (int16_t)(uint16_t)(a - b); }

static uint64_t draw(void) {
  uint64_t z = (top->random_state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static double gaussian(void) {
  double u1 = ((double)(draw() >> 11) + 1.0) / 9007199254740993.0;
  double u2 = (double)(draw() >> 11) / 9007199254740992.0;
  return sqrt(-2.0 * log(u1)) * cos(6.283185307179586 * u2);
}

static ue_t ue_decode(const uint32_t *words) {
  ue_t ue;
  ue.valid = (int)(words[0] & 1u);
  ue.rnti_valid = (int)((words[0] >> 4) & 0xFu);
  ue.nid = (int)((words[0] >> 16) & 0x3FFu);
  ue.nrnti = (int)(words[1] & 0xFFFFu);
  ue.rnti[0] = (int)(words[2] & 0xFFFFu);
  ue.rnti[1] = (int)(words[2] >> 16);
  ue.rnti[2] = (int)(words[3] & 0xFFFFu);
  ue.rnti[3] = (int)(words[3] >> 16);
  ue.size[0] = (int)(words[4] & 0xFFu);
  ue.size[1] = (int)((words[4] >> 8) & 0xFFu);
  ue.uci_rnti = (int)(words[5] & 0xFFFFu);
  ue.uci_nid = (int)((words[5] >> 16) & 0x3FFu);
  return ue;
}

static int history_index(int epoch) {
  for (int i = 0; i < EPOCH_HISTORY; i++)
    if (top->history_epoch[i] == epoch) return i;
  return -1;
}

static ue_t ue_of_epoch(int epoch, int ue) {
  int index = history_index(epoch);
  if (index < 0) {
    fail("model: configuration of epoch %d is no longer held", epoch);
    index = 0;
  }
  return ue_decode(top->history[index][ue]);
}

static int epoch_of_slot(int slot) {
  int index = slot & (SLOT_HISTORY - 1);
  return top->slot_epoch_tag[index] == slot ? top->slot_epoch[index] : -1;
}

/* INTERRUPT */

static void irq_set(uint32_t bits, long long cycle, int unsure) {
  if (unsure)
    top->irq_unsure |= bits;
  else
    top->irq_status |= bits;
  for (int b = 0; b < IRQ_BITS; b++)
    if (bits & (1u << b)) top->irq_set_cycle[b] = cycle;
  top->irq_changed = cycle;
}

/* Bits whose last setting event may not have reached IRQ_STATUS yet */
static uint32_t irq_recent(long long cycle) {
  uint32_t bits = 0;
  for (int b = 0; b < IRQ_BITS; b++)
    if (cycle - top->irq_set_cycle[b] < IRQ_SETTLE) bits |= 1u << b;
  return bits;
}

/* irq is the OR of the enabled sticky bits: 1 or 0 where the model knows it,
   -1 while a recent change may still be on its way or an enabled bit is unsure */
int hps_top_irq_expected(long long cycle) {
  if (!top || cycle - top->irq_changed < IRQ_SETTLE) return -1;
  uint32_t enabled = top->irq_enable & IRQ_ALL;
  if (top->irq_status & ~top->irq_unsure & enabled) return 1;
  if (top->irq_unsure & enabled) return -1;
  return 0;
}

int hps_top_irq_sample(long long cycle, int irq) {
  int expected = hps_top_irq_expected(cycle);
  if (expected < 0) return 0;
  total_irq_checks++;
  int errors = top->errors;
  check(irq == expected, "cycle %lld: irq %d, IRQ_STATUS 0x%02x and IRQ_ENABLE 0x%02x give %d",
        cycle, irq, top->irq_status, top->irq_enable, expected);
  return top->errors - errors;
}

/* GENERATE DESCRIPTOR FIELDS */

static int gen_a(const job_t *job) { return (int)((job->desc[5] >> 16) & 0xFFu); }
static int gen_rnti(const job_t *job) { return (int)(job->desc[6] & 0xFFFFu); }
static int gen_al_code(const job_t *job) { return (int)((job->desc[6] >> 19) & 7u); }
static int gen_cce(const job_t *job) { return (int)((job->desc[6] >> 22) & 0x7Fu); }
static int gen_snr(const job_t *job) { return (int16_t)(job->desc[7] & 0xFFFFu); }
static int gen_noise_off(const job_t *job) { return (int)((job->desc[7] >> 16) & 1u); }
static int gen_loop(const job_t *job) { return (int)((job->desc[7] >> 17) & 1u); }
static int gen_sym(const job_t *job) { return (int)((job->desc[7] >> 18) & 1u); }
static int gen_uci(const job_t *job) { return !job->is_search && job->kind == KIND_UCI; }
static int gen_bch(const job_t *job) { return !job->is_search && job->kind == KIND_PBCH; }

/* UCI FORM */
static int uci_a(const job_t *job) { return (int)((job->desc[5] >> 16) & 0x7FFu); }
static int uci_e(const job_t *job) { return (int)(job->desc[6] & 0x3FFFu); }
static int uci_w(const job_t *job) { return (int)((job->desc[6] >> 19) & 0x7FFu); }

typedef struct {
  int C;
  int filler;
  int L;
  int K;
  int E_r;
  int n_pc;
  int n_pc_wm;
} uci_shape_t;

/* Block sizes of a UCI job; 0 when the descriptor is valid, else the number
   of the first INVALID rule it breaks */
static int uci_shape(int A, int E, int W, uci_shape_t *shape) {
  memset(shape, 0, sizeof(*shape));
  if (A < HPS_M_UCI_A_MIN || A > HPS_M_UCI_A_MAX) return 1;
  if ((E & 1) || E < HPS_M_UCI_E_MIN || E > HPS_M_UCI_E_MAX) return 2;
  if (4 * W + E > BANK_LLRS) return 3;
  shape->C = (A >= 1013 || (A >= 360 && E >= 1088)) ? 2 : 1;
  int a_prime = shape->C == 2 ? 2 * ((A + 1) / 2) : A;
  shape->filler = a_prime - A;
  shape->L = A >= 20 ? 11 : 6;
  shape->K = a_prime / shape->C + shape->L;
  shape->E_r = E / shape->C;
  shape->n_pc = A <= 19 ? 3 : 0;
  shape->n_pc_wm = shape->n_pc && shape->E_r - shape->K + 3 > 192;
  if (shape->K + shape->n_pc > shape->E_r) return 4;
  return 0;
}

static int uci_descriptor_ok(const job_t *job) {
  uci_shape_t shape;
  return uci_shape(uci_a(job), uci_e(job), uci_w(job), &shape) == 0;
}

/* UCI DECODE FORM */
static int udec(const job_t *job) { return job->is_search && job->kind == KIND_UCI; }
static int udec_a(const job_t *job) { return (int)(job->desc[1] & 0x7FFu); }
static int udec_e(const job_t *job) { return (int)((job->desc[1] >> 16) & 0x3FFFu); }
static int udec_w(const job_t *job) { return (int)(job->desc[2] & 0x7FFu); }

static int udec_descriptor_ok(const job_t *job) {
  uci_shape_t shape;
  return uci_shape(udec_a(job), udec_e(job), udec_w(job), &shape) == 0;
}

/* Code blocks of a UCI decode job, 0 when it is INVALID by its fields */
static int udec_blocks(const job_t *job) {
  uci_shape_t shape;
  return uci_shape(udec_a(job), udec_e(job), udec_w(job), &shape) == 0 ? shape.C : 0;
}

/* PBCH FORM */
static const int lmax_of_code[4] = {4, 8, 64, 0};
static int bch_lmax_code(const job_t *job) { return (int)((job->desc[5] >> 28) & 3u); }
static int bch_w(const job_t *job) { return (int)((job->desc[6] >> 19) & 0x7FFu); }

static hps_m_bch_t bch_fields(const job_t *job) {
  hps_m_bch_t fields;
  fields.mib = job->desc[0] & 0xFFFFFFu;
  fields.sfn4 = (int)((job->desc[5] >> 16) & 0xFu);
  fields.hrf = (int)((job->desc[5] >> 20) & 1u);
  fields.ssb = (int)((job->desc[5] >> 21) & 0x3Fu);
  fields.kssb = (int)((job->desc[5] >> 27) & 1u);
  fields.lmax = lmax_of_code[bch_lmax_code(job)];
  fields.cell = (int)(job->desc[6] & 0x3FFu);
  return fields;
}

/* HPS_M_BCH_VALID, or the first INVALID rule the descriptor breaks */
static int bch_rule(const job_t *job) {
  hps_m_bch_t fields = bch_fields(job);
  return hps_m_bch_check(&fields, bch_w(job));
}

/* PBCH DECODE FORM */
static int bdec(const job_t *job) { return job->is_search && job->kind == KIND_PBCH; }
static int bdec_cell(const job_t *job) { return (int)(job->desc[1] & 0x3FFu); }
static int bdec_lmax_code(const job_t *job) { return (int)((job->desc[1] >> 12) & 3u); }
static int bdec_lmax(const job_t *job) { return lmax_of_code[bdec_lmax_code(job)]; }
static unsigned bdec_mask(const job_t *job) { return (job->desc[1] >> 16) & 0xFFu; }
static int bdec_w(const job_t *job) { return (int)(job->desc[2] & 0x7FFu); }

static int bdec_rule(const job_t *job) {
  return hps_m_bch_dec_check(bdec_cell(job), bdec_lmax(job), (int)bdec_mask(job), bdec_w(job));
}

static int bdec_descriptor_ok(const job_t *job) { return bdec_rule(job) == HPS_M_BCH_VALID; }

/* Decode-table entries of a PBCH decode job, one per hypothesis */
static int bdec_entries(const job_t *job) {
  if (!bdec_descriptor_ok(job)) return 0;
  int count = 0;
  for (unsigned mask = bdec_mask(job); mask; mask >>= 1) count += (int)(mask & 1u);
  return count;
}

/* LLRs, symbols and loopback words of a generate job of any kind */
static int gen_e(const job_t *job) {
  if (gen_bch(job)) return HPS_M_BCH_E;
  return gen_uci(job) ? uci_e(job) : LLRS_PER_CCE << (gen_al_code(job) & 7);
}
static int gen_first_word(const job_t *job) {
  if (gen_bch(job)) return bch_w(job);
  return gen_uci(job) ? uci_w(job) : 27 * gen_cce(job);
}
static int gen_words(const job_t *job) { return (gen_e(job) + 3) / 4; }

static int pdcch_descriptor_ok(const job_t *job) {
  int a = gen_a(job);
  int code = gen_al_code(job);
  if (a < 12 || a > 140 || code > 4) return 0;
  int al = 1 << code;
  if (a + 24 > LLRS_PER_CCE * al) return 0;
  if (gen_cce(job) + al > CCE_COUNT) return 0;
  return 1;
}

static int gen_descriptor_ok(const job_t *job) {
  if (gen_bch(job)) return bch_rule(job) == HPS_M_BCH_VALID;
  return gen_uci(job) ? uci_descriptor_ok(job) : pdcch_descriptor_ok(job);
}

static int gen_symbols(const job_t *job) { return gen_descriptor_ok(job) ? gen_e(job) / 2 : 0; }

static int srch_count(const job_t *job, int code) {
  int count = (int)((job->desc[1] >> (4 * code)) & 0xFu);
  return count > STARTS_PER_AL ? STARTS_PER_AL : count;
}

static int srch_start(const job_t *job, int code, int index) {
  uint32_t word = job->desc[2 + 2 * code + index / 4];
  return (int)((word >> (8 * (index % 4))) & 0x7Fu);
}

/* INIT AND RESET */

static void clear_state(void) {
  uint64_t random_state = top->random_state;
  FILE *noise_file = top->noise_file;
  for (int i = 0; i < top->job_count; i++) {
    free(top->jobs[i].sym_iq);
    free(top->jobs[i].chan_iq);
    free(top->jobs[i].chan_v);
    free(top->jobs[i].beats);
    free(top->jobs[i].coded);
  }
  free(top->jobs);
  for (int i = 0; i < IMAGES; i++) free(top->window[i].list);

  char message[MESSAGES][MESSAGE_LEN];
  int head = top->message_head;
  int count = top->message_count;
  int errors = top->errors;
  int checks = top->checks;
  char note_text[NOTES][MESSAGE_LEN];
  int notes = top->note_count;
  memcpy(message, top->message, sizeof message);
  memcpy(note_text, top->note, sizeof note_text);

  eq_packet_t eq[IMAGES];
  memcpy(eq, top->eq, sizeof eq);

  memset(top, 0, sizeof(*top));
  top->random_state = random_state;
  top->noise_file = noise_file;
  memcpy(top->message, message, sizeof message);
  memcpy(top->note, note_text, sizeof note_text);
  memcpy(top->eq, eq, sizeof eq);
  top->message_head = head;
  top->message_count = count;
  top->errors = errors;
  top->checks = checks;
  top->note_count = notes;

  top->gain = 0x00F8;
  hps_m_chan_reset(&top->chan);
  top->chan_known = 1;
  for (int i = 0; i < EPOCH_HISTORY; i++) top->history_epoch[i] = -1;
  top->history_epoch[0] = 0;
  memcpy(top->stop_shadow, hps_m_stop_reset, sizeof(stop_table_t));
  memcpy(top->stop_active[0], hps_m_stop_reset, sizeof(stop_table_t));
  memcpy(top->stop_active[1], hps_m_stop_reset, sizeof(stop_table_t));
  memcpy(top->stop_history[0], hps_m_stop_reset, sizeof(stop_table_t));
  for (int b = 0; b < IRQ_BITS; b++) top->irq_set_cycle[b] = -1000000;
  for (int i = 0; i < SLOT_HISTORY; i++) top->slot_epoch_tag[i] = -1;
  top->sym_job = -1;
  top->overrun_base_cycle = -1;
  for (int f = 0; f < FLAG_COUNTERS; f++) top->flag_count[f].cycle = -1000000;
  top->strobe_cycle = -1000000;
  for (int i = 0; i < IMAGES; i++) top->image[i].slot = -1;
  for (int e = 0; e < UCI_ENTRIES; e++) {
    top->pay_owner[e] = -1;
    top->pay_release[e] = -1000000;
  }
  top->copy_end = -1000000;
}

void hps_top_init(int seed) {
  if (!top) top = (model_t *)calloc(1, sizeof(model_t));
  memset(total_status, 0, sizeof total_status);
  total_hits = 0;
  total_truncated = 0;
  total_loop_checks = 0;
  total_metric_checks = 0;
  memset(total_flag_reports, 0, sizeof total_flag_reports);
  total_irq_checks = 0;
  total_both_finish = 0;
  total_frames = 0;
  total_frame_errors = 0;
  total_noise_decodes = 0;
  total_noise_stops = 0;
  noise_stop_wanted = 0;
  memset(total_udec_status, 0, sizeof total_udec_status);
  total_udec_found = 0;
  memset(total_bdec_status, 0, sizeof total_bdec_status);
  memset(cover_count, 0, sizeof cover_count);
  top->random_state = 0xA5A5000000000000ull ^ (uint64_t)(uint32_t)seed;
  for (int i = 0; i < IMAGES; i++) top->eq[i].used = 0;
  clear_state();
}

void hps_top_reset(long long cycle) {
  note("port reset at cycle %lld", cycle);
  for (int i = 0; i < top->job_count; i++)
    if (!top->jobs[i].reported) note("job %s seq %d of slot %d ended by the port reset",
                                     top->jobs[i].is_search ? "search" : "gen", top->jobs[i].seq,
                                     top->jobs[i].slot);
  clear_state();
  top->irq_changed = cycle;
}

/* SLOT IMAGES: bank contents of one slot */

static image_t *image_of(int slot) {
  for (int i = 0; i < IMAGES; i++)
    if (top->image[i].in_use && top->image[i].slot == slot) return &top->image[i];
  return NULL;
}

static image_t *image_start(int slot) {
  image_t *image = &top->image[slot & (IMAGES - 1)];
  memset(image, 0, sizeof(*image));
  image->slot = slot;
  image->in_use = 1;
  return image;
}

static void image_write(image_t *image, int word, const int8_t *llr, int source) {
  if (!image || word < 0 || word >= BANK_WORDS) return;
  uint8_t old = image->state[word];
  memcpy(&image->llr[4 * word], llr, 4);
  if (old == WORD_UNSURE || (old != WORD_EMPTY && old != source))
    image->state[word] = WORD_UNSURE;
  else
    image->state[word] = (uint8_t)source;
}

static void image_unsure(image_t *image, int first_word, int last_word) {
  if (!image) return;
  for (int w = first_word; w <= last_word && w < BANK_WORDS; w++)
    if (w >= 0) image->state[w] = WORD_UNSURE;
}

/* KILL AND STATUS RULES */

static void add_kill(job_t *job, long long from, long long until, int status) {
  if (job->late || job->kill_count == 4) return;
  job->kill[job->kill_count].from = from;
  job->kill[job->kill_count].until = until;
  job->kill[job->kill_count].status = status;
  job->kill_count++;
}

/* Epochs the job may report: the push epoch, or the epoch of its slot when
   the strobe that began the slot restamped it while still queued. */
static int epoch_choices(const job_t *job, int *epochs) {
  if (job->restamp_cycle < 0) {
    epochs[0] = job->push_epoch;
    return 1;
  }
  long long d = job->dispatch_cycle;
  if (d >= 0 && d < job->restamp_cycle) {
    epochs[0] = job->push_epoch;
    return 1;
  }
  if (d >= job->restamp_cycle + HPS_TOP_STROBE_HOLD) {
    epochs[0] = job->restamp_epoch;
    return 1;
  }
  epochs[0] = job->restamp_epoch;
  if (job->push_epoch == job->restamp_epoch) return 1;
  epochs[1] = job->push_epoch;
  return 2;
}

/* Status if nothing kills the job, for one epoch */
static int base_status(const job_t *job, int epoch) {
  if (job->late) return HPS_TOP_LATE;
  if (gen_bch(job)) return gen_descriptor_ok(job) ? HPS_TOP_OK : HPS_TOP_INVALID;
  if (bdec(job)) return bdec_descriptor_ok(job) ? HPS_TOP_OK : HPS_TOP_INVALID;
  ue_t ue = ue_of_epoch(epoch, job->ue);
  if (!ue.valid) return HPS_TOP_INVALID;
  if (!job->is_search && !gen_descriptor_ok(job)) return HPS_TOP_INVALID;
  if (udec(job) && !udec_descriptor_ok(job)) return HPS_TOP_INVALID;
  return HPS_TOP_OK;
}

/* Bit mask of the statuses the job may report. A kill takes effect somewhere
   in [from, until]; the job is past its reach once its report was offered
   (or, for a job rejected at dispatch, once it was dispatched). */
static unsigned kill_choices(const job_t *job, int base, long long decisive) {
  if (decisive < 0) decisive = job->unit_cycle;
  if (decisive < 0) decisive = 0x7FFFFFFFFFFFFFFFll;

  unsigned allowed = 0;
  for (int k = 0; k < job->kill_count; k++) {
    const kill_t *kill = &job->kill[k];
    if (decisive > kill->until) return allowed | (1u << kill->status);
    if (decisive >= kill->from) allowed |= 1u << kill->status;
  }
  return allowed | (1u << base);
}

static unsigned status_choices(const job_t *job, int epoch) {
  int base = base_status(job, epoch);
  if (base == HPS_TOP_LATE) return 1u << HPS_TOP_LATE;
  if (base != HPS_TOP_INVALID) return kill_choices(job, base, job->unit_cycle);
  unsigned allowed = kill_choices(job, base, job->dispatch_cycle);
  /* The field checks of a UCI or PBCH decode job may sit anywhere from the
     dispatch register to the search unit's output, so kills up to its report
     count. */
  if ((udec(job) && ue_of_epoch(epoch, job->ue).valid) || bdec(job))
    allowed |= kill_choices(job, base, job->unit_cycle);
  return allowed;
}

/* REGISTER FILE */

static uint32_t strobe_mask(int strb) {
  uint32_t mask = 0;
  for (int b = 0; b < 4; b++)
    if (strb & (1 << b)) mask |= 0xFFu << (8 * b);
  return mask;
}

static void rw_write(uint32_t *reg, uint32_t data, int strb, uint32_t mask) {
  uint32_t bytes = strobe_mask(strb) & mask;
  *reg = (*reg & ~bytes) | (data & bytes);
}

/* A job that has not been dispatched may sit in the dispatch register once its
   window is open or it is a token; one whose window is still ahead cannot. */
static int may_be_dispatching(const job_t *job) {
  if (job->late || job->kill_count) return 1;
  if (!top->slot_loaded) return 0;
  int d = slot_diff(job->slot, top->slot);
  return job->is_search ? d < 0 : d <= 0;
}

static int queued_jobs(int is_search, int *low) {
  int pushed = 0;
  int dispatched = 0;
  const job_t *head = NULL;
  for (int i = 0; i < top->job_count; i++) {
    const job_t *job = &top->jobs[i];
    if (job->is_search != is_search) continue;
    pushed++;
    if (job->dispatch_cycle >= 0 || job->reported)
      dispatched++;
    else if (!head)
      head = job;
  }
  int high = pushed - dispatched;
  *low = high > 0 && head && may_be_dispatching(head) ? high - 1 : high;
  return high;
}

static uint32_t overrun_count_range(uint32_t *high) {
  uint32_t low = top->overrun_base;
  *high = low;
  for (int i = 0; i < top->job_count; i++) {
    const job_t *job = &top->jobs[i];
    int hit = 0;
    int maybe = 0;
    for (int k = 0; k < job->kill_count; k++) {
      if (job->kill[k].status != HPS_TOP_OVERRUN) continue;
      if (job->kill[k].from <= top->overrun_base_cycle) continue;
      if (job->reported) {
        hit = job->status == HPS_TOP_OVERRUN;
      } else {
        int epochs[2];
        epoch_choices(job, epochs);
        unsigned allowed = status_choices(job, epochs[0]);
        if (allowed == (1u << HPS_TOP_OVERRUN))
          hit = 1;
        else if (allowed & (1u << HPS_TOP_OVERRUN))
          maybe = 1;
      }
    }
    if (hit) low++;
    if (hit || maybe) (*high)++;
  }
  return low;
}

/* FLAG COUNTERS */

static flag_count_t *flag_count_of(int addr) {
  return &top->flag_count[addr == REG_TABLE_FULL_COUNT ? FLAG_TABLE_FULL : FLAG_HITS_DROPPED];
}

static const char *flag_count_name(int addr) {
  return addr == REG_TABLE_FULL_COUNT ? "TABLE_FULL_COUNT" : "HITS_DROPPED_COUNT";
}

/* register value in the take cycle of an access */
static uint32_t flag_count_at(const flag_count_t *count, long long take) {
  return count->cycle == take ? count->before : count->value;
}

static void flag_count_event(flag_count_t *count, long long cycle) {
  count->before = count->value;
  if (count->value != 0xFFFFFFFFu) count->value++;
  count->cycle = cycle;
}

static void flag_count_write(flag_count_t *count, uint32_t data, int strb, long long take) {
  uint32_t reg = flag_count_at(count, take);
  rw_write(&reg, data, strb, 0xFFFFFFFFu);
  if (count->cycle == take && reg != 0xFFFFFFFFu) reg++;
  count->value = reg;
  count->before = reg;
  count->cycle = -1000000;
}

/* A search report header counts its flags and sets their status bits */
static void header_flags(long long cycle, uint64_t header) {
  if (!((header >> HEADER_SEARCH_BIT) & 1)) return;
  if ((header >> HEADER_TABLE_FULL_BIT) & 1) {
    flag_count_event(&top->flag_count[FLAG_TABLE_FULL], cycle);
    irq_set(IRQ_TABLE_FULL, cycle, 0);
  }
  if ((header >> HEADER_HITS_DROPPED_BIT) & 1) {
    flag_count_event(&top->flag_count[FLAG_HITS_DROPPED], cycle);
    irq_set(IRQ_HITS_DROPPED, cycle, 0);
  }
}

/* PAYLOAD MEMORY */

/* Free entries a UCI push taken in cycle take surely sees, and those released
   so recently that it may or may not see them */
static void pay_free_sets(long long take, unsigned *sure, unsigned *recent) {
  *sure = 0;
  *recent = 0;
  for (int e = 0; e < UCI_ENTRIES; e++) {
    if (top->pay_owner[e] >= 0) continue;
    if (take - top->pay_release[e] >= UCI_FREE_SETTLE)
      *sure |= 1u << e;
    else
      *recent |= 1u << e;
  }
}

static int lowest_bit(unsigned bits) {
  for (int b = 0; b < 32; b++)
    if (bits & (1u << b)) return b;
  return -1;
}

/* A staging write or UCI push is taken only after the copy of the last push */
static void check_copy_wait(int addr, long long end) {
  check(end > top->copy_end, "access to 0x%03x completed in cycle %lld, inside the payload copy "
        "that ends in cycle %lld", addr, end, top->copy_end);
}

static int push_job(int is_search, long long cycle, int pslverr) {
  int low = 0;
  int high = queued_jobs(is_search, &low);
  const char *name = is_search ? "search" : "generate";
  int kind = (int)(((is_search ? top->srch_desc[0] : top->gen_desc[7]) >> KIND_SHIFT) & 3u);

  /* KIND 3 is refused whatever the queue holds. Whether a full queue also
     sets PUSH_FULL is not stated. */
  if (kind == KIND_RESERVED) {
    check(pslverr, "%s push of KIND %d completed without pslverr", name, kind);
    if (!pslverr) return 0;
    cover_count[COVER_KIND_RESERVED]++;
    irq_set(IRQ_ADDR_ERROR, cycle, 0);
    if (low >= HPS_TOP_QUEUE_DEPTH || high >= HPS_TOP_QUEUE_DEPTH) irq_set(IRQ_PUSH_FULL, cycle, 1);
    return 0;
  }

  int must_fail = low >= HPS_TOP_QUEUE_DEPTH;
  int may_pass = high < HPS_TOP_QUEUE_DEPTH;
  unsigned sure = 0;
  unsigned recent = 0;
  int uci_push = kind == KIND_UCI && !is_search;
  if (uci_push) {
    check_copy_wait(REG_GEN_PUSH, cycle);
    pay_free_sets(cycle - 1, &sure, &recent);
    if (!sure && !recent) must_fail = 1;
    if (!sure) may_pass = 0;
  }
  if (must_fail)
    check(pslverr, "%s%s push (%d queued, free payload entries 0x%02x) completed without pslverr",
          uci_push ? "UCI " : "", name, low, sure | recent);
  else if (may_pass)
    check(!pslverr, "%s%s push with %d queued got pslverr", uci_push ? "UCI " : "", name, high);
  if (pslverr) {
    if (uci_push && !sure && low < HPS_TOP_QUEUE_DEPTH)
      cover_count[COVER_UCI_NO_ENTRY]++;
    else
      cover_count[is_search ? COVER_PUSH_FULL_SEARCH : COVER_PUSH_FULL_GEN]++;
    irq_set(IRQ_PUSH_FULL, cycle, 0);
    return 0;
  }

  if (top->job_count == top->job_capacity) {
    top->job_capacity = top->job_capacity ? 2 * top->job_capacity : 256;
    top->jobs = (job_t *)realloc(top->jobs, sizeof(job_t) * (size_t)top->job_capacity);
  }
  job_t *job = &top->jobs[top->job_count++];
  memset(job, 0, sizeof(*job));
  job->is_search = is_search;
  job->push_cycle = cycle;
  job->dispatch_cycle = -1;
  job->unit_cycle = -1;
  job->restamp_cycle = -1;
  job->gain = top->gain;
  if (is_search) {
    memcpy(job->desc, top->srch_desc, sizeof top->srch_desc);
    job->slot = (int)(job->desc[0] & 0xFFFFu);
    job->ue = kind == KIND_PBCH ? 0 : (int)((job->desc[0] >> 16) & 7u);
    job->seq = top->srch_seq;
    top->srch_seq = (top->srch_seq + 1) & 0xFF;
    job->kind = kind;
  } else {
    memcpy(job->desc, top->gen_desc, sizeof top->gen_desc);
    job->slot = (int)(job->desc[5] & 0xFFFFu);
    job->ue = kind == KIND_PBCH ? 0 : (int)((job->desc[6] >> 16) & 7u);
    job->seq = top->gen_seq;
    top->gen_seq = (top->gen_seq + 1) & 0xFF;
    job->kind = kind;
  }

  /* lowest free entry, or one just released below it */
  job->pay_entry = -1;
  job->pay_release = -1;
  if (gen_uci(job)) {
    memcpy(job->payload, top->uci_stage, sizeof top->uci_stage);
    int entry = lowest_bit(sure ? sure : recent);
    job->pay_choices = sure ? (1u << entry) | (recent & ((1u << entry) - 1u)) : recent;
    job->pay_entry = entry;
    if (entry >= 0) top->pay_owner[entry] = top->job_count - 1;
    top->copy_end = cycle + UCI_COPY_CYCLES - 1;
  }

  /* window rules at the push */
  int restamp = 1;
  job->push_epoch = top->epoch;
  if (top->slot_loaded) {
    int d = slot_diff(job->slot, top->slot);
    int closed = is_search ? d < -1 : d < 0;
    if (closed) {
      job->late = 1;
      restamp = 0;
      if (top->late_count != 0xFFFFFFFFu) top->late_count++;
    } else if (d == 0) {
      restamp = 0;
    } else if (d == -1) {
      int previous = epoch_of_slot((job->slot) & 0xFFFF);
      job->push_epoch = previous >= 0 ? previous : top->epoch;
      restamp = 0;
    }
  }
  job->restamp_cycle = restamp ? -2 : -1; /* -2: waiting for its slot */
  return 1;
}

static void apply_abort(int slot, long long start, long long end) {
  for (int i = 0; i < top->job_count; i++) {
    job_t *job = &top->jobs[i];
    if (job->slot != slot || job->push_cycle >= end) continue;
    add_kill(job, start, end + HPS_TOP_KILL_SLACK, HPS_TOP_ABORTED);
    /* ended while it waits for its slot, so no strobe restamps it */
    if (job->restamp_cycle == -2) job->restamp_cycle = -1;
  }
}

/* Threshold word at addr in the table starting at base: 1 and its AL code, K bin
   and checkpoint, or 0 for an address outside it or word 3 of a bin group */
static int stop_word(int addr, int base, int *code, int *bin, int *point) {
  int offset = addr - base;
  if (offset < 0 || offset >= HPS_M_STOP_AL_CODES * STOP_AL_STRIDE) return 0;
  *code = offset / STOP_AL_STRIDE;
  *bin = (offset % STOP_AL_STRIDE) / STOP_BIN_STRIDE;
  *point = (offset % STOP_BIN_STRIDE) / 4;
  return *point < HPS_M_STOP_POINTS;
}

static uint32_t reg_read(int addr, int *error) {
  int code, bin, point;
  *error = 0;
  if (stop_word(addr, REG_SHADOW_STOP, &code, &bin, &point))
    return top->stop_shadow[code][bin][point];
  if (stop_word(addr, REG_ACTIVE_STOP, &code, &bin, &point))
    return top->stop_active[top->epoch & 1][code][bin][point];
  if (addr >= REG_SHADOW_UE && addr < REG_SHADOW_UE + UE_COUNT * UE_STRIDE &&
      (addr & (UE_STRIDE - 1)) < 4 * UE_WORDS)
    return top->shadow[(addr - REG_SHADOW_UE) / UE_STRIDE][(addr & (UE_STRIDE - 1)) / 4];
  if (addr >= REG_ACTIVE_UE && addr < REG_ACTIVE_UE + UE_COUNT * UE_STRIDE &&
      (addr & (UE_STRIDE - 1)) < 4 * UE_WORDS)
    return top->active[top->epoch & 1][(addr - REG_ACTIVE_UE) / UE_STRIDE]
                      [(addr & (UE_STRIDE - 1)) / 4];
  if (addr >= REG_GEN_DESC && addr < REG_GEN_DESC + 4 * GEN_WORDS)
    return top->gen_desc[(addr - REG_GEN_DESC) / 4];
  if (addr >= REG_SRCH_DESC && addr < REG_SRCH_DESC + 4 * SRCH_WORDS)
    return top->srch_desc[(addr - REG_SRCH_DESC) / 4];
  if (addr >= REG_UCI_PAYLOAD && addr < REG_UCI_PAYLOAD + 4 * UCI_PAYLOAD_REGS)
    return top->uci_stage[(addr - REG_UCI_PAYLOAD) / 4];
  switch (addr) {
    case REG_ID: return ID_VALUE;
    case REG_IRQ_STATUS: return top->irq_status;
    case REG_IRQ_ENABLE: return top->irq_enable;
    case REG_SLOT: return top->slot_loaded ? (uint32_t)top->slot : 0u;
    case REG_SLOT_LOAD:
      return (uint32_t)top->slot_load_value | (top->slot_load_armed ? 0x80000000u : 0u);
    case REG_EPOCH: return (uint32_t)top->epoch;
    case REG_COMMIT:
      return (uint32_t)top->commit_target | (top->commit_armed ? 0x80000000u : 0u);
    case REG_GAIN: return (uint32_t)top->gain;
    case REG_LLR_DROP_COUNT: return top->llr_drop_count;
    case REG_LATE_COUNT: return top->late_count;
    case REG_TABLE_FULL_COUNT: return top->flag_count[FLAG_TABLE_FULL].value;
    case REG_HITS_DROPPED_COUNT: return top->flag_count[FLAG_HITS_DROPPED].value;
    case REG_SEQUENCE: return (uint32_t)(top->gen_seq | (top->srch_seq << 8));
    case REG_STATUS:
    case REG_OVERRUN_COUNT:
    case REG_ABORT:
    case REG_GEN_PUSH:
    case REG_SRCH_PUSH: return 0;
    default: *error = 1; return 0;
  }
}

int hps_top_apb(long long start, long long end, int write, int addr, int data, int strb,
                int pslverr, int prdata) {
  int errors = top->errors;
  addr &= 0xFFC;
  uint32_t value = (uint32_t)data;
  int error = 0;
  uint32_t expected = reg_read(addr, &error);

  if (!write) {
    check(pslverr == error, "read of 0x%03x: pslverr %d, expected %d", addr, pslverr, error);
    if (error) {
      cover_count[COVER_UNMAPPED_ACCESS]++;
      irq_set(IRQ_ADDR_ERROR, end, 0);
      return top->errors - errors;
    }
    uint32_t got = (uint32_t)prdata;
    if (addr == REG_STATUS) {
      int gen_low, srch_low;
      int gen_high = queued_jobs(0, &gen_low);
      int srch_high = queued_jobs(1, &srch_low);
      int gen_count = (int)(got & 0x7Fu);
      int srch_count = (int)((got >> 8) & 0x7Fu);
      uint32_t flags = (top->commit_armed ? 1u << 16 : 0u) | (top->slot_loaded ? 1u << 17 : 0u) |
                       (top->slot_load_armed ? 1u << 18 : 0u);
      check(gen_count >= gen_low && gen_count <= gen_high,
            "STATUS.GEN_COUNT %d outside %d..%d", gen_count, gen_low, gen_high);
      check(srch_count >= srch_low && srch_count <= srch_high,
            "STATUS.SRCH_COUNT %d outside %d..%d", srch_count, srch_low, srch_high);
      check((got & 0xFFFF8080u) == flags, "STATUS flags 0x%08x, expected 0x%08x",
            got & 0xFFFF8080u, flags);
    } else if (addr == REG_OVERRUN_COUNT) {
      uint32_t high;
      uint32_t low = overrun_count_range(&high);
      check(got >= low && got <= high, "OVERRUN_COUNT %u outside %u..%u", got, low, high);
    } else if (addr == REG_TABLE_FULL_COUNT || addr == REG_HITS_DROPPED_COUNT) {
      uint32_t want = flag_count_at(flag_count_of(addr), end - 1);
      check(got == want, "%s %u, expected %u", flag_count_name(addr), got, want);
    } else if (addr == REG_IRQ_STATUS) {
      uint32_t recent = irq_recent(end);
      uint32_t sure = ~top->irq_unsure & ~recent & IRQ_ALL;
      check((got & sure) == (top->irq_status & sure) && (got & ~IRQ_ALL) == 0,
            "IRQ_STATUS 0x%02x, expected 0x%02x in bits 0x%02x", got, top->irq_status, sure);
      top->irq_status = (got & IRQ_ALL) | (top->irq_status & recent);
      top->irq_unsure = 0;
      top->irq_changed = end;
    } else if (addr == REG_LLR_DROP_COUNT && top->llr_drop_unsure) {
      check(got >= top->llr_drop_count && got <= top->llr_drop_count + (uint32_t)top->llr_drop_unsure,
            "LLR_DROP_COUNT %u outside %u..%u", got, top->llr_drop_count,
            top->llr_drop_count + (uint32_t)top->llr_drop_unsure);
      top->llr_drop_count = got;
      top->llr_drop_unsure = 0;
    } else if (addr >= REG_GEN_DESC && addr < REG_GEN_DESC + 4 * GEN_WORDS) {
      uint32_t raw = top->gen_raw[(addr - REG_GEN_DESC) / 4];
      check(got == expected || got == raw,
            "read of 0x%03x returned 0x%08x, expected 0x%08x (fields) or 0x%08x (as written)",
            addr, got, expected, raw);
    } else if (addr >= REG_SRCH_DESC && addr < REG_SRCH_DESC + 4 * SRCH_WORDS) {
      uint32_t raw = top->srch_raw[(addr - REG_SRCH_DESC) / 4];
      check(got == expected || got == raw,
            "read of 0x%03x returned 0x%08x, expected 0x%08x (fields) or 0x%08x (as written)",
            addr, got, expected, raw);
    } else {
      check(got == expected, "read of 0x%03x returned 0x%08x, expected 0x%08x", addr, got,
            expected);
    }
    return top->errors - errors;
  }

  /* writes */
  int in_strobe = start + 1 >= top->strobe_cycle &&
                  start + 1 < top->strobe_cycle + HPS_TOP_STROBE_HOLD;
  if (in_strobe && addr == REG_COMMIT) cover_count[COVER_COMMIT_IN_STROBE]++;
  if (in_strobe && (addr == REG_GEN_PUSH || addr == REG_SRCH_PUSH))
    cover_count[COVER_PUSH_IN_STROBE]++;
  int code, bin, point;
  if (stop_word(addr, REG_SHADOW_STOP, &code, &bin, &point)) {
    uint32_t reg = top->stop_shadow[code][bin][point];
    rw_write(&reg, value, strb, 0xFFFFu);
    top->stop_shadow[code][bin][point] = (uint16_t)reg;
  } else if (addr >= REG_SHADOW_UE && addr < REG_SHADOW_UE + UE_COUNT * UE_STRIDE &&
      (addr & (UE_STRIDE - 1)) < 4 * UE_WORDS) {
    int word = (addr & (UE_STRIDE - 1)) / 4;
    rw_write(&top->shadow[(addr - REG_SHADOW_UE) / UE_STRIDE][word], value, strb, ue_masks[word]);
  } else if (addr >= REG_GEN_DESC && addr < REG_GEN_DESC + 4 * GEN_WORDS) {
    int word = (addr - REG_GEN_DESC) / 4;
    rw_write(&top->gen_desc[word], value, strb, gen_masks[word]);
    rw_write(&top->gen_raw[word], value, strb, 0xFFFFFFFFu);
  } else if (addr >= REG_SRCH_DESC && addr < REG_SRCH_DESC + 4 * SRCH_WORDS) {
    int word = (addr - REG_SRCH_DESC) / 4;
    rw_write(&top->srch_desc[word], value, strb, srch_masks[word]);
    rw_write(&top->srch_raw[word], value, strb, 0xFFFFFFFFu);
  } else if (addr >= REG_UCI_PAYLOAD && addr < REG_UCI_PAYLOAD + 4 * UCI_PAYLOAD_REGS) {
    check_copy_wait(addr, end);
    rw_write(&top->uci_stage[(addr - REG_UCI_PAYLOAD) / 4], value, strb, 0xFFFFFFFFu);
  } else if (addr == REG_IRQ_STATUS) {
    /* a bit set just before the clear may land after it and stay set */
    uint32_t clear = value & strobe_mask(strb) & IRQ_ALL;
    uint32_t recent = irq_recent(end) & clear;
    top->irq_status &= ~clear;
    top->irq_unsure = (top->irq_unsure & ~clear) | recent;
    top->irq_changed = end;
  } else if (addr == REG_IRQ_ENABLE) {
    rw_write(&top->irq_enable, value, strb, IRQ_ALL);
    top->irq_changed = end;
  } else if (addr == REG_SLOT_LOAD) {
    uint32_t reg = (uint32_t)top->slot_load_value | (top->slot_load_armed ? 0x80000000u : 0u);
    rw_write(&reg, value, strb, 0x8000FFFFu);
    top->slot_load_value = (int)(reg & 0xFFFFu);
    top->slot_load_armed = (int)(reg >> 31);
  } else if (addr == REG_COMMIT) {
    uint32_t reg = (uint32_t)top->commit_target;
    rw_write(&reg, value, strb, 0xFFFFu);
    top->commit_target = (int)reg;
    top->commit_armed = 1;
  } else if (addr == REG_ABORT) {
    apply_abort((int)(value & 0xFFFFu), start, end);
  } else if (addr == REG_GAIN) {
    uint32_t reg = (uint32_t)top->gain;
    rw_write(&reg, value, strb, 0xFFFFu);
    top->gain = (int)reg;
  } else if (addr == REG_LLR_DROP_COUNT) {
    rw_write(&top->llr_drop_count, value, strb, 0xFFFFFFFFu);
    top->llr_drop_unsure = 0;
  } else if (addr == REG_OVERRUN_COUNT) {
    uint32_t high;
    uint32_t reg = overrun_count_range(&high);
    rw_write(&reg, value, strb, 0xFFFFFFFFu);
    top->overrun_base = reg;
    top->overrun_base_cycle = end;
  } else if (addr == REG_LATE_COUNT) {
    rw_write(&top->late_count, value, strb, 0xFFFFFFFFu);
  } else if (addr == REG_TABLE_FULL_COUNT || addr == REG_HITS_DROPPED_COUNT) {
    flag_count_write(flag_count_of(addr), value, strb, end - 1);
  } else if (addr == REG_GEN_PUSH) {
    push_job(0, end, pslverr);
    return top->errors - errors;
  } else if (addr == REG_SRCH_PUSH) {
    push_job(1, end, pslverr);
    return top->errors - errors;
  }
  check(pslverr == error, "write of 0x%03x: pslverr %d, expected %d", addr, pslverr, error);
  if (error) {
    cover_count[COVER_UNMAPPED_ACCESS]++;
    irq_set(IRQ_ADDR_ERROR, end, 0);
  }
  return top->errors - errors;
}

/* STROBE */

void hps_top_strobe(long long cycle) {
  if (!top->slot_loaded && !top->slot_load_armed) return;
  int previous_epoch = top->epoch;
  int slot = top->slot_load_armed ? top->slot_load_value : ((top->slot + 1) & 0xFFFF);
  if (top->slot_loaded) {
    int index = top->slot & (SLOT_HISTORY - 1);
    top->slot_epoch_tag[index] = top->slot;
    top->slot_epoch[index] = previous_epoch;
  }
  top->previous_slot = top->slot_loaded ? top->slot : -1;
  top->slot_load_armed = 0;
  top->slot_loaded = 1;
  top->slot = slot;
  top->strobe_cycle = cycle;

  /* commit */
  if (top->commit_armed && slot_diff(slot, top->commit_target) >= 0) {
    if (slot_diff(slot, top->commit_target) > 0) {
      cover_count[COVER_LATE_COMMIT]++;
      irq_set(IRQ_LATE_COMMIT, cycle, 0);
    }
    top->epoch = (top->epoch + 1) & 0xFFFF;
    memcpy(top->active[top->epoch & 1], top->shadow, sizeof top->shadow);
    int index = top->epoch & (EPOCH_HISTORY - 1);
    memcpy(top->history[index], top->shadow, sizeof top->shadow);
    memcpy(top->stop_active[top->epoch & 1], top->stop_shadow, sizeof(stop_table_t));
    memcpy(top->stop_history[index], top->stop_shadow, sizeof(stop_table_t));
    top->history_epoch[index] = top->epoch;
    top->commit_armed = 0;
  }
  int index = slot & (SLOT_HISTORY - 1);
  top->slot_epoch_tag[index] = slot;
  top->slot_epoch[index] = top->epoch;

  /* overrun, restamp */
  long long until = cycle + HPS_TOP_STROBE_HOLD - 1;
  for (int i = 0; i < top->job_count; i++) {
    job_t *job = &top->jobs[i];
    int d = slot_diff(job->slot, slot);
    if (job->is_search ? d < -1 : d < 0) {
      int before = job->kill_count;
      add_kill(job, cycle, until, HPS_TOP_OVERRUN);
      /* The bit is set when the OVERRUN header leaves, which the model
         learns only at the report's last beat */
      if (job->kill_count > before && !job->reported && job->unit_cycle < 0)
        irq_set(IRQ_OVERRUN, cycle, 1);
    }
    if (d == 0 && job->restamp_cycle == -2) {
      job->restamp_cycle = cycle;
      job->restamp_epoch = top->epoch;
    }
  }

  image_start(slot);
  if (top->held && top->held_slot == slot) {
    if (top->held_word < BANK_WORDS) {
      image_write(image_of(slot), top->held_word, top->held_llr, WORD_STREAM);
    } else {
      cover_count[COVER_LLR_DROP_PAST_WORD]++;
      llr_drop(cycle + HPS_TOP_STROBE_HOLD - 1, 0);
    }
    top->held = 0;
  }
  (void)previous_epoch;
}

/* LLR STREAM */

static void llr_drop(long long cycle, int unsure) {
  if (unsure) {
    top->llr_drop_unsure++;
    irq_set(IRQ_LLR_DROP, cycle, 1);
    return;
  }
  if (top->llr_drop_count != 0xFFFFFFFFu) top->llr_drop_count++;
  irq_set(IRQ_LLR_DROP, cycle, 0);
}

int hps_top_llr_beat(long long cycle, int tdata, int tuser, int tlast) {
  int errors = top->errors;
  int first = (tuser >> 16) & 1;
  int tag = tuser & 0xFFFF;
  int8_t llr[4];
  for (int j = 0; j < 4; j++) {
    int value = (tdata >> (8 * j)) & 0x3F;
    llr[j] = (int8_t)(value >= 32 ? value - 64 : value);
  }

  if (first) {
    top->llr_seen_first = 1;
    top->llr_open = 1;
    top->llr_slot = tag;
    top->llr_word = 0;
  }
  if (!top->llr_seen_first || !top->slot_loaded || !top->llr_open) {
    cover_count[top->llr_seen_first && top->slot_loaded ? COVER_LLR_DROP_AFTER_LAST
                                                        : COVER_LLR_DROP_BEFORE_START]++;
    llr_drop(cycle, 0);
    return top->errors - errors;
  }

  int word = top->llr_word++;
  if (tlast) top->llr_open = 0;

  /* beats of the old packet accepted during strobe processing still belong to
     the old slot, which the model holds as the previous one */
  int in_hold = cycle < top->strobe_cycle + HPS_TOP_STROBE_HOLD;
  int current = top->slot;
  int d = slot_diff(top->llr_slot, current);
  if (in_hold) {
    int old = top->previous_slot;
    if (top->llr_slot == old) {
      image_t *image = image_of(old);
      if (word < BANK_WORDS) {
        image_write(image, word, llr, WORD_STREAM);
        image_unsure(image, word, word);
      }
      llr_drop(cycle, 1);
      return top->errors - errors;
    }
    /* a beat of the new slot is held by the port until the slot starts and
       then lands in the new fill bank after its clear */
    if (d == 0) {
      if (word < BANK_WORDS) {
        image_write(image_of(current), word, llr, WORD_STREAM);
      } else {
        cover_count[COVER_LLR_DROP_PAST_WORD]++;
        llr_drop(cycle, 0);
      }
      return top->errors - errors;
    }
  }

  /* the port register takes one beat of a later slot and holds it until that
     slot starts; a second one must wait with tready low */
  if (d > 0) {
    check(!top->held, "second LLR beat of future slot %d accepted in slot %d at cycle %lld",
          top->llr_slot, current, cycle);
    top->held = 1;
    top->held_slot = top->llr_slot;
    top->held_word = word;
    memcpy(top->held_llr, llr, 4);
    return top->errors - errors;
  }
  if (d < 0 || word >= BANK_WORDS) {
    cover_count[d < 0 ? COVER_LLR_DROP_PAST_SLOT : COVER_LLR_DROP_PAST_WORD]++;
    llr_drop(cycle, 0);
    return top->errors - errors;
  }
  image_write(image_of(current), word, llr, WORD_STREAM);
  return top->errors - errors;
}

/* PIPELINE EVENTS FROM THE MONITORS */

static job_t *find_job(int is_search, int seq, int need_unreported) {
  for (int i = 0; i < top->job_count; i++) {
    job_t *job = &top->jobs[i];
    if (job->is_search != is_search || job->seq != seq) continue;
    if (need_unreported && job->reported) continue;
    return job;
  }
  return NULL;
}

void hps_top_dispatch(int is_search, int seq, long long cycle) {
  for (int i = 0; i < top->job_count; i++) {
    job_t *job = &top->jobs[i];
    if (job->is_search == is_search && job->seq == seq && job->dispatch_cycle < 0 &&
        !job->reported) {
      job->dispatch_cycle = cycle;
      job->gain = top->gain;
      if (udec(job) && !job->late && !job->kill_count && udec_descriptor_ok(job)) {
        int holding = 0;
        for (int k = 0; k < i; k++) {
          const job_t *other = &top->jobs[k];
          holding += udec(other) && other->dispatch_cycle >= 0 && !other->reported &&
                     !other->late && !other->kill_count && udec_descriptor_ok(other);
        }
        if (holding >= HPS_TOP_UCI_STORE) cover_count[COVER_UDEC_STORE_FULL]++;
      }
      return;
    }
  }
  fail("dispatch of %s seq %d at cycle %lld matches no queued job", is_search ? "search" : "gen",
       seq, cycle);
}

/* The entry a UCI job carries out of dispatch, which may differ from the
   model's pick only where a release came too close to the push */
void hps_top_pay_entry(int seq, int entry, long long cycle) {
  job_t *job = NULL;
  for (int i = 0; i < top->job_count && !job; i++)
    if (gen_uci(&top->jobs[i]) && top->jobs[i].seq == seq && !top->jobs[i].reported &&
        top->jobs[i].dispatch_cycle == cycle)
      job = &top->jobs[i];
  if (!job) {
    fail("UCI dispatch of gen seq %d at cycle %lld matches no queued UCI job", seq, cycle);
    return;
  }
  int index = (int)(job - top->jobs);
  if (entry == job->pay_entry) return;
  check(entry >= 0 && entry < UCI_ENTRIES && ((job->pay_choices >> entry) & 1u) &&
            top->pay_owner[entry] < 0,
        "gen seq %d carries payload entry %d, the lowest free entry at its push was %d", seq,
        entry, job->pay_entry);
  if (entry < 0 || entry >= UCI_ENTRIES || top->pay_owner[entry] >= 0) return;
  if (job->pay_entry >= 0 && top->pay_owner[job->pay_entry] == index)
    top->pay_owner[job->pay_entry] = -1;
  top->pay_owner[entry] = index;
  job->pay_entry = entry;
}

/* An entry is released by its job, the oldest UCI job still holding one, once
   that job is past dispatch */
void hps_top_pay_release(int entry, long long cycle) {
  job_t *job = NULL;
  for (int i = 0; i < top->job_count && !job; i++)
    if (gen_uci(&top->jobs[i]) && top->jobs[i].pay_release < 0 && top->jobs[i].pay_entry >= 0)
      job = &top->jobs[i];
  if (!job) {
    fail("payload entry %d released at cycle %lld, no job holds one", entry, cycle);
    return;
  }
  check(entry == job->pay_entry, "payload entry %d released at cycle %lld, gen seq %d holds %d",
        entry, cycle, job->seq, job->pay_entry);
  check(job->dispatch_cycle >= 0 && job->dispatch_cycle < cycle,
        "payload entry %d of gen seq %d released at cycle %lld before its dispatch", entry,
        job->seq, cycle);
  job->pay_release = cycle;
  if (entry >= 0 && entry < UCI_ENTRIES) {
    if (top->pay_owner[entry] == (int)(job - top->jobs)) top->pay_owner[entry] = -1;
    top->pay_release[entry] = cycle;
  }
}

static void try_loopback(job_t *job, int status);

void hps_top_unit_report(int is_search, int seq, int status, long long cycle) {
  for (int i = 0; i < top->job_count; i++) {
    job_t *job = &top->jobs[i];
    if (job->is_search == is_search && job->seq == seq && job->unit_cycle < 0 && !job->reported) {
      job->unit_cycle = cycle;
      job->unit_status = status;
      if (!is_search) try_loopback(job, status);
      return;
    }
  }
}

/* GENERATE JOB EXPECTATIONS */

static int job_epoch(const job_t *job);

/* The coded job under the configuration of one epoch, kept until asked for
   another epoch. NULL when the descriptor cannot be coded. */
static const void *gen_coded(job_t *job, int epoch) {
  if (job->coded && job->coded_epoch == epoch) return job->coded_status == 0 ? job->coded : NULL;
  free(job->coded);
  job->coded = NULL;
  job->coded_epoch = epoch;
  if (gen_bch(job)) {
    hps_m_bch_code_t *code = (hps_m_bch_code_t *)calloc(1, sizeof(hps_m_bch_code_t));
    hps_m_bch_t fields = bch_fields(job);
    int valid = gen_descriptor_ok(job);
    job->coded_status = valid ? hps_m_encode_bch(&fields, code) : -1;
    check(!valid || job->coded_status == 0, "model: PBCH job of gen seq %d is valid but cannot be coded",
          job->seq);
    job->coded = code;
    return job->coded_status == 0 ? job->coded : NULL;
  }
  ue_t ue = ue_of_epoch(epoch, job->ue);
  if (gen_uci(job)) {
    hps_m_uci_t *uci = (hps_m_uci_t *)calloc(1, sizeof(hps_m_uci_t));
    uint8_t payload[HPS_M_UCI_PAYLOAD_BITS];
    uci_shape_t shape;
    int rule = uci_shape(uci_a(job), uci_e(job), uci_w(job), &shape);
    if (rule == 0) hps_m_uci_payload_from_words(job->payload, uci_a(job), payload);
    job->coded_status = rule == 0 ? hps_m_encode_uci(payload, uci_a(job), uci_e(job), uci_w(job),
                                                     (uint16_t)ue.uci_rnti, (uint16_t)ue.uci_nid,
                                                     uci)
                                  : -1;
    if (rule == 0) {
      check(job->coded_status == 0, "model: UCI A %d E %d W %d is valid but cannot be coded",
            uci_a(job), uci_e(job), uci_w(job));
      check(job->coded_status != 0 ||
                (uci->C == shape.C && uci->filler == shape.filler && uci->L == shape.L &&
                 uci->K == shape.K && uci->E_r == shape.E_r &&
                 uci->cons.n_pc == shape.n_pc && uci->cons.n_pc_wm == shape.n_pc_wm &&
                 uci->c_init == ((uint32_t)ue.uci_rnti << 15) + (uint32_t)ue.uci_nid),
            "model: UCI A %d E %d coded as C %d K %d E_r %d n_PC %d+%d, the rules give C %d K "
            "%d E_r %d n_PC %d+%d",
            uci_a(job), uci_e(job), uci->C, uci->K, uci->E_r, uci->cons.n_pc, uci->cons.n_pc_wm,
            shape.C, shape.K, shape.E_r, shape.n_pc, shape.n_pc_wm);
    }
    job->coded = uci;
  } else {
    hps_m_dci_t *dci = (hps_m_dci_t *)calloc(1, sizeof(hps_m_dci_t));
    uint8_t payload[HPS_M_A_MAX];
    int valid = pdcch_descriptor_ok(job);
    if (valid) hps_m_payload_from_words(job->desc, gen_a(job), payload);
    job->coded_status = valid ? hps_m_encode_dci(payload, gen_a(job), (uint16_t)gen_rnti(job),
                                                 (uint16_t)ue.nrnti, (uint16_t)ue.nid,
                                                 1 << gen_al_code(job), dci)
                              : -1;
    job->coded = dci;
  }
  return job->coded_status == 0 ? job->coded : NULL;
}

/* Clean QPSK of the job, I of symbol i at 2i and Q at 2i + 1 */
static const int16_t *gen_iq(job_t *job, int epoch) {
  const void *coded = gen_coded(job, epoch);
  if (!coded) return NULL;
  if (gen_bch(job)) return ((const hps_m_bch_code_t *)coded)->iq;
  return gen_uci(job) ? ((const hps_m_uci_t *)coded)->iq : ((const hps_m_dci_t *)coded)->iq;
}

/* A symbol beat accepted by hps_chan: one draw of the noise source */
void hps_top_chan_beat(int seq, int index, long long cycle) {
  job_t *job = NULL;
  for (int i = 0; i < top->job_count; i++) {
    job_t *candidate = &top->jobs[i];
    if (!candidate->is_search && candidate->seq == seq && !candidate->reported &&
        candidate->dispatch_cycle >= 0 && candidate->chan_draws == index) {
      job = candidate;
      break;
    }
  }
  int16_t x[2] = {0, 0};
  int16_t y[2];
  hps_m_chan_sigma_t sigma;
  if (!job || !gen_descriptor_ok(job)) {
    fail("hps_chan took symbol %d of gen seq %d at cycle %lld, which the model cannot place",
         index, seq, cycle);
    hps_m_chan_sigma(0, &sigma);
    hps_m_chan_symbol(&top->chan, &sigma, 1, x, y);
    top->chan_known = 0;
    return;
  }
  int E = gen_e(job);
  const int16_t *iq = gen_iq(job, job_epoch(job));
  if (iq && index < E / 2) {
    x[0] = iq[2 * index];
    x[1] = iq[2 * index + 1];
  }
  hps_m_chan_sigma(gen_snr(job), &sigma);
  int32_t v[2];
  hps_m_chan_noisy(&top->chan, &sigma, gen_noise_off(job), x, v);
  if (!job->chan_iq) job->chan_iq = (int16_t *)calloc((size_t)E, sizeof(int16_t));
  if (!job->chan_v) job->chan_v = (int32_t *)calloc((size_t)E, sizeof(int32_t));
  if (index < E / 2 && top->chan_known) {
    for (int part = 0; part < 2; part++) {
      job->chan_iq[2 * index + part] = hps_m_chan_saturate(v[part]);
      job->chan_v[2 * index + part] = v[part];
    }
  }
  job->chan_draws++;
}

static int job_epoch(const job_t *job) {
  int epochs[2];
  epoch_choices(job, epochs);
  return epochs[0];
}

int hps_top_sym_beat(long long cycle, int tdata, int tuser, int tlast) {
  int errors = top->errors;
  int seq = tuser & 0xFF;
  int truncated = (tuser >> 8) & 1;

  job_t *job = top->sym_job >= 0 ? &top->jobs[top->sym_job] : NULL;
  if (!job || job->sym_closed) {
    job = NULL;
    for (int i = 0; i < top->job_count; i++) {
      job_t *candidate = &top->jobs[i];
      if (candidate->is_search || candidate->seq != seq || candidate->sym_beats ||
          candidate->sym_closed || candidate->reported)
        continue;
      job = candidate;
      top->sym_job = i;
      break;
    }
    if (!job) {
      fail("symbol beat with sequence %d at cycle %lld belongs to no generate job", seq, cycle);
      return top->errors - errors;
    }
    check(gen_sym(job), "gen seq %d sent symbols without SYM_OUT", seq);
    check(!job->late, "gen seq %d sent symbols although LATE", seq);
  }
  check(job->seq == seq, "symbol beat with sequence %d inside the packet of seq %d", seq,
        job->seq);

  int symbols = gen_symbols(job);
  const int16_t *iq = truncated ? NULL : gen_iq(job, job_epoch(job));

  if (truncated) {
    check(tlast && tdata == 0, "truncating beat of gen seq %d needs tlast and zero tdata", seq);
    check(job->sym_beats > 0, "gen seq %d sent a truncating beat without starting its packet",
          seq);
    job->sym_closed = 1;
    job->sym_truncated = 1;
  } else if (!iq) {
    fail("gen seq %d sent a symbol but its descriptor cannot be encoded", seq);
  } else {
    int i = job->sym_beats;
    int16_t got_i = (int16_t)(tdata & 0xFFFF);
    int16_t got_q = (int16_t)((tdata >> 16) & 0xFFFF);
    if (i >= symbols) {
      fail("gen seq %d sent symbol %d of %d", seq, i, symbols);
    } else {
      if (!job->sym_iq) job->sym_iq = (int16_t *)calloc((size_t)(2 * symbols), sizeof(int16_t));
      job->sym_iq[2 * i] = got_i;
      job->sym_iq[2 * i + 1] = got_q;
      int ideal_i = iq[2 * i];
      int ideal_q = iq[2 * i + 1];
      if (gen_noise_off(job)) {
        check(got_i == ideal_i && got_q == ideal_q,
              "gen seq %d symbol %d: got (%d, %d), expected (%d, %d)", seq, i, got_i, got_q,
              ideal_i, ideal_q);
      } else if (job->chan_iq && job->chan_draws > i && top->chan_known) {
        check(got_i == job->chan_iq[2 * i] && got_q == job->chan_iq[2 * i + 1],
              "gen seq %d symbol %d: got (%d, %d), the noise model gives (%d, %d)", seq, i, got_i,
              got_q, job->chan_iq[2 * i], job->chan_iq[2 * i + 1]);
        if (top->noise_file)
          fprintf(top->noise_file, "%d %d %d\n", gen_snr(job), got_i - ideal_i, got_q - ideal_q);
      } else {
        double sigma = 8192.0 * pow(10.0, -gen_snr(job) / 2000.0);
        double bound = 7.0 * sigma + 2.0;
        int ok_i = fabs((double)got_i - ideal_i) <= bound || got_i == 32767 || got_i == -32768;
        int ok_q = fabs((double)got_q - ideal_q) <= bound || got_q == 32767 || got_q == -32768;
        check(ok_i && ok_q, "gen seq %d symbol %d: (%d, %d) is more than 7 sigma from (%d, %d)",
              seq, i, got_i, got_q, ideal_i, ideal_q);
        if (top->noise_file)
          fprintf(top->noise_file, "%d %d %d\n", gen_snr(job), got_i - ideal_i, got_q - ideal_q);
      }
      job->sym_beats++;
    }
    check(tlast == (job->sym_beats == symbols), "gen seq %d symbol %d: tlast %d", seq, i, tlast);
    if (tlast) job->sym_closed = 1;
  }
  if (job->sym_closed) {
    if (job->unit_cycle >= 0) try_loopback(job, job->unit_status);
    judge_ready();
  }
  return top->errors - errors;
}

/* Loopback LLRs of a generate job once its outcome is known. A UCI job whose
   E is not a multiple of 4 writes zero LLRs after its last one. */
static void apply_loopback(job_t *job, int epoch, int status) {
  image_t *image = image_of(job->slot);
  if (!image || !gen_loop(job) || !gen_descriptor_ok(job)) return;
  int E = gen_e(job);
  int first_word = gen_first_word(job);
  int last_word = first_word + gen_words(job) - 1;

  if (status != HPS_TOP_OK) {
    for (int w = first_word; w <= last_word; w++)
      if (image->state[w] == WORD_STREAM || image->state[w] == WORD_UNSURE) {
        image->state[w] = WORD_UNSURE;
      } else if (status == HPS_TOP_OVERRUN && job->chan_draws > 0 && !job->cleared) {
        image->state[w] = WORD_UNSURE;
      } else {
        image->state[w] = WORD_EMPTY;
        memset(&image->llr[4 * w], 0, 4);
      }
    return;
  }

  const int16_t *iq = gen_iq(job, epoch);
  if (!iq) return;
  int modelled = job->chan_iq && job->chan_draws == E / 2 && top->chan_known;
  int known = gen_noise_off(job) || modelled || (job->sym_iq && job->sym_beats == E / 2);
  if (!known) {
    image_unsure(image, first_word, last_word);
    note("loopback LLRs of gen seq %d are not predicted: noise without SYM_OUT", job->seq);
    return;
  }
  for (int w = first_word; w <= last_word; w++) {
    int8_t llr[4];
    for (int j = 0; j < 4; j++) {
      int k = 4 * (w - first_word) + j;
      int32_t x = k >= E                ? 0
                  : gen_noise_off(job) ? iq[k]
                  : modelled           ? job->chan_v[k]
                                       : job->sym_iq[k];
      llr[j] = k >= E ? 0 : hps_m_quantize(x, (uint16_t)job->gain);
    }
    image_write(image, w, llr, WORD_LOOP);
  }
}

static void try_loopback(job_t *job, int status) {
  if (job->loop_applied || job->is_search) return;
  if (!gen_loop(job)) {
    job->loop_applied = 1;
    return;
  }
  int E = gen_e(job);
  int modelled = job->chan_iq && job->chan_draws == E / 2 && top->chan_known;
  int waiting = status == HPS_TOP_OK && !gen_noise_off(job) && !modelled && gen_sym(job) &&
                !job->sym_closed;
  if (waiting) return;
  apply_loopback(job, job_epoch(job), status);
  job->loop_applied = 1;
  job->loop_status = status;
}

/* A valid-bit clear of the loopback bank covers the CCE range of a PDCCH job
   or the words of a UCI or PBCH job, of a job that has not reported OK. Jobs
   of several slots can share a range, so the clear is given to the latest
   killed job of that range not yet cleared. The words of an overrun job that
   wrote some LLRs are not known until its clear is seen, because the bank is
   sealed by then and nothing writes them after it; they are empty from then
   on. */
int hps_top_clear_range(int first, int last) {
  job_t *cleared = NULL;
  int matched = 0;
  for (int i = 0; i < top->job_count; i++) {
    job_t *job = &top->jobs[i];
    if (job->is_search || !gen_loop(job) || !gen_descriptor_ok(job)) continue;
    if (job->reported && job->status == HPS_TOP_OK) continue;
    if (gen_first_word(job) != first || first + gen_words(job) - 1 != last) continue;
    matched = 1;
    if (job->kill_count > 0 && !job->cleared) cleared = job;
  }
  if (!matched) return 0;
  if (!cleared) return 1;
  if (gen_uci(cleared)) cover_count[COVER_UCI_CLEARED]++;
  cleared->cleared = 1;
  image_t *image = image_of(cleared->slot);
  if (cleared->loop_applied && cleared->loop_status == HPS_TOP_OVERRUN && image)
    for (int w = first; w <= last && w < BANK_WORDS; w++) {
      image->state[w] = WORD_EMPTY;
      memset(&image->llr[4 * w], 0, 4);
    }
  return 1;
}

/* SEARCH EXPECTATIONS */

static window_t *window_of(int slot) {
  window_t *window = &top->window[slot & (IMAGES - 1)];
  if (window->slot != slot || !window->list) {
    free(window->list);
    memset(window, 0, sizeof(*window));
    window->slot = slot;
    window->capacity = 64;
    window->list = (decode_t *)calloc((size_t)window->capacity, sizeof(decode_t));
  }
  return window;
}

/* Every loopback generate job of the slot has its outcome */
static int slot_settled(int slot) {
  for (int i = 0; i < top->job_count; i++) {
    const job_t *job = &top->jobs[i];
    if (!job->is_search && job->slot == slot && gen_loop(job) && !job->loop_applied) return 0;
  }
  return 1;
}

/* Checkpoints of a decode from the active table of its epoch */
static void stop_of_epoch(int epoch, int al_code, int k, hps_m_scl_stop_t *stop) {
  int index = history_index(epoch);
  if (index < 0) {
    fail("model: threshold table of epoch %d is no longer held", epoch);
    index = 0;
  }
  typedef const uint16_t(*table_t)[HPS_M_STOP_K_BINS][HPS_M_STOP_POINTS];
  hps_m_stop_setup((table_t)top->stop_history[index], 1 << al_code, k, stop);
}

/* NOISE-ONLY TALLY */

/* CCEs that the equalizer model filled with noise, per slot image */
typedef struct {
  int slot;
  int used;
  uint8_t cce[CCE_COUNT];
} noise_mark_t;

static noise_mark_t noise_marks[IMAGES];

static noise_mark_t *noise_mark_of(int slot, int create) {
  noise_mark_t *mark = &noise_marks[slot & (IMAGES - 1)];
  if (mark->used && mark->slot == slot) return mark;
  if (!create) return NULL;
  memset(mark, 0, sizeof(*mark));
  mark->slot = slot;
  mark->used = 1;
  return mark;
}

/* A decode of a candidate that lies wholly on noise counts as noise-only. The
   stop ended it when the decode without the stop ends later or not at all. */
static void tally_noise(int slot, int al_code, int cce, int a, const decode_t *entry) {
  noise_mark_t *mark = noise_mark_of(slot, 0);
  if (!mark) return;
  for (int x = cce; x < cce + (1 << al_code); x++)
    if (!mark->cce[x]) return;
  hps_m_scl_result_t *free_run = (hps_m_scl_result_t *)malloc(sizeof(hps_m_scl_result_t));
  hps_m_scl_decode(entry->llr, &entry->cons, a, free_run);
  total_noise_decodes++;
  if (entry->result.terminated && (!free_run->terminated || free_run->leaves > entry->result.leaves))
    total_noise_stops++;
  free(free_run);
}

static int decode_candidate(int slot, int epoch, int al_code, int cce, int a, uint32_t c_init,
                            int *unsure) {
  window_t *window = window_of(slot);
  int al = 1 << al_code;
  for (int i = 0; i < window->count; i++) {
    decode_t *entry = &window->list[i];
    if (entry->key_al == al_code && entry->key_cce == cce && entry->key_a == a &&
        entry->key_c_init == c_init)
      return i;
  }
  if (window->count == window->capacity) {
    window->capacity *= 2;
    window->list = (decode_t *)realloc(window->list, sizeof(decode_t) * (size_t)window->capacity);
  }
  decode_t *entry = &window->list[window->count];
  memset(entry, 0, sizeof(*entry));
  entry->key_al = al_code;
  entry->key_cce = cce;
  entry->key_a = a;
  entry->key_c_init = c_init;
  entry->cycles = -1;

  image_t *image = image_of(slot);
  int8_t bank[BANK_LLRS];
  memset(bank, 0, sizeof bank);
  *unsure = 0;
  if (!image) {
    fail("model: bank of slot %d is no longer held", slot);
  } else {
    for (int w = 0; w < BANK_WORDS; w++) {
      if (image->state[w] == WORD_EMPTY) continue;
      memcpy(&bank[4 * w], &image->llr[4 * w], 4);
    }
    int first_word = 27 * cce;
    int last_word = first_word + 27 * al - 1;
    for (int w = first_word; w <= last_word; w++)
      if (image->state[w] == WORD_UNSURE) *unsure = 1;
  }
  hps_m_cons(a + 24, LLRS_PER_CCE * al, &entry->cons);
  hps_m_rate_recover(bank, cce, al, a + 24, a, c_init, &entry->cons, entry->llr);
  hps_m_scl_stop_t stop;
  stop_of_epoch(epoch, al_code, a + 24, &stop);
  hps_m_scl_decode_stop(entry->llr, &entry->cons, a, &stop, &entry->result);
  tally_noise(slot, al_code, cce, a, entry);
  return window->count++;
}

typedef struct {
  int flags;
  int hit_count;
  hit_t hits[HPS_TOP_HIT_RECORDS];
  int decodes;
  int unsure;
  int shared;        /* candidates that found their decode already in the window */
  int unconfigured;  /* decodes passing under an RNTI of another UE only */
} search_expect_t;

static int ue_has_rnti(const ue_t *ue, int rnti) {
  for (int r = 0; r < 4; r++)
    if ((ue->rnti_valid & (1 << r)) && ue->rnti[r] == rnti) return 1;
  return 0;
}

/* RNTIs of the other UEs of the epoch that this UE does not have */
static void cover_unconfigured(const ue_t *ue, int epoch, const hps_m_scl_result_t *result,
                               search_expect_t *out) {
  for (int other = 0; other < UE_COUNT; other++) {
    ue_t peer = ue_of_epoch(epoch, other);
    if (!peer.valid) continue;
    for (int r = 0; r < 4; r++) {
      if (!(peer.rnti_valid & (1 << r)) || ue_has_rnti(ue, peer.rnti[r])) continue;
      if (hps_m_scl_best(result, (uint16_t)peer.rnti[r]) >= 0) out->unconfigured++;
    }
  }
}

static void search_expect(const job_t *job, int epoch, search_expect_t *out) {
  memset(out, 0, sizeof(*out));
  ue_t ue = ue_of_epoch(epoch, job->ue);
  uint32_t c_init = hps_m_c_init((uint16_t)ue.nrnti, (uint16_t)ue.nid);
  for (int code = 0; code < AL_CODES; code++) {
    int al = 1 << code;
    for (int index = 0; index < srch_count(job, code); index++) {
      int cce = srch_start(job, code, index);
      for (int size_index = 0; size_index < 2; size_index++) {
        int a = ue.size[size_index];
        if (size_index == 1 && a == ue.size[0]) continue;
        if (cce + al > CCE_COUNT || a < 12 || a > 140 || a + 24 > LLRS_PER_CCE * al) {
          out->flags |= 1;
          continue;
        }
        int unsure = 0;
        int known = window_of(job->slot)->count;
        int d = decode_candidate(job->slot, epoch, code, cce, a, c_init, &unsure);
        out->unsure |= unsure;
        if (d < known) out->shared++;
        const hps_m_scl_result_t *result = &window_of(job->slot)->list[d].result;
        cover_unconfigured(&ue, epoch, result, out);
        for (int r = 0; r < 4; r++) {
          if (!(ue.rnti_valid & (1 << r))) continue;
          int best = hps_m_scl_best(result, (uint16_t)ue.rnti[r]);
          if (best < 0) continue;
          if (out->hit_count == HPS_TOP_HIT_RECORDS) {
            out->flags |= 4;
            continue;
          }
          hit_t *hit = &out->hits[out->hit_count++];
          hit->rnti = ue.rnti[r];
          hit->al_code = code;
          hit->cce = cce;
          hit->a = a;
          hit->size_index = size_index;
          hit->metric = result->path[best].metric;
          hit->decode = d;
          hps_m_payload_to_words(result->path[best].bits, a, hit->payload);
        }
      }
    }
  }
  out->decodes = window_of(job->slot)->count;
}

/* REPORTS */

static const char *status_name(int status) {
  static const char *names[8] = {"OK", "ABORTED", "OVERRUN", "LATE", "INVALID", "5", "6", "7"};
  return names[status & 7];
}

static void describe_allowed(unsigned allowed, char *text, int length) {
  text[0] = '\0';
  for (int s = 0; s < 8; s++)
    if (allowed & (1u << s)) {
      strncat(text, status_name(s), (size_t)length - strlen(text) - 1);
      strncat(text, " ", (size_t)length - strlen(text) - 1);
    }
}

static uint32_t payload_field(const long long *beats, int hit, int first_bit, int width) {
  /* payload bits sit at beat 2 bits 63:16, beat 3 bits 63:0, beat 4 bits 27:0 */
  uint32_t value = 0;
  for (int b = 0; b < width; b++) {
    int bit = first_bit + b;
    int beat;
    int position;
    if (bit < 48) {
      beat = 2;
      position = 16 + bit;
    } else if (bit < 112) {
      beat = 3;
      position = bit - 48;
    } else {
      beat = 4;
      position = bit - 112;
    }
    uint64_t word = (uint64_t)beats[1 + 4 * hit + beat - 1];
    value |= (uint32_t)((word >> position) & 1u) << b;
  }
  return value;
}

/* Encode then decode at high SNR returns the payload and the RNTI */
static void loopback_invariant(const job_t *search, int epoch, const long long *beats,
                               int hit_count) {
  ue_t ue = ue_of_epoch(epoch, search->ue);
  uint32_t c_init = hps_m_c_init((uint16_t)ue.nrnti, (uint16_t)ue.nid);
  for (int i = 0; i < top->job_count; i++) {
    const job_t *gen = &top->jobs[i];
    if (gen->is_search || gen_uci(gen) || gen_bch(gen) || gen->slot != search->slot ||
        !gen_loop(gen))
      continue;
    int ran = gen->reported ? gen->status == HPS_TOP_OK
                            : gen->unit_cycle >= 0 && gen->unit_status == HPS_TOP_OK;
    if (!ran) continue;
    if (!gen_noise_off(gen) && gen_snr(gen) < 1000) continue;
    ue_t gen_ue = ue_of_epoch(job_epoch(gen), gen->ue);
    if (hps_m_c_init((uint16_t)gen_ue.nrnti, (uint16_t)gen_ue.nid) != c_init) continue;
    int rnti_index = -1;
    for (int r = 0; r < 4; r++)
      if ((ue.rnti_valid & (1 << r)) && ue.rnti[r] == gen_rnti(gen)) {
        rnti_index = r;
        break;
      }
    if (rnti_index < 0) continue;

    int listed = 0;
    for (int index = 0; index < srch_count(search, gen_al_code(gen)); index++)
      if (srch_start(search, gen_al_code(gen), index) == gen_cce(gen)) listed = 1;
    int size_listed = ue.size[0] == gen_a(gen) || ue.size[1] == gen_a(gen);
    if (!listed || !size_listed) continue;

    /* overlapping loopback or stream data would spoil the codeword */
    image_t *image = image_of(search->slot);
    int clean = image != NULL;
    int first_word = 27 * gen_cce(gen);
    for (int w = first_word; clean && w < first_word + 27 * (1 << gen_al_code(gen)); w++)
      clean = image->state[w] == WORD_LOOP;
    if (!clean) continue;

    int found = 0;
    for (int h = 0; h < hit_count; h++) {
      uint64_t beat = (uint64_t)beats[1 + 4 * h];
      if ((int)(beat & 0xFFFF) != gen_rnti(gen) || (int)((beat >> 16) & 7) != gen_al_code(gen) ||
          (int)((beat >> 19) & 0x7F) != gen_cce(gen) || (int)((beat >> 26) & 0xFF) != gen_a(gen))
        continue;
      int same = 1;
      for (int w = 0; w < 5; w++) {
        int width = gen_a(gen) - 32 * w;
        if (width <= 0) break;
        if (width > 32) width = 32;
        uint32_t mask = width == 32 ? 0xFFFFFFFFu : ((1u << width) - 1u);
        if (payload_field(beats, h, 32 * w, width) != (gen->desc[w] & mask)) same = 0;
      }
      found |= same;
    }
    total_loop_checks++;
    check(found,
          "loopback invariant: search seq %d of slot %d lacks the hit of gen seq %d (rnti 0x%04x "
          "al %d cce %d a %d)",
          search->seq, search->slot, gen->seq, gen_rnti(gen), 1 << gen_al_code(gen), gen_cce(gen),
          gen_a(gen));
  }
}

/* Path metrics never decrease: the metric trace of the reported path */
static void metric_invariant(const job_t *search, int epoch, const long long *beats, int hit) {
  uint64_t beat = (uint64_t)beats[1 + 4 * hit];
  int rnti = (int)(beat & 0xFFFF);
  int code = (int)((beat >> 16) & 7);
  int cce = (int)((beat >> 19) & 0x7F);
  int a = (int)((beat >> 26) & 0xFF);
  int metric = (int)((beat >> 35) & 0xFFFF);
  if (code > 4 || a < 12 || a > 140 || cce + (1 << code) > CCE_COUNT) return;
  ue_t ue = ue_of_epoch(epoch, search->ue);
  uint32_t c_init = hps_m_c_init((uint16_t)ue.nrnti, (uint16_t)ue.nid);
  window_t *window = window_of(search->slot);
  const decode_t *entry = NULL;
  for (int i = 0; i < window->count; i++)
    if (window->list[i].key_al == code && window->list[i].key_cce == cce &&
        window->list[i].key_a == a && window->list[i].key_c_init == c_init)
      entry = &window->list[i];
  if (!entry) return;

  uint32_t words[5];
  for (int w = 0; w < 5; w++) words[w] = payload_field(beats, hit, 32 * w, 32);
  uint8_t payload[HPS_M_A_MAX];
  uint8_t c[HPS_M_K_MAX];
  hps_m_payload_from_words(words, a, payload);
  hps_m_crc_attach(payload, a, (uint16_t)rnti, c);
  uint16_t trace[HPS_M_K_MAX + 1];
  int saturations = hps_m_scl_trace(entry->llr, &entry->cons, a, c, trace, NULL);
  if (saturations != 0) {
    note("metric trace of slot %d al %d cce %d saturates; monotonicity only", search->slot,
         1 << code, cce);
  }
  int monotonic = 1;
  for (int j = 1; j <= a + 24; j++)
    if (trace[j] < trace[j - 1]) monotonic = 0;
  total_metric_checks++;
  check(monotonic, "metric invariant: trace of the hit at al %d cce %d decreases", 1 << code, cce);
  if (saturations == 0)
    check(trace[a + 24] == metric,
          "metric invariant: hit at al %d cce %d reports metric %d, its path sums to %d",
          1 << code, cce, metric, trace[a + 24]);
}

/* Hits by AL and rate-matching mode, and the two sides of the step from
   puncturing to shortening, which only AL 1 and 2 reach */
static int cons_mode(int k, int e) {
  hps_m_cons_t cons;
  return hps_m_cons(k, e, &cons) == 0 ? cons.mode : -1;
}

static void cover_hit(const window_t *window, const hit_t *hit) {
  int mode = window->list[hit->decode].cons.mode;
  int k = hit->a + 24;
  int e = LLRS_PER_CCE << hit->al_code;
  cover_count[COVER_HIT_AL1 + hit->al_code]++;
  if (mode >= HPS_M_MODE_REP && mode <= HPS_M_MODE_SHORT)
    cover_count[COVER_HIT_REPETITION + mode]++;
  if (hit->al_code > 1) return;
  int edge = COVER_HIT_AL1_LAST_PUNCTURING + 2 * hit->al_code;
  if (mode == HPS_M_MODE_PUNCT && cons_mode(k + 1, e) == HPS_M_MODE_SHORT) cover_count[edge]++;
  if (mode == HPS_M_MODE_SHORT && cons_mode(k - 1, e) == HPS_M_MODE_PUNCT) cover_count[edge + 1]++;
}

static int compare_search_ok(job_t *job, int epoch, const long long *beats, int count) {
  search_expect_t *expect = (search_expect_t *)malloc(sizeof(search_expect_t));
  search_expect(job, epoch, expect);
  uint64_t header = (uint64_t)beats[0];
  int flags = (int)((header >> 48) & 0xF);
  int hit_count = (int)((header >> 52) & 0x1FF);

  if (expect->unsure)
    fail("search seq %d of slot %d reads LLR words whose contents the model cannot tell "
         "(case error)",
         job->seq, job->slot);
  window_t *window = window_of(job->slot);
  cover_count[COVER_SHARED_DECODE] += expect->shared;
  cover_count[COVER_RNTI_NOT_CONFIGURED] += expect->unconfigured;
  /* each block of a UCI decode job and each PBCH hypothesis of the window
     holds a table entry too */
  int uci_entries = 0;
  for (int i = 0; i < top->job_count; i++)
    if (top->jobs[i].slot == job->slot)
      uci_entries += udec(&top->jobs[i]) ? udec_blocks(&top->jobs[i]) : bdec(&top->jobs[i]) ? bdec_entries(&top->jobs[i]) : 0;
  int table_unsure = window->count + uci_entries > HPS_TOP_DECODE_TABLE;
  if (table_unsure) note("slot %d window holds %d decodes, table capacity not predicted", job->slot,
                          window->count);

  check((flags & 1) == (expect->flags & 1), "search seq %d: SKIPPED %d, expected %d", job->seq,
        flags & 1, expect->flags & 1);
  if (flags & 1) total_flag_reports[0]++;
  if (!table_unsure)
    check((flags & 2) == 0, "search seq %d: TABLE_FULL set with %d decodes in the window",
          job->seq, window->count);
  check((flags & 8) == 0, "search seq %d: TRUNCATED set", job->seq);
  if (!(flags & 6)) {
    check(hit_count == expect->hit_count, "search seq %d of slot %d: %d hits, expected %d",
          job->seq, job->slot, hit_count, expect->hit_count);
  }
  /* After TABLE_FULL the hits are those of a prefix of the candidates. After
     HITS_DROPPED any of them may be missing, so each reported hit is matched to
     the next expected hit with its RNTI, AL, CCE and size. */
  if (flags & 2)
    check(hit_count <= expect->hit_count, "search seq %d: %d hits with TABLE_FULL, at most %d",
          job->seq, hit_count, expect->hit_count);
  if (flags & 2) total_flag_reports[1]++;
  if (flags & 4) total_flag_reports[2]++;
  int next = 0;
  for (int h = 0; h < hit_count && 1 + 4 * h + 3 < count; h++) {
    uint64_t beat1 = (uint64_t)beats[1 + 4 * h];
    if (flags & 4)
      while (next < expect->hit_count &&
             ((uint64_t)expect->hits[next].rnti != (beat1 & 0xFFFF) ||
              (uint64_t)expect->hits[next].al_code != ((beat1 >> 16) & 7) ||
              (uint64_t)expect->hits[next].cce != ((beat1 >> 19) & 0x7F) ||
              (uint64_t)expect->hits[next].size_index != ((beat1 >> 34) & 1)))
        next++;
    if (next >= expect->hit_count) {
      check(0, "search seq %d of slot %d: hit %d (beat 0x%016llx) matches no expected hit",
            job->seq, job->slot, h, (unsigned long long)beat1);
      break;
    }
    const hit_t *hit = &expect->hits[next++];
    cover_hit(window, hit);
    uint64_t beat2 = (uint64_t)beats[2 + 4 * h];
    uint64_t beat4 = (uint64_t)beats[4 + 4 * h];
    int rnti = (int)(beat1 & 0xFFFF);
    int code = (int)((beat1 >> 16) & 7);
    int cce = (int)((beat1 >> 19) & 0x7F);
    int a = (int)((beat1 >> 26) & 0xFF);
    int size_index = (int)((beat1 >> 34) & 1);
    int metric = (int)((beat1 >> 35) & 0xFFFF);
    int cycles = (int)(beat2 & 0xFFFF);
    check(rnti == hit->rnti && code == hit->al_code && cce == hit->cce && a == hit->a &&
              size_index == hit->size_index && metric == hit->metric,
          "search seq %d hit %d: rnti 0x%04x al %d cce %d a %d size %d metric %d, expected "
          "rnti 0x%04x al %d cce %d a %d size %d metric %d",
          job->seq, h, rnti, 1 << code, cce, a, size_index, metric, hit->rnti, 1 << hit->al_code,
          hit->cce, hit->a, hit->size_index, hit->metric);
    int payload_ok = 1;
    for (int w = 0; w < 5; w++) {
      int width = hit->a - 32 * w;
      uint32_t value = width <= 0 ? 0 : payload_field(beats, h, 32 * w, width > 32 ? 32 : width);
      if (width > 0 && value != hit->payload[w]) payload_ok = 0;
    }
    int zero_above = 1;
    for (int bit = hit->a; bit < 140; bit++)
      if (payload_field(beats, h, bit, 1)) zero_above = 0;
    check(payload_ok, "search seq %d hit %d (al %d cce %d): payload differs from the model",
          job->seq, h, 1 << hit->al_code, hit->cce);
    check(zero_above, "search seq %d hit %d: payload bits above A are not zero", job->seq, h);
    check((beat1 >> 51) == 0 && (beat4 >> 28) == 0, "search seq %d hit %d: reserved bits set",
          job->seq, h);
    decode_t *entry = &window->list[hit->decode];
    check(cycles == entry->result.cycles, "search seq %d hit %d: decode cycles %d, model %d",
          job->seq, h, cycles, entry->result.cycles);
    if (entry->cycles < 0)
      entry->cycles = cycles;
    else
      check(entry->cycles == cycles,
            "search seq %d hit %d: decode cycles %d, another hit of the same decode gave %d",
            job->seq, h, cycles, entry->cycles);
    metric_invariant(job, epoch, beats, h);
  }
  if (!(flags & 6)) loopback_invariant(job, epoch, beats, hit_count);
  free(expect);
  return 0;
}

/* UCI DECODE EXPECTATIONS */

typedef struct {
  int blocks;
  int unsure;
  int pass[2];
  int missing[2];
  int metric[2];
  int cycles[2];
  uint32_t payload[HPS_M_UCI_PAYLOAD_WORDS];
  uint32_t c_init;
  int filler;
  int n_pc_wm;
  int mode;
  int N;
} udec_expect_t;

/* 1 when a word of first_word..last_word of the slot's bank has its valid bit
   clear: never written in the generate window, or cleared by a kill */
static int words_missing(int slot, int first_word, int last_word) {
  image_t *image = image_of(slot);
  if (!image) return 0;
  for (int w = first_word; w <= last_word && w < BANK_WORDS; w++)
    if (w >= 0 && image->state[w] == WORD_EMPTY) return 1;
  return 0;
}

/* Bank of a slot as its search window reads it; 1 when a word of
   first_word..last_word has contents the model cannot tell */
static int bank_of_slot(int slot, int8_t *bank, int first_word, int last_word) {
  memset(bank, 0, BANK_LLRS);
  image_t *image = image_of(slot);
  if (!image) {
    fail("model: bank of slot %d is no longer held", slot);
    return 0;
  }
  int unsure = 0;
  for (int w = 0; w < BANK_WORDS; w++) {
    if (image->state[w] == WORD_EMPTY) continue;
    memcpy(&bank[4 * w], &image->llr[4 * w], 4);
    if (w >= first_word && w <= last_word && image->state[w] == WORD_UNSURE) unsure = 1;
  }
  return unsure;
}

static uint32_t udec_c_init(const job_t *job, int epoch) {
  ue_t ue = ue_of_epoch(epoch, job->ue);
  return hps_m_uci_c_init((uint16_t)ue.uci_rnti, (uint16_t)ue.uci_nid);
}

/* Sizes and construction of a UCI decode job, NULL when its fields are INVALID */
static hps_m_uci_t *udec_sizes(const job_t *job, int epoch) {
  hps_m_uci_t *uci = (hps_m_uci_t *)calloc(1, sizeof(hps_m_uci_t));
  if (hps_m_uci_sizes(udec_a(job), udec_e(job), udec_w(job), uci) != HPS_M_UCI_VALID) {
    free(uci);
    return NULL;
  }
  uci->c_init = udec_c_init(job, epoch);
  return uci;
}

/* Every block rate-recovered from the bank and decoded, and the payload put
   together from the blocks' payload parts without the filler bit */
static int udec_expect(const job_t *job, int epoch, udec_expect_t *out) {
  memset(out, 0, sizeof(*out));
  hps_m_uci_t *uci = udec_sizes(job, epoch);
  if (!uci) return -1;
  int8_t *bank = (int8_t *)malloc(BANK_LLRS);
  hps_m_scl_uci_result_t *result = (hps_m_scl_uci_result_t *)malloc(sizeof(hps_m_scl_uci_result_t));
  uint8_t bits[2 * HPS_M_UCI_K_MAX];
  int8_t llr[HPS_M_UCI_N_MAX];
  int W = udec_w(job);
  int status = 0;
  out->unsure = bank_of_slot(job->slot, bank, W, W + (udec_e(job) + 3) / 4 - 1);
  out->blocks = uci->C;
  out->c_init = uci->c_init;
  out->filler = uci->filler;
  out->n_pc_wm = uci->cons.n_pc_wm;
  out->mode = uci->cons.mode;
  out->N = uci->cons.N;

  int part = uci->K - uci->L;
  for (int r = 0; r < uci->C && status == 0; r++) {
    if (hps_m_uci_rate_recover(bank, uci, r, llr) != 0 ||
        hps_m_scl_decode_uci(llr, &uci->cons, uci->L, result) < 0 || result->winner < 0) {
      fail("model: block %d of UCI A %d E %d does not decode", r, udec_a(job), udec_e(job));
      status = -1;
      break;
    }
    /* the block reads the words holding its LLRs 4W + r E_r to 4W + (r + 1) E_r - 1 */
    int first_llr = 4 * W + r * uci->E_r;
    out->missing[r] = words_missing(job->slot, first_llr / 4, (first_llr + uci->E_r - 1) / 4);
    out->pass[r] = result->pass && !out->missing[r];
    out->metric[r] = result->metric;
    out->cycles[r] = result->cycles;
    memcpy(bits + r * part, result->bits, (size_t)part);
  }
  if (status == 0) hps_m_uci_payload_to_words(bits + uci->filler, udec_a(job), out->payload);
  free(result);
  free(bank);
  free(uci);
  return status;
}

/* 32-bit word w of the payload beats of a UCI decode report */
static uint32_t udec_payload_word(const long long *beats, int count, int w) {
  int beat = 3 + w / 2;
  if (beat >= count) return 0;
  return (uint32_t)((uint64_t)beats[beat] >> (32 * (w % 2)));
}

static uint32_t low_bits(int bits) {
  return bits >= 32 ? 0xFFFFFFFFu : bits <= 0 ? 0u : (1u << bits) - 1u;
}

/* A UCI generate job looped back into the same words at high SNR decodes to
   its own payload. Only the last such job of the slot holds the words. */
static void udec_loopback_invariant(const job_t *search, const long long *beats, int count,
                                    const udec_expect_t *expect) {
  int A = udec_a(search);
  int E = udec_e(search);
  int W = udec_w(search);
  image_t *image = image_of(search->slot);
  const job_t *source = NULL;
  for (int i = 0; i < top->job_count; i++) {
    const job_t *gen = &top->jobs[i];
    if (!gen_uci(gen) || gen->slot != search->slot || !gen_loop(gen)) continue;
    if (uci_w(gen) * 4 >= 4 * W + E || 4 * uci_w(gen) + uci_e(gen) <= 4 * W) continue;
    source = NULL;
    int ran = gen->reported ? gen->status == HPS_TOP_OK
                            : gen->unit_cycle >= 0 && gen->unit_status == HPS_TOP_OK;
    if (!ran || uci_a(gen) != A || uci_e(gen) != E || uci_w(gen) != W) continue;
    if (!gen_noise_off(gen) && gen_snr(gen) < 3000) continue;
    ue_t gen_ue = ue_of_epoch(job_epoch(gen), gen->ue);
    if (hps_m_uci_c_init((uint16_t)gen_ue.uci_rnti, (uint16_t)gen_ue.uci_nid) != expect->c_init)
      continue;
    source = gen;
  }
  if (!source || !image) return;
  for (int w = W; w < W + (E + 3) / 4; w++)
    if (image->state[w] != WORD_LOOP) return;

  int same = (int)(((uint64_t)beats[1] >> 37) & 3) == (expect->blocks == 2 ? 3 : 1);
  for (int w = 0; w < HPS_M_UCI_PAYLOAD_WORDS && 32 * w < A; w++) {
    uint32_t mask = low_bits(A - 32 * w);
    if ((udec_payload_word(beats, count, w) & mask) != (source->payload[w] & mask)) same = 0;
  }
  total_udec_found++;
  if (same) cover_count[COVER_UDEC_LOOPBACK]++;
  check(same, "loopback invariant: udec seq %d of slot %d does not return the payload of gen seq "
        "%d (a %d e %d llr %d)", search->seq, search->slot, source->seq, A, E, W);
}

static void cover_udec(const job_t *job, const udec_expect_t *expect) {
  int A = udec_a(job);
  int E = udec_e(job);
  if (expect->blocks == 2) cover_count[COVER_UDEC_TWO_BLOCKS]++;
  for (int r = 0; r < expect->blocks; r++)
    cover_count[expect->pass[r] ? COVER_UDEC_BLOCK_PASS : COVER_UDEC_BLOCK_FAIL]++;
  if (expect->blocks == 2 && expect->pass[0] != expect->pass[1])
    cover_count[COVER_UDEC_PASS_AND_FAIL]++;
  if (expect->missing[0] || expect->missing[1]) cover_count[COVER_UDEC_MISSING]++;
  if (expect->filler) cover_count[COVER_UDEC_FILLER]++;
  if (expect->n_pc_wm) cover_count[COVER_UDEC_PARITY_WM]++;
  if (expect->mode >= HPS_M_MODE_REP && expect->mode <= HPS_M_MODE_SHORT)
    cover_count[COVER_UDEC_REPETITION + expect->mode]++;
  if (expect->N == HPS_M_UCI_N_MAX) cover_count[COVER_UDEC_N1024]++;
  if (A == 12 && E == 36) cover_count[COVER_UDEC_A12_E36]++;
  if (4 * udec_w(job) + E == BANK_LLRS) cover_count[COVER_UDEC_BANK_END]++;
  for (int i = 0; i < top->job_count; i++) {
    const job_t *other = &top->jobs[i];
    if (other->is_search && other->kind == KIND_PDCCH && other->slot == job->slot && other->checked &&
        other->status == HPS_TOP_OK) {
      cover_count[COVER_UDEC_WITH_PDCCH]++;
      break;
    }
  }
}

static void judge_udec(job_t *job, int epoch, int status, const long long *beats, int count) {
  uint64_t header = (uint64_t)beats[0];
  int A = udec_a(job);
  int E = udec_e(job);
  int W = udec_w(job);
  int flags = (int)((header >> 48) & 0xF);
  int hit_count = (int)((header >> 52) & 0x1FF);
  total_udec_status[status & 7]++;
  check(hit_count == 0 && flags == 0, "udec seq %d: header with %d hits and flags 0x%x", job->seq,
        hit_count, flags);

  int wanted = status == HPS_TOP_OK ? 3 + (A + 63) / 64 : 2;
  check(count == wanted, "udec seq %d: %s report of %d beats, expected %d", job->seq,
        status_name(status), count, wanted);
  uint64_t beat = count > 1 ? (uint64_t)beats[1] : 0;
  check((int)(beat & 0x7FF) == A && (int)((beat >> 11) & 0x3FFF) == E &&
            (int)((beat >> 25) & 0x7FF) == W && (beat >> 41) == 0,
        "udec seq %d: beat 1 0x%016llx does not echo A %d E %d W %d", job->seq,
        (unsigned long long)beat, A, E, W);
  if (status != HPS_TOP_OK) {
    check(((beat >> 37) & 0xF) == 0, "udec seq %d: %s report with PASS or MISSING bits set", job->seq,
          status_name(status));
    return;
  }

  udec_expect_t expect;
  if (udec_expect(job, epoch, &expect) != 0) {
    fail("udec seq %d of slot %d: OK report for A %d E %d W %d, which the model cannot decode",
         job->seq, job->slot, A, E, W);
    return;
  }
  if (expect.unsure)
    fail("udec seq %d of slot %d reads LLR words whose contents the model cannot tell "
         "(case error)", job->seq, job->slot);
  int two = (int)((beat >> 36) & 1);
  int pass0 = (int)((beat >> 37) & 1);
  int pass1 = (int)((beat >> 38) & 1);
  check(two == (expect.blocks == 2), "udec seq %d: TWO_BLOCKS %d for %d blocks", job->seq, two,
        expect.blocks);
  check(pass0 == expect.pass[0] && pass1 == expect.pass[1],
        "udec seq %d of slot %d: PASS0 %d PASS1 %d, model %d %d", job->seq, job->slot, pass0,
        pass1, expect.pass[0], expect.pass[1]);
  int missing0 = (int)((beat >> 39) & 1);
  int missing1 = (int)((beat >> 40) & 1);
  check(missing0 == expect.missing[0] && missing1 == expect.missing[1],
        "udec seq %d of slot %d: MISSING0 %d MISSING1 %d, model %d %d", job->seq, job->slot,
        missing0, missing1, expect.missing[0], expect.missing[1]);
  uint64_t blocks = count > 2 ? (uint64_t)beats[2] : 0;
  int metric[2] = {(int)(blocks & 0xFFFF), (int)((blocks >> 32) & 0xFFFF)};
  int cycles[2] = {(int)((blocks >> 16) & 0xFFFF), (int)((blocks >> 48) & 0xFFFF)};
  for (int r = 0; r < 2; r++) {
    check(metric[r] == expect.metric[r], "udec seq %d of slot %d block %d: metric %d, model %d",
          job->seq, job->slot, r, metric[r], expect.metric[r]);
    check(cycles[r] == expect.cycles[r], "udec seq %d of slot %d block %d: %d cycles, model %d",
          job->seq, job->slot, r, cycles[r], expect.cycles[r]);
  }
  for (int w = 0; w < 2 * ((A + 63) / 64); w++) {
    uint32_t got = udec_payload_word(beats, count, w);
    if (got == expect.payload[w]) continue;
    check(0, "udec seq %d of slot %d: payload bits %d..%d are 0x%08x, model 0x%08x", job->seq,
          job->slot, 32 * w, 32 * w + 31, got, expect.payload[w]);
    break;
  }
  cover_udec(job, &expect);
  udec_loopback_invariant(job, beats, count, &expect);
}

/* PBCH DECODE EXPECTATIONS */

/* Most decode-table entries the window's jobs can hold: the model's PDCCH
   decodes so far, every candidate of a PDCCH job not yet judged counted as
   its own decode, UCI blocks and PBCH hypotheses */
static int window_entry_bound(int slot) {
  int entries = window_of(slot)->count;
  for (int i = 0; i < top->job_count; i++) {
    const job_t *job = &top->jobs[i];
    if (!job->is_search || job->slot != slot || job->late) continue;
    if (udec(job))
      entries += udec_blocks(job);
    else if (bdec(job))
      entries += bdec_entries(job);
    else if (!job->checked)
      for (int code = 0; code < AL_CODES; code++) entries += 2 * srch_count(job, code);
  }
  return entries;
}

/* The first count hypotheses of a mask in nu order */
static unsigned mask_prefix(unsigned mask, int count) {
  unsigned prefix = 0;
  for (int nu = 0; nu < HPS_M_BCH_NU_COUNT && count > 0; nu++)
    if ((mask >> nu) & 1u) {
      prefix |= 1u << nu;
      count--;
    }
  return prefix;
}

/* Beat 1 bits 39:31 and beat 2 of an OK report for one decode result */
static uint32_t bdec_verdict(const hps_m_bch_result_t *result) {
  return (uint32_t)result->pass | (uint32_t)result->nu << 1 | (uint32_t)result->passed << 4 |
         (uint32_t)result->missing << 8;
}

static uint64_t bdec_beat2(const hps_m_bch_result_t *result) {
  if (!result->pass) return 0;
  return (uint64_t)result->metric | (uint64_t)(result->cycles & 0xFFFF) << 16 |
         (uint64_t)result->payload << 32;
}

/* A PBCH loopback job of the slot, the last one to write the words, decodes
   at high SNR to its own payload and nu */
static void bdec_loopback_invariant(const job_t *search, uint64_t beat1, uint64_t beat2) {
  int W = bdec_w(search);
  image_t *image = image_of(search->slot);
  const job_t *source = NULL;
  for (int i = 0; i < top->job_count; i++) {
    const job_t *gen = &top->jobs[i];
    if (gen->is_search || gen->slot != search->slot || !gen_loop(gen) || !gen_descriptor_ok(gen))
      continue;
    int first = gen_first_word(gen);
    if (first > W + HPS_M_BCH_WORDS - 1 || first + gen_words(gen) - 1 < W) continue;
    source = NULL;
    if (!gen_bch(gen) || first != W) continue;
    int ran = gen->reported ? gen->status == HPS_TOP_OK
                            : gen->unit_cycle >= 0 && gen->unit_status == HPS_TOP_OK;
    if (!ran || (!gen_noise_off(gen) && gen_snr(gen) < 300)) continue;
    hps_m_bch_t fields = bch_fields(gen);
    if (fields.cell != bdec_cell(search) || fields.lmax != bdec_lmax(search)) continue;
    if (!((bdec_mask(search) >> hps_m_bch_nu(fields.ssb, fields.lmax)) & 1u)) continue;
    source = gen;
  }
  if (!source || !image) return;
  for (int w = W; w < W + HPS_M_BCH_WORDS; w++)
    if (image->state[w] != WORD_LOOP) return;

  hps_m_bch_t fields = bch_fields(source);
  int nu = hps_m_bch_nu(fields.ssb, fields.lmax);
  uint32_t payload = hps_m_bch_payload(&fields);
  int same = ((beat1 >> 31) & 1) && (int)((beat1 >> 32) & 7) == nu && (uint32_t)(beat2 >> 32) == payload;
  if (same) cover_count[COVER_BDEC_LOOPBACK]++;
  check(same, "loopback invariant: bdec seq %d of slot %d gives nu %d payload 0x%08x, gen seq %d sent "
        "nu %d payload 0x%08x", search->seq, search->slot, (int)((beat1 >> 32) & 7),
        (unsigned)(beat2 >> 32), source->seq, nu, payload);
}

static void cover_bdec(const job_t *job, uint64_t beat1, int table_full) {
  unsigned mask = bdec_mask(job);
  cover_count[COVER_BDEC_LMAX4 + bdec_lmax_code(job)]++;
  if (mask == (bdec_lmax(job) == 4 ? 0x0Fu : 0xFFu)) cover_count[COVER_BDEC_FULL_MASK]++;
  if ((mask & (mask - 1u)) == 0) cover_count[COVER_BDEC_SINGLE_MASK]++;
  cover_count[(beat1 >> 31) & 1 ? COVER_BDEC_PASS : COVER_BDEC_FAIL]++;
  if ((beat1 >> 39) & 1) cover_count[COVER_BDEC_MISSING]++;
  if (table_full) cover_count[COVER_BDEC_TABLE_FULL]++;
}

static void judge_bdec(job_t *job, int epoch, int status, const long long *beats, int count) {
  uint64_t header = (uint64_t)beats[0];
  int flags = (int)((header >> 48) & 0xF);
  int hit_count = (int)((header >> 52) & 0x1FF);
  int table_full = (flags >> 1) & 1;
  int W = bdec_w(job);
  total_bdec_status[status & 7]++;
  check(hit_count == 0 && (flags & ~2) == 0 && (status == HPS_TOP_OK || !table_full),
        "bdec seq %d: %s header with %d hits and flags 0x%x", job->seq, status_name(status), hit_count,
        flags);

  int wanted = status == HPS_TOP_OK ? 3 : 2;
  check(count == wanted, "bdec seq %d: %s report of %d beats, expected %d", job->seq,
        status_name(status), count, wanted);
  uint64_t beat1 = count > 1 ? (uint64_t)beats[1] : 0;
  uint64_t beat2 = count > 2 ? (uint64_t)beats[2] : 0;
  check((int)(beat1 & 0x3FF) == bdec_cell(job) && (int)((beat1 >> 10) & 3) == bdec_lmax_code(job) &&
            (unsigned)((beat1 >> 12) & 0xFF) == bdec_mask(job) && (int)((beat1 >> 20) & 0x7FF) == W &&
            (beat1 >> 40) == 0,
        "bdec seq %d: beat 1 0x%016llx does not echo CELL %d LMAX %d MASK 0x%02x W %d", job->seq,
        (unsigned long long)beat1, bdec_cell(job), bdec_lmax_code(job), bdec_mask(job), W);
  if (status != HPS_TOP_OK) {
    check(((beat1 >> 31) & 0x1FF) == 0, "bdec seq %d: %s report with PASS, NU, PASSED or MISSING set",
          job->seq, status_name(status));
    return;
  }

  int8_t *bank = (int8_t *)malloc(BANK_LLRS);
  hps_m_bch_result_t *result = (hps_m_bch_result_t *)malloc(sizeof(hps_m_bch_result_t));
  int last_word = W + HPS_M_BCH_WORDS - 1;
  if (bank_of_slot(job->slot, bank, W, last_word))
    fail("bdec seq %d of slot %d reads LLR words whose contents the model cannot tell (case error)",
         job->seq, job->slot);
  int missing = words_missing(job->slot, W, last_word);
  hps_m_scl_stop_t stop;
  stop_of_epoch(epoch, hps_m_stop_al_code(HPS_M_BCH_AL), HPS_M_BCH_K, &stop);

  int bound = window_entry_bound(job->slot);
  if (bound <= HPS_TOP_DECODE_TABLE)
    check(!table_full, "bdec seq %d: TABLE_FULL set with at most %d table entries in the window",
          job->seq, bound);
  else
    note("slot %d window may hold %d table entries, capacity not predicted for bdec seq %d", job->slot,
         bound, job->seq);

  /* With TABLE_FULL the hypotheses that ran are a proper prefix of the mask */
  unsigned mask = bdec_mask(job);
  int tried = bdec_entries(job);
  uint32_t seen = (uint32_t)((beat1 >> 31) & 0x1FF);
  int matched = -1;
  uint32_t first_verdict = 0;
  uint64_t first_beat2 = 0;
  for (int ran = table_full ? tried - 1 : tried; ran >= 0 && matched < 0; ran--) {
    uint32_t verdict;
    uint64_t expected2;
    if (ran == 0) {
      /* no hypothesis read the words, so either MISSING value is taken */
      verdict = seen & 0x100u;
      expected2 = 0;
      if (missing == 0) verdict = 0;
    } else {
      if (hps_m_bch_decode(bank + 4 * W, bdec_cell(job), bdec_lmax(job), mask_prefix(mask, ran),
                           missing, &stop, result) != 0) {
        fail("model: bdec seq %d cannot be decoded", job->seq);
        break;
      }
      verdict = bdec_verdict(result);
      expected2 = bdec_beat2(result);
    }
    if (ran == (table_full ? tried - 1 : tried)) {
      first_verdict = verdict;
      first_beat2 = expected2;
    }
    if (verdict == seen && expected2 == beat2) matched = ran;
  }
  check(matched >= 0,
        "bdec seq %d of slot %d%s: pass %d nu %d passed %d missing %d metric %d cycles %d payload "
        "0x%08x, model%s pass %d nu %d passed %d missing %d metric %d cycles %d payload 0x%08x",
        job->seq, job->slot, table_full ? " with TABLE_FULL" : "", (int)(seen & 1), (int)((seen >> 1) & 7),
        (int)((seen >> 4) & 0xF), (int)((seen >> 8) & 1), (int)(beat2 & 0xFFFF), (int)((beat2 >> 16) & 0xFFFF),
        (unsigned)(beat2 >> 32), table_full ? " (no prefix of the mask matches; longest)" : "",
        (int)(first_verdict & 1), (int)((first_verdict >> 1) & 7), (int)((first_verdict >> 4) & 0xF),
        (int)((first_verdict >> 8) & 1), (int)(first_beat2 & 0xFFFF), (int)((first_beat2 >> 16) & 0xFFFF),
        (unsigned)(first_beat2 >> 32));
  free(result);
  free(bank);

  if (table_full) total_flag_reports[1]++;
  cover_bdec(job, beat1, table_full);
  if (!table_full) bdec_loopback_invariant(job, beat1, beat2);
}

/* A report can be judged once the data it depends on is settled */
static int report_ready(const job_t *job) {
  if (job->is_search) {
    int epochs[2];
    epoch_choices(job, epochs);
    unsigned allowed = status_choices(job, epochs[0]);
    if (job->status == HPS_TOP_OK && (allowed & 1u)) return slot_settled(job->slot);
    return 1;
  }
  if (gen_sym(job) && job->sym_beats > 0 && !job->sym_closed) return 0;
  return 1;
}

/* FRAME TALLY */

/* A loopback generate job with noise on, of the search's slot and UE, whose
   candidate the search covers is one frame. It is right when the report
   holds a hit with its RNTI, candidate, size and payload. */
static void tally_frames(const job_t *search, const long long *beats, int hit_count) {
  for (int i = 0; i < top->job_count; i++) {
    job_t *gen = &top->jobs[i];
    if (gen->is_search || gen_uci(gen) || gen_bch(gen) || gen->framed ||
        gen->slot != search->slot || gen->ue != search->ue)
      continue;
    if (!gen->checked || gen->status != HPS_TOP_OK || !gen_loop(gen) || gen_noise_off(gen)) continue;
    int code = gen_al_code(gen);
    int covered = 0;
    for (int index = 0; index < srch_count(search, code); index++)
      covered |= srch_start(search, code, index) == gen_cce(gen);
    if (!covered) continue;

    gen->framed = 1;
    total_frames++;
    int a = gen_a(gen);
    int right = 0;
    for (int h = 0; h < hit_count && !right; h++) {
      uint64_t beat1 = (uint64_t)beats[1 + 4 * h];
      if ((int)(beat1 & 0xFFFF) != gen_rnti(gen) || (int)((beat1 >> 16) & 7) != code ||
          (int)((beat1 >> 19) & 0x7F) != gen_cce(gen) || (int)((beat1 >> 26) & 0xFF) != a)
        continue;
      right = 1;
      for (int w = 0; w < 5 && 32 * w < a; w++) {
        int width = a - 32 * w > 32 ? 32 : a - 32 * w;
        uint32_t mask = width == 32 ? 0xFFFFFFFFu : (1u << width) - 1u;
        if (payload_field(beats, h, 32 * w, width) != (gen->desc[w] & mask)) right = 0;
      }
    }
    total_frame_errors += !right;
  }
}

/* What a UCI generate report covered */
static void cover_uci(job_t *job, int epoch, int status, int flags) {
  if (status >= HPS_TOP_OK && status <= HPS_TOP_INVALID) cover_count[COVER_UCI_OK + status]++;
  if (flags & 8) cover_count[COVER_UCI_TRUNCATED]++;
  if (status != HPS_TOP_OK) return;
  const hps_m_uci_t *uci = (const hps_m_uci_t *)gen_coded(job, epoch);
  if (!uci) return;
  if (uci->C == 2) cover_count[COVER_UCI_TWO_BLOCKS]++;
  if (uci->filler) cover_count[COVER_UCI_FILLER]++;
  if (uci->cons.n_pc) cover_count[COVER_UCI_PARITY]++;
  if (uci->cons.n_pc_wm) cover_count[COVER_UCI_PARITY_WM]++;
  if (uci->cons.mode >= HPS_M_MODE_REP && uci->cons.mode <= HPS_M_MODE_SHORT)
    cover_count[COVER_UCI_REPETITION + uci->cons.mode]++;
  if (uci->cons.N == HPS_M_UCI_N_MAX) cover_count[COVER_UCI_N1024]++;
  if (uci->C == 2 && (uci->E_r & 1)) cover_count[COVER_UCI_STRADDLE]++;
  if (gen_loop(job) && uci_e(job) % 4) cover_count[COVER_UCI_TAIL]++;
  if (gen_loop(job) && 4 * uci_w(job) + uci_e(job) == BANK_LLRS) cover_count[COVER_UCI_BANK_END]++;
}

/* What a PBCH generate report covered. The field outcomes count for jobs that
   ran, the rules for INVALID reports by the first rule broken. */
static void cover_bch(const job_t *job, int status) {
  if (status >= HPS_TOP_OK && status <= HPS_TOP_INVALID) cover_count[COVER_PBCH_OK + status]++;
  if (gen_loop(job) && status == HPS_TOP_ABORTED) cover_count[COVER_PBCH_LOOP_ABORTED]++;
  if (gen_loop(job) && status == HPS_TOP_OVERRUN) cover_count[COVER_PBCH_LOOP_OVERRUN]++;
  int rule = bch_rule(job);
  if (status == HPS_TOP_INVALID && rule >= HPS_M_BCH_BAD_CELL && rule <= HPS_M_BCH_BAD_KSSB)
    cover_count[COVER_PBCH_INVALID_CELL + rule - HPS_M_BCH_BAD_CELL]++;
  if (status == HPS_TOP_INVALID && rule == HPS_M_BCH_BAD_W) cover_count[COVER_PBCH_INVALID_W]++;
  if (status != HPS_TOP_OK || rule != HPS_M_BCH_VALID) return;

  hps_m_bch_t fields = bch_fields(job);
  cover_count[COVER_PBCH_LMAX4 + bch_lmax_code(job)]++;
  cover_count[COVER_PBCH_V0 + 2 * ((fields.sfn4 >> 2) & 1) + ((fields.sfn4 >> 1) & 1)]++;
  cover_count[fields.hrf ? COVER_PBCH_HRF1 : COVER_PBCH_HRF0]++;
  if (fields.kssb) cover_count[COVER_PBCH_KSSB]++;
  if (fields.lmax == 64 && fields.ssb == 63) cover_count[COVER_PBCH_SSB63]++;
  if (fields.cell == 0) cover_count[COVER_PBCH_CELL0]++;
  if (fields.cell == HPS_M_BCH_CELL_MAX) cover_count[COVER_PBCH_CELL1007]++;
  if (gen_loop(job) && 4 * bch_w(job) + HPS_M_BCH_E == BANK_LLRS) cover_count[COVER_PBCH_BANK_END]++;
}

/* REPORT TEXT, as the commands print a report */
static void append(char *text, size_t size, const char *format, ...) {
  size_t used = strlen(text);
  if (used + 1 >= size) return;
  va_list args;
  va_start(args, format);
  vsnprintf(text + used, size - used, format, args);
  va_end(args);
}

static void report_text(const long long *beats, int count) {
  char *text = top->report_text;
  size_t size = sizeof top->report_text;
  uint64_t header = (uint64_t)beats[0];
  int hits = (int)((header >> 52) & 0x1FF);
  snprintf(text, size, "report slot=%d ue=%d status=%s seq=%d epoch=%d",
           (int)((header >> 12) & 0xFFFF), (int)((header >> 28) & 7), status_name((int)(header & 7)),
           (int)((header >> 4) & 0xFF), (int)((header >> 32) & 0xFFFF));
  int kind = (int)((header >> HEADER_KIND_SHIFT) & 3);
  if (!((header >> HEADER_SEARCH_BIT) & 1)) {
    uint64_t beat = count > 1 ? (uint64_t)beats[1] : 0;
    if (kind == KIND_PBCH)
      append(text, size, " kind=pbch pci=%d lmax=%d ssb=%d llr=%d symbols=%d", (int)((beat >> 16) & 0x3FF),
             lmax_of_code[(beat >> 26) & 3], (int)((beat >> 28) & 0x3F), (int)((beat >> 34) & 0x7FF),
             (int)(beat & 0xFFFF));
    else if (kind == KIND_UCI)
      append(text, size, " kind=uci a=%d e=%d llr=%d symbols=%d", (int)((beat >> 16) & 0x7FF),
             (int)((beat >> 27) & 0x3FFF), (int)((beat >> 41) & 0x7FF), (int)(beat & 0xFFFF));
    else
      append(text, size, " rnti=0x%04x al=%d cce=%d size=%d symbols=%d",
             (int)((beat >> 16) & 0xFFFF), 1 << ((beat >> 40) & 7), (int)((beat >> 43) & 0x7F),
             (int)((beat >> 32) & 0xFF), (int)(beat & 0xFFFF));
    return;
  }
  if (kind == KIND_PBCH) {
    uint64_t beat = count > 1 ? (uint64_t)beats[1] : 0;
    append(text, size, " kind=pbch pci=%d lmax=%d mask=0x%02x llr=%d", (int)(beat & 0x3FF),
           lmax_of_code[(beat >> 10) & 3], (int)((beat >> 12) & 0xFF), (int)((beat >> 20) & 0x7FF));
    if ((header & 7) != HPS_TOP_OK || count < 3) return;
    uint64_t result = (uint64_t)beats[2];
    append(text, size, " pass=%d nu=%d passed=%d missing=%d metric=%d cycles=%d payload=0x%08x",
           (int)((beat >> 31) & 1), (int)((beat >> 32) & 7), (int)((beat >> 35) & 0xF),
           (int)((beat >> 39) & 1), (int)(result & 0xFFFF), (int)((result >> 16) & 0xFFFF),
           (unsigned)(result >> 32));
    return;
  }
  if (kind == KIND_UCI) {
    uint64_t beat = count > 1 ? (uint64_t)beats[1] : 0;
    int a = (int)(beat & 0x7FF);
    int two = (int)((beat >> 36) & 1);
    append(text, size, " kind=uci a=%d e=%d llr=%d blocks=%d", a, (int)((beat >> 11) & 0x3FFF),
           (int)((beat >> 25) & 0x7FF), two + 1);
    if ((header & 7) != HPS_TOP_OK || count < 3) return;
    uint64_t blocks = (uint64_t)beats[2];
    for (int r = 0; r <= two; r++)
      append(text, size, " pass%d=%d metric%d=%d cycles%d=%d missing%d=%d", r, (int)((beat >> (37 + r)) & 1),
             r, (int)((blocks >> (32 * r)) & 0xFFFF), r, (int)((blocks >> (32 * r + 16)) & 0xFFFF), r,
             (int)((beat >> (39 + r)) & 1));
    append(text, size, " payload=0x");
    for (int nibble = (a + 3) / 4 - 1; nibble >= 0; nibble--) {
      uint32_t word = udec_payload_word(beats, count, nibble / 8);
      append(text, size, "%x", (unsigned)((word >> (4 * (nibble % 8))) & 0xFu));
    }
    return;
  }
  for (int h = 0; h < hits && 4 + 4 * h < count; h++) {
    uint64_t beat1 = (uint64_t)beats[1 + 4 * h];
    int a = (int)((beat1 >> 26) & 0xFF);
    append(text, size, "\nhit rnti=0x%04x al=%d cce=%d size=%d payload=0x", (int)(beat1 & 0xFFFF),
           1 << ((beat1 >> 16) & 7), (int)((beat1 >> 19) & 0x7F), a);
    for (int nibble = (a + 3) / 4 - 1; nibble >= 0; nibble--)
      append(text, size, "%x", (unsigned)payload_field(beats, h, 4 * nibble, 4));
    append(text, size, " metric=%d cycles=%d", (int)((beat1 >> 35) & 0xFFFF),
           (int)(beats[2 + 4 * h] & 0xFFFF));
  }
}

const char *hps_top_report_text(void) { return top ? top->report_text : ""; }

static void judge(job_t *job) {
  const long long *beats = job->beats;
  int count = job->beat_count;
  uint64_t header = (uint64_t)beats[0];
  int status = (int)(header & 7);
  int epoch = (int)((header >> 32) & 0xFFFF);
  int flags = (int)((header >> 48) & 0xF);
  int hit_count = (int)((header >> 52) & 0x1FF);
  const char *kind = job->is_search ? "search" : "gen";

  int epochs[2];
  int epoch_count = epoch_choices(job, epochs);
  int epoch_ok = 0;
  for (int e = 0; e < epoch_count; e++) epoch_ok |= epochs[e] == epoch;
  check(epoch_ok, "%s seq %d of slot %d: epoch %d, expected %d%s", kind, job->seq, job->slot,
        epoch, epochs[0], epoch_count > 1 ? " or the push epoch" : "");
  if (!epoch_ok) epoch = epochs[0];

  unsigned allowed = status_choices(job, epoch);
  char text[64];
  describe_allowed(allowed, text, (int)sizeof text);
  check((allowed >> status) & 1u, "%s seq %d of slot %d: status %s, allowed %s", kind, job->seq,
        job->slot, status_name(status), text);
  job->status = status;
  job->checked = 1;
  if (!udec(job) && !bdec(job)) total_status[job->is_search][status & 7]++;
  if (job->is_search) total_hits += hit_count;
  if ((flags >> 3) & 1) total_truncated++;
  if ((flags >> 3) & 1 && status == HPS_TOP_ABORTED) cover_count[COVER_TRUNCATED_ABORTED]++;
  if ((flags >> 3) & 1 && status == HPS_TOP_OVERRUN) cover_count[COVER_TRUNCATED_OVERRUN]++;

  check((int)((header >> HEADER_KIND_SHIFT) & 3) == job->kind, "%s seq %d: header KIND %d for a job of KIND %d",
        kind, job->seq, (int)((header >> HEADER_KIND_SHIFT) & 3), job->kind);
  if (udec(job)) {
    judge_udec(job, epoch, status, beats, count);
    return;
  }
  if (bdec(job)) {
    judge_bdec(job, epoch, status, beats, count);
    return;
  }

  if (!job->is_search) {
    uint64_t beat = count > 1 ? (uint64_t)beats[1] : 0;
    int symbols = (int)(beat & 0xFFFF);
    int full = gen_symbols(job);
    check(count == 2, "gen seq %d: report of %d beats, expected 2", job->seq, count);
    check(hit_count == 0 && (flags & 7) == 0, "gen seq %d: search fields set in the header",
          job->seq);
    if (gen_bch(job))
      check((int)((beat >> 16) & 0x3FF) == bch_fields(job).cell &&
                (int)((beat >> 26) & 3) == bch_lmax_code(job) &&
                (int)((beat >> 28) & 0x3F) == bch_fields(job).ssb &&
                (int)((beat >> 34) & 0x7FF) == bch_w(job) && (beat >> 45) == 0,
            "gen seq %d: PBCH report beat 0x%016llx does not echo CELL %d LMAX %d SSB %d W %d", job->seq,
            (unsigned long long)beat, bch_fields(job).cell, bch_lmax_code(job), bch_fields(job).ssb,
            bch_w(job));
    else if (gen_uci(job))
      check((int)((beat >> 16) & 0x7FF) == uci_a(job) &&
                (int)((beat >> 27) & 0x3FFF) == uci_e(job) &&
                (int)((beat >> 41) & 0x7FF) == uci_w(job) && (beat >> 52) == 0,
            "gen seq %d: UCI report beat 0x%016llx does not echo A %d E %d W %d", job->seq,
            (unsigned long long)beat, uci_a(job), uci_e(job), uci_w(job));
    else
      check((int)((beat >> 16) & 0xFFFF) == gen_rnti(job) &&
                (int)((beat >> 32) & 0xFF) == gen_a(job) &&
                (int)((beat >> 40) & 7) == gen_al_code(job) &&
                (int)((beat >> 43) & 0x7F) == gen_cce(job) && (beat >> 50) == 0,
            "gen seq %d: report beat 0x%016llx does not echo the descriptor", job->seq,
            (unsigned long long)beat);
    if (gen_uci(job)) {
      check(job->pay_release >= 0, "gen seq %d reported before its payload entry was released",
            job->seq);
      cover_uci(job, epoch, status, flags);
    }
    if (gen_bch(job)) cover_bch(job, status);
    if (status == HPS_TOP_OK) {
      check(symbols == full, "gen seq %d: %d symbols, expected %d", job->seq, symbols, full);
      check(!(flags & 8), "gen seq %d: TRUNCATED on an OK job", job->seq);
      if (gen_sym(job))
        check(job->sym_beats == full && !job->sym_truncated,
              "gen seq %d: OK but its packet carried %d of %d symbols", job->seq, job->sym_beats,
              full);
    } else if (status == HPS_TOP_LATE || status == HPS_TOP_INVALID) {
      check(symbols == 0 && !(flags & 8) && job->sym_beats == 0,
            "gen seq %d: %s job produced %d symbols", job->seq, status_name(status), symbols);
    } else if (gen_sym(job)) {
      check(symbols == job->sym_beats, "gen seq %d: %s with %d symbols, packet carried %d",
            job->seq, status_name(status), symbols, job->sym_beats);
      check(((flags >> 3) & 1) == job->sym_truncated,
            "gen seq %d: TRUNCATED %d, packet truncated %d", job->seq, (flags >> 3) & 1,
            job->sym_truncated);
    } else {
      check(symbols <= full && !(flags & 8), "gen seq %d: %s with %d symbols", job->seq,
            status_name(status), symbols);
    }
    try_loopback(job, status);
    return;
  }

  check(count == 1 + 4 * hit_count, "search seq %d: %d beats for %d hits", job->seq, count,
        hit_count);
  if (status == HPS_TOP_OK) {
    compare_search_ok(job, epoch, beats, count);
    tally_frames(job, beats, hit_count);
  } else if (status == HPS_TOP_LATE || status == HPS_TOP_INVALID) {
    check(hit_count == 0 && flags == 0, "search seq %d: %s with hits %d flags 0x%x", job->seq,
          status_name(status), hit_count, flags);
  } else {
    check(hit_count == 0 && (flags & 8) == 0, "search seq %d: %s with hits %d flags 0x%x",
          job->seq, status_name(status), hit_count, flags);
  }
}

static void judge_ready(void) {
  for (int pass = 0; pass < 2; pass++)
    for (int i = 0; i < top->job_count; i++) {
      job_t *job = &top->jobs[i];
      if (job->reported && !job->checked && report_ready(job)) judge(job);
    }
}

static void take_report(void) {
  uint64_t header = (uint64_t)top->rpt[0];
  int is_search = (int)((header >> 3) & 1);
  int seq = (int)((header >> 4) & 0xFF);
  int slot = (int)((header >> 12) & 0xFFFF);
  int ue = (int)((header >> 28) & 7);
  check(((header >> 63) & 1) == 0 && ((header >> 31) & 1) == 0,
        "report header 0x%016llx has reserved bits set", (unsigned long long)header);

  int *next = is_search ? &top->srch_next : &top->gen_next;
  job_t *job = NULL;
  while (*next < top->job_count) {
    job_t *candidate = &top->jobs[*next];
    if (candidate->is_search == is_search && !candidate->reported) {
      job = candidate;
      break;
    }
    (*next)++;
  }
  if (!job) {
    fail("%s report seq %d slot %d arrived with no job outstanding", is_search ? "search" : "gen",
         seq, slot);
    return;
  }
  check(job->seq == seq && job->slot == slot && job->ue == ue,
        "%s report out of order: got seq %d slot %d ue %d, next job is seq %d slot %d ue %d",
        is_search ? "search" : "gen", seq, slot, ue, job->seq, job->slot, job->ue);
  if (job->seq != seq) {
    job_t *match = find_job(is_search, seq, 1);
    if (!match) return;
    job = match;
  }
  job->reported = 1;
  job->beats = (long long *)malloc(sizeof(long long) * (size_t)top->rpt_count);
  memcpy(job->beats, top->rpt, sizeof(long long) * (size_t)top->rpt_count);
  job->beat_count = top->rpt_count;
  job->status = (int)(header & 7);
  judge_ready();
}

int hps_top_rpt_beat(long long cycle, long long data, int last) {
  int errors = top->errors;
  if (top->rpt_count == 0) header_flags(cycle, (uint64_t)data);
  if (top->rpt_count < RPT_BEATS_MAX) top->rpt[top->rpt_count++] = data;
  if (last) {
    report_text(top->rpt, top->rpt_count);
    take_report();
    if ((top->rpt[0] & 7) == HPS_TOP_OVERRUN) {
      top->irq_unsure &= ~IRQ_OVERRUN;
      irq_set(IRQ_OVERRUN, cycle, 0);
    }
    top->rpt_count = 0;
  }
  return top->errors - errors;
}

int hps_top_outstanding(void) {
  int count = 0;
  for (int i = 0; i < top->job_count; i++)
    if (!top->jobs[i].reported) count++;
  return count;
}

void hps_top_assert_fail(const char *text) { fail("assertion: %s", text); }

int hps_top_finish(long long cycle) {
  int errors = top->errors;
  for (int i = 0; i < top->job_count; i++) {
    job_t *job = &top->jobs[i];
    if (!job->reported)
      note("outstanding %s seq %d slot %d: dispatched at %lld, unit report at %lld",
           job->is_search ? "search" : "gen", job->seq, job->slot, job->dispatch_cycle,
           job->unit_cycle);
    if (job->reported && !job->checked) judge(job);
    check(job->reported, "%s seq %d of slot %d never reported (cycle %lld)",
          job->is_search ? "search" : "gen", job->seq, job->slot, cycle);
  }
  check(top->rpt_count == 0, "report stream stopped inside a packet");

  /* what the run covered */
  for (int q = 0; q < 2; q++)
    for (int s = HPS_TOP_OK; s <= HPS_TOP_INVALID; s++)
      cover_count[(q ? COVER_SEARCH_OK : COVER_GEN_OK) + s] = total_status[q][s];
  cover_count[COVER_SKIPPED] = total_flag_reports[0];
  cover_count[COVER_TABLE_FULL] = total_flag_reports[1];
  cover_count[COVER_HITS_DROPPED] = total_flag_reports[2];
  cover_count[COVER_BOTH_FINISH] = total_both_finish;
  for (int s = HPS_TOP_OK; s <= HPS_TOP_INVALID; s++) {
    cover_count[COVER_UDEC_OK + s] = total_udec_status[s];
    cover_count[COVER_BDEC_OK + s] = total_bdec_status[s];
  }
  for (int q = 0; q < 2; q++)
    note("%s reports: %d OK, %d ABORTED, %d OVERRUN, %d LATE, %d INVALID", q ? "search" : "generate",
         total_status[q][0], total_status[q][1], total_status[q][2], total_status[q][3],
         total_status[q][4]);
  note("UCI decode reports: %d OK, %d ABORTED, %d OVERRUN, %d LATE, %d INVALID; %d loopback "
       "payloads decoded again", total_udec_status[0], total_udec_status[1], total_udec_status[2],
       total_udec_status[3], total_udec_status[4], total_udec_found);
  note("PBCH decode reports: %d OK, %d ABORTED, %d OVERRUN, %d LATE, %d INVALID", total_bdec_status[0],
       total_bdec_status[1], total_bdec_status[2], total_bdec_status[3], total_bdec_status[4]);
  note("%d hits, %d truncated symbol packets", total_hits, total_truncated);
  note("search flags: %d SKIPPED, %d TABLE_FULL, %d HITS_DROPPED; %d shared finishes of both cores",
       total_flag_reports[0], total_flag_reports[1], total_flag_reports[2], total_both_finish);
  note("invariants: %d loopback candidates found again, %d hit metrics traced", total_loop_checks,
       total_metric_checks);
  note("irq predicted and checked in %lld cycles", total_irq_checks);
  if (total_frames)
    note("frames: %d through loopback and search, %d frame errors", total_frames,
         total_frame_errors);
  if (total_noise_decodes)
    note("noise-only decodes: %d, %d ended by the metric stop", total_noise_decodes,
         total_noise_stops);
  if (noise_stop_wanted)
    check(total_noise_stops > 0, "the metric stop ended none of %d noise-only decodes",
          total_noise_decodes);
  return top->errors - errors;
}

/* STATE */

int hps_top_gain(void) { return top->gain; }
int hps_top_slot(void) { return top->slot; }
int hps_top_slot_loaded(void) { return top->slot_loaded; }

/* EQUALIZER AND DEMAPPER */

static eq_packet_t *eq_of(int slot, int create) {
  eq_packet_t *packet = &top->eq[slot & (IMAGES - 1)];
  if (packet->used && packet->slot == slot) return packet;
  if (!create) return NULL;
  memset(packet, 0, sizeof(*packet));
  packet->slot = slot;
  packet->used = 1;
  return packet;
}

int hps_top_eq_stage(void) {
  const hps_cmd_t *cmd = hps_cmd_current();
  int slot = (int)hps_cmd_int(cmd, "slot", 0) & 0xFFFF;
  eq_packet_t *packet = eq_of(slot, 1);
  if (!hps_cmd_has(cmd, "al")) return 0;

  /* noise-only candidate: the noisy component is quantized whole, as the
     channel unit's quantizer does, so the LLR noise keeps its rms */
  if (hps_cmd_has(cmd, "noise")) {
    int al = (int)hps_cmd_int(cmd, "al", 1);
    int cce = (int)hps_cmd_int(cmd, "cce", 0);
    int snr = hps_cmd_centi(cmd, "snr_db", 0);
    double sigma = 8192.0 * pow(10.0, -snr / 2000.0);
    if (hps_cmd_al_code(al) < 0 || cce + al > CCE_COUNT) {
      fail("llr line %d: noise candidate al %d cce %d does not fit", hps_cmd_line(), al, cce);
      return -1;
    }
    noise_mark_t *mark = noise_mark_of(slot, 1);
    for (int x = cce; x < cce + al; x++) mark->cce[x] = 1;
    if (hps_cmd_has(cmd, "stop")) noise_stop_wanted = 1;
    for (int k = 0; k < LLRS_PER_CCE * al; k++)
      packet->llr[LLRS_PER_CCE * cce + k] =
          hps_m_quantize((int32_t)lrint(sigma * gaussian()), (uint16_t)top->gain);
    int words_needed = (LLRS_PER_CCE * (cce + al) + 3) / 4;
    if (words_needed > packet->words) packet->words = words_needed;
    return 0;
  }

  int ue_index = (int)hps_cmd_int(cmd, "ue", 0) & 7;
  ue_t ue = ue_decode(top->shadow[ue_index]);
  int nid = (int)hps_cmd_int(cmd, "nid", ue.nid);
  int nrnti = (int)hps_cmd_int(cmd, "nrnti", ue.nrnti);
  int a = (int)hps_cmd_int(cmd, "a", 0);
  int al = (int)hps_cmd_int(cmd, "al", 1);
  int cce = (int)hps_cmd_int(cmd, "cce", 0);
  int rnti = (int)hps_cmd_int(cmd, "rnti", 0);
  uint32_t words[5];
  hps_cmd_payload(cmd, "dci", words);
  uint8_t payload[HPS_M_A_MAX];
  hps_m_payload_from_words(words, a, payload);

  hps_m_dci_t *dci = (hps_m_dci_t *)malloc(sizeof(hps_m_dci_t));
  if (cce + al > CCE_COUNT || hps_m_encode_dci(payload, a, (uint16_t)rnti, (uint16_t)nrnti,
                                               (uint16_t)nid, al, dci) != 0) {
    free(dci);
    fail("llr line %d: candidate al %d cce %d a %d cannot be encoded", hps_cmd_line(), al, cce, a);
    return -1;
  }
  int snr = hps_cmd_centi(cmd, "snr_db", 100000);
  double sigma = snr >= 100000 ? 0.0 : 8192.0 * pow(10.0, -snr / 2000.0);
  int E = dci->E;
  for (int k = 0; k < E; k++) {
    double x = dci->iq[k] + sigma * gaussian();
    if (x > 32767.0) x = 32767.0;
    if (x < -32768.0) x = -32768.0;
    packet->llr[LLRS_PER_CCE * cce + k] = hps_m_quantize((int16_t)lrint(x), (uint16_t)top->gain);
  }
  int words_needed = (LLRS_PER_CCE * (cce + al) + 3) / 4;
  if (words_needed > packet->words) packet->words = words_needed;
  free(dci);
  return 0;
}

int hps_top_eq_words(int slot) {
  eq_packet_t *packet = eq_of(slot & 0xFFFF, 0);
  return packet ? packet->words : 0;
}

int hps_top_eq_word(int slot, int index) {
  eq_packet_t *packet = eq_of(slot & 0xFFFF, 0);
  if (!packet || index < 0 || 4 * index + 3 >= BANK_LLRS) return 0;
  uint32_t word = 0;
  for (int j = 0; j < 4; j++) word |= ((uint32_t)packet->llr[4 * index + j] & 0x3Fu) << (8 * j);
  return (int)word;
}

void hps_top_eq_clear(int slot) {
  eq_packet_t *packet = eq_of(slot & 0xFFFF, 0);
  if (packet) packet->used = 0;
}

/* NOISE SAMPLES */

int hps_top_noise_open(const char *path) {
  if (top->noise_file) fclose(top->noise_file);
  top->noise_file = fopen(path, "w");
  return top->noise_file ? 0 : -1;
}

void hps_top_noise_close(void) {
  if (top->noise_file) fclose(top->noise_file);
  top->noise_file = NULL;
}

/* UNIT CHECKS FOR THE MONITORS: arguments and results pass through two word buffers */

#define MON_WORDS 4096

static uint32_t mon_in[MON_WORDS];
static uint32_t mon_out[MON_WORDS];

void hps_mon_clear(void) {
  memset(mon_in, 0, sizeof mon_in);
  memset(mon_out, 0, sizeof mon_out);
}

void hps_mon_put(int index, int word) {
  if (index >= 0 && index < MON_WORDS) mon_in[index] = (uint32_t)word;
}

int hps_mon_get(int index) { return index >= 0 && index < MON_WORDS ? (int)mon_out[index] : 0; }

const char *hps_mon_message(void) { return ""; }

static int in_bit(int base, int bit) { return (int)((mon_in[base + bit / 32] >> (bit % 32)) & 1u); }

static void out_bit(int base, int bit, int value) {
  if (value) mon_out[base + bit / 32] |= 1u << (bit % 32);
}

int hps_mon_cbits(int a, int rnti) {
  memset(mon_out, 0, sizeof mon_out);
  if (a < HPS_M_A_MIN || a > HPS_M_A_MAX) return -1;
  uint8_t payload[HPS_M_A_MAX];
  uint8_t c[HPS_M_K_MAX];
  uint8_t c_il[HPS_M_K_MAX];
  hps_m_payload_from_words(mon_in, a, payload);
  hps_m_crc_attach(payload, a, (uint16_t)rnti, c);
  hps_m_crc_interleave(c, a + 24, c_il);
  for (int k = 0; k < a + 24; k++) out_bit(0, k, c_il[k]);
  return a + 24;
}

int hps_mon_cons(int k, int e) {
  memset(mon_out, 0, sizeof mon_out);
  hps_m_cons_t cons;
  if (hps_m_cons(k, e, &cons) != 0) return -1;
  for (int p = 0; p < cons.N; p++) out_bit(0, p, cons.info[p]);
  return (cons.n << 8) | cons.mode;
}

/* Construction record rebuilt from an information bitmap at mon_in[base] */
static int cons_from_bitmap(int base, int n_log2, int mode, int e, hps_m_cons_t *cons) {
  memset(cons, 0, sizeof(*cons));
  if (n_log2 < HPS_M_N_MIN_LOG || n_log2 > HPS_M_N_MAX_LOG) return -1;
  cons->n = n_log2;
  cons->N = 1 << n_log2;
  cons->mode = mode;
  cons->E = e;
  for (int p = 0; p < cons->N; p++)
    if (in_bit(base, p)) {
      if (cons->K == HPS_M_K_MAX) return -1;
      cons->info[p] = 1;
      cons->info_pos[cons->K++] = (uint16_t)p;
    }
  return 0;
}

int hps_mon_encode(int n_log2) {
  memset(mon_out, 0, sizeof mon_out);
  hps_m_cons_t cons;
  if (cons_from_bitmap(0, n_log2, 0, 0, &cons) != 0) return -1;
  uint8_t c_il[HPS_M_K_MAX];
  uint8_t d[HPS_M_N_MAX];
  for (int k = 0; k < cons.K; k++) c_il[k] = (uint8_t)in_bit(16, k);
  hps_m_polar_encode(c_il, &cons, d);
  for (int p = 0; p < cons.N; p++) out_bit(0, p, d[p]);
  return cons.K;
}

int hps_mon_rate_match(int n_log2, int mode, int al_code, int c_init) {
  memset(mon_out, 0, sizeof mon_out);
  if (al_code < 0 || al_code > 4) return -1;
  int E = LLRS_PER_CCE << al_code;
  hps_m_cons_t cons;
  memset(&cons, 0, sizeof cons);
  cons.n = n_log2;
  cons.N = 1 << n_log2;
  cons.mode = mode;
  cons.E = E;
  uint8_t d[HPS_M_N_MAX];
  uint8_t e[HPS_M_E_MAX];
  uint8_t f[HPS_M_E_MAX];
  for (int p = 0; p < cons.N; p++) d[p] = (uint8_t)in_bit(0, p);
  if (hps_m_rate_match(d, &cons, E, e) != 0) return -1;
  hps_m_scramble(e, E, (uint32_t)c_init, f);
  for (int k = 0; k < E; k++) out_bit(0, k, f[k]);
  return E;
}

int hps_mon_quantize(int x, int gain) { return hps_m_quantize((int16_t)x, (uint16_t)gain); }

int hps_mon_bank_word(int bank, int word, int slot) {
  (void)bank;
  image_t *image = image_of(slot & 0xFFFF);
  if (!image || word < 0 || word >= BANK_WORDS) return -1;
  if (image->state[word] == WORD_UNSURE) return -1;
  if (image->state[word] == WORD_EMPTY) return 0;
  uint32_t value = 0;
  for (int j = 0; j < 4; j++) value |= ((uint32_t)image->llr[4 * word + j] & 0x3Fu) << (6 * j);
  return (int)value;
}

int hps_mon_rate_recover(int slot, int al_code, int cce, int a, int c_init) {
  memset(mon_out, 0, sizeof mon_out);
  image_t *image = image_of(slot & 0xFFFF);
  if (!image || al_code < 0 || al_code > 4) return -1;
  int al = 1 << al_code;
  if (cce + al > CCE_COUNT) return -1;
  int8_t bank[BANK_LLRS];
  memset(bank, 0, sizeof bank);
  for (int w = 0; w < BANK_WORDS; w++)
    if (image->state[w] != WORD_EMPTY) memcpy(&bank[4 * w], &image->llr[4 * w], 4);
  for (int w = 27 * cce; w < 27 * (cce + al); w++)
    if (image->state[w] == WORD_UNSURE) return -1;
  hps_m_cons_t cons;
  if (hps_m_cons(a + 24, LLRS_PER_CCE * al, &cons) != 0) return -1;
  int8_t llr[HPS_M_N_MAX];
  if (hps_m_rate_recover(bank, cce, al, a + 24, a, (uint32_t)c_init, &cons, llr) != 0) return -1;
  for (int p = 0; p < cons.N; p++) mon_out[p / 4] |= ((uint32_t)(uint8_t)llr[p]) << (8 * (p % 4));
  return cons.N;
}

int hps_mon_decode(int a, int n_log2) {
  memset(mon_out, 0, sizeof mon_out);
  hps_m_cons_t cons;
  if (cons_from_bitmap(128, n_log2, 0, 0, &cons) != 0 || cons.K != a + 24) return -1;
  int8_t llr[HPS_M_N_MAX];
  for (int p = 0; p < cons.N; p++) llr[p] = (int8_t)((mon_in[p / 4] >> (8 * (p % 4))) & 0xFFu);
  /* checkpoints at mon_in[144 + c]: index in bits 31:16, threshold in 15:0 */
  hps_m_scl_stop_t stop;
  stop.count = HPS_M_STOP_POINTS;
  for (int c = 0; c < HPS_M_STOP_POINTS; c++) {
    stop.after[c] = (uint16_t)(mon_in[144 + c] >> 16);
    stop.threshold[c] = (uint16_t)(mon_in[144 + c] & 0xFFFFu);
  }
  hps_m_scl_result_t *result = (hps_m_scl_result_t *)malloc(sizeof(hps_m_scl_result_t));
  if (hps_m_scl_decode_stop(llr, &cons, a, &stop, result) < 0) {
    free(result);
    return -1;
  }
  mon_out[9 * HPS_M_SCL_LIST] = (uint32_t)result->cycles;
  for (int l = 0; l < HPS_M_SCL_LIST; l++) {
    const hps_m_scl_path_t *path = &result->path[l];
    mon_out[9 * l] = path->failed;
    mon_out[9 * l + 1] = path->metric;
    mon_out[9 * l + 2] = path->syndrome;
    for (int k = 0; k < cons.K; k++) out_bit(9 * l + 3, k, path->bits[k]);
  }
  free(result);
  return 0;
}

int hps_mon_cfg(int epoch, int ue) {
  memset(mon_out, 0, sizeof mon_out);
  int index = history_index(epoch & 0xFFFF);
  if (index < 0 || ue < 0 || ue >= UE_COUNT) return -1;
  for (int w = 0; w < UE_WORDS; w++) mon_out[w] = top->history[index][ue][w];
  return 0;
}

/* Threshold words of the decode of (AL code, K) in window slot: mon_out[c] is
   the threshold and mon_out[3 + c] the information bit index of checkpoint c */
int hps_mon_stop(int slot, int al_code, int k) {
  memset(mon_out, 0, sizeof mon_out);
  int epoch = epoch_of_slot(slot & 0xFFFF);
  if (epoch < 0 || history_index(epoch) < 0 || al_code < 0 || al_code > 4) return -1;
  hps_m_scl_stop_t stop;
  stop_of_epoch(epoch, al_code, k, &stop);
  for (int c = 0; c < HPS_M_STOP_POINTS; c++) {
    mon_out[c] = stop.threshold[c];
    mon_out[HPS_M_STOP_POINTS + c] = stop.after[c];
  }
  return epoch;
}

/* FLAGS AND CORE EVENTS FOR THE TESTBENCH */

int hps_top_flag_reports(int flag) {
  return flag >= 0 && flag < 4 ? total_flag_reports[flag] : 0;
}

int hps_top_both_finishes(void) { return total_both_finish; }

int hps_top_hits(void) { return total_hits; }

int hps_top_udec_found(void) { return total_udec_found; }

int hps_top_cover_points(void) { return COVER_POINTS; }
const char *hps_top_cover_name(int index) {
  return index >= 0 && index < COVER_POINTS ? cover_names[index] : "";
}
long long hps_top_cover_count(int index) {
  return index >= 0 && index < COVER_POINTS ? cover_count[index] : 0;
}

static int job_consumes(const job_t *job, int code, int cce, int a, uint32_t c_init) {
  ue_t ue = ue_of_epoch(job_epoch(job), job->ue);
  if (hps_m_c_init((uint16_t)ue.nrnti, (uint16_t)ue.nid) != c_init) return 0;
  for (int index = 0; index < srch_count(job, code); index++) {
    if (srch_start(job, code, index) != cce) continue;
    for (int size_index = 0; size_index < 2; size_index++)
      if (ue.size[size_index] == a) return 1;
  }
  return 0;
}

/* Both cores offered a new result in one cycle. The event counts when one
   search job of the window consumes both decodes. */
int hps_top_both_finish(long long cycle, int slot, int code0, int cce0, int a0, int c_init0,
                        int code1, int cce1, int a1, int c_init1) {
  int shared = 0;
  for (int i = 0; i < top->job_count; i++) {
    const job_t *job = &top->jobs[i];
    if (!job->is_search || job->kind != KIND_PDCCH || job->slot != slot || job->late) continue;
    if (job_consumes(job, code0, cce0, a0, (uint32_t)c_init0) &&
        job_consumes(job, code1, cce1, a1, (uint32_t)c_init1))
      shared++;
  }
  if (shared) {
    total_both_finish++;
    note("cycle %lld: both cores finished, al %d cce %d a %d and al %d cce %d a %d, %d shared "
         "consumers", cycle, 1 << code0, cce0, a0, 1 << code1, cce1, a1, shared);
  }
  return shared;
}

/* UCI UNIT CHECKS */

/* Construction of a UCI block of K_r and E_r: mon_out[0..31] the information
   set and mon_out[32..63] the parity-check positions. n_PC follows from K_r,
   which is 25 or less exactly for A 12 to 19. */
int hps_mon_ucons(int k, int e) {
  memset(mon_out, 0, sizeof mon_out);
  int n_pc = k <= 25 ? 3 : 0;
  int n_pc_wm = n_pc && e - k + 3 > 192;
  hps_m_ucons_t *cons = (hps_m_ucons_t *)calloc(1, sizeof(hps_m_ucons_t));
  int result = -1;
  if (hps_m_uci_cons(k, e, n_pc, n_pc_wm, cons) == 0) {
    for (int p = 0; p < cons->N; p++) {
      out_bit(0, p, cons->info[p]);
      out_bit(32, p, cons->pc[p]);
    }
    result = (cons->n << 8) | cons->mode;
  }
  free(cons);
  return result;
}

/* The UCI job of gen seq coded with the configuration of epoch: mon_out[0..31]
   c of block r, [32..63] its information set, [64..95] its parity-check
   positions, [96..127] its codeword, [128..383] the scrambled bits of the
   whole job, and at [384..391] C, filler, L, K_r, E_r, n, mode and E */
int hps_mon_uci(int seq, int epoch, int block) {
  memset(mon_out, 0, sizeof mon_out);
  job_t *job = NULL;
  for (int i = 0; i < top->job_count && !job; i++)
    if (gen_uci(&top->jobs[i]) && top->jobs[i].seq == seq && !top->jobs[i].reported)
      job = &top->jobs[i];
  if (!job || history_index(epoch & 0xFFFF) < 0) return -1;
  const hps_m_uci_t *uci = (const hps_m_uci_t *)gen_coded(job, epoch & 0xFFFF);
  if (!uci || block < 0 || block >= uci->C) return -1;
  for (int k = 0; k < uci->K; k++) out_bit(0, k, uci->c[block][k]);
  for (int p = 0; p < uci->cons.N; p++) {
    out_bit(32, p, uci->cons.info[p]);
    out_bit(64, p, uci->cons.pc[p]);
    out_bit(96, p, uci->d[block][p]);
  }
  for (int j = 0; j < uci_e(job); j++) out_bit(128, j, uci->f[j]);
  mon_out[384] = (uint32_t)uci->C;
  mon_out[385] = (uint32_t)uci->filler;
  mon_out[386] = (uint32_t)uci->L;
  mon_out[387] = (uint32_t)uci->K;
  mon_out[388] = (uint32_t)uci->E_r;
  mon_out[389] = (uint32_t)uci->cons.n;
  mon_out[390] = (uint32_t)uci->cons.mode;
  mon_out[391] = (uint32_t)uci_e(job);
  return 0;
}

/* The UCI decode job behind a decode command: the job of the window's slot
   whose block starts at bank LLR llr_start with E_r LLRs and whose UE gives
   c_init. mon_out[0..31] is the information set, [32..63] the parity-check
   positions, [64..319] the channel LLRs of the block, four a word, and
   [320..322] K_r, the CRC length and the job's search sequence number. The
   result is n << 8 | mode, -1 for no such job and -2 when the bank words are
   not known. */
int hps_mon_udec(int slot, int llr_start, int e_r, int block, int c_init) {
  memset(mon_out, 0, sizeof mon_out);
  const job_t *job = NULL;
  int epoch = 0;
  for (int i = 0; i < top->job_count && !job; i++) {
    const job_t *candidate = &top->jobs[i];
    if (!udec(candidate) || candidate->reported || candidate->slot != (slot & 0xFFFF)) continue;
    int blocks = udec_blocks(candidate);
    int length = blocks ? udec_e(candidate) / blocks : 0;
    if (block >= blocks || length != e_r || 4 * udec_w(candidate) + block * length != llr_start)
      continue;
    int candidate_epoch = job_epoch(candidate);
    if (udec_c_init(candidate, candidate_epoch) != (uint32_t)c_init) continue;
    job = candidate;
    epoch = candidate_epoch;
  }
  if (!job) return -1;
  hps_m_uci_t *uci = udec_sizes(job, epoch);
  if (!uci) return -1;
  for (int p = 0; p < uci->cons.N; p++) {
    out_bit(0, p, uci->cons.info[p]);
    out_bit(32, p, uci->cons.pc[p]);
  }
  mon_out[320] = (uint32_t)uci->K;
  mon_out[321] = (uint32_t)uci->L;
  mon_out[322] = (uint32_t)job->seq;
  int result = (uci->cons.n << 8) | uci->cons.mode;
  int8_t *bank = (int8_t *)malloc(BANK_LLRS);
  int8_t llr[HPS_M_UCI_N_MAX];
  int W = udec_w(job);
  if (bank_of_slot(job->slot, bank, W, W + (udec_e(job) + 3) / 4 - 1))
    result = -2;
  else if (hps_m_uci_rate_recover(bank, uci, block, llr) != 0)
    result = -1;
  else
    for (int p = 0; p < uci->cons.N; p++)
      mon_out[64 + p / 4] |= ((uint32_t)(uint8_t)llr[p]) << (8 * (p % 4));
  free(bank);
  free(uci);
  return result;
}

/* One UCI block decoded from the channel LLRs at mon_in[0..255], four a word,
   with the construction of K_r and E_r. mon_out[0] is the verdict, [1] the
   metric, [2] the cycles and [3..34] the winner's K_r bits in c order. */
int hps_mon_udecode(int k, int e, int crc_len) {
  memset(mon_out, 0, sizeof mon_out);
  int n_pc = crc_len == 6 ? 3 : 0;
  int n_pc_wm = n_pc && e - k + 3 > 192;
  hps_m_ucons_t *cons = (hps_m_ucons_t *)calloc(1, sizeof(hps_m_ucons_t));
  hps_m_scl_uci_result_t *result = (hps_m_scl_uci_result_t *)malloc(sizeof(hps_m_scl_uci_result_t));
  int8_t llr[HPS_M_UCI_N_MAX];
  int status = -1;
  if (hps_m_uci_cons(k, e, n_pc, n_pc_wm, cons) == 0) {
    for (int p = 0; p < cons->N; p++) llr[p] = (int8_t)((mon_in[p / 4] >> (8 * (p % 4))) & 0xFFu);
    if (hps_m_scl_decode_uci(llr, cons, crc_len, result) >= 0 && result->winner >= 0) {
      mon_out[0] = result->pass;
      mon_out[1] = result->metric;
      mon_out[2] = (uint32_t)result->cycles;
      for (int i = 0; i < k; i++) out_bit(3, i, result->bits[i]);
      status = 0;
    }
  }
  free(result);
  free(cons);
  return status;
}

/* PBCH UNIT CHECKS */

/* The PBCH generate job gen seq: mon_out[0..1] c' (bit k of c' at bit k mod
   32 of word k / 32), [32..47] the codeword, [64..90] the scrambled coded
   bits, and at [96..100] the payload, interleaved, mask and scrambled words
   (a_0 at bit 31) and nu. The result is 0, or -1 for no such job or an
   INVALID descriptor. */
int hps_mon_bch(int seq) {
  memset(mon_out, 0, sizeof mon_out);
  job_t *job = NULL;
  for (int i = 0; i < top->job_count && !job; i++)
    if (gen_bch(&top->jobs[i]) && top->jobs[i].seq == seq && !top->jobs[i].reported)
      job = &top->jobs[i];
  if (!job) return -1;
  const hps_m_bch_code_t *code = (const hps_m_bch_code_t *)gen_coded(job, job_epoch(job));
  if (!code) return -1;
  for (int k = 0; k < HPS_M_BCH_K; k++) out_bit(0, k, code->c_il[k]);
  for (int p = 0; p < code->cons.N; p++) out_bit(32, p, code->d[p]);
  for (int j = 0; j < HPS_M_BCH_E; j++) out_bit(64, j, code->f[j]);
  mon_out[96] = code->payload;
  mon_out[97] = code->interleaved;
  mon_out[98] = code->mask;
  mon_out[99] = code->scrambled;
  mon_out[100] = (uint32_t)code->nu;
  return 0;
}

/* The PBCH decode job behind a hypothesis command: a job of the window's slot
   that reads from bank LLR llr_start, whose cell is c_init and whose mask
   names nu. mon_out[0..127] are the N = 512 channel LLRs of the hypothesis,
   four a word, and mon_out[128] the job's search sequence number. The result
   is the job's L_max, -1 for no such job and -2 when the bank words are not
   known. */
int hps_mon_bdec(int slot, int llr_start, int c_init, int nu) {
  memset(mon_out, 0, sizeof mon_out);
  const job_t *job = NULL;
  for (int i = 0; i < top->job_count && !job; i++) {
    const job_t *candidate = &top->jobs[i];
    if (!bdec(candidate) || candidate->reported || candidate->slot != (slot & 0xFFFF) ||
        !bdec_descriptor_ok(candidate))
      continue;
    if (4 * bdec_w(candidate) != llr_start || bdec_cell(candidate) != c_init) continue;
    if (nu < 0 || nu >= HPS_M_BCH_NU_COUNT || !((bdec_mask(candidate) >> nu) & 1u)) continue;
    job = candidate;
  }
  if (!job) return -1;
  mon_out[128] = (uint32_t)job->seq;
  if (!image_of(job->slot)) return -2;
  hps_m_cons_t cons;
  if (hps_m_cons(HPS_M_BCH_K, HPS_M_BCH_E, &cons) != 0) return -1;
  int result = bdec_lmax(job);
  int8_t *bank = (int8_t *)malloc(BANK_LLRS);
  int8_t llr[HPS_M_N_MAX];
  int W = bdec_w(job);
  if (bank_of_slot(job->slot, bank, W, W + HPS_M_BCH_WORDS - 1))
    result = -2;
  else if (hps_m_bch_rate_recover(bank, W, bdec_cell(job), nu, &cons, llr) != 0)
    result = -1;
  else
    for (int p = 0; p < cons.N; p++) mon_out[p / 4] |= ((uint32_t)(uint8_t)llr[p]) << (8 * (p % 4));
  free(bank);
  return result;
}

/* One PBCH hypothesis decoded from the channel LLRs at mon_in[0..127] with the
   checkpoints at mon_in[144 + c], as hps_mon_decode lays them out, under the
   CRC constant without leading ones */
int hps_mon_bdecode(void) {
  memset(mon_out, 0, sizeof mon_out);
  hps_m_cons_t cons;
  if (hps_m_cons(HPS_M_BCH_K, HPS_M_BCH_E, &cons) != 0) return -1;
  int8_t llr[HPS_M_N_MAX];
  for (int p = 0; p < cons.N; p++) llr[p] = (int8_t)((mon_in[p / 4] >> (8 * (p % 4))) & 0xFFu);
  hps_m_scl_stop_t stop;
  stop.count = HPS_M_STOP_POINTS;
  for (int c = 0; c < HPS_M_STOP_POINTS; c++) {
    stop.after[c] = (uint16_t)(mon_in[144 + c] >> 16);
    stop.threshold[c] = (uint16_t)(mon_in[144 + c] & 0xFFFFu);
  }
  hps_m_scl_result_t *result = (hps_m_scl_result_t *)malloc(sizeof(hps_m_scl_result_t));
  if (hps_m_scl_decode_bch(llr, &cons, &stop, result) < 0) {
    free(result);
    return -1;
  }
  mon_out[9 * HPS_M_SCL_LIST] = (uint32_t)result->cycles;
  for (int l = 0; l < HPS_M_SCL_LIST; l++) {
    const hps_m_scl_path_t *path = &result->path[l];
    mon_out[9 * l] = path->failed;
    mon_out[9 * l + 1] = path->metric;
    mon_out[9 * l + 2] = path->syndrome;
    for (int k = 0; k < cons.K; k++) out_bit(9 * l + 3, k, path->bits[k]);
  }
  free(result);
  return 0;
}
