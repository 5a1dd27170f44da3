#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "../../model/ime_dpi_util.h"
#include "../../model/ime_mac.h"

/* Verilator compiles this file as C++, so the DPI symbols need C linkage */
#ifdef __cplusplus
extern "C" {
#endif

static int hex_bytes(const char *text, uint8_t *out) {
  size_t count = strlen(text) / 2;
  for (size_t k = 0; k < count; k++) {
    unsigned value;
    sscanf(text + 2 * k, "%2x", &value);
    out[k] = (uint8_t)value;
  }
  return (int)count;
}

/* Test cases 2, 3 and 4 of The Galois/Counter Mode of Operation (GCM), McGrew and Viega,
   AES-128, through the model's GHASH. Returns the number of mismatches. */
int bench_gcm_known_answers(void) {
  static const struct {
    const char *name;
    const char *key;
    const char *iv;
    const char *a;
    const char *c;
    const char *tag;
  } cases[] = {
      {"test case 2", "00000000000000000000000000000000", "000000000000000000000000", "",
       "0388dace60b6a392f328c2b971b2fe78", "ab6e47d42cec13bdf53a67b21257bddf"},
      {"test case 3", "feffe9928665731c6d6a8f9467308308", "cafebabefacedbaddecaf888", "",
       "42831ec2217774244b7221b784d0d49ce3aa212f2c02a4e035c17e2329aca12e"
       "21d514b25466931c7d8f6a5aac84aa051ba30b396a0aac973d58e091473f5985",
       "4d5c2af327cd64a62cf35abd2ba6fab4"},
      {"test case 4", "feffe9928665731c6d6a8f9467308308", "cafebabefacedbaddecaf888",
       "feedfacedeadbeeffeedfacedeadbeefabaddad2",
       "42831ec2217774244b7221b784d0d49ce3aa212f2c02a4e035c17e2329aca12e"
       "21d514b25466931c7d8f6a5aac84aa051ba30b396a0aac973d58e091",
       "5bc94fbc3221a5db94fae95ae7121a47"},
  };
  int failures = 0;
  for (size_t i = 0; i < sizeof(cases) / sizeof(cases[0]); i++) {
    uint8_t key[IME_AES_BLOCK_BYTES], iv[12], a[64], c[64], want[IME_AES_BLOCK_BYTES];
    uint8_t tag[IME_AES_BLOCK_BYTES];
    int a_len, c_len;
    hex_bytes(cases[i].key, key);
    hex_bytes(cases[i].iv, iv);
    a_len = hex_bytes(cases[i].a, a);
    c_len = hex_bytes(cases[i].c, c);
    hex_bytes(cases[i].tag, want);
    if (ime_gcm_tag(key, 4, iv, a, a_len, c, c_len, tag) != 0 ||
        memcmp(tag, want, IME_AES_BLOCK_BYTES) != 0) {
      printf("GHASH known answer: %s tag mismatch\n", cases[i].name);
      failures++;
    }
  }
  return failures;
}

/* The tag of OpenSSL's AES-128-GCM with the line as additional data and no plaintext, against
   the model's tag from both its general GHASH and its line GHASH. Returns 1 when all three match,
   0 when not, -1 when OpenSSL fails. */
int bench_gcm_openssl_line(const uint32_t *key, const uint32_t *iv, const uint32_t *line) {
  uint8_t key_bytes[IME_AES_BLOCK_BYTES], iv_bytes[12], line_bytes[IME_LINE_BYTES];
  uint8_t want[IME_AES_BLOCK_BYTES], general[IME_AES_BLOCK_BYTES], line_tag[IME_AES_BLOCK_BYTES];

  ime_sv_to_bytes(key, key_bytes, IME_AES_BLOCK_BYTES);
  ime_sv_to_bytes(iv, iv_bytes, 12);
  ime_sv_to_bytes(line, line_bytes, IME_LINE_BYTES);
  if (!ime_ossl_gcm_tag(key_bytes, 4, iv_bytes, line_bytes, IME_LINE_BYTES, want)) return -1;
  if (ime_gcm_tag(key_bytes, 4, iv_bytes, line_bytes, IME_LINE_BYTES, NULL, 0, general) != 0) return 0;
  if (ime_gcm_line_tag(key_bytes, 4, iv_bytes, line_bytes, line_tag) != 0) return 0;
  return memcmp(general, want, IME_AES_BLOCK_BYTES) == 0 && memcmp(line_tag, want, IME_AES_BLOCK_BYTES) == 0;
}

#ifdef __cplusplus
}
#endif
