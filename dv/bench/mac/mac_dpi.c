#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include <openssl/evp.h>

#include "../../model/ime_aes.h"
#include "../../model/ime_dpi_util.h"

/* Verilator compiles this file as C++, so the DPI symbols need C linkage */
#ifdef __cplusplus
extern "C" {
#endif

#define BLOCK 16
#define LINE 64

/* GHASH, written from NIST SP 800-38D sections 6.3 (Algorithm 1) and 6.4 (Algorithm 2) */

static void block_mult(const uint8_t x[BLOCK], const uint8_t y[BLOCK], uint8_t out[BLOCK]) {
  uint8_t z[BLOCK] = {0};
  uint8_t v[BLOCK];
  memcpy(v, y, BLOCK);
  for (int i = 0; i < 128; i++) {
    if ((x[i / 8] >> (7 - i % 8)) & 1) {
      for (int k = 0; k < BLOCK; k++) z[k] ^= v[k];
    }
    int lsb = v[BLOCK - 1] & 1;
    for (int k = BLOCK - 1; k > 0; k--) v[k] = (uint8_t)((v[k] >> 1) | (v[k - 1] << 7));
    v[0] >>= 1;
    if (lsb) v[0] ^= 0xe1; /* R = 11100001 || 0^120 */
  }
  memcpy(out, z, BLOCK);
}

static void ghash(const uint8_t h[BLOCK], const uint8_t *x, size_t blocks, uint8_t y[BLOCK]) {
  memset(y, 0, BLOCK);
  for (size_t i = 0; i < blocks; i++) {
    for (int k = 0; k < BLOCK; k++) y[k] ^= x[BLOCK * i + k];
    block_mult(y, h, y);
  }
}

static void put_be64(uint8_t *out, uint64_t value) {
  for (int k = 0; k < 8; k++) out[k] = (uint8_t)(value >> (56 - 8 * k));
}

static void aes128(const uint8_t key[BLOCK], const uint8_t in[BLOCK], uint8_t out[BLOCK]) {
  ime_aes_schedule_t schedule;
  ime_aes_expand(&schedule, key, 4);
  ime_aes_encrypt(&schedule, in, out);
}

/* GCM tag over A and C with a 96-bit IV (section 7.1), from the C model's AES */
static void gcm_tag(const uint8_t key[BLOCK], const uint8_t iv[12], const uint8_t *a, size_t a_len,
                    const uint8_t *c, size_t c_len, uint8_t tag[BLOCK]) {
  uint8_t zero[BLOCK] = {0};
  uint8_t h[BLOCK];
  uint8_t j0[BLOCK];
  uint8_t s[BLOCK];
  uint8_t mask[BLOCK];
  uint8_t buffer[512];
  size_t a_pad = (a_len + BLOCK - 1) / BLOCK * BLOCK;
  size_t c_pad = (c_len + BLOCK - 1) / BLOCK * BLOCK;

  memset(buffer, 0, sizeof(buffer));
  if (a_len) memcpy(buffer, a, a_len);
  if (c_len) memcpy(buffer + a_pad, c, c_len);
  put_be64(buffer + a_pad + c_pad, 8 * (uint64_t)a_len);
  put_be64(buffer + a_pad + c_pad + 8, 8 * (uint64_t)c_len);
  aes128(key, zero, h);
  ghash(h, buffer, (a_pad + c_pad) / BLOCK + 1, s);
  memcpy(j0, iv, 12);
  j0[12] = 0;
  j0[13] = 0;
  j0[14] = 0;
  j0[15] = 1;
  aes128(key, j0, mask);
  for (int k = 0; k < BLOCK; k++) tag[k] = s[k] ^ mask[k];
}

/* LINE MAC AS THE INTERFACE SPECIFICATION DEFINES IT */

static void line_mac(const uint8_t h[BLOCK], const uint8_t km[BLOCK], const uint8_t line[LINE],
                     unsigned kid, uint64_t line_index, uint8_t mac[4]) {
  uint8_t input[LINE + BLOCK];
  uint8_t s[BLOCK];
  uint8_t x[BLOCK];
  uint8_t out[BLOCK];

  memcpy(input, line, LINE);
  put_be64(input + LINE, 8 * LINE); /* 512 bits of additional data */
  put_be64(input + LINE + 8, 0);    /* no ciphertext */
  ghash(h, input, LINE / BLOCK + 1, s);

  memset(x, 0, BLOCK);
  for (int k = 0; k < 8; k++) x[k] = (uint8_t)(line_index >> (8 * k));
  x[14] = (uint8_t)kid;
  x[15] = (uint8_t)((kid >> 8) & 1);
  for (int k = 0; k < BLOCK; k++) x[k] ^= s[k];
  aes128(km, x, out);
  memcpy(mac, out, 4);
}

/* DPI */

/* MAC of one line, byte 0 of the MAC on bits [7:0] */
void bench_mac_line(const uint32_t *h, const uint32_t *km, const uint32_t *line, int kid,
                    unsigned long long line_index, uint32_t *mac) {
  uint8_t h_bytes[BLOCK];
  uint8_t km_bytes[BLOCK];
  uint8_t line_bytes[LINE];
  uint8_t mac_bytes[4];

  ime_sv_to_bytes(h, h_bytes, BLOCK);
  ime_sv_to_bytes(km, km_bytes, BLOCK);
  ime_sv_to_bytes(line, line_bytes, LINE);
  line_mac(h_bytes, km_bytes, line_bytes, (unsigned)kid, (uint64_t)line_index, mac_bytes);
  ime_bytes_to_sv(mac_bytes, mac, 4);
}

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
   AES-128. Returns the number of mismatches. */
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
    uint8_t key[BLOCK], iv[12], a[64], c[64], want[BLOCK], tag[BLOCK];
    int a_len, c_len;
    hex_bytes(cases[i].key, key);
    hex_bytes(cases[i].iv, iv);
    a_len = hex_bytes(cases[i].a, a);
    c_len = hex_bytes(cases[i].c, c);
    hex_bytes(cases[i].tag, want);
    gcm_tag(key, iv, a, (size_t)a_len, c, (size_t)c_len, tag);
    if (memcmp(tag, want, BLOCK) != 0) {
      printf("GHASH known answer: %s tag mismatch\n", cases[i].name);
      failures++;
    }
  }
  return failures;
}

/* The tag of OpenSSL's AES-128-GCM with the line as additional data and no plaintext, against
   the tag from the GHASH above. Returns 1 when they match, 0 when not, -1 when OpenSSL fails. */
int bench_gcm_openssl_line(const uint32_t *key, const uint32_t *iv, const uint32_t *line) {
  uint8_t key_bytes[BLOCK], iv_bytes[12], line_bytes[LINE], tag[BLOCK], want[BLOCK], none[BLOCK];
  int length = 0;
  int ok;
  EVP_CIPHER_CTX *context;

  ime_sv_to_bytes(key, key_bytes, BLOCK);
  ime_sv_to_bytes(iv, iv_bytes, 12);
  ime_sv_to_bytes(line, line_bytes, LINE);
  context = EVP_CIPHER_CTX_new();
  if (!context) return -1;
  ok = EVP_EncryptInit_ex(context, EVP_aes_128_gcm(), NULL, key_bytes, iv_bytes) == 1 &&
       EVP_EncryptUpdate(context, NULL, &length, line_bytes, LINE) == 1 &&
       EVP_EncryptFinal_ex(context, none, &length) == 1 &&
       EVP_CIPHER_CTX_ctrl(context, EVP_CTRL_GCM_GET_TAG, BLOCK, want) == 1;
  EVP_CIPHER_CTX_free(context);
  if (!ok) return -1;
  gcm_tag(key_bytes, iv_bytes, line_bytes, LINE, NULL, 0, tag);
  return memcmp(tag, want, BLOCK) == 0;
}

#ifdef __cplusplus
}
#endif
