#ifndef IME_AES_H
#define IME_AES_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define IME_AES_BLOCK_BYTES 16
#define IME_AES_MAX_ROUNDS  14

typedef struct {
  int nk;
  int nr;
  uint8_t round_key[IME_AES_MAX_ROUNDS + 1][IME_AES_BLOCK_BYTES];
} ime_aes_schedule_t;

/* GF(2^8) */
uint8_t ime_gf_mul(uint8_t a, uint8_t b);
uint8_t ime_xtime(uint8_t a);
uint8_t ime_gf_inverse(uint8_t a);
uint8_t ime_sbox(uint8_t a);
uint8_t ime_inv_sbox(uint8_t a);

/* Rijndael round count for block and key lengths in 32-bit words, or -1 */
int ime_aes_rounds(int nb, int nk);

/* Key expansion for Nk = 4 or 8; returns 0, or -1 for any other Nk */
int ime_aes_expand(ime_aes_schedule_t *schedule, const uint8_t *key, int nk);

/* Expansion word W[i] with its first byte in bits [31:24], as FIPS-197 prints it */
uint32_t ime_aes_word(const ime_aes_schedule_t *schedule, int i);

/* Round key of one round (0 to Nr); returns 0, or -1 if out of range */
int ime_aes_round_key(const ime_aes_schedule_t *schedule, int round, uint8_t out[IME_AES_BLOCK_BYTES]);

void ime_aes_encrypt(const ime_aes_schedule_t *schedule, const uint8_t in[IME_AES_BLOCK_BYTES],
                     uint8_t out[IME_AES_BLOCK_BYTES]);
void ime_aes_decrypt(const ime_aes_schedule_t *schedule, const uint8_t in[IME_AES_BLOCK_BYTES],
                     uint8_t out[IME_AES_BLOCK_BYTES]);

#ifdef __cplusplus
}
#endif

#endif
