#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ime_aes.h"
#include "ime_mac.h"
#include "ime_xts.h"

static int failures;

static void from_hex(const char *text, uint8_t *out, size_t bytes) {
  for (size_t i = 0; i < bytes; i++) {
    unsigned value;
    sscanf(text + 2 * i, "%2x", &value);
    out[i] = (uint8_t)value;
  }
}

static void print_hex(const char *label, const uint8_t *data, size_t bytes) {
  printf("  %s ", label);
  for (size_t i = 0; i < bytes; i++) printf("%02x", data[i]);
  printf("\n");
}

static void check_bytes(const char *name, const uint8_t *got, const uint8_t *expected, size_t bytes) {
  if (memcmp(got, expected, bytes) == 0) return;
  printf("FAIL %s\n", name);
  print_hex("got     ", got, bytes);
  print_hex("expected", expected, bytes);
  failures++;
}

static void check_value(const char *name, unsigned got, unsigned expected) {
  if (got == expected) return;
  printf("FAIL %s: got %#x, expected %#x\n", name, got, expected);
  failures++;
}

static void report(const char *group, int failures_before) {
  if (failures == failures_before) printf("PASS %s\n", group);
}

/* fixed-seed xorshift64, so every run draws the same lines */
static uint64_t random_state = 0x9e3779b97f4a7c15ull;

static uint64_t next_random(void) {
  random_state ^= random_state << 13;
  random_state ^= random_state >> 7;
  random_state ^= random_state << 17;
  return random_state;
}

static void random_bytes(uint8_t *out, size_t bytes) {
  for (size_t i = 0; i < bytes; i++) out[i] = (uint8_t)next_random();
}

/* GF(2^8) AND S-BOX */

static void test_field(void) {
  int before = failures;

  /* Lin, Yeh and Yang, introduction to Rijndael, section 2 */
  check_value("'57'*'83'", ime_gf_mul(0x57, 0x83), 0xc1);
  check_value("'57'*'13'", ime_gf_mul(0x57, 0x13), 0xfe);
  check_value("xtime('57')", ime_xtime(0x57), 0xae);
  check_value("xtime('8E')", ime_xtime(0x8e), 0x07);

  for (int a = 1; a < 256; a++) {
    if (ime_gf_mul((uint8_t)a, ime_gf_inverse((uint8_t)a)) != 1) {
      printf("FAIL inverse of %#x\n", a);
      failures++;
    }
  }

  /* FIPS-197, section 5.1.1 */
  check_value("S('00')", ime_sbox(0x00), 0x63);
  check_value("S('53')", ime_sbox(0x53), 0xed);
  check_value("S('FF')", ime_sbox(0xff), 0x16);

  for (int a = 0; a < 256; a++) {
    if (ime_inv_sbox(ime_sbox((uint8_t)a)) != a) {
      printf("FAIL inverse S-box at %#x\n", a);
      failures++;
    }
  }

  /* round-count table, section 1 */
  check_value("Nr(4,4)", (unsigned)ime_aes_rounds(4, 4), 10);
  check_value("Nr(4,6)", (unsigned)ime_aes_rounds(4, 6), 12);
  check_value("Nr(4,8)", (unsigned)ime_aes_rounds(4, 8), 14);
  check_value("Nr(6,4)", (unsigned)ime_aes_rounds(6, 4), 12);
  check_value("Nr(8,6)", (unsigned)ime_aes_rounds(8, 6), 14);
  report("gf(2^8), s-box and round count", before);
}

/* AES (FIPS-197, APPENDICES A AND C) */

static void test_expansion(void) {
  static const struct {
    int index;
    uint32_t word;
  } words_128[] = {{3, 0x09cf4f3c}, {4, 0xa0fafe17}, {5, 0x88542cb1}, {43, 0xb6630ca6}},
    words_256[] = {{8, 0x9ba35411}, {11, 0x2067fcde}, {12, 0xa8b09c1a}, {13, 0x93d194cd}, {59, 0x706c631e}};
  ime_aes_schedule_t schedule;
  uint8_t key[32];
  char name[64];
  int before = failures;

  from_hex("2b7e151628aed2a6abf7158809cf4f3c", key, 16);
  ime_aes_expand(&schedule, key, 4);
  for (size_t i = 0; i < sizeof(words_128) / sizeof(words_128[0]); i++) {
    snprintf(name, sizeof(name), "A.1 w%d", words_128[i].index);
    check_value(name, ime_aes_word(&schedule, words_128[i].index), words_128[i].word);
  }

  from_hex("603deb1015ca71be2b73aef0857d77811f352c073b6108d72d9810a30914dff4", key, 32);
  ime_aes_expand(&schedule, key, 8);
  for (size_t i = 0; i < sizeof(words_256) / sizeof(words_256[0]); i++) {
    snprintf(name, sizeof(name), "A.3 w%d", words_256[i].index);
    check_value(name, ime_aes_word(&schedule, words_256[i].index), words_256[i].word);
  }

  check_value("Nk = 6 refused", (unsigned)ime_aes_expand(&schedule, key, 6), (unsigned)-1);
  report("key expansion, FIPS-197 A.1 and A.3", before);
}

static void test_cipher(void) {
  static const struct {
    const char *name;
    int nk;
    const char *ciphertext;
  } cases[] = {{"C.1 AES-128", 4, "69c4e0d86a7b0430d8cdb78070b4c55a"},
               {"C.3 AES-256", 8, "8ea2b7ca516745bfeafc49904b496089"}};
  int before = failures;

  for (size_t c = 0; c < sizeof(cases) / sizeof(cases[0]); c++) {
    ime_aes_schedule_t schedule;
    uint8_t key[32];
    uint8_t plaintext[16];
    uint8_t expected[16];
    uint8_t result[16];
    char name[64];

    for (int i = 0; i < 32; i++) key[i] = (uint8_t)i;
    from_hex("00112233445566778899aabbccddeeff", plaintext, 16);
    from_hex(cases[c].ciphertext, expected, 16);
    ime_aes_expand(&schedule, key, cases[c].nk);

    ime_aes_encrypt(&schedule, plaintext, result);
    snprintf(name, sizeof(name), "%s encrypt", cases[c].name);
    check_bytes(name, result, expected, 16);

    ime_aes_decrypt(&schedule, expected, result);
    snprintf(name, sizeof(name), "%s decrypt", cases[c].name);
    check_bytes(name, result, plaintext, 16);
  }
  report("aes, FIPS-197 C.1 and C.3", before);
}

/* XTS (IEEE STD 1619, ANNEX B) */

/* Blocks 0 and 1 of a data unit depend only on T0 and T1, and blocks 0 to 3 only on T0 to T3,
   so the head of a longer vector must equal the head of our 64-byte line. */
static void check_vector(const char *name, const char *k1_hex, const char *k2_hex, int nk, uint64_t unit,
                         const uint8_t plaintext[IME_LINE_BYTES], const char *head_hex, size_t head_bytes) {
  uint8_t k1[32];
  uint8_t k2[32];
  uint8_t expected[IME_LINE_BYTES];
  uint8_t result[IME_LINE_BYTES];
  uint8_t back[IME_LINE_BYTES];
  char label[96];

  from_hex(k1_hex, k1, (size_t)(4 * nk));
  from_hex(k2_hex, k2, (size_t)(4 * nk));
  from_hex(head_hex, expected, head_bytes);

  ime_xts_encrypt_line(k1, k2, nk, unit, plaintext, result);
  snprintf(label, sizeof(label), "%s encrypt", name);
  check_bytes(label, result, expected, head_bytes);

  ime_xts_decrypt_line(k1, k2, nk, unit, result, back);
  snprintf(label, sizeof(label), "%s decrypt", name);
  check_bytes(label, back, plaintext, IME_LINE_BYTES);

  /* OpenSSL may refuse vector 1, whose keys are equal */
  if (ime_ossl_xts_encrypt_line(k1, k2, nk, unit, plaintext, result)) {
    snprintf(label, sizeof(label), "%s openssl", name);
    check_bytes(label, result, expected, head_bytes);
  } else {
    printf("NOTE %s: openssl refused the key pair\n", name);
  }
}

static void test_xts_vectors(void) {
  uint8_t plaintext[IME_LINE_BYTES];
  uint8_t tweaks[IME_LINE_BYTES];
  uint8_t expected[32];
  uint8_t k2[16];
  int before = failures;

  memset(plaintext, 0, sizeof(plaintext));
  check_vector("vector 1", "00000000000000000000000000000000", "00000000000000000000000000000000", 4, 0, plaintext,
               "917cf69ebd68b2ec9b9fe9a3eadda692cd43d2f59598ed858c02c2652fbf922e", 32);

  memset(plaintext, 0x44, sizeof(plaintext));
  check_vector("vector 2", "11111111111111111111111111111111", "22222222222222222222222222222222", 4,
               0x3333333333ull, plaintext, "c454185e6a16936e39334038acef838bfb186fff7480adc4289382ecd6d394f0", 32);
  check_vector("vector 3", "fffefdfcfbfaf9f8f7f6f5f4f3f2f1f0", "22222222222222222222222222222222", 4,
               0x3333333333ull, plaintext, "af85336b597afc1a900b2eb21ec949d292df4c047e0b21532186a5971a227a89", 32);

  /* vector 2 also lists its tweaks */
  from_hex("22222222222222222222222222222222", k2, 16);
  from_hex("3f803bcd0d7fd2b37558419f59d5cda6f900779a1bfea467ebb0823eb3aa9b4d", expected, 32);
  ime_xts_tweaks(k2, 4, 0x3333333333ull, tweaks);
  check_bytes("vector 2 tweaks", tweaks, expected, 32);

  for (int i = 0; i < IME_LINE_BYTES; i++) plaintext[i] = (uint8_t)i;
  check_vector("vector 4", "27182818284590452353602874713526", "31415926535897932384626433832795", 4, 0, plaintext,
               "27a7479befa1d476489f308cd4cfa6e2a96e4bbe3208ff25287dd3819616e89c"
               "c78cf7f5e543445f8333d8fa7f56000005279fa5d8b5e4ad40e736ddb4d35412",
               64);
  check_vector("vector 10", "2718281828459045235360287471352662497757247093699959574966967627",
               "3141592653589793238462643383279502884197169399375105820974944592", 8, 0xff, plaintext,
               "1c3b3a102f770386e4836c99e370cf9bea00803f5e482357a4ae12d414a3e63b"
               "5d31e276f8fe4a8d66b317f9ac683f44680a86ac35adfc3345befecb4bb188fd",
               64);
  report("xts, IEEE Std 1619 annex B vectors 1 to 4 and 10", before);
}

/* XTS AGAINST OPENSSL */

static void test_xts_random(int nk, int lines) {
  int before = failures;
  int refused = 0;
  char group[64];

  for (int n = 0; n < lines; n++) {
    uint8_t k1[32];
    uint8_t k2[32];
    uint8_t plaintext[IME_LINE_BYTES];
    uint8_t ours[IME_LINE_BYTES];
    uint8_t theirs[IME_LINE_BYTES];
    uint8_t back[IME_LINE_BYTES];
    uint64_t line_index = next_random() & ((1ull << 34) - 1);

    random_bytes(k1, sizeof(k1));
    random_bytes(k2, sizeof(k2));
    random_bytes(plaintext, sizeof(plaintext));
    if (n == 0) line_index = 0;
    if (n == 1) line_index = (1ull << 34) - 1;

    ime_xts_encrypt_line(k1, k2, nk, line_index, plaintext, ours);
    if (!ime_ossl_xts_encrypt_line(k1, k2, nk, line_index, plaintext, theirs)) {
      refused++;
      continue;
    }
    check_bytes("random line encrypt vs openssl", ours, theirs, IME_LINE_BYTES);

    ime_xts_decrypt_line(k1, k2, nk, line_index, ours, back);
    check_bytes("random line decrypt", back, plaintext, IME_LINE_BYTES);
    ime_ossl_xts_decrypt_line(k1, k2, nk, line_index, ours, theirs);
    check_bytes("random line decrypt vs openssl", theirs, plaintext, IME_LINE_BYTES);
    if (failures - before > 5) break;
  }
  if (refused) {
    printf("FAIL openssl refused %d random key pairs\n", refused);
    failures++;
  }
  snprintf(group, sizeof(group), "xts-%d against openssl, %d random lines", 32 * nk, lines);
  report(group, before);
}

static void test_equal_keys(void) {
  uint8_t key[32];
  uint8_t plaintext[IME_LINE_BYTES];
  uint8_t ours[IME_LINE_BYTES];
  uint8_t theirs[IME_LINE_BYTES];
  int before = failures;

  random_bytes(key, sizeof(key));
  random_bytes(plaintext, sizeof(plaintext));
  for (int nk = 4; nk <= 8; nk += 4) {
    ime_xts_encrypt_line(key, key, nk, 5, plaintext, ours);
    if (ime_ossl_xts_encrypt_line(key, key, nk, 5, plaintext, theirs))
      check_bytes("equal keys vs openssl", ours, theirs, IME_LINE_BYTES);
    else
      printf("NOTE openssl refused k1 == k2 for Nk = %d\n", nk);
  }
  report("k1 == k2 handled", before);
}

int run_model_scenarios(void);
int run_model_forward(void);
int run_regs_tests(const char *header_path);


/* GHASH AND MAC */

/* GCM test case 2 of the GCM submission: zero key, zero IV, one zero plaintext block */
static void test_ghash_vector(void) {
  int before = failures;
  uint8_t key[16] = {0};
  uint8_t zero[16] = {0};
  uint8_t h[16];
  uint8_t blocks[32];
  uint8_t s[16];
  uint8_t j0[16] = {0};
  uint8_t mask[16];
  uint8_t expected[16];
  ime_aes_schedule_t schedule;

  ime_aes_expand(&schedule, key, 4);
  ime_aes_encrypt(&schedule, zero, h);
  from_hex("66e94bd4ef8a2c3b884cfa59ca342b2e", expected, 16);
  check_bytes("GCM test case 2 H", h, expected, 16);
  from_hex("0388dace60b6a392f328c2b971b2fe78", blocks, 16);
  memset(blocks + 16, 0, 16);
  blocks[31] = 0x80;
  ime_ghash(h, blocks, 2, s);
  j0[15] = 1;
  ime_aes_encrypt(&schedule, j0, mask);
  for (int b = 0; b < 16; b++) s[b] ^= mask[b];
  from_hex("ab6e47d42cec13bdf53a67b21257bddf", expected, 16);
  check_bytes("GCM test case 2 tag", s, expected, 16);
  report("GHASH against GCM test case 2", before);
}

/* Tag of an empty plaintext with the line as additional data: tag = GHASH_H(A || L) xor AES_K(J0),
   H = AES_K(0^128), J0 = IV || 0^31 || 1 */
static void test_ghash_random(int nk, int lines) {
  int before = failures;
  char name[64];

  for (int n = 0; n < lines && failures - before < 5; n++) {
    uint8_t key[32];
    uint8_t iv[12];
    uint8_t line[IME_LINE_BYTES];
    uint8_t zero[16] = {0};
    uint8_t h[16];
    uint8_t ours[16];
    uint8_t power[16];
    uint8_t tag[16];
    uint8_t theirs[16];
    ime_aes_schedule_t schedule;

    random_bytes(key, sizeof(key));
    random_bytes(iv, sizeof(iv));
    random_bytes(line, sizeof(line));
    ime_aes_expand(&schedule, key, nk);
    ime_aes_encrypt(&schedule, zero, h);
    ime_mac_hash(h, line, ours);
    ime_mac_hash_power(h, line, power);
    snprintf(name, sizeof(name), "GHASH power form, Nk %d line %d", nk, n);
    check_bytes(name, power, ours, 16);
    if (!ime_ossl_gcm_tag(key, nk, iv, line, IME_LINE_BYTES, theirs)) {
      printf("FAIL OpenSSL AES-GCM refused key %d\n", n);
      failures++;
      continue;
    }
    if (ime_gcm_line_tag(key, nk, iv, line, tag) != 0) {
      printf("FAIL model GCM tag refused key %d\n", n);
      failures++;
      continue;
    }
    snprintf(name, sizeof(name), "GHASH against OpenSSL AES-GCM, Nk %d line %d", nk, n);
    check_bytes(name, tag, theirs, 16);
  }
  snprintf(name, sizeof(name), "GHASH against OpenSSL AES-GCM, Nk %d, %d lines", nk, lines);
  report(name, before);
}

/* MAC keys from the derivation blocks, and the MAC of a line worked by hand from the steps */
static void test_mac_steps(int lines) {
  int before = failures;

  for (int n = 0; n < lines && failures - before < 5; n++) {
    int nk = n % 2 ? 8 : 4;
    uint8_t k1[32];
    uint8_t k2[32];
    uint8_t h[16];
    uint8_t km[16];
    uint8_t block[16] = {0};
    uint8_t expected[16];
    uint8_t line[IME_LINE_BYTES];
    uint8_t x[16];
    uint8_t tag[16];
    uint64_t index = next_random() & 0x3ffffffffull;
    int kid = (int)(next_random() % 512);
    ime_aes_schedule_t schedule;
    uint32_t mac;

    random_bytes(k1, sizeof(k1));
    random_bytes(k2, sizeof(k2));
    random_bytes(line, sizeof(line));
    ime_mac_keys(k1, k2, nk, h, km);
    block[0] = 0x48;
    block[15] = 0x80;
    ime_aes_expand(&schedule, k2, nk);
    ime_aes_encrypt(&schedule, block, expected);
    check_bytes("H = AES_k2(D_H)", h, expected, 16);
    block[0] = 0x4d;
    ime_aes_expand(&schedule, k1, nk);
    ime_aes_encrypt(&schedule, block, expected);
    check_bytes("Km = AES_k1(D_M)", km, expected, 16);

    /* B as a 128-bit little-endian number: idx + kid * 2^112 */
    ime_mac_hash(h, line, x);
    for (int b = 0; b < 16; b++) {
      unsigned value = 0;
      if (b < 8) value = (unsigned)(index >> (8 * b)) & 0xff;
      if (b == 14) value = (unsigned)kid & 0xff;
      if (b == 15) value = (unsigned)kid >> 8;
      x[b] ^= (uint8_t)value;
    }
    ime_aes_expand(&schedule, km, 4);
    ime_aes_encrypt(&schedule, x, tag);
    mac = ime_mac_line(h, &schedule, index, kid, line);
    check_value("MAC bytes 0 to 3", mac,
                (unsigned)tag[0] | (unsigned)tag[1] << 8 | (unsigned)tag[2] << 16 | (unsigned)tag[3] << 24);

    /* any changed bit, line index or key ID changes it */
    line[n % 64] ^= (uint8_t)(1u << (n % 8));
    if (ime_mac_line(h, &schedule, index, kid, line) == mac) {
      printf("FAIL MAC unchanged by a flipped ciphertext bit, line %d\n", n);
      failures++;
    }
    line[n % 64] ^= (uint8_t)(1u << (n % 8));
    if (ime_mac_line(h, &schedule, index ^ 1, kid, line) == mac ||
        ime_mac_line(h, &schedule, index, kid ^ 256, line) == mac) {
      printf("FAIL MAC unchanged by the line index or key ID, line %d\n", n);
      failures++;
    }
  }
  report("MAC keys and MAC from their definitions", before);
}

int main(int argc, char **argv) {
  int lines = argc > 1 ? atoi(argv[1]) : 2000;

  /* "ghash" runs the GHASH and MAC checks alone, on more lines */
  if (argc > 1 && strcmp(argv[1], "ghash") == 0) {
    test_ghash_vector();
    test_ghash_random(4, 20000);
    test_ghash_random(8, 20000);
    test_mac_steps(2000);
    printf(failures ? "FAILED %d checks\n" : "PASS all\n", failures);
    return failures ? 1 : 0;
  }

  /* "regs" runs the register header checks alone */
  if (argc > 1 && strcmp(argv[1], "regs") == 0) {
    failures += run_regs_tests(argc > 2 ? argv[2] : "sw/ime_regs.h");
    printf(failures ? "FAILED %d checks\n" : "PASS all\n", failures);
    return failures ? 1 : 0;
  }

  /* "forward" runs the read-after-write forwarding cases alone */
  if (argc > 1 && strcmp(argv[1], "forward") == 0) {
    failures += run_model_forward();
    printf(failures ? "FAILED %d checks\n" : "PASS all\n", failures);
    return failures ? 1 : 0;
  }

  test_field();
  test_expansion();
  test_cipher();
  test_xts_vectors();
  test_xts_random(4, lines);
  test_xts_random(8, lines);
  test_equal_keys();
  test_ghash_vector();
  test_ghash_random(4, lines);
  test_ghash_random(8, lines);
  test_mac_steps(200);
  failures += run_model_scenarios();

  if (failures) {
    printf("FAILED %d checks\n", failures);
    return 1;
  }
  printf("PASS all\n");
  return 0;
}
