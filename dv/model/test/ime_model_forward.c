#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "ime_dpi_util.h"
#include "ime_model.h"
#include "ime_xts.h"

#define OKAY   0
#define SLVERR 2
#define FULL   (~0ull)

#define CAUSE_KEY_UE 3
#define CAUSE_DS_RD  4
#define CAUSE_DS_WR  5
#define CAUSE_MAC    9
#define BANK_RK2     0
#define BANK_RK1D    1
#define BANK_WK1     3
#define BANK_RMAC    4

#define FWD_CTRL     0x01C
#define PORT0_RD_FWD 0x160
#define REKEY_SRC    0x180
#define REKEY_DST    0x184
#define REKEY_BASE   0x188
#define REKEY_LINES  0x190
#define REKEY_CTRL   0x198
#define REKEY_STATUS 0x19C

typedef struct {
  int kid;
  int mode; /* 0 XTS-128, 1 XTS-256 */
  int integrity;
  uint8_t k1[IME_KEY_BYTES];
  uint8_t k2[IME_KEY_BYTES];
} fwd_key_t;

static int failures;
static int mark;
static int register_mark;
static unsigned long long clock_cycle;
static int next_tag;
static uint64_t random_state = 0x9e3779b97f4a7c15ull;

static uint64_t next_random(void) {
  random_state ^= random_state << 13;
  random_state ^= random_state >> 7;
  random_state ^= random_state << 17;
  return random_state;
}

static void random_line(uint8_t *data) {
  for (int b = 0; b < IME_LINE_BYTES; b++) data[b] = (uint8_t)next_random();
}

/* EXPECTATIONS */

static void begin(void) {
  mark = model_error_count();
  register_mark = model_fwd_faults();
}

static int found(void) { return model_error_count() - mark + model_fwd_faults() - register_mark; }

static void expect_clean(const char *name) {
  if (found()) {
    printf("FAIL %s: model reported %d errors on a legal sequence\n", name, found());
    failures++;
  }
  begin();
}

static void expect_fault(const char *name) {
  if (!found()) {
    printf("FAIL %s: model accepted an illegal outcome\n", name);
    failures++;
  }
  begin();
}

static void tick(int cycles) {
  clock_cycle += (unsigned long long)cycles;
  model_set_cycle(clock_cycle);
}

static void fresh(void) {
  model_reset();
  model_memory_clear();
  clock_cycle = 0;
  tick(1);
  begin();
}

/* KEYS */

static unsigned word_of(const uint8_t *bytes) {
  return (unsigned)bytes[0] | (unsigned)bytes[1] << 8 | (unsigned)bytes[2] << 16 | (unsigned)bytes[3] << 24;
}

static int key_status(int kid, int busy, int switched, int done) {
  return kid << 16 | done << 2 | switched << 1 | busy;
}

/* KEY_CMD write and the KEY_STS read that shows the switch; the command ends with key_done */
static void key_switch(fwd_key_t *key, int kid, int mode, int integrity) {
  int bytes = mode ? 32 : 16;

  memset(key, 0, sizeof(*key));
  key->kid = kid;
  key->mode = mode;
  key->integrity = integrity;
  for (int b = 0; b < bytes; b++) {
    key->k1[b] = (uint8_t)next_random();
    key->k2[b] = (uint8_t)next_random();
  }
  for (int b = 0; b < bytes; b += 4) {
    model_key_data(b / 4, (int)word_of(key->k1 + b));
    model_key_data(8 + b / 4, (int)word_of(key->k2 + b));
  }
  model_key_command(1, mode, kid, integrity);
  model_key_status(key_status(kid, 1, 1, 0));
}

static void key_done(int kid) { model_key_status(key_status(kid, 0, 1, 1)); }

static void program(fwd_key_t *key, int kid, int mode, int integrity) {
  key_switch(key, kid, mode, integrity);
  key_done(kid);
}

static void encrypt(const fwd_key_t *key, uint64_t addr, const uint8_t *plain, uint8_t *cipher) {
  ime_xts_encrypt_line(key->k1, key->k2, key->mode ? 8 : 4, addr >> 6, plain, cipher);
}

static void decrypt(const fwd_key_t *key, uint64_t addr, const uint8_t *cipher, uint8_t *plain) {
  ime_xts_decrypt_line(key->k1, key->k2, key->mode ? 8 : 4, addr >> 6, cipher, plain);
}

/* PORTS AND CONTROLLER */

static void write_begin(int port, int id, uint64_t addr, int kid, const uint8_t *plain) {
  uint32_t words[16];

  model_req_begin(port, 1, id, addr, 0, 6, 1, kid);
  ime_bytes_to_sv(plain, words, IME_LINE_BYTES);
  model_w_beat(port, words, FULL, 1);
}

/* Controller write of the line and its B; returns the stored ciphertext */
static void write_issue(const fwd_key_t *key, uint64_t addr, const uint8_t *plain, int resp, uint8_t *cipher) {
  uint32_t words[16];
  int id = 1 << 7 | (next_tag++ % 96);
  int mac;

  encrypt(key, addr, plain, cipher);
  ime_bytes_to_sv(cipher, words, IME_LINE_BYTES);
  mac = model_line_mac(key->kid, addr, words);
  model_ds_write(id, addr, words, resp, mac);
  model_ds_b(id);
}

static void read_begin(int port, int id, uint64_t addr, int kid) { model_req_begin(port, 0, id, addr, 0, 6, 1, kid); }

/* Write ID 1 on port 0, reads ID 2 upwards of its line and key ID behind it, then the time a forward takes */
static void write_then_reads(int read_port, int reads, uint64_t addr, int kid, const uint8_t *plain) {
  write_begin(0, 1, addr, kid, plain);
  for (int read = 0; read < reads; read++) read_begin(read_port, 2 + read, addr, kid);
  tick(12);
}

/* Controller read of what the controller holds */
static void controller_read(uint64_t addr, const uint8_t *cipher, int mac) {
  uint32_t words[16];

  ime_bytes_to_sv(cipher, words, IME_LINE_BYTES);
  model_ds_read(next_tag++ % 128, addr, words, OKAY, mac);
}

static void r_beat(int port, int id, const uint8_t *data, int resp) {
  uint32_t words[16];

  ime_bytes_to_sv(data, words, IME_LINE_BYTES);
  model_r_check(port, id, words, resp, 1);
}

static void initial_cipher(uint64_t addr, uint8_t *cipher) {
  uint32_t words[16];

  model_initial_line(addr, words);
  ime_sv_to_bytes(words, cipher, IME_LINE_BYTES);
}

static void report(const char *group, int before) {
  if (failures == before) printf("PASS model: %s\n", group);
}

/* A READ BEHIND A WRITE IN FLIGHT */

static void test_forward_basic(void) {
  fwd_key_t key;
  uint8_t plain[IME_LINE_BYTES];
  uint8_t cipher[IME_LINE_BYTES];
  uint64_t addr = 0x40000;
  int low;
  int high;
  int before = failures;

  fresh();
  program(&key, 5, 1, 0);
  expect_clean("program kid 5");

  random_line(plain);
  write_begin(0, 1, addr, 5, plain);
  tick(30);
  read_begin(1, 2, addr, 5);
  tick(12);
  r_beat(1, 2, plain, OKAY);
  expect_clean("read forwarded from a write in flight, no controller read");
  tick(40);
  write_issue(&key, addr, plain, OKAY, cipher);
  model_b_check(0, 1, OKAY);
  model_final_check();
  expect_clean("the write completes after the forward");

  if (!model_fwd_bounds(1, &low, &high) || low != 1 || high != 1) {
    printf("FAIL PORT1_RD_FWD bounds %d to %d after one forwarded read, expected 1\n", low, high);
    failures++;
  }
  model_csr_read(PORT0_RD_FWD + 4, 1, 0);
  expect_clean("PORT1_RD_FWD reads 1");
  model_csr_read(PORT0_RD_FWD + 4, 0, 0);
  expect_fault("PORT1_RD_FWD reads 0 after a read that only a forward explains");
  model_csr_read(PORT0_RD_FWD, 1, 0);
  expect_fault("PORT0_RD_FWD counts a read of port 1");
  model_csr_write(PORT0_RD_FWD + 4, 0, 15, 0);
  model_csr_read(PORT0_RD_FWD + 4, 0, 0);
  expect_clean("PORT1_RD_FWD cleared by a write");

  /* a read handshaken after the write left the engine reads the controller */
  read_begin(0, 3, addr, 5);
  tick(12);
  r_beat(0, 3, plain, OKAY);
  expect_fault("read handshaken after the write's controller B, answered without a controller read");
  fresh();
  report("read forwarded from a write in flight", before);
}

/* SAME KEY ID AND SAME KEY */

static void test_forward_key(void) {
  fwd_key_t key5;
  fwd_key_t key6;
  fwd_key_t key5_new;
  uint8_t plain[IME_LINE_BYTES];
  uint8_t cipher[IME_LINE_BYTES];
  uint8_t back[IME_LINE_BYTES];
  uint64_t addr = 0x80000;
  int before = failures;

  fresh();
  program(&key5, 5, 0, 0);
  program(&key6, 6, 1, 0);
  expect_clean("program kid 5 and 6");

  /* a read of another key ID gets the controller's line under its own key */
  random_line(plain);
  write_begin(0, 1, addr, 5, plain);
  read_begin(1, 2, addr, 6);
  tick(12);
  r_beat(1, 2, plain, OKAY);
  expect_fault("read of kid 6 returns the plaintext of a kid 5 write in flight");
  fresh();
  program(&key5, 5, 0, 0);
  program(&key6, 6, 1, 0);
  write_begin(0, 1, addr, 5, plain);
  read_begin(1, 2, addr, 6);
  write_issue(&key5, addr, plain, OKAY, cipher);
  model_b_check(0, 1, OKAY);
  controller_read(addr, cipher, 0);
  decrypt(&key6, addr, cipher, back);
  r_beat(1, 2, back, OKAY);
  model_final_check();
  expect_clean("read of kid 6 behind a kid 5 write, from the controller");

  /* a switch of kid 5 while its write waits: a read after the switch uses the new key */
  fresh();
  program(&key5, 5, 0, 0);
  random_line(plain);
  write_begin(0, 1, addr, 5, plain);
  read_begin(1, 2, addr, 5);
  tick(3);
  key_switch(&key5_new, 5, 1, 0);
  tick(3);
  read_begin(1, 3, addr, 5);
  tick(10);
  r_beat(1, 2, plain, OKAY);
  expect_clean("read handshaken before the switch forwarded from the old-key write");
  r_beat(1, 3, plain, OKAY);
  expect_fault("read handshaken after the switch forwarded from the old-key write");
  fresh();
  report("forwarding only within one key ID and key", before);
}

/* WRITES THAT FAIL */

static void test_forward_failures(void) {
  fwd_key_t key;
  uint8_t plain[IME_LINE_BYTES];
  uint8_t old_cipher[IME_LINE_BYTES];
  uint8_t old_plain[IME_LINE_BYTES];
  uint8_t cipher[IME_LINE_BYTES];
  uint8_t mix[IME_LINE_BYTES];
  uint64_t addr = 0xc0000;
  int before = failures;

  /* KEY_UE on W-K1: the write never gives its data to a read */
  fresh();
  program(&key, 9, 0, 0);
  initial_cipher(addr, old_cipher);
  decrypt(&key, addr, old_cipher, old_plain);
  random_line(plain);
  model_key_fault_bank(9, BANK_WK1);
  write_then_reads(1, 2, addr, 9, plain);
  r_beat(1, 2, plain, OKAY);
  expect_fault("read returns the data of a write whose W-K1 word is uncorrectable");
  controller_read(addr, old_cipher, model_initial_mac(addr));
  r_beat(1, 3, old_plain, OKAY);
  model_b_check(0, 1, SLVERR);
  model_err_entry(addr, 9, 0, 1, CAUSE_KEY_UE);
  expect_clean("read of the old line beside a write that fails with KEY_UE");

  /* the same found only at the write's B */
  fresh();
  program(&key, 9, 0, 0);
  write_then_reads(1, 1, addr, 9, plain);
  r_beat(1, 2, plain, OKAY);
  expect_clean("read forwarded before the write's fate is known");
  model_key_fault_bank(9, BANK_WK1);
  model_b_check(0, 1, SLVERR);
  model_err_entry(addr, 9, 0, 1, CAUSE_KEY_UE);
  expect_fault("write fails before issue after a read returned its data");

  /* DS_WR after the forward: the write's data or the controller's line, never a mix */
  fresh();
  program(&key, 9, 1, 0);
  initial_cipher(addr, old_cipher);
  decrypt(&key, addr, old_cipher, old_plain);
  random_line(plain);
  write_then_reads(1, 4, addr, 9, plain);
  r_beat(1, 2, plain, OKAY);
  expect_clean("read forwarded from a write that will end in DS_WR");
  write_issue(&key, addr, plain, SLVERR, cipher);
  model_b_check(0, 1, SLVERR);
  model_err_entry(addr, 9, 0, 1, CAUSE_DS_WR);
  controller_read(addr, old_cipher, model_initial_mac(addr));
  r_beat(1, 3, old_plain, OKAY);
  expect_clean("read after DS_WR returns the line the controller kept");
  r_beat(1, 4, plain, OKAY);
  expect_clean("read ordered before DS_WR returns the write's data");
  memcpy(mix, plain, 32);
  memcpy(mix + 32, old_plain + 32, 32);
  r_beat(1, 5, mix, OKAY);
  expect_fault("read after DS_WR returns a mix of the write and the kept line");
  fresh();
  report("forwarding from writes that fail", before);
}

/* INTEGRITY, R-K2 AND FWD_CTRL */

static void test_forward_outcomes(void) {
  fwd_key_t key;
  uint8_t plain[IME_LINE_BYTES];
  uint8_t cipher[IME_LINE_BYTES];
  uint8_t zero[IME_LINE_BYTES] = {0};
  uint64_t addr = 0x100000;
  int before = failures;

  /* a forwarded read of an integrity key ID checks no MAC */
  fresh();
  program(&key, 12, 1, 1);
  random_line(plain);
  write_then_reads(0, 2, addr, 12, plain);
  r_beat(0, 2, plain, OKAY);
  expect_clean("forwarded read of an integrity key ID returns OKAY");
  r_beat(0, 3, zero, SLVERR);
  expect_fault("forwarded read of an integrity key ID returns SLVERR with no controller read");
  fresh();

  /* R-K2 uncorrectable: SLVERR and KEY_UE, never the data */
  program(&key, 12, 0, 0);
  model_key_fault_bank(12, BANK_RK2);
  write_then_reads(1, 2, addr, 12, plain);
  r_beat(1, 2, zero, SLVERR);
  expect_clean("read with a bad R-K2 word behind a write in flight fails with KEY_UE");
  r_beat(1, 3, plain, OKAY);
  expect_fault("read with a bad R-K2 word returns the forwarded data");
  fresh();

  /* FWD_CTRL: reset 1, a clear stops forwarding two cycles after its access phase */
  program(&key, 12, 0, 0);
  model_csr_read(FWD_CTRL, 1, 0);
  expect_clean("FWD_CTRL reads 1 after reset");
  model_csr_read(FWD_CTRL, 0, 0);
  expect_fault("FWD_CTRL reads 0 after reset");
  model_csr_write(FWD_CTRL, 0, 15, 0);
  model_csr_read(FWD_CTRL, 0, 0);
  expect_clean("FWD_CTRL reads 0 after a clear");
  model_csr_write(FWD_CTRL, 0, 15, 1);
  expect_fault("FWD_CTRL write returns PSLVERR");
  tick(3);
  write_then_reads(1, 2, addr, 12, plain);
  r_beat(1, 2, plain, OKAY);
  expect_fault("read handshaken after FWD_CTRL.ENABLE was cleared is forwarded");
  write_issue(&key, addr, plain, OKAY, cipher);
  model_b_check(0, 1, OKAY);
  controller_read(addr, cipher, 0);
  r_beat(1, 3, plain, OKAY);
  expect_clean("read with forwarding off waits for the write and reads the controller");
  model_csr_write(FWD_CTRL, 1, 15, 0);
  tick(2);
  random_line(plain);
  write_then_reads(1, 1, addr, 12, plain);
  r_beat(1, 2, plain, OKAY);
  write_issue(&key, addr, plain, OKAY, cipher);
  model_b_check(0, 1, OKAY);
  model_final_check();
  expect_clean("forwarding again after FWD_CTRL.ENABLE is set");
  report("forwarded read outcomes and FWD_CTRL", before);
}

/* A read answered from a forward may lend the controller read it matched to another read that needs it */
static void test_forward_loan(void) {
  fwd_key_t key;
  uint8_t plain[IME_LINE_BYTES];
  uint8_t cipher[IME_LINE_BYTES];
  uint64_t addr = 0x140000;
  int before = failures;

  fresh();
  program(&key, 20, 0, 0);
  random_line(plain);
  write_then_reads(1, 1, addr, 20, plain);
  write_issue(&key, addr, plain, OKAY, cipher);
  model_b_check(0, 1, OKAY);
  read_begin(1, 3, addr, 20);
  controller_read(addr, cipher, 0);
  r_beat(1, 2, plain, OKAY);
  r_beat(1, 3, plain, OKAY);
  model_final_check();
  expect_clean("forwarded read first, then the read that owns the controller read");
  read_begin(1, 4, addr, 20);
  r_beat(1, 4, plain, OKAY);
  expect_fault("a third read of the line with no controller read of its own");
  fresh();
  report("controller reads lent by forwarded reads", before);
}

/* PORTn_RD_FWD once the forwarded read is certain */
static void expect_taken_back(const char *name, int port) {
  int low;
  int high;

  if (!model_fwd_bounds(port, &low, &high) || low != 1) {
    printf("FAIL %s: PORT%d_RD_FWD lower bound %d, expected 1\n", name, port, low);
    failures++;
  }
  model_csr_read(PORT0_RD_FWD + 4 * port, 0, 0);
  expect_fault("PORTn_RD_FWD reads 0 after the loan was taken back");
}

/* Forwarded read first_id, then read first_id + 1 failing after the controller read lent to the first and
   taking it back, then read first_id + 2, which that controller read can no longer explain */
static void failing_read_takes_back(uint64_t addr, int first_id, int log_kid, int cause, const uint8_t *plain,
                                    const char *clean, const char *taken, const char *fault) {
  uint8_t zero[IME_LINE_BYTES] = {0};

  r_beat(1, first_id, plain, OKAY);
  r_beat(1, first_id + 1, zero, SLVERR);
  model_err_entry(addr, log_kid, 1, 0, cause);
  expect_clean(clean);
  expect_taken_back(taken, 1);
  r_beat(1, first_id + 2, plain, OKAY);
  expect_fault(fault);
}

/* A read that fails after its own controller read takes that read back from a forwarded read it was lent to */
static void test_forward_loan_failures(void) {
  fwd_key_t key;
  fwd_key_t src;
  fwd_key_t dst;
  uint8_t plain[IME_LINE_BYTES];
  uint8_t cipher[IME_LINE_BYTES];
  uint8_t zero[IME_LINE_BYTES] = {0};
  uint32_t words[16];
  uint64_t base = 0x180000;
  uint64_t addr = base + 2 * 64;
  int before = failures;

  /* KEY_UE on R-K1D */
  fresh();
  program(&key, 20, 0, 0);
  random_line(plain);
  write_then_reads(1, 1, addr, 20, plain);
  model_key_fault_bank(20, BANK_RK1D);
  write_issue(&key, addr, plain, OKAY, cipher);
  model_b_check(0, 1, OKAY);
  read_begin(1, 3, addr, 20);
  read_begin(1, 4, addr, 20);
  controller_read(addr, cipher, 0);
  failing_read_takes_back(addr, 2, 20, CAUSE_KEY_UE, plain,
                          "forwarded read, then a read that fails on R-K1D after the lent controller read",
                          "read failing with KEY_UE after R-K1D",
                          "a third read answered from the controller read that the KEY_UE read took back");

  /* a bad R-K2 word fails the read before its controller read, so the loan stays */
  fresh();
  program(&key, 20, 0, 0);
  write_then_reads(1, 1, addr, 20, plain);
  model_key_fault_bank(20, BANK_RK2);
  write_issue(&key, addr, plain, OKAY, cipher);
  model_b_check(0, 1, OKAY);
  read_begin(1, 3, addr, 20);
  controller_read(addr, cipher, 0);
  r_beat(1, 2, plain, OKAY);
  r_beat(1, 3, zero, SLVERR);
  model_err_entry(addr, 20, 1, 0, CAUSE_KEY_UE);
  model_csr_read(PORT0_RD_FWD + 4, 0, 0);
  expect_clean("read failing on R-K2 leaves the controller read lent, so no read was forwarded for certain");

  /* MAC failure of a line the remap serves, the write and the forwarded read of a key ID outside the job */
  fresh();
  program(&src, 5, 0, 1);
  program(&dst, 6, 1, 1);
  program(&key, 7, 0, 0);
  model_csr_write(REKEY_SRC, 5, 15, 0);
  model_csr_write(REKEY_DST, 6, 15, 0);
  model_csr_write(REKEY_BASE, (int)(base >> 6), 15, 0);
  model_csr_write(REKEY_LINES, 4, 15, 0);
  model_csr_write(REKEY_CTRL, 1, 15, 0);
  tick(1);
  model_csr_read(REKEY_STATUS, 1, 0);
  expect_clean("re-key job over the line started");
  random_line(plain);
  write_then_reads(1, 1, addr, 7, plain);
  write_issue(&key, addr, plain, OKAY, cipher);
  model_b_check(0, 1, OKAY);
  read_begin(1, 3, addr, 5);
  read_begin(1, 4, addr, 7);
  controller_read(addr, cipher, 0);
  failing_read_takes_back(addr, 2, 5, CAUSE_MAC, plain,
                          "forwarded read, then a remapped read that fails the MAC of the lent controller read",
                          "remapped read failing its MAC",
                          "a third read answered from the controller read that the remapped read took back");

  /* KEY_UE on R-K1D of SRC, which serves the line for both key IDs of the job */
  model_key_fault_bank(5, BANK_RK1D);
  model_csr_write(PORT0_RD_FWD + 4, 0, 15, 0);
  addr += 64;
  random_line(plain);
  write_begin(0, 5, addr, 5, plain);
  read_begin(1, 6, addr, 5);
  tick(12);
  write_issue(&src, addr, plain, OKAY, cipher);
  model_b_check(0, 5, OKAY);
  read_begin(1, 7, addr, 6);
  read_begin(1, 8, addr, 5);
  ime_bytes_to_sv(cipher, words, IME_LINE_BYTES);
  controller_read(addr, cipher, model_line_mac(5, addr, words));
  failing_read_takes_back(
      addr, 6, 5, CAUSE_KEY_UE, plain,
      "forwarded read, then a remapped read that fails on R-K1D after the lent controller read",
      "remapped read failing with KEY_UE after R-K1D",
      "a third read answered from the controller read that the remapped KEY_UE read took back");
  fresh();
  report("lent controller reads taken back by failing reads", before);
}

/* Controller read that came back with an error */
static void controller_read_error(uint64_t addr) {
  uint32_t words[16] = {0};

  model_ds_read(next_tag++ % 128, addr, words, SLVERR, 0);
}

/* KEY WORDS AND LENT READS */

static void test_key_words(void) {
  fwd_key_t key20;
  fwd_key_t key21;
  uint8_t plain[IME_LINE_BYTES];
  uint8_t other[IME_LINE_BYTES];
  uint8_t cipher[IME_LINE_BYTES];
  uint8_t other_cipher[IME_LINE_BYTES];
  uint8_t zero[IME_LINE_BYTES] = {0};
  uint64_t addr = 0x1c0000;
  int low;
  int high;
  int before = failures;

  /* a bad R-K2 word fails the read before issue, so the controller read is the other key ID's */
  fresh();
  program(&key20, 20, 0, 0);
  program(&key21, 21, 1, 0);
  model_key_fault_bank(20, BANK_RK2);
  initial_cipher(addr, cipher);
  decrypt(&key21, addr, cipher, plain);
  read_begin(1, 2, addr, 20);
  read_begin(1, 3, addr, 21);
  tick(20);
  controller_read(addr, cipher, model_initial_mac(addr));
  r_beat(1, 2, zero, SLVERR);
  model_err_entry(addr, 20, 1, 0, CAUSE_KEY_UE);
  r_beat(1, 3, plain, OKAY);
  model_final_check();
  expect_clean("read failing on R-K2 leaves the controller read to the read of another key ID");

  fresh();
  program(&key20, 20, 0, 0);
  program(&key21, 21, 1, 0);
  model_key_fault_bank(20, BANK_RK2);
  read_begin(1, 2, addr, 20);
  read_begin(1, 3, addr, 21);
  tick(20);
  controller_read_error(addr);
  r_beat(1, 2, zero, SLVERR);
  model_err_entry(addr, 20, 1, 0, CAUSE_KEY_UE);
  r_beat(1, 3, zero, SLVERR);
  model_err_entry(addr, 21, 1, 0, CAUSE_DS_RD);
  model_final_check();
  expect_clean("read failing on R-K2 beside a read whose controller read came back with an error");

  /* R-K2 alone went bad after the handshake, so a KEY_UE can only have come from it */
  fresh();
  program(&key20, 20, 0, 0);
  program(&key21, 21, 1, 0);
  initial_cipher(addr, cipher);
  decrypt(&key21, addr, cipher, plain);
  read_begin(1, 2, addr, 20);
  read_begin(1, 3, addr, 21);
  model_key_fault_bank(20, BANK_RK2);
  tick(20);
  controller_read(addr, cipher, model_initial_mac(addr));
  r_beat(1, 2, zero, SLVERR);
  model_err_entry(addr, 20, 1, 0, CAUSE_KEY_UE);
  r_beat(1, 3, plain, OKAY);
  model_final_check();
  expect_clean("read failing on an R-K2 word that went bad after its handshake made no controller read");

  /* R-MAC is never read without integrity */
  fresh();
  program(&key20, 20, 0, 0);
  model_key_fault_bank(20, BANK_RMAC);
  read_begin(1, 2, addr, 20);
  tick(20);
  controller_read(addr, cipher, model_initial_mac(addr));
  r_beat(1, 2, zero, SLVERR);
  model_err_entry(addr, 20, 1, 0, CAUSE_KEY_UE);
  expect_fault("read without integrity fails with KEY_UE on a bad R-MAC word");

  /* a bad R-K1D word is found after the controller read, so there must be one */
  fresh();
  program(&key20, 20, 0, 0);
  model_key_fault_bank(20, BANK_RK1D);
  read_begin(1, 2, addr, 20);
  tick(20);
  r_beat(1, 2, zero, SLVERR);
  model_err_entry(addr, 20, 1, 0, CAUSE_KEY_UE);
  expect_fault("read fails on R-K1D without a controller read of its line");

  /* an OKAY line from the controller needs good R-K1D and R-MAC words after the controller read */
  fresh();
  program(&key20, 20, 0, 1);
  initial_cipher(addr, cipher);
  decrypt(&key20, addr, cipher, plain);
  read_begin(1, 2, addr, 20);
  read_begin(1, 3, addr, 20);
  tick(20);
  controller_read(addr, cipher, model_initial_mac(addr));
  model_key_fault_bank(20, BANK_RMAC);
  r_beat(1, 2, zero, SLVERR);
  model_err_entry(addr, 20, 1, 0, CAUSE_KEY_UE);
  expect_clean("read failing on R-MAC that went bad after its controller read");
  fresh();
  program(&key20, 20, 0, 0);
  initial_cipher(addr, cipher);
  decrypt(&key20, addr, cipher, plain);
  read_begin(1, 2, addr, 20);
  tick(20);
  controller_read(addr, cipher, model_initial_mac(addr));
  model_key_fault_bank(20, BANK_RK1D);
  r_beat(1, 2, plain, OKAY);
  model_final_check();
  expect_clean("OKAY read whose R-K1D word went bad after its controller read");
  fresh();
  program(&key20, 20, 0, 0);
  decrypt(&key20, addr, cipher, plain);
  model_key_fault_bank(20, BANK_RK1D);
  read_begin(1, 2, addr, 20);
  tick(20);
  controller_read(addr, cipher, model_initial_mac(addr));
  r_beat(1, 2, plain, OKAY);
  expect_fault("OKAY read from the controller with an R-K1D word that was bad before the controller read");

  /* the failed read's own controller read was the lent one, and a later read needs the free one */
  fresh();
  program(&key20, 20, 0, 0);
  program(&key21, 21, 1, 0);
  random_line(plain);
  random_line(other);
  write_then_reads(1, 2, addr, 20, plain);
  write_issue(&key20, addr, plain, OKAY, cipher);
  model_b_check(0, 1, OKAY);
  controller_read(addr, cipher, 0);
  model_key_fault_bank(20, BANK_RK1D);
  write_begin(0, 5, addr, 21, other);
  write_issue(&key21, addr, other, OKAY, other_cipher);
  model_b_check(0, 5, OKAY);
  read_begin(1, 4, addr, 21);
  controller_read(addr, other_cipher, 0);
  r_beat(1, 2, plain, OKAY);
  r_beat(1, 3, zero, SLVERR);
  model_err_entry(addr, 20, 1, 0, CAUSE_KEY_UE);
  r_beat(1, 4, other, OKAY);
  model_final_check();
  expect_clean("KEY_UE read took its own lent controller read, the free one belongs to a later read");
  if (!model_fwd_bounds(1, &low, &high) || low != 1) {
    printf("FAIL PORT1_RD_FWD lower bound %d once the lent read was taken back, expected 1\n", low);
    failures++;
  }
  read_begin(1, 6, addr, 21);
  r_beat(1, 6, other, OKAY);
  expect_fault("a read after the swap with no controller read left");

  /* the same without the later read: the failed read keeps the free one and nothing was forwarded for certain */
  fresh();
  program(&key20, 20, 0, 0);
  program(&key21, 21, 1, 0);
  write_then_reads(1, 2, addr, 20, plain);
  write_issue(&key20, addr, plain, OKAY, cipher);
  model_b_check(0, 1, OKAY);
  controller_read(addr, cipher, 0);
  model_key_fault_bank(20, BANK_RK1D);
  write_begin(0, 5, addr, 21, other);
  write_issue(&key21, addr, other, OKAY, other_cipher);
  model_b_check(0, 5, OKAY);
  controller_read(addr, other_cipher, 0);
  r_beat(1, 2, plain, OKAY);
  r_beat(1, 3, zero, SLVERR);
  model_err_entry(addr, 20, 1, 0, CAUSE_KEY_UE);
  model_final_check();
  model_csr_read(PORT0_RD_FWD + 4, 0, 0);
  expect_clean("KEY_UE read used the free controller read and the lent one stays with the forwardable read");

  /* a take-back that could be of either port's loan credits neither */
  fresh();
  program(&key20, 20, 0, 0);
  random_line(plain);
  write_begin(0, 1, addr, 20, plain);
  read_begin(0, 2, addr, 20);
  read_begin(1, 3, addr, 20);
  tick(12);
  write_issue(&key20, addr, plain, OKAY, cipher);
  model_b_check(0, 1, OKAY);
  read_begin(1, 4, addr, 20);
  controller_read(addr, cipher, 0);
  controller_read(addr, cipher, 0);
  r_beat(0, 2, plain, OKAY);
  r_beat(1, 3, plain, OKAY);
  r_beat(1, 4, plain, OKAY);
  model_final_check();
  model_csr_read(PORT0_RD_FWD, 0, 0);
  expect_clean("PORT0_RD_FWD reads 0 when the port 1 read may be the forwarded one");
  model_csr_read(PORT0_RD_FWD + 4, 0, 0);
  expect_clean("PORT1_RD_FWD reads 0 when the port 0 read may be the forwarded one");
  fresh();
  report("key words and lent controller reads", before);
}

/* A remapped read whose lent controller read failed under SRC, while a free one fails under DST */
static void test_remap_lent_mac(void) {
  fwd_key_t src;
  fwd_key_t dst;
  fwd_key_t key;
  uint8_t plain[IME_LINE_BYTES];
  uint8_t src_plain[IME_LINE_BYTES];
  uint8_t cipher[IME_LINE_BYTES];
  uint8_t src_cipher[IME_LINE_BYTES];
  uint8_t dst_cipher[IME_LINE_BYTES];
  uint8_t zero[IME_LINE_BYTES] = {0};
  uint32_t words[16];
  uint64_t base = 0x200000;
  int dst_mac;
  int low;
  int high;
  int before = failures;

  fresh();
  program(&src, 5, 0, 1);
  program(&dst, 6, 1, 1);
  program(&key, 7, 0, 0);
  model_csr_write(REKEY_SRC, 5, 15, 0);
  model_csr_write(REKEY_DST, 6, 15, 0);
  model_csr_write(REKEY_BASE, (int)(base >> 6), 15, 0);
  model_csr_write(REKEY_LINES, 4, 15, 0);
  model_csr_write(REKEY_CTRL, 1, 15, 0);
  tick(1);
  model_csr_read(REKEY_STATUS, 1, 0);

  /* a kid 7 write with a forwarded read, and a read of SRC that may be admitted ahead of the job line */
  random_line(plain);
  write_begin(0, 1, base, 7, plain);
  read_begin(1, 2, base, 7);
  read_begin(1, 3, base, 5);
  tick(12);
  write_issue(&key, base, plain, OKAY, cipher);
  model_b_check(0, 1, OKAY);
  controller_read(base, cipher, 0);

  /* a write of SRC, then the job line moves the line to DST, and the stored MAC is spoilt */
  random_line(src_plain);
  write_begin(0, 4, base, 5, src_plain);
  write_issue(&src, base, src_plain, OKAY, src_cipher);
  model_b_check(0, 4, OKAY);
  tick(1);
  model_rekey_admit(base >> 6);
  ime_bytes_to_sv(src_cipher, words, IME_LINE_BYTES);
  model_ds_read(2 << 7 | 120, base, words, OKAY, model_line_mac(5, base, words));
  encrypt(&dst, base, src_plain, dst_cipher);
  ime_bytes_to_sv(dst_cipher, words, IME_LINE_BYTES);
  dst_mac = model_line_mac(6, base, words);
  model_ds_write(2 << 7 | 121, base, words, OKAY, dst_mac);
  model_ds_b(2 << 7 | 121);
  tick(1);
  model_rekey_line_end(base >> 6, 1);
  model_ds_store(base, words, dst_mac ^ 1);
  read_begin(1, 5, base, 6);
  tick(4);
  controller_read(base, dst_cipher, dst_mac ^ 1);
  expect_clean("job line over a line with a lent controller read");

  r_beat(1, 2, plain, OKAY);
  r_beat(1, 3, zero, SLVERR);
  model_err_entry(base, 5, 1, 0, CAUSE_MAC);
  r_beat(1, 5, zero, SLVERR);
  model_err_entry(base, 6, 1, 0, CAUSE_MAC);
  model_final_check();
  expect_clean("remapped read fails the MAC of its lent controller read under SRC, the free one is DST's");
  if (!model_fwd_bounds(1, &low, &high) || low != 1) {
    printf("FAIL PORT1_RD_FWD lower bound %d once the DST read needed the free controller read, expected 1\n", low);
    failures++;
  }
  fresh();
  report("MAC failures of lent controller reads on a remapped line", before);
}

int run_model_forward(void) {
  printf("NOTE the model errors printed below are provoked on purpose\n");
  test_forward_basic();
  test_forward_key();
  test_forward_failures();
  test_forward_outcomes();
  test_forward_loan();
  test_forward_loan_failures();
  test_key_words();
  test_remap_lent_mac();
  return failures;
}
