#ifndef IME_DPI_UTIL_H
#define IME_DPI_UTIL_H

#include <stddef.h>
#include <stdint.h>

/* Packed vectors arrive as svBitVecVal words (uint32_t), byte b on bits [8b+7:8b] */
static inline void ime_sv_to_bytes(const uint32_t *vector, uint8_t *bytes, size_t count) {
  for (size_t b = 0; b < count; b++) bytes[b] = (uint8_t)(vector[b / 4] >> (8 * (b % 4)));
}

static inline void ime_bytes_to_sv(const uint8_t *bytes, uint32_t *vector, size_t count) {
  for (size_t w = 0; w < (count + 3) / 4; w++) vector[w] = 0;
  for (size_t b = 0; b < count; b++) vector[b / 4] |= (uint32_t)bytes[b] << (8 * (b % 4));
}

#endif
