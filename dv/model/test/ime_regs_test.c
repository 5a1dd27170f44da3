#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* FAKE REGISTER BLOCK */

#define TRACE_SIZE    256
#define KEY_STS_LIMIT 64
#define POLL_LIMIT    24  /* poll bound handed to the header, well under KEY_STS_LIMIT / 2 */

enum { RO, WO, RW, W1C };

typedef struct {
  int write;
  uint32_t offset;
  uint32_t value;
} access_t;

static int failures;
static uint32_t block_token;
static volatile void *const block = &block_token;

static access_t trace[TRACE_SIZE];
static int trace_count;

static int key_sts_reads;
static uint32_t key_sts_now;   /* KEY_STS while no command runs */
static int running;
static int busy_left;          /* KEY_STS reads that still show the running command BUSY */
static int busy_total;
static uint32_t running_end;   /* KEY_STS when the running command ends */
static int command_busy;       /* BUSY reads of the next command taken */
static uint32_t command_end;
static int refuse_next;        /* next KEY_CMD write dropped with PSLVERR */
static int intruder_busy;      /* another writer's command taken just ahead of KEY_CMD */
static uint32_t intruder_end;
static int commands_taken;
static int pslverr_count;
static uint32_t irq_status;
static uint32_t key_info_flags;
static uint32_t key_info_kid;
static uint32_t err_info;
static uint32_t err_addr_lo;
static uint32_t err_addr_hi;

static int running_reads;      /* REKEY_STATUS reads that still show RUNNING */
static int rekey_status_reads;
static uint32_t rekey_status_running;
static uint32_t rekey_status_final;
static uint32_t rekey_ptr_lo;
static uint32_t rekey_ptr_hi;

static uint32_t fake_read(volatile void *base, uint32_t offset);
static void fake_write(volatile void *base, uint32_t offset, uint32_t value);

#define IME_READ32(base, ofs)         fake_read((base), (ofs))
#define IME_WRITE32(base, ofs, value) fake_write((base), (ofs), (value))
#define IME_KEY_POLL_LIMIT            ((uint32_t)POLL_LIMIT)
#include "ime_regs.h"

/* INTERFACE REGISTER MAP */

typedef struct {
  const char *name;
  const char *macro;
  uint32_t header;
  uint32_t offset;
  int access;
} map_row_t;

#define ROW(name, macro, offset, access) {name, #macro, macro, offset, access}

static const map_row_t map[] = {
  ROW("VERSION", IME_VERSION_OFS, 0x000, RO),
  ROW("STATUS", IME_STATUS_OFS, 0x004, RO),
  ROW("IRQ_STATUS", IME_IRQ_STATUS_OFS, 0x008, W1C),
  ROW("IRQ_ENABLE", IME_IRQ_ENABLE_OFS, 0x00C, RW),
  ROW("KEY_CMD", IME_KEY_CMD_OFS, 0x010, WO),
  ROW("KEY_STS", IME_KEY_STS_OFS, 0x014, RO),
  ROW("KEY_INFO", IME_KEY_INFO_OFS, 0x018, RW),
  ROW("FWD_CTRL", IME_FWD_CTRL_OFS, 0x01C, RW),
  ROW("CG_CTRL", IME_CG_CTRL_OFS, 0x020, RW),
  ROW("KEY_DATA0", IME_KEY_DATA_OFS(0), 0x040, WO),
  ROW("KEY_DATA1", IME_KEY_DATA_OFS(1), 0x044, WO),
  ROW("KEY_DATA2", IME_KEY_DATA_OFS(2), 0x048, WO),
  ROW("KEY_DATA3", IME_KEY_DATA_OFS(3), 0x04C, WO),
  ROW("KEY_DATA4", IME_KEY_DATA_OFS(4), 0x050, WO),
  ROW("KEY_DATA5", IME_KEY_DATA_OFS(5), 0x054, WO),
  ROW("KEY_DATA6", IME_KEY_DATA_OFS(6), 0x058, WO),
  ROW("KEY_DATA7", IME_KEY_DATA_OFS(7), 0x05C, WO),
  ROW("KEY_DATA8", IME_KEY_DATA_OFS(8), 0x060, WO),
  ROW("KEY_DATA9", IME_KEY_DATA_OFS(9), 0x064, WO),
  ROW("KEY_DATA10", IME_KEY_DATA_OFS(10), 0x068, WO),
  ROW("KEY_DATA11", IME_KEY_DATA_OFS(11), 0x06C, WO),
  ROW("KEY_DATA12", IME_KEY_DATA_OFS(12), 0x070, WO),
  ROW("KEY_DATA13", IME_KEY_DATA_OFS(13), 0x074, WO),
  ROW("KEY_DATA14", IME_KEY_DATA_OFS(14), 0x078, WO),
  ROW("KEY_DATA15", IME_KEY_DATA_OFS(15), 0x07C, WO),
  ROW("PORT0_ALLOW", IME_PORT_ALLOW_OFS(0), 0x080, RW),
  ROW("PORT0_SHARE", IME_PORT_SHARE_OFS(0), 0x084, RW),
  ROW("PORT1_ALLOW", IME_PORT_ALLOW_OFS(1), 0x088, RW),
  ROW("PORT1_SHARE", IME_PORT_SHARE_OFS(1), 0x08C, RW),
  ROW("ERR_STATUS", IME_ERR_STATUS_OFS, 0x0C0, RO),
  ROW("ERR_ADDR_LO", IME_ERR_ADDR_LO_OFS, 0x0C4, RO),
  ROW("ERR_ADDR_HI", IME_ERR_ADDR_HI_OFS, 0x0C8, RO),
  ROW("ERR_INFO", IME_ERR_INFO_OFS, 0x0CC, RO),
  ROW("ERR_POP", IME_ERR_POP_OFS, 0x0D0, WO),
  ROW("ECC_CE_COUNT", IME_ECC_CE_COUNT_OFS, 0x100, RW),
  ROW("ECC_UE_COUNT", IME_ECC_UE_COUNT_OFS, 0x104, RW),
  ROW("PORT0_RD_LINES", IME_PORT_RD_LINES_OFS(0), 0x140, RW),
  ROW("PORT0_WR_LINES", IME_PORT_WR_LINES_OFS(0), 0x144, RW),
  ROW("PORT0_ERR_LINES", IME_PORT_ERR_LINES_OFS(0), 0x148, RW),
  ROW("PORT0_MAC_FAIL", IME_PORT_MAC_FAIL_OFS(0), 0x14C, RW),
  ROW("PORT1_RD_LINES", IME_PORT_RD_LINES_OFS(1), 0x150, RW),
  ROW("PORT1_WR_LINES", IME_PORT_WR_LINES_OFS(1), 0x154, RW),
  ROW("PORT1_ERR_LINES", IME_PORT_ERR_LINES_OFS(1), 0x158, RW),
  ROW("PORT1_MAC_FAIL", IME_PORT_MAC_FAIL_OFS(1), 0x15C, RW),
  ROW("PORT0_RD_FWD", IME_PORT_RD_FWD_OFS(0), 0x160, RW),
  ROW("PORT1_RD_FWD", IME_PORT_RD_FWD_OFS(1), 0x164, RW),
  ROW("REKEY_SRC", IME_REKEY_SRC_OFS, 0x180, RW),
  ROW("REKEY_DST", IME_REKEY_DST_OFS, 0x184, RW),
  ROW("REKEY_BASE_LO", IME_REKEY_BASE_LO_OFS, 0x188, RW),
  ROW("REKEY_BASE_HI", IME_REKEY_BASE_HI_OFS, 0x18C, RW),
  ROW("REKEY_LINES", IME_REKEY_LINES_OFS, 0x190, RW),
  ROW("REKEY_SHARE", IME_REKEY_SHARE_OFS, 0x194, RW),
  ROW("REKEY_CTRL", IME_REKEY_CTRL_OFS, 0x198, WO),
  ROW("REKEY_STATUS", IME_REKEY_STATUS_OFS, 0x19C, RO),
  ROW("REKEY_PTR_LO", IME_REKEY_PTR_LO_OFS, 0x1A0, RO),
  ROW("REKEY_PTR_HI", IME_REKEY_PTR_HI_OFS, 0x1A4, RO),
  ROW("REKEY_FAIL_LO", IME_REKEY_FAIL_LO_OFS, 0x1A8, RO),
  ROW("REKEY_FAIL_HI", IME_REKEY_FAIL_HI_OFS, 0x1AC, RO),
  ROW("REKEY_HOLE_IDX", IME_REKEY_HOLE_IDX_OFS, 0x1B0, RW),
  ROW("REKEY_HOLE_LO", IME_REKEY_HOLE_LO_OFS, 0x1B4, RO),
  ROW("REKEY_HOLE_HI", IME_REKEY_HOLE_HI_OFS, 0x1B8, RO),
  ROW("REKEY_WRITTEN", IME_REKEY_WRITTEN_OFS, 0x1BC, RO),
};

#define MAP_ROWS ((int)(sizeof(map) / sizeof(map[0])))

/* Offsets the sequences use, as the interface gives them */
#define IRQ_STATUS  0x008u
#define KEY_CMD     0x010u
#define KEY_STS     0x014u
#define KEY_INFO    0x018u
#define KEY_DATA0   0x040u
#define ERR_ADDR_LO 0x0C4u
#define ERR_ADDR_HI 0x0C8u
#define ERR_INFO    0x0CCu
#define ERR_POP     0x0D0u
#define REKEY_SRC      0x180u
#define REKEY_DST      0x184u
#define REKEY_BASE_LO  0x188u
#define REKEY_BASE_HI  0x18Cu
#define REKEY_LINES    0x190u
#define REKEY_SHARE    0x194u
#define REKEY_CTRL     0x198u
#define REKEY_STATUS   0x19Cu
#define REKEY_PTR_LO   0x1A0u
#define REKEY_PTR_HI   0x1A4u

static const uint32_t allow_offset[2] = {0x080, 0x088};
static const uint32_t share_offset[2] = {0x084, 0x08C};

static uint32_t bit(int position) { return 1u << position; }

static uint32_t field(int msb, int lsb) { return (uint32_t)((2ull << msb) - (1ull << lsb)); }

static const map_row_t *map_row(uint32_t offset) {
  for (int i = 0; i < MAP_ROWS; i++)
    if (map[i].offset == offset) return &map[i];
  return NULL;
}

static void bad_access(const char *what, uint32_t offset) {
  printf("FAIL %s at offset %#x\n", what, offset);
  failures++;
}

static void check_value(const char *name, uint32_t got, uint32_t expected) {
  if (got == expected) return;
  printf("FAIL %s: got %#x, expected %#x\n", name, got, expected);
  failures++;
}

static void report(const char *group, int before) {
  if (failures == before) printf("PASS regs: %s\n", group);
}

static void record(int write, uint32_t offset, uint32_t value) {
  if (trace_count == TRACE_SIZE) {
    printf("FAIL more than %d register accesses in one sequence\n", TRACE_SIZE);
    exit(1);
  }
  trace[trace_count].write = write;
  trace[trace_count].offset = offset;
  trace[trace_count].value = value;
  trace_count++;
}

/* FAKE KEY UNIT */

static void start_command(int busy, uint32_t end) {
  running = 1;
  busy_left = busy;
  busy_total = busy;
  running_end = end;
}

static void end_command(void) {
  running = 0;
  key_sts_now = running_end;
  irq_status |= bit(1);
}

static uint32_t read_key_sts(void) {
  if (running && busy_left == 0) end_command();
  if (!running) return key_sts_now;

  /* SWITCHED rises halfway, so that only BUSY can end the poll */
  uint32_t busy = bit(0) | (running_end & field(24, 16));
  busy_left--;
  return busy_total - busy_left > busy_total / 2 ? busy | bit(1) : busy;
}

/* KEY_CMD and KEY_DATA follow the interface's PSLVERR rules. A refusal is counted and has no
   other effect. */
static void write_key_unit(uint32_t offset, uint32_t value) {
  if (offset == KEY_CMD) {
    if (intruder_busy >= 0) start_command(intruder_busy, intruder_end);
    intruder_busy = -1;
    if ((value & 3u) == 0 || (value & field(24, 16)) == 0 || running || refuse_next) {
      pslverr_count++;
      refuse_next = 0;
    } else {
      commands_taken++;
      start_command(command_busy, command_end);
    }
    if (running && busy_left == 0) end_command();
  }
  if (offset >= KEY_DATA0 && offset < KEY_DATA0 + 64 && running) pslverr_count++;
  if (offset == IRQ_STATUS) irq_status &= ~value;
}

static uint32_t fake_read(volatile void *base, uint32_t offset) {
  const map_row_t *row = map_row(offset);

  record(0, offset, 0);
  if (base != block) bad_access("read through another base", offset);
  if (row == NULL) bad_access("read of an unmapped register", offset);
  else if (row->access == WO) bad_access("read of a write-only register", offset);

  switch (offset) {
    case KEY_STS:
      key_sts_reads++;
      if (key_sts_reads > KEY_STS_LIMIT) {
        printf("FAIL KEY_STS polled %d times without leaving the loop\n", KEY_STS_LIMIT);
        exit(1);
      }
      return read_key_sts();
    case IRQ_STATUS:
      return irq_status;
    case KEY_INFO:
      return key_info_flags | key_info_kid << 16;
    case ERR_INFO:
      return err_info;
    case ERR_ADDR_LO:
      return err_info ? err_addr_lo : 0;
    case ERR_ADDR_HI:
      return err_info ? err_addr_hi : 0;
    case REKEY_STATUS:
      rekey_status_reads++;
      if (rekey_status_reads > KEY_STS_LIMIT) {
        printf("FAIL REKEY_STATUS polled %d times without leaving the loop\n", KEY_STS_LIMIT);
        exit(1);
      }
      if (rekey_status_reads <= running_reads) {
        /* STOPPING rises halfway, so that only STATE can end the poll */
        uint32_t stopping = rekey_status_reads > running_reads / 2 ? bit(2) : 0;
        return rekey_status_running | stopping;
      }
      return rekey_status_final;
    case REKEY_PTR_LO:
      return rekey_ptr_lo;
    case REKEY_PTR_HI:
      return rekey_ptr_hi;
    default:
      return 0;
  }
}

static void fake_write(volatile void *base, uint32_t offset, uint32_t value) {
  const map_row_t *row = map_row(offset);

  record(1, offset, value);
  if (base != block) bad_access("write through another base", offset);
  if (row == NULL) bad_access("write of an unmapped register", offset);
  else if (row->access == RO) bad_access("write of a read-only register", offset);

  if (offset == KEY_INFO) key_info_kid = (value >> 16) & 0x1FFu;
  write_key_unit(offset, value);
}

static void reset_trace(void) {
  trace_count = 0;
  running = 0;
  refuse_next = 0;
  intruder_busy = -1;
  commands_taken = 0;
  pslverr_count = 0;
  key_sts_reads = 0;
  rekey_status_reads = 0;
  running_reads = 0;
}

/* TRACE COMPARE */

static void print_trace(void) {
  for (int i = 0; i < trace_count; i++)
    printf("  %s 0x%03x 0x%08x\n", trace[i].write ? "write" : "read ", trace[i].offset, trace[i].value);
}

/* Compares trace[from..] with the expected accesses in order. The value of a read is not
   compared, and a write whose expected value is ANY_VALUE may carry any value. */
#define ANY_VALUE 0xFFFFFFFFu

static int trace_matches(int from, const access_t *expected, int count) {
  if (trace_count - from != count) return 0;
  for (int i = 0; i < count; i++) {
    const access_t *got = &trace[from + i];
    if (got->write != expected[i].write || got->offset != expected[i].offset) return 0;
    if (got->write && expected[i].value != ANY_VALUE && got->value != expected[i].value) return 0;
  }
  return 1;
}

static void expect_trace(const char *name, int from, const access_t *expected, int count) {
  if (trace_matches(from, expected, count)) return;
  printf("FAIL %s: register accesses differ from the firmware table\n", name);
  print_trace();
  printf("  expected from access %d\n", from);
  for (int i = 0; i < count; i++)
    printf("  %s 0x%03x 0x%08x\n", expected[i].write ? "write" : "read ", expected[i].offset, expected[i].value);
  failures++;
}

/* The table names the KEY_DATA words and not their order, so the group is compared as a set */
static int expect_key_data(const char *name, int from, int words, const uint32_t *k1, const uint32_t *k2) {
  int seen[16] = {0};
  int ok = 1;

  if (trace_count < from + 2 * words) ok = 0;
  for (int i = from; ok && i < from + 2 * words; i++) {
    uint32_t word = (trace[i].offset - KEY_DATA0) / 4;
    int in_use = word < (uint32_t)words || (word >= 8 && word < 8u + (uint32_t)words);
    if (!trace[i].write || trace[i].offset < KEY_DATA0 || (trace[i].offset & 3u) || word > 15 || !in_use ||
        seen[word]) {
      ok = 0;
      break;
    }
    seen[word] = 1;
    if (trace[i].value != (word < 8 ? k1[word] : k2[word - 8])) ok = 0;
  }
  if (!ok) {
    printf("FAIL %s: KEY_DATA writes are not words 0..%d and 8..%d with k1 and k2\n", name, words - 1, 7 + words);
    print_trace();
    failures++;
  }
  return from + 2 * words;
}

/* MACROS AGAINST THE INTERFACE TABLES */

#define MAX_CHECKED 256
#define NAME_SIZE   48

static char checked[MAX_CHECKED][NAME_SIZE];
static int checked_count;

static void note_checked(const char *macro) {
  char name[NAME_SIZE];

  snprintf(name, sizeof(name), "%.*s", (int)strcspn(macro, "("), macro);
  for (int i = 0; i < checked_count; i++)
    if (strcmp(checked[i], name) == 0) return;
  if (checked_count == MAX_CHECKED) {
    printf("FAIL more than %d header macros\n", MAX_CHECKED);
    exit(1);
  }
  strcpy(checked[checked_count], name);
  checked_count++;
}

#define CHECK_MACRO(macro, expected) \
  do {                               \
    note_checked(#macro);            \
    check_value(#macro, (uint32_t)(macro), (expected)); \
  } while (0)

static void test_offsets(void) {
  int before = failures;

  for (int i = 0; i < MAP_ROWS; i++) {
    note_checked(map[i].macro);
    if (map[i].header != map[i].offset) {
      printf("FAIL %s for %s: got %#x, expected %#x\n", map[i].macro, map[i].name, map[i].header, map[i].offset);
      failures++;
    }
  }
  report("every register of the interface map at its offset", before);
}

static void test_fields(void) {
  int before = failures;

  /* constants */
  CHECK_MACRO(IME_VERSION_VALUE, 0x00010400);
  CHECK_MACRO(IME_KEY_DATA_WORDS, 16);
  CHECK_MACRO(IME_NUM_PORTS, 2);
  CHECK_MACRO(IME_ERR_LOG_DEPTH, 16);

  /* STATUS */
  CHECK_MACRO(IME_STATUS_SCRUB_DONE, bit(0));
  CHECK_MACRO(IME_STATUS_KEY_BUSY, bit(1));

  /* IRQ_STATUS and IRQ_ENABLE */
  CHECK_MACRO(IME_IRQ_ERR_LOG, bit(0));
  CHECK_MACRO(IME_IRQ_KEY_DONE, bit(1));
  CHECK_MACRO(IME_IRQ_ECC_CE, bit(2));
  CHECK_MACRO(IME_IRQ_ECC_UE, bit(3));
  CHECK_MACRO(IME_IRQ_ERR_OVF, bit(4));
  CHECK_MACRO(IME_IRQ_REKEY, bit(5));
  CHECK_MACRO(IME_IRQ_ALL, field(5, 0));

  /* KEY_CMD */
  CHECK_MACRO(IME_KEY_CMD_OP_SHIFT, 0);
  CHECK_MACRO(IME_KEY_CMD_OP_MASK, field(1, 0));
  CHECK_MACRO(IME_KEY_CMD_MODE_SHIFT, 4);
  CHECK_MACRO(IME_KEY_CMD_MODE_MASK, field(4, 4));
  CHECK_MACRO(IME_KEY_CMD_INTEGRITY_SHIFT, 5);
  CHECK_MACRO(IME_KEY_CMD_INTEGRITY_MASK, field(5, 5));
  CHECK_MACRO(IME_KEY_CMD_KID_SHIFT, 16);
  CHECK_MACRO(IME_KEY_CMD_KID_MASK, field(24, 16));
  CHECK_MACRO(IME_KEY_OP_NONE, 0);
  CHECK_MACRO(IME_KEY_OP_PROGRAM, 1);
  CHECK_MACRO(IME_KEY_OP_RANDOM, 2);
  CHECK_MACRO(IME_KEY_OP_ZEROIZE, 3);
  CHECK_MACRO(IME_MODE_XTS128, 0);
  CHECK_MACRO(IME_MODE_XTS256, 1);
  CHECK_MACRO(IME_INTEGRITY_OFF, 0);
  CHECK_MACRO(IME_INTEGRITY_ON, 1);

  /* KEY_STS */
  CHECK_MACRO(IME_KEY_STS_BUSY, bit(0));
  CHECK_MACRO(IME_KEY_STS_SWITCHED, bit(1));
  CHECK_MACRO(IME_KEY_STS_DONE, bit(2));
  CHECK_MACRO(IME_KEY_STS_ERROR, bit(3));
  CHECK_MACRO(IME_KEY_STS_CODE_SHIFT, 4);
  CHECK_MACRO(IME_KEY_STS_CODE_MASK, field(7, 4));
  CHECK_MACRO(IME_KEY_STS_KID_SHIFT, 16);
  CHECK_MACRO(IME_KEY_STS_KID_MASK, field(24, 16));
  CHECK_MACRO(IME_KEY_ERR_NONE, 0);
  CHECK_MACRO(IME_KEY_ERR_K1_EQ_K2, 1);
  CHECK_MACRO(IME_KEY_ERR_WORDS_MISSING, 2);
  CHECK_MACRO(IME_KEY_ERR_CANCELLED, 3);
  CHECK_MACRO(IME_KEY_ERR_REKEY_HELD, 4);

  /* KEY_INFO */
  CHECK_MACRO(IME_KEY_INFO_VALID, bit(0));
  CHECK_MACRO(IME_KEY_INFO_MODE, bit(4));
  CHECK_MACRO(IME_KEY_INFO_INTEGRITY, bit(5));
  CHECK_MACRO(IME_KEY_INFO_KID_SHIFT, 16);
  CHECK_MACRO(IME_KEY_INFO_KID_MASK, field(24, 16));

  /* FWD_CTRL and CG_CTRL */
  CHECK_MACRO(IME_FWD_CTRL_ENABLE, bit(0));
  CHECK_MACRO(IME_CG_CTRL_ENABLE, bit(0));

  /* PORTn_ALLOW and PORTn_SHARE */
  CHECK_MACRO(IME_ALLOW_KID_LO_SHIFT, 0);
  CHECK_MACRO(IME_ALLOW_KID_LO_MASK, field(8, 0));
  CHECK_MACRO(IME_ALLOW_KID_HI_SHIFT, 16);
  CHECK_MACRO(IME_ALLOW_KID_HI_MASK, field(24, 16));
  CHECK_MACRO(IME_SHARE_WEIGHT_SHIFT, 0);
  CHECK_MACRO(IME_SHARE_WEIGHT_MASK, field(3, 0));
  CHECK_MACRO(IME_SHARE_CAP_SHIFT, 16);
  CHECK_MACRO(IME_SHARE_CAP_MASK, field(28, 16));
  CHECK_MACRO(IME_SHARE_CAP_NONE, 4096);

  /* error log */
  CHECK_MACRO(IME_ERR_STATUS_COUNT_SHIFT, 0);
  CHECK_MACRO(IME_ERR_STATUS_COUNT_MASK, field(4, 0));
  CHECK_MACRO(IME_ERR_STATUS_OVERFLOW_SHIFT, 8);
  CHECK_MACRO(IME_ERR_STATUS_OVERFLOW_MASK, field(15, 8));
  CHECK_MACRO(IME_ERR_ADDR_HI_MASK, field(7, 0));
  CHECK_MACRO(IME_ERR_INFO_KID_SHIFT, 0);
  CHECK_MACRO(IME_ERR_INFO_KID_MASK, field(8, 0));
  CHECK_MACRO(IME_ERR_INFO_PORT, bit(12));
  CHECK_MACRO(IME_ERR_INFO_WRITE, bit(13));
  CHECK_MACRO(IME_ERR_INFO_REKEY, bit(14));
  CHECK_MACRO(IME_ERR_INFO_CAUSE_SHIFT, 16);
  CHECK_MACRO(IME_ERR_INFO_CAUSE_MASK, field(19, 16));
  CHECK_MACRO(IME_ERR_INFO_VALID, bit(31));
  CHECK_MACRO(IME_CAUSE_NONE, 0);
  CHECK_MACRO(IME_CAUSE_KID_INVALID, 1);
  CHECK_MACRO(IME_CAUSE_KID_RANGE, 2);
  CHECK_MACRO(IME_CAUSE_KEY_UE, 3);
  CHECK_MACRO(IME_CAUSE_DS_RD, 4);
  CHECK_MACRO(IME_CAUSE_DS_WR, 5);
  CHECK_MACRO(IME_CAUSE_RMW_FETCH, 6);
  CHECK_MACRO(IME_CAUSE_UNSUPPORTED, 7);
  CHECK_MACRO(IME_CAUSE_STRAY, 8);
  CHECK_MACRO(IME_CAUSE_MAC, 9);

  /* re-key job */
  CHECK_MACRO(IME_REKEY_KID_SHIFT, 0);
  CHECK_MACRO(IME_REKEY_KID_MASK, field(8, 0));
  CHECK_MACRO(IME_REKEY_LINE_HI_MASK, field(1, 0));
  CHECK_MACRO(IME_REKEY_PTR_HI_MASK, field(2, 0));
  CHECK_MACRO(IME_REKEY_SHARE_WEIGHT_SHIFT, 0);
  CHECK_MACRO(IME_REKEY_SHARE_WEIGHT_MASK, field(3, 0));
  CHECK_MACRO(IME_REKEY_SHARE_CONTEXTS_SHIFT, 4);
  CHECK_MACRO(IME_REKEY_SHARE_CONTEXTS_MASK, field(8, 4));
  CHECK_MACRO(IME_REKEY_SHARE_CAP_SHIFT, 16);
  CHECK_MACRO(IME_REKEY_SHARE_CAP_MASK, field(28, 16));
  CHECK_MACRO(IME_REKEY_CONTEXTS_MAX, 16);
  CHECK_MACRO(IME_REKEY_CTRL_START, bit(0));
  CHECK_MACRO(IME_REKEY_CTRL_STOP, bit(1));
  CHECK_MACRO(IME_REKEY_CTRL_RESUME, bit(2));
  CHECK_MACRO(IME_REKEY_CTRL_RELEASE, bit(3));
  CHECK_MACRO(IME_REKEY_STATUS_STATE_SHIFT, 0);
  CHECK_MACRO(IME_REKEY_STATUS_STATE_MASK, field(1, 0));
  CHECK_MACRO(IME_REKEY_STATUS_STOPPING, bit(2));
  CHECK_MACRO(IME_REKEY_STATUS_ERROR, bit(3));
  CHECK_MACRO(IME_REKEY_STATUS_REFUSED, bit(4));
  CHECK_MACRO(IME_REKEY_STATUS_CODE_SHIFT, 8);
  CHECK_MACRO(IME_REKEY_STATUS_CODE_MASK, field(11, 8));
  CHECK_MACRO(IME_REKEY_STATUS_HOLES_SHIFT, 16);
  CHECK_MACRO(IME_REKEY_STATUS_HOLES_MASK, field(20, 16));
  CHECK_MACRO(IME_REKEY_IDLE, 0);
  CHECK_MACRO(IME_REKEY_RUNNING, 1);
  CHECK_MACRO(IME_REKEY_DONE, 2);
  CHECK_MACRO(IME_REKEY_STOPPED, 3);
  CHECK_MACRO(IME_REKEY_ERR_NONE, 0);
  CHECK_MACRO(IME_REKEY_ERR_NOT_IDLE, 1);
  CHECK_MACRO(IME_REKEY_ERR_SAME_KID, 2);
  CHECK_MACRO(IME_REKEY_ERR_KID_INVALID, 3);
  CHECK_MACRO(IME_REKEY_ERR_NO_LINES, 4);
  CHECK_MACRO(IME_REKEY_ERR_PAST_TOP, 5);
  CHECK_MACRO(IME_REKEY_ERR_KEY_BUSY, 6);
  CHECK_MACRO(IME_REKEY_ERR_HOLES_FULL, 7);
  CHECK_MACRO(IME_REKEY_ERR_BAD_STATE, 8);
  CHECK_MACRO(IME_REKEY_ERR_BAD_CMD, 9);
  CHECK_MACRO(IME_REKEY_HOLE_IDX_MASK, field(3, 0));
  CHECK_MACRO(IME_REKEY_HOLE_HI_VALID, bit(31));
  CHECK_MACRO(IME_REKEY_HOLES, 16);
  report("every field, encoding and constant of the header", before);
}

/* Every IME_ macro the header defines must be one checked above. The include guard, the
   access hooks and the poll bound are exercised by the sequences instead. */
static void test_header_scan(const char *path) {
  static const char *const exercised[] = {"IME_REGS_H", "IME_READ32", "IME_WRITE32", "IME_KEY_POLL_LIMIT"};
  int before = failures;
  int found[MAX_CHECKED] = {0};
  char line[512];
  FILE *file = fopen(path, "r");

  if (file == NULL) {
    printf("FAIL cannot open %s to list its macros\n", path);
    failures++;
    return;
  }
  while (fgets(line, sizeof(line), file)) {
    char name[128];
    int known = 0;

    if (sscanf(line, " #define %127[A-Za-z0-9_]", name) != 1 || strncmp(name, "IME_", 4) != 0) continue;
    for (int i = 0; i < checked_count && !known; i++) {
      known = strcmp(checked[i], name) == 0;
      found[i] |= known;
    }
    for (int i = 0; i < 4 && !known; i++) known = strcmp(exercised[i], name) == 0;
    if (!known) {
      printf("FAIL header macro %s has no check against the interface\n", name);
      failures++;
    }
  }
  fclose(file);

  /* a checked macro missing from the text means the file read is not the one compiled */
  for (int i = 0; i < checked_count; i++) {
    if (!found[i]) {
      printf("FAIL checked macro %s is not defined in %s\n", checked[i], path);
      failures++;
    }
  }
  report("no header macro left unchecked", before);
}

/* FIRMWARE SEQUENCES */

static uint32_t key_cmd(uint32_t op, uint32_t mode, uint32_t integrity, uint32_t kid) {
  return op | mode << 4 | integrity << 5 | kid << 16;
}

/* KEY_STS as it reads when the command has ended */
static uint32_t key_sts_end(uint32_t kid, uint32_t code) {
  uint32_t value = bit(2) | kid << 16;

  if (code != 0) value |= bit(3) | code << 4;
  if (code == 0 || code == 3) value |= bit(1);
  return value;
}

/* An earlier command runs for `earlier` KEY_STS reads and leaves `prior` behind. IRQ_STATUS
   starts with ERR_LOG, ECC_CE and a stale KEY_DONE. */
static void arm_command(int earlier, uint32_t prior, int busy, uint32_t end) {
  reset_trace();
  key_sts_now = prior;
  command_busy = busy;
  command_end = end;
  irq_status = bit(0) | bit(1) | bit(2);
  if (earlier > 0) start_command(earlier, prior);
}

static uint32_t call_sequence(uint32_t op, uint32_t kid, uint32_t mode, uint32_t integrity, const uint32_t *k1,
                              const uint32_t *k2) {
  if (op == 1) return ime_key_program(block, kid, mode, k1, k2, integrity);
  if (op == 2) return ime_key_random(block, kid, mode, integrity);
  return ime_key_zeroize(block, kid);
}

static const char *const sequence_names[4] = {"", "ime_key_program", "ime_key_random", "ime_key_zeroize"};

/* Every sequence polls KEY_STS until no command runs and clears KEY_DONE before it stages
   anything. After KEY_CMD it polls KEY_STS until BUSY is clear, at most POLL_LIMIT reads,
   and reads IRQ_STATUS when it saw no BUSY, because only KEY_DONE then shows that the write
   was taken. */
static void expect_command(const char *name, uint32_t op, uint32_t kid, uint32_t mode, uint32_t integrity,
                           int earlier, int busy, const uint32_t *k1, const uint32_t *k2) {
  access_t expected[2 * POLL_LIMIT + 8];
  int count = 0;
  int ok = 1;

  for (int i = 0; i <= earlier; i++) expected[count++] = (access_t){0, KEY_STS, 0};
  expected[count++] = (access_t){1, IRQ_STATUS, bit(1)};
  for (int i = 0; ok && i < count; i++) {
    ok = i < trace_count && trace[i].write == expected[i].write && trace[i].offset == expected[i].offset &&
         (!trace[i].write || trace[i].value == expected[i].value);
  }
  if (!ok) {
    expect_trace(name, 0, expected, count);
    return;
  }

  int from = count;
  if (op == 1) from = expect_key_data(name, from, mode ? 8 : 4, k1, k2);

  count = 0;
  expected[count++] = (access_t){1, KEY_CMD, key_cmd(op, op == 3 ? 0 : mode, op == 3 ? 0 : integrity, kid)};
  for (int i = 0; i <= busy && i < POLL_LIMIT; i++) expected[count++] = (access_t){0, KEY_STS, 0};
  if (busy == 0) expected[count++] = (access_t){0, IRQ_STATUS, 0};
  expect_trace(name, from, expected, count);
}

static void expect_fake(const char *name, int taken, int refused) {
  char what[160];

  snprintf(what, sizeof(what), "%s, KEY_CMD writes taken", name);
  check_value(what, (uint32_t)commands_taken, (uint32_t)taken);
  snprintf(what, sizeof(what), "%s, writes refused with PSLVERR", name);
  check_value(what, (uint32_t)pslverr_count, (uint32_t)refused);
}

static void fill_key(int run, uint32_t *k1, uint32_t *k2) {
  for (int w = 0; w < 8; w++) {
    k1[w] = 0x03020100u + 0x04040404u * (uint32_t)w + (uint32_t)run;
    k2[w] = ~k1[w] ^ (uint32_t)(w << 24);
  }
}

static const uint32_t kids[] = {1, 2, 0x0AA, 0x155, 256, 510, 511};
static const int busy_counts[] = {0, 1, 5};
static const int earlier_counts[] = {0, 1, 4};

#define KIDS        ((int)(sizeof(kids) / sizeof(kids[0])))
#define BUSY_COUNTS ((int)(sizeof(busy_counts) / sizeof(busy_counts[0])))

static uint32_t other_kid(uint32_t kid) { return kid == 511 ? 1 : kid + 1; }

/* KEY_STS of the previous command: none since the scrub, another key ID with an error, or
   exactly what the new command will leave */
static uint32_t prior_sts(int run, uint32_t kid, uint32_t code) {
  if (run % 3 == 0) return 0;
  if (run % 3 == 1) return key_sts_end(other_kid(kid), 2);
  return key_sts_end(kid, code);
}

static void test_key_commands(void) {
  int before = failures;
  int run = 0;

  for (uint32_t op = 1; op <= 3; op++) {
    for (uint32_t mode = 0; mode <= 1; mode++) {
      for (uint32_t integrity = 0; integrity <= 1; integrity++) {
        for (uint32_t code = 0; code <= 4; code++) {
          for (int b = 0; b < BUSY_COUNTS; b++, run++) {
            uint32_t kid = kids[run % KIDS];
            int earlier = earlier_counts[(run / 3) % 3];
            uint32_t k1[8];
            uint32_t k2[8];
            char name[128];

            snprintf(name, sizeof(name), "%s XTS-%d integrity %u code %u earlier %d busy %d kid %u prior %d",
                     sequence_names[op], mode ? 256 : 128, integrity, code, earlier, busy_counts[b], kid, run % 3);
            fill_key(run, k1, k2);
            arm_command(earlier, prior_sts(run, kid, code), busy_counts[b], key_sts_end(kid, code));
            uint32_t result = call_sequence(op, kid, mode, integrity, k1, k2);
            expect_command(name, op, kid, mode, integrity, earlier, busy_counts[b], k1, k2);
            check_value(name, result, code);
            expect_fake(name, 1, 0);
          }
        }
      }
    }
  }
  report("key sequences after an idle or a busy unit, XTS-128 and XTS-256, with and without integrity, every code",
         before);
}

/* Key ID 0 is refused by the unit and a value beyond the 9-bit field would name another key ID */
static void test_key_bad_kid(void) {
  static const uint32_t bad[] = {0, 512, 517, 0x10000, 0xFFFFFFFFu};
  int before = failures;
  uint32_t k1[8];
  uint32_t k2[8];

  fill_key(0, k1, k2);
  for (uint32_t op = 1; op <= 3; op++) {
    for (int k = 0; k < 5; k++) {
      char name[96];

      snprintf(name, sizeof(name), "%s kid %#x", sequence_names[op], bad[k]);
      arm_command(0, 0, 0, key_sts_end(bad[k] & 0x1FFu, 0));
      uint32_t result = call_sequence(op, bad[k], 1, 0, k1, k2);
      check_value(name, result, IME_KEY_RESULT_BAD_KID);
      expect_trace(name, 0, NULL, 0);
    }
  }
  report("key sequences refuse a key ID outside 1 to 511 without a register access", before);
}

/* An earlier command BUSY past the poll bound, and one that ends on the last poll */
static void test_key_busy(void) {
  int before = failures;
  uint32_t k1[8];
  uint32_t k2[8];

  fill_key(7, k1, k2);
  for (uint32_t op = 1; op <= 3; op++) {
    for (int extra = 0; extra <= 6; extra += 6) {
      access_t expected[POLL_LIMIT];
      char name[96];

      snprintf(name, sizeof(name), "%s behind a command busy for %d reads", sequence_names[op], POLL_LIMIT + extra);
      for (int i = 0; i < POLL_LIMIT; i++) expected[i] = (access_t){0, KEY_STS, 0};
      arm_command(POLL_LIMIT + extra, key_sts_end(0x0AA, 0), 0, key_sts_end(0x155, 0));
      uint32_t result = call_sequence(op, 0x155, 0, 1, k1, k2);
      check_value(name, result, IME_KEY_RESULT_BUSY);
      expect_trace(name, 0, expected, POLL_LIMIT);
      expect_fake(name, 0, 0);
    }

    char name[96];
    snprintf(name, sizeof(name), "%s behind a command busy for %d reads", sequence_names[op], POLL_LIMIT - 1);
    arm_command(POLL_LIMIT - 1, key_sts_end(0x0AA, 0), 2, key_sts_end(0x155, 3));
    uint32_t result = call_sequence(op, 0x155, 0, 1, k1, k2);
    check_value(name, result, 3);
    expect_command(name, op, 0x155, 0, 1, POLL_LIMIT - 1, 2, k1, k2);
    expect_fake(name, 1, 0);
  }
  report("key sequences give up behind a command that outlasts the poll bound, and write nothing", before);
}

/* A KEY_CMD write that gets PSLVERR leaves KEY_STS on the previous command. It is dropped on
   its own, or lost to another writer's command that was taken just ahead of it. */
static void test_key_refused(void) {
  int before = failures;
  int run = 0;
  uint32_t k1[8];
  uint32_t k2[8];

  for (uint32_t op = 1; op <= 3; op++) {
    for (int k = 0; k < KIDS; k++, run++) {
      uint32_t kid = kids[k];
      char name[128];

      fill_key(run, k1, k2);
      for (int p = 0; p < 3; p++) {
        int earlier = earlier_counts[(k + p) % 3];

        snprintf(name, sizeof(name), "%s kid %u refused, earlier %d prior %d", sequence_names[op], kid, earlier, p);
        arm_command(earlier, prior_sts(p, kid, 0), 0, key_sts_end(kid, 0));
        refuse_next = 1;
        uint32_t result = call_sequence(op, kid, 1, 1, k1, k2);
        check_value(name, result, IME_KEY_RESULT_REFUSED);
        expect_command(name, op, kid, 1, 1, earlier, 0, k1, k2);
        expect_fake(name, 0, 1);
      }

      for (int b = 0; b < BUSY_COUNTS; b++) {
        snprintf(name, sizeof(name), "%s kid %u lost to a command of kid %u busy %d", sequence_names[op], kid,
                 other_kid(kid), busy_counts[b]);
        arm_command(0, key_sts_end(kid, 0), 0, key_sts_end(kid, 0));
        intruder_busy = busy_counts[b];
        intruder_end = key_sts_end(other_kid(kid), 0);
        uint32_t result = call_sequence(op, kid, 0, 0, k1, k2);
        check_value(name, result, IME_KEY_RESULT_REFUSED);
        expect_command(name, op, kid, 0, 0, 0, busy_counts[b], k1, k2);
        expect_fake(name, 0, 1);
      }
    }
  }
  report("key sequences tell a refused KEY_CMD write from a command that ended", before);
}

/* A command taken and still BUSY at the poll bound, and one that ends on the last poll */
static void test_key_timeout(void) {
  static const int busy[] = {POLL_LIMIT, POLL_LIMIT + 9, POLL_LIMIT - 1};
  int before = failures;
  uint32_t k1[8];
  uint32_t k2[8];

  fill_key(11, k1, k2);
  for (uint32_t op = 1; op <= 3; op++) {
    for (int b = 0; b < 3; b++) {
      char name[96];

      snprintf(name, sizeof(name), "%s busy for %d reads", sequence_names[op], busy[b]);
      arm_command(0, 0, busy[b], key_sts_end(510, 4));
      uint32_t result = call_sequence(op, 510, 1, 0, k1, k2);
      check_value(name, result, busy[b] < POLL_LIMIT ? 4 : IME_KEY_RESULT_TIMEOUT);
      expect_command(name, op, 510, 1, 0, 0, busy[b], k1, k2);
      expect_fake(name, 1, 0);
    }
  }
  report("key sequences stop polling a taken command at the poll bound", before);
}

/* The header's own result values, which the interface does not give, must stay apart from
   each other and from the 4-bit KEY_STS CODE */
static void test_key_results(void) {
  static const struct {
    const char *macro;
    uint32_t value;
  } results[] = {
    {"IME_KEY_RESULT_BAD_KID", IME_KEY_RESULT_BAD_KID},
    {"IME_KEY_RESULT_BUSY", IME_KEY_RESULT_BUSY},
    {"IME_KEY_RESULT_REFUSED", IME_KEY_RESULT_REFUSED},
    {"IME_KEY_RESULT_TIMEOUT", IME_KEY_RESULT_TIMEOUT},
  };
  int before = failures;

  for (int i = 0; i < 4; i++) {
    note_checked(results[i].macro);
    if (results[i].value <= 15) {
      printf("FAIL %s is %u, a KEY_STS CODE value\n", results[i].macro, results[i].value);
      failures++;
    }
    for (int j = 0; j < i; j++) {
      if (results[i].value == results[j].value) {
        printf("FAIL %s equals %s\n", results[i].macro, results[j].macro);
        failures++;
      }
    }
  }
  report("key sequence results apart from each other and from every KEY_STS CODE", before);
}

static void test_key_info(void) {
  static const uint32_t info_kids[] = {0, 1, 0x0AA, 511};
  int before = failures;

  for (int k = 0; k < 4; k++) {
    for (uint32_t flags = 0; flags < 8; flags++) {
      uint32_t valid = flags & 1u;
      uint32_t mode = (flags >> 1) & 1u;
      uint32_t integrity = (flags >> 2) & 1u;
      access_t expected[2] = {{1, KEY_INFO, info_kids[k] << 16}, {0, KEY_INFO, 0}};
      char name[96];

      snprintf(name, sizeof(name), "ime_key_info kid %u valid %u mode %u integrity %u", info_kids[k], valid, mode,
               integrity);
      reset_trace();
      key_info_kid = 0x1FFu ^ info_kids[k];
      key_info_flags = valid | mode << 4 | integrity << 5;
      struct ime_key_flags result = ime_key_info(block, info_kids[k]);
      expect_trace(name, 0, expected, 2);
      check_value(name, result.valid, valid);
      check_value(name, result.mode, mode);
      check_value(name, result.integrity, integrity);
    }
  }
  report("ime_key_info", before);
}

static void test_port_allow(void) {
  static const uint32_t ranges[][2] = {{0, 511}, {1, 1}, {17, 300}, {511, 0}, {0x155, 0x0AA}};
  int before = failures;

  for (uint32_t port = 0; port <= 1; port++) {
    for (int r = 0; r < 5; r++) {
      access_t expected = {1, allow_offset[port], ranges[r][0] | ranges[r][1] << 16};
      char name[96];

      snprintf(name, sizeof(name), "ime_port_allow port %u kid_lo %u kid_hi %u", port, ranges[r][0], ranges[r][1]);
      reset_trace();
      ime_port_allow(block, port, ranges[r][0], ranges[r][1]);
      expect_trace(name, 0, &expected, 1);
    }
  }
  report("ime_port_allow", before);
}

static void test_port_share(void) {
  static const uint32_t settings[][2] = {{1, 4096}, {15, 0}, {7, 3500}, {0, 1}, {8, 4095}, {3, 2048}};
  int before = failures;

  for (uint32_t port = 0; port <= 1; port++) {
    for (int s = 0; s < 6; s++) {
      access_t expected = {1, share_offset[port], settings[s][0] | settings[s][1] << 16};
      char name[96];

      snprintf(name, sizeof(name), "ime_port_share port %u weight %u cap %u", port, settings[s][0], settings[s][1]);
      reset_trace();
      ime_port_share(block, port, settings[s][0], settings[s][1]);
      expect_trace(name, 0, &expected, 1);
    }
  }
  report("ime_port_share", before);
}

/* EDGE CASES */

/* The interface stores a CAP field above 4,096 as 4,096 and a WEIGHT of 0 as 1. What the
   sequence should write for a cap beyond the 13-bit field or a weight beyond the 4-bit field
   it does not say, so those cases are printed and not judged. */
static void test_share_edges(void) {
  static const uint32_t stored_caps[] = {4097, 5000, 8191};
  static const uint32_t wide_caps[] = {8192, 10000, 12288, 0xFFFFFFFFu};
  static const uint32_t wide_weights[] = {16, 17, 20, 0xFFFFFFFFu};
  int before = failures;

  for (int c = 0; c < 3; c++) {
    char name[96];

    snprintf(name, sizeof(name), "ime_port_share cap %u", stored_caps[c]);
    reset_trace();
    ime_port_share(block, 1, 5, stored_caps[c]);
    if (trace_count != 1 || !trace[0].write || trace[0].offset != share_offset[1]) {
      expect_trace(name, 0, &(access_t){1, share_offset[1], ANY_VALUE}, 1);
      continue;
    }
    uint32_t cap = (trace[0].value >> 16) & 0x1FFFu;
    check_value(name, cap > 4096 ? 4096 : cap, 4096);
    check_value(name, trace[0].value & field(3, 0), 5);
  }

  for (int c = 0; c < 4; c++) {
    char name[96];

    snprintf(name, sizeof(name), "ime_port_share cap %u", wide_caps[c]);
    reset_trace();
    ime_port_share(block, 0, 5, wide_caps[c]);
    expect_trace(name, 0, &(access_t){1, share_offset[0], ANY_VALUE}, 1);
    if (trace_count == 1) {
      check_value(name, trace[0].value & field(3, 0), 5);
      printf("NOTE %s writes CAP %u (interface open)\n", name, (trace[0].value >> 16) & 0x1FFFu);
    }
  }

  for (int w = 0; w < 4; w++) {
    char name[96];

    snprintf(name, sizeof(name), "ime_port_share weight %u cap 100", wide_weights[w]);
    reset_trace();
    ime_port_share(block, 0, wide_weights[w], 100);
    expect_trace(name, 0, &(access_t){1, share_offset[0], ANY_VALUE}, 1);
    if (trace_count == 1) {
      uint32_t weight = trace[0].value & field(3, 0);
      check_value(name, (trace[0].value >> 16) & 0x1FFFu, 100);
      printf("NOTE %s writes WEIGHT %u, stored as %u (interface open)\n", name, weight, weight ? weight : 1);
    }
  }
  report("ime_port_share edge cases the interface defines", before);
}

/* ERROR LOG */

static void test_err_pop(void) {
  static const struct {
    uint64_t addr;
    uint32_t kid;
    uint32_t port;
    uint32_t write;
    uint32_t cause;
  } entries[] = {
    {0xFFFFFFFFC0ull, 511, 1, 1, 9}, {0, 0, 0, 0, 8},           {0x1234567880ull, 0x0AA, 0, 1, 1},
    {0x8000000040ull, 0x155, 1, 0, 2}, {0x00FFFFFFC0ull, 1, 0, 0, 3}, {0x0100000000ull, 256, 1, 0, 4},
    {0x7F00000A40ull, 17, 0, 1, 5},  {0x55AA55AA00ull, 300, 1, 1, 6}, {0x0000001000ull, 2, 1, 1, 7},
  };
  int before = failures;
  struct ime_err entry;
  access_t empty_expected = {0, ERR_INFO, 0};

  reset_trace();
  err_info = 0;
  memset(&entry, 0x5A, sizeof(entry));
  int empty_result = ime_err_pop(block, &entry);
  expect_trace("ime_err_pop on an empty log", 0, &empty_expected, 1);

  for (int e = 0; e < 9; e++) {
    access_t order_lo[4] = {{0, ERR_INFO, 0}, {0, ERR_ADDR_LO, 0}, {0, ERR_ADDR_HI, 0}, {1, ERR_POP, ANY_VALUE}};
    access_t order_hi[4] = {{0, ERR_INFO, 0}, {0, ERR_ADDR_HI, 0}, {0, ERR_ADDR_LO, 0}, {1, ERR_POP, ANY_VALUE}};
    char name[96];

    snprintf(name, sizeof(name), "ime_err_pop cause %u kid %u port %u write %u", entries[e].cause, entries[e].kid,
             entries[e].port, entries[e].write);
    reset_trace();
    err_info = entries[e].kid | entries[e].port << 12 | entries[e].write << 13 | entries[e].cause << 16 | bit(31);
    err_addr_lo = (uint32_t)entries[e].addr;
    err_addr_hi = (uint32_t)(entries[e].addr >> 32);
    memset(&entry, 0x5A, sizeof(entry));
    int result = ime_err_pop(block, &entry);

    /* the table does not order the two address reads */
    if (!trace_matches(0, order_hi, 4)) expect_trace(name, 0, order_lo, 4);
    if (result == empty_result) {
      printf("FAIL %s: returns %d, as for an empty log\n", name, result);
      failures++;
    }
    if (entry.addr != entries[e].addr) {
      printf("FAIL %s: address %#llx, expected %#llx\n", name, (unsigned long long)entry.addr,
             (unsigned long long)entries[e].addr);
      failures++;
    }
    check_value(name, entry.kid, entries[e].kid);
    check_value(name, entry.port, entries[e].port);
    check_value(name, entry.write, entries[e].write);
    check_value(name, entry.cause, entries[e].cause);
  }
  err_info = 0;
  report("ime_err_pop on an empty and a valid log", before);
}

/* RE-KEY JOB */

/* REKEY_STATUS as the table lays it out */
static uint32_t rekey_status(uint32_t state, uint32_t stopping, uint32_t error, uint32_t refused, uint32_t code,
                             uint32_t holes) {
  return state | stopping << 2 | error << 3 | refused << 4 | code << 8 | holes << 16;
}

static uint32_t rekey_share_word(uint32_t weight, uint32_t cap, uint32_t contexts) {
  return weight | contexts << 4 | cap << 16;
}

static void test_rekey_share(void) {
  static const uint32_t settings[][3] = {
    {1, 4096, 8}, {15, 0, 16}, {7, 3500, 1}, {0, 1, 0}, {8, 4095, 12}, {3, 64, 5}, {1, 300, 16}, {2, 2048, 3},
  };
  int before = failures;

  for (int s = 0; s < 8; s++) {
    access_t expected = {1, REKEY_SHARE, rekey_share_word(settings[s][0], settings[s][1], settings[s][2])};
    char name[96];

    snprintf(name, sizeof(name), "ime_rekey_share weight %u cap %u contexts %u", settings[s][0], settings[s][1],
             settings[s][2]);
    reset_trace();
    ime_rekey_share(block, settings[s][0], settings[s][1], settings[s][2]);
    expect_trace(name, 0, &expected, 1);
  }
  report("ime_rekey_share", before);
}

/* A CAP above 4,096 is stored as 4,096, CONTEXTS 0 as 1 and above 16 as 16, WEIGHT 0 as 1. What
   the sequence writes beyond a field's width the interface leaves open, so the stored value is
   judged after those rules. */
static void test_rekey_share_edges(void) {
  static const uint32_t caps[] = {4097, 5000, 8191, 8192, 12288, 0xFFFFFFFFu};
  static const uint32_t contexts[] = {17, 20, 31, 32, 48, 0xFFFFFFFFu};
  int before = failures;

  for (int c = 0; c < 6; c++) {
    char name[96];

    snprintf(name, sizeof(name), "ime_rekey_share cap %u contexts %u", caps[c], contexts[c]);
    reset_trace();
    ime_rekey_share(block, 6, caps[c], contexts[c]);
    expect_trace(name, 0, &(access_t){1, REKEY_SHARE, ANY_VALUE}, 1);
    if (trace_count != 1) continue;
    uint32_t cap = (trace[0].value >> 16) & 0x1FFFu;
    uint32_t stored_contexts = (trace[0].value >> 4) & 0x1Fu;
    check_value(name, cap > 4096 ? 4096 : cap, 4096);
    check_value(name, stored_contexts == 0 ? 1 : stored_contexts > 16 ? 16 : stored_contexts, 16);
    check_value(name, trace[0].value & field(3, 0), 6);
  }

  /* a weight of 0 and contexts of 0 reach the register as written */
  reset_trace();
  ime_rekey_share(block, 0, 100, 0);
  expect_trace("ime_rekey_share weight 0 contexts 0", 0, &(access_t){1, REKEY_SHARE, rekey_share_word(0, 100, 0)},
               1);
  report("ime_rekey_share edge cases the interface defines", before);
}

/* The table names the five job registers before REKEY_CTRL and not their order, so they are
   compared as a set. */
static int expect_job_writes(const char *name, const uint32_t *values) {
  static const uint32_t offsets[5] = {REKEY_SRC, REKEY_DST, REKEY_BASE_LO, REKEY_BASE_HI, REKEY_LINES};
  int seen[5] = {0};
  int ok = trace_count >= 5;

  for (int i = 0; ok && i < 5; i++) {
    int slot = -1;
    for (int r = 0; r < 5; r++)
      if (trace[i].offset == offsets[r]) slot = r;
    if (!trace[i].write || slot < 0 || seen[slot] || trace[i].value != values[slot]) ok = 0;
    else seen[slot] = 1;
  }
  if (!ok) {
    printf("FAIL %s: the first five accesses are not writes of SRC %#x, DST %#x, BASE_LO %#x, BASE_HI %#x and "
           "LINES %#x\n",
           name, values[0], values[1], values[2], values[3], values[4]);
    print_trace();
    failures++;
  }
  return 5;
}

/* REKEY_STATUS words after a REKEY_CTRL write: taken, then every refusal code, with other fields set */
static uint32_t ctrl_outcome(int n, uint32_t *refused, uint32_t *code) {
  static const uint32_t states[] = {1, 0, 2, 3};

  *refused = n == 0 ? 0 : 1;
  *code = n == 0 ? 0 : (uint32_t)n;
  return rekey_status(states[n % 4], (uint32_t)n & 1u, (uint32_t)(n >> 1) & 1u, *refused, *code,
                      (uint32_t)(n * 7 + 3) % 17);
}

static void check_reply(const char *name, struct ime_rekey_reply reply, uint32_t refused, uint32_t code) {
  char what[128];

  snprintf(what, sizeof(what), "%s REFUSED", name);
  check_value(what, reply.refused, refused);
  snprintf(what, sizeof(what), "%s CODE", name);
  check_value(what, reply.code, code);
}

static void test_rekey_start(void) {
  static const struct {
    uint32_t src;
    uint32_t dst;
    uint64_t base_line;
    uint32_t lines;
  } jobs[] = {
    {1, 2, 0, 1},
    {0, 40, 0x1000, 4096},
    {40, 0, 0x3FFFFFFFFull, 1},
    {511, 0x0AA, 0x200000000ull, 0xFFFFFFFFu},
    {0x155, 256, 0x123456789ull, 0x10000},
    {17, 17, 0x0FFFFFFFFull, 0},
    {300, 510, 0x100000000ull, 77},
  };
  int before = failures;

  for (int j = 0; j < 7; j++) {
    for (int n = 0; n <= 9; n++) {
      uint32_t refused;
      uint32_t code;
      uint32_t values[5] = {jobs[j].src, jobs[j].dst, (uint32_t)jobs[j].base_line,
                            (uint32_t)(jobs[j].base_line >> 32), jobs[j].lines};
      access_t tail[2] = {{1, REKEY_CTRL, bit(0)}, {0, REKEY_STATUS, 0}};
      char name[128];

      snprintf(name, sizeof(name), "ime_rekey_start src %u dst %u base %#llx lines %u code %d", jobs[j].src,
               jobs[j].dst, (unsigned long long)jobs[j].base_line, jobs[j].lines, n);
      reset_trace();
      rekey_status_final = ctrl_outcome(n, &refused, &code);
      struct ime_rekey_reply reply = ime_rekey_start(block, jobs[j].src, jobs[j].dst, jobs[j].base_line, jobs[j].lines);
      int from = expect_job_writes(name, values);
      expect_trace(name, from, tail, 2);
      check_reply(name, reply, refused, code);
    }
  }
  report("ime_rekey_start, taken and refused with every code", before);
}

static void test_rekey_commands(void) {
  static const struct {
    const char *name;
    struct ime_rekey_reply (*sequence)(volatile void *);
    uint32_t command;
  } commands[] = {
    {"ime_rekey_stop", ime_rekey_stop, 1u << 1},
    {"ime_rekey_resume", ime_rekey_resume, 1u << 2},
    {"ime_rekey_release", ime_rekey_release, 1u << 3},
  };
  int before = failures;

  for (int c = 0; c < 3; c++) {
    for (int n = 0; n <= 9; n++) {
      uint32_t refused;
      uint32_t code;
      access_t expected[2] = {{1, REKEY_CTRL, commands[c].command}, {0, REKEY_STATUS, 0}};
      char name[96];

      snprintf(name, sizeof(name), "%s code %d", commands[c].name, n);
      reset_trace();
      rekey_status_final = ctrl_outcome(n, &refused, &code);
      struct ime_rekey_reply reply = commands[c].sequence(block);
      expect_trace(name, 0, expected, 2);
      check_reply(name, reply, refused, code);
    }
  }
  report("ime_rekey_stop, ime_rekey_resume and ime_rekey_release", before);
}

static void test_rekey_wait(void) {
  static const uint64_t ptrs[] = {0, 1, 0x1000, 0xFFFFFFFFull, 0x100000000ull, 0x3FFFFFFFFull, 0x2ABCDEF01ull,
                                  0x400000000ull};
  int before = failures;
  int run = 0;

  for (uint32_t state = 2; state <= 3; state++) {
    for (uint32_t error = 0; error <= 1; error++) {
      for (int b = 0; b < BUSY_COUNTS; b++, run++) {
        uint64_t ptr = ptrs[run % 8];
        uint32_t holes = (uint32_t)(run * 5) % 17;
        int busy = busy_counts[b];
        access_t order_lo[8];
        access_t order_hi[8];
        char name[128];

        snprintf(name, sizeof(name), "ime_rekey_wait state %u error %u holes %u busy %d ptr %#llx", state, error,
                 holes, busy, (unsigned long long)ptr);
        reset_trace();
        /* ERROR and HOLES already show while RUNNING */
        running_reads = busy;
        rekey_status_running = rekey_status(1, 0, error, 0, 0, holes);
        rekey_status_final = rekey_status(state, 0, error, run & 1, run & 1 ? 8 : 0, holes);
        rekey_ptr_lo = (uint32_t)ptr;
        rekey_ptr_hi = (uint32_t)(ptr >> 32);
        struct ime_rekey_end end = ime_rekey_wait(block);
        /* the table does not order the two PTR reads */
        for (int i = 0; i <= busy; i++) order_lo[i] = order_hi[i] = (access_t){0, REKEY_STATUS, 0};
        order_lo[busy + 1] = order_hi[busy + 2] = (access_t){0, REKEY_PTR_LO, 0};
        order_lo[busy + 2] = order_hi[busy + 1] = (access_t){0, REKEY_PTR_HI, 0};
        if (!trace_matches(0, order_hi, busy + 3)) expect_trace(name, 0, order_lo, busy + 3);
        check_value(name, end.state, state);
        check_value(name, end.error, error);
        check_value(name, end.holes, holes);
        if (end.ptr != ptr) {
          printf("FAIL %s: PTR %#llx, expected %#llx\n", name, (unsigned long long)end.ptr, (unsigned long long)ptr);
          failures++;
        }
      }
    }
  }
  report("ime_rekey_wait on DONE and STOPPED", before);
}

int run_regs_direct(void);

int run_regs_tests(const char *header_path) {
  test_offsets();
  test_fields();
  test_key_results();
  test_header_scan(header_path);
  test_key_commands();
  test_key_bad_kid();
  test_key_busy();
  test_key_refused();
  test_key_timeout();
  test_key_info();
  test_port_allow();
  test_port_share();
  test_share_edges();
  test_err_pop();
  test_rekey_share();
  test_rekey_share_edges();
  test_rekey_start();
  test_rekey_commands();
  test_rekey_wait();
  return failures + run_regs_direct();
}
