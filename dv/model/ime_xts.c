#include "ime_xts.h"

#include <openssl/err.h>
#include <openssl/evp.h>
#include <string.h>

/* TWEAKS (IEEE Std 1619, section 5.2) */

void ime_xts_mul_alpha(uint8_t tweak[IME_AES_BLOCK_BYTES]) {
  uint8_t carry = 0;

  for (int i = 0; i < IME_AES_BLOCK_BYTES; i++) {
    uint8_t next_carry = tweak[i] >> 7;
    tweak[i] = (uint8_t)((tweak[i] << 1) | carry);
    carry = next_carry;
  }
  if (carry) tweak[0] ^= 0x87;
}

static void index_block(uint64_t line_index, uint8_t block[IME_AES_BLOCK_BYTES]) {
  memset(block, 0, IME_AES_BLOCK_BYTES);
  for (int i = 0; i < 8; i++) block[i] = (uint8_t)(line_index >> (8 * i));
}

static void expanded_tweaks(const ime_aes_schedule_t *k2, uint64_t line_index, uint8_t tweaks[IME_LINE_BYTES]) {
  uint8_t block[IME_AES_BLOCK_BYTES];

  index_block(line_index, block);
  ime_aes_encrypt(k2, block, tweaks);
  for (int j = 1; j < IME_XTS_BLOCKS; j++) {
    memcpy(&tweaks[16 * j], &tweaks[16 * (j - 1)], IME_AES_BLOCK_BYTES);
    ime_xts_mul_alpha(&tweaks[16 * j]);
  }
}

int ime_xts_tweaks(const uint8_t *k2, int nk, uint64_t line_index, uint8_t tweaks[IME_LINE_BYTES]) {
  ime_aes_schedule_t schedule;

  if (ime_aes_expand(&schedule, k2, nk)) return -1;
  expanded_tweaks(&schedule, line_index, tweaks);
  memset(&schedule, 0, sizeof(schedule));
  return 0;
}

/* DATA UNIT */

static void xts_unit(const ime_aes_schedule_t *k1, const ime_aes_schedule_t *k2, uint64_t line_index,
                     const uint8_t in[IME_LINE_BYTES], uint8_t out[IME_LINE_BYTES], int decrypt) {
  uint8_t tweaks[IME_LINE_BYTES];

  expanded_tweaks(k2, line_index, tweaks);
  for (int j = 0; j < IME_XTS_BLOCKS; j++) {
    uint8_t block[IME_AES_BLOCK_BYTES];

    for (int i = 0; i < IME_AES_BLOCK_BYTES; i++) block[i] = in[16 * j + i] ^ tweaks[16 * j + i];
    if (decrypt)
      ime_aes_decrypt(k1, block, block);
    else
      ime_aes_encrypt(k1, block, block);
    for (int i = 0; i < IME_AES_BLOCK_BYTES; i++) out[16 * j + i] = block[i] ^ tweaks[16 * j + i];
  }
}

void ime_xts_encrypt_expanded(const ime_aes_schedule_t *k1, const ime_aes_schedule_t *k2, uint64_t line_index,
                              const uint8_t in[IME_LINE_BYTES], uint8_t out[IME_LINE_BYTES]) {
  xts_unit(k1, k2, line_index, in, out, 0);
}

void ime_xts_decrypt_expanded(const ime_aes_schedule_t *k1, const ime_aes_schedule_t *k2, uint64_t line_index,
                              const uint8_t in[IME_LINE_BYTES], uint8_t out[IME_LINE_BYTES]) {
  xts_unit(k1, k2, line_index, in, out, 1);
}

static int raw_unit(const uint8_t *k1, const uint8_t *k2, int nk, uint64_t line_index,
                    const uint8_t in[IME_LINE_BYTES], uint8_t out[IME_LINE_BYTES], int decrypt) {
  ime_aes_schedule_t s1;
  ime_aes_schedule_t s2;

  if (ime_aes_expand(&s1, k1, nk) || ime_aes_expand(&s2, k2, nk)) return -1;
  xts_unit(&s1, &s2, line_index, in, out, decrypt);
  memset(&s1, 0, sizeof(s1));
  memset(&s2, 0, sizeof(s2));
  return 0;
}

int ime_xts_encrypt_line(const uint8_t *k1, const uint8_t *k2, int nk, uint64_t line_index,
                         const uint8_t in[IME_LINE_BYTES], uint8_t out[IME_LINE_BYTES]) {
  return raw_unit(k1, k2, nk, line_index, in, out, 0);
}

int ime_xts_decrypt_line(const uint8_t *k1, const uint8_t *k2, int nk, uint64_t line_index,
                         const uint8_t in[IME_LINE_BYTES], uint8_t out[IME_LINE_BYTES]) {
  return raw_unit(k1, k2, nk, line_index, in, out, 1);
}

/* OPENSSL CROSS-CHECK */

/* OpenSSL takes k1 || k2 as one key and the tweak as a 16-byte IV in the same little-endian order */
static int ossl_unit(const uint8_t *k1, const uint8_t *k2, int nk, uint64_t line_index,
                     const uint8_t in[IME_LINE_BYTES], uint8_t out[IME_LINE_BYTES], int decrypt) {
  static EVP_CIPHER_CTX *context;
  const EVP_CIPHER *cipher;
  uint8_t key[2 * IME_KEY_BYTES];
  uint8_t iv[IME_AES_BLOCK_BYTES];
  int key_bytes = 4 * nk;
  int length = 0;
  int tail = 0;
  int ok;

  if (nk == 4)
    cipher = EVP_aes_128_xts();
  else if (nk == 8)
    cipher = EVP_aes_256_xts();
  else
    return 0;
  if (!context && !(context = EVP_CIPHER_CTX_new())) return 0;

  memcpy(key, k1, (size_t)key_bytes);
  memcpy(key + key_bytes, k2, (size_t)key_bytes);
  index_block(line_index, iv);

  ok = EVP_CipherInit_ex(context, cipher, NULL, key, iv, decrypt ? 0 : 1) == 1 &&
       EVP_CipherUpdate(context, out, &length, in, IME_LINE_BYTES) == 1 &&
       EVP_CipherFinal_ex(context, out + length, &tail) == 1 && length + tail == IME_LINE_BYTES;

  EVP_CIPHER_CTX_reset(context);
  memset(key, 0, sizeof(key));
  if (!ok) {
    ERR_clear_error();
    memset(out, 0, IME_LINE_BYTES);
  }
  return ok;
}

int ime_ossl_xts_encrypt_line(const uint8_t *k1, const uint8_t *k2, int nk, uint64_t line_index,
                              const uint8_t in[IME_LINE_BYTES], uint8_t out[IME_LINE_BYTES]) {
  return ossl_unit(k1, k2, nk, line_index, in, out, 0);
}

int ime_ossl_xts_decrypt_line(const uint8_t *k1, const uint8_t *k2, int nk, uint64_t line_index,
                              const uint8_t in[IME_LINE_BYTES], uint8_t out[IME_LINE_BYTES]) {
  return ossl_unit(k1, k2, nk, line_index, in, out, 1);
}
