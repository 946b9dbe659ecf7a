#ifndef HPS_M_CMD_H
#define HPS_M_CMD_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* SIZES */
#define HPS_CMD_FIELDS 24
#define HPS_CMD_KEY_LEN 16
#define HPS_CMD_VALUE_LEN 448 /* a 1,728-bit payload in hexadecimal */
#define HPS_CMD_TEXT_LEN 1024
#define HPS_CMD_LIST_MAX 8
#define HPS_CMD_PAYLOAD_WORDS 5
#define HPS_CMD_UCI_WORDS 54

typedef enum {
  HPS_CMD_ERROR = -1,
  HPS_CMD_END = 0,
  HPS_CMD_CFG = 1,
  HPS_CMD_COMMIT = 2,
  HPS_CMD_GEN = 3,
  HPS_CMD_SEARCH = 4,
  HPS_CMD_ABORT = 5,
  HPS_CMD_SLOT_LOAD = 6,
  HPS_CMD_STROBE = 7,
  HPS_CMD_RUN = 8,
  HPS_CMD_LLR = 9,
  HPS_CMD_RESET = 10,
  HPS_CMD_APB = 11,
  HPS_CMD_EXPECT = 12,
  HPS_CMD_RANDOM = 13,
  HPS_CMD_UGEN = 14,
  HPS_CMD_UDEC = 15,
  HPS_CMD_BGEN = 16,
  HPS_CMD_BDEC = 17
} hps_cmd_kind_t;

typedef struct {
  char key[HPS_CMD_KEY_LEN];
  char value[HPS_CMD_VALUE_LEN];
} hps_cmd_field_t;

typedef struct {
  int kind;
  int line;
  int field_count;
  hps_cmd_field_t field[HPS_CMD_FIELDS];
  char text[HPS_CMD_TEXT_LEN];
} hps_cmd_t;

/* ONE COMMAND */
int hps_cmd_parse(const char *text, int line, hps_cmd_t *cmd, char *error, int error_len);
const char *hps_cmd_kind_name(int kind);
int hps_cmd_has(const hps_cmd_t *cmd, const char *key);
long long hps_cmd_int(const hps_cmd_t *cmd, const char *key, long long fallback);
int hps_cmd_list(const hps_cmd_t *cmd, const char *key, long long *values, int max);
int hps_cmd_payload(const hps_cmd_t *cmd, const char *key, uint32_t *words);
int hps_cmd_uci_payload(const hps_cmd_t *cmd, const char *key, uint32_t *words);
int hps_cmd_centi(const hps_cmd_t *cmd, const char *key, int fallback);
int hps_cmd_al_code(int al);

/* SCRIPT, the current command of the open case file */
int hps_cmd_open(const char *path, int seed);
int hps_cmd_push_text(const char *text);
int hps_cmd_next(void);
const hps_cmd_t *hps_cmd_current(void);
int hps_cmd_kind(void);
int hps_cmd_line(void);
const char *hps_cmd_text(void);
const char *hps_cmd_error(void);
int hps_cmd_has_key(const char *key);
int hps_cmd_get(const char *key, int fallback);
int hps_cmd_count(const char *key);
int hps_cmd_item(const char *key, int index);
int hps_cmd_word(const char *key, int index);
int hps_cmd_uci_word(const char *key, int index);
int hps_cmd_snr(const char *key, int fallback);

#ifdef __cplusplus
}
#endif

#endif
