#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "../../model/ime_mac.h"

/* Verilator compiles this file as C++, so the DPI symbols need C linkage */
#ifdef __cplusplus
extern "C" {
#endif

/* Cross-check of the model's line GHASH against OpenSSL's AES-128-GCM: with no plaintext and the
   line as additional data, the tag is the line GHASH under H = AES_K(0) xor AES_K(IV || 0^31 || 1).
   Returns the number of mismatching trials, or -1 when OpenSSL fails. */
int tb_ghash_check(int seed, int trials) {
  int bad = 0;

  srand((unsigned)seed);
  for (int t = 0; t < trials; t++) {
    uint8_t key[IME_AES_BLOCK_BYTES];
    uint8_t iv[12];
    uint8_t line[IME_LINE_BYTES];
    uint8_t ours[IME_AES_BLOCK_BYTES];
    uint8_t theirs[IME_AES_BLOCK_BYTES];

    for (int k = 0; k < IME_AES_BLOCK_BYTES; k++) key[k] = (uint8_t)rand();
    for (int k = 0; k < 12; k++) iv[k] = (uint8_t)rand();
    for (int k = 0; k < IME_LINE_BYTES; k++) line[k] = (uint8_t)rand();

    if (!ime_ossl_gcm_tag(key, 4, iv, line, IME_LINE_BYTES, theirs)) return -1;
    if (ime_gcm_line_tag(key, 4, iv, line, ours) != 0 || memcmp(ours, theirs, IME_AES_BLOCK_BYTES) != 0) bad++;
  }
  return bad;
}

#ifdef __cplusplus
}
#endif
