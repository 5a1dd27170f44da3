#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ime_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* SIZES AND REGISTERS */

#define PORTS      2
#define KIDS       512
#define BANKS      6
#define CODE_WORDS 4
#define CODE_BITS  72
#define LOG_DEPTH  16
#define MAX_POPS   64

#define BANK_RK2  0
#define BANK_RK1D 1
#define BANK_WK2  2
#define BANK_WK1  3
#define BANK_RMAC 4
#define BANK_WMAC 5

#define REG_STATUS       0x004
#define REG_IRQ_STATUS   0x008
#define REG_IRQ_ENABLE   0x00C
#define REG_KEY_CMD      0x010
#define REG_KEY_STS      0x014
#define REG_PORT0_ALLOW  0x080
#define REG_PORT1_ALLOW  0x088
#define REG_ERR_STATUS   0x0C0
#define REG_ECC_CE_COUNT 0x100
#define REG_ECC_UE_COUNT 0x104
#define REG_PORT0_RD     0x140
#define REG_PORT1_RD     0x150
#define REG_PORT0_MAC    0x14C
#define REG_PORT1_MAC    0x15C

#define IRQ_ERR_LOG  0
#define IRQ_KEY_DONE 1
#define IRQ_ECC_CE   2
#define IRQ_ECC_UE   3
#define IRQ_ERR_OVF  4
#define IRQ_REKEY    5
#define IRQ_BITS     6

#define OP_RANDOM      2
#define OP_ZEROIZE     3
#define CODE_CANCELLED 3
#define CAUSE_STRAY    8

#define REG_VERSION      0x000
#define REG_REKEY_FIRST  0x180
#define REG_REKEY_LAST   0x1BC

/* counters, each with a known flag and the reason it was lost */
enum {
  CNT_CE,
  CNT_UE,
  CNT_LOG,   /* ERR_STATUS */
  CNT_LINES, /* then 3 per port: read, write, error */
  CNT_MAC = CNT_LINES + PORTS * 3, /* then 1 per port */
  CNT_TOTAL = CNT_MAC + PORTS
};

/* TYPES */

typedef struct {
  uint8_t flipped[CODE_WORDS][CODE_BITS];
} bank_t;

typedef struct {
  int open;
  int port;
  int write;
  int kid;
  int lines;
  int ce; /* bank reads with a correction */
  int ue; /* bank reads with an uncorrectable word */
  int k1d_exposed; /* its R-K1D reads have flipped bits and follow the controller answer */
  uint64_t first_line;
  unsigned pops_at_start;
  unsigned err_clears_at_start;
  unsigned irq_clears_at_start[IRQ_BITS];
} request_t;

typedef struct {
  unsigned serial;
  int fill;  /* entries before the pop, in model order */
  int extra; /* entries of requests open across the pop */
} pop_t;

/* STATE */

static uint32_t value[CNT_TOTAL];
static int known[CNT_TOTAL];
static const char *why[CNT_TOTAL];

static int irq_bit[IRQ_BITS];
static int irq_known[IRQ_BITS];
static const char *irq_why[IRQ_BITS];
static unsigned irq_clears[IRQ_BITS];
static uint32_t irq_enable;

static int log_fill;
static uint32_t log_lost;
static pop_t pops[MAX_POPS];
static int pop_count;
static unsigned pop_serial;
static unsigned err_clears[PORTS];

static bank_t banks[KIDS][BANKS];
static int flip_unknown[KIDS]; /* a zeroize may or may not have rewritten flipped words */
static int kid_valid[KIDS];
static int kid_integrity[KIDS];
static int kid_lo[PORTS];
static int kid_hi[PORTS];

static struct {
  int active;
  int op;
  int kid;
  int switched;
  int cleared_done; /* KEY_DONE was written while the command ran */
  int integrity;
} command;
static int scrub_seen;

static request_t *requests;
static int request_count;
static int request_capacity;

/* HELPERS */

static void lose(int counter, const char *reason) {
  if (known[counter]) why[counter] = reason;
  known[counter] = 0;
}

static void lose_irq(int bit, const char *reason) {
  if (irq_known[bit]) irq_why[bit] = reason;
  irq_known[bit] = 0;
}

static void set_irq(int bit) {
  irq_bit[bit] = 1;
  irq_known[bit] = 1;
}

/* An event that may have come before a write clearing the bit */
static void set_irq_late(int bit, int cleared_since) {
  if (!cleared_since)
    set_irq(bit);
  else if (!(irq_known[bit] && irq_bit[bit]))
    lose_irq(bit, "an event raced a write to IRQ_STATUS");
}

static void add_saturating(int counter, int amount) {
  uint64_t sum = (uint64_t)value[counter] + (uint64_t)amount;
  value[counter] = sum > 0xffffffffull ? 0xffffffffu : (uint32_t)sum;
}

static int lines_counter(int port, int kind) { return CNT_LINES + 3 * port + kind; }

static int line_register(int addr) { return addr >= REG_PORT0_RD && addr <= REG_PORT1_RD + 8 && (addr & 0xf) <= 8; }

static int flip_weight(int kid, int bank, int word) {
  int count = 0;
  for (int b = 0; b < CODE_BITS; b++) count += banks[kid][bank].flipped[word][b];
  return count;
}

/* Whether one bank read corrects a word, meets an uncorrectable one, or cannot be told */
static void bank_state(int kid, int bank, int *corrected, int *uncorrectable, int *unsure) {
  *corrected = 0;
  *uncorrectable = 0;
  *unsure = flip_unknown[kid];
  for (int w = 0; w < CODE_WORDS; w++) {
    int weight = flip_weight(kid, bank, w);
    if (weight == 1) *corrected = 1;
    if (weight == 2) *uncorrectable = 1;
    if (weight > 2) *unsure = 1;
  }
}

static int kid_flipped(int kid) {
  int corrected;
  int uncorrectable;
  int unsure;
  for (int bank = 0; bank < BANKS; bank++) {
    bank_state(kid, bank, &corrected, &uncorrectable, &unsure);
    if (corrected || uncorrectable || unsure) return 1;
  }
  return 0;
}

static void lose_ecc(const char *reason) {
  lose(CNT_CE, reason);
  lose(CNT_UE, reason);
  lose_irq(IRQ_ECC_CE, reason);
  lose_irq(IRQ_ECC_UE, reason);
}

static int bank_read(int kid, int bank, int *ce, int *ue) {
  int corrected;
  int uncorrectable;
  int unsure;
  bank_state(kid, bank, &corrected, &uncorrectable, &unsure);
  if (unsure) lose_ecc("a key word with an unknown number of flipped bits was read");
  *ce += corrected;
  *ue += uncorrectable;
  return uncorrectable;
}

static void apply_ecc(int ce, int ue) {
  add_saturating(CNT_CE, ce);
  add_saturating(CNT_UE, ue);
  if (ce) set_irq(IRQ_ECC_CE);
  if (ue) set_irq(IRQ_ECC_UE);
}

/* Lines touched by a burst, beats following the AXI4 rules */
static int burst_lines(unsigned long long addr, int len, int size) {
  unsigned long long beat = 1ull << size;
  unsigned long long last = (addr & ~(beat - 1)) + (unsigned long long)(len + 1) * beat - 1;
  return (int)((last >> 6) - (addr >> 6) + 1);
}

static int burst_supported(int port, unsigned long long addr, int len, int size, int burst) {
  unsigned long long beat;
  unsigned long long last;
  int limit;
  if (port == 0) return len == 0 && size == 6 && (addr & 63) == 0;
  if (burst != 1 || size > 6) return 0;
  beat = 1ull << size;
  limit = (int)(256 / beat) + ((addr & (beat - 1)) ? 1 : 0);
  if (len + 1 > limit) return 0;
  last = (addr & ~(beat - 1)) + (unsigned long long)(len + 1) * beat - 1;
  return (last >> 12) == (addr >> 12);
}

/* ERROR LOG */

static void log_push(int count, const request_t *request) {
  for (int n = 0; n < count; n++) {
    if (log_fill < LOG_DEPTH) {
      log_fill++;
      if (request)
        set_irq_late(IRQ_ERR_LOG, irq_clears[IRQ_ERR_LOG] != request->irq_clears_at_start[IRQ_ERR_LOG]);
      else
        set_irq(IRQ_ERR_LOG);
      continue;
    }
    if (log_lost < 0xffffffffu) log_lost++;
    if (request)
      set_irq_late(IRQ_ERR_OVF, irq_clears[IRQ_ERR_OVF] != request->irq_clears_at_start[IRQ_ERR_OVF]);
    else
      set_irq(IRQ_ERR_OVF);
    if (!(irq_known[IRQ_ERR_LOG] && irq_bit[IRQ_ERR_LOG]))
      lose_irq(IRQ_ERR_LOG, "an entry was lost while ERR_LOG was clear");
  }

  /* the design may have pushed these ahead of a pop that came first in model order */
  if (!request || !count) return;
  for (int p = 0; p < pop_count; p++) {
    if (pops[p].serial <= request->pops_at_start) continue;
    pops[p].extra += count;
    if (pops[p].fill + pops[p].extra > LOG_DEPTH) {
      lose(CNT_LOG, "a pop raced error log entries with the log nearly full");
      lose_irq(IRQ_ERR_OVF, "a pop raced error log entries with the log nearly full");
    }
  }
}

static void prune_pops(void) {
  unsigned oldest = pop_serial;
  int kept = 0;
  for (int i = 0; i < request_count; i++)
    if (requests[i].open && requests[i].pops_at_start < oldest) oldest = requests[i].pops_at_start;
  for (int p = 0; p < pop_count; p++)
    if (pops[p].serial > oldest) pops[kept++] = pops[p];
  pop_count = kept;
}

/* CONTROL */

void count_reset(void) {
  memset(value, 0, sizeof(value));
  for (int c = 0; c < CNT_TOTAL; c++) {
    known[c] = 1;
    why[c] = "";
  }
  for (int b = 0; b < IRQ_BITS; b++) {
    irq_bit[b] = 0;
    irq_known[b] = 1;
    irq_why[b] = "";
    irq_clears[b] = 0;
  }
  irq_enable = 0;
  log_fill = 0;
  log_lost = 0;
  pop_count = 0;
  pop_serial = 0;
  memset(err_clears, 0, sizeof(err_clears));
  memset(banks, 0, sizeof(banks));
  memset(flip_unknown, 0, sizeof(flip_unknown));
  memset(kid_valid, 0, sizeof(kid_valid));
  memset(kid_integrity, 0, sizeof(kid_integrity));
  kid_valid[0] = 1;
  for (int p = 0; p < PORTS; p++) {
    kid_lo[p] = 0;
    kid_hi[p] = KIDS - 1;
  }
  memset(&command, 0, sizeof(command));
  scrub_seen = 0;
  request_count = 0;
}

/* REQUESTS */

static int open_with(int port, int write) {
  for (int i = 0; i < request_count; i++)
    if (requests[i].open && requests[i].port == port && requests[i].write == write) return 1;
  return 0;
}

static int open_ecc(int want_ce, int want_ue) {
  for (int i = 0; i < request_count; i++)
    if (requests[i].open && ((want_ce && requests[i].ce) || (want_ue && requests[i].ue))) return 1;
  return 0;
}

static int open_for_kid(int kid) {
  for (int i = 0; i < request_count; i++)
    if (requests[i].open && requests[i].kid == kid) return 1;
  return 0;
}

static int new_request(void) {
  int handle;
  for (handle = 0; handle < request_count; handle++)
    if (!requests[handle].open) return handle;
  if (request_count == request_capacity) {
    request_capacity = request_capacity ? 2 * request_capacity : 256;
    requests = (request_t *)realloc(requests, (size_t)request_capacity * sizeof(request_t));
    if (!requests) {
      fprintf(stderr, "ime_counters: out of memory\n");
      exit(2);
    }
  }
  return request_count++;
}

/* AR or AW handshake; full_lines is 1 when every beat is a whole line with all strobes set */
int count_request(int port, int write, unsigned long long addr, int len, int size, int burst, int kid,
                  int full_lines) {
  int handle = new_request();
  request_t *request = &requests[handle];
  int supported;
  int in_range;
  int counter;

  memset(request, 0, sizeof(*request));
  port &= 1;
  kid &= KIDS - 1;
  request->open = 1;
  request->port = port;
  request->write = write ? 1 : 0;
  request->kid = kid;
  request->first_line = addr >> 6;
  request->pops_at_start = pop_serial;
  request->err_clears_at_start = err_clears[port];
  for (int b = 0; b < IRQ_BITS; b++) request->irq_clears_at_start[b] = irq_clears[b];

  supported = burst_supported(port, addr, len, size, burst);
  in_range = kid >= kid_lo[port] && kid <= kid_hi[port];
  request->lines = supported ? burst_lines(addr, len, size) : 1;

  /* admitted lines */
  counter = lines_counter(port, request->write);
  if (!supported)
    lose(counter, "a request broke the burst rules, and its line count is not specified");
  else if (request->lines > 1 && in_range && command.active && command.kid == kid)
    lose(counter, "a burst raced a key command on its key ID");
  else if (request->lines > 1 && (!in_range || !kid_valid[kid]))
    lose(counter, "a burst of several lines failed its key ID check");
  else
    value[counter] += (uint32_t)request->lines;

  /* an open read over R-K1D or R-MAC words with flipped bits may be forwarded from this write */
  if (write && full_lines) {
    for (int i = 0; i < request_count; i++) {
      const request_t *other = &requests[i];
      if (i == handle || !other->open || other->write || !other->k1d_exposed) continue;
      if (other->first_line < request->first_line + (uint64_t)request->lines &&
          request->first_line < other->first_line + (uint64_t)other->lines)
        lose_ecc("a write met an open read that may be forwarded past R-K1D or R-MAC words with flipped bits");
    }
  }

  /* a remapped line reads the banks of the key ID that serves it, SRC or DST */
  if (supported && in_range && model_rekey_holds(kid)) {
    for (int other = 0; other < KIDS; other++)
      if (other != kid && model_rekey_holds(other) && kid_flipped(other))
        lose_ecc("a request of a key ID under the remap may read the banks of a key ID with flipped bits");
  }

  /* bank reads, which only matter for a key ID with flipped bits */
  if (!supported || !in_range || !kid_flipped(kid)) return handle;
  if (command.active && command.kid == kid) {
    lose_ecc("a request raced a key command on a key ID with flipped bits");
    return handle;
  }
  if (!kid_valid[kid]) return handle;
  if (write && !full_lines) {
    lose_ecc("a partial write used a key ID with flipped bits");
    return handle;
  }
  /* R-MAC is read with R-K1D and W-MAC with W-K1, only for a key ID with integrity */
  for (int line = 0; line < request->lines; line++) {
    if (write) {
      if (!bank_read(kid, BANK_WK2, &request->ce, &request->ue)) {
        bank_read(kid, BANK_WK1, &request->ce, &request->ue);
        if (kid_integrity[kid]) bank_read(kid, BANK_WMAC, &request->ce, &request->ue);
      }
    } else if (!bank_read(kid, BANK_RK2, &request->ce, &request->ue)) {
      int corrected;
      int uncorrectable;
      int unsure;
      bank_read(kid, BANK_RK1D, &request->ce, &request->ue);
      bank_state(kid, BANK_RK1D, &corrected, &uncorrectable, &unsure);
      if (corrected || uncorrectable) request->k1d_exposed = 1;
      if (kid_integrity[kid]) {
        bank_read(kid, BANK_RMAC, &request->ce, &request->ue);
        bank_state(kid, BANK_RMAC, &corrected, &uncorrectable, &unsure);
        if (corrected || uncorrectable) request->k1d_exposed = 1;
      }
    }
  }
  apply_ecc(request->ce, request->ue);

  /* a forwarded read skips R-K1D and R-MAC */
  if (!write && request->k1d_exposed && model_forward_possible(addr >> 6, request->lines))
    lose_ecc("a read that may be forwarded met R-K1D or R-MAC words with flipped bits");
  return handle;
}

/* Last R beat or B; entries is the number of log entries the reference model expects from it */
void count_request_end(int handle, int entries) {
  request_t *request;
  if (handle < 0 || handle >= request_count || !requests[handle].open) return;
  request = &requests[handle];
  if (entries) {
    if (request->err_clears_at_start != err_clears[request->port])
      lose(lines_counter(request->port, 2), "the error counter was cleared while a failing request was open");
    value[lines_counter(request->port, 2)] += (uint32_t)entries;
  }
  log_push(entries, request);
  request->open = 0;
  prune_pops();
}

/* Whether R-K1D is read for a line the controller failed is not specified */
void count_ds_read_error(unsigned long long addr) {
  uint64_t line = addr >> 6;
  for (int i = 0; i < request_count; i++) {
    const request_t *request = &requests[i];
    if (!request->open || request->write || !request->k1d_exposed) continue;
    if (line >= request->first_line && line < request->first_line + (uint64_t)request->lines)
      lose_ecc("a controller read error met an R-K1D word with flipped bits");
  }
}

/* A line of the port failed its MAC check */
void count_mac_fail(int port) { value[CNT_MAC + (port & 1)]++; }

/* RE-KEY JOB */

void count_rekey_line(int src, int dst) {
  if (kid_flipped(src & (KIDS - 1)) || kid_flipped(dst & (KIDS - 1)))
    lose_ecc("a job line read key words of a key ID with flipped bits");
}

void count_rekey_end(void) { set_irq(IRQ_REKEY); }

/* ERROR LOG EVENTS */

void count_log_stray(int entries) { log_push(entries, NULL); }

/* Popped entry; matched is 0 when the reference model did not expect it yet */
void count_log_pop(int port, int cause, int matched) {
  if (!matched) {
    if (cause != CAUSE_STRAY) value[lines_counter(port & 1, 2)]++;
    if (!(irq_known[IRQ_ERR_LOG] && irq_bit[IRQ_ERR_LOG]))
      lose_irq(IRQ_ERR_LOG, "an entry was popped before its request answered");
    return;
  }
  if (pop_count == MAX_POPS) {
    memmove(pops, pops + 1, (MAX_POPS - 1) * sizeof(pop_t));
    pop_count--;
    lose(CNT_LOG, "too many pops with requests open to follow");
  }
  pop_serial++;
  pops[pop_count].serial = pop_serial;
  pops[pop_count].fill = log_fill;
  pops[pop_count].extra = 0;
  pop_count++;
  if (log_fill > 0)
    log_fill--;
  else
    lose(CNT_LOG, "an entry was popped that the model had counted as lost");
  prune_pops();
}

/* KEY STORE */

/* Backdoor flip of one bit of a bank word, bit = code word * 72 + bit in the code word */
void count_key_flip(int bank, int kid, int bit) {
  int word = bit / CODE_BITS;
  kid &= KIDS - 1;
  if (bank < 0 || bank >= BANKS || word >= CODE_WORDS) return;
  if (open_for_kid(kid)) lose_ecc("a key bit was flipped while requests of its key ID were open");
  if (command.active && command.kid == kid) lose_ecc("a key bit was flipped while a command ran on its key ID");
  banks[kid][bank].flipped[word][bit % CODE_BITS] ^= 1;
}

/* The switch reads the six old bank words of the key ID once and then writes new ones. */
static void key_switch(void) {
  int ce = 0;
  int ue = 0;
  int kid = command.kid;
  int had_flips = kid_flipped(kid);
  if (had_flips && open_for_kid(kid)) lose_ecc("a key ID with flipped bits was switched with requests open");
  for (int bank = 0; bank < BANKS; bank++) bank_read(kid, bank, &ce, &ue);
  apply_ecc(ce, ue);
  memset(banks[kid], 0, sizeof(banks[kid]));
  flip_unknown[kid] = command.op == OP_ZEROIZE && had_flips;
  kid_valid[kid] = command.op != OP_ZEROIZE;
  kid_integrity[kid] = command.op != OP_ZEROIZE && command.integrity;
  command.switched = 1;
}

static void command_ended(void) {
  if (command.cleared_done)
    lose_irq(IRQ_KEY_DONE, "KEY_DONE was cleared while a key command ran");
  else
    set_irq(IRQ_KEY_DONE);
  command.active = 0;
  command.cleared_done = 0;
}

/* REGISTER ACCESSES */

static void clear_counter(int counter, int racing, const char *reason) {
  value[counter] = 0;
  known[counter] = !racing;
  why[counter] = racing ? reason : "";
}

static void irq_write(uint32_t data) {
  for (int b = 0; b < IRQ_BITS; b++) {
    if (!((data >> b) & 1)) continue;
    irq_clears[b]++;
    irq_bit[b] = 0;
    irq_known[b] = 1;
  }
  if (((data >> IRQ_KEY_DONE) & 1) && command.active) command.cleared_done = 1;
  if (((data >> IRQ_ECC_CE) & 1) && open_ecc(1, 0))
    lose_irq(IRQ_ECC_CE, "ECC_CE was cleared while a request with a corrected key word was open");
  if (((data >> IRQ_ECC_UE) & 1) && open_ecc(0, 1))
    lose_irq(IRQ_ECC_UE, "ECC_UE was cleared while a request with a bad key word was open");
  if (((data >> IRQ_ECC_CE) & 3) && command.active && kid_flipped(command.kid))
    lose_ecc("IRQ_STATUS was cleared while a key ID with flipped bits was switching");
}

static void key_command(uint32_t data) {
  int op = (int)(data & 3);
  int kid = (int)((data >> 16) & (KIDS - 1));

  /* a zeroize taken while a random command waits for entropy cancels it */
  if (command.active && !command.switched && op == OP_ZEROIZE && command.op == OP_RANDOM) {
    command.op = op;
    command.kid = kid;
    command.integrity = 0;
    return;
  }

  /* any other command is taken only once the last one ended, seen or not */
  if (command.active) {
    if (!command.switched && kid_flipped(command.kid))
      lose_ecc("a key command on a key ID with flipped bits ended without a KEY_STS read");
    command_ended();
  }
  command.active = 1;
  command.op = op;
  command.kid = kid;
  command.switched = 0;
  command.cleared_done = 0;
  command.integrity = (int)((data >> 5) & 1);
  if (kid_flipped(kid) && open_for_kid(kid))
    lose_ecc("a command started on a key ID with flipped bits and requests open");
}

/* Accepted register write */
void count_csr_write(int addr, int data) {
  addr &= 0xffc;
  if (addr == REG_IRQ_STATUS) {
    irq_write((uint32_t)data);
  } else if (addr == REG_IRQ_ENABLE) {
    irq_enable = (uint32_t)data & ((1u << IRQ_BITS) - 1);
  } else if (addr == REG_PORT0_ALLOW || addr == REG_PORT1_ALLOW) {
    int port = addr == REG_PORT1_ALLOW;
    kid_lo[port] = data & (KIDS - 1);
    kid_hi[port] = (data >> 16) & (KIDS - 1);
  } else if (addr == REG_KEY_CMD) {
    key_command((uint32_t)data);
  } else if (addr == REG_ECC_CE_COUNT) {
    clear_counter(CNT_CE, open_ecc(1, 0) || (command.active && kid_flipped(command.kid)),
                  "ECC_CE_COUNT was cleared while a corrected key word could still be read");
  } else if (addr == REG_ECC_UE_COUNT) {
    clear_counter(CNT_UE, open_ecc(0, 1) || (command.active && kid_flipped(command.kid)),
                  "ECC_UE_COUNT was cleared while a bad key word could still be read");
  } else if (line_register(addr)) {
    int port = addr >= REG_PORT1_RD;
    int kind = (addr & 0xf) / 4;
    if (kind == 2) err_clears[port]++;
    clear_counter(lines_counter(port, kind), kind != 2 && open_with(port, kind),
                  "a line counter was cleared with requests of its port open");
  } else if (addr == REG_PORT0_MAC || addr == REG_PORT1_MAC) {
    int port = addr == REG_PORT1_MAC;
    clear_counter(CNT_MAC + port, open_with(port, 0) || open_with(port, 1),
                  "a MAC failure counter was cleared with requests of its port open");
  }
}

/* Register read, for the key command and scrub state */
void count_csr_read(int addr, int data) {
  addr &= 0xffc;
  if (addr == REG_STATUS && (data & 1)) scrub_seen = 1;
  if (addr == REG_KEY_STS && !(data & 1)) scrub_seen = 1;
  if (addr != REG_KEY_STS || !command.active) return;
  if (((data >> 1) & 1) && !command.switched) key_switch();
  if (data & 1) return;
  if (!command.switched && ((data >> 4) & 15) == CODE_CANCELLED && !model_rekey_holds(command.kid)) key_switch();
  command_ended();
}

/* PREDICTION */

int count_scrub_seen(void) { return scrub_seen; }

/* Expected value of a register at a quiet point; returns the mask of the bits that are known */
int count_expect(int addr, int *expected) {
  uint32_t mask = 0xffffffffu;
  uint32_t result = 0;
  int counter = -1;

  addr &= 0xffc;
  if (addr == REG_STATUS) {
    /* Tests predict STATUS right after reading it, so a scrub not seen to end is still running, and
       KEY_BUSY reads 1 during it. */
    result = scrub_seen ? 1u | (uint32_t)command.active << 1 : 2u;
    if (scrub_seen && command.active) mask &= ~2u;
  } else if (addr == REG_IRQ_STATUS) {
    for (int b = 0; b < IRQ_BITS; b++) {
      if (!irq_known[b]) mask &= ~(1u << b);
      result |= (uint32_t)(irq_known[b] && irq_bit[b]) << b;
    }
  } else if (addr == REG_IRQ_ENABLE) {
    result = irq_enable;
  } else if (addr == REG_ERR_STATUS) {
    result = (uint32_t)log_fill | (log_lost > 255 ? 255u : log_lost) << 8;
    counter = CNT_LOG;
  } else if (addr == REG_ECC_CE_COUNT || addr == REG_ECC_UE_COUNT) {
    counter = addr == REG_ECC_CE_COUNT ? CNT_CE : CNT_UE;
    result = value[counter];
  } else if (line_register(addr)) {
    counter = lines_counter(addr >= REG_PORT1_RD, (addr & 0xf) / 4);
    result = value[counter];
  } else if (addr == REG_PORT0_MAC || addr == REG_PORT1_MAC) {
    counter = CNT_MAC + (addr == REG_PORT1_MAC);
    result = value[counter];
  } else if (addr == REG_VERSION || (addr >= REG_REKEY_FIRST && addr <= REG_REKEY_LAST)) {
    int predicted;

    mask = (uint32_t)model_rekey_expect(addr, &predicted);
    result = (uint32_t)predicted;
  } else {
    mask = 0;
  }
  if (counter >= 0 && !known[counter]) mask = 0;
  *expected = (int)result;
  return (int)mask;
}

/* Why some bits of a register are not predicted */
const char *count_reason(int addr) {
  addr &= 0xffc;
  if (addr == REG_STATUS) return "a key command may still be running";
  if (addr == REG_IRQ_STATUS) {
    for (int b = 0; b < IRQ_BITS; b++)
      if (!irq_known[b]) return irq_why[b];
    return "";
  }
  if (addr == REG_ERR_STATUS) return why[CNT_LOG];
  if (addr == REG_ECC_CE_COUNT) return why[CNT_CE];
  if (addr == REG_ECC_UE_COUNT) return why[CNT_UE];
  if (line_register(addr)) return why[lines_counter(addr >= REG_PORT1_RD, (addr & 0xf) / 4)];
  if (addr == REG_PORT0_MAC || addr == REG_PORT1_MAC) return why[CNT_MAC + (addr == REG_PORT1_MAC)];
  if (addr >= REG_REKEY_FIRST && addr <= REG_REKEY_LAST)
    return "a START may be refused with KEY_BUSY, or a job write failed at the controller";
  return "not predicted";
}

/* Expected o_irq: 1, 0, or -1 when an enabled status bit is not known */
int count_irq_expect(void) {
  int unknown = 0;
  for (int b = 0; b < IRQ_BITS; b++) {
    if (!((irq_enable >> b) & 1)) continue;
    if (irq_known[b] && irq_bit[b]) return 1;
    if (!irq_known[b]) unknown = 1;
  }
  return unknown ? -1 : 0;
}

#ifdef __cplusplus
}
#endif
