#include <stdint.h>
#include <string.h>

#include "ime_aes.h"
#include "ime_dpi_util.h"
#include "ime_mac.h"
#include "ime_xts.h"

/* Verilator compiles this file as C++, so the DPI symbols need C linkage */
#ifdef __cplusplus
extern "C" {
#endif

/* GF(2^8) AND S-BOX */

char dpi_gf_mul(char a, char b) { return (char)ime_gf_mul((uint8_t)a, (uint8_t)b); }

char dpi_xtime(char a) { return (char)ime_xtime((uint8_t)a); }

char dpi_sbox(char a) { return (char)ime_sbox((uint8_t)a); }

char dpi_inv_sbox(char a) { return (char)ime_inv_sbox((uint8_t)a); }

/* AES BLOCK */

static void aes_block(const uint32_t *key, int nk, const uint32_t *in, uint32_t *out, int decrypt) {
  ime_aes_schedule_t schedule;
  uint8_t key_bytes[IME_KEY_BYTES];
  uint8_t block[IME_AES_BLOCK_BYTES];

  ime_sv_to_bytes(key, key_bytes, IME_KEY_BYTES);
  ime_sv_to_bytes(in, block, IME_AES_BLOCK_BYTES);
  if (ime_aes_expand(&schedule, key_bytes, nk)) {
    memset(block, 0, sizeof(block));
  } else if (decrypt) {
    ime_aes_decrypt(&schedule, block, block);
  } else {
    ime_aes_encrypt(&schedule, block, block);
  }
  ime_bytes_to_sv(block, out, IME_AES_BLOCK_BYTES);
  memset(&schedule, 0, sizeof(schedule));
}

void dpi_aes_encrypt(const uint32_t *key, int nk, const uint32_t *pt, uint32_t *ct) {
  aes_block(key, nk, pt, ct, 0);
}

void dpi_aes_decrypt(const uint32_t *key, int nk, const uint32_t *ct, uint32_t *pt) {
  aes_block(key, nk, ct, pt, 1);
}

void dpi_aes_round_key(const uint32_t *key, int nk, int round, uint32_t *rk) {
  ime_aes_schedule_t schedule;
  uint8_t key_bytes[IME_KEY_BYTES];
  uint8_t round_key[IME_AES_BLOCK_BYTES];

  ime_sv_to_bytes(key, key_bytes, IME_KEY_BYTES);
  if (ime_aes_expand(&schedule, key_bytes, nk) || ime_aes_round_key(&schedule, round, round_key))
    memset(round_key, 0, sizeof(round_key));
  ime_bytes_to_sv(round_key, rk, IME_AES_BLOCK_BYTES);
  memset(&schedule, 0, sizeof(schedule));
}

/* XTS LINE */

typedef int (*line_function_t)(const uint8_t *, const uint8_t *, int, uint64_t, const uint8_t *, uint8_t *);

static int xts_line(line_function_t function, const uint32_t *k1, const uint32_t *k2, int nk,
                    unsigned long long line_index, const uint32_t *in, uint32_t *out) {
  uint8_t k1_bytes[IME_KEY_BYTES];
  uint8_t k2_bytes[IME_KEY_BYTES];
  uint8_t in_bytes[IME_LINE_BYTES];
  uint8_t out_bytes[IME_LINE_BYTES];
  int result;

  ime_sv_to_bytes(k1, k1_bytes, IME_KEY_BYTES);
  ime_sv_to_bytes(k2, k2_bytes, IME_KEY_BYTES);
  ime_sv_to_bytes(in, in_bytes, IME_LINE_BYTES);
  result = function(k1_bytes, k2_bytes, nk, (uint64_t)line_index, in_bytes, out_bytes);
  if (result < 0) memset(out_bytes, 0, sizeof(out_bytes));
  ime_bytes_to_sv(out_bytes, out, IME_LINE_BYTES);
  return result;
}

void dpi_xts_encrypt_line(const uint32_t *k1, const uint32_t *k2, int nk, unsigned long long line_index,
                          const uint32_t *pt, uint32_t *ct) {
  xts_line(ime_xts_encrypt_line, k1, k2, nk, line_index, pt, ct);
}

void dpi_xts_decrypt_line(const uint32_t *k1, const uint32_t *k2, int nk, unsigned long long line_index,
                          const uint32_t *ct, uint32_t *pt) {
  xts_line(ime_xts_decrypt_line, k1, k2, nk, line_index, ct, pt);
}

int dpi_ossl_xts_encrypt_line(const uint32_t *k1, const uint32_t *k2, int nk, unsigned long long line_index,
                              const uint32_t *pt, uint32_t *ct) {
  return xts_line(ime_ossl_xts_encrypt_line, k1, k2, nk, line_index, pt, ct);
}

int dpi_ossl_xts_decrypt_line(const uint32_t *k1, const uint32_t *k2, int nk, unsigned long long line_index,
                              const uint32_t *ct, uint32_t *pt) {
  return xts_line(ime_ossl_xts_decrypt_line, k1, k2, nk, line_index, ct, pt);
}

void dpi_xts_tweaks(const uint32_t *k2, int nk, unsigned long long line_index, uint32_t *t) {
  uint8_t k2_bytes[IME_KEY_BYTES];
  uint8_t tweaks[IME_LINE_BYTES];

  ime_sv_to_bytes(k2, k2_bytes, IME_KEY_BYTES);
  if (ime_xts_tweaks(k2_bytes, nk, (uint64_t)line_index, tweaks)) memset(tweaks, 0, sizeof(tweaks));
  ime_bytes_to_sv(tweaks, t, IME_LINE_BYTES);
}

/* INTEGRITY MAC */

void dpi_ghash_mul(const uint32_t *x, const uint32_t *y, uint32_t *out) {
  uint8_t x_bytes[IME_AES_BLOCK_BYTES];
  uint8_t y_bytes[IME_AES_BLOCK_BYTES];
  uint8_t product[IME_AES_BLOCK_BYTES];

  ime_sv_to_bytes(x, x_bytes, IME_AES_BLOCK_BYTES);
  ime_sv_to_bytes(y, y_bytes, IME_AES_BLOCK_BYTES);
  ime_ghash_mul(x_bytes, y_bytes, product);
  ime_bytes_to_sv(product, out, IME_AES_BLOCK_BYTES);
}

void dpi_mac_keys(const uint32_t *k1, const uint32_t *k2, int nk, uint32_t *h, uint32_t *km) {
  uint8_t k1_bytes[IME_KEY_BYTES];
  uint8_t k2_bytes[IME_KEY_BYTES];
  uint8_t h_bytes[IME_AES_BLOCK_BYTES] = {0};
  uint8_t km_bytes[IME_AES_BLOCK_BYTES] = {0};

  ime_sv_to_bytes(k1, k1_bytes, IME_KEY_BYTES);
  ime_sv_to_bytes(k2, k2_bytes, IME_KEY_BYTES);
  ime_mac_keys(k1_bytes, k2_bytes, nk, h_bytes, km_bytes);
  ime_bytes_to_sv(h_bytes, h, IME_AES_BLOCK_BYTES);
  ime_bytes_to_sv(km_bytes, km, IME_AES_BLOCK_BYTES);
}

int dpi_mac_line(const uint32_t *h, const uint32_t *km, unsigned long long line_index, int kid, const uint32_t *ct) {
  uint8_t h_bytes[IME_AES_BLOCK_BYTES];
  uint8_t km_bytes[IME_AES_BLOCK_BYTES];
  uint8_t line[IME_LINE_BYTES];
  ime_aes_schedule_t schedule;
  uint32_t mac;

  ime_sv_to_bytes(h, h_bytes, IME_AES_BLOCK_BYTES);
  ime_sv_to_bytes(km, km_bytes, IME_AES_BLOCK_BYTES);
  ime_sv_to_bytes(ct, line, IME_LINE_BYTES);
  ime_aes_expand(&schedule, km_bytes, 4);
  mac = ime_mac_line(h_bytes, &schedule, (uint64_t)line_index, kid, line);
  memset(&schedule, 0, sizeof(schedule));
  return (int)mac;
}

#ifdef __cplusplus
}
#endif
