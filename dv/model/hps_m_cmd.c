#include "hps_m_cmd.h"

#include <ctype.h>
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* KEYWORDS AND KEYS */

/* Directives of the frame error and noise-only runs. Like random they expand
   into plain commands and never reach the testbench. */
#define CMD_FER 100
#define CMD_UFER 102
#define CMD_NOISE_SEARCH 101
#define CMD_BFER 103
#define CMD_BNOISE 104

typedef struct {
  const char *name;
  int kind;
  const char *keys;      /* every key the command takes */
  const char *required;  /* keys that must be given */
} cmd_spec_t;

static const cmd_spec_t specs[] = {
    {"cfg", HPS_CMD_CFG, " ue rnti nid sizes nrnti valid uci_rnti uci_nid ", " ue "},
    {"commit", HPS_CMD_COMMIT, " slot ", " slot "},
    {"gen", HPS_CMD_GEN, " slot ue rnti a al cce dci snr_db loop sym count ",
     " slot ue rnti a al cce dci "},
    {"search", HPS_CMD_SEARCH, " slot ue al1 al2 al4 al8 al16 count ", " slot ue "},
    {"ugen", HPS_CMD_UGEN, " slot ue a e llr uci snr_db loop sym count ", " slot ue a e llr uci "},
    {"udec", HPS_CMD_UDEC, " slot ue a e llr count ", " slot ue a e llr "},
    {"bgen", HPS_CMD_BGEN, " slot pci lmax ssb llr mib sfn4 hrf kssb snr_db loop sym count err ",
     " slot pci lmax ssb llr "},
    {"bdec", HPS_CMD_BDEC, " slot pci lmax ssb llr count err ", " slot pci lmax ssb llr "},
    {"abort", HPS_CMD_ABORT, " slot busy udec pair bch ", " slot "},
    {"slot_load", HPS_CMD_SLOT_LOAD, " slot arm ", " slot "},
    {"strobe", HPS_CMD_STROBE, " count every after on lead measure ", ""},
    {"run", HPS_CMD_RUN, " cycles idle sym_stall rpt_stall llr_gap ", ""},
    {"llr", HPS_CMD_LLR,
     " slot ue rnti a al cce dci snr_db nid nrnti send gap first last words reset at tag noise stop ",
     " slot "},
    {"reset", HPS_CMD_RESET, " cycles busy udec pair bch ", ""},
    {"apb", HPS_CMD_APB, " read write addr data expect mask err strb busy ", " addr "},
    {"expect", HPS_CMD_EXPECT,
     " decodes table_full hits_dropped both_finish budget after_reset hits uci_found missing ", ""},
    {"random", HPS_CMD_RANDOM,
     " slots first ues gen search period commit abort load measure uci uci_e uci_snr uci_db udec "
     "pbch pbch_snr pbch_bad bdec ",
     " slots first "},
    {"fer", CMD_FER, " slots first ue rnti nid a al snr_db ", " slots first a al snr_db "},
    {"ufer", CMD_UFER, " slots first ue a e jobs snr_db ", " slots first a e snr_db "},
    {"bfer", CMD_BFER, " slots first jobs snr_db ", " slots first snr_db "},
    {"bnoise", CMD_BNOISE, " slots first jobs snr_db ", " slots first snr_db "},
    {"noise_search", CMD_NOISE_SEARCH, " slots first ue rnti nid a al snr_db signal noise stop ",
     " slots first a al snr_db "},
};

#define SPEC_COUNT ((int)(sizeof(specs) / sizeof(specs[0])))

/* Next token of *cursor delimited by any of delims, or NULL */
static char *token(char **cursor, const char *delims) {
  char *start = *cursor;
  while (*start && strchr(delims, *start)) start++;
  if (!*start) {
    *cursor = start;
    return NULL;
  }
  char *end = start;
  while (*end && !strchr(delims, *end)) end++;
  if (*end) *end++ = '\0';
  *cursor = end;
  return start;
}

static int listed(const char *list, const char *key) {
  char probe[HPS_CMD_KEY_LEN + 2];
  snprintf(probe, sizeof probe, " %s ", key);
  return strstr(list, probe) != NULL;
}

const char *hps_cmd_kind_name(int kind) {
  for (int i = 0; i < SPEC_COUNT; i++)
    if (specs[i].kind == kind) return specs[i].name;
  return kind == HPS_CMD_END ? "end" : "error";
}

/* ONE COMMAND */

int hps_cmd_parse(const char *text, int line, hps_cmd_t *cmd, char *error, int error_len) {
  memset(cmd, 0, sizeof(*cmd));
  cmd->line = line;
  snprintf(cmd->text, sizeof cmd->text, "%s", text);

  char buffer[HPS_CMD_TEXT_LEN];
  snprintf(buffer, sizeof buffer, "%s", text);
  char *save = buffer;
  char *word = token(&save, " \t\r\n");
  if (!word) {
    cmd->kind = HPS_CMD_END;
    return 0;
  }

  const cmd_spec_t *spec = NULL;
  for (int i = 0; i < SPEC_COUNT; i++)
    if (strcmp(word, specs[i].name) == 0) spec = &specs[i];
  if (!spec) {
    snprintf(error, (size_t)error_len, "line %d: unknown command '%s'", line, word);
    cmd->kind = HPS_CMD_ERROR;
    return -1;
  }
  cmd->kind = spec->kind;

  /* A bare word is a flag with the value 1 */
  while ((word = token(&save, " \t\r\n")) != NULL) {
    if (cmd->field_count == HPS_CMD_FIELDS) {
      snprintf(error, (size_t)error_len, "line %d: too many fields", line);
      cmd->kind = HPS_CMD_ERROR;
      return -1;
    }
    hps_cmd_field_t *field = &cmd->field[cmd->field_count];
    char *equals = strchr(word, '=');
    if (equals) {
      *equals = '\0';
      snprintf(field->value, sizeof field->value, "%s", equals + 1);
    } else {
      snprintf(field->value, sizeof field->value, "1");
    }
    snprintf(field->key, sizeof field->key, "%s", word);
    if (!listed(spec->keys, field->key)) {
      snprintf(error, (size_t)error_len, "line %d: '%s' takes no key '%s'", line, spec->name,
               field->key);
      cmd->kind = HPS_CMD_ERROR;
      return -1;
    }
    if (hps_cmd_has(cmd, field->key)) {
      snprintf(error, (size_t)error_len, "line %d: key '%s' given twice", line, field->key);
      cmd->kind = HPS_CMD_ERROR;
      return -1;
    }
    cmd->field_count++;
  }

  if (cmd->kind == HPS_CMD_UGEN && hps_cmd_has(cmd, "uci")) {
    uint32_t words[HPS_CMD_UCI_WORDS];
    if (hps_cmd_uci_payload(cmd, "uci", words) != 0) {
      snprintf(error, (size_t)error_len, "line %d: uci= needs at most 432 hexadecimal digits",
               line);
      cmd->kind = HPS_CMD_ERROR;
      return -1;
    }
  }

  char required[128];
  snprintf(required, sizeof required, "%s", spec->required);
  char *save_required = required;
  for (char *key = token(&save_required, " "); key; key = token(&save_required, " ")) {
    if (!hps_cmd_has(cmd, key)) {
      snprintf(error, (size_t)error_len, "line %d: '%s' needs '%s='", line, spec->name, key);
      cmd->kind = HPS_CMD_ERROR;
      return -1;
    }
  }
  return 0;
}

static const hps_cmd_field_t *find(const hps_cmd_t *cmd, const char *key) {
  for (int i = 0; i < cmd->field_count; i++)
    if (strcmp(cmd->field[i].key, key) == 0) return &cmd->field[i];
  return NULL;
}

int hps_cmd_has(const hps_cmd_t *cmd, const char *key) { return find(cmd, key) != NULL; }

static long long number(const char *text) { return strtoll(text, NULL, 0); }

long long hps_cmd_int(const hps_cmd_t *cmd, const char *key, long long fallback) {
  const hps_cmd_field_t *field = find(cmd, key);
  return field ? number(field->value) : fallback;
}

int hps_cmd_list(const hps_cmd_t *cmd, const char *key, long long *values, int max) {
  const hps_cmd_field_t *field = find(cmd, key);
  if (!field) return 0;
  int count = 0;
  const char *cursor = field->value;
  while (*cursor && count < max) {
    char *end = NULL;
    values[count++] = strtoll(cursor, &end, 0);
    if (end == cursor) break;
    cursor = (*end == ',') ? end + 1 : end;
    if (*end != ',') break;
  }
  return count;
}

/* Payload in hexadecimal into count words, low word first */
static int hex_words(const hps_cmd_t *cmd, const char *key, uint32_t *words, int count) {
  memset(words, 0, sizeof(uint32_t) * (size_t)count);
  const hps_cmd_field_t *field = find(cmd, key);
  if (!field) return -1;
  const char *digits = field->value;
  if (digits[0] == '0' && (digits[1] == 'x' || digits[1] == 'X')) digits += 2;
  int length = (int)strlen(digits);
  int nibble = 0;
  for (int i = length - 1; i >= 0; i--) {
    char c = digits[i];
    if (c == '_') continue;
    if (!isxdigit((unsigned char)c)) return -1;
    int value = isdigit((unsigned char)c) ? c - '0' : (tolower((unsigned char)c) - 'a' + 10);
    if (nibble >= 8 * count) return -1;
    words[nibble / 8] |= (uint32_t)value << (4 * (nibble % 8));
    nibble++;
  }
  return 0;
}

/* DCI payload, up to 160 bits */
int hps_cmd_payload(const hps_cmd_t *cmd, const char *key, uint32_t *words) {
  return hex_words(cmd, key, words, HPS_CMD_PAYLOAD_WORDS);
}

/* UCI payload, up to 1,728 bits */
int hps_cmd_uci_payload(const hps_cmd_t *cmd, const char *key, uint32_t *words) {
  return hex_words(cmd, key, words, HPS_CMD_UCI_WORDS);
}

/* Decimal with up to two places, returned in hundredths */
int hps_cmd_centi(const hps_cmd_t *cmd, const char *key, int fallback) {
  const hps_cmd_field_t *field = find(cmd, key);
  if (!field) return fallback;
  double value = strtod(field->value, NULL);
  return (int)(value >= 0 ? value * 100.0 + 0.5 : value * 100.0 - 0.5);
}

int hps_cmd_al_code(int al) {
  for (int code = 0; code < 5; code++)
    if (al == (1 << code)) return code;
  return -1;
}

/* SCRIPT */

#define PENDING_START 1024

typedef struct {
  FILE *file;
  int line;
  char rest[HPS_CMD_TEXT_LEN];  /* text after a ';' on the current line */
  int has_rest;
  char **pending;  /* generated lines, taken before the file */
  int pending_size;
  int pending_head;
  int pending_count;
  unsigned long long random_state;
  hps_cmd_t current;
  char error[256];
} script_t;

static script_t script;

static unsigned long long draw(void) {
  /* splitmix64 */
  unsigned long long z = (script.random_state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static int draw_below(int limit) { return limit <= 0 ? 0 : (int)(draw() % (unsigned)limit); }

int hps_cmd_open(const char *path, int seed) {
  if (script.file) fclose(script.file);
  for (int i = 0; i < script.pending_count; i++)
    free(script.pending[(script.pending_head + i) % script.pending_size]);
  free(script.pending);
  memset(&script, 0, sizeof script);
  script.pending_size = PENDING_START;
  script.pending = (char **)calloc((size_t)script.pending_size, sizeof(char *));
  script.random_state = 0x5EED0000ull + (unsigned long long)(unsigned)seed;
  script.file = fopen(path, "r");
  if (!script.file) {
    snprintf(script.error, sizeof script.error, "cannot open %s", path);
    return -1;
  }
  return 0;
}

/* A long random run expands to more lines than any fixed queue would hold, so
   the queue doubles when full rather than drop the slots at its end */
int hps_cmd_push_text(const char *text) {
  if (script.pending_count == script.pending_size) {
    int size = script.pending_size * 2;
    char **grown = (char **)calloc((size_t)size, sizeof(char *));
    if (!grown) {
      fprintf(stderr, "hps_cmd: out of memory for %d generated lines\n", size);
      abort();
    }
    for (int i = 0; i < script.pending_count; i++)
      grown[i] = script.pending[(script.pending_head + i) % script.pending_size];
    free(script.pending);
    script.pending = grown;
    script.pending_size = size;
    script.pending_head = 0;
  }
  int slot = (script.pending_head + script.pending_count) % script.pending_size;
  size_t length = strlen(text) + 1;
  script.pending[slot] = (char *)malloc(length);
  memcpy(script.pending[slot], text, length);
  script.pending_count++;
  return 0;
}

static int pending_pop(char *out, int out_len) {
  if (script.pending_count == 0) return 0;
  char *text = script.pending[script.pending_head];
  snprintf(out, (size_t)out_len, "%s", text);
  free(text);
  script.pending[script.pending_head] = NULL;
  script.pending_head = (script.pending_head + 1) % script.pending_size;
  script.pending_count--;
  return 1;
}

/* One statement from the pending lines or the file, comments removed */
static int next_statement(char *out, int out_len) {
  for (;;) {
    if (pending_pop(out, out_len)) return 1;

    char raw[HPS_CMD_TEXT_LEN];
    if (script.has_rest) {
      snprintf(raw, sizeof raw, "%s", script.rest);
      script.has_rest = 0;
    } else {
      if (!script.file || !fgets(raw, sizeof raw, script.file)) return 0;
      script.line++;
      char *hash = strchr(raw, '#');
      if (hash) *hash = '\0';
    }

    char *semicolon = strchr(raw, ';');
    if (semicolon) {
      *semicolon = '\0';
      snprintf(script.rest, sizeof script.rest, "%s", semicolon + 1);
      script.has_rest = 1;
    }

    char *start = raw;
    while (isspace((unsigned char)*start)) start++;
    char *end = start + strlen(start);
    while (end > start && isspace((unsigned char)end[-1])) *--end = '\0';
    if (*start == '\0') continue;
    snprintf(out, (size_t)out_len, "%s", start);
    return 1;
  }
}

/* RANDOM TRAFFIC */

typedef struct {
  int valid;
  int rnti[4];
  int rnti_count;
  int nid;
  int nrnti;
  int size[2];
  int uci;  /* the UE carries a UCI word */
  int uci_rnti;
  int uci_nid;
} random_ue_t;

static void random_ue(random_ue_t *ue, int index) {
  ue->valid = 1;
  ue->rnti_count = 1 + draw_below(4);
  for (int r = 0; r < ue->rnti_count; r++) ue->rnti[r] = 0x0100 + index * 0x1000 + draw_below(0x0F00);
  ue->nid = draw_below(1024);
  ue->nrnti = draw_below(3) == 0 ? 0 : ue->rnti[0];
  ue->size[0] = 12 + draw_below(70);
  ue->size[1] = draw_below(3) == 0 ? 0 : 12 + draw_below(129);
}

/* UCI scrambling fields, drawn only in runs with UCI jobs so that the other
   runs keep their command streams */
static void random_uci_word(random_ue_t *ue) {
  ue->uci = 1;
  ue->uci_rnti = 1 + draw_below(0xFFFF);
  ue->uci_nid = draw_below(1024);
}

static void emit_cfg(int index, const random_ue_t *ue) {
  char text[HPS_CMD_TEXT_LEN];
  char rntis[64] = "";
  for (int r = 0; r < ue->rnti_count; r++) {
    char one[12];
    snprintf(one, sizeof one, "%s0x%04x", r ? "," : "", ue->rnti[r]);
    strcat(rntis, one);
  }
  int length = snprintf(text, sizeof text, "cfg ue=%d rnti=%s nid=%d sizes=%d,%d nrnti=0x%04x",
                        index, rntis, ue->nid, ue->size[0], ue->size[1], ue->nrnti);
  if (ue->uci)
    snprintf(text + length, sizeof text - (size_t)length, " uci_rnti=0x%04x uci_nid=%d",
             ue->uci_rnti, ue->uci_nid);
  hps_cmd_push_text(text);
}

/* UCI JOBS */

/* A, and the least E that codes it, from one of the size classes: parity-check
   bits, one block, two blocks when E is large enough, always two blocks */
static int uci_least_e(int a, int e) {
  int blocks = (a >= 1013 || (a >= 360 && e >= 1088)) ? 2 : 1;
  int a_prime = blocks == 2 ? 2 * ((a + 1) / 2) : a;
  int k = a_prime / blocks + (a >= 20 ? 11 : 6);
  int least = blocks * (k + (a <= 19 ? 3 : 0));
  least += least & 1;
  return least < 18 ? 18 : least;
}

static void draw_uci_size(int max_e, int *a, int *e) {
  int size = 12;
  switch (draw_below(5)) {
    case 0: size = 12 + draw_below(8); break;
    case 1: size = 20 + draw_below(340); break;
    case 2: size = 360 + draw_below(653); break;
    case 3: size = 1013 + draw_below(694); break;
    default: size = 12 + draw_below(1695); break;
  }
  while (size > 12 && uci_least_e(size, max_e) > max_e) size = 12 + draw_below(size - 12);
  int least = uci_least_e(size, 18);
  if (least > max_e) least = uci_least_e(size, max_e);
  int span = max_e - least;
  *a = size;
  *e = least + 2 * draw_below(span / 2 + 1);
  /* the segmentation rule depends on E, so the least E is found again */
  if (*e < uci_least_e(size, *e)) *e = uci_least_e(size, *e);
}

static void random_hex(char *text, int bits) {
  int digits = (bits + 3) / 4;
  text[0] = '0';
  text[1] = 'x';
  for (int d = 0; d < digits; d++) text[2 + d] = "0123456789abcdef"[draw_below(16)];
  text[2 + digits] = '\0';
}

typedef struct {
  int ue;
  int a;
  int e;
  int w;
  int loop;
} uci_job_t;

/* One UCI generate job of the slot. A loopback job takes bank words outside
   the CCEs and words of the slot's earlier jobs and marks its CCEs, so that
   later PDCCH jobs keep clear of it. Noise comes only with the symbols, which the model needs to
   predict noisy loopback LLRs. Under a load the stream fills the bank, so
   the job only sends symbols. */
static uci_job_t emit_uci(int slot, int u, int max_e, int snr_percent, int least_db, int load,
                          uint8_t *words_used, int *cce_used) {
  char text[HPS_CMD_TEXT_LEN];
  char payload[HPS_CMD_VALUE_LEN];
  int a, e;
  draw_uci_size(max_e, &a, &e);
  int words = (e + 3) / 4;
  int loop = draw_below(4) != 0 && !load;
  int w = -1;
  for (int attempt = 0; loop && attempt < 20 && w < 0; attempt++) {
    int start = draw_below(2048 - words + 1);
    int clash = 0;
    for (int x = start; x < start + words; x++)
      clash |= words_used[x] || (x / 27 < 75 && cce_used[x / 27]);
    if (!clash) w = start;
  }
  if (w < 0) {
    loop = 0;
    w = draw_below(2048 - words + 1);
  }
  if (loop) {
    for (int x = w; x < w + words; x++) words_used[x] = 1;
    for (int c = w / 27; c <= (w + words - 1) / 27 && c < 75; c++) cce_used[c] = 1;
  }
  int noisy = draw_below(100) < snr_percent;
  int sym = noisy || draw_below(2);
  random_hex(payload, a);
  int length = snprintf(text, sizeof text, "ugen slot=%d ue=%d a=%d e=%d llr=%d uci=%s loop=%d sym=%d",
                        slot, u, a, e, w, payload, loop, sym);
  if (noisy)
    snprintf(text + length, sizeof text - (size_t)length, " snr_db=%d.%02d",
             least_db + draw_below(20), draw_below(100));
  hps_cmd_push_text(text);
  uci_job_t job = {u, a, e, w, loop};
  return job;
}

/* UCI decode job number index of the slot: the first ones take the words of
   the slot's loopback UCI jobs in turn with their sizes and UE, later ones
   such a job again or a random size over random words, which under a load
   hold the stream's PDCCH candidates */
static void emit_udec(int slot, int index, int ues, int max_e, const uci_job_t *jobs, int count) {
  char text[HPS_CMD_TEXT_LEN];
  int looped[8];
  int loops = 0;
  for (int j = 0; j < count && loops < 8; j++)
    if (jobs[j].loop) looped[loops++] = j;
  if (index < loops || (loops && draw_below(2))) {
    const uci_job_t *job = &jobs[looped[index < loops ? index : draw_below(loops)]];
    snprintf(text, sizeof text, "udec slot=%d ue=%d a=%d e=%d llr=%d", slot, job->ue, job->a,
             job->e, job->w);
  } else {
    int a, e;
    draw_uci_size(max_e, &a, &e);
    snprintf(text, sizeof text, "udec slot=%d ue=%d a=%d e=%d llr=%d", slot, draw_below(ues), a, e,
             draw_below(2048 - (e + 3) / 4 + 1));
  }
  hps_cmd_push_text(text);
}

/* PBCH JOBS */

#define BCH_WORDS 216

typedef struct {
  int cell;
  int lmax;
  int ssb;
  int w;
  int loop;
} bch_job_t;

/* One PBCH generate job of the slot with random fields. A loopback job takes
   words clear of the slot's CCEs and earlier loopback words, as a UCI job
   does. A job drawn bad breaks one INVALID rule. */
static bch_job_t emit_bch(int slot, int snr_percent, int bad_percent, int load, uint8_t *words_used,
                          int *cce_used) {
  static const int lmax_values[3] = {4, 8, 64};
  char text[HPS_CMD_TEXT_LEN];
  int lmax = lmax_values[draw_below(3)];
  int cell = draw_below(8) == 0 ? 1007 * draw_below(2) : draw_below(1008);
  int ssb = draw_below(8) == 0 ? lmax - 1 : draw_below(lmax);
  int kssb = lmax == 64 ? 0 : draw_below(2);
  int bad = draw_below(100) < bad_percent;
  if (bad) {
    switch (draw_below(3)) {
      case 0:
        cell = 1008 + draw_below(16);
        break;
      case 1:
        lmax = lmax == 64 ? 4 : lmax;
        ssb = lmax + draw_below(64 - lmax);
        break;
      default:
        lmax = 64;
        kssb = 1;
        ssb = draw_below(64);
        break;
    }
  }

  int loop = draw_below(4) != 0 && !load && !bad;
  int w = -1;
  for (int attempt = 0; loop && attempt < 20 && w < 0; attempt++) {
    int start = draw_below(2048 - BCH_WORDS + 1);
    int clash = 0;
    for (int x = start; x < start + BCH_WORDS; x++)
      clash |= words_used[x] || (x / 27 < 75 && cce_used[x / 27]);
    if (!clash) w = start;
  }
  if (w < 0) {
    loop = 0;
    w = draw_below(2048 - BCH_WORDS + 1);
  }
  if (loop) {
    for (int x = w; x < w + BCH_WORDS; x++) words_used[x] = 1;
    for (int c = w / 27; c <= (w + BCH_WORDS - 1) / 27 && c < 75; c++) cce_used[c] = 1;
  }

  int noisy = draw_below(100) < snr_percent;
  int sym = noisy || draw_below(2);
  int length = snprintf(text, sizeof text,
                        "bgen slot=%d pci=%d lmax=%d ssb=%d llr=%d mib=0x%06x sfn4=%d hrf=%d kssb=%d "
                        "loop=%d sym=%d",
                        slot, cell, lmax, ssb, w, (unsigned)(draw() & 0xFFFFFFu), draw_below(16),
                        draw_below(2), kssb, loop, sym);
  if (noisy)
    snprintf(text + length, sizeof text - (size_t)length, " snr_db=%d.%02d", draw_below(10),
             draw_below(100));
  hps_cmd_push_text(text);
  bch_job_t job = {cell, lmax, ssb, w, loop};
  return job;
}

/* A random mask of the nu values that L_max has, never empty */
static int draw_mask(int lmax) {
  int all = lmax == 4 ? 0x0F : 0xFF;
  int mask = 0;
  while (!mask) mask = (int)(draw() & (unsigned)all);
  return mask;
}

/* PBCH decode job number index of the slot: the first ones take the words of
   the slot's loopback PBCH jobs in turn with their cell and L_max and a mask
   that is full, the true nu alone, random with the true nu or random; later
   ones such a job again or random fields over random words */
static void emit_bdec(int slot, int index, const bch_job_t *jobs, int count) {
  static const int lmax_values[3] = {4, 8, 64};
  char text[HPS_CMD_TEXT_LEN];
  int looped[8];
  int loops = 0;
  for (int j = 0; j < count && loops < 8; j++)
    if (jobs[j].loop) looped[loops++] = j;
  int cell, lmax, w, mask;
  if (index < loops || (loops && draw_below(2))) {
    const bch_job_t *job = &jobs[looped[index < loops ? index : draw_below(loops)]];
    int nu = job->lmax == 4 ? job->ssb & 3 : job->ssb & 7;
    cell = job->cell;
    lmax = job->lmax;
    w = job->w;
    switch (draw_below(4)) {
      case 0: mask = lmax == 4 ? 0x0F : 0xFF; break;
      case 1: mask = 1 << nu; break;
      case 2: mask = draw_mask(lmax) | 1 << nu; break;
      default: mask = draw_mask(lmax); break;
    }
  } else {
    lmax = lmax_values[draw_below(3)];
    cell = draw_below(1008);
    w = draw_below(2048 - BCH_WORDS + 1);
    mask = draw_mask(lmax);
  }
  snprintf(text, sizeof text, "bdec slot=%d pci=%d lmax=%d ssb=0x%02x llr=%d", slot, cell, lmax, mask, w);
  hps_cmd_push_text(text);
}

static int fits(int a, int al) { return a + 24 <= 108 * al; }

/* Both sizes fit AL 1 and differ, so every candidate of a load decodes twice */
static void load_sizes(random_ue_t *ue) {
  ue->size[0] = 12 + draw_below(73);
  do ue->size[1] = 12 + draw_below(73);
  while (ue->size[1] == ue->size[0]);
}

/* A load of count signal-bearing candidates on disjoint CCEs of slot S: AL 4
   candidates from the top of the 75 CCEs and AL 1 below them. Candidate k
   belongs to UE k mod ues and carries a DCI of its size k / ues mod 2, so each
   UE search lists its candidates at both sizes. The packet is staged here and
   sent later by emit_load_send. */
static void emit_load(int slot, int count, const random_ue_t *ue, int ues) {
  char text[HPS_CMD_TEXT_LEN];
  if (count > 75) count = 75;
  int al4 = (75 - count) / 3;
  int al1 = count - al4;
  int list[8][2][8];
  int listed[8][2] = {{0}};
  for (int k = 0; k < count; k++) {
    int u = k % ues;
    int code = k < al1 ? 0 : 2;
    int cce = k < al1 ? k : al1 + 4 * (k - al1);
    const random_ue_t *owner = &ue[u];
    int a = owner->size[(k / ues) % 2];
    int rnti = owner->rnti[k % owner->rnti_count];
    snprintf(text, sizeof text,
             "llr slot=%d ue=%d rnti=0x%04x a=%d al=%d cce=%d dci=0x%08x%08x%08x%08x%08x", slot, u,
             rnti, a, 1 << code, cce, (unsigned)draw(), (unsigned)draw(), (unsigned)draw(),
             (unsigned)draw(), (unsigned)draw());
    hps_cmd_push_text(text);
    int side = code == 0 ? 0 : 1;
    if (listed[u][side] < 8) list[u][side][listed[u][side]++] = cce;
  }
  for (int u = 0; u < ues; u++) {
    int length = snprintf(text, sizeof text, "search slot=%d ue=%d", slot, u);
    for (int side = 0; side < 2; side++) {
      if (!listed[u][side]) continue;
      length += snprintf(text + length, sizeof text - (size_t)length, " %s=", side ? "al4" : "al1");
      for (int x = 0; x < listed[u][side]; x++)
        length += snprintf(text + length, sizeof text - (size_t)length, "%s%d", x ? "," : "",
                           list[u][side][x]);
    }
    if (listed[u][0] || listed[u][1]) hps_cmd_push_text(text);
  }
}

/* Expands one random directive into plain commands and directives. Every slot
   gets fresh configuration for some UEs and a commit for that slot, then
   loopback generate jobs and search jobs over their candidates and a few
   others, then the slot's run time and the strobe. */
static void expand_random(const hps_cmd_t *cmd) {
  int slots = (int)hps_cmd_int(cmd, "slots", 4);
  int first = (int)hps_cmd_int(cmd, "first", 0);
  int ues = (int)hps_cmd_int(cmd, "ues", 4);
  int gens = (int)hps_cmd_int(cmd, "gen", 3);
  int searches = (int)hps_cmd_int(cmd, "search", 2);
  int period = (int)hps_cmd_int(cmd, "period", 6000);
  int commit = (int)hps_cmd_int(cmd, "commit", 1);
  int abort_percent = (int)hps_cmd_int(cmd, "abort", 0);
  int load = (int)hps_cmd_int(cmd, "load", 0);
  int measure = (int)hps_cmd_int(cmd, "measure", 0);
  int ucis = (int)hps_cmd_int(cmd, "uci", 0);
  int uci_max_e = (int)hps_cmd_int(cmd, "uci_e", 2048);
  int uci_snr = (int)hps_cmd_int(cmd, "uci_snr", 0);
  int udecs = (int)hps_cmd_int(cmd, "udec", 0);
  int uci_db = (int)hps_cmd_int(cmd, "uci_db", 2);
  int bchs = (int)hps_cmd_int(cmd, "pbch", 0);
  int bch_snr = (int)hps_cmd_int(cmd, "pbch_snr", 0);
  int bch_bad = (int)hps_cmd_int(cmd, "pbch_bad", 0);
  int bdecs = (int)hps_cmd_int(cmd, "bdec", 0);
  if (ues < 1) ues = 1;
  if (ues > 8) ues = 8;

  random_ue_t ue[8];
  char text[HPS_CMD_TEXT_LEN];
  for (int u = 0; u < ues; u++) {
    random_ue(&ue[u], u);
    if (load) load_sizes(&ue[u]);
    if (ucis || udecs) random_uci_word(&ue[u]);
    emit_cfg(u, &ue[u]);
  }
  snprintf(text, sizeof text, "commit slot=%d", first & 0xFFFF);
  hps_cmd_push_text(text);

  for (int i = 0; i < slots; i++) {
    int slot = (first + i) & 0xFFFF;

    /* configuration of the next slot, written before its strobe */
    if (commit && i > 0) {
      int changes = 1 + draw_below(2);
      for (int c = 0; c < changes; c++) {
        int u = draw_below(ues);
        random_ue(&ue[u], u);
        if (load) load_sizes(&ue[u]);
        if (ucis || udecs) random_uci_word(&ue[u]);
        emit_cfg(u, &ue[u]);
      }
      snprintf(text, sizeof text, "commit slot=%d", slot);
      hps_cmd_push_text(text);
    }

    /* generate jobs of this slot on disjoint CCE ranges, and UCI jobs before
       and after them */
    int used[75] = {0};
    uint8_t words_used[2048] = {0};
    uci_job_t uci_jobs[16];
    int uci_count = 0;
    int ucis_later = 0;
    for (int x = 0; x < ucis; x++) {
      if (draw_below(2))
        ucis_later++;
      else if (uci_count < 16)
        uci_jobs[uci_count++] =
            emit_uci(slot, draw_below(ues), uci_max_e, uci_snr, uci_db, load, words_used, used);
    }
    int cand_al[16];
    int cand_cce[16];
    int cand_ue[16];
    int cand_count = 0;
    for (int g = 0; g < gens && cand_count < 16; g++) {
      int u = draw_below(ues);
      int size_index = (ue[u].size[1] && draw_below(2)) ? 1 : 0;
      int a = ue[u].size[size_index];
      int code = draw_below(5);
      while (!fits(a, 1 << code)) code++;
      int al = 1 << code;
      int cce = -1;
      for (int attempt = 0; attempt < 20 && cce < 0; attempt++) {
        int start = draw_below(75 / al) * al;
        int clash = 0;
        for (int x = start; x < start + al; x++) clash |= used[x];
        if (!clash) cce = start;
      }
      if (cce < 0) continue;
      for (int x = cce; x < cce + al; x++) used[x] = 1;
      int rnti = draw_below(8) == 0 ? 0xFFF0 + draw_below(15) : ue[u].rnti[draw_below(ue[u].rnti_count)];
      char dci[48];
      snprintf(dci, sizeof dci, "0x%08x%08x%08x%08x%08x", (unsigned)draw(), (unsigned)draw(),
               (unsigned)draw(), (unsigned)draw(), (unsigned)draw());
      /* under a load the stream fills the bank, so generate jobs only send symbols */
      snprintf(text, sizeof text,
               "gen slot=%d ue=%d rnti=0x%04x a=%d al=%d cce=%d dci=%s sym=%d%s", slot, u, rnti, a,
               al, cce, dci, load ? 1 : draw_below(2), load ? " loop=0" : "");
      hps_cmd_push_text(text);
      cand_al[cand_count] = code;
      cand_cce[cand_count] = cce;
      cand_ue[cand_count] = u;
      cand_count++;
    }

    for (int x = 0; x < ucis_later && uci_count < 16; x++)
      uci_jobs[uci_count++] =
          emit_uci(slot, draw_below(ues), uci_max_e, uci_snr, uci_db, load, words_used, used);
    bch_job_t bch_jobs[16];
    int bch_count = 0;
    for (int x = 0; x < bchs; x++) {
      bch_job_t job = emit_bch(slot, bch_snr, bch_bad, load, words_used, used);
      if (bch_count < 16) bch_jobs[bch_count++] = job;
    }

    if (load) emit_load(slot, load, ue, ues);

    /* UCI decode jobs of this slot, run in the next one beside its searches */
    for (int x = 0; x < udecs; x++) emit_udec(slot, x, ues, uci_max_e, uci_jobs, uci_count);

    /* PBCH decode jobs of this slot, run in the next one */
    for (int x = 0; x < bdecs; x++) emit_bdec(slot, x, bch_jobs, bch_count);

    /* search jobs of this slot, run in the next one */
    for (int s = 0; s < searches && !load; s++) {
      int u = cand_count && draw_below(4) ? cand_ue[draw_below(cand_count)] : draw_below(ues);
      int list[5][8];
      int count[5] = {0};
      for (int c = 0; c < cand_count; c++) {
        if (cand_ue[c] != u && draw_below(2)) continue;
        if (count[cand_al[c]] < 8) list[cand_al[c]][count[cand_al[c]]++] = cand_cce[c];
      }
      int extra = draw_below(4);
      for (int x = 0; x < extra; x++) {
        int code = draw_below(5);
        if (count[code] < 8) list[code][count[code]++] = draw_below(76 - (1 << code));
      }
      int length = snprintf(text, sizeof text, "search slot=%d ue=%d", slot, u);
      static const char *names[5] = {"al1", "al2", "al4", "al8", "al16"};
      for (int code = 0; code < 5; code++) {
        if (!count[code]) continue;
        length += snprintf(text + length, sizeof text - (size_t)length, " %s=", names[code]);
        for (int x = 0; x < count[code]; x++)
          length += snprintf(text + length, sizeof text - (size_t)length, "%s%d", x ? "," : "",
                             list[code][x]);
      }
      hps_cmd_push_text(text);
    }

    /* an abort of the slot whose search window is open, at a random point */
    int split = abort_percent ? 64 + draw_below(period - 128) : period / 2;
    snprintf(text, sizeof text, "run cycles=%d", split);
    hps_cmd_push_text(text);
    if (load) {
      snprintf(text, sizeof text, "llr slot=%d send", slot);
      hps_cmd_push_text(text);
    }
    if (abort_percent && draw_below(100) < abort_percent) {
      snprintf(text, sizeof text, "abort slot=%d", (slot - 1) & 0xFFFF);
      hps_cmd_push_text(text);
    }
    snprintf(text, sizeof text, "run cycles=%d", period - split);
    hps_cmd_push_text(text);
    hps_cmd_push_text("strobe");
  }

  /* close the last windows; under this load no slot may overrun */
  snprintf(text, sizeof text, "run cycles=%d", period);
  hps_cmd_push_text(text);
  hps_cmd_push_text(measure ? "strobe measure" : "strobe");
  hps_cmd_push_text("run idle");
  if (measure) {
    snprintf(text, sizeof text, "expect budget=%d", measure);
    hps_cmd_push_text(text);
  }
  hps_cmd_push_text("apb read addr=0x02c expect=0");
}

/* FRAME RUNS */

/* GAIN that puts the LLR noise at rms steps for an SNR in 0.01 dB. PDCCH
   frames take 4 steps, where the stop threshold table was set, and UCI jobs
   10, as in the decoder study. */
#define PDCCH_NOISE_RMS 4.0
#define UCI_NOISE_RMS 10.0

static int gain_for_snr(int centi, double rms) {
  double sigma = 8192.0 * pow(10.0, -centi / 2000.0);
  long gain = lround(rms * 65536.0 / sigma);
  return gain < 1 ? 1 : gain > 65535 ? 65535 : (int)gain;
}

typedef struct {
  int slots;
  int first;
  int ue;
  int rnti;
  int a;
  int al;
  int positions;  /* candidates that fit in a bank */
  int centi;
  char snr[16];
} frame_run_t;

/* One UE with one size, the quantizer scale of the SNR and a commit for the
   first slot */
static void frame_setup(const hps_cmd_t *cmd, frame_run_t *run) {
  char text[HPS_CMD_TEXT_LEN];
  run->slots = (int)hps_cmd_int(cmd, "slots", 1);
  run->first = (int)hps_cmd_int(cmd, "first", 0);
  run->ue = (int)hps_cmd_int(cmd, "ue", 0) & 7;
  run->rnti = (int)hps_cmd_int(cmd, "rnti", 0x4E21) & 0xFFFF;
  run->a = (int)hps_cmd_int(cmd, "a", 57);
  run->al = (int)hps_cmd_int(cmd, "al", 4);
  run->positions = hps_cmd_al_code(run->al) < 0 ? 0 : 75 / run->al;
  run->centi = hps_cmd_centi(cmd, "snr_db", 0);
  snprintf(run->snr, sizeof run->snr, "%.2f", run->centi / 100.0);
  /* SIZE1 equal to SIZE0 is ignored without the SKIPPED flag */
  snprintf(text, sizeof text, "cfg ue=%d rnti=0x%04x nid=%d sizes=%d,%d nrnti=0x%04x", run->ue,
           run->rnti, (int)hps_cmd_int(cmd, "nid", 301), run->a, run->a, run->rnti);
  hps_cmd_push_text(text);
  snprintf(text, sizeof text, "apb write addr=0x024 data=%d", gain_for_snr(run->centi, PDCCH_NOISE_RMS));
  hps_cmd_push_text(text);
  snprintf(text, sizeof text, "commit slot=%d", run->first & 0xFFFF);
  hps_cmd_push_text(text);
}

static void random_dci(char *dci, int length) {
  snprintf(dci, (size_t)length, "0x%08x%08x%08x%08x%08x", (unsigned)draw(), (unsigned)draw(),
           (unsigned)draw(), (unsigned)draw(), (unsigned)draw());
}

/* Search jobs over the first count positions, eight starts per job */
static void emit_searches(const frame_run_t *run, int slot, int count) {
  static const char *names[5] = {"al1", "al2", "al4", "al8", "al16"};
  char text[HPS_CMD_TEXT_LEN];
  for (int start = 0; start < count; start += 8) {
    int length = snprintf(text, sizeof text, "search slot=%d ue=%d %s=", slot & 0xFFFF, run->ue,
                          names[hps_cmd_al_code(run->al)]);
    for (int p = start; p < count && p < start + 8; p++)
      length += snprintf(text + length, sizeof text - (size_t)length, "%s%d", p > start ? "," : "",
                         p * run->al);
    hps_cmd_push_text(text);
  }
}

/* Each slot closes as soon as its work is done: the strobe opens the slot of
   the pushed generate jobs or LLR packet, the previous slot's search follows
   in its own window, and the next strobe waits until both have reported. */
static void close_slot(const frame_run_t *run, int index, int searched) {
  hps_cmd_push_text("run cycles=64");
  hps_cmd_push_text("strobe");
  if (index > 0) emit_searches(run, run->first + index - 1, searched);
  /* The model learns of a push at the clock edge that completes it, so a few
     cycles pass before the wait for idle looks at the outstanding jobs. */
  hps_cmd_push_text("run cycles=8");
  hps_cmd_push_text("run idle");
}

/* fer: loopback generate jobs with the channel unit's noise at every position
   of the bank, each searched blind in the next slot */
static void expand_fer(const hps_cmd_t *cmd) {
  frame_run_t run;
  frame_setup(cmd, &run);
  char text[HPS_CMD_TEXT_LEN];
  char dci[48];
  for (int i = 0; i <= run.slots; i++) {
    int slot = (run.first + i) & 0xFFFF;
    for (int p = 0; i < run.slots && p < run.positions; p++) {
      random_dci(dci, (int)sizeof dci);
      snprintf(text, sizeof text,
               "gen slot=%d ue=%d rnti=0x%04x a=%d al=%d cce=%d dci=%s snr_db=%s loop=1 sym=0", slot,
               run.ue, run.rnti, run.a, run.al, p * run.al, dci, run.snr);
      hps_cmd_push_text(text);
    }
    close_slot(&run, i, run.positions);
  }
}

/* ufer: loopback UCI generate jobs with the channel unit's noise and random
   payloads, side by side in the bank, each decoded in the next slot */
static void expand_ufer(const hps_cmd_t *cmd) {
  int slots = (int)hps_cmd_int(cmd, "slots", 1);
  int first = (int)hps_cmd_int(cmd, "first", 0);
  int ue = (int)hps_cmd_int(cmd, "ue", 1) & 7;
  int a = (int)hps_cmd_int(cmd, "a", 12);
  int e = (int)hps_cmd_int(cmd, "e", 64);
  int jobs = (int)hps_cmd_int(cmd, "jobs", 1);
  int words = (e + 3) / 4;
  int centi = hps_cmd_centi(cmd, "snr_db", 0);
  char text[HPS_CMD_TEXT_LEN];
  char payload[HPS_CMD_VALUE_LEN];

  snprintf(text, sizeof text, "cfg ue=%d rnti=0x4e21 nid=301 sizes=57 uci_rnti=0x4e21 uci_nid=301", ue);
  hps_cmd_push_text(text);
  snprintf(text, sizeof text, "apb write addr=0x024 data=%d", gain_for_snr(centi, UCI_NOISE_RMS));
  hps_cmd_push_text(text);
  snprintf(text, sizeof text, "commit slot=%d", first & 0xFFFF);
  hps_cmd_push_text(text);
  for (int i = 0; i <= slots; i++) {
    int slot = (first + i) & 0xFFFF;
    for (int j = 0; i < slots && j < jobs; j++) {
      random_hex(payload, a);
      snprintf(text, sizeof text, "ugen slot=%d ue=%d a=%d e=%d llr=%d uci=%s snr_db=%.2f loop=1 sym=0",
               slot, ue, a, e, j * words, payload, centi / 100.0);
      hps_cmd_push_text(text);
    }
    hps_cmd_push_text("run cycles=64");
    hps_cmd_push_text("strobe");
    for (int j = 0; i > 0 && j < jobs; j++) {
      snprintf(text, sizeof text, "udec slot=%d ue=%d a=%d e=%d llr=%d", (slot - 1) & 0xFFFF, ue, a, e,
               j * words);
      hps_cmd_push_text(text);
    }
    hps_cmd_push_text("run cycles=8");
    hps_cmd_push_text("run idle");
  }
}

/* PBCH jobs of a frame run sit side by side from word 0, at most nine to a
   bank; every decode tries all eight nu of L_max 8 */
#define BCH_RUN_JOBS 9

static int bch_run_jobs(const hps_cmd_t *cmd) {
  int jobs = (int)hps_cmd_int(cmd, "jobs", 8);
  return jobs < 1 ? 1 : jobs > BCH_RUN_JOBS ? BCH_RUN_JOBS : jobs;
}

/* The quantizer step of the PDCCH runs, which the decoder study used for
   PBCH, and a strobe that opens the slot once the previous slot's decode jobs
   are pushed */
static void bch_run_setup(int centi) {
  char text[HPS_CMD_TEXT_LEN];
  snprintf(text, sizeof text, "apb write addr=0x024 data=%d", gain_for_snr(centi, PDCCH_NOISE_RMS));
  hps_cmd_push_text(text);
}

static void bch_run_decodes(int slot, int jobs, const int *cells) {
  char text[HPS_CMD_TEXT_LEN];
  for (int j = 0; j < jobs; j++) {
    snprintf(text, sizeof text, "bdec slot=%d pci=%d lmax=8 ssb=0xff llr=%d", slot & 0xFFFF, cells[j],
             j * BCH_WORDS);
    hps_cmd_push_text(text);
  }
}

/* bfer: loopback PBCH generate jobs of L_max 8 with the channel unit's noise,
   random fields and a random SSB index, so a random true nu, each decoded in
   the next slot with the full mask */
static void expand_bfer(const hps_cmd_t *cmd) {
  int slots = (int)hps_cmd_int(cmd, "slots", 1);
  int first = (int)hps_cmd_int(cmd, "first", 0);
  int jobs = bch_run_jobs(cmd);
  int centi = hps_cmd_centi(cmd, "snr_db", 0);
  char text[HPS_CMD_TEXT_LEN];
  int cells[2][BCH_RUN_JOBS];
  bch_run_setup(centi);
  for (int i = 0; i <= slots; i++) {
    int slot = (first + i) & 0xFFFF;
    for (int j = 0; i < slots && j < jobs; j++) {
      int cell = draw_below(1008);
      cells[i & 1][j] = cell;
      snprintf(text, sizeof text,
               "bgen slot=%d pci=%d lmax=8 ssb=%d llr=%d mib=0x%06x sfn4=%d hrf=%d kssb=%d snr_db=%.2f "
               "loop=1 sym=0",
               slot, cell, draw_below(8), j * BCH_WORDS, (unsigned)(draw() & 0xFFFFFFu), draw_below(16),
               draw_below(2), draw_below(2), centi / 100.0);
      hps_cmd_push_text(text);
    }
    hps_cmd_push_text("run cycles=64");
    hps_cmd_push_text("strobe");
    if (i > 0) bch_run_decodes(slot - 1, jobs, cells[(i - 1) & 1]);
    hps_cmd_push_text("run cycles=8");
    hps_cmd_push_text("run idle");
  }
}

/* bnoise: PBCH decode jobs over noise-only LLRs that the stream fills, each
   with the full mask of L_max 8 and a random cell */
static void expand_bnoise(const hps_cmd_t *cmd) {
  int slots = (int)hps_cmd_int(cmd, "slots", 1);
  int first = (int)hps_cmd_int(cmd, "first", 0);
  int jobs = bch_run_jobs(cmd);
  int centi = hps_cmd_centi(cmd, "snr_db", 0);
  char text[HPS_CMD_TEXT_LEN];
  int cells[2][BCH_RUN_JOBS];
  bch_run_setup(centi);
  for (int i = 0; i <= slots; i++) {
    int slot = (first + i) & 0xFFFF;
    for (int j = 0; i < slots && j < jobs; j++) {
      cells[i & 1][j] = draw_below(1008);
      snprintf(text, sizeof text, "llr slot=%d al=8 cce=%d noise snr_db=%.2f", slot, 8 * j, centi / 100.0);
      hps_cmd_push_text(text);
    }
    if (i < slots) {
      snprintf(text, sizeof text, "llr slot=%d send", slot);
      hps_cmd_push_text(text);
    }
    hps_cmd_push_text("run cycles=64");
    hps_cmd_push_text("strobe");
    if (i > 0) bch_run_decodes(slot - 1, jobs, cells[(i - 1) & 1]);
    hps_cmd_push_text("run cycles=8");
    hps_cmd_push_text("run idle");
  }
}

/* noise_search: LLR packets with signal candidates at the first positions and
   noise-only candidates after them, all searched together. With stop the
   run fails unless the stop ends at least one noise-only decode. */
static void expand_noise_search(const hps_cmd_t *cmd) {
  frame_run_t run;
  frame_setup(cmd, &run);
  int signals = (int)hps_cmd_int(cmd, "signal", 1);
  int noises = (int)hps_cmd_int(cmd, "noise", 1);
  if (signals + noises > run.positions) noises = run.positions - signals;
  char text[HPS_CMD_TEXT_LEN];
  char dci[48];
  for (int i = 0; i <= run.slots; i++) {
    int slot = (run.first + i) & 0xFFFF;
    for (int p = 0; i < run.slots && p < signals + noises; p++) {
      random_dci(dci, (int)sizeof dci);
      if (p < signals)
        snprintf(text, sizeof text, "llr slot=%d ue=%d rnti=0x%04x a=%d al=%d cce=%d dci=%s snr_db=%s",
                 slot, run.ue, run.rnti, run.a, run.al, p * run.al, dci, run.snr);
      else
        snprintf(text, sizeof text, "llr slot=%d al=%d cce=%d noise snr_db=%s%s", slot, run.al,
                 p * run.al, run.snr, hps_cmd_has(cmd, "stop") ? " stop" : "");
      hps_cmd_push_text(text);
    }
    if (i < run.slots) {
      snprintf(text, sizeof text, "llr slot=%d send", slot);
      hps_cmd_push_text(text);
    }
    close_slot(&run, i, signals + noises);
  }
}

int hps_cmd_next(void) {
  char statement[HPS_CMD_TEXT_LEN];
  for (;;) {
    if (!next_statement(statement, sizeof statement)) {
      memset(&script.current, 0, sizeof script.current);
      script.current.kind = HPS_CMD_END;
      script.current.line = script.line;
      return HPS_CMD_END;
    }
    if (hps_cmd_parse(statement, script.line, &script.current, script.error,
                      (int)sizeof script.error) != 0)
      return HPS_CMD_ERROR;
    if (script.current.kind == HPS_CMD_RANDOM) {
      hps_cmd_t directive = script.current;
      expand_random(&directive);
      continue;
    }
    if (script.current.kind == CMD_FER || script.current.kind == CMD_UFER ||
        script.current.kind == CMD_BFER || script.current.kind == CMD_BNOISE ||
        script.current.kind == CMD_NOISE_SEARCH) {
      hps_cmd_t directive = script.current;
      if (directive.kind == CMD_FER)
        expand_fer(&directive);
      else if (directive.kind == CMD_UFER)
        expand_ufer(&directive);
      else if (directive.kind == CMD_BFER)
        expand_bfer(&directive);
      else if (directive.kind == CMD_BNOISE)
        expand_bnoise(&directive);
      else
        expand_noise_search(&directive);
      continue;
    }
    return script.current.kind;
  }
}

/* ACCESS FROM THE TESTBENCH */

const hps_cmd_t *hps_cmd_current(void) { return &script.current; }
int hps_cmd_kind(void) { return script.current.kind; }
int hps_cmd_line(void) { return script.current.line; }
const char *hps_cmd_text(void) { return script.current.text; }
const char *hps_cmd_error(void) { return script.error; }
int hps_cmd_has_key(const char *key) { return hps_cmd_has(&script.current, key); }

int hps_cmd_get(const char *key, int fallback) {
  return (int)hps_cmd_int(&script.current, key, fallback);
}

int hps_cmd_count(const char *key) {
  long long values[HPS_CMD_LIST_MAX];
  return hps_cmd_list(&script.current, key, values, HPS_CMD_LIST_MAX);
}

int hps_cmd_item(const char *key, int index) {
  long long values[HPS_CMD_LIST_MAX];
  int count = hps_cmd_list(&script.current, key, values, HPS_CMD_LIST_MAX);
  return index < count ? (int)values[index] : 0;
}

int hps_cmd_word(const char *key, int index) {
  uint32_t words[HPS_CMD_PAYLOAD_WORDS];
  if (hps_cmd_payload(&script.current, key, words) != 0) return 0;
  return index >= 0 && index < HPS_CMD_PAYLOAD_WORDS ? (int)words[index] : 0;
}

int hps_cmd_uci_word(const char *key, int index) {
  uint32_t words[HPS_CMD_UCI_WORDS];
  if (hps_cmd_uci_payload(&script.current, key, words) != 0) return 0;
  return index >= 0 && index < HPS_CMD_UCI_WORDS ? (int)words[index] : 0;
}

int hps_cmd_snr(const char *key, int fallback) {
  return hps_cmd_centi(&script.current, key, fallback);
}
