#include "ime_model.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ime_dpi_util.h"
#include "ime_mac.h"
#include "ime_xts.h"

/* SIZES AND CODES */

#define PORTS        2
#define IDS          256
#define KIDS         512
#define MAX_LINES    5
#define KEY_WORDS    16
#define MAX_CANDIDATES 3
#define MAX_CHOICES  4
#define LOG_OPTIONS  6
#define MAX_MESSAGES 50
#define NEVER        (~0ull)

#define RESP_OKAY   0
#define RESP_SLVERR 2

#define KIND_READ  0
#define KIND_WRITE 1
#define KIND_RMW   2
#define DS_TAG_W   7
#define DS_IDS     512

#define BURST_INCR 1
#define SIZE_LINE  6
#define BURST_BYTES 256
#define FULL_MASK  (~0ull)

#define CIPHER_BYPASS 0
#define CIPHER_XTS128 1
#define CIPHER_XTS256 2

#define OP_PROGRAM 1
#define OP_RANDOM  2
#define OP_ZEROIZE 3

#define CODE_NONE          0
#define CODE_K1_EQ_K2      1
#define CODE_WORDS_MISSING 2
#define CODE_CANCELLED     3
#define CODE_REKEY_HELD    4

#define CAUSE_NONE        0
#define CAUSE_KID_INVALID 1
#define CAUSE_KID_RANGE   2
#define CAUSE_KEY_UE      3
#define CAUSE_DS_RD       4
#define CAUSE_DS_WR       5
#define CAUSE_RMW_FETCH   6
#define CAUSE_UNSUPPORTED 7
#define CAUSE_STRAY       8
#define CAUSE_MAC         9

#define VERSION_BYPASS  0
#define VERSION_INVALID 1

/* key store banks */
#define BANK_RK2  0
#define BANK_RK1D 1
#define BANK_WK2  2
#define BANK_WK1  3
#define BANK_RMAC 4
#define BANK_WMAC 5
#define READ_BANKS  (1u << BANK_RK2 | 1u << BANK_RK1D | 1u << BANK_RMAC)
#define WRITE_BANKS (1u << BANK_WK2 | 1u << BANK_WK1 | 1u << BANK_WMAC)

/* banks a job line reads, of SRC and of DST */
#define JOB_SRC_BANKS (1u << BANK_WK2 | 1u << BANK_RK1D | 1u << BANK_RMAC)
#define JOB_DST_BANKS (1u << BANK_WK2 | 1u << BANK_WK1 | 1u << BANK_WMAC)

/* re-key registers */
#define REG_VERSION        0x000
#define REG_FWD_CTRL       0x01C
#define REG_CG_CTRL        0x020
#define REG_PORT0_RD_FWD   0x160
#define REG_PORT1_RD_FWD   0x164
#define REG_REKEY_SRC      0x180
#define REG_REKEY_DST      0x184
#define REG_REKEY_BASE_LO  0x188
#define REG_REKEY_BASE_HI  0x18C
#define REG_REKEY_LINES    0x190
#define REG_REKEY_SHARE    0x194
#define REG_REKEY_CTRL     0x198
#define REG_REKEY_STATUS   0x19C
#define REG_REKEY_PTR_LO   0x1A0
#define REG_REKEY_PTR_HI   0x1A4
#define REG_REKEY_FAIL_LO  0x1A8
#define REG_REKEY_FAIL_HI  0x1AC
#define REG_REKEY_HOLE_IDX 0x1B0
#define REG_REKEY_HOLE_LO  0x1B4
#define REG_REKEY_HOLE_HI  0x1B8
#define REG_REKEY_WRITTEN  0x1BC
#define VERSION_VALUE      0x00010400u
#define SHARE_RESET        0x10000081u

#define JOB_IDLE    0
#define JOB_RUNNING 1
#define JOB_DONE    2
#define JOB_STOPPED 3

#define CMD_START   1
#define CMD_STOP    2
#define CMD_RESUME  4
#define CMD_RELEASE 8

#define REFUSE_NOT_IDLE    1
#define REFUSE_SAME_KID    2
#define REFUSE_KID_INVALID 3
#define REFUSE_NO_LINES    4
#define REFUSE_PAST_TOP    5
#define REFUSE_KEY_BUSY    6
#define REFUSE_HOLES_FULL  7
#define REFUSE_BAD_STATE   8
#define REFUSE_BAD_CMD     9

#define HOLES_MAX   16
#define LINE_TOP    (1ull << 34)

/* line operation states */
#define LINE_WAIT    0 /* no W beat yet, or a read not answered */
#define LINE_PENDING 1 /* write data known, not yet at the controller */
#define LINE_DONE    2
#define LINE_NOOP    3
#define LINE_FAILED  4
#define LINE_RMW     5 /* partial write data known, merged line not yet at the controller */

/* TYPES */

typedef struct {
  int valid;
  int cipher;
  int owner; /* key ID the key state belongs to, -1 for the shared invalid state */
  int dead;  /* refused or cancelled, never took effect */
  int read_fault;
  int write_fault;
  int rmw_fault; /* R-K1D, or a read-side bank that was not named */
  unsigned bank_faults; /* banks with an uncorrectable word, one bit per bank */
  unsigned bank_named;  /* of those, banks the test named */
  uint64_t fault_seq[BANK_WMAC + 1]; /* when a named bank went bad */
  uint64_t retire;      /* a key command on the key ID was taken, so lookups may come from the shadow */
  int integrity;
  uint8_t k1[IME_KEY_BYTES];
  uint8_t k2[IME_KEY_BYTES];
  ime_aes_schedule_t s1;
  ime_aes_schedule_t s2;
  uint8_t h[IME_AES_BLOCK_BYTES];
  ime_aes_schedule_t skm;
} version_t;

typedef struct {
  int state;
  int cause;
  int ds_b; /* controller B seen */
  int w_expected; /* W beats of the burst in this line */
  int w_seen;
  uint64_t mask; /* union of the strobes on their own lanes */
  uint8_t data[IME_LINE_BYTES];
  int served; /* a read line answered by its first beat */
  int r_resp;
  uint8_t r_data[IME_LINE_BYTES];
  int log_count; /* key ID and cause pairs its log entry may carry, 0 for the request's key ID and cause */
  int log_kid[LOG_OPTIONS];
  int log_cause[LOG_OPTIONS];
} line_op_t;

typedef struct {
  int open;
  int number;
  int port;
  int write;
  int id;
  int kid;
  int len;
  int size;
  uint64_t addr;
  uint64_t first_line;
  uint64_t seq;
  unsigned long long hs_cycle;
  int lines;
  int static_cause;
  int strobe_cause;
  int handshake_cause; /* cause chosen when a response showed a handshake failure */
  int candidate[MAX_CANDIDATES];
  int candidates;
  int pinned; /* version, or -1 while the key is still open */
  int beats;
  int w_complete;
  line_op_t op[MAX_LINES];
  int next;   /* same port, channel and ID */
  int w_next; /* same port, waiting for W beats */
} request_t;

typedef struct {
  uint64_t seq;
  int kind;
  int error;
  int loaned;    /* taken by a read that may have been forwarded instead, so another read may reclaim it */
  int loan_port;
  uint64_t swap;      /* held: its failed read might have taken back this lent read instead, 0 when not held */
  uint64_t swap_from; /* handshake of that failed read */
  uint32_t mac;
  uint8_t data[IME_LINE_BYTES];
} ds_read_t;

/* A full-line host write whose plaintext a read may be forwarded from while the write is in the engine */
typedef struct {
  int slot;
  int number;
  uint64_t done;     /* controller B or failure, NEVER while the write is in the engine */
  int at_controller; /* issued, so its key reads were good */
  int version;       /* key state it was written with, -1 until its controller write */
  int failed;        /* failed before it was issued */
  int forwarded;     /* reads that only its data explains */
  uint8_t plain[IME_LINE_BYTES];
} fwd_source_t;

/* The job line of one line in one run */
typedef struct {
  int run; /* serial of the run, 0 for none */
  uint64_t admit;
  uint64_t write; /* its write at the controller, NEVER before */
  uint64_t end;
  int in_flight;
  int failed;      /* ended without a write, so a hole */
  int write_error; /* the controller answered its write with an error */
  int ds_b;
} job_line_t;

typedef struct {
  uint64_t line;
  int stored;
  uint32_t mac;
  uint8_t data[IME_LINE_BYTES];
  ds_read_t *reads; /* controller reads not yet matched to an R beat */
  int read_count;
  int read_capacity;
  fwd_source_t *sources;
  int source_count;
  int source_capacity;
  int writer;  /* key state of the last write, -1 when not known */
  int by_job;  /* the last write was a job line's */
  int plain_known;
  uint8_t plain[IME_LINE_BYTES]; /* plaintext of the last write */
  job_line_t job;
} line_t;

typedef struct {
  uint64_t addr;
  uint64_t alt_addr;
  int port; /* -1 for any */
  int write;
  int rekey;
  int count; /* key ID and cause pairs that are allowed */
  int kid[LOG_OPTIONS];
  int cause[LOG_OPTIONS];
} log_entry_t;

typedef struct {
  uint8_t data[IME_LINE_BYTES];
  uint64_t strb;
  int last;
} w_beat_t;

/* Growable array of fixed-size items */
typedef struct {
  void *items;
  int count;
  int capacity;
} array_t;

static void *array_push(array_t *array, size_t item_size) {
  if (array->count == array->capacity) {
    array->capacity = array->capacity ? 2 * array->capacity : 64;
    array->items = realloc(array->items, (size_t)array->capacity * item_size);
    if (!array->items) {
      fprintf(stderr, "ime_model: out of memory\n");
      exit(2);
    }
  }
  return (char *)array->items + (size_t)array->count++ * item_size;
}

static void array_remove(array_t *array, int index, size_t item_size) {
  char *base = (char *)array->items;

  memmove(base + (size_t)index * item_size, base + (size_t)(index + 1) * item_size,
          (size_t)(array->count - index - 1) * item_size);
  array->count--;
}

/* RE-KEY JOB TYPES */

/* One job from its START to its RELEASE, which is the remap's window */
typedef struct {
  int serial;
  int tentative; /* the START may still turn out refused with KEY_BUSY */
  uint64_t start;
  uint64_t release; /* NEVER while the job holds its key IDs */
  int src;
  int dst;
  uint64_t base;
  uint64_t count;
} run_t;

/* Everything the re-key registers show, and the job lines in flight */
typedef struct {
  int src;
  int dst;
  uint64_t base;
  uint32_t count;
  uint32_t share;
  int hole_index;
  int state;
  int stopping;
  int error;
  int run_failed; /* a line admitted since the last START or RESUME failed */
  int refused;
  int code;
  uint64_t ptr;
  int fail_valid;
  uint64_t fail_line;
  int holes;
  uint64_t hole[HOLES_MAX];
  uint32_t written;     /* lines ended with their write */
  uint32_t written_max; /* lines whose write the controller has taken with OKAY */
  int in_flight;
  int run; /* index into runs, -1 between RELEASE and START */
} job_t;

typedef struct {
  uint64_t seq;
  int lo;
  int hi;
} allow_t;

/* STATE */

static int started;
static uint64_t now;
static unsigned long long cycle;
static int faults;
static int request_numbers;
static uint32_t mac_failures[PORTS];

static array_t versions; /* version_t */
static int kid_version[KIDS];
static int kid_lo[PORTS];
static int kid_hi[PORTS];

static struct {
  int taken;  /* a command has been taken since reset */
  int active; /* BUSY not yet seen clear */
  int op;
  int kid;
  int version; /* new key state, -1 when refused */
  int window;  /* requests of the key ID may take either key */
  int committed;
  int code;
  int alt_code; /* another code KEY_STS may show, 0 for none */
  int entropy_needed;
  int entropy_taken;
} command;

static uint32_t staged[KEY_WORDS];
static unsigned staged_mask;

static array_t requests; /* request_t */
static array_t free_slots; /* int */
static int fifo_head[PORTS][2][IDS];
static int fifo_tail[PORTS][2][IDS];
static int w_head[PORTS];
static int w_tail[PORTS];
static array_t early_w[PORTS]; /* w_beat_t, W beats ahead of their AW */

static array_t lines; /* line_t */
static int *line_table;
static int line_table_size;

static struct {
  int slot; /* request, -1 when free, -2 for a job line */
  int number;
  int beat;
  uint64_t line;
} ds_write_by_id[DS_IDS]; /* controller writes waiting for their B */

static job_t job;
static job_t job_refused; /* the job as it is if a START that KEY_BUSY may refuse was refused */
static int start_unsure;
static job_t job_view; /* as registers read it before the first event of the cycle */
static job_t job_view_refused;
static int view_unsure;
static unsigned long long view_cycle;
static int view_valid;
static array_t runs; /* run_t */
static int run_serial;
static int contexts_previous;
static unsigned long long share_cycle;
static array_t allow_history[PORTS]; /* allow_t */

static array_t expected_log;  /* log_entry_t */
static array_t unexplained_log; /* log_entry_t */

/* FWD_CTRL.ENABLE over time, and the bounds of PORTn_RD_FWD */
typedef struct {
  unsigned long long from; /* first cycle of the value, as reads are ordered */
  int enabled;
} fwd_change_t;

static array_t fwd_history; /* fwd_change_t */
static int fwd_enable;
static int cg_enable; /* CG_CTRL.ENABLE */
static uint32_t fwd_low[PORTS];
static uint32_t fwd_high[PORTS];
static int fwd_known[PORTS];

static uint32_t *key_word_table;
static int key_word_table_size;
static int key_word_count;

static void step(void);

/* MESSAGES */

static void fault(const char *format, ...) {
  va_list args;

  faults++;
  if (faults > MAX_MESSAGES) return;
  printf("ime_model: cycle %llu: ERROR ", cycle);
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  printf("\n");
  if (faults == MAX_MESSAGES) printf("ime_model: further errors are counted, not printed\n");
  fflush(stdout);
}

static void print_line(const char *label, const uint8_t *data) {
  if (faults > MAX_MESSAGES) return;
  printf("ime_model:   %-9s", label);
  for (int b = IME_LINE_BYTES - 1; b >= 0; b--) printf("%02x%s", data[b], (b % 16 == 0 && b) ? "_" : "");
  printf("\n");
}

/* KEY WORD SET */

static uint32_t hash32(uint32_t value) {
  value ^= value >> 16;
  value *= 0x7feb352dU;
  value ^= value >> 15;
  value *= 0x846ca68bU;
  return value ^ (value >> 16);
}

static int key_word_known(uint32_t word) {
  if (!key_word_table_size) return 0;
  for (int i = (int)(hash32(word) & (uint32_t)(key_word_table_size - 1));; i = (i + 1) & (key_word_table_size - 1)) {
    if (key_word_table[i] == 0) return 0;
    if (key_word_table[i] == word) return 1;
  }
}

static void key_word_add(uint32_t word) {
  if (word == 0 || key_word_known(word)) return;
  if (2 * (key_word_count + 1) > key_word_table_size) {
    uint32_t *old_table = key_word_table;
    int old_size = key_word_table_size;

    key_word_table_size = old_size ? 2 * old_size : 1024;
    key_word_table = (uint32_t *)calloc((size_t)key_word_table_size, sizeof(uint32_t));
    key_word_count = 0;
    for (int i = 0; i < old_size; i++)
      if (old_table[i]) key_word_add(old_table[i]);
    free(old_table);
  }
  for (int i = (int)(hash32(word) & (uint32_t)(key_word_table_size - 1));; i = (i + 1) & (key_word_table_size - 1)) {
    if (key_word_table[i] == 0) {
      key_word_table[i] = word;
      key_word_count++;
      return;
    }
  }
}

static void key_bytes_add(const uint8_t *bytes, int count) {
  for (int i = 0; i + 4 <= count; i += 4)
    key_word_add((uint32_t)bytes[i] | (uint32_t)bytes[i + 1] << 8 | (uint32_t)bytes[i + 2] << 16 |
                 (uint32_t)bytes[i + 3] << 24);
}

static uint32_t line_word(const uint8_t *data, int word) {
  const uint8_t *p = data + 4 * word;

  return (uint32_t)p[0] | (uint32_t)p[1] << 8 | (uint32_t)p[2] << 16 | (uint32_t)p[3] << 24;
}

/* Report key words on an output line, skipping words equal to the expected ones at the same place */
static int leak_scan(const char *what, const uint8_t *data, const uint8_t *expected) {
  int found = 0;

  for (int w = 0; w < IME_LINE_BYTES / 4; w++) {
    uint32_t word = line_word(data, w);

    if (expected && word == line_word(expected, w)) continue;
    if (word && key_word_known(word)) {
      fault("%s: key word %08x on data word %d", what, word, w);
      found++;
    }
  }
  return found;
}

/* KEYS */

static version_t *version_at(int index) { return (version_t *)versions.items + index; }

static int new_version(int valid, int cipher) {
  version_t *version = (version_t *)array_push(&versions, sizeof(version_t));

  memset(version, 0, sizeof(*version));
  version->valid = valid;
  version->cipher = cipher;
  version->owner = -1;
  version->retire = NEVER;
  return versions.count - 1;
}

static int key_bytes_for(int cipher) { return cipher == CIPHER_XTS256 ? 32 : 16; }

static int nk_for(int cipher) { return cipher == CIPHER_XTS256 ? 8 : 4; }

static void expand_version(version_t *version) {
  uint8_t km[IME_AES_BLOCK_BYTES];

  ime_aes_expand(&version->s1, version->k1, nk_for(version->cipher));
  ime_aes_expand(&version->s2, version->k2, nk_for(version->cipher));

  /* H and Km are key material, so they join the leak scan */
  ime_mac_keys(version->k1, version->k2, nk_for(version->cipher), version->h, km);
  ime_aes_expand(&version->skm, km, 4);
  key_bytes_add(version->h, IME_AES_BLOCK_BYTES);
  key_bytes_add(km, IME_AES_BLOCK_BYTES);
  memset(km, 0, sizeof(km));
}

/* WUSER the engine must send with a line, 0 without integrity */
static uint32_t mac_of(int index, uint64_t line, int kid, const uint8_t *data) {
  const version_t *version = version_at(index);

  if (!version->integrity || version->cipher == CIPHER_BYPASS) return 0;
  return ime_mac_line(version->h, &version->skm, line, kid, data);
}

static int mac_checked(int index) {
  return version_at(index)->integrity && version_at(index)->cipher != CIPHER_BYPASS;
}

/* Key ID that a key state serves a request with: its owner, which differs from the request's key ID
   only when the remap serves the line */
static int version_kid(const request_t *request, int index) {
  return version_at(index)->owner >= 0 ? version_at(index)->owner : request->kid;
}

static void line_crypt(int index, uint64_t line, const uint8_t *in, uint8_t *out, int decrypt) {
  const version_t *version = version_at(index);

  if (version->cipher == CIPHER_BYPASS)
    memcpy(out, in, IME_LINE_BYTES);
  else if (decrypt)
    ime_xts_decrypt_expanded(&version->s1, &version->s2, line, in, out);
  else
    ime_xts_encrypt_expanded(&version->s1, &version->s2, line, in, out);
}

/* LINES */

static uint64_t hash64(uint64_t value) {
  value += 0x9e3779b97f4a7c15ull;
  value = (value ^ (value >> 30)) * 0xbf58476d1ce4e5b9ull;
  value = (value ^ (value >> 27)) * 0x94d049bb133111ebull;
  return value ^ (value >> 31);
}

static line_t *line_at(int index) { return (line_t *)lines.items + index; }

static void line_table_insert(uint64_t line, int index) {
  int slot = (int)(hash64(line) & (uint64_t)(line_table_size - 1));

  while (line_table[slot] >= 0) slot = (slot + 1) & (line_table_size - 1);
  line_table[slot] = index;
}

static line_t *find_line(uint64_t line, int create) {
  line_t *entry;

  if (line_table_size) {
    for (int slot = (int)(hash64(line) & (uint64_t)(line_table_size - 1)); line_table[slot] >= 0;
         slot = (slot + 1) & (line_table_size - 1))
      if (line_at(line_table[slot])->line == line) return line_at(line_table[slot]);
  }
  if (!create) return NULL;

  if (2 * (lines.count + 1) > line_table_size) {
    line_table_size = line_table_size ? 2 * line_table_size : 4096;
    free(line_table);
    line_table = (int *)malloc((size_t)line_table_size * sizeof(int));
    for (int i = 0; i < line_table_size; i++) line_table[i] = -1;
    for (int i = 0; i < lines.count; i++) line_table_insert(line_at(i)->line, i);
  }
  entry = (line_t *)array_push(&lines, sizeof(line_t));
  memset(entry, 0, sizeof(*entry));
  entry->line = line;
  line_table_insert(line, lines.count - 1);
  return entry;
}

static void initial_bytes(uint64_t line, uint8_t *data) {
  for (int k = 0; k < IME_LINE_BYTES / 8; k++) {
    uint64_t value = hash64(line * 8 + (uint64_t)k);
    for (int b = 0; b < 8; b++) data[8 * k + b] = (uint8_t)(value >> (8 * b));
  }
}

/* RUSER of a line the controller never stored */
static uint32_t initial_mac(uint64_t line) { return (uint32_t)hash64(line ^ 0x4d41430000000000ull); }

static void stored_bytes(uint64_t line, uint8_t *data) {
  line_t *entry = find_line(line, 0);

  if (entry && entry->stored)
    memcpy(data, entry->data, IME_LINE_BYTES);
  else
    initial_bytes(line, data);
}

static uint32_t stored_mac(uint64_t line) {
  line_t *entry = find_line(line, 0);

  return entry && entry->stored ? entry->mac : initial_mac(line);
}

static void drop_reads(line_t *entry, int index) {
  memmove(&entry->reads[index], &entry->reads[index + 1], (size_t)(entry->read_count - index - 1) * sizeof(ds_read_t));
  entry->read_count--;
}

#define READ_FREE 0
#define READ_LENT 1
#define READ_HELD 2

static int read_class(const ds_read_t *read) { return read->loaned ? READ_LENT : read->swap ? READ_HELD : READ_FREE; }

static int read_index(const line_t *entry, uint64_t seq) {
  for (int r = 0; r < entry->read_count; r++)
    if (entry->reads[r].seq == seq) return r;
  return -1;
}

/* REQUESTS */

static request_t *request_at(int slot) { return (request_t *)requests.items + slot; }

/* BEAT GEOMETRY */

/* Address of beat n of an INCR burst: the start address, then the following aligned containers */
static uint64_t beat_address(const request_t *request, int beat) {
  uint64_t bytes = 1ull << request->size;

  if (beat == 0) return request->addr;
  return (request->addr & ~(bytes - 1)) + bytes * (uint64_t)beat;
}

/* Byte lanes of beat n, from its address to the end of its container */
static uint64_t beat_lanes(const request_t *request, int beat) {
  uint64_t bytes = 1ull << request->size;
  uint64_t start = beat_address(request, beat);
  uint64_t end = (start & ~(bytes - 1)) + bytes;
  unsigned count = (unsigned)(end - start);

  if (count >= 64) return FULL_MASK;
  return ((1ull << count) - 1) << (start & 63);
}

/* Line operation that beat n falls in, or -1 outside the burst's lines */
static int beat_op(const request_t *request, int beat) {
  uint64_t index = (beat_address(request, beat) >> 6) - request->first_line;

  return index < (uint64_t)request->lines ? (int)index : -1;
}

static int candidate_list(const request_t *request, int *list) {
  int count = 0;

  if (request->pinned >= 0) {
    list[0] = request->pinned;
    return 1;
  }
  for (int i = 0; i < request->candidates; i++)
    if (!version_at(request->candidate[i])->dead) list[count++] = request->candidate[i];
  return count;
}

static void add_candidate(request_t *request, int version) {
  for (int i = 0; i < request->candidates; i++)
    if (request->candidate[i] == version) return;
  if (request->candidates < MAX_CANDIDATES) request->candidate[request->candidates++] = version;
}

/* Handshake cause in the order UNSUPPORTED, KID_RANGE, KID_INVALID. The coherent port checks WSTRB
   only for a write that passed those, so a partial strobe comes last. */
static int cause_under(const request_t *request, int version) {
  if (request->static_cause == CAUSE_UNSUPPORTED) return CAUSE_UNSUPPORTED;
  if (request->static_cause == CAUSE_KID_RANGE) return CAUSE_KID_RANGE;
  if (!version_at(version)->valid) return CAUSE_KID_INVALID;
  if (request->strobe_cause == CAUSE_UNSUPPORTED) return CAUSE_UNSUPPORTED;
  return CAUSE_NONE;
}

/* A request whose every remaining key fails at the handshake never reaches the controller */
static int may_issue(const request_t *request) {
  int list[MAX_CANDIDATES];
  int count = candidate_list(request, list);

  for (int i = 0; i < count; i++)
    if (cause_under(request, list[i]) == CAUSE_NONE) return 1;
  return 0;
}

static int request_may_remap(const request_t *request);

static int may_fail_silently(const request_t *request) {
  int list[MAX_CANDIDATES];
  int count = candidate_list(request, list);

  if (request_may_remap(request)) return 1;
  for (int i = 0; i < count; i++) {
    if (cause_under(request, list[i]) != CAUSE_NONE) return 1;
    if (request->write ? version_at(list[i])->write_fault : version_at(list[i])->read_fault) return 1;
  }
  return 0;
}

static void fifo_push(int slot) {
  request_t *request = request_at(slot);
  int *head = &fifo_head[request->port][request->write][request->id];
  int *tail = &fifo_tail[request->port][request->write][request->id];

  request->next = -1;
  if (*tail >= 0)
    request_at(*tail)->next = slot;
  else
    *head = slot;
  *tail = slot;
}

static void log_expect(uint64_t addr, uint64_t alt_addr, int kid, int port, int write, int cause);
static void log_expect_op(const line_op_t *op, uint64_t addr, int port, int write);

/* Response has left: push the expected log entries and free the slot */
static void close_request(int slot) {
  request_t *request = request_at(slot);
  int *head = &fifo_head[request->port][request->write][request->id];

  *head = request->next;
  if (*head < 0) fifo_tail[request->port][request->write][request->id] = -1;

  if (request->handshake_cause) {
    log_expect(request->addr & ~63ull, request->addr & ~63ull, request->kid, request->port, request->write,
               request->handshake_cause);
  } else {
    for (int i = 0; i < request->lines; i++) {
      const line_op_t *op = &request->op[i];
      uint64_t line_addr = (request->first_line + (uint64_t)i) << 6;

      if (op->state == LINE_FAILED && op->log_count)
        log_expect_op(op, line_addr, request->port, request->write);
      else if (op->state == LINE_FAILED)
        log_expect(line_addr, line_addr, request->kid, request->port, request->write, op->cause);
      if (op->state == LINE_FAILED && op->cause == CAUSE_MAC) {
        mac_failures[request->port]++;
        count_mac_fail(request->port);
      }
    }
  }

  request->open = 0;
  *(int *)array_push(&free_slots, sizeof(int)) = slot;
}

/* Key ID checks and burst rules of the interface specification */
static int static_cause(int port, unsigned long long addr, int len, int size, int burst, int kid) {
  int unsupported;

  if (port == 0) {
    unsupported = len != 0 || size != SIZE_LINE || (addr & 63);
  } else if (size > SIZE_LINE || burst != BURST_INCR) {
    unsupported = 1;
  } else {
    uint64_t bytes = 1ull << size;
    uint64_t aligned = addr & ~(bytes - 1);
    uint64_t last_byte = aligned + bytes * (uint64_t)(len + 1) - 1;
    int limit = (int)(BURST_BYTES / bytes) + (aligned != addr);

    unsupported = len + 1 > limit || (last_byte >> 12) != (addr >> 12);
  }
  if (unsupported) return CAUSE_UNSUPPORTED;
  if (kid < kid_lo[port] || kid > kid_hi[port]) return CAUSE_KID_RANGE;
  return CAUSE_NONE;
}

/* ERROR LOG */

static int log_matches(const log_entry_t *expected, const log_entry_t *popped) {
  if ((popped->addr != expected->addr && popped->addr != expected->alt_addr) ||
      (expected->port >= 0 && popped->port != expected->port) || popped->write != expected->write ||
      popped->rekey != expected->rekey)
    return 0;
  for (int i = 0; i < expected->count; i++)
    if (popped->kid[0] == expected->kid[i] && popped->cause[0] == expected->cause[i]) return 1;
  return 0;
}

static void log_expect_entry(const log_entry_t *expected) {
  log_entry_t entry = *expected;

  /* an entry popped before its request answered is matched now */
  for (int i = 0; i < unexplained_log.count; i++) {
    if (log_matches(&entry, (log_entry_t *)unexplained_log.items + i)) {
      array_remove(&unexplained_log, i, sizeof(log_entry_t));
      return;
    }
  }
  *(log_entry_t *)array_push(&expected_log, sizeof(log_entry_t)) = entry;
}

static void log_expect(uint64_t addr, uint64_t alt_addr, int kid, int port, int write, int cause) {
  log_entry_t entry;

  memset(&entry, 0, sizeof(entry));
  entry.addr = addr;
  entry.alt_addr = alt_addr;
  entry.port = port;
  entry.write = write;
  entry.count = 1;
  entry.kid[0] = kid;
  entry.cause[0] = cause;
  log_expect_entry(&entry);
}

/* Failed line op whose key ID and cause may be one of several pairs */
static void log_expect_op(const line_op_t *op, uint64_t addr, int port, int write) {
  log_entry_t entry;

  memset(&entry, 0, sizeof(entry));
  entry.addr = addr;
  entry.alt_addr = addr;
  entry.port = port;
  entry.write = write;
  entry.count = op->log_count;
  memcpy(entry.kid, op->log_kid, sizeof(entry.kid));
  memcpy(entry.cause, op->log_cause, sizeof(entry.cause));
  log_expect_entry(&entry);
}

static void log_option(line_op_t *op, int kid, int cause) {
  for (int i = 0; i < op->log_count; i++)
    if (op->log_kid[i] == kid && op->log_cause[i] == cause) return;
  if (op->log_count == LOG_OPTIONS) return;
  op->log_kid[op->log_count] = kid;
  op->log_cause[op->log_count++] = cause;
}

static int pop_entry(unsigned long long addr, int kid, int port, int write, int rekey, int cause) {
  log_entry_t popped;

  step();
  memset(&popped, 0, sizeof(popped));
  popped.addr = addr;
  popped.alt_addr = addr;
  popped.kid[0] = kid;
  popped.port = port;
  popped.write = write;
  popped.rekey = rekey != 0;
  popped.cause[0] = cause;
  popped.count = 1;
  for (int i = 0; i < expected_log.count; i++) {
    if (log_matches((log_entry_t *)expected_log.items + i, &popped)) {
      array_remove(&expected_log, i, sizeof(log_entry_t));
      return 0;
    }
  }
  *(log_entry_t *)array_push(&unexplained_log, sizeof(log_entry_t)) = popped;
  return 0;
}

int model_err_entry(unsigned long long addr, int kid, int port, int write, int cause) {
  return pop_entry(addr, kid, port, write, 0, cause);
}

int model_err_entry_rekey(unsigned long long addr, int kid, int port, int write, int rekey, int cause) {
  return pop_entry(addr, kid, port, write, rekey, cause);
}

int model_err_outstanding(void) { return expected_log.count; }

void model_ds_stray(int write) {
  step();
  log_expect(0, 0, 0, 0, write ? 1 : 0, CAUSE_STRAY);
}

/* RE-KEY JOB */

static run_t *run_at(int index) { return (run_t *)runs.items + index; }

static run_t *current_run(void) { return job.run >= 0 ? run_at(job.run) : NULL; }

static uint64_t end_line(const job_t *state) { return state->base + state->count; }

static int in_region(const run_t *run, uint64_t line) { return line >= run->base && line - run->base < run->count; }

static int holds(const job_t *state, int kid) {
  return state->state != JOB_IDLE && (kid == state->src || kid == state->dst);
}

static job_line_t *job_line_of(const run_t *run, uint64_t line) {
  line_t *entry = find_line(line, 0);

  return entry && entry->job.run == run->serial ? &entry->job : NULL;
}

/* Job line of the running job that is in flight on the line */
static job_line_t *job_in_flight(const line_t *entry) {
  const run_t *run = current_run();

  if (!run || !entry || entry->job.run != run->serial || !entry->job.in_flight) return NULL;
  return (job_line_t *)&entry->job;
}

/* SERVED KEY IDS */

typedef struct {
  int kid;
  int remapped; /* served under the remap, so the key ID is checked against ALLOW at admission */
} served_t;

#define MAX_SERVED 8

static int add_served(served_t *list, int count, int kid, int remapped) {
  for (int i = 0; i < count; i++)
    if (list[i].kid == kid && list[i].remapped == remapped) return count;
  if (count == MAX_SERVED) return count;
  list[count].kid = kid;
  list[count].remapped = remapped;
  return count + 1;
}

/* Key IDs the remap of one job may serve a line with, for an admission in (lo, hi). A host line waits
   at admission while the job line of its line is in flight. A host line at PTR and the job line of that
   line may be admitted in either order, so SRC is served whenever the host admission can come first.
   One admitted ahead of the job line holds back the job's write, so it must reach the controller before
   that write. */
static int remap_options(const run_t *run, uint64_t line, uint64_t lo, uint64_t hi, uint64_t controller,
                         served_t *list, int count) {
  const job_line_t *record = job_line_of(run, line);
  uint64_t admit = record ? record->admit : NEVER;
  uint64_t top = hi < admit ? hi : admit;

  if (lo < top && (!controller || !record || controller < record->write))
    count = add_served(list, count, run->src, 1);

  if (record && record->end != NEVER && (lo > record->end ? lo : record->end) < hi)
    count = add_served(list, count, record->failed ? run->src : run->dst, 1);
  return count;
}

/* Key IDs that may serve a line of the request admitted after its handshake and before limit.
   controller is when the line reached the controller, 0 when it never did. */
static int served_options(const request_t *request, uint64_t line, uint64_t limit, uint64_t controller,
                          served_t *list) {
  uint64_t cursor = request->seq;
  int count = 0;

  for (int i = 0; i < runs.count; i++) {
    const run_t *run = run_at(i);
    uint64_t lo = run->start > request->seq ? run->start : request->seq;
    uint64_t hi = run->release < limit ? run->release : limit;

    if (run->start >= limit || run->release <= request->seq) continue;
    if (run->start > cursor) count = add_served(list, count, request->kid, 0);
    if (run->release > cursor) cursor = run->release;
    if (run->tentative || (request->kid != run->src && request->kid != run->dst) || !in_region(run, line))
      count = add_served(list, count, request->kid, 0);
    if ((request->kid == run->src || request->kid == run->dst) && in_region(run, line))
      count = remap_options(run, line, lo, hi, controller, list, count);
  }
  if (cursor < limit) count = add_served(list, count, request->kid, 0);
  return count;
}

/* Whether some job of the request's lifetime may remap the line */
static int remap_may_serve(const request_t *request, uint64_t line) {
  for (int i = 0; i < runs.count; i++) {
    const run_t *run = run_at(i);

    if (run->release > request->seq && (request->kid == run->src || request->kid == run->dst) &&
        in_region(run, line))
      return 1;
  }
  return 0;
}

static int request_may_remap(const request_t *request) {
  for (int i = 0; i < request->lines; i++)
    if (remap_may_serve(request, request->first_line + (uint64_t)i)) return 1;
  return 0;
}

/* Whether the key ID was inside and whether outside the port's ALLOW range at some time in (from, to) */
static void allow_options(int port, int kid, uint64_t from, uint64_t to, int *inside, int *outside) {
  const allow_t *history = (const allow_t *)allow_history[port].items;
  int count = allow_history[port].count;

  *inside = 0;
  *outside = 0;
  for (int i = 0; i < count; i++) {
    uint64_t until = i + 1 < count ? history[i + 1].seq : NEVER;

    if (until <= from || history[i].seq >= to) continue;
    if (kid >= history[i].lo && kid <= history[i].hi)
      *inside = 1;
    else
      *outside = 1;
  }
}

typedef struct {
  int version;
  int inside;  /* the served key ID may have been inside ALLOW at admission */
  int outside; /* or outside it, which fails the line with KID_RANGE */
} choice_t;

/* Key states that may serve a remapped line, base standing for the request's own key ID */
static int line_choices(const request_t *request, uint64_t line, int base, uint64_t limit, uint64_t controller,
                        choice_t *list) {
  served_t served[MAX_SERVED];
  int count = served_options(request, line, limit, controller, served);
  int choices = 0;

  for (int i = 0; i < count; i++) {
    int version = served[i].kid == request->kid ? base : kid_version[served[i].kid];
    int inside = 1;
    int outside = 0;
    int c;

    if (served[i].remapped) allow_options(request->port, served[i].kid, request->seq, limit, &inside, &outside);
    for (c = 0; c < choices && list[c].version != version; c++) continue;
    if (c == choices) {
      if (choices == MAX_CHOICES) continue;
      list[c].version = version;
      list[c].inside = 0;
      list[c].outside = 0;
      choices++;
    }
    list[c].inside |= inside;
    list[c].outside |= outside;
  }
  return choices;
}

/* JOB STATE */

static void job_defaults(job_t *state) {
  memset(state, 0, sizeof(*state));
  state->share = SHARE_RESET;
  state->run = -1;
}

/* Registers read the job as it was before the first event of the cycle, or as it is after the events
   passed so far, because a read's access phase and an event at the same edge are not ordered. */
static void job_touch(void) {
  if (view_valid && view_cycle == cycle) return;
  job_view = job;
  job_view_refused = job_refused;
  view_unsure = start_unsure;
  view_cycle = cycle;
  view_valid = 1;
}

/* The job ends once no job line is in flight. It is DONE when PTR is at the end and no line of this
   run failed, whether or not a STOP came after the last admission, and STOPPED otherwise. */
static void job_settle(void) {
  if (job.state != JOB_RUNNING || job.in_flight) return;
  if (job.ptr == end_line(&job) && !job.run_failed) {
    job.state = JOB_DONE;
    job.stopping = 0;
    count_rekey_end();
  } else if (job.stopping || job.run_failed) {
    job.state = JOB_STOPPED;
    job.stopping = 0;
    count_rekey_end();
  }
}

static void job_stop(void) { job.stopping = 1; }

static int contexts_of(uint32_t share) { return (int)((share >> 4) & 31); }

/* 0 when no key command on the key ID runs, 1 when one does, 2 when one may have ended unseen */
static int key_busy(int kid) {
  if (command.active && command.kid == kid) return command.committed ? 2 : 1;
  if (kid == 0 && !count_scrub_seen()) return 2;
  return 0;
}

static int kid_valid(int kid) { return version_at(kid_version[kid & (KIDS - 1)])->valid; }

/* Refusal code of a START in the order of the interface, with busy set when KEY_BUSY may also apply */
static int start_code(int *busy) {
  int src_busy = key_busy(job.src);
  int dst_busy = key_busy(job.dst);

  *busy = 0;
  if (job.state != JOB_IDLE) return REFUSE_NOT_IDLE;
  if (job.src == job.dst) return REFUSE_SAME_KID;
  if (src_busy == 1 || dst_busy == 1) return REFUSE_KEY_BUSY;
  *busy = src_busy || dst_busy;
  if (!kid_valid(job.src) || !kid_valid(job.dst)) return REFUSE_KID_INVALID;
  if (job.count == 0) return REFUSE_NO_LINES;
  if (job.base + job.count > LINE_TOP) return REFUSE_PAST_TOP;
  return 0;
}

static void refuse(job_t *state, int code) {
  state->refused = 1;
  state->code = code;
}

static void job_start(int busy) {
  run_t *run;

  if (busy) {
    job_refused = job;
    refuse(&job_refused, REFUSE_KEY_BUSY);
    start_unsure = 1;
  }
  job.refused = 0;
  job.code = 0;
  job.state = JOB_RUNNING;
  job.stopping = 0;
  job.error = 0;
  job.run_failed = 0;
  job.ptr = job.base;
  job.fail_valid = 0;
  job.fail_line = 0;
  job.holes = 0;
  job.written = 0;
  job.written_max = 0;
  job.in_flight = 0;

  run = (run_t *)array_push(&runs, sizeof(run_t));
  memset(run, 0, sizeof(*run));
  run->serial = ++run_serial;
  run->tentative = busy;
  run->start = now;
  run->release = NEVER;
  run->src = job.src;
  run->dst = job.dst;
  run->base = job.base;
  run->count = job.count;
  job.run = runs.count - 1;
}

/* REKEY_CTRL write, taken or refused in its access phase */
static void job_command(int data) {
  int bits = data & 15;
  int busy;
  int code;

  if (start_unsure) {
    fault("REKEY_CTRL written before REKEY_STATUS showed whether the START before it was refused with KEY_BUSY, "
          "which the model cannot follow");
    return;
  }
  job_touch();
  if (bits == 0 || (bits & (bits - 1))) {
    refuse(&job, REFUSE_BAD_CMD);
    return;
  }

  if (bits == CMD_START) {
    code = start_code(&busy);
    if (code && busy) {
      job_refused = job;
      refuse(&job_refused, REFUSE_KEY_BUSY);
      start_unsure = 1;
    }
    if (code)
      refuse(&job, code);
    else
      job_start(busy);
    return;
  }

  if (bits == CMD_STOP) {
    if (job.state != JOB_RUNNING) {
      refuse(&job, REFUSE_BAD_STATE);
      return;
    }
    job_stop();
  } else if (bits == CMD_RESUME) {
    if (job.state != JOB_STOPPED) {
      refuse(&job, REFUSE_BAD_STATE);
      return;
    }
    if (job.holes == HOLES_MAX) {
      refuse(&job, REFUSE_HOLES_FULL);
      return;
    }
    job.state = JOB_RUNNING;
    job.run_failed = 0;
  } else {
    if (job.state != JOB_DONE && job.state != JOB_STOPPED) {
      refuse(&job, REFUSE_BAD_STATE);
      return;
    }
    job.state = JOB_IDLE;
    job.holes = 0;
    if (current_run()) current_run()->release = now;
    job.run = -1;
  }
  job.refused = 0;
  job.code = 0;
  job_settle();
}

/* The START was taken after all, or refused with KEY_BUSY */
static void resolve_start(int taken) {
  if (!start_unsure) return;
  start_unsure = 0;
  if (taken) {
    if (current_run()) current_run()->tentative = 0;
    return;
  }
  if (current_run() && job.run == runs.count - 1) runs.count--;
  job = job_refused;
}

/* REGISTER VALUES */

/* Whether a read of a re-key register can return value with the job in the given state */
static int register_matches(const job_t *state, int addr, uint32_t value) {
  uint32_t status = (uint32_t)state->state | (uint32_t)state->stopping << 2 | (uint32_t)state->error << 3 |
                    (uint32_t)state->refused << 4 | (uint32_t)state->code << 8 | (uint32_t)state->holes << 16;
  int shown = state->hole_index < state->holes;
  uint64_t hole = shown ? state->hole[state->hole_index] : 0;
  uint64_t fail = state->fail_valid ? state->fail_line : 0;

  switch (addr) {
    case REG_REKEY_SRC: return value == (uint32_t)state->src;
    case REG_REKEY_DST: return value == (uint32_t)state->dst;
    case REG_REKEY_BASE_LO: return value == (uint32_t)state->base;
    case REG_REKEY_BASE_HI: return value == (uint32_t)(state->base >> 32);
    case REG_REKEY_LINES: return value == state->count;
    case REG_REKEY_SHARE: return value == state->share;
    case REG_REKEY_CTRL: return value == 0;
    case REG_REKEY_STATUS: return value == status;
    case REG_REKEY_PTR_LO: return value == (uint32_t)state->ptr;
    case REG_REKEY_PTR_HI: return value == (uint32_t)(state->ptr >> 32);
    case REG_REKEY_FAIL_LO: return value == (uint32_t)fail;
    case REG_REKEY_FAIL_HI: return value == (uint32_t)(fail >> 32);
    case REG_REKEY_HOLE_IDX: return value == (uint32_t)state->hole_index;
    case REG_REKEY_HOLE_LO: return value == (uint32_t)hole;
    case REG_REKEY_HOLE_HI: return value == ((uint32_t)(hole >> 32) | (uint32_t)shown << 31);
    case REG_REKEY_WRITTEN: return value >= state->written && value <= state->written_max;
    default: return 0;
  }
}

/* Value the primary state gives, for messages and quiet-point predictions */
static uint32_t register_value(const job_t *state, int addr) {
  switch (addr) {
    case REG_REKEY_SRC: return (uint32_t)state->src;
    case REG_REKEY_DST: return (uint32_t)state->dst;
    case REG_REKEY_BASE_LO: return (uint32_t)state->base;
    case REG_REKEY_BASE_HI: return (uint32_t)(state->base >> 32);
    case REG_REKEY_LINES: return state->count;
    case REG_REKEY_SHARE: return state->share;
    case REG_REKEY_STATUS:
      return (uint32_t)state->state | (uint32_t)state->stopping << 2 | (uint32_t)state->error << 3 |
             (uint32_t)state->refused << 4 | (uint32_t)state->code << 8 | (uint32_t)state->holes << 16;
    case REG_REKEY_PTR_LO: return (uint32_t)state->ptr;
    case REG_REKEY_PTR_HI: return (uint32_t)(state->ptr >> 32);
    case REG_REKEY_FAIL_LO: return state->fail_valid ? (uint32_t)state->fail_line : 0;
    case REG_REKEY_FAIL_HI: return state->fail_valid ? (uint32_t)(state->fail_line >> 32) : 0;
    case REG_REKEY_HOLE_IDX: return (uint32_t)state->hole_index;
    case REG_REKEY_HOLE_LO: return state->hole_index < state->holes ? (uint32_t)state->hole[state->hole_index] : 0;
    case REG_REKEY_HOLE_HI:
      return state->hole_index < state->holes ? (uint32_t)(state->hole[state->hole_index] >> 32) | 1u << 31 : 0;
    case REG_REKEY_WRITTEN: return state->written;
    default: return 0;
  }
}

/* CONTROL */

/* Every event advances the model's own clock, which orders handshakes against controller accesses */
static void step(void) {
  if (!started) model_reset();
  now++;
}

void model_reset(void) {
  started = 1;
  now++;
  for (int port = 0; port < PORTS; port++) {
    for (int channel = 0; channel < 2; channel++)
      for (int id = 0; id < IDS; id++) fifo_head[port][channel][id] = fifo_tail[port][channel][id] = -1;
    w_head[port] = w_tail[port] = -1;
    early_w[port].count = 0;
    kid_lo[port] = 0;
    kid_hi[port] = KIDS - 1;
  }
  requests.count = 0;
  free_slots.count = 0;

  if (versions.items) memset(versions.items, 0, (size_t)versions.capacity * sizeof(version_t));
  versions.count = 0;
  new_version(1, CIPHER_BYPASS);
  new_version(0, CIPHER_BYPASS);
  version_at(VERSION_BYPASS)->owner = 0;
  for (int kid = 0; kid < KIDS; kid++) kid_version[kid] = kid ? VERSION_INVALID : VERSION_BYPASS;

  memset(&command, 0, sizeof(command));
  memset(staged, 0, sizeof(staged));
  staged_mask = 0;

  for (int i = 0; i < lines.count; i++) {
    line_at(i)->read_count = 0;
    line_at(i)->source_count = 0;
  }
  for (int id = 0; id < DS_IDS; id++) ds_write_by_id[id].slot = -1;
  expected_log.count = 0;
  unexplained_log.count = 0;

  fwd_enable = 1;
  cg_enable = 1;
  fwd_history.count = 0;
  ((fwd_change_t *)array_push(&fwd_history, sizeof(fwd_change_t)))->enabled = 1;
  ((fwd_change_t *)fwd_history.items)->from = 0;
  for (int port = 0; port < PORTS; port++) {
    fwd_low[port] = fwd_high[port] = 0;
    fwd_known[port] = 1;
  }

  /* a reset ends the job and its remap */
  runs.count = 0;
  job_defaults(&job);
  job_defaults(&job_refused);
  start_unsure = 0;
  view_valid = 0;
  contexts_previous = contexts_of(SHARE_RESET);
  share_cycle = 0;
  for (int port = 0; port < PORTS; port++) {
    allow_t *allow;

    allow_history[port].count = 0;
    allow = (allow_t *)array_push(&allow_history[port], sizeof(allow_t));
    allow->seq = now;
    allow->lo = 0;
    allow->hi = KIDS - 1;
  }
}

void model_memory_clear(void) {
  for (int i = 0; i < lines.count; i++) {
    free(line_at(i)->reads);
    free(line_at(i)->sources);
  }
  lines.count = 0;
  for (int i = 0; i < line_table_size; i++) line_table[i] = -1;
}

void model_set_cycle(unsigned long long value) { cycle = value; }

int model_error_count(void) { return faults; }

int model_final_check(void) {
  int before = faults;

  for (int slot = 0; slot < requests.count; slot++) {
    const request_t *request = request_at(slot);
    if (request->open)
      fault("request %d (port %d %s id %d addr %010llx) has no complete response", request->number, request->port,
            request->write ? "write" : "read", request->id, (unsigned long long)request->addr);
  }
  for (int port = 0; port < PORTS; port++)
    if (early_w[port].count) fault("port %d: %d W beats never met an AW", port, early_w[port].count);
  for (int i = 0; i < lines.count; i++)
    if (job_in_flight(line_at(i)))
      fault("job line of line %09llx was admitted and never ended", (unsigned long long)line_at(i)->line);
  for (int i = 0; i < lines.count; i++) {
    const line_t *entry = line_at(i);
    for (int r = 0; r < entry->read_count; r++)
      if (read_class(&entry->reads[r]) == READ_FREE)
        fault("controller %s of line %09llx was used by no request",
            entry->reads[r].kind == KIND_RMW ? "merge fetch" : "read", (unsigned long long)entry->line);
  }
  for (int i = 0; i < unexplained_log.count; i++) {
    const log_entry_t *entry = (const log_entry_t *)unexplained_log.items + i;
    fault("error log entry addr %010llx kid %d port %d write %d rekey %d cause %d matches no failed line",
          (unsigned long long)entry->addr, entry->kid[0], entry->port, entry->write, entry->rekey, entry->cause[0]);
  }
  return faults - before;
}

/* KEY COMMANDS */

int model_key_data(int word, int value) {
  step();
  key_word_add((uint32_t)value);
  if (word < 0 || word >= KEY_WORDS) return 0;

  /* a command that has not switched yet is certainly busy */
  if (command.active && !command.committed) {
    fault("KEY_DATA%d write taken while a key command is busy, PSLVERR expected", word);
    return 1;
  }
  staged[word] = (uint32_t)value;
  staged_mask |= 1u << word;
  return 0;
}

/* Only requests handshaken from here on may take the new key. One handshaken earlier latched the old
   key, and it keeps it however late its lines are admitted. */
static void open_window(int version) {
  if (version_at(kid_version[command.kid])->retire == NEVER) version_at(kid_version[command.kid])->retire = now;
  command.version = version;
  command.window = 1;
}

int model_key_command(int op, int mode, int kid, int integrity) {
  int cipher = mode ? CIPHER_XTS256 : CIPHER_XTS128;
  int held;
  int before = faults;

  step();
  kid &= KIDS - 1;
  if (op < OP_PROGRAM || op > OP_ZEROIZE || kid == 0) {
    fault("KEY_CMD op %d kid %d was taken, PSLVERR expected", op, kid);
    return faults - before;
  }

  held = holds(&job, kid);
  if (start_unsure && held != holds(&job_refused, kid)) {
    fault("KEY_CMD for kid %d before REKEY_STATUS showed whether the START that would hold it was taken, "
          "which the model cannot follow", kid);
    return faults - before;
  }

  /* A zeroize cancels a random command that still waits for entropy. The zeroize of a key ID the job
     holds would not be taken, so it gets PSLVERR and the random command goes on. */
  if (command.active) {
    if (op == OP_ZEROIZE && command.op == OP_RANDOM && !command.committed &&
        command.entropy_taken < command.entropy_needed) {
      if (held) {
        fault("ZEROIZE of kid %d, which the re-key job holds, was taken while a RANDOM waits for entropy, "
              "PSLVERR expected", kid);
        return faults - before;
      }
      version_at(command.version)->dead = 1;
      command.op = OP_ZEROIZE;
      command.kid = kid;
      command.code = CODE_CANCELLED;
      command.committed = 0;
      open_window(new_version(0, CIPHER_BYPASS));
      version_at(command.version)->owner = kid;
      return 0;
    }
    /* once the switch was seen, the command may have ended without KEY_STS being read */
    if (!command.committed) {
      fault("KEY_CMD op %d kid %d was taken while a command is busy, PSLVERR expected", op, kid);
      return faults - before;
    }
  }

  memset(&command, 0, sizeof(command));
  command.taken = 1;
  command.active = 1;
  command.op = op;
  command.kid = kid;
  command.version = -1;

  /* a key command on a key ID the job holds is taken and refused */
  if (held) {
    command.code = CODE_REKEY_HELD;
    command.committed = 1;
    memset(staged, 0, sizeof(staged));
    staged_mask = 0;
    return 0;
  }

  /* A refused command stays busy for its check cycles and ends at the first KEY_STS read without BUSY.
     It is marked committed so that later commands and KEY_DATA writes are not expected to be refused. */
  if (op == OP_PROGRAM) {
    unsigned needed = cipher == CIPHER_XTS256 ? 0xffffu : 0x0f0fu;
    int bytes = key_bytes_for(cipher);
    int index;
    version_t *version;

    if ((staged_mask & needed) != needed) {
      command.code = CODE_WORDS_MISSING;
      command.committed = 1;
    } else {
      index = new_version(1, cipher);
      version = version_at(index);
      version->owner = kid;
      version->integrity = integrity != 0;
      for (int b = 0; b < bytes; b++) {
        version->k1[b] = (uint8_t)(staged[b / 4] >> (8 * (b % 4)));
        version->k2[b] = (uint8_t)(staged[8 + b / 4] >> (8 * (b % 4)));
      }
      if (memcmp(version->k1, version->k2, (size_t)bytes) == 0) {
        version->dead = 1;
        command.code = CODE_K1_EQ_K2;
        command.committed = 1;
      } else {
        expand_version(version);
        open_window(index);
      }
    }
  } else if (op == OP_RANDOM) {
    command.entropy_needed = cipher == CIPHER_XTS256 ? 4 : 2;
    open_window(new_version(1, cipher));
    version_at(command.version)->integrity = integrity != 0;
    version_at(command.version)->owner = kid;
  } else {
    open_window(new_version(0, CIPHER_BYPASS));
    version_at(command.version)->owner = kid;
  }

  /* KEY_DATA is cleared when the command ends, and no write to it is taken before that */
  memset(staged, 0, sizeof(staged));
  staged_mask = 0;
  return 0;
}

int model_entropy_word(const uint32_t *word) {
  uint8_t bytes[16];
  version_t *version;
  int before = faults;

  step();
  ime_sv_to_bytes(word, bytes, sizeof(bytes));
  key_bytes_add(bytes, sizeof(bytes));
  if (!command.active || command.op != OP_RANDOM || command.entropy_taken >= command.entropy_needed) {
    fault("entropy word taken with no random command waiting for it");
    return faults - before;
  }

  /* k1 low, k1 high, k2 low, k2 high for XTS-256; k1, k2 for XTS-128 */
  version = version_at(command.version);
  if (command.entropy_needed == 2)
    memcpy(command.entropy_taken == 0 ? version->k1 : version->k2, bytes, 16);
  else
    memcpy((command.entropy_taken < 2 ? version->k1 : version->k2) + 16 * (command.entropy_taken & 1), bytes, 16);
  command.entropy_taken++;

  if (command.entropy_taken == command.entropy_needed) {
    if (memcmp(version->k1, version->k2, (size_t)key_bytes_for(version->cipher)) == 0) {
      version->dead = 1;
      command.window = 0;
      command.code = CODE_K1_EQ_K2;
      command.committed = 1;
    } else {
      expand_version(version);
    }
  }
  return 0;
}

static int command_refused(void) { return command.version < 0 || version_at(command.version)->dead; }

int model_key_status(int value) {
  int busy = value & 1;
  int switched = (value >> 1) & 1;
  int done = (value >> 2) & 1;
  int error = (value >> 3) & 1;
  int code = (value >> 4) & 15;
  int kid = (value >> 16) & (KIDS - 1);
  int before = faults;

  step();
  int scrub_ended = !busy || count_scrub_seen();
  if (!command.taken) {
    /* BUSY alone until the scrub ends, then 0 */
    if (value != 0 && (value != 1 || scrub_ended))
      fault("KEY_STS %08x before any command, %s expected", (unsigned)value, scrub_ended ? "0" : "1 or 0");
    return faults - before;
  }
  if (kid != command.kid) fault("KEY_STS.KID %d, command was for kid %d", kid, command.kid);

  if (switched && !command.committed) {
    if (command_refused()) {
      fault("KEY_STS.SWITCHED set for a command that must be refused (code %d)", command.code);
    } else if (command.op == OP_RANDOM && command.entropy_taken < command.entropy_needed) {
      fault("KEY_STS.SWITCHED set after %d of %d entropy words", command.entropy_taken, command.entropy_needed);
    } else {
      kid_version[command.kid] = command.version;
      command.committed = 1;
      command.window = 0;
    }
  }

  if (busy) {
    if (!command.active) fault("KEY_STS.BUSY set after the command ended or was refused");
    if (done || error || code) fault("KEY_STS %08x: DONE, ERROR and CODE must be clear while BUSY", (unsigned)value);
    return faults - before;
  }

  if (!done) fault("KEY_STS %08x: neither BUSY nor DONE after a command", (unsigned)value);
  if (error != (command.code != CODE_NONE) || (code != command.code && (!command.alt_code || code != command.alt_code)))
    fault("KEY_STS %08x: ERROR %d CODE %d, expected CODE %d", (unsigned)value, error, code, command.code);
  if (!command_refused() && !switched) fault("KEY_STS %08x: command ended without SWITCHED", (unsigned)value);
  if (command_refused() && switched) fault("KEY_STS %08x: refused command shows SWITCHED", (unsigned)value);
  command.active = 0;
  return faults - before;
}

/* STATUS is {KEY_BUSY, SCRUB_DONE}, and KEY_BUSY reads 1 until the scrub ends */
int model_status(int value) {
  int done = value & 1;
  int busy = (value >> 1) & 1;
  int before = faults;

  step();
  if ((unsigned)value >> 2) fault("STATUS %08x: bits above KEY_BUSY set", (unsigned)value);
  if (!done) {
    if (count_scrub_seen()) fault("STATUS %08x: SCRUB_DONE clear after the scrub was seen to end", (unsigned)value);
    if (!busy) fault("STATUS %08x: KEY_BUSY clear during the scrub", (unsigned)value);
    return faults - before;
  }
  if (busy && !command.active) fault("STATUS %08x: KEY_BUSY set with no key command running", (unsigned)value);
  if (!busy && command.active && !command.committed)
    fault("STATUS %08x: KEY_BUSY clear before the key command switched", (unsigned)value);
  return faults - before;
}

void model_port_allow(int port, int lo, int hi) {
  allow_t *allow;

  step();
  if (port < 0 || port >= PORTS) return;
  kid_lo[port] = lo & (KIDS - 1);
  kid_hi[port] = hi & (KIDS - 1);
  allow = (allow_t *)array_push(&allow_history[port], sizeof(allow_t));
  allow->seq = now;
  allow->lo = kid_lo[port];
  allow->hi = kid_hi[port];
}

/* KEY_INFO read after KID was written: VALID, MODE and INTEGRITY of the key ID, either key in its window */
int model_key_info(int kid, int value) {
  int list[2];
  int count = 0;
  int before = faults;

  step();
  kid &= KIDS - 1;
  list[count++] = kid_version[kid];
  if (command.window && command.kid == kid && command.version >= 0 && !version_at(command.version)->dead)
    list[count++] = command.version;
  for (int i = 0; i < count; i++) {
    const version_t *version = version_at(list[i]);
    int expected = kid << 16;

    if (version->valid) {
      expected |= 1;
      expected |= (version->cipher == CIPHER_XTS256) << 4;
      expected |= (version->integrity && version->cipher != CIPHER_BYPASS) << 5;
    }
    if (value == expected) return 0;
  }
  fault("KEY_INFO %08x for kid %d matches no key state of the key ID", (unsigned)value, kid);
  return faults - before;
}

void model_key_fault(int kid, int side) {
  version_t *version = version_at(kid_version[kid & (KIDS - 1)]);

  step();
  if (side) {
    version->write_fault = 1;
    version->bank_faults |= WRITE_BANKS;
  } else {
    version->read_fault = 1;
    version->rmw_fault = 1;
    version->bank_faults |= READ_BANKS;
  }
}

void model_key_fault_bank(int kid, int bank) {
  version_t *version = version_at(kid_version[kid & (KIDS - 1)]);

  step();
  if (bank >= 0 && bank <= BANK_WMAC && !((version->bank_named >> bank) & 1)) {
    version->bank_faults |= 1u << bank;
    version->bank_named |= 1u << bank;
    version->fault_seq[bank] = now;
  }
  if (bank == BANK_WK2 || bank == BANK_WK1 || bank == BANK_WMAC) {
    version->write_fault = 1;
  } else {
    version->read_fault = 1;
    if (bank == BANK_RK1D || bank == BANK_RMAC) version->rmw_fault = 1;
  }
}

int model_leak_check(int value) {
  if (value == 0 || !key_word_known((uint32_t)value)) return 0;
  fault("register read returned key word %08x", (unsigned)value);
  return 1;
}

/* READ-AFTER-WRITE FORWARDING */

static int fwd_register_faults;

/* Register checks of forwarding are counted apart, so that a test can report them after its data checks */
static void fwd_register_fault(const char *format, ...) {
  va_list args;

  fwd_register_faults++;
  printf("ime_model: cycle %llu: FORWARDING REGISTER ", cycle);
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  printf("\n");
  fflush(stdout);
}

static uint64_t oldest_open_seq(void) {
  uint64_t oldest = now;

  for (int slot = 0; slot < requests.count; slot++)
    if (request_at(slot)->open && request_at(slot)->seq < oldest) oldest = request_at(slot)->seq;
  return oldest;
}

/* The whole line of a full-line write is known, so a read ordered behind the write may take it */
static void add_source(const request_t *request, int slot, uint64_t line, const uint8_t *plain) {
  line_t *entry = find_line(line, 1);
  uint64_t oldest = oldest_open_seq();
  fwd_source_t *source;
  int kept = 0;

  /* a source ended before every open request's handshake can serve none of them */
  for (int s = 0; s < entry->source_count; s++)
    if (entry->sources[s].done == NEVER || entry->sources[s].done > oldest) entry->sources[kept++] = entry->sources[s];
  entry->source_count = kept;
  if (entry->source_count == entry->source_capacity) {
    entry->source_capacity = entry->source_capacity ? 2 * entry->source_capacity : 2;
    entry->sources =
        (fwd_source_t *)realloc(entry->sources, (size_t)entry->source_capacity * sizeof(fwd_source_t));
  }
  source = &entry->sources[entry->source_count++];
  memset(source, 0, sizeof(*source));
  source->slot = slot;
  source->number = request->number;
  source->done = NEVER;
  source->version = -1;
  memcpy(source->plain, plain, IME_LINE_BYTES);
}

static fwd_source_t *source_of(uint64_t line, int number) {
  line_t *entry = find_line(line, 0);

  for (int s = entry ? entry->source_count - 1 : -1; s >= 0; s--)
    if (entry->sources[s].number == number) return &entry->sources[s];
  return NULL;
}

/* FWD_CTRL.ENABLE was set in some cycle from the read's handshake to now */
static int forward_enabled(const request_t *request) {
  const fwd_change_t *history = (const fwd_change_t *)fwd_history.items;

  for (int i = 0; i < fwd_history.count; i++) {
    unsigned long long until = i + 1 < fwd_history.count ? history[i + 1].from : ~0ull;

    if (history[i].enabled && until > request->hs_cycle && history[i].from <= cycle) return 1;
  }
  return 0;
}

/* The write may have been served with the key state and passed its key reads */
static int source_version_ok(const fwd_source_t *source, uint64_t line, int version) {
  const request_t *writer = request_at(source->slot);
  int list[MAX_CANDIDATES];
  int count;

  if (source->version >= 0) return source->version == version;
  if (!writer->open || writer->number != source->number || version_at(version)->write_fault) return 0;
  count = candidate_list(writer, list);
  for (int c = 0; c < count; c++) {
    choice_t choices[MAX_CHOICES];
    int choice_count;

    if (cause_under(writer, list[c]) != CAUSE_NONE) continue;
    if (!remap_may_serve(writer, line)) {
      if (list[c] == version) return 1;
      continue;
    }
    choice_count = line_choices(writer, line, list[c], now, 0, choices);
    for (int v = 0; v < choice_count; v++)
      if (choices[v].inside && choices[v].version == version) return 1;
  }
  return 0;
}

/* Newest write in flight at the read's handshake whose data the read may have been forwarded, or -1.
   The read is served with the key state, and its R-K2 word must be good. */
static int find_forward(const line_t *entry, const request_t *request, int version, const uint8_t *data) {
  if (!entry || !forward_enabled(request) || ((version_at(version)->bank_faults >> BANK_RK2) & 1)) return -1;
  for (int s = entry->source_count - 1; s >= 0; s--) {
    const fwd_source_t *source = &entry->sources[s];

    if (source->failed || source->done <= request->seq) continue;
    if (memcmp(source->plain, data, IME_LINE_BYTES) != 0) continue;
    if (source_version_ok(source, entry->line, version)) return s;
  }
  return -1;
}

static int read_mac_ok(const line_t *entry, const ds_read_t *read, const request_t *request, int version);

static int k1d_failed(int version, const ds_read_t *read);

/* A controller read lent to a read that may have been forwarded, taken back by a read that needs it, or
   one held by a failed read that could have taken back a lent read instead */
static int find_loaned(const line_t *entry, const request_t *request, int version, const uint8_t *data, int wanted) {
  uint8_t plain[IME_LINE_BYTES];

  for (int r = 0; entry && r < entry->read_count; r++) {
    const ds_read_t *read = &entry->reads[r];

    if (read_class(read) != wanted || read->seq <= request->seq || !read_mac_ok(entry, read, request, version) ||
        k1d_failed(version, read))
      continue;
    line_crypt(version, entry->line, read->data, plain, 1);
    if (memcmp(plain, data, IME_LINE_BYTES) == 0) return r;
  }
  return -1;
}

/* R-K2 went bad before the handshake, so a read that fails with KEY_UE failed at admission and made no
   controller read */
static int rk2_failed(int version, const request_t *request) {
  const version_t *state = version_at(version);

  return ((state->bank_named >> BANK_RK2) & 1) && state->fault_seq[BANK_RK2] < request->seq;
}

/* R-K2 is good, so a read that fails with KEY_UE has read the controller */
static int rk2_passed(int version) { return !((version_at(version)->bank_faults >> BANK_RK2) & 1); }

/* A bank read after the controller read may be bad: R-K1D, and R-MAC with integrity */
static int k1d_may_fail(int version) {
  unsigned banks = 1u << BANK_RK1D | (mac_checked(version) ? 1u << BANK_RMAC : 0u);

  return (version_at(version)->bank_faults & banks) != 0;
}

static int key_ue_possible(int version) { return !rk2_passed(version) || k1d_may_fail(version); }

/* R-K1D, or R-MAC with integrity, went bad before the controller read came back, so the lookup after it
   failed. A key command taken since may have moved the key to the shadow, which reads no bank. */
static int k1d_failed(int version, const ds_read_t *read) {
  const version_t *state = version_at(version);
  unsigned banks = 1u << BANK_RK1D | (mac_checked(version) ? 1u << BANK_RMAC : 0u);

  if (state->retire < now) return 0;
  for (int bank = BANK_RK2; bank <= BANK_WMAC; bank++)
    if ((banks >> bank & state->bank_named >> bank & 1) && state->fault_seq[bank] < read->seq) return 1;
  return 0;
}

/* Controller read of a read that failed after it, with no data to match: the earliest free one after the
   handshake. When a lent one is there too, the failed read may have used either, so the free one is held
   and a later read that needs it may swap. Without a free one the earliest lent one is taken back, and
   without either a held one is swapped. */
static int pick_after_read(const line_t *entry, const request_t *request, int take_back, int *hold, int *swap) {
  int found[3] = {-1, -1, -1};

  *hold = -1;
  *swap = 0;
  for (int r = 0; entry && r < entry->read_count; r++) {
    const ds_read_t *read = &entry->reads[r];

    if (read->kind != KIND_READ || read->seq <= request->seq || read->error) continue;
    if (found[read_class(read)] < 0) found[read_class(read)] = r;
  }
  if (found[READ_FREE] >= 0) {
    if (take_back) *hold = found[READ_LENT];
    return found[READ_FREE];
  }
  if (!take_back) return -1;
  *swap = found[READ_LENT] < 0 && found[READ_HELD] >= 0;
  return found[READ_LENT] >= 0 ? found[READ_LENT] : found[READ_HELD];
}

/* A port is credited with a forwarded read only when every loan the read could have taken back is of
   that port */
static void credit_take_back(const line_t *entry, uint64_t from, int r) {
  int port = entry->reads[r].loan_port;

  for (int e = 0; e < entry->read_count; e++)
    if (entry->reads[e].loaned && entry->reads[e].seq > from && entry->reads[e].loan_port != port) return;
  fwd_low[port]++;
}

/* Read r is used up. Reads held against it as the lent one belonged to their own failed reads. */
static void use_read(line_t *entry, int r) {
  uint64_t seq = entry->reads[r].seq;
  int lent = entry->reads[r].loaned;

  drop_reads(entry, r);
  for (int h = entry->read_count - 1; lent && h >= 0; h--)
    if (entry->reads[h].swap == seq) drop_reads(entry, h);
}

/* An earlier lent controller read after the handshake that is equal to read r in every field the
   checks use, or -1 */
static int earlier_equal_loan(const line_t *entry, const request_t *request, int r) {
  const ds_read_t *read = &entry->reads[r];

  for (int e = 0; e < r; e++) {
    const ds_read_t *lent = &entry->reads[e];

    if (lent->loaned && lent->seq > request->seq && lent->kind == read->kind && lent->error == read->error &&
        lent->mac == read->mac && memcmp(lent->data, read->data, IME_LINE_BYTES) == 0)
      return e;
  }
  return -1;
}

/* Lent and held controller reads that no open request can take any more. A lent read stays while a held
   one may still swap with it. */
static void prune_loans(line_t *entry) {
  uint64_t oldest = oldest_open_seq();

  for (int r = entry->read_count - 1; r >= 0; r--)
    if (read_class(&entry->reads[r]) == READ_HELD && entry->reads[r].seq <= oldest) drop_reads(entry, r);
  for (int r = entry->read_count - 1; r >= 0; r--) {
    int partner = 0;

    for (int h = 0; h < entry->read_count; h++) partner |= entry->reads[h].swap == entry->reads[r].seq;
    if (entry->reads[r].loaned && entry->reads[r].seq <= oldest && !partner) drop_reads(entry, r);
  }
}

/* A write of the line is in the engine or waits for its data, so a read of it may skip R-K1D and R-MAC */
int model_forward_possible(unsigned long long line, int count) {
  for (int i = 0; i < count; i++) {
    const line_t *entry = find_line(line + (uint64_t)i, 0);

    for (int s = 0; entry && s < entry->source_count; s++)
      if (entry->sources[s].done == NEVER) return 1;
    for (int slot = 0; slot < requests.count; slot++) {
      const request_t *other = request_at(slot);
      uint64_t index = line + (uint64_t)i - other->first_line;

      if (other->open && other->write && line + (uint64_t)i >= other->first_line && index < (uint64_t)other->lines &&
          other->op[index].state == LINE_WAIT)
        return 1;
    }
  }
  return 0;
}

/* The write has left the engine, by its controller B or by a failure before issue */
static void source_end(const request_t *request) {
  for (int i = 0; i < request->lines; i++) {
    fwd_source_t *source = source_of(request->first_line + (uint64_t)i, request->number);

    if (!source || source->done != NEVER) continue;
    source->done = now;
    source->failed = !source->at_controller;
    if (source->failed && source->forwarded)
      fault("write request %d of line %09llx failed before it was issued, and %d read(s) returned its data",
            request->number, (unsigned long long)(request->first_line + (uint64_t)i), source->forwarded);
  }
}

static int fwd_reads_open(int port) {
  for (int slot = 0; slot < requests.count; slot++)
    if (request_at(slot)->open && !request_at(slot)->write && request_at(slot)->port == port) return 1;
  return 0;
}

static uint32_t fwd_open_lines(int port) {
  uint32_t lines = 0;

  for (int slot = 0; slot < requests.count; slot++)
    if (request_at(slot)->open && !request_at(slot)->write && request_at(slot)->port == port)
      lines += (uint32_t)request_at(slot)->lines;
  return lines;
}

/* Taken writes of FWD_CTRL and PORTn_RD_FWD. A clear of ENABLE stops forwarding for reads ordered after
   the cycle that follows the access phase, and a set starts it from there, so either value may apply to
   a read ordered in that cycle. */
static void fwd_register_write(int addr, uint32_t data) {
  if (addr == REG_FWD_CTRL) {
    fwd_change_t *change;

    if ((int)(data & 1) == fwd_enable) return;
    fwd_enable = (int)(data & 1);
    change = (fwd_change_t *)array_push(&fwd_history, sizeof(fwd_change_t));
    change->from = cycle + (fwd_enable ? 1 : 2);
    change->enabled = fwd_enable;
    return;
  }
  fwd_low[addr == REG_PORT1_RD_FWD] = 0;
  fwd_high[addr == REG_PORT1_RD_FWD] = 0;
  fwd_known[addr == REG_PORT1_RD_FWD] = !fwd_reads_open(addr == REG_PORT1_RD_FWD);
}

static int fwd_register(int addr) {
  return addr == REG_FWD_CTRL || addr == REG_PORT0_RD_FWD || addr == REG_PORT1_RD_FWD;
}

static void fwd_register_read(int addr, uint32_t data, int slverr) {
  int port = addr == REG_PORT1_RD_FWD;

  if (slverr) {
    fwd_register_fault("read of register %03x returned PSLVERR", (unsigned)addr);
    return;
  }
  if (addr == REG_FWD_CTRL) {
    if (data != (uint32_t)fwd_enable)
      fwd_register_fault("FWD_CTRL read %08x, expected %08x", data, (unsigned)fwd_enable);
    return;
  }
  /* A forwarded line may be counted before its R beat is handshaken, by the cycle after the beat is
     presented at the latest, so every line of a read still open on the port may already be in the count. */
  if (fwd_known[port]) {
    uint32_t high = fwd_high[port] + fwd_open_lines(port);

    if (data < fwd_low[port] || data > high)
      fwd_register_fault("PORT%d_RD_FWD read %u, the model allows %u to %u", port, data, fwd_low[port], high);
  }
}

int model_fwd_faults(void) { return fwd_register_faults; }

int model_fwd_bounds(int port, int *low, int *high) {
  *low = (int)fwd_low[port & 1];
  *high = (int)fwd_high[port & 1];
  return fwd_known[port & 1];
}

/* W BEATS */

static void apply_w_beat(int slot, const uint8_t *data, uint64_t strb, int last) {
  request_t *request = request_at(slot);
  int beat = request->beats;

  if (last != (beat == request->len))
    fault("port %d W beat %d of request %d: WLAST %d, burst has %d beats", request->port, beat, request->number, last,
          request->len + 1);

  /* a partial coherent write is unsupported whatever else is wrong with it */
  if (request->port == 0 && strb != ~0ull) request->strobe_cause = CAUSE_UNSUPPORTED;

  /* the line is settled by its last beat: written whole, skipped, or merged */
  if (request->static_cause == CAUSE_NONE && beat_op(request, beat) >= 0) {
    line_op_t *op = &request->op[beat_op(request, beat)];
    uint64_t lanes = strb & beat_lanes(request, beat);

    for (int b = 0; b < IME_LINE_BYTES; b++)
      if ((lanes >> b) & 1) op->data[b] = data[b];
    op->mask |= lanes;
    op->w_seen++;
    if (op->w_seen == op->w_expected) {
      if (request->port == 0 || op->mask == FULL_MASK)
        op->state = LINE_PENDING;
      if (op->mask == FULL_MASK && request->strobe_cause == CAUSE_NONE)
        add_source(request, slot, request->first_line + (uint64_t)beat_op(request, beat), op->data);
      else if (op->mask == 0)
        op->state = LINE_NOOP;
      else
        op->state = LINE_RMW;
    }
  }

  request->beats++;
  if (request->beats == request->len + 1) {
    request->w_complete = 1;
    w_head[request->port] = request->w_next;
    if (w_head[request->port] < 0) w_tail[request->port] = -1;
  }
}

int model_w_beat(int port, const uint32_t *data, unsigned long long strb, int last) {
  w_beat_t *beat;
  int before = faults;

  step();
  if (w_head[port] >= 0) {
    uint8_t bytes[IME_LINE_BYTES];
    ime_sv_to_bytes(data, bytes, IME_LINE_BYTES);
    apply_w_beat(w_head[port], bytes, strb, last ? 1 : 0);
    return faults - before;
  }

  /* AXI lets W run ahead of its AW */
  beat = (w_beat_t *)array_push(&early_w[port], sizeof(w_beat_t));
  ime_sv_to_bytes(data, beat->data, IME_LINE_BYTES);
  beat->strb = strb;
  beat->last = last ? 1 : 0;
  return 0;
}

/* REQUEST HANDSHAKE */

int model_req_begin(int port, int write, int id, unsigned long long addr, int len, int size, int burst, int kid) {
  request_t *request;
  int slot;

  step();
  kid &= KIDS - 1;
  if (free_slots.count) {
    slot = ((int *)free_slots.items)[--free_slots.count];
  } else {
    array_push(&requests, sizeof(request_t));
    slot = requests.count - 1;
  }
  request = request_at(slot);
  memset(request, 0, sizeof(*request));
  request->open = 1;
  request->number = ++request_numbers;
  request->port = port;
  request->write = write ? 1 : 0;
  request->id = id & (IDS - 1);
  request->kid = kid;
  request->len = len;
  request->size = size & 7;
  request->addr = addr;
  request->first_line = addr >> 6;
  request->seq = now;
  request->hs_cycle = cycle;
  request->static_cause = static_cause(port, addr, len, size, burst, kid);
  if (request->static_cause == CAUSE_UNSUPPORTED) {
    request->lines = 1;
  } else {
    request->lines = (int)((beat_address(request, len) >> 6) - request->first_line) + 1;
    for (int beat = 0; beat <= len; beat++) request->op[beat_op(request, beat)].w_expected++;
  }
  request->pinned = -1;
  request->candidate[0] = kid_version[kid];
  request->candidates = 1;
  if (command.window && command.kid == kid) add_candidate(request, command.version);
  request->w_next = -1;
  fifo_push(slot);

  if (request->write) {
    if (w_tail[port] >= 0)
      request_at(w_tail[port])->w_next = slot;
    else
      w_head[port] = slot;
    w_tail[port] = slot;

    while (early_w[port].count && w_head[port] >= 0) {
      w_beat_t beat = *(w_beat_t *)early_w[port].items;
      array_remove(&early_w[port], 0, sizeof(w_beat_t));
      apply_w_beat(w_head[port], beat.data, beat.strb, beat.last);
    }
  }
  return request->number;
}

/* READ-MODIFY-WRITE FETCHES */

/* Oldest fetch of the line after the request's handshake, with or without an error */
static int find_fetch(const line_t *entry, const request_t *request, int want_error) {
  if (!entry) return -1;
  for (int r = 0; r < entry->read_count; r++) {
    const ds_read_t *read = &entry->reads[r];

    if (read->kind == KIND_RMW && read->seq > request->seq && read->error == (want_error != 0)) return r;
  }
  return -1;
}

/* Whether a controller read without error passes the MAC check of a key */
static int read_mac_ok(const line_t *entry, const ds_read_t *read, const request_t *request, int version) {
  return !mac_checked(version) || read->mac == mac_of(version, entry->line, version_kid(request, version), read->data);
}

/* Oldest fetch without a controller error that fails its MAC under the key */
static int find_fetch_mac_fail(const line_t *entry, const request_t *request, int version) {
  if (!entry || !mac_checked(version)) return -1;
  for (int r = 0; r < entry->read_count; r++) {
    const ds_read_t *read = &entry->reads[r];

    if (read->kind == KIND_RMW && read->seq > request->seq && !read->error &&
        !read_mac_ok(entry, read, request, version))
      return r;
  }
  return -1;
}

/* A merge that has not been written may still fail on its fetch, its MAC or its key */
static int rmw_may_fail(const request_t *request, int index, int version) {
  const line_t *entry = find_line(request->first_line + (uint64_t)index, 0);

  return find_fetch(entry, request, 1) >= 0 || find_fetch_mac_fail(entry, request, version) >= 0 ||
         version_at(version)->write_fault || version_at(version)->rmw_fault;
}

/* R BEATS */

typedef struct {
  int ok;
  int version; /* the request's own key state */
  int cause;   /* handshake or line cause on SLVERR */
  int record;  /* controller read used, or -1 */
  int source;  /* write in flight whose data the beat may carry, or -1 */
  int forward_sure; /* no controller read explains the beat, so it was forwarded */
  int reclaim;      /* the controller read was lent to a read that was forwarded after all */
  int hold;         /* lent read that the failed read may have taken back instead of record, or -1 */
  int swap;         /* record was held by a failed read, which took back its lent read after all */
  int handshake;
  line_op_t log; /* key ID and cause pairs of a remapped line's log entry */
} outcome_t;

static int data_is_zero(const uint8_t *data) {
  for (int b = 0; b < IME_LINE_BYTES; b++)
    if (data[b]) return 0;
  return 1;
}

/* Earliest controller read of the line after the handshake that explains the beat */
static int find_read(const line_t *entry, const request_t *request, int version, const uint8_t *data, int want_error,
                     int any) {
  uint8_t plain[IME_LINE_BYTES];

  if (!entry) return -1;
  for (int r = 0; r < entry->read_count; r++) {
    const ds_read_t *read = &entry->reads[r];

    if (read->kind != KIND_READ || read->seq <= request->seq || read_class(read) != READ_FREE) continue;
    if (any) return r;
    if (want_error) {
      if (read->error) return r;
      continue;
    }
    if (read->error || !read_mac_ok(entry, read, request, version) || k1d_failed(version, read)) continue;
    line_crypt(version, entry->line, read->data, plain, 1);
    if (memcmp(plain, data, IME_LINE_BYTES) == 0) return r;
  }
  return -1;
}

/* Earliest controller read of the line after the handshake that fails its MAC under the key, among the
   lent reads when lent is set and among the others when not */
static int find_read_mac_fail(const line_t *entry, const request_t *request, int version, int lent) {
  if (!entry || !mac_checked(version)) return -1;
  for (int r = 0; r < entry->read_count; r++) {
    const ds_read_t *read = &entry->reads[r];

    if (read->kind != KIND_READ || read->seq <= request->seq || read->error || read_class(read) != lent) continue;
    if (!read_mac_ok(entry, read, request, version)) return r;
  }
  return -1;
}

/* Message for an OKAY beat whose line decrypts right but fails its MAC */
static void describe_mac(const line_t *entry, const request_t *request, int version, const uint8_t *data) {
  uint8_t plain[IME_LINE_BYTES];

  if (!entry || !mac_checked(version) || faults > MAX_MESSAGES) return;
  for (int r = 0; r < entry->read_count; r++) {
    const ds_read_t *read = &entry->reads[r];

    if (read->kind != KIND_READ || read->seq <= request->seq || read->error) continue;
    line_crypt(version, entry->line, read->data, plain, 1);
    if (memcmp(plain, data, IME_LINE_BYTES) == 0)
      printf("ime_model:   the controller read of this line has RUSER %08x, the MAC of its ciphertext is %08x, "
             "so SLVERR with cause MAC is expected\n",
             read->mac, mac_of(version, entry->line, version_kid(request, version), read->data));
  }
}

/* Latest line the read could have seen, decrypted, for the message */
static void describe_expected(const request_t *request, int version, uint64_t line, uint8_t *expected) {
  const line_t *entry = find_line(line, 0);
  uint8_t stored[IME_LINE_BYTES];
  int record = -1;

  if (entry)
    for (int r = 0; r < entry->read_count; r++)
      if (entry->reads[r].kind == KIND_READ && !entry->reads[r].error && entry->reads[r].seq > request->seq)
        record = r;
  if (record >= 0)
    memcpy(stored, entry->reads[record].data, IME_LINE_BYTES);
  else
    stored_bytes(line, stored);
  line_crypt(version, line, stored, expected, 1);
}

/* First beat of a line the remap may serve: the key IDs that may serve it are judged at the time of
   each controller read, and a failure may carry any of them in its log entry. */
/* Earliest good controller read after the handshake of one class that a key state serving the remapped
   line at the read decrypts to the data */
static int remap_find_read(const request_t *request, int base, const line_t *entry, uint64_t line,
                           const uint8_t *data, int wanted) {
  choice_t choices[MAX_CHOICES];
  uint8_t plain[IME_LINE_BYTES];
  int count;

  for (int r = 0; entry && r < entry->read_count; r++) {
    const ds_read_t *read = &entry->reads[r];

    if (read->kind != KIND_READ || read->seq <= request->seq || read->error || read_class(read) != wanted) continue;
    count = line_choices(request, line, base, read->seq, read->seq, choices);
    for (int c = 0; c < count; c++) {
      if (!choices[c].inside || !read_mac_ok(entry, read, request, choices[c].version) ||
          k1d_failed(choices[c].version, read))
        continue;
      line_crypt(choices[c].version, line, read->data, plain, 1);
      if (memcmp(plain, data, IME_LINE_BYTES) == 0) return r;
    }
  }
  return -1;
}

static void remap_read(const request_t *request, int base, const line_t *entry, uint64_t line, const uint8_t *data,
                       int resp, outcome_t *outcome) {
  choice_t choices[MAX_CHOICES];
  int count;
  int lent_mac = -1;

  /* a controller read that a forward also explains is lent, as for a line served without the remap */
  if (resp == RESP_OKAY) {
    outcome->record = remap_find_read(request, base, entry, line, data, READ_FREE);
    count = line_choices(request, line, base, now, 0, choices);
    for (int c = 0; c < count && outcome->source < 0; c++)
      if (choices[c].inside) outcome->source = find_forward(entry, request, choices[c].version, data);
    outcome->forward_sure = outcome->record < 0 && outcome->source >= 0;
    if (outcome->record < 0 && outcome->source < 0) {
      outcome->record = remap_find_read(request, base, entry, line, data, READ_LENT);
      outcome->reclaim = outcome->record >= 0;
    }
    if (outcome->record < 0 && outcome->source < 0) {
      outcome->record = remap_find_read(request, base, entry, line, data, READ_HELD);
      outcome->swap = outcome->record >= 0;
    }
    outcome->ok = outcome->record >= 0 || outcome->source >= 0;
    return;
  }

  for (int r = 0; entry && r < entry->read_count; r++) {
    const ds_read_t *read = &entry->reads[r];

    if (read->kind != KIND_READ || read->seq <= request->seq || read_class(read) != READ_FREE || !read->error)
      continue;
    count = line_choices(request, line, base, read->seq, read->seq, choices);
    for (int c = 0; c < count; c++) {
      if (!choices[c].inside || rk2_failed(choices[c].version, request)) continue;
      log_option(&outcome->log, version_kid(request, choices[c].version), CAUSE_DS_RD);
      if (outcome->record < 0) outcome->record = r;
    }
  }

  /* precedence: controller error, bad key word, MAC, and a served key ID outside ALLOW never issues */
  count = line_choices(request, line, base, now, 0, choices);
  for (int c = 0; c < count; c++) {
    int version = choices[c].version;
    int hold;
    int swap;
    int record;

    if (!choices[c].inside || !version_at(version)->read_fault || !key_ue_possible(version)) continue;
    if (rk2_failed(version, request) || !k1d_may_fail(version)) {
      log_option(&outcome->log, version_kid(request, version), CAUSE_KEY_UE);
      continue;
    }
    record = pick_after_read(entry, request, rk2_passed(version), &hold, &swap);
    if (record < 0 && rk2_passed(version)) continue;
    log_option(&outcome->log, version_kid(request, version), CAUSE_KEY_UE);
    if (outcome->record < 0) {
      outcome->record = record;
      outcome->hold = hold;
      outcome->swap = swap;
    }
  }
  for (int r = 0; entry && r < entry->read_count; r++) {
    const ds_read_t *read = &entry->reads[r];
    choice_t at_read[MAX_CHOICES];
    int read_count;

    if (read->kind != KIND_READ || read->seq <= request->seq || read->error || read_class(read) != READ_FREE)
      continue;
    read_count = line_choices(request, line, base, read->seq, read->seq, at_read);
    for (int c = 0; c < read_count; c++) {
      if (!at_read[c].inside || read_mac_ok(entry, read, request, at_read[c].version)) continue;
      log_option(&outcome->log, version_kid(request, at_read[c].version), CAUSE_MAC);
      if (outcome->record < 0) outcome->record = r;
    }
  }

  /* A lent controller read that fails its MAC is always a possible cause, but it is taken back only when
     no free read explains the line. Otherwise the free one is held against it. */
  for (int r = 0; entry && r < entry->read_count; r++) {
    const ds_read_t *read = &entry->reads[r];
    choice_t at_read[MAX_CHOICES];
    int read_count;

    if (!read->loaned || read->seq <= request->seq || read->error) continue;
    read_count = line_choices(request, line, base, read->seq, read->seq, at_read);
    for (int c = 0; c < read_count; c++) {
      if (!at_read[c].inside || read_mac_ok(entry, read, request, at_read[c].version)) continue;
      log_option(&outcome->log, version_kid(request, at_read[c].version), CAUSE_MAC);
      if (lent_mac < 0) lent_mac = r;
    }
  }
  if (outcome->record < 0)
    outcome->record = lent_mac;
  else if (outcome->hold < 0 && !outcome->swap && !entry->reads[outcome->record].error &&
           !entry->reads[outcome->record].loaned)
    outcome->hold = lent_mac;

  /* a held read fails the line only when nothing else does */
  for (int r = 0; entry && outcome->record < 0 && !outcome->log.log_count && r < entry->read_count; r++) {
    const ds_read_t *read = &entry->reads[r];
    choice_t at_read[MAX_CHOICES];
    int read_count;

    if (read_class(read) != READ_HELD || read->seq <= request->seq) continue;
    read_count = line_choices(request, line, base, read->seq, read->seq, at_read);
    for (int c = 0; c < read_count; c++) {
      if (!at_read[c].inside || read_mac_ok(entry, read, request, at_read[c].version)) continue;
      log_option(&outcome->log, version_kid(request, at_read[c].version), CAUSE_MAC);
      outcome->record = r;
      outcome->swap = 1;
    }
  }
  outcome->reclaim = outcome->record >= 0 && entry->reads[outcome->record].loaned;

  for (int c = 0; c < count; c++)
    if (choices[c].outside) log_option(&outcome->log, version_kid(request, choices[c].version), CAUSE_KID_RANGE);
  if (outcome->log.log_count) {
    outcome->ok = 1;
    outcome->cause = outcome->log.log_cause[0];
  }
}

int model_r_check(int port, int id, const uint32_t *data_words, int resp, int last) {
  uint8_t data[IME_LINE_BYTES];
  uint8_t expected[IME_LINE_BYTES];
  outcome_t outcomes[MAX_CANDIDATES];
  int list[MAX_CANDIDATES];
  int count;
  int explained = 0;
  int chosen = -1;
  int slot;
  int beat;
  int index;
  uint64_t line;
  line_t *entry;
  request_t *request;
  line_op_t *op = NULL;
  int before = faults;

  step();
  ime_sv_to_bytes(data_words, data, IME_LINE_BYTES);
  slot = fifo_head[port][0][id & (IDS - 1)];
  if (slot < 0) {
    fault("port %d R beat id %d with no read outstanding", port, id);
    leak_scan("stray R beat", data, NULL);
    return faults - before;
  }
  request = request_at(slot);
  beat = request->beats;
  line = beat_address(request, beat) >> 6;
  index = beat_op(request, beat);
  if (index >= 0) op = &request->op[index];
  entry = find_line(line, 0);

  if (last != (beat == request->len))
    fault("port %d id %d R beat %d of request %d: RLAST %d, burst has %d beats", port, id, beat, request->number, last,
          request->len + 1);
  if (resp != RESP_OKAY && resp != RESP_SLVERR) fault("port %d id %d RRESP %d", port, id, resp);
  if (resp == RESP_SLVERR && !data_is_zero(data)) {
    fault("port %d id %d request %d: SLVERR beat %d carries data", port, id, request->number, beat);
    leak_scan("SLVERR beat", data, NULL);
  }

  /* a line is read once, and every later beat in it repeats the first */
  if (op && op->served) {
    if (resp != op->r_resp || memcmp(data, op->r_data, IME_LINE_BYTES) != 0) {
      fault("port %d id %d request %d (line %09llx) beat %d: resp %d differs from resp %d of the line's first beat", port,
            id, request->number, (unsigned long long)line, beat, resp, op->r_resp);
      print_line("got", data);
      print_line("first", op->r_data);
      leak_scan("R beat", data, op->r_data);
    }
    request->beats++;
    if (request->beats == request->len + 1) close_request(slot);
    return faults - before;
  }

  /* each remaining key gives one explanation at most */
  count = candidate_list(request, list);
  for (int c = 0; c < count; c++) {
    outcome_t *outcome = &outcomes[c];
    int cause = cause_under(request, list[c]);

    memset(outcome, 0, sizeof(*outcome));
    outcome->version = list[c];
    outcome->record = -1;
    outcome->source = -1;
    outcome->hold = -1;
    if (cause != CAUSE_NONE) {
      outcome->ok = resp == RESP_SLVERR;
      outcome->cause = cause;
      outcome->handshake = 1;
    } else if (op && remap_may_serve(request, line)) {
      remap_read(request, list[c], entry, line, data, resp, outcome);
    } else if (resp == RESP_OKAY) {
      outcome->record = find_read(entry, request, list[c], data, 0, 0);
      outcome->source = find_forward(entry, request, list[c], data);
      outcome->forward_sure = outcome->record < 0 && outcome->source >= 0;
      if (outcome->record < 0 && outcome->source < 0) {
        outcome->record = find_loaned(entry, request, list[c], data, READ_LENT);
        outcome->reclaim = outcome->record >= 0;
      }
      if (outcome->record < 0 && outcome->source < 0) {
        outcome->record = find_loaned(entry, request, list[c], data, READ_HELD);
        outcome->swap = outcome->record >= 0;
      }
      outcome->ok = outcome->record >= 0 || outcome->source >= 0;
    } else if (version_at(list[c])->read_fault && rk2_failed(list[c], request)) {
      /* a k2 error is found before the controller read, a k1 error after it */
      outcome->ok = 1;
      outcome->cause = CAUSE_KEY_UE;
    } else if ((outcome->record = find_read(entry, request, list[c], data, 1, 0)) >= 0) {
      outcome->ok = 1;
      outcome->cause = CAUSE_DS_RD;
    } else if (version_at(list[c])->read_fault && key_ue_possible(list[c]) && !k1d_may_fail(list[c])) {
      outcome->ok = 1;
      outcome->cause = CAUSE_KEY_UE;
    } else if (version_at(list[c])->read_fault && key_ue_possible(list[c])) {
      outcome->cause = CAUSE_KEY_UE;
      outcome->record = pick_after_read(entry, request, rk2_passed(list[c]), &outcome->hold, &outcome->swap);
      outcome->reclaim = outcome->record >= 0 && entry->reads[outcome->record].loaned;
      outcome->ok = outcome->record >= 0 || !rk2_passed(list[c]);
    } else if ((outcome->record = find_read_mac_fail(entry, request, list[c], READ_FREE)) >= 0) {
      outcome->ok = 1;
      outcome->cause = CAUSE_MAC;
      outcome->hold = find_read_mac_fail(entry, request, list[c], READ_LENT);
    } else if ((outcome->record = find_read_mac_fail(entry, request, list[c], READ_LENT)) >= 0) {
      outcome->ok = 1;
      outcome->cause = CAUSE_MAC;
      outcome->reclaim = 1;
    } else if ((outcome->record = find_read_mac_fail(entry, request, list[c], READ_HELD)) >= 0) {
      outcome->ok = 1;
      outcome->cause = CAUSE_MAC;
      outcome->swap = 1;
    }
    if (outcome->ok) {
      explained++;
      if (chosen < 0) chosen = c;
    }
  }

  if (chosen < 0) {
    if (resp == RESP_SLVERR) {
      fault("port %d id %d request %d (kid %d addr %010llx) beat %d: SLVERR with no cause", port, id, request->number,
            request->kid, (unsigned long long)request->addr, beat);
      for (int r = 0; entry && count && mac_checked(list[0]) && r < entry->read_count && faults <= MAX_MESSAGES; r++)
        if (entry->reads[r].kind == KIND_READ && entry->reads[r].seq > request->seq && !entry->reads[r].error)
          printf("ime_model:   controller read with RUSER %08x, the MAC of its ciphertext is %08x\n", entry->reads[r].mac,
                 mac_of(list[0], entry->line, version_kid(request, list[0]), entry->reads[r].data));
    } else if (count && cause_under(request, list[0]) != CAUSE_NONE) {
      fault("port %d id %d request %d (kid %d addr %010llx) beat %d: OKAY, expected SLVERR cause %d", port, id,
            request->number, request->kid, (unsigned long long)request->addr, beat, cause_under(request, list[0]));
      leak_scan("R beat", data, NULL);
    } else if (count) {
      int shown = list[0];
      int choice_count = 0;
      choice_t choices[MAX_CHOICES];

      /* a remapped line is shown under the first key state that may serve it */
      if (op && remap_may_serve(request, line)) {
        choice_count = line_choices(request, line, list[0], now, 0, choices);
        for (int c = choice_count - 1; c >= 0; c--)
          if (choices[c].inside) shown = choices[c].version;
      }
      describe_expected(request, shown, line, expected);
      fault("port %d id %d request %d (kid %d line %09llx) beat %d: data matches no allowed line", port, id,
            request->number, request->kid, (unsigned long long)line, beat);
      if (choice_count && faults <= MAX_MESSAGES)
        printf("ime_model:   the remap may serve the line with kid %d%s\n", version_kid(request, shown),
               choice_count > 1 ? " among others" : "");
      print_line("got", data);
      print_line("expected", expected);
      describe_mac(entry, request, shown, data);
      leak_scan("R beat", data, expected);
    } else {
      fault("port %d id %d request %d: no key left to explain the beat", port, id, request->number);
    }
  } else {
    const outcome_t *outcome = &outcomes[chosen];

    if (explained == 1) request->pinned = outcome->version;
    if (outcome->reclaim) credit_take_back(entry, request->seq, outcome->record);

    /* a controller read that a forward also explains is lent, not used up */
    if (outcome->record >= 0 && outcome->source >= 0) {
      entry->reads[outcome->record].loaned = 1;
      entry->reads[outcome->record].loan_port = port;
    } else if (outcome->swap) {
      uint64_t partner = entry->reads[outcome->record].swap;
      uint64_t from = entry->reads[outcome->record].swap_from;
      int lent;

      drop_reads(entry, outcome->record);
      lent = read_index(entry, partner);
      if (lent >= 0 && entry->reads[lent].loaned) {
        credit_take_back(entry, from, lent);
        use_read(entry, lent);
      }
    } else if (outcome->record >= 0) {
      int lent = outcome->reclaim ? -1 : earlier_equal_loan(entry, request, outcome->record);

      /* the earlier of two equal reads is used up and the loan moves to the later one, which every
         request that could take the earlier one can also take */
      if (lent >= 0) {
        entry->reads[outcome->record].loaned = 1;
        entry->reads[outcome->record].loan_port = entry->reads[lent].loan_port;
        for (int h = 0; h < entry->read_count; h++)
          if (entry->reads[h].swap == entry->reads[lent].seq) entry->reads[h].swap = entry->reads[outcome->record].seq;
        drop_reads(entry, lent);
      } else if (outcome->hold >= 0) {
        entry->reads[outcome->record].swap = entry->reads[outcome->hold].seq;
        entry->reads[outcome->record].swap_from = request->seq;
      } else {
        use_read(entry, outcome->record);
      }
    }
    if (outcome->source >= 0) {
      fwd_high[port]++;
      if (outcome->forward_sure) {
        fwd_low[port]++;
        entry->sources[outcome->source].forwarded++;
      }
    }
    if (entry) prune_loans(entry);
    if (outcome->handshake) {
      request->handshake_cause = outcome->cause;
    } else if (op) {
      op->state = outcome->cause ? LINE_FAILED : LINE_DONE;
      op->cause = outcome->cause;
      op->log_count = outcome->log.log_count;
      memcpy(op->log_kid, outcome->log.log_kid, sizeof(op->log_kid));
      memcpy(op->log_cause, outcome->log.log_cause, sizeof(op->log_cause));
    }
  }
  if (op) {
    op->served = 1;
    op->r_resp = resp;
    memcpy(op->r_data, data, IME_LINE_BYTES);
  }

  request->beats++;
  if (request->beats == request->len + 1) close_request(slot);
  return faults - before;
}

/* B RESPONSES */

/* Ways a remapped write line that never reached the controller, or a merge not written, may have failed */
static void remap_write_failures(const request_t *request, int index, int base, line_op_t *log, int *record) {
  choice_t choices[MAX_CHOICES];
  const line_op_t *op = &request->op[index];
  uint64_t line = request->first_line + (uint64_t)index;
  const line_t *entry = find_line(line, 0);
  int count = line_choices(request, line, base, now, 0, choices);

  *record = -1;
  for (int c = 0; c < count; c++) {
    int version = choices[c].version;
    int kid = version_kid(request, version);

    if (choices[c].inside && op->state == LINE_RMW) {
      int fetch = find_fetch(entry, request, 1);

      if (fetch >= 0) {
        log_option(log, kid, CAUSE_RMW_FETCH);
      } else if (version_at(version)->write_fault || version_at(version)->rmw_fault) {
        log_option(log, kid, CAUSE_KEY_UE);
        fetch = find_fetch(entry, request, 0);
      } else if ((fetch = find_fetch_mac_fail(entry, request, version)) >= 0) {
        log_option(log, kid, CAUSE_MAC);
      }
      if (*record < 0) *record = fetch;
    } else if (choices[c].inside && version_at(version)->write_fault) {
      log_option(log, kid, CAUSE_KEY_UE);
    }
    if (choices[c].outside) log_option(log, kid, CAUSE_KID_RANGE);
  }
}

/* An empty line of a remapped write reads no bank, but it fails with KID_RANGE where its served key ID is
   outside ALLOW at admission. Returns whether some choice of the served key leaves it to succeed. */
static int remap_empty_failures(const request_t *request, int index, int base, line_op_t *log) {
  choice_t choices[MAX_CHOICES];
  int count = line_choices(request, request->first_line + (uint64_t)index, base, now, 0, choices);
  int may_pass = 0;

  for (int c = 0; c < count; c++) {
    if (choices[c].outside) log_option(log, version_kid(request, choices[c].version), CAUSE_KID_RANGE);
    if (choices[c].inside) may_pass = 1;
  }
  return may_pass;
}

int model_b_check(int port, int id, int resp) {
  int list[MAX_CANDIDATES];
  int ok[MAX_CANDIDATES];
  int failed_of[MAX_CANDIDATES];
  int count;
  int chosen = -1;
  int explained = 0;
  int slot;
  request_t *request;
  int before = faults;

  step();
  slot = fifo_head[port][1][id & (IDS - 1)];
  if (slot < 0) {
    fault("port %d B id %d with no write outstanding", port, id);
    return faults - before;
  }
  request = request_at(slot);
  if (!request->w_complete) fault("port %d id %d request %d: B before its last W beat", port, id, request->number);
  for (int i = 0; i < request->lines; i++) {
    const line_op_t *op = &request->op[i];
    if ((op->state == LINE_DONE || op->cause == CAUSE_DS_WR) && !op->ds_b)
      fault("port %d id %d request %d: B before the controller B of line %d", port, id, request->number, i);
  }

  /* a failed handshake writes nothing, otherwise every line is written, skipped or failed */
  count = candidate_list(request, list);
  for (int c = 0; c < count; c++) {
    int failed = 0;
    int empty_may_fail = 0;
    int consistent = 1;

    if (cause_under(request, list[c]) != CAUSE_NONE) {
      for (int i = 0; i < request->lines; i++)
        if (request->op[i].state == LINE_DONE) consistent = 0;
      failed = 1;
    } else {
      for (int i = 0; i < request->lines; i++) {
        int state = request->op[i].state;

        if (state == LINE_FAILED) failed = 1;
        if (state == LINE_NOOP && remap_may_serve(request, request->first_line + (uint64_t)i)) {
          line_op_t log;

          memset(&log, 0, sizeof(log));
          if (!remap_empty_failures(request, i, list[c], &log))
            failed = 1;
          else if (log.log_count)
            empty_may_fail = 1;
          continue;
        }
        if ((state == LINE_PENDING || state == LINE_WAIT || state == LINE_RMW) &&
            remap_may_serve(request, request->first_line + (uint64_t)i)) {
          line_op_t log;
          int record;

          memset(&log, 0, sizeof(log));
          remap_write_failures(request, i, list[c], &log, &record);
          if (log.log_count)
            failed = 1;
          else
            consistent = 0;
          continue;
        }
        if (state == LINE_PENDING || state == LINE_WAIT) {
          if (version_at(list[c])->write_fault)
            failed = 1;
          else
            consistent = 0;
        }
        if (state == LINE_RMW) {
          if (rmw_may_fail(request, i, list[c]))
            failed = 1;
          else
            consistent = 0;
        }
      }
    }
    ok[c] = consistent && (resp == (failed ? RESP_SLVERR : RESP_OKAY) || (resp == RESP_SLVERR && empty_may_fail));
    failed_of[c] = failed;
    if (ok[c]) {
      explained++;
      if (chosen < 0) chosen = c;
    }
  }

  if (chosen < 0) {
    fault("port %d id %d request %d (kid %d addr %010llx, %d beats) BRESP %d not allowed", port, id, request->number,
          request->kid, (unsigned long long)request->addr, request->len + 1, resp);
    for (int i = 0; i < request->lines && faults <= MAX_MESSAGES; i++)
      printf("ime_model:   line %d state %d cause %d\n", i, request->op[i].state, request->op[i].cause);
  } else {
    int cause = cause_under(request, list[chosen]);

    if (explained == 1) request->pinned = list[chosen];
    if (cause != CAUSE_NONE) {
      request->handshake_cause = cause;
    } else {
      for (int i = 0; i < request->lines; i++) {
        line_op_t *op = &request->op[i];
        line_t *entry = find_line(request->first_line + (uint64_t)i, 0);
        int record;

        /* An empty line that may also have passed failed only where no other line explains the SLVERR */
        if (op->state == LINE_NOOP && remap_may_serve(request, request->first_line + (uint64_t)i)) {
          line_op_t log;

          memset(&log, 0, sizeof(log));
          if (!remap_empty_failures(request, i, list[chosen], &log) ||
              (log.log_count && resp == RESP_SLVERR && !failed_of[chosen])) {
            op->log_count = 0;
            remap_empty_failures(request, i, list[chosen], op);
            op->state = LINE_FAILED;
            op->cause = CAUSE_KID_RANGE;
          }
        } else if ((op->state == LINE_PENDING || op->state == LINE_WAIT || op->state == LINE_RMW) &&
                   remap_may_serve(request, request->first_line + (uint64_t)i)) {
          op->log_count = 0;
          remap_write_failures(request, i, list[chosen], op, &record);
          op->state = LINE_FAILED;
          op->cause = op->log_cause[0];
          if (record >= 0) drop_reads(entry, record);
        } else if (op->state == LINE_PENDING || op->state == LINE_WAIT) {
          op->state = LINE_FAILED;
          op->cause = CAUSE_KEY_UE;
        } else if (op->state == LINE_RMW) {
          /* a failed fetch explains the failure, else the key did, perhaps after its fetch */
          /* precedence: controller error, bad key word, MAC */
          op->state = LINE_FAILED;
          record = find_fetch(entry, request, 1);
          op->cause = record >= 0 ? CAUSE_RMW_FETCH : CAUSE_KEY_UE;
          if (record < 0 && !version_at(list[chosen])->rmw_fault &&
              (record = find_fetch_mac_fail(entry, request, list[chosen])) >= 0)
            op->cause = CAUSE_MAC;
          if (record < 0) record = find_fetch(entry, request, 0);
          if (record >= 0) drop_reads(entry, record);
        }
      }
    }
  }
  source_end(request);
  close_request(slot);
  return faults - before;
}

/* CONTROLLER */

void model_initial_line(unsigned long long addr, uint32_t *data) {
  uint8_t bytes[IME_LINE_BYTES];

  initial_bytes(addr >> 6, bytes);
  ime_bytes_to_sv(bytes, data, IME_LINE_BYTES);
}

int model_initial_mac(unsigned long long addr) { return (int)initial_mac(addr >> 6); }

/* The controller model changed what it holds for a line (a tamper command of the test) */
void model_ds_store(unsigned long long addr, const uint32_t *data_words, int mac) {
  line_t *entry;

  step();
  entry = find_line(addr >> 6, 1);
  ime_sv_to_bytes(data_words, entry->data, IME_LINE_BYTES);
  entry->mac = (uint32_t)mac;
  entry->stored = 1;
  entry->writer = -1;
  entry->by_job = 0;
  entry->plain_known = 0;
}

/* WUSER the engine sends with a line of the key ID as the current key has it, 0 without integrity */
int model_line_mac(int kid, unsigned long long addr, const uint32_t *data_words) {
  uint8_t bytes[IME_LINE_BYTES];

  ime_sv_to_bytes(data_words, bytes, IME_LINE_BYTES);
  return (int)mac_of(kid_version[kid & (KIDS - 1)], addr >> 6, kid & (KIDS - 1), bytes);
}

int model_ds_read(int id, unsigned long long addr, const uint32_t *data_words, int resp, int ruser) {
  int kind = (id >> DS_TAG_W) & 3;
  uint64_t line = addr >> 6;
  uint8_t data[IME_LINE_BYTES];
  uint8_t stored[IME_LINE_BYTES];
  line_t *entry;
  ds_read_t *read;
  int waiting = 0;
  int unmatched = 0;
  int before = faults;

  step();
  ime_sv_to_bytes(data_words, data, IME_LINE_BYTES);
  if (addr & 63) fault("controller read address %010llx is not line aligned", addr);
  if (kind != KIND_READ && kind != KIND_RMW) fault("controller read with ID %03x, kind %d, at %010llx", id, kind, addr);
  stored_bytes(line, stored);
  if (resp == RESP_OKAY && memcmp(stored, data, IME_LINE_BYTES) != 0)
    fault("controller returned line %09llx other than the one it stored", (unsigned long long)line);
  if (resp == RESP_OKAY && stored_mac(line) != (uint32_t)ruser)
    fault("controller returned RUSER %08x with line %09llx, it stored %08x", (unsigned)ruser,
          (unsigned long long)line, stored_mac(line));

  entry = find_line(line, 1);
  if (entry->read_count == entry->read_capacity) {
    entry->read_capacity = entry->read_capacity ? 2 * entry->read_capacity : 4;
    entry->reads = (ds_read_t *)realloc(entry->reads, (size_t)entry->read_capacity * sizeof(ds_read_t));
  }
  read = &entry->reads[entry->read_count++];
  read->seq = now;
  read->kind = kind;
  read->error = resp != RESP_OKAY;
  read->loaned = 0;
  read->swap = 0;
  read->swap_from = 0;
  read->mac = (uint32_t)ruser;
  memcpy(read->data, data, IME_LINE_BYTES);

  /* every controller read must belong to a read of the line, or a merge into it, that can still issue */
  for (int slot = 0; slot < requests.count; slot++) {
    const request_t *request = request_at(slot);
    uint64_t index = line - request->first_line;
    const line_op_t *op;

    if (!request->open || request->write != (kind == KIND_RMW) || line < request->first_line ||
        index >= (uint64_t)request->lines || request->static_cause != CAUSE_NONE)
      continue;
    op = &request->op[index];
    if (kind == KIND_RMW ? (op->state == LINE_WAIT || op->state == LINE_RMW) : !op->served) waiting += may_issue(request);
  }
  if (kind == KIND_RMW && job_in_flight(entry) && entry->job.write == NEVER) waiting++;
  for (int r = 0; r < entry->read_count; r++)
    if (entry->reads[r].kind == kind && read_class(&entry->reads[r]) == READ_FREE) unmatched++;
  if (unmatched > waiting)
    fault("controller %s of line %09llx: %d at the controller, %d requests may issue one",
          kind == KIND_RMW ? "merge fetch" : "read", (unsigned long long)line, unmatched, waiting);
  return faults - before;
}

/* An older write of the same port on the same line must reach the controller first. A merge is
   ordered only against the same AXI ID, because between IDs either order is allowed. */
static int older_pending(const request_t *request, uint64_t line) {
  int merge = request->op[line - request->first_line].state == LINE_RMW;

  for (int slot = 0; slot < requests.count; slot++) {
    const request_t *other = request_at(slot);
    uint64_t index = line - other->first_line;
    int state;

    if (!other->open || !other->write || other == request || other->port != request->port) continue;
    if (other->seq >= request->seq || line < other->first_line || index >= (uint64_t)other->lines) continue;
    state = other->op[index].state;
    if (state != LINE_PENDING && state != LINE_RMW) continue;
    if ((merge || state == LINE_RMW) && other->id != request->id) continue;
    if (may_fail_silently(other)) continue;
    if (state == LINE_RMW) {
      int list[MAX_CANDIDATES];
      int count = candidate_list(other, list);
      int can_fail = 0;

      for (int c = 0; c < count; c++) can_fail |= rmw_may_fail(other, (int)index, list[c]);
      if (can_fail) continue;
    }
    return other->number;
  }
  return 0;
}

/* Merge of a partial line: the fetched ciphertext decrypted under the request's key, strobed bytes replaced */
static void merge_line(int version, uint64_t line, const uint8_t *fetched, const line_op_t *op, uint8_t *plain) {
  line_crypt(version, line, fetched, plain, 1);
  for (int b = 0; b < IME_LINE_BYTES; b++)
    if ((op->mask >> b) & 1) plain[b] = op->data[b];
}

/* A merge write of a line with a job line in flight may be the job's: the line's fetch decrypted under
   SRC and encrypted under DST, with DST's MAC. Returns 1 when the write was the job's. */
static int job_write(int id, line_t *entry, const uint8_t *data, int resp, uint32_t wuser) {
  job_line_t *record = job_in_flight(entry);
  const run_t *run = current_run();
  uint8_t plain[IME_LINE_BYTES];
  uint8_t expected[IME_LINE_BYTES];
  uint8_t stored[IME_LINE_BYTES];
  int src_version;
  int dst_version;
  const version_t *version;

  if (!record || record->write != NEVER) return 0;
  src_version = kid_version[run->src];
  dst_version = kid_version[run->dst];
  for (int r = 0; r < entry->read_count; r++) {
    const ds_read_t *read = &entry->reads[r];

    if (read->kind != KIND_RMW || read->error || read->seq <= record->admit) continue;
    if (mac_checked(src_version) && read->mac != mac_of(src_version, entry->line, run->src, read->data)) continue;
    line_crypt(src_version, entry->line, read->data, plain, 1);
    line_crypt(dst_version, entry->line, plain, expected, 0);
    if (memcmp(expected, data, IME_LINE_BYTES) != 0) continue;
    if (mac_of(dst_version, entry->line, run->dst, data) != wuser) {
      fault("job write of line %09llx: ciphertext as expected under DST %d, WUSER %08x, expected %08x",
            (unsigned long long)entry->line, run->dst, (unsigned)wuser,
            mac_of(dst_version, entry->line, run->dst, data));
      return 1;
    }

    /* a fetch from before a later write of the line would undo that write */
    stored_bytes(entry->line, stored);
    if (memcmp(stored, read->data, IME_LINE_BYTES) != 0) {
      fault("job line of line %09llx was fetched before a later write of the line, which its write undoes",
            (unsigned long long)entry->line);
      print_line("fetched", read->data);
      print_line("stored", stored);
    }

    version = version_at(dst_version);
    if (version->cipher != CIPHER_BYPASS) {
      if (!ime_ossl_xts_encrypt_line(version->k1, version->k2, nk_for(version->cipher), entry->line, plain, expected))
        fault("OpenSSL refused the key of DST %d", run->dst);
      else if (memcmp(expected, data, IME_LINE_BYTES) != 0)
        fault("line %09llx: OpenSSL ciphertext differs from the model's", (unsigned long long)entry->line);
    }

    drop_reads(entry, r);
    job_touch();
    record->write = now;
    record->write_error = resp != RESP_OKAY;
    if (resp == RESP_OKAY) job.written_max++;
    if (resp == RESP_OKAY) {
      memcpy(entry->data, data, IME_LINE_BYTES);
      entry->mac = wuser;
      entry->stored = 1;
      entry->writer = dst_version;
      entry->by_job = 1;
      entry->plain_known = 1;
      memcpy(entry->plain, plain, IME_LINE_BYTES);
    }
    ds_write_by_id[id].slot = -2;
    ds_write_by_id[id].number = 0;
    ds_write_by_id[id].beat = 0;
    ds_write_by_id[id].line = entry->line;
    return 1;
  }
  return 0;
}

/* Ciphertext the job line would write from the line as stored, for a message */
static void describe_job_write(const line_t *entry) {
  const run_t *run = current_run();
  uint8_t stored[IME_LINE_BYTES];
  uint8_t plain[IME_LINE_BYTES];
  uint8_t expected[IME_LINE_BYTES];

  if (!job_in_flight(entry) || faults > MAX_MESSAGES) return;
  stored_bytes(entry->line, stored);
  line_crypt(kid_version[run->src], entry->line, stored, plain, 1);
  line_crypt(kid_version[run->dst], entry->line, plain, expected, 0);
  printf("ime_model:   a job line is in flight on the line, SRC %d DST %d\n", run->src, run->dst);
  print_line("job", expected);
  if (mac_checked(kid_version[run->src]) &&
      stored_mac(entry->line) != mac_of(kid_version[run->src], entry->line, run->src, stored))
    printf("ime_model:   the stored line fails its MAC under SRC, so the job line must fail with cause MAC\n");
}

int model_ds_write(int id, unsigned long long addr, const uint32_t *data_words, int resp, int wuser) {
  int kind = (id >> DS_TAG_W) & 3;
  uint64_t line = addr >> 6;
  uint8_t data[IME_LINE_BYTES];
  uint8_t plain[IME_LINE_BYTES];
  uint8_t expected[IME_LINE_BYTES];
  uint8_t match_plain[IME_LINE_BYTES];
  uint8_t stored[IME_LINE_BYTES];
  int want_state = kind == KIND_RMW ? LINE_RMW : LINE_PENDING;
  int match_slot = -1;
  int match_base = -1;
  int match_version = -1;
  int match_record = -1;
  int match_in_order = 0;
  int pending = 0;
  int mac_mismatches = 0;
  uint32_t wanted_mac = 0;
  line_t *entry;
  request_t *request;
  line_op_t *op;
  version_t *version;
  int before = faults;

  step();
  ime_sv_to_bytes(data_words, data, IME_LINE_BYTES);
  if (addr & 63) fault("controller write address %010llx is not line aligned", addr);
  id &= DS_IDS - 1;
  if (kind != KIND_WRITE && kind != KIND_RMW) fault("controller write with ID %03x, kind %d, at %010llx", id, kind, addr);
  if (ds_write_by_id[id].slot != -1) fault("controller write ID %03x used again before its B", id);
  entry = find_line(line, 0);
  if (kind == KIND_RMW && job_write(id, entry, data, resp, (uint32_t)wuser)) return faults - before;

  /* the oldest pending write of the line whose ciphertext this is, in port order if possible; a merge
     may have been built on any of its line's fetches */
  for (int slot = 0; slot < requests.count; slot++) {
    request_t *candidate = request_at(slot);
    int list[MAX_CANDIDATES];
    int count;
    uint64_t index = line - candidate->first_line;

    if (!candidate->open || !candidate->write || line < candidate->first_line ||
        index >= (uint64_t)candidate->lines || candidate->op[index].state != want_state)
      continue;
    pending++;
    count = candidate_list(candidate, list);
    for (int c = 0; c < count; c++) {
      int records = kind == KIND_RMW && entry ? entry->read_count : 1;

      if (cause_under(candidate, list[c]) != CAUSE_NONE) continue;
      for (int r = 0; r < records; r++) {
        const ds_read_t *read = kind == KIND_RMW ? &entry->reads[r] : NULL;
        choice_t choices[MAX_CHOICES];
        int choice_count = 1;

        if (read && (read->kind != KIND_RMW || read->error || read->seq <= candidate->seq)) continue;

        /* a remapped line may be served by SRC or DST, admitted before its fetch and written after it */
        choices[0].version = list[c];
        choices[0].inside = 1;
        if (remap_may_serve(candidate, line))
          choice_count = line_choices(candidate, line, list[c], read ? read->seq : now, now, choices);
        for (int v = 0; v < choice_count; v++) {
          int version = choices[v].version;
          uint32_t mac;
          int in_order;

          if (!choices[v].inside) continue;
          if (read) {
            if (!read_mac_ok(entry, read, candidate, version)) continue;
            merge_line(version, line, read->data, &candidate->op[index], plain);
          } else {
            memcpy(plain, candidate->op[index].data, IME_LINE_BYTES);
          }
          line_crypt(version, line, plain, expected, 0);
          if (memcmp(expected, data, IME_LINE_BYTES) != 0) continue;
          mac = mac_of(version, line, version_kid(candidate, version), data);
          if (mac != (uint32_t)wuser) {
            mac_mismatches++;
            wanted_mac = mac;
            continue;
          }

          in_order = !older_pending(candidate, line);
          if (match_slot < 0 || in_order > match_in_order ||
              (in_order == match_in_order && candidate->seq < request_at(match_slot)->seq)) {
            match_slot = slot;
            match_base = list[c];
            match_version = version;
            match_record = read ? r : -1;
            match_in_order = in_order;
            memcpy(match_plain, plain, IME_LINE_BYTES);
          }
        }
      }
    }
  }

  if (match_slot < 0 && mac_mismatches) {
    fault("controller %s of line %09llx: ciphertext as expected, WUSER %08x, expected %08x",
          kind == KIND_RMW ? "merge write" : "write", (unsigned long long)line, (unsigned)wuser, wanted_mac);
    return faults - before;
  }
  if (match_slot < 0) {
    fault("controller %s of line %09llx matches none of its %d pending %s", kind == KIND_RMW ? "merge write" : "write",
          (unsigned long long)line, pending, kind == KIND_RMW ? "merges with their fetches" : "writes");
    print_line("got", data);
    describe_job_write(entry);
    leak_scan("controller write", data, NULL);
    return faults - before;
  }

  request = request_at(match_slot);
  op = &request->op[line - request->first_line];
  if (!match_in_order)
    fault("line %09llx of request %d reached the controller before request %d of the same port",
          (unsigned long long)line, request->number, older_pending(request, line));
  request->pinned = match_base;
  if (kind == KIND_WRITE) {
    fwd_source_t *source = source_of(line, request->number);

    if (source) {
      source->at_controller = 1;
      source->version = match_version;
    }
  }

  /* a merge built on a line that has been written since would lose that write */
  if (kind == KIND_RMW) {
    stored_bytes(line, stored);
    if (memcmp(stored, entry->reads[match_record].data, IME_LINE_BYTES) != 0) {
      fault("merge of request %d into line %09llx was fetched before a later write of the line, which it undoes",
            request->number, (unsigned long long)line);
      print_line("fetched", entry->reads[match_record].data);
      print_line("stored", stored);
    }
    drop_reads(entry, match_record);
  }

  /* stored ciphertext must also be OpenSSL's */
  version = version_at(match_version);
  if (version->cipher != CIPHER_BYPASS) {
    if (!ime_ossl_xts_encrypt_line(version->k1, version->k2, nk_for(version->cipher), line, match_plain, expected))
      fault("OpenSSL refused the key of request %d", request->number);
    else if (memcmp(expected, data, IME_LINE_BYTES) != 0)
      fault("line %09llx: OpenSSL ciphertext differs from the model's", (unsigned long long)line);
  }

  if (resp == RESP_OKAY) {
    entry = find_line(line, 1);
    memcpy(entry->data, data, IME_LINE_BYTES);
    entry->mac = (uint32_t)wuser;
    entry->stored = 1;
    entry->writer = match_version;
    entry->by_job = 0;
    entry->plain_known = 1;
    memcpy(entry->plain, match_plain, IME_LINE_BYTES);
    op->state = LINE_DONE;
  } else {
    op->state = LINE_FAILED;
    op->cause = CAUSE_DS_WR;
    if (version_kid(request, match_version) != request->kid) {
      op->log_count = 0;
      log_option(op, version_kid(request, match_version), CAUSE_DS_WR);
    }
  }
  ds_write_by_id[id].slot = match_slot;
  ds_write_by_id[id].number = request->number;
  ds_write_by_id[id].beat = (int)(line - request->first_line);
  return faults - before;
}

int model_ds_b(int id) {
  int before = faults;
  int slot;

  step();
  id &= DS_IDS - 1;
  slot = ds_write_by_id[id].slot;
  if (slot == -2) {
    line_t *entry = find_line(ds_write_by_id[id].line, 0);

    if (job_in_flight(entry)) entry->job.ds_b = 1;
    ds_write_by_id[id].slot = -1;
    return 0;
  }
  if (slot < 0) {
    fault("controller B for ID %03x with no write of that ID", id);
    return faults - before;
  }
  if (request_at(slot)->open && request_at(slot)->number == ds_write_by_id[id].number) {
    const request_t *request = request_at(slot);
    fwd_source_t *source = source_of(request->first_line + (uint64_t)ds_write_by_id[id].beat, request->number);

    request_at(slot)->op[ds_write_by_id[id].beat].ds_b = 1;
    if (source && source->done == NEVER) source->done = now;
  }
  ds_write_by_id[id].slot = -1;
  return 0;
}

/* RE-KEY JOB EVENTS */

/* One entry of a job line, which may show any of count pairs of key ID and cause */
static void log_expect_rekey(uint64_t addr, int count, const int *kids, const int *causes) {
  log_entry_t entry;

  memset(&entry, 0, sizeof(entry));
  entry.addr = addr;
  entry.alt_addr = addr;
  entry.port = 0;
  entry.write = 1;
  entry.rekey = 1;
  entry.count = count;
  for (int i = 0; i < count; i++) {
    entry.kid[i] = kids[i];
    entry.cause[i] = causes[i];
  }
  log_expect_entry(&entry);
}

int model_rekey_admit(unsigned long long line) {
  run_t *run;
  line_t *entry;
  int contexts;
  int before = faults;

  step();
  resolve_start(1);
  job_touch();
  run = current_run();
  if (job.state != JOB_RUNNING || !run) {
    fault("job admitted line %09llx while REKEY_STATUS.STATE is %d", line, job.state);
    return faults - before;
  }
  if (!in_region(run, line)) {
    fault("job admitted line %09llx, outside its region of %llu lines from %09llx", line,
          (unsigned long long)run->count, (unsigned long long)run->base);
    return faults - before;
  }
  if (job.stopping) fault("job admitted line %09llx after a STOP or a failed line", line);
  if (line != job.ptr) fault("job admitted line %09llx, PTR is %09llx", line, (unsigned long long)job.ptr);

  /* a new CONTEXTS applies from the second cycle after its write */
  contexts = contexts_of(job.share);
  if (cycle <= share_cycle + 2 && contexts_previous > contexts) contexts = contexts_previous;
  if (job.in_flight >= contexts)
    fault("job admitted line %09llx with %d job lines in flight, CONTEXTS is %d", line, job.in_flight, contexts);
  if (HOLES_MAX - job.holes <= job.in_flight)
    fault("job admitted line %09llx with %d holes and %d job lines in flight", line, job.holes, job.in_flight);

  entry = find_line(line, 1);
  if (entry->job.run == run->serial) {
    fault("job admitted line %09llx a second time", line);
    return faults - before;
  }
  memset(&entry->job, 0, sizeof(entry->job));
  entry->job.run = run->serial;
  entry->job.admit = now;
  entry->job.write = NEVER;
  entry->job.end = NEVER;
  entry->job.in_flight = 1;
  job.in_flight++;
  if (line >= job.ptr) job.ptr = line + 1;
  count_rekey_line(run->src, run->dst);
  return faults - before;
}

/* Cause of a job line that ended without a write, in the precedence of a read-modify-write: controller
   error on the fetch, then a bad key word, then a MAC failure under SRC. The fetch used is dropped. The
   key IDs the entry may carry go to kids, SRC and DST both when both have a bad word the job reads. */
static int job_failure(line_t *entry, const job_line_t *record, const run_t *run, int *kids, int *kid_count) {
  int src_version = kid_version[run->src];
  int dst_version = kid_version[run->dst];
  int src_bad = (version_at(src_version)->bank_faults & JOB_SRC_BANKS) != 0;
  int dst_bad = (version_at(dst_version)->bank_faults & JOB_DST_BANKS) != 0;
  int fetch = -1;
  int cause = CAUSE_NONE;

  *kid_count = 1;
  kids[0] = run->src;

  for (int r = 0; r < entry->read_count && !cause; r++) {
    const ds_read_t *read = &entry->reads[r];

    if (read->kind == KIND_RMW && read->seq > record->admit && read->error) {
      fetch = r;
      cause = CAUSE_RMW_FETCH;
    }
  }
  if (!cause && (src_bad || dst_bad)) {
    cause = CAUSE_KEY_UE;
    if (!src_bad) kids[0] = run->dst;
    if (src_bad && dst_bad) {
      kids[1] = run->dst;
      *kid_count = 2;
    }
    for (int r = 0; r < entry->read_count && fetch < 0; r++)
      if (entry->reads[r].kind == KIND_RMW && entry->reads[r].seq > record->admit) fetch = r;
  }
  for (int r = 0; r < entry->read_count && !cause; r++) {
    const ds_read_t *read = &entry->reads[r];

    if (read->kind == KIND_RMW && read->seq > record->admit && mac_checked(src_version) &&
        read->mac != mac_of(src_version, entry->line, run->src, read->data)) {
      fetch = r;
      cause = CAUSE_MAC;
    }
  }
  if (fetch >= 0) drop_reads(entry, fetch);
  return cause;
}

int model_rekey_line_end(unsigned long long line, int written) {
  static const int any_cause[3] = {CAUSE_RMW_FETCH, CAUSE_KEY_UE, CAUSE_MAC};
  line_t *entry;
  job_line_t *record;
  run_t *run;
  int before = faults;

  step();
  entry = find_line(line, 0);
  record = job_in_flight(entry);
  run = current_run();
  if (!record) {
    fault("job line of line %09llx ended, but none is in flight", line);
    return faults - before;
  }
  job_touch();
  record->in_flight = 0;
  record->end = now;
  job.in_flight--;

  /* The controller keeps the old line on a write error, so the line still holds SRC's ciphertext and
     becomes a hole as after a failed fetch. WRITTEN counts only an OKAY B, so it never counts it. */
  if (record->write != NEVER && record->write_error) {
    int cause = CAUSE_DS_WR;

    if (!record->ds_b) fault("job line of line %09llx ended before the controller B of its write", line);
    if (written) fault("job line of line %09llx ended as written, but its write got DS_WR", line);
    log_expect_rekey(line << 6, 1, &run->dst, &cause);
  } else if (written) {
    if (record->write == NEVER) {
      fault("job line of line %09llx ended as written, but no write of it reached the controller", line);
      job.written_max++;
    } else if (!record->ds_b) {
      fault("job line of line %09llx ended before the controller B of its write", line);
    }
    job.written++;
  } else {
    int cause;
    int kids[2];
    int kid_count;

    if (record->write != NEVER)
      fault("job line of line %09llx ended without a write, but its write reached the controller", line);
    cause = job_failure(entry, record, run, kids, &kid_count);
    if (cause == CAUSE_KEY_UE && kid_count == 2) {
      int causes[2] = {cause, cause};

      log_expect_rekey(line << 6, 2, kids, causes);
    } else if (cause) {
      log_expect_rekey(line << 6, 1, kids, &cause);
    } else {
      int any_kid[3] = {run->src, run->src, run->dst};

      fault("job line of line %09llx failed with no controller error, bad key word or MAC failure to explain it",
            line);
      log_expect_rekey(line << 6, 3, any_kid, any_cause);
    }
  }

  /* a failed line is a hole on SRC and stops the job */
  if (!written || record->write_error) {
    record->failed = 1;
    if (job.holes == HOLES_MAX)
      fault("job line of line %09llx failed with the hole list full", line);
    else
      job.hole[job.holes++] = line;
    if (!job.fail_valid) {
      job.fail_valid = 1;
      job.fail_line = line;
    }
    job.error = 1;
    job.run_failed = 1;
    job_stop();
  }
  job_settle();
  return faults - before;
}

int model_rekey_done_check(void) {
  const run_t *run = current_run();
  uint64_t found = 0;
  int dst_version;
  int before = faults;

  step();
  if (job.state != JOB_DONE || !run) {
    fault("re-key DONE check while REKEY_STATUS.STATE is %d", job.state);
    return faults - before;
  }
  dst_version = kid_version[run->dst];
  for (int i = 0; i < lines.count; i++) {
    line_t *entry = line_at(i);
    uint8_t plain[IME_LINE_BYTES];
    int hole = 0;

    if (!in_region(run, entry->line)) {
      if (entry->by_job && entry->job.run == run->serial)
        fault("line %09llx outside the region was last written by the job", (unsigned long long)entry->line);
      continue;
    }
    for (int h = 0; h < job.holes; h++) hole |= job.hole[h] == entry->line;
    if (hole) continue;
    found++;
    if (!entry->stored || entry->writer != dst_version) {
      fault("line %09llx of the region does not hold the ciphertext of DST %d", (unsigned long long)entry->line,
            run->dst);
      continue;
    }
    if (entry->mac != mac_of(dst_version, entry->line, run->dst, entry->data))
      fault("line %09llx of the region holds MAC %08x, DST %d gives %08x", (unsigned long long)entry->line,
            entry->mac, run->dst, mac_of(dst_version, entry->line, run->dst, entry->data));
    line_crypt(dst_version, entry->line, entry->data, plain, 1);
    if (entry->plain_known && memcmp(plain, entry->plain, IME_LINE_BYTES) != 0) {
      fault("line %09llx of the region does not decrypt under DST %d to its last plaintext",
            (unsigned long long)entry->line, run->dst);
      print_line("decrypted", plain);
      print_line("written", entry->plain);
    }
  }
  if (found + (uint64_t)job.holes < run->count)
    fault("%llu lines of the region were never written by the job",
          (unsigned long long)(run->count - found - (uint64_t)job.holes));
  return faults - before;
}

/* REGISTER ACCESSES */

static const char *register_name(int addr) {
  static const char *names[] = {"REKEY_SRC",     "REKEY_DST",     "REKEY_BASE_LO",  "REKEY_BASE_HI",
                                "REKEY_LINES",   "REKEY_SHARE",   "REKEY_CTRL",     "REKEY_STATUS",
                                "REKEY_PTR_LO",  "REKEY_PTR_HI",  "REKEY_FAIL_LO",  "REKEY_FAIL_HI",
                                "REKEY_HOLE_IDX", "REKEY_HOLE_LO", "REKEY_HOLE_HI", "REKEY_WRITTEN"};

  return names[((addr - REG_REKEY_SRC) >> 2) & 15];
}

static int rekey_register(int addr) { return addr >= REG_REKEY_SRC && addr <= REG_REKEY_WRITTEN + 3; }

static uint32_t share_stored(uint32_t data) {
  uint32_t weight = data & 15;
  uint32_t contexts = (data >> 4) & 31;
  uint32_t cap = (data >> 16) & 0x1fff;

  if (weight == 0) weight = 1;
  if (contexts == 0) contexts = 1;
  if (contexts > 16) contexts = 16;
  if (cap > 4096) cap = 4096;
  return weight | contexts << 4 | cap << 16;
}

static void job_field(job_t *state, int addr, uint32_t data) {
  if (addr == REG_REKEY_SRC) state->src = (int)(data & (KIDS - 1));
  if (addr == REG_REKEY_DST) state->dst = (int)(data & (KIDS - 1));
  if (addr == REG_REKEY_BASE_LO) state->base = (state->base & ~0xffffffffull) | data;
  if (addr == REG_REKEY_BASE_HI) state->base = (state->base & 0xffffffffull) | (uint64_t)(data & 3) << 32;
  if (addr == REG_REKEY_LINES) state->count = data;
  if (addr == REG_REKEY_SHARE) state->share = share_stored(data);
  if (addr == REG_REKEY_HOLE_IDX) state->hole_index = (int)(data & 15);
}

int model_csr_write(int addr, int data, int strb, int slverr) {
  int writable;
  int before = faults;

  step();
  addr &= 0xfff;
  if (addr == REG_CG_CTRL) {
    if ((strb & 15) != 15 && !slverr) fault("write of CG_CTRL with PSTRB %x was taken, PSLVERR expected", strb & 15);
    if ((strb & 15) == 15 && slverr) fault("write of CG_CTRL returned PSLVERR");
    if ((strb & 15) == 15 && !slverr) cg_enable = data & 1;
    return faults - before;
  }
  if (fwd_register(addr)) {
    if ((strb & 15) != 15 && !slverr) fault("write of register %03x with PSTRB %x was taken, PSLVERR expected", addr,
                                            strb & 15);
    if ((strb & 15) == 15 && slverr) fwd_register_fault("write of register %03x returned PSLVERR", (unsigned)addr);
    if ((strb & 15) == 15 && !slverr) fwd_register_write(addr, (uint32_t)data);
    return faults - before;
  }
  if (!rekey_register(addr)) return 0;
  if (addr & 3) {
    if (!slverr) fault("write of unmapped offset %03x was taken, PSLVERR expected", addr);
    return faults - before;
  }

  /* a partial strobe fails every re-key register, REKEY_CTRL included */
  if ((strb & 15) != 15) {
    if (!slverr) fault("write of %s with PSTRB %x was taken, PSLVERR expected", register_name(addr), strb & 15);
    return faults - before;
  }

  switch (addr) {
    case REG_REKEY_SRC:
    case REG_REKEY_DST:
    case REG_REKEY_BASE_LO:
    case REG_REKEY_BASE_HI:
    case REG_REKEY_LINES:
      if (start_unsure) resolve_start(slverr != 0);
      writable = job.state == JOB_IDLE;
      if ((slverr == 0) != writable)
        fault("write of %s %s while REKEY_STATUS.STATE is %d", register_name(addr),
              slverr ? "returned PSLVERR" : "was taken", job.state);
      if (!writable) break;
      job_touch();
      job_field(&job, addr, (uint32_t)data);
      break;
    case REG_REKEY_SHARE:
    case REG_REKEY_HOLE_IDX:
      if (slverr) {
        fault("write of %s returned PSLVERR", register_name(addr));
        break;
      }
      job_touch();
      if (addr == REG_REKEY_SHARE) {
        contexts_previous = contexts_of(job.share);
        share_cycle = cycle;
      }
      job_field(&job, addr, (uint32_t)data);
      job_field(&job_refused, addr, (uint32_t)data);
      break;
    case REG_REKEY_CTRL:
      if (slverr)
        fault("REKEY_CTRL write %08x returned PSLVERR", (unsigned)data);
      else
        job_command(data);
      break;
    default:
      if (!slverr) fault("write of read-only %s was taken, PSLVERR expected", register_name(addr));
  }
  return faults - before;
}

int model_csr_read(int addr, int value, int slverr) {
  uint32_t data = (uint32_t)value;
  int now_matches;
  int refused_matches;
  int view_matches = 0;
  int before = faults;

  step();
  addr &= 0xfff;
  if (addr == REG_VERSION) {
    if (slverr || data != VERSION_VALUE)
      fault("VERSION read %08x%s, expected %08x", (unsigned)data, slverr ? " with PSLVERR" : "", VERSION_VALUE);
    return faults - before;
  }
  if (addr == REG_CG_CTRL) {
    if (slverr || data != (uint32_t)cg_enable)
      fault("CG_CTRL read %08x%s, expected %08x", (unsigned)data, slverr ? " with PSLVERR" : "", (unsigned)cg_enable);
    return faults - before;
  }
  if (fwd_register(addr)) {
    fwd_register_read(addr, data, slverr);
    return 0;
  }
  if (!rekey_register(addr)) return 0;
  if (addr & 3) {
    if (!slverr || data) fault("read of unmapped offset %03x returned %08x without PSLVERR and zero data", addr, data);
    return faults - before;
  }
  if (slverr) fault("read of %s returned PSLVERR", register_name(addr));

  now_matches = register_matches(&job, addr, data);
  refused_matches = start_unsure && register_matches(&job_refused, addr, data);
  if (view_valid && view_cycle == cycle)
    view_matches = register_matches(&job_view, addr, data) ||
                   (view_unsure && register_matches(&job_view_refused, addr, data));
  if (addr == REG_REKEY_STATUS && start_unsure && !(now_matches && refused_matches)) resolve_start(!refused_matches);
  if (!now_matches && !refused_matches && !view_matches)
    fault("%s read %08x, expected %08x", register_name(addr), (unsigned)data, register_value(&job, addr));
  return faults - before;
}

int model_rekey_expect(int addr, int *expected) {
  uint32_t mask = 0xffffffffu;

  addr &= 0xffc;
  *expected = 0;
  if (addr == REG_VERSION) {
    *expected = (int)VERSION_VALUE;
    return (int)mask;
  }
  if (!rekey_register(addr) || start_unsure) return 0;
  *expected = (int)register_value(&job, addr);
  if (addr == REG_REKEY_WRITTEN && job.written != job.written_max) mask = 0;
  return (int)mask;
}

int model_rekey_holds(int kid) {
  kid &= KIDS - 1;
  return holds(&job, kid) || (start_unsure && holds(&job_refused, kid));
}
