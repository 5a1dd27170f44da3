#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "ime_dpi_util.h"
#include "ime_mac.h"
#include "ime_model.h"
#include "ime_xts.h"

#define SLVERR 2
#define FULL   (~0ull)

typedef struct {
  int mode; /* -1 bypass, 0 XTS-128, 1 XTS-256 */
  uint8_t k1[IME_KEY_BYTES];
  uint8_t k2[IME_KEY_BYTES];
} test_key_t;

static int scenario_failures;
static uint64_t random_state = 0x2545f4914f6cdd1dull;

static uint64_t next_random(void) {
  random_state ^= random_state << 13;
  random_state ^= random_state >> 7;
  random_state ^= random_state << 17;
  return random_state;
}

static void random_bytes(uint8_t *out, size_t count) {
  for (size_t i = 0; i < count; i++) out[i] = (uint8_t)next_random();
}

/* EXPECTATIONS */

static int mark;

static void begin(void) { mark = model_error_count(); }

static void expect_clean(const char *name) {
  int found = model_error_count() - mark;

  if (found) {
    printf("FAIL %s: model reported %d errors on a legal sequence\n", name, found);
    scenario_failures++;
  }
  begin();
}

static void expect_fault(const char *name) {
  if (model_error_count() == mark) {
    printf("FAIL %s: model accepted an illegal outcome\n", name);
    scenario_failures++;
  }
  begin();
}

/* Pop one log entry that must match an expected one at once */
static void logged(unsigned long long addr, int kid, int port, int write, int cause) {
  int outstanding = model_err_outstanding();

  model_err_entry(addr, kid, port, write, cause);
  if (model_err_outstanding() != outstanding - 1) {
    printf("FAIL log entry addr %llx kid %d port %d write %d cause %d was not expected\n", addr, kid, port, write,
           cause);
    scenario_failures++;
  }
}

/* CONTROLLER STAND-IN */

#define MEMORY_LINES 64

static struct {
  uint64_t addr;
  uint32_t mac;
  uint8_t data[IME_LINE_BYTES];
} memory[MEMORY_LINES];
static int memory_count;

static void memory_read(uint64_t addr, uint8_t *data) {
  uint32_t words[16];

  for (int i = 0; i < memory_count; i++) {
    if (memory[i].addr == addr) {
      memcpy(data, memory[i].data, IME_LINE_BYTES);
      return;
    }
  }
  model_initial_line(addr, words);
  ime_sv_to_bytes(words, data, IME_LINE_BYTES);
}

static uint32_t memory_mac(uint64_t addr) {
  for (int i = 0; i < memory_count; i++)
    if (memory[i].addr == addr) return memory[i].mac;
  return (uint32_t)model_initial_mac(addr);
}

/* WUSER of the next controller write, 0 unless a test sets it */
static uint32_t next_wuser;

static void memory_write(uint64_t addr, const uint8_t *data) {
  int i;

  for (i = 0; i < memory_count && memory[i].addr != addr; i++) continue;
  if (i == memory_count) memory_count++;
  memory[i].addr = addr;
  memory[i].mac = next_wuser;
  memcpy(memory[i].data, data, IME_LINE_BYTES);
}

static void fresh(void) {
  model_reset();
  model_memory_clear();
  memory_count = 0;
  begin();
}

/* ENGINE STAND-IN */

static void encrypt(const test_key_t *key, uint64_t addr, const uint8_t *in, uint8_t *out) {
  if (key->mode < 0)
    memcpy(out, in, IME_LINE_BYTES);
  else
    ime_xts_encrypt_line(key->k1, key->k2, key->mode ? 8 : 4, addr >> 6, in, out);
}

static void decrypt(const test_key_t *key, uint64_t addr, const uint8_t *in, uint8_t *out) {
  if (key->mode < 0)
    memcpy(out, in, IME_LINE_BYTES);
  else
    ime_xts_decrypt_line(key->k1, key->k2, key->mode ? 8 : 4, addr >> 6, in, out);
}

static uint32_t line_word_of(const uint8_t *bytes) {
  return (uint32_t)bytes[0] | (uint32_t)bytes[1] << 8 | (uint32_t)bytes[2] << 16 | (uint32_t)bytes[3] << 24;
}

static int status_value(int kid, int busy, int switched, int done, int code) {
  return kid << 16 | (code ? 1 : 0) << 3 | done << 2 | switched << 1 | busy | code << 4;
}

static void stage_key(const test_key_t *key) {
  int bytes = key->mode ? 32 : 16;

  for (int b = 0; b < bytes; b += 4) {
    model_key_data(b / 4, (int)line_word_of(key->k1 + b));
    model_key_data(8 + b / 4, (int)line_word_of(key->k2 + b));
  }
}

static void program(int kid, int mode, test_key_t *key) {
  memset(key, 0, sizeof(*key));
  key->mode = mode;
  random_bytes(key->k1, mode ? 32 : 16);
  random_bytes(key->k2, mode ? 32 : 16);
  stage_key(key);
  model_key_command(1, mode, kid, 0);
  model_key_status(status_value(kid, 1, 0, 0, 0));
  model_key_status(status_value(kid, 0, 1, 1, 0));
}

static void w_beat(int port, const uint8_t *data, unsigned long long strb, int last) {
  uint32_t words[16];

  ime_bytes_to_sv(data, words, IME_LINE_BYTES);
  model_w_beat(port, words, strb, last);
}

/* Controller write and its B; tags rotate so that an ID is free again after its B */
static int next_tag;

static void ds_write_kind(int kind, uint64_t addr, const uint8_t *data, int resp) {
  uint32_t words[16];
  int id = kind << 7 | next_tag;

  next_tag = (next_tag + 1) % 96;
  ime_bytes_to_sv(data, words, IME_LINE_BYTES);
  model_ds_write(id, addr, words, resp, (int)next_wuser);
  model_ds_b(id);
  if (!resp) memory_write(addr, data);
  next_wuser = 0;
}

static void ds_write(uint64_t addr, const uint8_t *data, int resp) { ds_write_kind(1, addr, data, resp); }

/* Controller read of the stored line; returns its ciphertext */
static void ds_read(uint64_t addr, uint8_t *data, int resp) {
  uint32_t words[16];

  memory_read(addr, data);
  ime_bytes_to_sv(data, words, IME_LINE_BYTES);
  model_ds_read(next_tag++ % 128, addr, words, resp, (int)memory_mac(addr));
}

/* Fetch and write of a merge into a line, the strobed bytes of plain replacing the line's */
static void ds_merge(uint64_t addr, const test_key_t *key, const uint8_t *plain, unsigned long long strb, int fetch_resp,
                     uint8_t *cipher) {
  uint32_t words[16];
  uint8_t merged[IME_LINE_BYTES];
  int id = 2 << 7 | (next_tag++ % 16);

  memory_read(addr, cipher);
  ime_bytes_to_sv(cipher, words, IME_LINE_BYTES);
  model_ds_read(id, addr, words, fetch_resp, (int)memory_mac(addr));
  if (fetch_resp) return;
  decrypt(key, addr, cipher, merged);
  for (int b = 0; b < IME_LINE_BYTES; b++)
    if ((strb >> b) & 1) merged[b] = plain[b];
  encrypt(key, addr, merged, cipher);
  ds_write_kind(2, addr, cipher, 0);
}

static void r_beat(int port, int id, const uint8_t *data, int resp, int last) {
  uint32_t words[16];

  ime_bytes_to_sv(data, words, IME_LINE_BYTES);
  model_r_check(port, id, words, resp, last);
}

static void write_line(int port, int id, uint64_t addr, int kid, const test_key_t *key, const uint8_t *plain) {
  uint8_t cipher[IME_LINE_BYTES];

  model_req_begin(port, 1, id, addr, 0, 6, 1, kid);
  w_beat(port, plain, FULL, 1);
  encrypt(key, addr, plain, cipher);
  ds_write(addr, cipher, 0);
  model_b_check(port, id, 0);
}

static void read_line(int port, int id, uint64_t addr, int kid, const test_key_t *key, uint8_t *plain) {
  uint8_t cipher[IME_LINE_BYTES];

  model_req_begin(port, 0, id, addr, 0, 6, 1, kid);
  ds_read(addr, cipher, 0);
  decrypt(key, addr, cipher, plain);
  r_beat(port, id, plain, 0, 1);
}

static void failed_read(int port, int id, uint64_t addr, int len, int kid) {
  uint8_t zero[IME_LINE_BYTES] = {0};

  model_req_begin(port, 0, id, addr, len, 6, 1, kid);
  for (int beat = 0; beat <= len; beat++) r_beat(port, id, zero, SLVERR, beat == len);
}

static void report(const char *group, int before) {
  if (scenario_failures == before) printf("PASS model: %s\n", group);
}

/* NORMAL TRAFFIC */

static void test_traffic(void) {
  test_key_t key256, key128, bypass;
  uint8_t plain[5][IME_LINE_BYTES];
  uint8_t back[IME_LINE_BYTES];
  uint8_t cipher[IME_LINE_BYTES];
  uint64_t base = 0x12345640ull;
  int before = scenario_failures;

  fresh();
  memset(&bypass, 0, sizeof(bypass));
  bypass.mode = -1;
  program(5, 1, &key256);
  program(6, 0, &key128);
  expect_clean("program two keys");

  for (int i = 0; i < 5; i++) random_bytes(plain[i], IME_LINE_BYTES);
  write_line(0, 1, base, 5, &key256, plain[0]);
  write_line(1, 2, base + 64, 6, &key128, plain[1]);
  write_line(0, 3, base + 128, 0, &bypass, plain[2]);
  read_line(1, 4, base, 5, &key256, back);
  read_line(0, 4, base + 64, 6, &key128, back);
  read_line(0, 4, base + 128, 0, &bypass, back);
  expect_clean("coherent and I/O lines, XTS-256, XTS-128, bypass");

  /* never-written line reads as the decryption of the initial pattern */
  read_line(0, 9, 0x8000000000ull - 64, 5, &key256, back);
  expect_clean("never-written line");

  /* unaligned five-beat I/O write, then read back; W runs ahead of AW */
  w_beat(1, plain[0], FULL << 16, 0);
  model_req_begin(1, 1, 7, base + 0x210, 4, 6, 1, 6);
  for (int beat = 1; beat < 5; beat++) w_beat(1, plain[beat], FULL, beat == 4);
  for (int beat = 4; beat > 0; beat--) {
    uint64_t addr = base + 0x200 + 64 * (uint64_t)beat;
    encrypt(&key128, addr, plain[beat], cipher);
    ds_write(addr, cipher, 0);
  }
  ds_merge(base + 0x200, &key128, plain[0], FULL << 16, 0, cipher);
  model_b_check(1, 7, 0);
  expect_clean("I/O burst with a partial head line merges it");

  /* a merge into a line with a failed fetch writes nothing */
  model_req_begin(1, 1, 7, base + 0x300, 0, 3, 1, 6);
  w_beat(1, plain[1], FULL, 1);
  ds_merge(base + 0x300, &key128, plain[1], 0xffull, SLVERR, cipher);
  model_b_check(1, 7, SLVERR);
  logged(base + 0x300, 6, 1, 1, 6);
  expect_clean("narrow write whose merge fetch fails");

  model_req_begin(1, 0, 8, base + 0x240, 3, 6, 1, 6);
  for (int beat = 0; beat < 4; beat++) {
    uint64_t addr = base + 0x240 + 64 * (uint64_t)beat;
    ds_read(addr, cipher, 0);
  }
  for (int beat = 0; beat < 4; beat++) {
    uint64_t addr = base + 0x240 + 64 * (uint64_t)beat;
    memory_read(addr, cipher);
    decrypt(&key128, addr, cipher, back);
    r_beat(1, 8, back, 0, beat == 3);
  }
  expect_clean("I/O four-beat read");

  model_final_check();
  expect_clean("final check after traffic");
  report("normal traffic", before);
}

/* WRONG OUTCOMES */

static void test_wrong(void) {
  test_key_t key;
  uint8_t plain[IME_LINE_BYTES];
  uint8_t back[IME_LINE_BYTES];
  uint8_t cipher[IME_LINE_BYTES];
  uint64_t addr = 0x4000;
  int before = scenario_failures;

  fresh();
  program(20, 1, &key);
  random_bytes(plain, sizeof(plain));
  write_line(0, 1, addr, 20, &key, plain);
  write_line(0, 1, addr + 0x400, 20, &key, plain);
  expect_clean("setup");

  model_req_begin(0, 0, 2, addr, 0, 6, 1, 20);
  ds_read(addr, cipher, 0);
  decrypt(&key, addr, cipher, back);
  back[17] ^= 1;
  r_beat(0, 2, back, 0, 1);
  expect_fault("read data with one bit flipped");

  model_req_begin(0, 1, 3, addr, 0, 6, 1, 20);
  w_beat(0, plain, FULL, 1);
  encrypt(&key, addr, plain, cipher);
  cipher[63] ^= 0x80;
  ds_write(addr, cipher, 0);
  expect_fault("stored ciphertext with one bit flipped");
  model_b_check(0, 3, 0);
  expect_fault("B OKAY for a line never stored");

  model_req_begin(0, 1, 7, addr + 0xc00, 0, 6, 1, 20);
  w_beat(0, plain, FULL, 1);
  encrypt(&key, addr + 0xc00, plain, cipher);
  {
    uint32_t words[16];
    ime_bytes_to_sv(cipher, words, IME_LINE_BYTES);
    model_ds_write(1 << 7 | 100, addr + 0xc00, words, 0, 0);
    model_b_check(0, 7, 0);
    expect_fault("upstream B before the controller B");
    model_ds_b(1 << 7 | 100);
    model_ds_b(1 << 7 | 100);
    expect_fault("controller B twice");
  }

  model_req_begin(0, 0, 4, addr + 64, 0, 6, 1, 20);
  ds_read(addr + 64, cipher, 0);
  decrypt(&key, addr + 64, cipher, back);
  r_beat(0, 4, back, 0, 0);
  expect_fault("RLAST missing");

  model_req_begin(0, 0, 5, addr + 0x400, 0, 6, 1, 20);
  ds_read(addr + 0x400, cipher, 0);
  r_beat(0, 5, cipher, 0, 1);
  expect_fault("ciphertext returned as plaintext");

  ds_read(addr + 128, cipher, 0);
  expect_fault("controller read with no request");

  model_req_begin(1, 1, 8, addr + 0x1004, 0, 2, 1, 20);
  w_beat(1, plain, FULL, 1);
  ds_merge(addr + 0x1000, &key, plain, 0xff, 0, cipher);
  expect_fault("merge that overwrites bytes outside the beat's lanes");
  model_b_check(1, 8, 0);
  expect_fault("B OKAY for a merge never written");

  model_req_begin(0, 0, 6, addr + 0x800, 0, 6, 1, 20);
  ds_read(addr + 0x800, cipher, 0);
  ds_read(addr + 0x800, cipher, 0);
  expect_fault("one read issued twice");

  model_final_check();
  expect_fault("final check sees the open read and the extra controller reads");
  report("wrong outcomes are caught", before);
}

/* ERRORS AND THE LOG */

static void test_errors(void) {
  test_key_t key, other_key;
  uint8_t plain[IME_LINE_BYTES];
  uint8_t cipher[IME_LINE_BYTES];
  uint8_t zero[IME_LINE_BYTES] = {0};
  int before = scenario_failures;

  fresh();
  program(30, 0, &key);
  random_bytes(plain, sizeof(plain));

  failed_read(0, 1, 0x1000, 0, 31);
  logged(0x1000, 31, 0, 0, 1);
  expect_clean("invalid key ID read");

  model_req_begin(0, 0, 1, 0x1000, 0, 6, 1, 31);
  r_beat(0, 1, plain, 0, 1);
  expect_fault("invalid key ID read returns data");
  model_req_begin(0, 0, 1, 0x1000, 0, 6, 1, 31);
  r_beat(0, 1, plain, SLVERR, 1);
  expect_fault("SLVERR beat with data");
  model_req_begin(1, 1, 1, 0x1000, 1, 6, 1, 30);
  w_beat(1, plain, 0, 1);
  expect_fault("WLAST on the first of two beats");
  w_beat(1, plain, 0, 1);
  model_b_check(1, 1, 0);
  begin();

  model_port_allow(1, 16, 29);
  failed_read(1, 2, 0x2000, 0, 30);
  logged(0x2000, 30, 1, 0, 2);
  expect_clean("key ID outside the port range");
  model_port_allow(1, 0, 511);

  failed_read(0, 3, 0x3000, 1, 30);
  logged(0x3000, 30, 0, 0, 7);
  expect_clean("coherent two-beat read is unsupported");

  failed_read(1, 3, 0x3fc0, 1, 30);
  logged(0x3fc0, 30, 1, 0, 7);
  expect_clean("I/O read crossing 4 KB");

  failed_read(1, 3, 0x5000, 4, 31);
  logged(0x5000, 31, 1, 0, 7);
  expect_clean("five aligned beats: UNSUPPORTED before KID_INVALID");

  model_port_allow(1, 16, 29);
  failed_read(1, 3, 0x5000, 0, 30);
  failed_read(1, 3, 0x5000, 0, 0);
  model_req_begin(1, 0, 3, 0x5000, 0, 6, 2, 30);
  r_beat(1, 3, zero, SLVERR, 1);
  logged(0x5000, 30, 1, 0, 2);
  logged(0x5000, 0, 1, 0, 2);
  logged(0x5000, 30, 1, 0, 7);
  expect_clean("WRAP burst: UNSUPPORTED before KID_RANGE, key ID 0 range checked");
  model_port_allow(1, 0, 511);

  model_port_allow(0, 0, 29);
  model_req_begin(0, 1, 4, 0x6000, 0, 6, 1, 30);
  w_beat(0, plain, FULL << 1, 1);
  model_b_check(0, 4, SLVERR);
  logged(0x6000, 30, 0, 1, 2);
  expect_clean("coherent partial strobe out of range: KID_RANGE first");
  model_port_allow(0, 0, 511);

  model_req_begin(0, 1, 4, 0x6040, 0, 6, 1, 31);
  w_beat(0, plain, FULL >> 3, 1);
  model_b_check(0, 4, SLVERR);
  logged(0x6040, 31, 0, 1, 1);
  expect_clean("coherent partial strobe of an invalid key ID: KID_INVALID first");

  /* uncorrectable key words */
  model_key_fault(30, 1);
  model_req_begin(1, 1, 8, 0x8000, 1, 6, 1, 30);
  w_beat(1, plain, FULL, 0);
  w_beat(1, plain, FULL, 1);
  encrypt(&key, 0x8040, plain, cipher);
  ds_write(0x8040, cipher, 0);
  model_b_check(1, 8, SLVERR);
  logged(0x8000, 30, 1, 1, 3);
  model_key_fault(30, 0);
  model_req_begin(0, 0, 8, 0x8000, 0, 6, 1, 30);
  r_beat(0, 8, zero, SLVERR, 1);
  logged(0x8000, 30, 0, 0, 3);
  expect_clean("key word errors on the write and the read side");

  program(32, 0, &other_key);
  model_req_begin(0, 1, 9, 0x8000, 0, 6, 1, 32);
  w_beat(0, plain, FULL, 1);
  model_b_check(0, 9, SLVERR);
  expect_fault("SLVERR for a write that met no error");

  model_req_begin(0, 0, 9, 0x8000, 0, 6, 1, 32);
  ds_read(0x8000, cipher, 0);
  r_beat(0, 9, zero, SLVERR, 1);
  expect_fault("SLVERR for a read that met no error");

  model_req_begin(0, 1, 4, 0x6000, 0, 6, 1, 30);
  w_beat(0, plain, FULL >> 1, 1);
  model_b_check(0, 4, SLVERR);
  logged(0x6000, 30, 0, 1, 7);
  expect_clean("coherent partial strobe write");

  model_req_begin(0, 1, 4, 0x6000, 0, 6, 1, 31);
  w_beat(0, plain, FULL, 1);
  ds_write(0x6000, plain, 0);
  expect_fault("failed write reaches the controller");
  model_b_check(0, 4, SLVERR);
  begin();

  model_req_begin(1, 0, 5, 0x7000, 0, 6, 1, 30);
  ds_read(0x7000, cipher, SLVERR);
  r_beat(1, 5, zero, SLVERR, 1);
  logged(0x7000, 30, 1, 0, 4);
  expect_clean("controller read error");

  model_req_begin(1, 1, 6, 0x7040, 1, 6, 1, 30);
  w_beat(1, plain, FULL, 0);
  w_beat(1, plain, 0, 1);
  encrypt(&key, 0x7040, plain, cipher);
  ds_write(0x7040, cipher, SLVERR);
  model_b_check(1, 6, SLVERR);
  logged(0x7040, 30, 1, 1, 5);
  expect_clean("controller write error, second line empty");

  model_req_begin(1, 1, 6, 0x7040, 0, 6, 1, 30);
  w_beat(1, plain, 0, 1);
  model_b_check(1, 6, SLVERR);
  expect_fault("empty line answered SLVERR");

  model_ds_stray(1);
  logged(0, 0, 0, 1, 8);
  expect_clean("stray controller B");

  model_err_entry(0x9000, 30, 0, 0, 4);
  model_final_check();
  expect_fault("log entry with no failed line");

  fresh();
  model_req_begin(0, 1, 4, 0x6080, 0, 6, 1, 31);
  w_beat(0, plain, FULL >> 3, 1);
  model_b_check(0, 4, SLVERR);
  model_err_entry(0x6080, 31, 0, 1, 7);
  model_final_check();
  expect_fault("coherent partial strobe of an invalid key ID logged as UNSUPPORTED");

  fresh();
  model_ds_stray(0);
  model_err_entry(0, 0, 1, 0, 8);
  model_final_check();
  expect_fault("stray controller R logged with PORT 1");
  report("errors and the error log", before);
}

/* KEY COMMANDS */

static void test_keys(void) {
  test_key_t old_key, new_key, random_key;
  uint8_t plain[IME_LINE_BYTES];
  uint8_t cipher[IME_LINE_BYTES];
  uint8_t back[IME_LINE_BYTES];
  uint8_t words[4][16];
  int before = scenario_failures;

  fresh();
  program(9, 1, &old_key);
  random_bytes(plain, sizeof(plain));
  write_line(0, 1, 0x100, 9, &old_key, plain);

  /* reads around a reprogram */
  model_req_begin(0, 0, 1, 0x100, 0, 6, 1, 9);
  model_req_begin(1, 0, 4, 0x100, 0, 6, 1, 9);
  memset(&new_key, 0, sizeof(new_key));
  new_key.mode = 0;
  random_bytes(new_key.k1, 16);
  random_bytes(new_key.k2, 16);
  stage_key(&new_key);
  model_key_command(1, 0, 9, 0);
  model_req_begin(0, 0, 2, 0x100, 0, 6, 1, 9);
  model_req_begin(1, 1, 2, 0x140, 0, 6, 1, 9);
  w_beat(1, plain, FULL, 1);
  model_key_status(status_value(9, 1, 1, 0, 0));
  model_req_begin(1, 0, 3, 0x100, 0, 6, 1, 9);
  expect_clean("reprogram in flight");

  ds_read(0x100, cipher, 0);
  ds_read(0x100, cipher, 0);
  ds_read(0x100, cipher, 0);
  ds_read(0x100, cipher, 0);
  decrypt(&new_key, 0x100, cipher, back);
  r_beat(0, 1, back, 0, 1);
  expect_fault("read handshaken before KEY_CMD with the new key");
  decrypt(&old_key, 0x100, cipher, back);
  r_beat(1, 4, back, 0, 1);
  expect_clean("read handshaken before KEY_CMD with the old key");
  r_beat(0, 2, back, 0, 1);
  expect_clean("read between KEY_CMD and SWITCHED may use the old key");
  r_beat(1, 3, back, 0, 1);
  expect_fault("read after SWITCHED with the old key");

  encrypt(&old_key, 0x140, plain, cipher);
  ds_write(0x140, cipher, 0);
  model_b_check(1, 2, 0);
  expect_clean("write in the window with the old key");
  model_key_status(status_value(9, 0, 1, 1, 0));
  expect_clean("command done");

  model_req_begin(1, 1, 2, 0x180, 0, 6, 1, 9);
  w_beat(1, plain, FULL, 1);
  encrypt(&old_key, 0x180, plain, cipher);
  ds_write(0x180, cipher, 0);
  expect_fault("write after the switch with the old key");
  model_b_check(1, 2, SLVERR);
  begin();

  /* zeroize */
  model_key_command(3, 0, 9, 0);
  model_key_status(status_value(9, 0, 1, 1, 0));
  failed_read(0, 4, 0x100, 0, 9);
  logged(0x100, 9, 0, 0, 1);
  expect_clean("zeroized key ID fails");

  /* refused programs */
  memset(&new_key, 0, sizeof(new_key));
  random_bytes(new_key.k1, 16);
  memcpy(new_key.k2, new_key.k1, 16);
  stage_key(&new_key);
  model_key_command(1, 0, 10, 0);
  model_key_status(status_value(10, 0, 0, 1, 1));
  expect_clean("k1 equal to k2 refused");
  model_key_data(0, 1);
  model_key_command(1, 0, 10, 0);
  model_key_status(status_value(10, 0, 1, 1, 0));
  expect_fault("missing words must not switch");
  model_key_command(1, 0, 10, 0);
  model_key_command(1, 0, 10, 0);
  model_key_status(status_value(10, 0, 0, 1, 2));
  expect_clean("a refused command ends at once");
  fresh();

  /* random key drawn from entropy */
  model_key_command(2, 1, 11, 0);
  for (int w = 0; w < 4; w++) {
    uint32_t packed[4];
    random_bytes(words[w], 16);
    ime_bytes_to_sv(words[w], packed, 16);
    model_entropy_word(packed);
  }
  model_key_status(status_value(11, 0, 1, 1, 0));
  memset(&random_key, 0, sizeof(random_key));
  random_key.mode = 1;
  memcpy(random_key.k1, words[0], 16);
  memcpy(random_key.k1 + 16, words[1], 16);
  memcpy(random_key.k2, words[2], 16);
  memcpy(random_key.k2 + 16, words[3], 16);
  write_line(0, 1, 0x200, 11, &random_key, plain);
  read_line(1, 1, 0x200, 11, &random_key, back);
  expect_clean("random XTS-256 key in entropy order");
  model_leak_check((int)line_word_of(words[2] + 4));
  expect_fault("register read shows an entropy word");
  model_leak_check(0);
  expect_clean("zero register read");

  /* zeroize cancels a random command waiting for entropy */
  model_key_command(2, 0, 12, 0);
  model_key_command(3, 0, 13, 0);
  model_key_status(status_value(13, 0, 1, 1, 3));
  expect_clean("zeroize cancels random");
  model_key_command(2, 0, 14, 0);
  model_key_command(1, 0, 15, 0);
  expect_fault("program while a random command waits");
  model_key_data(3, 0x1234);
  expect_fault("KEY_DATA taken while a command is busy");

  model_final_check();
  expect_clean("final check after key commands");
  report("key commands and the switch window", before);
}

/* LINES THAT MEET */

static void test_meeting(void) {
  test_key_t key;
  uint8_t first[IME_LINE_BYTES];
  uint8_t second[IME_LINE_BYTES];
  uint8_t cipher[IME_LINE_BYTES];
  uint8_t back[IME_LINE_BYTES];
  uint8_t mixed[IME_LINE_BYTES];
  uint64_t addr = 0x3300;
  int before = scenario_failures;

  fresh();
  program(40, 1, &key);
  random_bytes(first, sizeof(first));
  random_bytes(second, sizeof(second));
  write_line(0, 1, addr, 40, &key, first);

  /* a read that overlaps a later write may return it */
  model_req_begin(0, 0, 2, addr, 0, 6, 1, 40);
  model_req_begin(1, 1, 2, addr, 0, 6, 1, 40);
  w_beat(1, second, FULL, 1);
  encrypt(&key, addr, second, cipher);
  ds_write(addr, cipher, 0);
  ds_read(addr, cipher, 0);
  decrypt(&key, addr, cipher, back);
  r_beat(0, 2, back, 0, 1);
  model_b_check(1, 2, 0);
  expect_clean("overlapping read returns the newer write");

  /* a read handshaken after a B must not use a line fetched before it */
  write_line(0, 1, addr + 192, 40, &key, first);
  model_req_begin(0, 0, 8, addr + 192, 0, 6, 1, 40);
  ds_read(addr + 192, cipher, 0);
  decrypt(&key, addr + 192, cipher, mixed);
  write_line(1, 8, addr + 192, 40, &key, second);
  model_req_begin(1, 0, 8, addr + 192, 0, 6, 1, 40);
  ds_read(addr + 192, cipher, 0);
  r_beat(1, 8, mixed, 0, 1);
  expect_fault("read after B answered from an older controller read");

  /* a read after that B must not see the first write */
  model_req_begin(0, 0, 3, addr, 0, 6, 1, 40);
  ds_read(addr, cipher, 0);
  r_beat(0, 3, first, 0, 1);
  expect_fault("stale line after B");

  write_line(0, 1, addr + 64, 40, &key, first);
  model_req_begin(0, 0, 3, addr + 64, 0, 6, 1, 40);
  model_req_begin(1, 1, 3, addr + 64, 0, 6, 1, 40);
  w_beat(1, second, FULL, 1);
  encrypt(&key, addr + 64, second, cipher);
  ds_write(addr + 64, cipher, 0);
  model_b_check(1, 3, 0);
  ds_read(addr + 64, cipher, 0);
  memcpy(mixed, first, 32);
  memcpy(mixed + 32, second + 32, 32);
  r_beat(0, 3, mixed, 0, 1);
  expect_fault("mix of two writes");

  /* two writes of one port reach the controller in handshake order */
  model_req_begin(1, 1, 4, addr, 0, 6, 1, 40);
  w_beat(1, first, FULL, 1);
  model_req_begin(1, 1, 5, addr, 0, 6, 1, 40);
  w_beat(1, second, FULL, 1);
  encrypt(&key, addr, second, cipher);
  ds_write(addr, cipher, 0);
  expect_fault("younger write of the same port first");
  encrypt(&key, addr, first, cipher);
  ds_write(addr, cipher, 0);
  model_b_check(1, 4, 0);
  model_b_check(1, 5, 0);
  begin();

  /* across ports the order is free */
  model_req_begin(1, 1, 4, addr, 0, 6, 1, 40);
  w_beat(1, first, FULL, 1);
  model_req_begin(0, 1, 5, addr, 0, 6, 1, 40);
  w_beat(0, second, FULL, 1);
  encrypt(&key, addr, second, cipher);
  ds_write(addr, cipher, 0);
  encrypt(&key, addr, first, cipher);
  ds_write(addr, cipher, 0);
  model_b_check(0, 5, 0);
  model_b_check(1, 4, 0);
  expect_clean("writes of two ports in either order");

  /* leak on a wrong beat */
  write_line(0, 1, addr + 128, 40, &key, first);
  model_req_begin(0, 0, 6, addr + 128, 0, 6, 1, 40);
  ds_read(addr + 128, cipher, 0);
  memcpy(back, first, sizeof(back));
  memcpy(back, key.k1, 16);
  r_beat(0, 6, back, 0, 1);
  expect_fault("key bytes on a read beat");

  /* reset drops requests in flight and every key */
  model_req_begin(0, 0, 7, addr, 0, 6, 1, 40);
  model_reset();
  model_final_check();
  expect_clean("reset drops the open read");
  failed_read(0, 7, addr, 0, 40);
  logged(addr, 40, 0, 0, 1);
  model_final_check();
  expect_clean("key ID invalid after reset");
  report("requests that meet on one line", before);
}

/* RANDOM LEGAL ENGINE */

#define SIM_OPS   32
#define SIM_LINES 6
#define SIM_KEYS  64
#define SIM_BEATS 4

#define SIM_FULL    0
#define SIM_EMPTY   1
#define SIM_PARTIAL 2

typedef struct {
  int used;
  int write;
  int port;
  int id;
  int kid;
  int key;
  int failed;
  int beats;
  int answered; /* R beats sent */
  uint64_t addr;
  uint64_t order;
  int strobe[SIM_BEATS];
  int issued[SIM_BEATS];
  int ds_error[SIM_BEATS];
  uint8_t plain[SIM_BEATS][IME_LINE_BYTES];
  uint8_t cipher[SIM_BEATS][IME_LINE_BYTES];
} sim_op_t;

static sim_op_t sim_ops[SIM_OPS];
static test_key_t sim_keys[SIM_KEYS];
static int sim_key_count;
static int sim_current[4]; /* key in force per kid inside the engine, -1 invalid */
static uint64_t sim_order;

static int sim_busy(void) {
  for (int i = 0; i < SIM_OPS; i++)
    if (sim_ops[i].used) return 1;
  return 0;
}

static int sim_oldest_of_id(const sim_op_t *op) {
  for (int i = 0; i < SIM_OPS; i++) {
    const sim_op_t *other = &sim_ops[i];
    if (other->used && other != op && other->port == op->port && other->write == op->write &&
        other->id == op->id && other->order < op->order)
      return 0;
  }
  return 1;
}

/* A line that never goes to the controller */
static int sim_skipped(const sim_op_t *op, int beat) {
  return op->failed || (op->write && op->strobe[beat] == SIM_EMPTY);
}

/* Line hazard rule: a read waits for older writes of its line, a write for every older operation */
static int sim_may_issue(const sim_op_t *op, int beat) {
  uint64_t addr = ((op->addr >> 6) + (uint64_t)beat) << 6;

  if (sim_skipped(op, beat) || op->issued[beat]) return 0;
  for (int i = 0; i < SIM_OPS; i++) {
    const sim_op_t *other = &sim_ops[i];

    if (!other->used || other == op || other->order > op->order) continue;
    for (int b = 0; b < other->beats; b++) {
      if (other->addr + 64 * (uint64_t)b != addr || sim_skipped(other, b) || other->issued[b]) continue;
      if (op->write || other->write) return 0;
    }
  }
  return 1;
}

static int sim_all_issued(const sim_op_t *op) {
  for (int b = 0; b < op->beats; b++)
    if (!sim_skipped(op, b) && !op->issued[b]) return 0;
  return 1;
}

static void sim_answer_read(sim_op_t *op, int stale) {
  uint8_t zero[IME_LINE_BYTES] = {0};
  uint8_t plain[IME_LINE_BYTES];
  int beat = op->answered++;
  int last = op->answered == op->beats;
  uint64_t addr = ((op->addr >> 6) + (uint64_t)beat) << 6;

  if (op->failed || op->ds_error[beat]) {
    r_beat(op->port, op->id, zero, SLVERR, last);
  } else {
    decrypt(&sim_keys[op->key], addr, op->cipher[beat], plain);
    if (stale) plain[5] ^= 0x40;
    r_beat(op->port, op->id, plain, 0, last);
  }
  if (op->ds_error[beat]) model_err_entry(addr, op->kid, op->port, 0, 4);
  if (op->failed && last) model_err_entry(op->addr & ~63ull, op->kid, op->port, 0, 1);
  if (last) op->used = 0;
}

static void sim_answer_write(sim_op_t *op) {
  int failed = op->failed;

  for (int b = 0; b < op->beats && !op->failed; b++) {
    uint64_t addr = ((op->addr >> 6) + (uint64_t)b) << 6;

    if (op->ds_error[b]) model_err_entry(addr, op->kid, op->port, 1, op->strobe[b] == SIM_PARTIAL ? 6 : 5);
    failed |= op->ds_error[b];
  }
  model_b_check(op->port, op->id, failed ? SLVERR : 0);
  if (op->failed) model_err_entry(op->addr & ~63ull, op->kid, op->port, 1, 1);
  op->used = 0;
}

static test_key_t *sim_next_key(void) {
  if (sim_key_count == SIM_KEYS) sim_key_count = 3;
  memset(&sim_keys[sim_key_count], 0, sizeof(test_key_t));
  return &sim_keys[sim_key_count];
}

static void sim_program(int kid) {
  test_key_t *key = sim_next_key();

  key->mode = (int)(next_random() & 1);
  random_bytes(key->k1, key->mode ? 32 : 16);
  random_bytes(key->k2, key->mode ? 32 : 16);
  stage_key(key);
  model_key_command(1, key->mode, kid, 0);
}

/* Random key: the engine takes k1 and k2 in 16-byte parts from the entropy port */
static void sim_random(int kid) {
  test_key_t *key = sim_next_key();
  int parts;

  key->mode = (int)(next_random() & 1);
  parts = key->mode ? 4 : 2;
  model_key_command(2, key->mode, kid, 0);
  for (int part = 0; part < parts; part++) {
    uint8_t bytes[16];
    uint32_t packed[4];
    uint8_t *target = part < parts / 2 ? key->k1 : key->k2;

    random_bytes(bytes, sizeof(bytes));
    memcpy(target + 16 * (part % (parts / 2)), bytes, 16);
    ime_bytes_to_sv(bytes, packed, 16);
    model_entropy_word(packed);
  }
}

static void sim_handshake(sim_op_t *op) {
  uint8_t zero_plain[IME_LINE_BYTES] = {0};
  int kid = (int)(next_random() % 4);

  memset(op, 0, sizeof(*op));
  op->used = 1;
  op->write = (int)(next_random() & 1);
  op->port = (int)(next_random() & 1);
  op->id = (int)(next_random() % 3);
  op->kid = kid;
  op->key = sim_current[kid];
  op->failed = op->key < 0;
  op->beats = op->port ? 1 + (int)(next_random() % SIM_BEATS) : 1;
  op->addr = 0x40000 + 64 * (next_random() % SIM_LINES);
  op->order = ++sim_order;
  model_req_begin(op->port, op->write, op->id, op->addr, op->beats - 1, 6, 1, kid);
  if (!op->write) return;

  for (int b = 0; b < op->beats; b++) {
    unsigned long long strb = FULL;
    int choice = (int)(next_random() % 10);

    random_bytes(op->plain[b], IME_LINE_BYTES);
    if (op->port && choice == 0) {
      op->strobe[b] = SIM_EMPTY;
      strb = 0;
    } else if (op->port && choice == 1) {
      op->strobe[b] = SIM_PARTIAL;
      strb = FULL >> 8;
    }
    w_beat(op->port, strb ? op->plain[b] : zero_plain, strb, b == op->beats - 1);
  }
}

static int sim_may_answer(const sim_op_t *op) {
  if (!sim_oldest_of_id(op)) return 0;
  if (op->write) return sim_all_issued(op);
  return sim_skipped(op, op->answered) || op->issued[op->answered];
}

/* First operation from a random start that can issue a line, or answer */
static sim_op_t *sim_find(int start, int answer) {
  for (int n = 0; n < SIM_OPS; n++) {
    sim_op_t *op = &sim_ops[(start + n) % SIM_OPS];

    if (!op->used) continue;
    if (answer && sim_may_answer(op)) return op;
    if (!answer)
      for (int beat = 0; beat < op->beats; beat++)
        if (sim_may_issue(op, beat)) return op;
  }
  return NULL;
}

/* One run; a nonzero bad_step makes the first read answered from then on return a wrong line */
static void sim_run(int steps, int bad_step) {
  int phase = 0;
  uint64_t switch_order = 0;
  int stale_done = 0;

  fresh();
  memset(sim_ops, 0, sizeof(sim_ops));
  sim_order = 0;
  sim_keys[0].mode = -1;
  sim_key_count = 1;
  for (int kid = 1; kid <= 2; kid++) {
    sim_program(kid);
    sim_current[kid] = sim_key_count++;
    model_key_status(status_value(kid, 0, 1, 1, 0));
  }
  sim_current[0] = 0;
  sim_current[3] = -1;

  for (int step = 0; step < steps || phase || sim_busy(); step++) {
    int choice = (int)(next_random() % 100);
    int draining = step >= steps;
    sim_op_t *op = &sim_ops[next_random() % SIM_OPS];
    int beat = (int)(next_random() % SIM_OPS);

    model_set_cycle((unsigned long long)step);
    if (choice < 25) {
      if (!draining && !op->used) sim_handshake(op);
    } else if (choice < 55) {
      uint64_t addr;

      op = sim_find(beat, 0);
      if (!op) continue;
      for (beat = 0; !sim_may_issue(op, beat); beat++) continue;
      addr = op->addr + 64 * (uint64_t)beat;
      op->ds_error[beat] = next_random() % 20 == 0;
      if (op->write && op->strobe[beat] == SIM_PARTIAL) {
        ds_merge(addr, &sim_keys[op->key], op->plain[beat], FULL >> 8, op->ds_error[beat] ? SLVERR : 0,
                 op->cipher[beat]);
      } else if (op->write) {
        encrypt(&sim_keys[op->key], addr, op->plain[beat], op->cipher[beat]);
        ds_write(addr, op->cipher[beat], op->ds_error[beat] ? SLVERR : 0);
      } else {
        ds_read(addr, op->cipher[beat], op->ds_error[beat] ? SLVERR : 0);
      }
      op->issued[beat] = 1;
    } else if (choice < 90) {
      op = sim_find((int)(next_random() % SIM_OPS), 1);
      if (!op) continue;
      if (op->write) {
        sim_answer_write(op);
      } else {
        int stale = bad_step && step >= bad_step && !stale_done && !op->failed && !op->ds_error[op->answered];
        stale_done |= stale;
        sim_answer_read(op, stale);
      }
    } else if (phase == 0 && !draining) {
      if (next_random() & 1)
        sim_program(1);
      else
        sim_random(1);
      phase = 1;
    } else if (phase == 1) {
      sim_current[1] = sim_key_count++;
      switch_order = sim_order;
      phase = 2;
    } else if (phase == 2) {
      model_key_status(status_value(1, 1, 1, 0, 0));
      phase = 3;
    } else if (phase == 3) {
      int older = 0;
      for (int i = 0; i < SIM_OPS; i++)
        if (sim_ops[i].used && sim_ops[i].order <= switch_order) older = 1;
      if (older) continue;
      model_key_status(status_value(1, 0, 1, 1, 0));
      phase = 0;
    }
  }
  model_final_check();
}

static void test_random_engine(void) {
  int before = scenario_failures;

  sim_run(40000, 0);
  expect_clean("random legal engine, 40000 steps");
  if (model_err_outstanding()) {
    printf("FAIL random legal engine: %d expected log entries never popped\n", model_err_outstanding());
    scenario_failures++;
  }
  sim_run(4000, 1500);
  expect_fault("random engine with one wrong read");
  report("random legal engine", before);
}


/* INTEGRITY MAC */

static void program_integrity(int kid, int mode, test_key_t *key) {
  memset(key, 0, sizeof(*key));
  key->mode = mode;
  random_bytes(key->k1, mode ? 32 : 16);
  random_bytes(key->k2, mode ? 32 : 16);
  stage_key(key);
  model_key_command(1, mode, kid, 1);
  model_key_status(status_value(kid, 1, 0, 0, 0));
  model_key_status(status_value(kid, 0, 1, 1, 0));
}

static uint32_t line_mac(const test_key_t *key, int kid, uint64_t addr, const uint8_t *cipher) {
  uint8_t h[16];
  uint8_t km[16];
  ime_aes_schedule_t schedule;

  ime_mac_keys(key->k1, key->k2, key->mode ? 8 : 4, h, km);
  ime_aes_expand(&schedule, km, 4);
  return ime_mac_line(h, &schedule, addr >> 6, kid, cipher);
}

static void write_mac_line(int port, int id, uint64_t addr, int kid, const test_key_t *key, const uint8_t *plain) {
  uint8_t cipher[IME_LINE_BYTES];

  model_req_begin(port, 1, id, addr, 0, 6, 1, kid);
  w_beat(port, plain, FULL, 1);
  encrypt(key, addr, plain, cipher);
  next_wuser = line_mac(key, kid, addr, cipher);
  ds_write(addr, cipher, 0);
  model_b_check(port, id, 0);
}

static void store_line(uint64_t addr, const uint8_t *data, uint32_t mac) {
  uint32_t words[16];

  next_wuser = mac;
  memory_write(addr, data);
  next_wuser = 0;
  ime_bytes_to_sv(data, words, IME_LINE_BYTES);
  model_ds_store(addr, words, (int)mac);
}

static void mac_failed_read(int port, int id, uint64_t addr, int kid) {
  uint8_t cipher[IME_LINE_BYTES];
  uint8_t zero[IME_LINE_BYTES] = {0};

  model_req_begin(port, 0, id, addr, 0, 6, 1, kid);
  ds_read(addr, cipher, 0);
  r_beat(port, id, zero, SLVERR, 1);
}

static void test_mac(void) {
  test_key_t key, other, bypass;
  uint8_t plain[3][IME_LINE_BYTES];
  uint8_t old_cipher[IME_LINE_BYTES];
  uint8_t cipher[IME_LINE_BYTES];
  uint8_t back[IME_LINE_BYTES];
  uint32_t old_mac;
  uint64_t base = 0x7654300000ull;
  int expected;
  int before = scenario_failures;

  fresh();
  count_reset();
  memset(&bypass, 0, sizeof(bypass));
  bypass.mode = -1;
  program_integrity(30, 1, &key);
  program(31, 0, &other);
  for (int i = 0; i < 3; i++) random_bytes(plain[i], IME_LINE_BYTES);
  expect_clean("program keys with and without integrity");

  write_mac_line(0, 1, base, 30, &key, plain[0]);
  read_line(1, 2, base, 30, &key, back);
  write_line(1, 3, base + 64, 31, &other, plain[1]);
  read_line(0, 3, base + 64, 31, &other, back);
  write_line(0, 4, base + 128, 0, &bypass, plain[1]);
  expect_clean("integrity line written with its MAC and read back, others with WUSER 0");

  /* replay of an older line and its MAC at the same address is accepted */
  memory_read(base, old_cipher);
  old_mac = memory_mac(base);
  write_mac_line(0, 1, base, 30, &key, plain[2]);
  store_line(base, old_cipher, old_mac);
  read_line(0, 5, base, 30, &key, back);
  if (memcmp(back, plain[0], IME_LINE_BYTES) != 0) {
    printf("FAIL replayed line does not decrypt to the older data\n");
    scenario_failures++;
  }
  expect_clean("replay of an older line and MAC is accepted");

  /* a flipped ciphertext bit, a flipped MAC bit, a moved line */
  memory_read(base, cipher);
  cipher[5] ^= 0x10;
  store_line(base, cipher, memory_mac(base));
  mac_failed_read(0, 6, base, 30);
  logged(base, 30, 0, 0, 9);
  cipher[5] ^= 0x10;
  store_line(base, cipher, old_mac ^ 0x80000000u);
  mac_failed_read(1, 6, base, 30);
  logged(base, 30, 1, 0, 9);
  store_line(base + 0x1000, old_cipher, old_mac);
  mac_failed_read(1, 7, base + 0x1000, 30);
  logged(base + 0x1000, 30, 1, 0, 9);
  expect_clean("tampered lines fail with cause MAC");

  /* never written, or written under a key ID without integrity */
  mac_failed_read(0, 8, base + 0x2000, 30);
  logged(base + 0x2000, 30, 0, 0, 9);
  mac_failed_read(0, 8, base + 64, 30);
  logged(base + 64, 30, 0, 0, 9);
  expect_clean("lines not written under the key fail with cause MAC");

  /* a controller error takes precedence and the MAC is not checked */
  model_req_begin(0, 0, 9, base + 0x2000, 0, 6, 1, 30);
  ds_read(base + 0x2000, cipher, SLVERR);
  memset(back, 0, sizeof(back));
  r_beat(0, 9, back, SLVERR, 1);
  logged(base + 0x2000, 30, 0, 0, 4);
  expect_clean("controller error ahead of the MAC");

  /* a merge whose fetch fails its MAC writes nothing */
  store_line(base + 0x3000, plain[0], 0x12345678u);
  model_req_begin(1, 1, 10, base + 0x3000, 0, 3, 1, 30);
  w_beat(1, plain[1], FULL, 1);
  {
    uint32_t words[16];
    memory_read(base + 0x3000, cipher);
    ime_bytes_to_sv(cipher, words, IME_LINE_BYTES);
    model_ds_read(2 << 7 | 3, base + 0x3000, words, 0, (int)memory_mac(base + 0x3000));
  }
  model_b_check(1, 10, SLVERR);
  logged(base + 0x3000, 30, 1, 1, 9);
  expect_clean("merge whose fetch fails its MAC");

  model_final_check();
  expect_clean("final check after MAC traffic");
  for (int port = 0; port < 2; port++) {
    if (count_expect(port ? 0x15C : 0x14C, &expected) != -1 || expected != 3) {
      printf("FAIL PORT%d_MAC_FAIL predicted %d, expected 3\n", port, expected);
      scenario_failures++;
    }
  }

  /* wrong outcomes */
  model_req_begin(0, 0, 11, base + 0x1000, 0, 6, 1, 30);
  ds_read(base + 0x1000, cipher, 0);
  decrypt(&key, base + 0x1000, cipher, back);
  r_beat(0, 11, back, 0, 1);
  expect_fault("OKAY for a line moved to another address");

  model_req_begin(0, 0, 12, base, 0, 6, 1, 30);
  ds_read(base, cipher, 0);
  r_beat(0, 12, back, SLVERR, 1);
  expect_fault("SLVERR for a line whose MAC matches");

  model_req_begin(0, 1, 13, base + 0x4000, 0, 6, 1, 30);
  w_beat(0, plain[0], FULL, 1);
  encrypt(&key, base + 0x4000, plain[0], cipher);
  next_wuser = line_mac(&key, 30, base + 0x4000, cipher) ^ 1;
  ds_write(base + 0x4000, cipher, 0);
  expect_fault("WUSER one bit off");

  model_req_begin(0, 1, 14, base + 0x4040, 0, 6, 1, 31);
  w_beat(0, plain[0], FULL, 1);
  encrypt(&other, base + 0x4040, plain[0], cipher);
  next_wuser = 1;
  ds_write(base + 0x4040, cipher, 0);
  expect_fault("WUSER not 0 for a key ID without integrity");
  report("integrity MAC outcomes", before);
}

/* RE-KEY JOB */

#define R_VERSION    0x000
#define R_IRQ_STATUS 0x008
#define R_SRC        0x180
#define R_DST        0x184
#define R_BASE_LO    0x188
#define R_BASE_HI    0x18C
#define R_LINES      0x190
#define R_SHARE      0x194
#define R_CTRL       0x198
#define R_STATUS     0x19C
#define R_PTR_LO     0x1A0
#define R_PTR_HI     0x1A4
#define R_FAIL_LO    0x1A8
#define R_FAIL_HI    0x1AC
#define R_HOLE_IDX   0x1B0
#define R_HOLE_LO    0x1B4
#define R_HOLE_HI    0x1B8
#define R_WRITTEN    0x1BC

#define START   1
#define STOP    2
#define RESUME  4
#define RELEASE 8

#define IDLE    0
#define RUNNING 1
#define DONE    2
#define STOPPED 3

typedef struct {
  int kid;
  int integrity;
  test_key_t key;
} held_key_t;

static held_key_t job_src;
static held_key_t job_dst;
static unsigned long long scenario_cycle;

/* REKEY_STATUS as the field table places STATE, STOPPING, ERROR, REFUSED, CODE and HOLES */
static unsigned job_status(int state, int stopping, int error, int refused, int code, int holes) {
  return (unsigned)(state | stopping << 2 | error << 3 | refused << 4 | code << 8 | holes << 16);
}

/* Every register access and job event gets a cycle of its own, so a read sees the state after the event */
static void tick(void) { model_set_cycle(++scenario_cycle); }

static void reg_write(int addr, unsigned data, int slverr) {
  tick();
  model_csr_write(addr, (int)data, 0xf, slverr);
  if (!slverr) count_csr_write(addr, (int)data);
}

static void reg_read(int addr, unsigned value) {
  tick();
  model_csr_read(addr, (int)value, 0);
}

static void region(int src, int dst, uint64_t base, uint32_t count) {
  reg_write(R_SRC, (unsigned)src, 0);
  reg_write(R_DST, (unsigned)dst, 0);
  reg_write(R_BASE_LO, (uint32_t)base, 0);
  reg_write(R_BASE_HI, (uint32_t)(base >> 32), 0);
  reg_write(R_LINES, count, 0);
}

static void program_held(held_key_t *held, int kid, int mode, int integrity) {
  held->kid = kid;
  held->integrity = integrity;
  if (integrity)
    program_integrity(kid, mode, &held->key);
  else
    program(kid, mode, &held->key);
}

static uint32_t mac_under(const held_key_t *held, uint64_t addr, const uint8_t *cipher) {
  return held->integrity ? line_mac(&held->key, held->kid, addr, cipher) : 0;
}

static void check_irq_rekey(const char *name, int set) {
  int expected;
  int mask = count_expect(R_IRQ_STATUS, &expected);

  if (!((mask >> 5) & 1) || ((expected >> 5) & 1) != set) {
    printf("FAIL %s: IRQ_STATUS.REKEY predicted %d (mask %08x), the interface gives %d\n", name, (expected >> 5) & 1,
           (unsigned)mask, set);
    scenario_failures++;
  }
}

static void check_same(const char *name, const uint8_t *got, const uint8_t *expected) {
  if (memcmp(got, expected, IME_LINE_BYTES) != 0) {
    printf("FAIL %s: line differs from the one written\n", name);
    scenario_failures++;
  }
}

/* Pop a job line's entry: PORT 0, WRITE 1, REKEY 1 */
static void logged_rekey(uint64_t addr, int kid, int cause) {
  int outstanding = model_err_outstanding();

  model_err_entry_rekey(addr, kid, 0, 1, 1, cause);
  if (model_err_outstanding() != outstanding - 1) {
    printf("FAIL job log entry addr %llx kid %d cause %d was not expected\n", (unsigned long long)addr, kid, cause);
    scenario_failures++;
  }
}

/* HOST LINES AS THE REMAP SERVES THEM */

static void host_write(int port, int id, uint64_t addr, int kid, const held_key_t *served, const uint8_t *plain) {
  uint8_t cipher[IME_LINE_BYTES];

  model_req_begin(port, 1, id, addr, 0, 6, 1, kid);
  w_beat(port, plain, FULL, 1);
  encrypt(&served->key, addr, plain, cipher);
  next_wuser = mac_under(served, addr, cipher);
  ds_write(addr, cipher, 0);
  model_b_check(port, id, 0);
}

static void host_read(int port, int id, uint64_t addr, int kid, const held_key_t *served, uint8_t *plain) {
  uint8_t cipher[IME_LINE_BYTES];

  model_req_begin(port, 0, id, addr, 0, 6, 1, kid);
  ds_read(addr, cipher, 0);
  decrypt(&served->key, addr, cipher, plain);
  r_beat(port, id, plain, 0, 1);
}

/* JOB LINES OF THE ENGINE STAND-IN */

static void job_admit(uint64_t line) {
  tick();
  model_rekey_admit(line);
}

static void job_end(uint64_t line, int written) {
  tick();
  model_rekey_line_end(line, written);
}

/* Fetch with kind 2 in the ID; returns the stored ciphertext */
static void job_fetch(uint64_t line, int resp, uint8_t *cipher) {
  uint32_t words[16];

  memory_read(line << 6, cipher);
  ime_bytes_to_sv(cipher, words, IME_LINE_BYTES);
  model_ds_read(2 << 7 | 120, line << 6, words, resp, (int)memory_mac(line << 6));
}

/* Write of a fetched line decrypted under one key and encrypted under another, with the latter's MAC */
static void job_store_as(uint64_t line, const uint8_t *fetched, const held_key_t *from, const held_key_t *to,
                         uint32_t mac_flip, int resp) {
  uint8_t plain[IME_LINE_BYTES];
  uint8_t cipher[IME_LINE_BYTES];
  uint64_t addr = line << 6;

  decrypt(&from->key, addr, fetched, plain);
  encrypt(&to->key, addr, plain, cipher);
  next_wuser = mac_under(to, addr, cipher) ^ mac_flip;
  ds_write_kind(2, addr, cipher, resp);
}

/* Fetch, write and end of a line admitted earlier */
static void job_line_end_of(uint64_t line) {
  uint8_t fetched[IME_LINE_BYTES];

  job_fetch(line, 0, fetched);
  job_store_as(line, fetched, &job_src, &job_dst, 0, 0);
  job_end(line, 1);
}

static void job_line(uint64_t line) {
  job_admit(line);
  job_line_end_of(line);
}

static void job_failed_fetch_admitted(uint64_t line) {
  uint8_t fetched[IME_LINE_BYTES];

  job_fetch(line, SLVERR, fetched);
  job_end(line, 0);
}

static void job_failed_fetch(uint64_t line) {
  uint8_t fetched[IME_LINE_BYTES];

  job_admit(line);
  job_fetch(line, SLVERR, fetched);
  job_end(line, 0);
}

/* Keys 5 and 6 hold SRC and DST, lines of the region are written under SRC, and the job is started */
static void rekey_setup(int src_mode, int src_integrity, int dst_mode, int dst_integrity, uint64_t base, int count,
                        uint8_t plain[][IME_LINE_BYTES]) {
  fresh();
  count_reset();
  count_csr_read(0x004, 1);
  program_held(&job_src, 5, src_mode, src_integrity);
  program_held(&job_dst, 6, dst_mode, dst_integrity);
  for (int i = 0; i < count; i++) {
    random_bytes(plain[i], IME_LINE_BYTES);
    host_write(i & 1, 1, (base + (uint64_t)i) << 6, 5, &job_src, plain[i]);
  }
  region(5, 6, base, (uint32_t)count);
  reg_write(R_CTRL, START, 0);
  reg_read(R_STATUS, job_status(RUNNING, 0, 0, 0, 0, 0));
  expect_clean("re-key job setup");
}

/* REGISTERS */

static void test_rekey_registers(void) {
  static const int zero_registers[] = {R_SRC,     R_DST,     R_BASE_LO,  R_BASE_HI,  R_LINES,   R_CTRL,
                                       R_STATUS,  R_PTR_LO,  R_PTR_HI,   R_FAIL_LO,  R_FAIL_HI, R_HOLE_IDX,
                                       R_HOLE_LO, R_HOLE_HI, R_WRITTEN};
  static const int read_only[] = {R_STATUS,  R_PTR_LO,  R_PTR_HI,  R_FAIL_LO,
                                  R_FAIL_HI, R_HOLE_LO, R_HOLE_HI, R_WRITTEN};
  int before = scenario_failures;

  fresh();
  count_reset();
  reg_read(R_VERSION, 0x00010400);
  for (size_t i = 0; i < sizeof(zero_registers) / sizeof(zero_registers[0]); i++) reg_read(zero_registers[i], 0);
  reg_read(R_SHARE, 0x10000081);
  expect_clean("VERSION 0x0001_0400 and re-key register reset values");
  reg_read(R_VERSION, 0x00010200);
  expect_fault("VERSION of minor version 2");
  reg_read(R_SHARE, 0x00000081);
  expect_fault("REKEY_SHARE without CAP 4096 at reset");

  /* WEIGHT 0 as 1, CONTEXTS 0 as 1 and above 16 as 16, CAP above 4096 as 4096 */
  reg_write(R_SHARE, 0, 0);
  reg_read(R_SHARE, 0x00000011);
  reg_write(R_SHARE, 17u << 4 | 5000u << 16, 0);
  reg_read(R_SHARE, 0x10000101);
  reg_write(R_SHARE, 0x0fff00f3, 0);
  reg_read(R_SHARE, 0x0fff00f3);
  expect_clean("REKEY_SHARE stored values");
  reg_write(R_SHARE, 17u << 4, 0);
  reg_read(R_SHARE, 0x00000111);
  expect_fault("CONTEXTS 17 stored as written");

  region(5, 6, 0x312345678ull, 9);
  reg_write(R_BASE_HI, 0xffffffff, 0);
  reg_read(R_SRC, 5);
  reg_read(R_DST, 6);
  reg_read(R_BASE_LO, 0x12345678);
  reg_read(R_BASE_HI, 3);
  reg_read(R_LINES, 9);
  reg_write(R_HOLE_IDX, 0x25, 0);
  reg_read(R_HOLE_IDX, 5);
  reg_read(R_HOLE_LO, 0);
  reg_read(R_HOLE_HI, 0);
  reg_read(R_CTRL, 0);
  expect_clean("job registers written in IDLE read back");

  for (size_t i = 0; i < sizeof(read_only) / sizeof(read_only[0]); i++) reg_write(read_only[i], 1, 1);
  reg_read(R_STATUS, 0);
  expect_clean("read-only re-key registers return PSLVERR and keep their value");
  reg_write(R_WRITTEN, 1, 0);
  expect_fault("REKEY_WRITTEN write taken");
  tick();
  model_csr_read(R_SRC + 2, 0, 1);
  model_csr_write(R_SRC + 1, 7, 0xf, 1);
  model_csr_write(R_SRC, 7, 0x3, 1);
  reg_read(R_SRC, 5);
  expect_clean("unaligned offsets and a partial PSTRB return PSLVERR");
  tick();
  model_csr_read(R_SRC + 2, 0, 0);
  expect_fault("unaligned re-key offset read without PSLVERR");
  model_csr_write(R_DST, 7, 0x3, 0);
  expect_fault("partial PSTRB write of REKEY_DST taken");
  tick();
  model_csr_write(R_CTRL, START, 0x1, 1);
  model_csr_write(R_SHARE, 0x00400011, 0xc, 1);
  reg_read(R_STATUS, 0);
  reg_read(R_SHARE, 0x00000101);
  expect_clean("partial PSTRB on REKEY_CTRL and REKEY_SHARE returns PSLVERR and changes nothing");
  tick();
  model_csr_write(R_CTRL, START, 0x1, 0);
  expect_fault("partial PSTRB write of REKEY_CTRL taken");
  report("re-key registers", before);
}

/* REFUSAL CODES */

static void test_rekey_refusals(void) {
  test_key_t next_key;
  uint8_t fetched[IME_LINE_BYTES];
  int before = scenario_failures;

  fresh();
  count_reset();
  count_csr_read(0x004, 1);
  program_held(&job_src, 5, 0, 0);
  program_held(&job_dst, 6, 1, 0);

  /* BAD_CMD 9 and BAD_STATE 8 from IDLE */
  reg_write(R_CTRL, 0, 0);
  reg_read(R_STATUS, job_status(IDLE, 0, 0, 1, 9, 0));
  reg_write(R_CTRL, START | STOP, 0);
  reg_read(R_STATUS, job_status(IDLE, 0, 0, 1, 9, 0));
  reg_write(R_CTRL, 0x10, 0);
  reg_read(R_STATUS, job_status(IDLE, 0, 0, 1, 9, 0));
  reg_write(R_CTRL, STOP, 0);
  reg_read(R_STATUS, job_status(IDLE, 0, 0, 1, 8, 0));
  reg_write(R_CTRL, RESUME, 0);
  reg_read(R_STATUS, job_status(IDLE, 0, 0, 1, 8, 0));
  reg_write(R_CTRL, RELEASE, 0);
  reg_read(R_STATUS, job_status(IDLE, 0, 0, 1, 8, 0));
  expect_clean("BAD_CMD for no bit or two bits, BAD_STATE for STOP, RESUME and RELEASE in IDLE");

  /* START checks in order: SAME_KID, KEY_BUSY, KID_INVALID, NO_LINES, PAST_TOP */
  region(5, 5, 0x100, 0);
  reg_write(R_CTRL, START, 0);
  reg_read(R_STATUS, job_status(IDLE, 0, 0, 1, 2, 0));
  region(7, 5, 0x100, 0);
  reg_write(R_CTRL, START, 0);
  reg_read(R_STATUS, job_status(IDLE, 0, 0, 1, 3, 0));
  region(5, 7, 0x100, 0);
  reg_write(R_CTRL, START, 0);
  reg_read(R_STATUS, job_status(IDLE, 0, 0, 1, 3, 0));
  region(5, 6, 0x100, 0);
  reg_write(R_CTRL, START, 0);
  reg_read(R_STATUS, job_status(IDLE, 0, 0, 1, 4, 0));
  region(5, 6, (1ull << 34) - 2, 3);
  reg_write(R_CTRL, START, 0);
  reg_read(R_STATUS, job_status(IDLE, 0, 0, 1, 5, 0));
  expect_clean("SAME_KID, KID_INVALID, NO_LINES and PAST_TOP in their order");
  region(5, 5, 0x100, 0);
  reg_write(R_CTRL, START, 0);
  reg_read(R_STATUS, job_status(IDLE, 0, 0, 1, 4, 0));
  expect_fault("NO_LINES reported ahead of SAME_KID");

  /* KEY_BUSY while a command on DST runs, ahead of KID_INVALID */
  memset(&next_key, 0, sizeof(next_key));
  random_bytes(next_key.k1, 32);
  random_bytes(next_key.k2, 32);
  next_key.mode = 1;
  stage_key(&next_key);
  model_key_command(1, 1, 6, 0);
  model_key_status(status_value(6, 1, 0, 0, 0));
  region(5, 6, 0x100, 4);
  reg_write(R_CTRL, START, 0);
  reg_read(R_STATUS, job_status(IDLE, 0, 0, 1, 6, 0));
  region(7, 6, 0x100, 4);
  reg_write(R_CTRL, START, 0);
  reg_read(R_STATUS, job_status(IDLE, 0, 0, 1, 6, 0));
  expect_clean("KEY_BUSY for a command on DST, ahead of KID_INVALID");
  reg_write(R_CTRL, START, 0);
  reg_read(R_STATUS, job_status(IDLE, 0, 0, 1, 3, 0));
  expect_fault("KID_INVALID while a command on DST runs");

  /* once the switch was seen the command may have ended unseen, so either outcome is allowed */
  model_key_status(status_value(6, 1, 1, 0, 0));
  job_dst.key = next_key;
  region(5, 6, 0x100, 4);
  reg_write(R_CTRL, START, 0);
  reg_read(R_STATUS, job_status(IDLE, 0, 0, 1, 6, 0));
  expect_clean("KEY_BUSY after the switch, before BUSY was seen clear");
  reg_write(R_CTRL, START, 0);
  reg_read(R_STATUS, job_status(RUNNING, 0, 0, 0, 0, 0));
  reg_read(R_PTR_LO, 0x100);
  expect_clean("START taken after the switch, REFUSED and CODE cleared, PTR at BASE");

  /* NOT_IDLE, BAD_STATE and register writes while RUNNING change nothing else */
  model_key_status(status_value(6, 0, 1, 1, 0));
  reg_write(R_CTRL, START, 0);
  reg_read(R_STATUS, job_status(RUNNING, 0, 0, 1, 1, 0));
  reg_write(R_CTRL, RESUME, 0);
  reg_read(R_STATUS, job_status(RUNNING, 0, 0, 1, 8, 0));
  reg_write(R_CTRL, RELEASE, 0);
  reg_read(R_STATUS, job_status(RUNNING, 0, 0, 1, 8, 0));
  reg_write(R_SRC, 9, 1);
  reg_write(R_LINES, 1, 1);
  reg_read(R_SRC, 5);
  reg_read(R_LINES, 4);
  reg_read(R_PTR_LO, 0x100);
  expect_clean("NOT_IDLE, BAD_STATE and PSLVERR on job registers while RUNNING");
  reg_write(R_BASE_LO, 0x200, 0);
  expect_fault("REKEY_BASE_LO write taken while RUNNING");
  reg_read(R_STATUS, job_status(RUNNING, 0, 0, 0, 0, 0));
  expect_fault("a refused command clears REFUSED");

  /* STOP with a line in flight, then BAD_STATE for RESUME while STOPPING */
  job_admit(0x100);
  reg_write(R_CTRL, STOP, 0);
  reg_read(R_STATUS, job_status(RUNNING, 1, 0, 0, 0, 0));
  reg_write(R_CTRL, RESUME, 0);
  reg_read(R_STATUS, job_status(RUNNING, 1, 0, 1, 8, 0));
  expect_clean("STOPPING with a line in flight, RESUME refused while STOPPING");
  reg_read(R_STATUS, job_status(STOPPED, 0, 0, 1, 8, 0));
  expect_fault("STOPPED with a job line in flight");
  job_fetch(0x100, 0, fetched);
  job_store_as(0x100, fetched, &job_src, &job_dst, 0, 0);
  job_end(0x100, 1);
  reg_read(R_STATUS, job_status(STOPPED, 0, 0, 1, 8, 0));
  reg_read(R_PTR_LO, 0x101);
  reg_read(R_WRITTEN, 1);
  expect_clean("STOPPED keeps the refusal of the last command");
  check_irq_rekey("IRQ_STATUS.REKEY at STOPPED", 1);
  count_csr_write(R_IRQ_STATUS, 0x20);
  check_irq_rekey("IRQ_STATUS.REKEY cleared", 0);

  /* RESUME to DONE, then NOT_IDLE and RELEASE */
  reg_write(R_CTRL, RESUME, 0);
  reg_read(R_STATUS, job_status(RUNNING, 0, 0, 0, 0, 0));
  for (uint64_t line = 0x101; line < 0x104; line++) job_line(line);
  reg_read(R_STATUS, job_status(DONE, 0, 0, 0, 0, 0));
  reg_write(R_CTRL, STOP, 0);
  reg_read(R_STATUS, job_status(DONE, 0, 0, 1, 8, 0));
  reg_write(R_CTRL, START, 0);
  reg_read(R_STATUS, job_status(DONE, 0, 0, 1, 1, 0));
  reg_write(R_CTRL, RELEASE, 0);
  reg_read(R_STATUS, job_status(IDLE, 0, 0, 0, 0, 0));
  reg_read(R_PTR_LO, 0x104);
  reg_read(R_WRITTEN, 4);
  expect_clean("RESUME to DONE, STOP refused in DONE, RELEASE to IDLE");

  /* a region ending exactly at the top, stopped with nothing in flight */
  region(5, 6, (1ull << 34) - 2, 2);
  reg_write(R_CTRL, START, 0);
  reg_read(R_STATUS, job_status(RUNNING, 0, 0, 0, 0, 0));
  reg_read(R_PTR_HI, 3);
  reg_read(R_PTR_LO, 0xfffffffe);
  reg_write(R_CTRL, STOP, 0);
  reg_read(R_STATUS, job_status(STOPPED, 0, 0, 0, 0, 0));
  reg_write(R_CTRL, RELEASE, 0);
  reg_read(R_STATUS, job_status(IDLE, 0, 0, 0, 0, 0));
  expect_clean("region up to 2^34 lines taken, STOP with nothing in flight stops at once");
  model_final_check();
  expect_clean("final check after the refusal sequence");
  report("re-key commands and refusal codes", before);
}

/* STOP WHILE STOPPING */

static void test_rekey_stop_stopping(void) {
  uint8_t plain[8][IME_LINE_BYTES];
  uint64_t base = 0x4800;
  int before = scenario_failures;

  /* the first line's fetch fails with three more lines in flight, then STOP */
  rekey_setup(0, 0, 1, 0, base, 8, plain);
  for (uint64_t line = base; line < base + 4; line++) job_admit(line);
  job_failed_fetch_admitted(base);
  logged_rekey(base << 6, 5, 6);
  reg_read(R_STATUS, job_status(RUNNING, 1, 1, 0, 0, 1));
  reg_write(R_CTRL, STOP, 0);
  reg_read(R_STATUS, job_status(RUNNING, 1, 1, 0, 0, 1));
  expect_clean("STOP taken while STOPPING after a failed line");
  reg_read(R_STATUS, job_status(RUNNING, 1, 1, 1, 8, 1));
  expect_fault("STOP refused with BAD_STATE while RUNNING after a failed line");
  job_line_end_of(base + 1);
  reg_read(R_STATUS, job_status(RUNNING, 1, 1, 0, 0, 1));
  job_line_end_of(base + 2);
  reg_read(R_STATUS, job_status(RUNNING, 1, 1, 0, 0, 1));
  job_line_end_of(base + 3);
  reg_read(R_STATUS, job_status(STOPPED, 0, 1, 0, 0, 1));
  reg_read(R_PTR_LO, (uint32_t)base + 4);
  reg_read(R_WRITTEN, 3);
  check_irq_rekey("IRQ_STATUS.REKEY once the lines in flight ended", 1);
  expect_clean("RUNNING until the lines in flight end, then STOPPED");
  model_final_check();
  expect_clean("final check after a STOP that followed a failed line");

  /* a second STOP while the lines of the first are in flight */
  rekey_setup(1, 0, 0, 0, base, 8, plain);
  job_admit(base);
  job_admit(base + 1);
  reg_write(R_CTRL, STOP, 0);
  reg_read(R_STATUS, job_status(RUNNING, 1, 0, 0, 0, 0));
  reg_write(R_CTRL, STOP, 0);
  reg_read(R_STATUS, job_status(RUNNING, 1, 0, 0, 0, 0));
  expect_clean("second STOP taken while STOPPING");
  reg_read(R_STATUS, job_status(RUNNING, 1, 0, 1, 8, 0));
  expect_fault("second STOP refused with BAD_STATE while RUNNING");
  job_line_end_of(base);
  reg_read(R_STATUS, job_status(RUNNING, 1, 0, 0, 0, 0));
  job_line_end_of(base + 1);
  reg_read(R_STATUS, job_status(STOPPED, 0, 0, 0, 0, 0));
  reg_read(R_PTR_LO, (uint32_t)base + 2);
  expect_clean("STOPPED after the second STOP once both lines ended");
  reg_write(R_CTRL, STOP, 0);
  reg_read(R_STATUS, job_status(STOPPED, 0, 0, 1, 8, 0));
  expect_clean("STOP refused with BAD_STATE once STOPPED");
  model_final_check();
  expect_clean("final check after STOP while STOPPING");
  report("STOP while STOPPING", before);
}

/* START THAT KEY_BUSY MAY REFUSE */

static void test_rekey_start_busy(void) {
  test_key_t next_key;
  int before = scenario_failures;

  for (int outcome = 0; outcome < 3; outcome++) {
    fresh();
    count_reset();
    count_csr_read(0x004, 1);
    program_held(&job_src, 5, 0, 0);
    program_held(&job_dst, 6, 0, 0);
    memset(&next_key, 0, sizeof(next_key));
    random_bytes(next_key.k1, 16);
    random_bytes(next_key.k2, 16);
    stage_key(&next_key);
    model_key_command(1, 0, 5, 0);
    model_key_status(status_value(5, 1, 1, 0, 0));
    region(5, 6, 0x200, 2);
    reg_write(R_CTRL, START, 0);
    begin();
    if (outcome == 0) {
      reg_read(R_STATUS, job_status(IDLE, 0, 0, 1, 6, 0));
      reg_write(R_CTRL, START, 0);
      reg_read(R_STATUS, job_status(IDLE, 0, 0, 1, 6, 0));
      expect_clean("START refused with KEY_BUSY while the switched command may still run");
    } else if (outcome == 1) {
      reg_read(R_STATUS, job_status(RUNNING, 0, 0, 0, 0, 0));
      reg_write(R_SRC, 9, 1);
      expect_clean("START taken while the switched command may have ended");
    } else {
      reg_read(R_STATUS, job_status(IDLE, 0, 0, 1, 3, 0));
      expect_fault("START refused with KID_INVALID instead");
    }
  }
  report("START while a switched key command may still run", before);
}

/* A JOB TO DONE */

static void test_rekey_done(void) {
  uint8_t plain[5][IME_LINE_BYTES];
  uint8_t back[IME_LINE_BYTES];
  uint64_t base = 0x2000;
  held_key_t outside;
  int before = scenario_failures;

  rekey_setup(0, 0, 1, 1, base, 4, plain);
  outside = job_src;
  random_bytes(plain[4], IME_LINE_BYTES);
  host_write(0, 2, (base + 4) << 6, 5, &outside, plain[4]);
  reg_read(R_PTR_LO, (uint32_t)base);
  check_irq_rekey("IRQ_STATUS.REKEY while RUNNING", 0);
  for (int i = 0; i < 4; i++) {
    job_line(base + (uint64_t)i);
    reg_read(R_PTR_LO, (uint32_t)(base + (uint64_t)i + 1));
    reg_read(R_WRITTEN, (uint32_t)i + 1);
  }
  reg_read(R_STATUS, job_status(DONE, 0, 0, 0, 0, 0));
  expect_clean("four lines from XTS-128 to XTS-256 with integrity, PTR and WRITTEN, DONE");
  check_irq_rekey("IRQ_STATUS.REKEY at DONE", 1);
  model_rekey_done_check();
  expect_clean("DONE check: the region holds DST's ciphertext");

  /* reads of either key ID are served with DST, and get the last plaintext */
  host_read(0, 3, base << 6, 5, &job_dst, back);
  check_same("read of SRC after the job", back, plain[0]);
  host_read(1, 3, (base + 1) << 6, 6, &job_dst, back);
  check_same("read of DST after the job", back, plain[1]);
  host_read(1, 3, (base + 4) << 6, 5, &outside, back);
  check_same("read outside the region", back, plain[4]);
  expect_clean("region served with DST under either key ID, outside with SRC");
  host_read(0, 4, (base + 2) << 6, 5, &job_src, back);
  expect_fault("read of SRC decrypted under SRC after the job");
  reg_read(R_STATUS, job_status(RUNNING, 0, 0, 0, 0, 0));
  expect_fault("RUNNING after the last line ended");

  reg_write(R_CTRL, RELEASE, 0);
  reg_read(R_STATUS, job_status(IDLE, 0, 0, 0, 0, 0));
  reg_read(R_PTR_LO, (uint32_t)(base + 4));
  reg_read(R_WRITTEN, 4);
  host_read(0, 5, (base + 3) << 6, 5, &job_src, back);
  expect_clean("after RELEASE the remap ends and SRC is served with its own key");
  host_read(0, 5, (base + 3) << 6, 5, &job_dst, back);
  expect_fault("after RELEASE a read of SRC still served with DST");
  model_rekey_done_check();
  expect_fault("DONE check after RELEASE");
  report("re-key job to DONE", before);
}

/* A HOST WRITE AND THE JOB LINE ON ONE LINE */

static void test_rekey_orders(void) {
  uint8_t plain[4][IME_LINE_BYTES];
  uint8_t host[IME_LINE_BYTES];
  uint8_t later[IME_LINE_BYTES];
  uint8_t back[IME_LINE_BYTES];
  uint8_t fetched[IME_LINE_BYTES];
  uint8_t cipher[IME_LINE_BYTES];
  uint64_t base = 0x3000;
  int before = scenario_failures;

  random_bytes(host, sizeof(host));
  random_bytes(later, sizeof(later));

  /* host write first: ahead of PTR it is stored under SRC, and the job carries it to DST */
  rekey_setup(0, 0, 1, 1, base, 4, plain);
  host_write(1, 1, (base + 2) << 6, 6, &job_src, host);
  expect_clean("write of DST ahead of PTR stored under SRC");
  for (int i = 0; i < 3; i++) job_line(base + (uint64_t)i);
  host_read(0, 2, (base + 2) << 6, 5, &job_dst, back);
  check_same("job carried the host write", back, host);
  expect_clean("job line after the host write carries its plaintext under DST");

  /* job line first: a later write of SRC is stored under DST with DST's MAC */
  job_line(base + 3);
  host_write(0, 3, (base + 3) << 6, 5, &job_dst, later);
  host_read(1, 3, (base + 3) << 6, 6, &job_dst, back);
  check_same("write after the job line", back, later);
  reg_read(R_STATUS, job_status(DONE, 0, 0, 0, 0, 0));
  model_rekey_done_check();
  model_final_check();
  expect_clean("host write after the job line stored under DST, DONE check");

  /* wrong keys on either side of the job's write */
  rekey_setup(0, 0, 1, 1, base, 4, plain);
  host_write(1, 1, (base + 2) << 6, 6, &job_dst, host);
  expect_fault("write ahead of the job line stored under DST");
  job_line(base);
  host_write(0, 1, base << 6, 5, &job_src, later);
  expect_fault("write after the job line stored under SRC");

  /* a host write admitted ahead of the job line that reaches the controller between the job's fetch and
     its write: the job's write from the older fetch would undo it */
  rekey_setup(0, 0, 1, 0, base, 4, plain);
  model_req_begin(1, 1, 4, (base + 1) << 6, 0, 6, 1, 6);
  w_beat(1, host, FULL, 1);
  job_line(base);
  job_admit(base + 1);
  job_fetch(base + 1, 0, fetched);
  encrypt(&job_src.key, (base + 1) << 6, host, cipher);
  ds_write((base + 1) << 6, cipher, 0);
  model_b_check(1, 4, 0);
  expect_clean("older host write reaches the controller after the job's fetch");
  job_store_as(base + 1, fetched, &job_src, &job_dst, 0, 0);
  expect_fault("job write from a fetch older than the host write");
  job_end(base + 1, 1);
  begin();

  /* the job's own write: under DST, with DST's MAC */
  rekey_setup(1, 0, 0, 1, base, 4, plain);
  job_admit(base);
  job_fetch(base, 0, fetched);
  job_store_as(base, fetched, &job_src, &job_src, 0, 0);
  expect_fault("job write under SRC");
  job_store_as(base, fetched, &job_src, &job_dst, 0x100, 0);
  expect_fault("job write with a wrong MAC");
  job_store_as(base, fetched, &job_src, &job_dst, 0, 0);
  job_end(base, 1);
  expect_clean("job write under DST with its MAC");
  report("host writes and job lines on one line, both orders", before);
}

/* IN-FLIGHT WAIT */

static void test_rekey_wait(void) {
  uint8_t plain[3][IME_LINE_BYTES];
  uint8_t back[IME_LINE_BYTES];
  uint8_t fetched[IME_LINE_BYTES];
  uint64_t base = 0x4000;
  int before = scenario_failures;

  rekey_setup(0, 0, 1, 0, base, 3, plain);
  host_read(0, 1, (base + 1) << 6, 6, &job_src, back);
  check_same("read ahead of PTR", back, plain[1]);
  expect_clean("read of DST ahead of PTR served with SRC");
  job_admit(base);
  model_req_begin(1, 0, 2, base << 6, 0, 6, 1, 6);
  job_fetch(base, 0, fetched);
  job_store_as(base, fetched, &job_src, &job_dst, 0, 0);
  job_end(base, 1);
  ds_read(base << 6, fetched, 0);
  decrypt(&job_dst.key, base << 6, fetched, back);
  r_beat(1, 2, back, 0, 1);
  expect_clean("read handshaken while the job line is in flight waits and is served with DST");

  reg_write(R_CTRL, STOP, 0);
  reg_read(R_STATUS, job_status(STOPPED, 0, 0, 0, 0, 0));
  host_read(1, 3, (base + 1) << 6, 6, &job_src, back);
  expect_clean("line at PTR of a stopped job served with SRC");
  reg_write(R_CTRL, RESUME, 0);
  model_req_begin(0, 0, 4, (base + 1) << 6, 0, 6, 1, 5);
  job_line(base + 1);
  ds_read((base + 1) << 6, fetched, 0);
  decrypt(&job_dst.key, (base + 1) << 6, fetched, back);
  r_beat(0, 4, back, 0, 1);
  check_same("read at PTR after RESUME", back, plain[1]);
  expect_clean("read at PTR of a running job waits for its job line");

  /* a read of the line at PTR may go ahead of the job line, and is then served with SRC */
  rekey_setup(0, 0, 1, 0, base, 3, plain);
  host_read(0, 1, base << 6, 6, &job_src, back);
  check_same("read at PTR ahead of the job line", back, plain[0]);
  job_line(base);
  expect_clean("read of the line at PTR ahead of the job line served with SRC");
  rekey_setup(0, 0, 1, 0, base, 3, plain);
  host_read(0, 1, base << 6, 6, &job_dst, back);
  expect_fault("read of the line at PTR ahead of the job line served with DST");

  /* a read of a line with a job line in flight may not reach the controller before the job's write */
  rekey_setup(0, 0, 1, 0, base, 3, plain);
  job_admit(base);
  host_read(0, 1, base << 6, 6, &job_src, back);
  expect_fault("read of a line with a job line in flight, before the job's write");

  /* admissions must follow PTR, the state, CONTEXTS and the hole list */
  rekey_setup(0, 0, 1, 0, base, 3, plain);
  job_admit(base + 1);
  expect_fault("job line admitted ahead of PTR");
  rekey_setup(0, 0, 1, 0, base, 3, plain);
  reg_write(R_SHARE, 1u << 4 | 4096u << 16 | 1, 0);
  tick();
  tick();
  tick();
  job_admit(base);
  expect_clean("one job line with CONTEXTS 1");
  job_admit(base + 1);
  expect_fault("second job line in flight with CONTEXTS 1");
  rekey_setup(0, 0, 1, 0, base, 3, plain);
  reg_write(R_CTRL, STOP, 0);
  job_admit(base);
  expect_fault("job line admitted while STOPPED");
  model_rekey_admit(base + 5);
  expect_fault("job line admitted outside the region");
  model_rekey_line_end(base + 2, 1);
  expect_fault("end of a job line never admitted");

  /* a read in the cycle of an admission may show PTR before or after it, never older */
  rekey_setup(0, 0, 1, 0, base, 3, plain);
  tick();
  model_rekey_admit(base);
  model_csr_read(R_PTR_LO, (int)base, 0);
  model_csr_read(R_PTR_LO, (int)base + 1, 0);
  expect_clean("PTR in the cycle of an admission, before or after it");
  reg_read(R_PTR_LO, (uint32_t)base);
  expect_fault("PTR a cycle after the admission still at BASE");
  report("in-flight wait and job admissions", before);
}

/* FAILED JOB LINES AND HOLES */

static void test_rekey_failures(void) {
  uint8_t plain[3][IME_LINE_BYTES];
  uint8_t back[IME_LINE_BYTES];
  uint8_t fetched[IME_LINE_BYTES];
  uint64_t base = 0x5000;
  int before = scenario_failures;

  /* a fetch error makes a hole, stops the job and is logged with SRC */
  rekey_setup(0, 0, 1, 1, base, 3, plain);
  job_failed_fetch(base);
  reg_read(R_STATUS, job_status(STOPPED, 0, 1, 0, 0, 1));
  reg_read(R_FAIL_LO, (uint32_t)base);
  reg_read(R_FAIL_HI, 0);
  reg_read(R_HOLE_LO, (uint32_t)base);
  reg_read(R_HOLE_HI, 0x80000000u);
  reg_write(R_HOLE_IDX, 1, 0);
  reg_read(R_HOLE_LO, 0);
  reg_read(R_HOLE_HI, 0);
  reg_read(R_WRITTEN, 0);
  check_irq_rekey("IRQ_STATUS.REKEY at STOPPED after a failed line", 1);
  logged_rekey(base << 6, 5, 6);
  expect_clean("fetch error: hole, FAIL, ERROR, STOPPED, log entry with REKEY 1 and KID SRC");
  host_read(0, 1, base << 6, 6, &job_src, back);
  check_same("read of a hole", back, plain[0]);
  expect_clean("hole served with SRC");
  reg_write(R_CTRL, RESUME, 0);
  reg_read(R_STATUS, job_status(RUNNING, 0, 1, 0, 0, 1));
  job_line(base + 1);
  job_line(base + 2);
  reg_read(R_STATUS, job_status(DONE, 0, 1, 0, 0, 1));
  reg_read(R_PTR_LO, (uint32_t)base + 3);
  reg_read(R_WRITTEN, 2);
  model_rekey_done_check();
  host_read(1, 2, base << 6, 5, &job_src, back);
  expect_clean("RESUME keeps the hole, DONE with a hole, DONE check skips it");
  reg_write(R_CTRL, RELEASE, 0);
  reg_write(R_HOLE_IDX, 0, 0);
  reg_read(R_STATUS, job_status(IDLE, 0, 1, 0, 0, 0));
  reg_read(R_HOLE_LO, 0);
  reg_read(R_HOLE_HI, 0);
  reg_read(R_FAIL_LO, (uint32_t)base);
  expect_clean("RELEASE clears the holes");
  model_final_check();
  expect_clean("final check after a hole");

  rekey_setup(0, 0, 1, 1, base, 3, plain);
  job_failed_fetch(base);
  reg_read(R_STATUS, job_status(STOPPED, 0, 0, 0, 0, 1));
  expect_fault("failed line without ERROR");
  model_err_entry(base << 6, 5, 0, 1, 6);
  model_final_check();
  expect_fault("job entry popped with REKEY 0");
  rekey_setup(0, 0, 1, 1, base, 3, plain);
  job_failed_fetch(base);
  model_err_entry_rekey(base << 6, 6, 0, 1, 1, 6);
  model_final_check();
  expect_fault("job entry popped with KID DST");
  rekey_setup(0, 0, 1, 1, base, 3, plain);
  job_failed_fetch(base);
  host_read(0, 1, base << 6, 6, &job_dst, back);
  expect_fault("hole served with DST");

  /* MAC failure of the fetch under SRC */
  rekey_setup(1, 1, 0, 0, base, 3, plain);
  memory_read(base << 6, fetched);
  store_line(base << 6, fetched, memory_mac(base << 6) ^ 1);
  job_admit(base);
  job_fetch(base, 0, fetched);
  job_end(base, 0);
  logged_rekey(base << 6, 5, 9);
  reg_read(R_STATUS, job_status(STOPPED, 0, 1, 0, 0, 1));
  expect_clean("fetch failing its MAC under SRC: cause MAC");
  rekey_setup(1, 1, 0, 0, base, 3, plain);
  memory_read(base << 6, fetched);
  store_line(base << 6, fetched, memory_mac(base << 6) ^ 1);
  job_admit(base);
  job_fetch(base, 0, fetched);
  job_store_as(base, fetched, &job_src, &job_dst, 0, 0);
  expect_fault("job line written after its fetch failed its MAC");

  /* KEY_UE on a word the job reads, and none on a word it does not read */
  rekey_setup(0, 0, 1, 0, base, 3, plain);
  model_key_fault_bank(6, 3);
  job_admit(base);
  job_fetch(base, 0, fetched);
  job_end(base, 0);
  logged_rekey(base << 6, 6, 3);
  expect_clean("W-K1 of DST uncorrectable: cause KEY_UE with KID DST");
  rekey_setup(0, 0, 1, 0, base, 3, plain);
  model_key_fault_bank(6, 2);
  job_admit(base);
  job_fetch(base, 0, fetched);
  job_end(base, 0);
  model_err_entry_rekey(base << 6, 5, 0, 1, 1, 3);
  model_final_check();
  expect_fault("W-K2 of DST uncorrectable logged with KID SRC");
  rekey_setup(0, 0, 1, 0, base, 3, plain);
  model_key_fault_bank(5, 1);
  job_admit(base);
  job_fetch(base, 0, fetched);
  job_end(base, 0);
  logged_rekey(base << 6, 5, 3);
  expect_clean("R-K1D of SRC uncorrectable: cause KEY_UE with KID SRC");
  rekey_setup(0, 0, 1, 0, base, 3, plain);
  model_key_fault_bank(5, 0);
  job_admit(base);
  job_fetch(base, 0, fetched);
  job_end(base, 0);
  expect_fault("job line failed with only R-K2 of SRC bad, which it does not read");

  /* a controller error on the job's write is a hole with DS_WR and KID DST, and the job stops */
  rekey_setup(0, 0, 1, 0, base, 3, plain);
  job_admit(base);
  job_fetch(base, 0, fetched);
  job_store_as(base, fetched, &job_src, &job_dst, 0, SLVERR);
  job_end(base, 0);
  logged_rekey(base << 6, 6, 5);
  reg_read(R_STATUS, job_status(STOPPED, 0, 1, 0, 0, 1));
  reg_read(R_FAIL_LO, (uint32_t)base);
  reg_read(R_HOLE_LO, (uint32_t)base);
  reg_read(R_HOLE_HI, 0x80000000u);
  reg_read(R_WRITTEN, 0);
  host_read(0, 1, base << 6, 6, &job_src, back);
  check_same("read of a line whose job write failed", back, plain[0]);
  expect_clean("controller error on the job's write: DS_WR, hole served with SRC, ERROR, FAIL, STOPPED");
  reg_read(R_WRITTEN, 1);
  expect_fault("job line whose write got DS_WR counted in REKEY_WRITTEN");
  reg_read(R_STATUS, job_status(STOPPED, 0, 0, 0, 0, 0));
  expect_fault("controller error on the job's write left no hole");
  host_read(1, 2, base << 6, 5, &job_dst, back);
  expect_fault("line whose job write failed served with DST");
  rekey_setup(0, 0, 1, 0, base, 3, plain);
  job_admit(base);
  job_fetch(base, 0, fetched);
  job_store_as(base, fetched, &job_src, &job_dst, 0, SLVERR);
  job_end(base, 1);
  logged_rekey(base << 6, 6, 5);
  expect_fault("job line whose write got DS_WR ended as written");
  rekey_setup(0, 0, 1, 0, base, 3, plain);
  job_admit(base);
  job_fetch(base, 0, fetched);
  job_store_as(base, fetched, &job_src, &job_dst, 0, SLVERR);
  job_end(base, 0);
  model_err_entry_rekey(base << 6, 5, 0, 1, 1, 5);
  model_final_check();
  expect_fault("DS_WR of a job write logged with KID SRC");
  rekey_setup(0, 0, 1, 0, base, 3, plain);
  job_admit(base);
  job_fetch(base, 0, fetched);
  job_end(base, 0);
  expect_fault("job line failed with nothing to explain it");
  report("failed job lines and holes", before);
}

/* HOLES_FULL */

static void fill_holes(uint64_t base, int count) {
  for (int i = 0; i < count; i++) {
    job_failed_fetch(base + (uint64_t)i);
    logged_rekey((base + (uint64_t)i) << 6, 5, 6);
    if (i + 1 < count) reg_write(R_CTRL, RESUME, 0);
  }
}

static void test_rekey_holes_full(void) {
  uint64_t base = 0x6000;
  int before = scenario_failures;

  fresh();
  count_reset();
  count_csr_read(0x004, 1);
  program_held(&job_src, 5, 0, 0);
  program_held(&job_dst, 6, 0, 0);
  region(5, 6, base, 20);
  reg_write(R_CTRL, START, 0);
  fill_holes(base, 16);
  reg_read(R_STATUS, job_status(STOPPED, 0, 1, 0, 0, 16));
  reg_write(R_CTRL, RESUME, 0);
  reg_read(R_STATUS, job_status(STOPPED, 0, 1, 1, 7, 16));
  reg_write(R_HOLE_IDX, 15, 0);
  reg_read(R_HOLE_LO, (uint32_t)base + 15);
  reg_read(R_HOLE_HI, 0x80000000u);
  reg_read(R_FAIL_LO, (uint32_t)base);
  reg_read(R_PTR_LO, (uint32_t)base + 16);
  reg_write(R_CTRL, RELEASE, 0);
  reg_read(R_STATUS, job_status(IDLE, 0, 1, 0, 0, 0));
  reg_read(R_HOLE_HI, 0);
  expect_clean("sixteen holes, RESUME refused with HOLES_FULL, RELEASE");
  if (model_err_outstanding()) {
    printf("FAIL sixteen holes: %d job log entries never popped\n", model_err_outstanding());
    scenario_failures++;
  }

  /* with 15 holes only one job line may be in flight */
  fresh();
  count_reset();
  count_csr_read(0x004, 1);
  program_held(&job_src, 5, 0, 0);
  program_held(&job_dst, 6, 0, 0);
  region(5, 6, base, 20);
  reg_write(R_CTRL, START, 0);
  fill_holes(base, 15);
  reg_write(R_CTRL, RESUME, 0);
  job_admit(base + 15);
  expect_clean("one job line in flight with 15 holes");
  job_admit(base + 16);
  expect_fault("two job lines in flight with 15 holes");
  report("hole list full", before);
}

/* END STATE */

static void test_rekey_end_state(void) {
  uint8_t plain[3][IME_LINE_BYTES];
  uint8_t fetched[IME_LINE_BYTES];
  uint64_t base = 0x6800;
  uint64_t top = (1ull << 34) - 2;
  int before = scenario_failures;

  /* a STOP after the last admission does not change DONE */
  rekey_setup(0, 0, 1, 0, base, 2, plain);
  job_line(base);
  job_admit(base + 1);
  reg_write(R_CTRL, STOP, 0);
  reg_read(R_STATUS, job_status(RUNNING, 1, 0, 0, 0, 0));
  job_fetch(base + 1, 0, fetched);
  job_store_as(base + 1, fetched, &job_src, &job_dst, 0, 0);
  job_end(base + 1, 1);
  reg_read(R_STATUS, job_status(DONE, 0, 0, 0, 0, 0));
  model_rekey_done_check();
  expect_clean("STOP after the last admission ends in DONE");
  rekey_setup(0, 0, 1, 0, base, 2, plain);
  job_line(base);
  job_admit(base + 1);
  reg_write(R_CTRL, STOP, 0);
  job_fetch(base + 1, 0, fetched);
  job_store_as(base + 1, fetched, &job_src, &job_dst, 0, 0);
  job_end(base + 1, 1);
  reg_read(R_STATUS, job_status(STOPPED, 0, 0, 0, 0, 0));
  expect_fault("STOPPED after a STOP that followed the last admission");

  /* a failed last line ends in STOPPED with PTR at the end, and RESUME there ends in DONE */
  rekey_setup(0, 0, 1, 0, base, 2, plain);
  job_line(base);
  job_failed_fetch(base + 1);
  logged_rekey((base + 1) << 6, 5, 6);
  reg_read(R_STATUS, job_status(STOPPED, 0, 1, 0, 0, 1));
  reg_read(R_PTR_LO, (uint32_t)base + 2);
  expect_clean("failed last line: STOPPED with PTR at the end");
  reg_write(R_CTRL, RESUME, 0);
  reg_read(R_STATUS, job_status(DONE, 0, 1, 0, 0, 1));
  check_irq_rekey("IRQ_STATUS.REKEY after RESUME at the end", 1);
  model_rekey_done_check();
  expect_clean("RESUME with PTR at the end: DONE, the hole kept");
  rekey_setup(0, 0, 1, 0, base, 2, plain);
  job_line(base);
  job_failed_fetch(base + 1);
  logged_rekey((base + 1) << 6, 5, 6);
  reg_read(R_STATUS, job_status(DONE, 0, 1, 0, 0, 1));
  expect_fault("DONE after a failed last line");

  /* a region that ends at the top of the space leaves PTR at 2^34 */
  rekey_setup(1, 0, 0, 1, top, 2, plain);
  job_line(top);
  job_line(top + 1);
  reg_read(R_STATUS, job_status(DONE, 0, 0, 0, 0, 0));
  reg_read(R_PTR_LO, 0);
  reg_read(R_PTR_HI, 4);
  model_rekey_done_check();
  expect_clean("region ending at 2^34 lines: PTR_HI 4 at DONE");
  reg_read(R_PTR_HI, 0);
  expect_fault("PTR_HI without its third bit at the top of the space");
  report("end state and PTR width", before);
}

/* KEY COMMANDS ON HELD KEY IDS */

static void test_rekey_held(void) {
  uint8_t plain[2][IME_LINE_BYTES];
  test_key_t key;
  uint32_t packed[4] = {1, 2, 3, 4};
  uint64_t base = 0x7000;
  int before = scenario_failures;

  rekey_setup(0, 0, 1, 0, base, 2, plain);
  memset(&key, 0, sizeof(key));
  random_bytes(key.k1, 16);
  random_bytes(key.k2, 16);
  stage_key(&key);
  model_key_command(1, 0, 6, 0);
  model_key_status(status_value(6, 0, 0, 1, 4));
  model_key_command(3, 0, 5, 0);
  model_key_status(status_value(5, 0, 0, 1, 4));
  model_key_command(2, 0, 6, 0);
  model_key_status(status_value(6, 0, 0, 1, 4));
  expect_clean("PROGRAM, ZEROIZE and RANDOM of held key IDs refused with REKEY_HELD");
  model_key_command(2, 0, 5, 0);
  model_entropy_word(packed);
  expect_fault("RANDOM of a held key ID takes entropy");
  model_key_status(status_value(5, 0, 0, 1, 4));

  /* a held ZEROIZE is not taken while a RANDOM of another key ID waits for entropy */
  model_key_command(2, 0, 9, 0);
  model_key_command(3, 0, 5, 0);
  expect_fault("ZEROIZE of a held key ID taken while a RANDOM waits for entropy");
  for (int w = 0; w < 2; w++) {
    random_bytes((uint8_t *)packed, 16);
    model_entropy_word(packed);
  }
  model_key_status(status_value(9, 0, 1, 1, 0));
  expect_clean("RANDOM goes on after a held ZEROIZE got PSLVERR");
  stage_key(&key);
  model_key_command(1, 0, 5, 0);
  model_key_status(status_value(5, 0, 1, 1, 0));
  expect_fault("PROGRAM of SRC switched");
  program(9, 0, &key);
  expect_clean("PROGRAM of another key ID runs");
  job_line(base);
  job_line(base + 1);
  reg_write(R_CTRL, RELEASE, 0);
  program(6, 0, &key);
  expect_clean("PROGRAM of DST after RELEASE");
  report("key commands on held key IDs", before);
}

/* SERVED KEY ID: ALLOW, MAC AND LOG */

static void test_rekey_served(void) {
  uint8_t plain[3][IME_LINE_BYTES];
  uint8_t zero[IME_LINE_BYTES] = {0};
  uint8_t back[IME_LINE_BYTES];
  uint8_t cipher[IME_LINE_BYTES];
  uint64_t base = 0x8000;
  int before = scenario_failures;

  /* ALLOW of port 0 takes DST only, so a line still on SRC fails at admission with SRC logged */
  rekey_setup(0, 0, 1, 1, base, 3, plain);
  model_port_allow(0, 6, 6);
  failed_read(0, 1, (base + 2) << 6, 0, 6);
  logged((base + 2) << 6, 5, 0, 0, 2);
  model_req_begin(0, 1, 2, (base + 2) << 6, 0, 6, 1, 6);
  w_beat(0, plain[0], FULL, 1);
  model_b_check(0, 2, SLVERR);
  logged((base + 2) << 6, 5, 0, 1, 2);
  expect_clean("served SRC outside ALLOW: KID_RANGE logged with SRC");
  job_line(base);
  host_read(0, 3, base << 6, 6, &job_dst, back);
  check_same("read of a written line in ALLOW", back, plain[0]);
  expect_clean("served DST inside ALLOW");
  failed_read(0, 4, (base + 1) << 6, 0, 6);
  logged((base + 1) << 6, 5, 0, 0, 2);
  expect_clean("line at PTR admitted ahead of its job line, served SRC outside ALLOW");
  failed_read(0, 4, (base + 2) << 6, 0, 6);
  model_err_entry((base + 2) << 6, 6, 0, 0, 2);
  model_final_check();
  expect_fault("KID_RANGE logged with the requested key ID");
  model_port_allow(0, 0, 511);

  /* a line served with DST takes DST's integrity and MAC, and logs DST */
  rekey_setup(0, 0, 1, 1, base, 2, plain);
  job_line(base);
  host_write(1, 1, base << 6, 5, &job_dst, plain[1]);
  expect_clean("write of SRC served with DST carries DST's MAC");
  model_req_begin(1, 1, 2, base << 6, 0, 6, 1, 5);
  w_beat(1, plain[0], FULL, 1);
  encrypt(&job_dst.key, base << 6, plain[0], cipher);
  next_wuser = line_mac(&job_dst.key, 5, base << 6, cipher);
  ds_write(base << 6, cipher, 0);
  expect_fault("MAC of the requested key ID on a line served with DST");
  model_b_check(1, 2, SLVERR);
  begin();
  model_req_begin(0, 0, 3, base << 6, 0, 6, 1, 5);
  ds_read(base << 6, cipher, SLVERR);
  r_beat(0, 3, zero, SLVERR, 1);
  logged(base << 6, 6, 0, 0, 4);
  expect_clean("controller error of a line served with DST logged with DST");
  model_req_begin(0, 0, 4, base << 6, 0, 6, 1, 5);
  ds_read(base << 6, cipher, SLVERR);
  r_beat(0, 4, zero, SLVERR, 1);
  model_err_entry(base << 6, 5, 0, 0, 4);
  model_final_check();
  expect_fault("controller error of a line served with DST logged with SRC");
  memory_read(base << 6, cipher);
  cipher[9] ^= 4;
  store_line(base << 6, cipher, memory_mac(base << 6));
  model_req_begin(0, 0, 5, base << 6, 0, 6, 1, 5);
  ds_read(base << 6, cipher, 0);
  r_beat(0, 5, zero, SLVERR, 1);
  logged(base << 6, 6, 0, 0, 9);
  expect_clean("MAC checked under DST for a read of SRC");
  report("served key ID at admission, MAC and log", before);
}

/* EMPTY LINE OUTSIDE ALLOW */

static void test_rekey_empty_outside(void) {
  uint8_t plain[2][IME_LINE_BYTES];
  uint64_t base = 0x8800;
  int before = scenario_failures;

  /* the empty line of base + 1 is served with SRC, which the I/O port does not allow */
  rekey_setup(0, 0, 1, 0, base, 2, plain);
  model_port_allow(1, 6, 6);
  model_req_begin(1, 1, 1, (base + 1) << 6, 0, 6, 1, 6);
  w_beat(1, plain[0], 0, 1);
  model_b_check(1, 1, SLVERR);
  logged((base + 1) << 6, 5, 1, 1, 2);
  expect_clean("empty line served with SRC outside ALLOW fails with KID_RANGE");
  model_req_begin(1, 1, 2, (base + 1) << 6, 0, 6, 1, 6);
  w_beat(1, plain[0], 0, 1);
  model_b_check(1, 2, 0);
  expect_fault("empty line served with SRC outside ALLOW answered OKAY");
  model_port_allow(1, 0, 511);
  report("empty line whose served key ID is outside ALLOW", before);
}

/* DONE CHECK */

static void test_rekey_done_check(void) {
  uint8_t plain[3][IME_LINE_BYTES];
  uint8_t cipher[IME_LINE_BYTES];
  uint64_t base = 0x9000;
  int before = scenario_failures;

  rekey_setup(0, 0, 1, 0, base, 3, plain);
  job_line(base);
  model_rekey_done_check();
  expect_fault("DONE check while RUNNING");
  job_line(base + 1);
  job_line(base + 2);
  memory_read((base + 1) << 6, cipher);
  cipher[0] ^= 1;
  store_line((base + 1) << 6, cipher, 0);
  model_rekey_done_check();
  expect_fault("DONE check with a region line changed behind the job");
  report("DONE check", before);
}

/* KEY ID 0 ON EITHER SIDE */

static void test_rekey_bypass(void) {
  uint8_t plain[3][IME_LINE_BYTES];
  uint8_t back[IME_LINE_BYTES];
  uint64_t base = 0xb000;
  held_key_t bypass;
  int before = scenario_failures;

  memset(&bypass, 0, sizeof(bypass));
  bypass.key.mode = -1;
  for (int side = 0; side < 2; side++) {
    fresh();
    count_reset();
    count_csr_read(0x004, 1);
    program_held(&job_dst, 6, 1, 1);
    job_src = bypass;
    if (side) {
      job_src = job_dst;
      job_dst = bypass;
    }
    for (int i = 0; i < 3; i++) {
      random_bytes(plain[i], IME_LINE_BYTES);
      host_write(0, 1, (base + (uint64_t)i) << 6, job_src.kid, &job_src, plain[i]);
    }
    region(job_src.kid, job_dst.kid, base, 3);
    reg_write(R_CTRL, START, 0);
    reg_read(R_STATUS, job_status(RUNNING, 0, 0, 0, 0, 0));
    job_line(base);
    host_read(1, 2, base << 6, job_src.kid, &job_dst, back);
    check_same("line already moved", back, plain[0]);
    host_read(1, 2, (base + 2) << 6, job_dst.kid, &job_src, back);
    check_same("line not yet moved", back, plain[2]);
    job_line(base + 1);
    job_line(base + 2);
    reg_read(R_STATUS, job_status(DONE, 0, 0, 0, 0, 0));
    model_rekey_done_check();
    model_final_check();
    expect_clean(side ? "decrypt a region in place to key ID 0" : "encrypt a region of key ID 0 in place");
  }
  report("key ID 0 as SRC or DST", before);
}

/* RANDOM JOB WITH HOST TRAFFIC */

#define MIX_OPS   8
#define MIX_LINES 6
#define MIX_JOBS  2

typedef struct {
  int used;
  int write;
  int port;
  int kid;
  int admitted;
  int served_dst; /* the remap served the line with DST */
  int issued;
  uint64_t line;
  uint64_t order; /* admission order */
  uint8_t plain[IME_LINE_BYTES];
  uint8_t cipher[IME_LINE_BYTES];
} mix_op_t;

typedef struct {
  int step; /* 0 free, 1 admitted, 2 fetched, 3 written */
  uint64_t line;
  uint64_t order;
  uint8_t fetched[IME_LINE_BYTES];
} mix_job_t;

static mix_op_t mix_ops[MIX_OPS];
static mix_job_t mix_jobs[MIX_JOBS];

/* A host line admitted ahead of a job line on its line that has not reached the controller yet */
static int mix_older_pending(const mix_job_t *line_job, int writes_only) {
  for (int i = 0; i < MIX_OPS; i++) {
    const mix_op_t *op = &mix_ops[i];

    if (op->used && op->admitted && !op->issued && op->line == line_job->line && op->order < line_job->order &&
        (op->write || !writes_only))
      return 1;
  }
  return 0;
}

static int mix_job_on(uint64_t line) {
  for (int j = 0; j < MIX_JOBS; j++)
    if (mix_jobs[j].step && mix_jobs[j].line == line) return 1;
  return 0;
}

/* One run of a job over MIX_LINES lines with host lines of SRC and DST on both ports; a nonzero
   bad_step serves the first host line issued from then on with the wrong key */
static void mix_run(int steps, int bad_step) {
  uint8_t plain[MIX_LINES][IME_LINE_BYTES];
  uint64_t base = 0xa000;
  uint64_t ptr = base;
  uint64_t order = 0;
  int hole[MIX_LINES] = {0};
  int holes = 0;
  int stopping = 0;
  int stopped = 0;
  int bad_done = 0;

  rekey_setup(0, 0, 1, 1, base, MIX_LINES, plain);
  memset(mix_ops, 0, sizeof(mix_ops));
  memset(mix_jobs, 0, sizeof(mix_jobs));
  for (int step = 0; step < steps || ptr < base + MIX_LINES || stopped; step++) {
    int choice = (int)(next_random() % 100);
    int slot = (int)(next_random() % MIX_OPS);
    mix_op_t *op = &mix_ops[slot];
    mix_job_t *line_job = &mix_jobs[next_random() % MIX_JOBS];
    int in_flight = 0;

    tick();
    for (int j = 0; j < MIX_JOBS; j++) in_flight += mix_jobs[j].step != 0;
    if (stopping && !in_flight) {
      stopping = 0;
      stopped = 1;
    }

    if (choice < 15 && !op->used && step < steps) {
      /* handshake, one host line per line at a time */
      uint64_t line = base + next_random() % MIX_LINES;
      int busy = 0;

      for (int i = 0; i < MIX_OPS; i++) busy |= mix_ops[i].used && mix_ops[i].line == line;
      if (busy) continue;
      memset(op, 0, sizeof(*op));
      op->used = 1;
      op->write = (int)(next_random() & 1);
      op->port = (int)(next_random() & 1);
      op->kid = next_random() & 1 ? 6 : 5;
      op->line = line;
      model_req_begin(op->port, op->write, slot, line << 6, 0, 6, 1, op->kid);
      if (op->write) {
        random_bytes(op->plain, IME_LINE_BYTES);
        w_beat(op->port, op->plain, FULL, 1);
      }
    } else if (choice < 35 && op->used && !op->admitted) {
      /* admission waits for a job line in flight on the line, and at PTR while the job can issue */
      if (mix_job_on(op->line) || (op->line == ptr && !stopping && !stopped && ptr < base + MIX_LINES)) continue;
      op->admitted = 1;
      op->order = ++order;
      op->served_dst = op->line < ptr && !hole[op->line - base];
    } else if (choice < 55 && op->used && op->admitted && !op->issued) {
      const held_key_t *served = op->served_dst ? &job_dst : &job_src;
      uint64_t addr = op->line << 6;

      if (bad_step && step >= bad_step && !bad_done) {
        served = op->served_dst ? &job_src : &job_dst;
        bad_done = 1;
      }
      op->issued = 1;
      if (op->write) {
        encrypt(&served->key, addr, op->plain, op->cipher);
        next_wuser = mac_under(served, addr, op->cipher);
        ds_write(addr, op->cipher, 0);
      } else {
        ds_read(addr, op->cipher, 0);
        decrypt(&served->key, addr, op->cipher, op->plain);
      }
    } else if (choice < 70 && op->used && op->issued) {
      if (op->write)
        model_b_check(op->port, slot, 0);
      else
        r_beat(op->port, slot, op->plain, 0, 1);
      op->used = 0;
    } else if (choice < 80 && !line_job->step) {
      /* admit job lines slowly, so that host lines often meet a line still on SRC */
      if (stopping || stopped || ptr == base + MIX_LINES || in_flight == MIX_JOBS || next_random() % 4) continue;
      line_job->step = 1;
      line_job->line = ptr++;
      line_job->order = ++order;
      job_admit(line_job->line);
    } else if (choice < 88 && line_job->step == 1 && !mix_older_pending(line_job, 1)) {
      /* a fetch error now and then makes a hole and stops the job */
      if (next_random() % 16 == 0 && holes < 4) {
        job_failed_fetch_admitted(line_job->line);
        logged_rekey(line_job->line << 6, 5, 6);
        hole[line_job->line - base] = 1;
        holes++;
        line_job->step = 0;
        stopping |= !stopped;
        continue;
      }
      job_fetch(line_job->line, 0, line_job->fetched);
      line_job->step = 2;
    } else if (choice < 95 && line_job->step == 2 && !mix_older_pending(line_job, 0)) {
      job_store_as(line_job->line, line_job->fetched, &job_src, &job_dst, 0, 0);
      line_job->step = 3;
    } else if (choice < 98 && line_job->step == 3) {
      job_end(line_job->line, 1);
      line_job->step = 0;
    } else if (choice == 98 && !stopping && !stopped && ptr < base + MIX_LINES) {
      reg_write(R_CTRL, STOP, 0);
      stopping = 1;
    } else if ((choice == 99 || (holes && next_random() % 8 == 0)) && stopped) {
      reg_write(R_CTRL, RESUME, 0);
      stopped = 0;
    }
  }

  /* drain: host lines admitted ahead of the job lines, then the job lines, then the other host lines */
  for (int round = 0; round < 2; round++) {
    for (int slot = 0; slot < MIX_OPS; slot++) {
      mix_op_t *op = &mix_ops[slot];
      const held_key_t *served;

      if (!op->used || (round == 0 && !op->admitted)) continue;
      if (!op->admitted) {
        op->admitted = 1;
        op->served_dst = op->line < ptr && !hole[op->line - base];
      }
      served = op->served_dst ? &job_dst : &job_src;
      if (!op->issued && op->write) {
        encrypt(&served->key, op->line << 6, op->plain, op->cipher);
        next_wuser = mac_under(served, op->line << 6, op->cipher);
        ds_write(op->line << 6, op->cipher, 0);
      } else if (!op->issued) {
        ds_read(op->line << 6, op->cipher, 0);
        decrypt(&served->key, op->line << 6, op->cipher, op->plain);
      }
      if (op->write)
        model_b_check(op->port, slot, 0);
      else
        r_beat(op->port, slot, op->plain, 0, 1);
      op->used = 0;
    }
    for (int j = 0; j < MIX_JOBS && round == 0; j++) {
      if (mix_jobs[j].step == 1) job_fetch(mix_jobs[j].line, 0, mix_jobs[j].fetched);
      if (mix_jobs[j].step && mix_jobs[j].step < 3)
        job_store_as(mix_jobs[j].line, mix_jobs[j].fetched, &job_src, &job_dst, 0, 0);
      if (mix_jobs[j].step) job_end(mix_jobs[j].line, 1);
      mix_jobs[j].step = 0;
    }
  }
  /* a line that failed last leaves the job STOPPED, and RESUME with PTR at the end ends it in DONE */
  if (stopping || stopped) reg_write(R_CTRL, RESUME, 0);
  reg_read(R_STATUS, job_status(DONE, 0, holes != 0, 0, 0, holes));
  model_rekey_done_check();
  model_final_check();
}

static void test_rekey_random(void) {
  int before = scenario_failures;
  int found = 0;

  /* every run starts with its own setup, so faults are summed over the runs */
  for (int run = 0; run < 300; run++) {
    int start = model_error_count();

    mix_run(120, 0);
    found += model_error_count() - start;
  }
  if (found) {
    printf("FAIL 300 random runs of a job with host lines of SRC and DST: model reported %d errors\n", found);
    scenario_failures++;
  }
  mix_run(400, 60);
  expect_fault("random run with one host line served with the wrong key");
  report("random job with host traffic", before);
}

int run_model_scenarios(void) {
  printf("NOTE the model errors printed below are provoked on purpose\n");
  test_traffic();
  test_wrong();
  test_errors();
  test_keys();
  test_meeting();
  test_random_engine();
  test_mac();
  test_rekey_registers();
  test_rekey_refusals();
  test_rekey_stop_stopping();
  test_rekey_start_busy();
  test_rekey_done();
  test_rekey_orders();
  test_rekey_wait();
  test_rekey_failures();
  test_rekey_holes_full();
  test_rekey_end_state();
  test_rekey_held();
  test_rekey_served();
  test_rekey_empty_outside();
  test_rekey_done_check();
  test_rekey_bypass();
  test_rekey_random();
  return scenario_failures;
}
