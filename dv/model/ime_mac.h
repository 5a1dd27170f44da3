#ifndef IME_MAC_H
#define IME_MAC_H

#include <stdint.h>

#include "ime_aes.h"
#include "ime_xts.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Blocks are GCM bit strings: bit 7 of byte 0 is the first bit, the x^0 coefficient */

/* X . Y in GF(2^128), NIST SP 800-38D section 6.3 */
void ime_ghash_mul(const uint8_t x[IME_AES_BLOCK_BYTES], const uint8_t y[IME_AES_BLOCK_BYTES],
                   uint8_t out[IME_AES_BLOCK_BYTES]);

/* GHASH_H over count whole blocks, NIST SP 800-38D section 6.4 */
void ime_ghash(const uint8_t h[IME_AES_BLOCK_BYTES], const uint8_t *blocks, int count,
               uint8_t out[IME_AES_BLOCK_BYTES]);

/* S of a line: GHASH_H(C0 || C1 || C2 || C3 || L) */
void ime_mac_hash(const uint8_t h[IME_AES_BLOCK_BYTES], const uint8_t line[IME_LINE_BYTES],
                  uint8_t out[IME_AES_BLOCK_BYTES]);

/* The same in the power form (C0.H ^ C1).H^4 ^ (C2.H ^ C3).H^2 ^ L.H */
void ime_mac_hash_power(const uint8_t h[IME_AES_BLOCK_BYTES], const uint8_t line[IME_LINE_BYTES],
                        uint8_t out[IME_AES_BLOCK_BYTES]);

/* H = AES_k2(D_H) and Km = AES_k1(D_M) under the key's Nk; returns 0, or -1 for a bad Nk */
int ime_mac_keys(const uint8_t *k1, const uint8_t *k2, int nk, uint8_t h[IME_AES_BLOCK_BYTES],
                 uint8_t km[IME_AES_BLOCK_BYTES]);

/* MAC of a ciphertext line at a line index under a key ID, byte 0 on bits [7:0] */
uint32_t ime_mac_line(const uint8_t h[IME_AES_BLOCK_BYTES], const ime_aes_schedule_t *km_schedule,
                      uint64_t line_index, int kid, const uint8_t line[IME_LINE_BYTES]);

/* OpenSSL AES-GCM tag of an empty plaintext with aad as additional data and a 96-bit IV;
   returns 1, or 0 where OpenSSL fails */
int ime_ossl_gcm_tag(const uint8_t *key, int nk, const uint8_t iv[12], const uint8_t *aad, int aad_bytes,
                     uint8_t tag[IME_AES_BLOCK_BYTES]);

/* GCM tag (section 7.1) of ciphertext c with additional data a under a 96-bit IV, from this model's
   AES and GHASH; returns 0, or -1 for a bad Nk or more than IME_GCM_MAX_BYTES of a or c */
#define IME_GCM_MAX_BYTES 256
int ime_gcm_tag(const uint8_t *key, int nk, const uint8_t iv[12], const uint8_t *aad, int aad_bytes,
                const uint8_t *cipher, int cipher_bytes, uint8_t tag[IME_AES_BLOCK_BYTES]);

/* The same tag with the line as additional data and no ciphertext, its GHASH from ime_mac_hash */
int ime_gcm_line_tag(const uint8_t *key, int nk, const uint8_t iv[12], const uint8_t line[IME_LINE_BYTES],
                     uint8_t tag[IME_AES_BLOCK_BYTES]);

#ifdef __cplusplus
}
#endif

#endif
