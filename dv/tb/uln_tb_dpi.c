#include <stddef.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "uln_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

typedef struct {
  const char *name;
  uint32_t value;
} named_value_t;

#define NAMED(x) {#x, (uint32_t)(x)}

static const named_value_t constants[] = {
    NAMED(ULN_REG_VERSION),
    NAMED(ULN_REG_CAPABILITY),
    NAMED(ULN_REG_CONTROL),
    NAMED(ULN_REG_STATUS),
    NAMED(ULN_REG_GLOBAL_ERROR),
    NAMED(ULN_REG_ARB_MODE),
    NAMED(ULN_REG_ARB_WEIGHT_LO),
    NAMED(ULN_REG_ARB_WEIGHT_HI),
    NAMED(ULN_REG_OFFSET_BG1),
    NAMED(ULN_REG_OFFSET_BG2),
    NAMED(ULN_REG_ABORT),
    NAMED(ULN_REG_ABORT_STATUS),
    NAMED(ULN_REG_IRQ_STATUS),
    NAMED(ULN_REG_IRQ_ENABLE),
    NAMED(ULN_REG_COAL_COUNT),
    NAMED(ULN_REG_COAL_TIMER),
    NAMED(ULN_REG_IRQ_PENDING),
    NAMED(ULN_REG_HARQ_BASE_LO),
    NAMED(ULN_REG_HARQ_BASE_HI),
    NAMED(ULN_REG_HARQ_STRIDE),
    NAMED(ULN_REG_HARQ_INV_STATUS),
    NAMED(ULN_REG_HARQ_INV_CLEAR),
    NAMED(ULN_REG_HARQ_FORMAT),
    NAMED(ULN_NUM_QUEUES),
    NAMED(ULN_RING_BASE_LO),
    NAMED(ULN_RING_BASE_HI),
    NAMED(ULN_RING_SIZE),
    NAMED(ULN_RING_PROD),
    NAMED(ULN_RING_CONS),
    NAMED(ULN_RING_CTRL),
    NAMED(ULN_RING_STATUS),
    NAMED(ULN_RING_SEQ),
    NAMED(ULN_REG_CPL_BASE_LO),
    NAMED(ULN_REG_CPL_BASE_HI),
    NAMED(ULN_REG_CPL_SIZE),
    NAMED(ULN_REG_CPL_PROD),
    NAMED(ULN_REG_CPL_CONS),
    NAMED(ULN_REG_CPL_CTRL),
    NAMED(ULN_VERSION_VALUE),
    NAMED(ULN_STATUS_RESET),
    NAMED(ULN_ARB_WEIGHT_RESET),
    NAMED(ULN_OFFSET_BG1_RESET),
    NAMED(ULN_OFFSET_BG2_RESET),
    NAMED(ULN_COAL_COUNT_RESET),
    NAMED(ULN_CAP_LANES_MASK),
    NAMED(ULN_CAP_ENCODER),
    NAMED(ULN_CAP_HARQ),
    NAMED(ULN_CAP_RETRY),
    NAMED(ULN_CAP_COMPAND),
    NAMED(ULN_CAP_SLOTS_SHIFT),
    NAMED(ULN_CAP_SLOTS_MASK),
    NAMED(ULN_CAP_CORES_SHIFT),
    NAMED(ULN_CAP_CORES_MASK),
    NAMED(ULN_CONTROL_ENABLE),
    NAMED(ULN_CONTROL_QUIESCE),
    NAMED(ULN_STATUS_IDLE),
    NAMED(ULN_STATUS_QUIESCED),
    NAMED(ULN_GERR_CPL_WRITE),
    NAMED(ULN_GERR_HARQ_INV_FULL),
    NAMED(ULN_GERR_QUEUE_SHIFT),
    NAMED(ULN_GERR_QUEUE_MASK),
    NAMED(ULN_OFFSET_DEFAULT_SHIFT),
    NAMED(ULN_OFFSET_RETRY_SHIFT),
    NAMED(ULN_OFFSET_MASK),
    NAMED(ULN_ABORT_QUEUE_SHIFT),
    NAMED(ULN_ABORT_SEQ_SHIFT),
    NAMED(ULN_ABORT_OUTCOME_MASK),
    NAMED(ULN_ABORT_NONE),
    NAMED(ULN_ABORT_KILLED),
    NAMED(ULN_ABORT_PENDING),
    NAMED(ULN_ABORT_REFUSED),
    NAMED(ULN_IRQ_COMPLETION),
    NAMED(ULN_IRQ_ERROR),
    NAMED(ULN_IRQ_HARQ_INV_FULL),
    NAMED(ULN_HARQ_INV_COUNT_MASK),
    NAMED(ULN_HARQ_INV_FULL),
    NAMED(ULN_HARQ_INV_ENTRIES),
    NAMED(ULN_ENTRY_VALID),
    NAMED(ULN_HARQ_INV_PID_MASK),
    NAMED(ULN_PENDING_ABORTS),
    NAMED(ULN_PENDING_QUEUE_SHIFT),
    NAMED(ULN_PENDING_QUEUE_MASK),
    NAMED(ULN_PENDING_SEQ_SHIFT),
    NAMED(ULN_PENDING_VALID),
    NAMED(ULN_HARQ_FORMAT_MASK),
    NAMED(ULN_HARQ_FORMAT_8BIT),
    NAMED(ULN_HARQ_FORMAT_6BIT),
    NAMED(ULN_HARQ_FORMAT_4BIT),
    NAMED(ULN_RING_CTRL_ENABLE),
    NAMED(ULN_RING_STATUS_FETCH_ERROR),
    NAMED(ULN_DESC_BYTES),
    NAMED(ULN_OP_DECODE),
    NAMED(ULN_OP_ENCODE),
    NAMED(ULN_CPL_BYTES),
    NAMED(ULN_ST_OK),
    NAMED(ULN_ST_TB_CRC_FAIL),
    NAMED(ULN_ST_DESC_ERROR),
    NAMED(ULN_ST_UNSUPPORTED),
    NAMED(ULN_ST_BUS_ERROR),
    NAMED(ULN_ST_ABORTED),
    NAMED(ULN_ST_HARQ_INVALID),
    NAMED(ULN_REPORT_BYTES),
};

int uln_tb_const(const char *name) {
  for (size_t i = 0; i < sizeof(constants) / sizeof(constants[0]); i++) {
    if (strcmp(constants[i].name, name) == 0) return (int)constants[i].value;
  }
  fprintf(stderr, "uln_tb_dpi: no constant %s in the register header\n", name);
  return -1;
}

int uln_tb_ring_reg(int ring, int field) { return (int)(ULN_REG_RING((unsigned)ring) + (unsigned)field); }

int uln_tb_harq_inv_entry_reg(int index) { return (int)ULN_REG_HARQ_INV_ENTRY((unsigned)index); }

int uln_tb_pending_abort_reg(int index) { return (int)ULN_REG_PENDING_ABORT((unsigned)index); }

/* descriptor fields: the 32-bit member that holds each, its mask in place and the bias of its code */
typedef struct {
  const char *name;
  size_t offset;
  uint32_t mask;
  int bias;
} desc_field_t;

#define MEMBER(member) offsetof(uln_desc_t, member)
#define PLACED(field) (ULN_##field##_MASK << ULN_##field##_SHIFT)

static const desc_field_t desc_fields[] = {
    {"opcode", MEMBER(control), PLACED(D0_OPCODE), 0},
    {"bg2", MEMBER(control), ULN_D0_BG2, 0},
    {"rv", MEMBER(control), PLACED(D0_RV), 0},
    {"qm", MEMBER(control), PLACED(D0_QM), 0},
    {"layers", MEMBER(control), PLACED(D0_LAYERS), 1},
    {"early_term", MEMBER(control), ULN_D0_EARLY_TERM, 0},
    {"retry", MEMBER(control), ULN_D0_RETRY, 0},
    {"csi", MEMBER(control), ULN_D0_CSI, 0},
    {"harq", MEMBER(control), ULN_D0_HARQ, 0},
    {"harq_first", MEMBER(control), ULN_D0_HARQ_FIRST, 0},
    {"report", MEMBER(control), ULN_D0_REPORT, 0},
    {"offset_override", MEMBER(control), ULN_D0_OFFSET_OVERRIDE, 0},
    {"retry_offset_override", MEMBER(control), ULN_D0_RETRY_OFFSET_OVERRIDE, 0},
    {"lbrm", MEMBER(control), ULN_D0_LBRM, 0},
    {"tag", MEMBER(tag), UINT32_MAX, 0},
    {"tbs", MEMBER(tbs), UINT32_MAX, 0},
    {"g", MEMBER(g), UINT32_MAX, 0},
    {"max_iter", MEMBER(iter_offset), PLACED(D4_MAX_ITER), 0},
    {"offset", MEMBER(iter_offset), ULN_OFFSET_MASK << ULN_D4_OFFSET_SHIFT, 0},
    {"retry_offset", MEMBER(iter_offset), ULN_OFFSET_MASK << ULN_D4_RETRY_OFFSET_SHIFT, 0},
    {"scale", MEMBER(scale_pid), PLACED(D5_SCALE), 0},
    {"harq_pid", MEMBER(scale_pid), PLACED(D5_HARQ_PID), 0},
    {"tbs_lbrm", MEMBER(tbs_lbrm), UINT32_MAX, 0},
};

#define DESC_FIELDS (sizeof(desc_fields) / sizeof(desc_fields[0]))

typedef struct {
  const char *name;
  size_t offset;
} desc_addr_t;

static const desc_addr_t addr_fields[] = {
    {"in_addr", MEMBER(in_addr)},
    {"out_addr", MEMBER(out_addr)},
    {"csi_addr", MEMBER(csi_addr)},
    {"report_addr", MEMBER(report_addr)},
};

#define ADDR_FIELDS (sizeof(addr_fields) / sizeof(addr_fields[0]))

/* the words are the members ahead of the first address */
#define DESC_WORDS (MEMBER(in_addr) / sizeof(uint32_t))

typedef char desc_size_check[sizeof(uln_desc_t) == ULN_DESC_BYTES ? 1 : -1];
typedef char cpl_size_check[sizeof(uln_cpl_t) == ULN_CPL_BYTES ? 1 : -1];

static uln_desc_t desc;

static uint32_t *desc_word(size_t offset) {
  return (uint32_t *)((unsigned char *)&desc + offset);
}

static uint64_t *desc_addr(size_t offset) {
  return (uint64_t *)((unsigned char *)&desc + offset);
}

static int low_bit(uint32_t mask) {
  int shift = 0;
  while (!(mask & 1u)) {
    mask >>= 1;
    shift++;
  }
  return shift;
}

void uln_tb_desc_clear(void) { memset(&desc, 0, sizeof(desc)); }

/* returns 0, or -1 for an unknown field, or -2 when the value does not fit */
int uln_tb_desc_set(const char *name, long long value) {
  for (size_t i = 0; i < ADDR_FIELDS; i++) {
    if (strcmp(addr_fields[i].name, name) == 0) {
      *desc_addr(addr_fields[i].offset) = (uint64_t)value;
      return 0;
    }
  }
  for (size_t i = 0; i < DESC_FIELDS; i++) {
    const desc_field_t *f = &desc_fields[i];
    if (strcmp(f->name, name) != 0) continue;
    int shift = low_bit(f->mask);
    long long raw = value - f->bias;
    if (raw < 0 || (unsigned long long)raw > (f->mask >> shift)) return -2;
    uint32_t *word = desc_word(f->offset);
    *word = (*word & ~f->mask) | (((uint32_t)raw << shift) & f->mask);
    return 0;
  }
  return -1;
}

/* fill every bit the header leaves undefined, and the address bits above addr_bits */
void uln_tb_desc_noise(int seed, int addr_bits) {
  uint32_t state = (uint32_t)seed * 2654435761u + 1u;
  uint32_t used[DESC_WORDS] = {0};
  for (size_t i = 0; i < DESC_FIELDS; i++) {
    used[desc_fields[i].offset / sizeof(uint32_t)] |= desc_fields[i].mask;
  }
  for (size_t w = 0; w < DESC_WORDS; w++) {
    state = state * 1664525u + 1013904223u;
    *desc_word(w * sizeof(uint32_t)) |= state & ~used[w];
  }
  uint64_t high = ~0ull << addr_bits;
  for (size_t a = 0; a < ADDR_FIELDS; a++) {
    state = state * 1664525u + 1013904223u;
    uint64_t *addr = desc_addr(addr_fields[a].offset);
    *addr = (*addr & ~high) | (((uint64_t)(state >> 16) << addr_bits) & high);
  }
}

static void put_le32(unsigned char *p, uint32_t v) {
  for (size_t i = 0; i < sizeof(v); i++) p[i] = (unsigned char)(v >> (8 * i));
}

static uint32_t get_le32(const unsigned char *p) {
  uint32_t v = 0;
  for (size_t i = 0; i < sizeof(v); i++) v |= (uint32_t)p[i] << (8 * i);
  return v;
}

/* serialize member by member so the layout does not rest on host endianness */
void uln_tb_desc_bytes(unsigned char *data) {
  for (size_t w = 0; w < DESC_WORDS; w++) {
    put_le32(data + w * sizeof(uint32_t), *desc_word(w * sizeof(uint32_t)));
  }
  for (size_t a = 0; a < ADDR_FIELDS; a++) {
    uint64_t addr = *desc_addr(addr_fields[a].offset);
    put_le32(data + addr_fields[a].offset, (uint32_t)addr);
    put_le32(data + addr_fields[a].offset + sizeof(uint32_t), (uint32_t)(addr >> 32));
  }
}

/* completion record fields, from the 32 bytes in memory */
long long uln_tb_cpl_field(const unsigned char *rec, const char *name) {
  uln_cpl_t c;
  c.tag = get_le32(rec + offsetof(uln_cpl_t, tag));
  c.queue_status = get_le32(rec + offsetof(uln_cpl_t, queue_status));
  c.seq_blocks = get_le32(rec + offsetof(uln_cpl_t, seq_blocks));
  c.flags = get_le32(rec + offsetof(uln_cpl_t, flags));
  c.iter_total = get_le32(rec + offsetof(uln_cpl_t, iter_total));
  c.cycles = get_le32(rec + offsetof(uln_cpl_t, cycles));
  c.reserved6 = get_le32(rec + offsetof(uln_cpl_t, reserved6));
  c.reserved7 = get_le32(rec + offsetof(uln_cpl_t, reserved7));

  if (!strcmp(name, "tag")) return c.tag;
  if (!strcmp(name, "queue")) return (c.queue_status >> ULN_C1_QUEUE_SHIFT) & ULN_C1_QUEUE_MASK;
  if (!strcmp(name, "status")) return (c.queue_status >> ULN_C1_STATUS_SHIFT) & ULN_C1_STATUS_MASK;
  if (!strcmp(name, "ring_index")) return (c.queue_status >> ULN_C1_INDEX_SHIFT) & ULN_C1_INDEX_MASK;
  if (!strcmp(name, "word1_reserved")) {
    uint32_t used = (ULN_C1_QUEUE_MASK << ULN_C1_QUEUE_SHIFT) |
                    (ULN_C1_STATUS_MASK << ULN_C1_STATUS_SHIFT) |
                    (ULN_C1_INDEX_MASK << ULN_C1_INDEX_SHIFT);
    return c.queue_status & ~used;
  }
  if (!strcmp(name, "seq")) return (c.seq_blocks >> ULN_C2_SEQ_SHIFT) & ULN_C2_SEQ_MASK;
  if (!strcmp(name, "blocks")) return (c.seq_blocks >> ULN_C2_BLOCKS_SHIFT) & ULN_C2_BLOCKS_MASK;
  if (!strcmp(name, "blocks_failed")) return (c.seq_blocks >> ULN_C2_FAILED_SHIFT) & ULN_C2_FAILED_MASK;
  if (!strcmp(name, "tb_crc_ok")) return (c.flags & ULN_C3_TB_CRC_OK) != 0;
  if (!strcmp(name, "harq_invalid")) return (c.flags & ULN_C3_HARQ_INVALID) != 0;
  if (!strcmp(name, "retry_used")) return (c.flags & ULN_C3_RETRY_USED) != 0;
  if (!strcmp(name, "iter_max")) return (c.flags >> ULN_C3_ITER_MAX_SHIFT) & ULN_C3_ITER_MAX_MASK;
  if (!strcmp(name, "word3_reserved")) {
    uint32_t used = ULN_C3_TB_CRC_OK | ULN_C3_HARQ_INVALID | ULN_C3_RETRY_USED |
                    (ULN_C3_ITER_MAX_MASK << ULN_C3_ITER_MAX_SHIFT);
    return c.flags & ~used;
  }
  if (!strcmp(name, "iter_total")) return c.iter_total;
  if (!strcmp(name, "cycles")) return c.cycles;
  if (!strcmp(name, "word6")) return c.reserved6;
  if (!strcmp(name, "word7")) return c.reserved7;
  fprintf(stderr, "uln_tb_dpi: no completion field %s\n", name);
  return -1;
}

long long uln_tb_report_field(unsigned int word, const char *name) {
  if (!strcmp(name, "iterations")) return word & ULN_R_ITER_MASK;
  if (!strcmp(name, "syndrome_ok")) return (word & ULN_R_SYNDROME_OK) != 0;
  if (!strcmp(name, "crc_ok")) return (word & ULN_R_CRC_OK) != 0;
  if (!strcmp(name, "retried")) return (word & ULN_R_RETRIED) != 0;
  fprintf(stderr, "uln_tb_dpi: no report field %s\n", name);
  return -1;
}

/* vector files from the bit-true model */
enum { VEC_LLR, VEC_CSI, VEC_PAYLOAD, VEC_REPORT, VEC_HARQ, VEC_HARQ_IMAGE, VEC_HARQ_PRELOAD, VEC_KINDS };

static const char *const job_keys[] = {
    "queue",  "op",        "bg2",        "rv",       "qm",
    "layers", "early_term", "retry",     "csi",      "harq",
    "harq_first", "report", "offset_override", "offset",
    "retry_offset_override", "retry_offset", "lbrm", "tbs_lbrm",
    "max_iter", "scale",   "harq_pid",   "tag",      "tbs",
    "g",        "harq_format"};
#define JOB_KEYS (sizeof(job_keys) / sizeof(job_keys[0]))

/* keys from here on may be left out of a job line and then read as 0 */
#define JOB_REQUIRED 24

static const char *const default_keys[] = {"offset_bg1", "retry_offset_bg1",
                                           "offset_bg2", "retry_offset_bg2"};
#define DEFAULT_KEYS 4

static const char *const cpl_keys[] = {"status",    "blocks",     "blocks_failed",
                                       "tb_crc_ok", "retry_used", "harq_invalid",
                                       "iter_max",  "iter_total"};
#define CPL_KEYS 8

typedef struct {
  long long job[JOB_KEYS];
  long long defaults[DEFAULT_KEYS];
  long long cpl[CPL_KEYS];
  int have_cpl;
  unsigned char *data[VEC_KINDS];
  int len[VEC_KINDS];
  int cap[VEC_KINDS];
  char source[512];
} vec_job_t;

static vec_job_t *jobs;
static int job_count;
static int job_cap;
static char load_error[1024];

static void append(vec_job_t *j, int kind, unsigned int value, int width) {
  if (j->len[kind] + width > j->cap[kind]) {
    int cap = j->cap[kind] ? 2 * j->cap[kind] : 4096;
    while (cap < j->len[kind] + width) cap *= 2;
    j->data[kind] = (unsigned char *)realloc(j->data[kind], (size_t)cap);
    j->cap[kind] = cap;
  }
  for (int i = 0; i < width; i++) {
    j->data[kind][j->len[kind]++] = (unsigned char)(value >> (8 * i));
  }
}

static int key_index(const char *const *keys, int count, const char *key) {
  for (int i = 0; i < count; i++) {
    if (!strcmp(keys[i], key)) return i;
  }
  return -1;
}

/* parse "k=v k=v"; every key must be known and appear at most once, and the first `required` keys
   must all appear */
static int parse_pairs(char *text, const char *const *keys, int count, int required,
                       long long *values, const char *where) {
  int seen[64] = {0};
  for (int k = required; k < count; k++) values[k] = 0;
  char *save = NULL;
  for (char *tok = strtok_r(text, " \t\r\n", &save); tok;
       tok = strtok_r(NULL, " \t\r\n", &save)) {
    char *eq = strchr(tok, '=');
    if (!eq) {
      snprintf(load_error, sizeof(load_error), "%s: malformed pair '%s'", where, tok);
      return -1;
    }
    *eq = 0;
    int k = key_index(keys, count, tok);
    if (k < 0) {
      snprintf(load_error, sizeof(load_error), "%s: unknown key '%s'", where, tok);
      return -1;
    }
    char *end = NULL;
    values[k] = strtoll(eq + 1, &end, 0);
    if (end == eq + 1 || *end) {
      snprintf(load_error, sizeof(load_error), "%s: bad value for '%s'", where, tok);
      return -1;
    }
    if (seen[k]) {
      snprintf(load_error, sizeof(load_error), "%s: key '%s' given twice", where, tok);
      return -1;
    }
    seen[k] = 1;
  }
  for (int k = 0; k < required; k++) {
    if (!seen[k]) {
      snprintf(load_error, sizeof(load_error), "%s: missing key '%s'", where, keys[k]);
      return -1;
    }
  }
  return 0;
}

static int hex_digit(int ch) {
  if (ch >= '0' && ch <= '9') return ch - '0';
  if (ch >= 'a' && ch <= 'f') return ch - 'a' + 10;
  if (ch >= 'A' && ch <= 'F') return ch - 'A' + 10;
  return -1;
}

static int parse_hex_bytes(vec_job_t *j, int kind, const char *text, const char *where) {
  int nibbles = 0;
  int value = 0;
  for (const char *p = text; *p; p++) {
    if (*p == ' ' || *p == '\t' || *p == '\r' || *p == '\n') continue;
    int d = hex_digit(*p);
    if (d < 0) {
      snprintf(load_error, sizeof(load_error), "%s: bad hex digit", where);
      return -1;
    }
    value = (value << 4) | d;
    if (++nibbles == 2) {
      append(j, kind, (unsigned int)value, 1);
      nibbles = 0;
      value = 0;
    }
  }
  if (nibbles) {
    snprintf(load_error, sizeof(load_error), "%s: odd number of hex digits", where);
    return -1;
  }
  return 0;
}

static int parse_words(vec_job_t *j, char *text, const char *where) {
  char *save = NULL;
  for (char *tok = strtok_r(text, " \t\r\n", &save); tok;
       tok = strtok_r(NULL, " \t\r\n", &save)) {
    char *end = NULL;
    unsigned long v = strtoul(tok, &end, 16);
    if (strlen(tok) != 8 || *end) {
      snprintf(load_error, sizeof(load_error), "%s: report word '%s' is not 8 hex digits",
               where, tok);
      return -1;
    }
    append(j, VEC_REPORT, (unsigned int)v, 4);
  }
  return 0;
}

/* appends the file's jobs; returns how many, or -1 with uln_tb_load_error set */
int uln_tb_vec_load(const char *path) {
  FILE *f = fopen(path, "r");
  if (!f) {
    snprintf(load_error, sizeof(load_error), "cannot open %s", path);
    return -1;
  }
  size_t line_cap = 1 << 16;
  char *line = (char *)malloc(line_cap);
  char where[600];
  long long defaults[DEFAULT_KEYS];
  int have_defaults = 0;
  int header_seen = 0;
  vec_job_t *cur = NULL;
  int loaded = 0;
  int line_no = 0;
  int status = 0;

  while (fgets(line, (int)line_cap, f)) {
    line_no++;
    size_t n = strlen(line);
    while (n == line_cap - 1 && line[n - 1] != '\n') {
      line_cap *= 2;
      line = (char *)realloc(line, line_cap);
      if (!fgets(line + n, (int)(line_cap - n), f)) break;
      n = strlen(line);
    }
    snprintf(where, sizeof(where), "%s:%d", path, line_no);
    char *p = line;
    while (*p == ' ' || *p == '\t') p++;
    if (*p == '\n' || *p == '\r' || *p == 0) continue;
    if (*p == '#') {
      header_seen = 1;
      continue;
    }
    char *rest = p;
    while (*rest && *rest != ' ' && *rest != '\t' && *rest != '\n' && *rest != '\r') rest++;
    char word[32];
    size_t wlen = (size_t)(rest - p);
    if (wlen >= sizeof(word)) wlen = sizeof(word) - 1;
    memcpy(word, p, wlen);
    word[wlen] = 0;

    if (!strcmp(word, "defaults")) {
      if (parse_pairs(rest, default_keys, DEFAULT_KEYS, DEFAULT_KEYS, defaults, where)) goto fail;
      have_defaults = 1;
    } else if (!strcmp(word, "job")) {
      if (cur) {
        snprintf(load_error, sizeof(load_error), "%s: job without end", where);
        goto fail;
      }
      if (!have_defaults) {
        snprintf(load_error, sizeof(load_error), "%s: job before the defaults line", where);
        goto fail;
      }
      if (job_count == job_cap) {
        job_cap = job_cap ? 2 * job_cap : 64;
        jobs = (vec_job_t *)realloc(jobs, (size_t)job_cap * sizeof(vec_job_t));
      }
      cur = &jobs[job_count];
      memset(cur, 0, sizeof(*cur));
      memcpy(cur->defaults, defaults, sizeof(defaults));
      snprintf(cur->source, sizeof(cur->source), "%s", where);
      if (parse_pairs(rest, job_keys, JOB_KEYS, JOB_REQUIRED, cur->job, where)) goto fail;
    } else if (!cur) {
      snprintf(load_error, sizeof(load_error), "%s: '%s' outside a job", where, word);
      goto fail;
    } else if (!strcmp(word, "llr")) {
      if (parse_hex_bytes(cur, VEC_LLR, rest, where)) goto fail;
    } else if (!strcmp(word, "csi")) {
      if (parse_hex_bytes(cur, VEC_CSI, rest, where)) goto fail;
    } else if (!strcmp(word, "exp_payload")) {
      if (parse_hex_bytes(cur, VEC_PAYLOAD, rest, where)) goto fail;
    } else if (!strcmp(word, "exp_report")) {
      if (parse_words(cur, rest, where)) goto fail;
    } else if (!strcmp(word, "exp_harq")) {
      if (parse_hex_bytes(cur, VEC_HARQ, rest, where)) goto fail;
    } else if (!strcmp(word, "exp_harq_image")) {
      if (parse_hex_bytes(cur, VEC_HARQ_IMAGE, rest, where)) goto fail;
    } else if (!strcmp(word, "harq_preload")) {
      if (parse_hex_bytes(cur, VEC_HARQ_PRELOAD, rest, where)) goto fail;
    } else if (!strcmp(word, "exp_cpl")) {
      if (parse_pairs(rest, cpl_keys, CPL_KEYS, CPL_KEYS, cur->cpl, where)) goto fail;
      cur->have_cpl = 1;
    } else if (!strcmp(word, "end")) {
      if (!cur->have_cpl) {
        snprintf(load_error, sizeof(load_error), "%s: job without exp_cpl", where);
        goto fail;
      }
      job_count++;
      loaded++;
      cur = NULL;
    } else {
      snprintf(load_error, sizeof(load_error), "%s: unknown line '%s'", where, word);
      goto fail;
    }
  }
  if (cur) {
    snprintf(load_error, sizeof(load_error), "%s: file ends inside a job", path);
    goto fail;
  }
  if (!header_seen) {
    snprintf(load_error, sizeof(load_error), "%s: no generator line", path);
    goto fail;
  }
  status = loaded;
  goto done;
fail:
  status = -1;
done:
  free(line);
  fclose(f);
  return status;
}

const char *uln_tb_load_error(void) { return load_error; }

int uln_tb_vec_count(void) { return job_count; }

const char *uln_tb_vec_source(int job) {
  if (job < 0 || job >= job_count) return "";
  return jobs[job].source;
}

/* job keys, "defaults.<key>" and "exp.<key>" */
long long uln_tb_vec_field(int job, const char *name) {
  if (job < 0 || job >= job_count) return -1;
  const vec_job_t *j = &jobs[job];
  int k;
  if (!strncmp(name, "defaults.", 9)) {
    k = key_index(default_keys, DEFAULT_KEYS, name + 9);
    if (k >= 0) return j->defaults[k];
  } else if (!strncmp(name, "exp.", 4)) {
    k = key_index(cpl_keys, CPL_KEYS, name + 4);
    if (k >= 0) return j->cpl[k];
  } else {
    k = key_index(job_keys, (int)JOB_KEYS, name);
    if (k >= 0) return j->job[k];
  }
  fprintf(stderr, "uln_tb_dpi: no vector field %s\n", name);
  return -1;
}

/* length in bytes; kind 0 llr, 1 csi, 2 expected payload, 3 expected reports, 4 expected soft buffer,
   5 expected soft buffer of the whole process, 6 process bytes to place before the job */
int uln_tb_vec_len(int job, int kind) {
  if (job < 0 || job >= job_count || kind < 0 || kind >= VEC_KINDS) return -1;
  return jobs[job].len[kind];
}

int uln_tb_vec_byte(int job, int kind, int index) {
  if (job < 0 || job >= job_count || kind < 0 || kind >= VEC_KINDS) return -1;
  if (index < 0 || index >= jobs[job].len[kind]) return -1;
  return jobs[job].data[kind][index];
}

/* lifting sizes and base graph sizes, written by the model from py3gpp */
static const char *const graph_keys[] = {"bg", "rows", "cols"};
#define GRAPH_KEYS 3

static int *lifting;
static int lifting_count;
static long long graph_rows[2];
static long long graph_cols[2];

/* lifting-size sets, indexed by size and by set; a size that no set line names has set -1 */
#define MAX_LIFTING 1024
static int lifting_set_of[MAX_LIFTING];
static int set_base[MAX_LIFTING];
static int set_count;

static int parse_lifting(char *text, const char *where) {
  char *save = NULL;
  lifting_count = 0;
  for (char *tok = strtok_r(text, " \t\r\n", &save); tok;
       tok = strtok_r(NULL, " \t\r\n", &save)) {
    char *end = NULL;
    long z = strtol(tok, &end, 10);
    if (end == tok || *end || z <= 0 || (lifting_count && z <= lifting[lifting_count - 1])) {
      snprintf(load_error, sizeof(load_error), "%s: lifting size '%s' is not above the one before",
               where, tok);
      return -1;
    }
    lifting = (int *)realloc(lifting, (size_t)(lifting_count + 1) * sizeof(int));
    lifting[lifting_count++] = (int)z;
  }
  if (!lifting_count) {
    snprintf(load_error, sizeof(load_error), "%s: no lifting sizes", where);
    return -1;
  }
  return 0;
}

/* "set <index> <sizes>", sets numbered from 0 in order, sizes ascending, no size in two sets */
static int parse_set(char *text, const char *where) {
  char *save = NULL;
  char *tok = strtok_r(text, " \t\r\n", &save);
  char *end = NULL;
  long index = tok ? strtol(tok, &end, 10) : -1;
  if (!tok || end == tok || *end || index != set_count || set_count >= MAX_LIFTING) {
    snprintf(load_error, sizeof(load_error), "%s: set index '%s' out of order", where, tok ? tok : "");
    return -1;
  }
  long previous = 0;
  for (tok = strtok_r(NULL, " \t\r\n", &save); tok; tok = strtok_r(NULL, " \t\r\n", &save)) {
    long z = strtol(tok, &end, 10);
    if (end == tok || *end || z <= previous || z >= MAX_LIFTING || lifting_set_of[z] >= 0) {
      snprintf(load_error, sizeof(load_error), "%s: set size '%s' out of order or repeated", where, tok);
      return -1;
    }
    if (!previous) set_base[set_count] = (int)z;
    lifting_set_of[z] = set_count;
    previous = z;
  }
  if (!previous) {
    snprintf(load_error, sizeof(load_error), "%s: empty set", where);
    return -1;
  }
  set_count++;
  return 0;
}

/* every lifting size in exactly one set, and no set size outside the lifting line */
static int check_sets(const char *path) {
  int named = 0;
  for (int z = 0; z < MAX_LIFTING; z++) named += lifting_set_of[z] >= 0;
  for (int i = 0; i < lifting_count; i++) {
    if (lifting[i] >= MAX_LIFTING || lifting_set_of[lifting[i]] < 0) {
      snprintf(load_error, sizeof(load_error), "%s: lifting size %d is in no set", path, lifting[i]);
      return -1;
    }
  }
  if (named != lifting_count) {
    snprintf(load_error, sizeof(load_error), "%s: the sets hold %d sizes, the lifting line %d", path,
             named, lifting_count);
    return -1;
  }
  return 0;
}

/* returns 0, or -1 with uln_tb_load_error set; a failed load leaves no sizes behind */
int uln_tb_code_load(const char *path) {
  FILE *f = fopen(path, "r");
  if (!f) {
    snprintf(load_error, sizeof(load_error), "cannot open %s", path);
    return -1;
  }
  char line[4096];
  char where[600];
  int line_no = 0;
  int header_seen = 0;
  int lifting_seen = 0;
  int graph_seen[2] = {0, 0};
  int status = -1;
  lifting_count = 0;
  set_count = 0;
  for (int z = 0; z < MAX_LIFTING; z++) lifting_set_of[z] = -1;

  while (fgets(line, (int)sizeof(line), f)) {
    line_no++;
    snprintf(where, sizeof(where), "%s:%d", path, line_no);
    if (!strchr(line, '\n') && !feof(f)) {
      snprintf(load_error, sizeof(load_error), "%s: line too long", where);
      goto done;
    }
    if (line_no == 1) {
      if (line[0] != '#') {
        snprintf(load_error, sizeof(load_error), "%s: no generator line", where);
        goto done;
      }
      header_seen = 1;
      continue;
    }
    char *rest = line + strspn(line, " \t");
    if (*rest == '\n' || *rest == '\r' || *rest == 0 || *rest == '#') continue;
    size_t wlen = strcspn(rest, " \t\r\n");
    char *after = rest + wlen;
    if (*after) *after++ = 0;
    if (!strcmp(rest, "lifting")) {
      if (lifting_seen++) {
        snprintf(load_error, sizeof(load_error), "%s: second lifting line", where);
        goto done;
      }
      if (parse_lifting(after, where)) goto done;
    } else if (!strcmp(rest, "set")) {
      if (parse_set(after, where)) goto done;
    } else if (!strcmp(rest, "graph")) {
      long long values[GRAPH_KEYS];
      if (parse_pairs(after, graph_keys, GRAPH_KEYS, GRAPH_KEYS, values, where)) goto done;
      int index = (int)values[0] - 1;
      if (index < 0 || index > 1 || graph_seen[index]++ || values[1] <= 0 ||
          values[2] <= values[1]) {
        snprintf(load_error, sizeof(load_error), "%s: bad or repeated graph line", where);
        goto done;
      }
      graph_rows[index] = values[1];
      graph_cols[index] = values[2];
    } else {
      snprintf(load_error, sizeof(load_error), "%s: unknown line '%s'", where, rest);
      goto done;
    }
  }
  if (!header_seen || !lifting_seen || !set_count || !graph_seen[0] || !graph_seen[1]) {
    snprintf(load_error, sizeof(load_error),
             "%s: the generator line, the lifting sizes, the sets or a graph is missing", path);
    goto done;
  }
  if (check_sets(path)) goto done;
  status = 0;
done:
  if (status) {
    lifting_count = 0;
    set_count = 0;
  }
  fclose(f);
  return status;
}

/* a segmentation asked for without the sizes ends the run rather than guess them */
static void need_code(void) {
  if (lifting_count) return;
  fprintf(stderr, "FAIL: uln_tb_dpi: no lifting sizes loaded (+code_sizes)\n");
  fflush(stdout);
  fflush(stderr);
  exit(1);
}

int uln_tb_lifting_min(void) {
  need_code();
  return lifting[0];
}

int uln_tb_lifting_max(void) {
  need_code();
  return lifting[lifting_count - 1];
}

int uln_tb_lifting_count(void) {
  need_code();
  return lifting_count;
}

/* the index-th size in ascending order */
int uln_tb_lifting_size(int index) {
  need_code();
  return index >= 0 && index < lifting_count ? lifting[index] : -1;
}

int uln_tb_set_count(void) {
  need_code();
  return set_count;
}

/* set holding zc, or -1 when zc is not a lifting size */
int uln_tb_lifting_set(int zc) {
  need_code();
  return zc >= 0 && zc < MAX_LIFTING ? lifting_set_of[zc] : -1;
}

/* smallest size of a set, the a of Zc = a * 2^j, or -1 for no such set */
int uln_tb_set_base(int set) {
  need_code();
  return set >= 0 && set < set_count ? set_base[set] : -1;
}

/* what is "rows", "cols" or "info", the systematic columns */
int uln_tb_graph(int bg2, const char *what) {
  need_code();
  int g = bg2 != 0;
  if (!strcmp(what, "rows")) return (int)graph_rows[g];
  if (!strcmp(what, "cols")) return (int)graph_cols[g];
  if (!strcmp(what, "info")) return (int)(graph_cols[g] - graph_rows[g]);
  fprintf(stderr, "uln_tb_dpi: no graph size %s\n", what);
  return -1;
}

static int lifting_size(long long kb, long long k_prime) {
  for (int i = 0; i < lifting_count; i++) {
    if (kb * lifting[i] >= k_prime) return lifting[i];
  }
  return 0;
}

/* segmentation of TS 38.212 clause 5.2.2, enough to size buffers and find Zc; what is "c",
   "k_prime", "zc", "k" or "n", and the result is zero when the payload cannot be segmented */
long long uln_tb_segment(long long tbs, int bg2, const char *what) {
  need_code();
  if (tbs <= 0) return 0;
  int g = bg2 != 0;
  long long info = graph_cols[g] - graph_rows[g];
  long long crc = tbs > 3824 ? 24 : 16;
  long long b = tbs + crc;

  /* Kcb of the clause, 8448 or 3840, is the largest lifting size times the systematic columns */
  long long kcb = info * lifting[lifting_count - 1];
  long long c, b_prime;
  if (b <= kcb) {
    c = 1;
    b_prime = b;
  } else {
    c = (b + (kcb - 24) - 1) / (kcb - 24);
    b_prime = b + 24 * c;
  }
  long long k_prime = (b_prime + c - 1) / c;
  long long kb;
  if (!bg2 || b > 640) {
    kb = info;
  } else if (b > 560) {
    kb = 9;
  } else if (b > 192) {
    kb = 8;
  } else {
    kb = 6;
  }
  int zc = lifting_size(kb, k_prime);
  if (!strcmp(what, "c")) return c;
  if (!strcmp(what, "k_prime")) return k_prime;
  if (!strcmp(what, "zc")) return zc;
  if (!strcmp(what, "k")) return info * zc;

  /* the first two columns are punctured */
  if (!strcmp(what, "n")) return (graph_cols[g] - 2) * zc;
  fprintf(stderr, "uln_tb_dpi: no segmentation value %s\n", what);
  return -1;
}

void uln_tb_exit(int code) {
  fflush(stdout);
  fflush(stderr);
  exit(code);
}

#ifdef __cplusplus
}
#endif
