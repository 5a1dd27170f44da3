#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include <openssl/evp.h>

#include "../../model/ime_aes.h"

/* Verilator compiles this file as C++, so the DPI symbols need C linkage */
#ifdef __cplusplus
extern "C" {
#endif

#define BLOCK 16
#define LINE 64

static void from_sv(const uint32_t *words, uint8_t *bytes, int count) {
  for (int i = 0; i < count; i++) bytes[i] = (uint8_t)(words[i / 4] >> (8 * (i % 4)));
}

/* GF(2^128) product of NIST SP 800-38D, section 6.3, Algorithm 1 */
static void ghash_mul(const uint8_t x[BLOCK], const uint8_t y[BLOCK], uint8_t z[BLOCK]) {
  uint8_t v[BLOCK];
  uint8_t acc[BLOCK];

  memset(acc, 0, BLOCK);
  memcpy(v, y, BLOCK);
  for (int i = 0; i < 128; i++) {
    int lsb;
    if ((x[i / 8] >> (7 - i % 8)) & 1) {
      for (int k = 0; k < BLOCK; k++) acc[k] ^= v[k];
    }
    lsb = v[BLOCK - 1] & 1;
    for (int k = BLOCK - 1; k > 0; k--) v[k] = (uint8_t)((v[k] >> 1) | (v[k - 1] << 7));
    v[0] >>= 1;
    if (lsb) v[0] ^= 0xE1;
  }
  memcpy(z, acc, BLOCK);
}

/* GHASH of section 6.4 over whole blocks */
static void ghash(const uint8_t h[BLOCK], const uint8_t *data, int blocks, uint8_t out[BLOCK]) {
  uint8_t y[BLOCK];

  memset(y, 0, BLOCK);
  for (int j = 0; j < blocks; j++) {
    for (int k = 0; k < BLOCK; k++) y[k] ^= data[BLOCK * j + k];
    ghash_mul(y, h, y);
  }
  memcpy(out, y, BLOCK);
}

/* Line GHASH: the 64 bytes as additional data, no ciphertext, then the length block */
static void line_ghash(const uint8_t h[BLOCK], const uint8_t line[LINE], uint8_t out[BLOCK]) {
  uint8_t data[LINE + BLOCK];

  memcpy(data, line, LINE);
  memset(data + LINE, 0, BLOCK);
  data[LINE + 6] = 0x02; /* 512 bits of additional data, big-endian 64-bit count */
  ghash(h, data, LINE / BLOCK + 1, out);
}

static void aes128(const uint8_t key[BLOCK], const uint8_t in[BLOCK], uint8_t out[BLOCK]) {
  ime_aes_schedule_t schedule;

  ime_aes_expand(&schedule, key, 4);
  ime_aes_encrypt(&schedule, in, out);
}

/* MAC of a line: AES-128 under Km of GHASH xor the binding block, first four bytes */
void tb_line_mac(const uint32_t *h_sv, const uint32_t *km_sv, const uint32_t *line_sv,
                 unsigned long long line_index, int kid, uint32_t *mac_sv) {
  uint8_t h[BLOCK];
  uint8_t km[BLOCK];
  uint8_t line[LINE];
  uint8_t x[BLOCK];
  uint8_t out[BLOCK];

  from_sv(h_sv, h, BLOCK);
  from_sv(km_sv, km, BLOCK);
  from_sv(line_sv, line, LINE);
  line_ghash(h, line, x);
  for (int k = 0; k < 5; k++) x[k] ^= (uint8_t)(line_index >> (8 * k));
  x[14] ^= (uint8_t)kid;
  x[15] ^= (uint8_t)((kid >> 8) & 1);
  aes128(km, x, out);
  mac_sv[0] = (uint32_t)out[0] | (uint32_t)out[1] << 8 | (uint32_t)out[2] << 16 |
              (uint32_t)out[3] << 24;
}

/* Cross-check of the line GHASH against OpenSSL's AES-128-GCM: with no plaintext and the line as
   additional data, the tag is the line GHASH under H = AES_K(0) xor AES_K(IV || 0^31 || 1).
   Returns the number of mismatching trials, or -1 when OpenSSL fails. */
int tb_ghash_check(int seed, int trials) {
  int bad = 0;

  srand((unsigned)seed);
  for (int t = 0; t < trials; t++) {
    uint8_t key[BLOCK];
    uint8_t iv[12];
    uint8_t line[LINE];
    uint8_t zero[BLOCK];
    uint8_t h[BLOCK];
    uint8_t j0[BLOCK];
    uint8_t pad[BLOCK];
    uint8_t s[BLOCK];
    uint8_t tag[BLOCK];
    int length;
    EVP_CIPHER_CTX *ctx;

    for (int k = 0; k < BLOCK; k++) key[k] = (uint8_t)rand();
    for (int k = 0; k < 12; k++) iv[k] = (uint8_t)rand();
    for (int k = 0; k < LINE; k++) line[k] = (uint8_t)rand();

    ctx = EVP_CIPHER_CTX_new();
    if (ctx == NULL) return -1;
    if (EVP_EncryptInit_ex(ctx, EVP_aes_128_gcm(), NULL, key, iv) != 1 ||
        EVP_EncryptUpdate(ctx, NULL, &length, line, LINE) != 1 ||
        EVP_EncryptFinal_ex(ctx, tag, &length) != 1 ||
        EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_GET_TAG, BLOCK, tag) != 1) {
      EVP_CIPHER_CTX_free(ctx);
      return -1;
    }
    EVP_CIPHER_CTX_free(ctx);

    memset(zero, 0, BLOCK);
    aes128(key, zero, h);
    memcpy(j0, iv, 12);
    j0[12] = 0;
    j0[13] = 0;
    j0[14] = 0;
    j0[15] = 1;
    aes128(key, j0, pad);
    line_ghash(h, line, s);
    for (int k = 0; k < BLOCK; k++) s[k] ^= pad[k];
    if (memcmp(s, tag, BLOCK) != 0) bad++;
  }
  return bad;
}

#ifdef __cplusplus
}
#endif
