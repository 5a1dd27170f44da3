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

int run_model_scenarios(void) {
  printf("NOTE the model errors printed below are provoked on purpose\n");
  test_traffic();
  test_wrong();
  test_errors();
  test_keys();
  test_meeting();
  test_random_engine();
  test_mac();
  return scenario_failures;
}
