#ifndef IME_XTS_H
#define IME_XTS_H

#include <stdint.h>

#include "ime_aes.h"

#ifdef __cplusplus
extern "C" {
#endif

#define IME_LINE_BYTES  64
#define IME_XTS_BLOCKS  (IME_LINE_BYTES / IME_AES_BLOCK_BYTES)
#define IME_KEY_BYTES   32

/* Multiply one tweak by alpha in GF(2^128), little-endian as in IEEE Std 1619 */
void ime_xts_mul_alpha(uint8_t tweak[IME_AES_BLOCK_BYTES]);

/* T0..T3 of a line, T0 in bytes 0..15; returns 0, or -1 for a bad Nk */
int ime_xts_tweaks(const uint8_t *k2, int nk, uint64_t line_index, uint8_t tweaks[IME_LINE_BYTES]);

/* One 64-byte data unit with the schedules already expanded */
void ime_xts_encrypt_expanded(const ime_aes_schedule_t *k1, const ime_aes_schedule_t *k2, uint64_t line_index,
                              const uint8_t in[IME_LINE_BYTES], uint8_t out[IME_LINE_BYTES]);
void ime_xts_decrypt_expanded(const ime_aes_schedule_t *k1, const ime_aes_schedule_t *k2, uint64_t line_index,
                              const uint8_t in[IME_LINE_BYTES], uint8_t out[IME_LINE_BYTES]);

/* One 64-byte data unit from raw keys of 4 * nk bytes each; return 0, or -1 for a bad Nk */
int ime_xts_encrypt_line(const uint8_t *k1, const uint8_t *k2, int nk, uint64_t line_index,
                         const uint8_t in[IME_LINE_BYTES], uint8_t out[IME_LINE_BYTES]);
int ime_xts_decrypt_line(const uint8_t *k1, const uint8_t *k2, int nk, uint64_t line_index,
                         const uint8_t in[IME_LINE_BYTES], uint8_t out[IME_LINE_BYTES]);

/* The same through OpenSSL; return 1, or 0 where OpenSSL refuses (some versions refuse k1 == k2) */
int ime_ossl_xts_encrypt_line(const uint8_t *k1, const uint8_t *k2, int nk, uint64_t line_index,
                              const uint8_t in[IME_LINE_BYTES], uint8_t out[IME_LINE_BYTES]);
int ime_ossl_xts_decrypt_line(const uint8_t *k1, const uint8_t *k2, int nk, uint64_t line_index,
                              const uint8_t in[IME_LINE_BYTES], uint8_t out[IME_LINE_BYTES]);

#ifdef __cplusplus
}
#endif

#endif
