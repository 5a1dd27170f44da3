#include "ime_mac.h"

#include <openssl/err.h>
#include <openssl/evp.h>
#include <string.h>

/* GF(2^128) */

void ime_ghash_mul(const uint8_t x[IME_AES_BLOCK_BYTES], const uint8_t y[IME_AES_BLOCK_BYTES],
                   uint8_t out[IME_AES_BLOCK_BYTES]) {
  uint8_t z[IME_AES_BLOCK_BYTES] = {0};
  uint8_t v[IME_AES_BLOCK_BYTES];

  memcpy(v, y, sizeof(v));
  for (int i = 0; i < 128; i++) {
    int carry = v[15] & 1;

    if ((x[i / 8] >> (7 - i % 8)) & 1)
      for (int b = 0; b < IME_AES_BLOCK_BYTES; b++) z[b] ^= v[b];

    /* V >> 1 over the bit string, then R = 11100001 || 0^120 if a bit fell off */
    for (int b = IME_AES_BLOCK_BYTES - 1; b > 0; b--) v[b] = (uint8_t)((v[b] >> 1) | (v[b - 1] << 7));
    v[0] >>= 1;
    if (carry) v[0] ^= 0xe1;
  }
  memcpy(out, z, sizeof(z));
}

void ime_ghash(const uint8_t h[IME_AES_BLOCK_BYTES], const uint8_t *blocks, int count,
               uint8_t out[IME_AES_BLOCK_BYTES]) {
  uint8_t y[IME_AES_BLOCK_BYTES] = {0};

  for (int j = 0; j < count; j++) {
    for (int b = 0; b < IME_AES_BLOCK_BYTES; b++) y[b] ^= blocks[IME_AES_BLOCK_BYTES * j + b];
    ime_ghash_mul(y, h, y);
  }
  memcpy(out, y, sizeof(y));
}

/* 512 bits of additional data, no ciphertext */
static void length_block(uint8_t block[IME_AES_BLOCK_BYTES]) {
  memset(block, 0, IME_AES_BLOCK_BYTES);
  block[6] = 0x02;
}

void ime_mac_hash(const uint8_t h[IME_AES_BLOCK_BYTES], const uint8_t line[IME_LINE_BYTES],
                  uint8_t out[IME_AES_BLOCK_BYTES]) {
  uint8_t blocks[IME_LINE_BYTES + IME_AES_BLOCK_BYTES];

  memcpy(blocks, line, IME_LINE_BYTES);
  length_block(blocks + IME_LINE_BYTES);
  ime_ghash(h, blocks, IME_XTS_BLOCKS + 1, out);
}

void ime_mac_hash_power(const uint8_t h[IME_AES_BLOCK_BYTES], const uint8_t line[IME_LINE_BYTES],
                        uint8_t out[IME_AES_BLOCK_BYTES]) {
  uint8_t h2[IME_AES_BLOCK_BYTES];
  uint8_t h4[IME_AES_BLOCK_BYTES];
  uint8_t low[IME_AES_BLOCK_BYTES];
  uint8_t high[IME_AES_BLOCK_BYTES];
  uint8_t tail[IME_AES_BLOCK_BYTES];
  uint8_t length[IME_AES_BLOCK_BYTES];

  ime_ghash_mul(h, h, h2);
  ime_ghash_mul(h2, h2, h4);
  ime_ghash_mul(line, h, low);
  ime_ghash_mul(line + 32, h, high);
  for (int b = 0; b < IME_AES_BLOCK_BYTES; b++) {
    low[b] ^= line[16 + b];
    high[b] ^= line[48 + b];
  }
  ime_ghash_mul(low, h4, low);
  ime_ghash_mul(high, h2, high);
  length_block(length);
  ime_ghash_mul(length, h, tail);
  for (int b = 0; b < IME_AES_BLOCK_BYTES; b++) out[b] = low[b] ^ high[b] ^ tail[b];
}

/* KEYS AND MAC */

int ime_mac_keys(const uint8_t *k1, const uint8_t *k2, int nk, uint8_t h[IME_AES_BLOCK_BYTES],
                 uint8_t km[IME_AES_BLOCK_BYTES]) {
  ime_aes_schedule_t schedule;
  uint8_t derive_h[IME_AES_BLOCK_BYTES] = {0};
  uint8_t derive_m[IME_AES_BLOCK_BYTES] = {0};

  derive_h[0] = 0x48;
  derive_h[15] = 0x80;
  derive_m[0] = 0x4d;
  derive_m[15] = 0x80;
  if (ime_aes_expand(&schedule, k2, nk)) return -1;
  ime_aes_encrypt(&schedule, derive_h, h);
  ime_aes_expand(&schedule, k1, nk);
  ime_aes_encrypt(&schedule, derive_m, km);
  memset(&schedule, 0, sizeof(schedule));
  return 0;
}

uint32_t ime_mac_line(const uint8_t h[IME_AES_BLOCK_BYTES], const ime_aes_schedule_t *km_schedule,
                      uint64_t line_index, int kid, const uint8_t line[IME_LINE_BYTES]) {
  uint8_t x[IME_AES_BLOCK_BYTES];
  uint8_t tag[IME_AES_BLOCK_BYTES];

  /* B is idx + kid x 2^112, little-endian */
  ime_mac_hash(h, line, x);
  for (int b = 0; b < 5; b++) x[b] ^= (uint8_t)(line_index >> (8 * b));
  x[14] ^= (uint8_t)kid;
  x[15] ^= (uint8_t)((kid >> 8) & 1);
  ime_aes_encrypt(km_schedule, x, tag);
  return (uint32_t)tag[0] | (uint32_t)tag[1] << 8 | (uint32_t)tag[2] << 16 | (uint32_t)tag[3] << 24;
}

/* GCM TAGS */

/* H = AES_K(0^128) and the tag mask AES_K(J0), J0 = IV || 0^31 || 1 */
static int gcm_blocks(const uint8_t *key, int nk, const uint8_t iv[12], uint8_t h[IME_AES_BLOCK_BYTES],
                      uint8_t mask[IME_AES_BLOCK_BYTES]) {
  ime_aes_schedule_t schedule;
  uint8_t j0[IME_AES_BLOCK_BYTES] = {0};

  if (ime_aes_expand(&schedule, key, nk)) return -1;
  ime_aes_encrypt(&schedule, j0, h);
  memcpy(j0, iv, 12);
  j0[15] = 1;
  ime_aes_encrypt(&schedule, j0, mask);
  memset(&schedule, 0, sizeof(schedule));
  return 0;
}

static void put_bit_count(uint8_t *out, int bytes) {
  uint64_t bits = 8 * (uint64_t)bytes;

  for (int b = 0; b < 8; b++) out[b] = (uint8_t)(bits >> (56 - 8 * b));
}

int ime_gcm_tag(const uint8_t *key, int nk, const uint8_t iv[12], const uint8_t *aad, int aad_bytes,
                const uint8_t *cipher, int cipher_bytes, uint8_t tag[IME_AES_BLOCK_BYTES]) {
  uint8_t blocks[2 * IME_GCM_MAX_BYTES + IME_AES_BLOCK_BYTES] = {0};
  uint8_t h[IME_AES_BLOCK_BYTES];
  uint8_t mask[IME_AES_BLOCK_BYTES];
  int aad_padded = (aad_bytes + IME_AES_BLOCK_BYTES - 1) / IME_AES_BLOCK_BYTES * IME_AES_BLOCK_BYTES;
  int cipher_padded = (cipher_bytes + IME_AES_BLOCK_BYTES - 1) / IME_AES_BLOCK_BYTES * IME_AES_BLOCK_BYTES;
  int end = aad_padded + cipher_padded;

  memset(tag, 0, IME_AES_BLOCK_BYTES);
  if (aad_bytes < 0 || aad_bytes > IME_GCM_MAX_BYTES || cipher_bytes < 0 || cipher_bytes > IME_GCM_MAX_BYTES)
    return -1;
  if (gcm_blocks(key, nk, iv, h, mask)) return -1;

  /* A || 0^v || C || 0^u || [len(A)]64 || [len(C)]64 */
  if (aad_bytes) memcpy(blocks, aad, (size_t)aad_bytes);
  if (cipher_bytes) memcpy(blocks + aad_padded, cipher, (size_t)cipher_bytes);
  put_bit_count(blocks + end, aad_bytes);
  put_bit_count(blocks + end + 8, cipher_bytes);
  ime_ghash(h, blocks, end / IME_AES_BLOCK_BYTES + 1, tag);
  for (int b = 0; b < IME_AES_BLOCK_BYTES; b++) tag[b] ^= mask[b];
  return 0;
}

int ime_gcm_line_tag(const uint8_t *key, int nk, const uint8_t iv[12], const uint8_t line[IME_LINE_BYTES],
                     uint8_t tag[IME_AES_BLOCK_BYTES]) {
  uint8_t h[IME_AES_BLOCK_BYTES];
  uint8_t mask[IME_AES_BLOCK_BYTES];

  memset(tag, 0, IME_AES_BLOCK_BYTES);
  if (gcm_blocks(key, nk, iv, h, mask)) return -1;
  ime_mac_hash(h, line, tag);
  for (int b = 0; b < IME_AES_BLOCK_BYTES; b++) tag[b] ^= mask[b];
  return 0;
}

/* OPENSSL CROSS-CHECK */

int ime_ossl_gcm_tag(const uint8_t *key, int nk, const uint8_t iv[12], const uint8_t *aad, int aad_bytes,
                     uint8_t tag[IME_AES_BLOCK_BYTES]) {
  EVP_CIPHER_CTX *context = EVP_CIPHER_CTX_new();
  const EVP_CIPHER *cipher = nk == 8 ? EVP_aes_256_gcm() : nk == 4 ? EVP_aes_128_gcm() : NULL;
  uint8_t unused[IME_AES_BLOCK_BYTES];
  int length = 0;
  int ok;

  if (!context || !cipher) {
    EVP_CIPHER_CTX_free(context);
    return 0;
  }
  ok = EVP_EncryptInit_ex(context, cipher, NULL, NULL, NULL) == 1 &&
       EVP_CIPHER_CTX_ctrl(context, EVP_CTRL_GCM_SET_IVLEN, 12, NULL) == 1 &&
       EVP_EncryptInit_ex(context, NULL, NULL, key, iv) == 1 &&
       EVP_EncryptUpdate(context, NULL, &length, aad, aad_bytes) == 1 &&
       EVP_EncryptFinal_ex(context, unused, &length) == 1 && length == 0 &&
       EVP_CIPHER_CTX_ctrl(context, EVP_CTRL_GCM_GET_TAG, IME_AES_BLOCK_BYTES, tag) == 1;
  EVP_CIPHER_CTX_free(context);
  if (!ok) {
    ERR_clear_error();
    memset(tag, 0, IME_AES_BLOCK_BYTES);
  }
  return ok;
}
