#include "ime_aes.h"

#include <string.h>

#define NB 4
#define MAX_WORDS (NB * (IME_AES_MAX_ROUNDS + 1))

/* GF(2^8) ARITHMETIC (Lin, Yeh and Yang, introduction to Rijndael, section 2) */

uint8_t ime_xtime(uint8_t a) {
  return (uint8_t)((a << 1) ^ ((a & 0x80) ? 0x1b : 0x00));
}

uint8_t ime_gf_mul(uint8_t a, uint8_t b) {
  uint8_t product = 0;

  while (b) {
    if (b & 1) product ^= a;
    a = ime_xtime(a);
    b >>= 1;
  }
  return product;
}

/* a^254 is the inverse of a nonzero a, and maps 0 to 0 as ByteSub requires */
uint8_t ime_gf_inverse(uint8_t a) {
  uint8_t result = 1;
  uint8_t power = a;
  unsigned exponent = 254;

  while (exponent) {
    if (exponent & 1) result = ime_gf_mul(result, power);
    power = ime_gf_mul(power, power);
    exponent >>= 1;
  }
  return result;
}

/* S-BOX (section 3) */

static uint8_t rotl8(uint8_t a, int n) {
  return (uint8_t)((a << n) | (a >> (8 - n)));
}

static uint8_t affine(uint8_t a) {
  return a ^ rotl8(a, 1) ^ rotl8(a, 2) ^ rotl8(a, 3) ^ rotl8(a, 4) ^ 0x63;
}

static uint8_t inv_affine(uint8_t a) {
  return rotl8(a, 1) ^ rotl8(a, 3) ^ rotl8(a, 6) ^ 0x05;
}

/* Every table below is filled once from the functions above, because the scoreboard runs
   several block operations per line and the bit-serial multiply would dominate its time. */
static uint8_t sbox_table[256];
static uint8_t inv_sbox_table[256];
static uint8_t product_table[256][256];
static int tables_ready;

static void build_tables(void) {
  for (int a = 0; a < 256; a++) {
    sbox_table[a] = affine(ime_gf_inverse((uint8_t)a));
    inv_sbox_table[a] = ime_gf_inverse(inv_affine((uint8_t)a));
    for (int b = 0; b < 256; b++) product_table[a][b] = ime_gf_mul((uint8_t)a, (uint8_t)b);
  }
  tables_ready = 1;
}

uint8_t ime_sbox(uint8_t a) {
  if (!tables_ready) build_tables();
  return sbox_table[a];
}

uint8_t ime_inv_sbox(uint8_t a) {
  if (!tables_ready) build_tables();
  return inv_sbox_table[a];
}

/* ROUND COUNT (section 1) */

int ime_aes_rounds(int nb, int nk) {
  static const int table[3][3] = {
      {10, 12, 14},  /* Nk = 4 */
      {12, 12, 14},  /* Nk = 6 */
      {14, 14, 14}}; /* Nk = 8 */
  int row = (nk - 4) / 2;
  int column = (nb - 4) / 2;

  if (nk < 4 || nk > 8 || (nk & 1) || nb < 4 || nb > 8 || (nb & 1)) return -1;
  return table[row][column];
}

/* KEY EXPANSION (section 4) */

int ime_aes_expand(ime_aes_schedule_t *schedule, const uint8_t *key, int nk) {
  uint8_t w[MAX_WORDS][4];
  uint8_t rcon = 0x01;
  int total;

  if (nk != 4 && nk != 8) return -1;
  schedule->nk = nk;
  schedule->nr = ime_aes_rounds(NB, nk);
  total = NB * (schedule->nr + 1);

  memcpy(w, key, 4 * (size_t)nk);

  /* The reference numbers RC from 0, but the first step (i / Nk = 1) must use '01' as in
     FIPS-197 section 5.2, so rcon starts at '01' and is doubled after each use. */
  for (int i = nk; i < total; i++) {
    uint8_t temp[4];

    memcpy(temp, w[i - 1], 4);
    if (i % nk == 0) {
      uint8_t first = temp[0];
      temp[0] = ime_sbox(temp[1]) ^ rcon;
      temp[1] = ime_sbox(temp[2]);
      temp[2] = ime_sbox(temp[3]);
      temp[3] = ime_sbox(first);
      rcon = ime_xtime(rcon);
    } else if (nk > 6 && i % nk == 4) {
      for (int b = 0; b < 4; b++) temp[b] = ime_sbox(temp[b]);
    }
    for (int b = 0; b < 4; b++) w[i][b] = w[i - nk][b] ^ temp[b];
  }

  /* round key selection */
  for (int round = 0; round <= schedule->nr; round++)
    memcpy(schedule->round_key[round], w[NB * round], IME_AES_BLOCK_BYTES);
  for (int round = schedule->nr + 1; round <= IME_AES_MAX_ROUNDS; round++)
    memset(schedule->round_key[round], 0, IME_AES_BLOCK_BYTES);
  memset(w, 0, sizeof(w));
  return 0;
}

uint32_t ime_aes_word(const ime_aes_schedule_t *schedule, int i) {
  const uint8_t *word = &schedule->round_key[i / NB][4 * (i % NB)];

  return ((uint32_t)word[0] << 24) | ((uint32_t)word[1] << 16) | ((uint32_t)word[2] << 8) | word[3];
}

int ime_aes_round_key(const ime_aes_schedule_t *schedule, int round, uint8_t out[IME_AES_BLOCK_BYTES]) {
  if (round < 0 || round > schedule->nr) return -1;
  memcpy(out, schedule->round_key[round], IME_AES_BLOCK_BYTES);
  return 0;
}

/* ROUND STEPS (section 3) */

/* State byte r of column c sits at index 4c + r, which is FIPS-197 input byte order */

static void byte_sub(uint8_t state[16]) {
  for (int i = 0; i < 16; i++) state[i] = ime_sbox(state[i]);
}

static void inv_byte_sub(uint8_t state[16]) {
  for (int i = 0; i < 16; i++) state[i] = ime_inv_sbox(state[i]);
}

/* Row r rotates left by C_r = r for Nb = 4, and by Nb - C_r to undo it */
static void shift_rows_by(uint8_t state[16], int inverse) {
  uint8_t old[16];

  memcpy(old, state, 16);
  for (int r = 1; r < 4; r++) {
    int offset = inverse ? NB - r : r;
    for (int c = 0; c < NB; c++) state[4 * c + r] = old[4 * ((c + offset) % NB) + r];
  }
}

/* b(x) = p(x) a(x) mod x^4 + 1, with p given as its coefficients of x^0 to x^3 */
static void column_multiply(uint8_t state[16], const uint8_t poly[4]) {
  if (!tables_ready) build_tables();
  for (int c = 0; c < NB; c++) {
    uint8_t *column = &state[4 * c];
    uint8_t a[4];

    memcpy(a, column, 4);
    for (int i = 0; i < 4; i++) {
      uint8_t sum = 0;
      for (int j = 0; j < 4; j++) sum ^= product_table[poly[(i - j + 4) % 4]][a[j]];
      column[i] = sum;
    }
  }
}

static const uint8_t mix_poly[4] = {0x02, 0x01, 0x01, 0x03};     /* c(x) */
static const uint8_t inv_mix_poly[4] = {0x0e, 0x09, 0x0d, 0x0b}; /* d(x) */

static void add_round_key(uint8_t state[16], const uint8_t key[16]) {
  for (int i = 0; i < 16; i++) state[i] ^= key[i];
}

/* CIPHER */

void ime_aes_encrypt(const ime_aes_schedule_t *schedule, const uint8_t in[IME_AES_BLOCK_BYTES],
                     uint8_t out[IME_AES_BLOCK_BYTES]) {
  uint8_t state[16];

  memcpy(state, in, 16);
  add_round_key(state, schedule->round_key[0]);

  for (int round = 1; round < schedule->nr; round++) {
    byte_sub(state);
    shift_rows_by(state, 0);
    column_multiply(state, mix_poly);
    add_round_key(state, schedule->round_key[round]);
  }

  byte_sub(state);
  shift_rows_by(state, 0);
  add_round_key(state, schedule->round_key[schedule->nr]);
  memcpy(out, state, 16);
}

void ime_aes_decrypt(const ime_aes_schedule_t *schedule, const uint8_t in[IME_AES_BLOCK_BYTES],
                     uint8_t out[IME_AES_BLOCK_BYTES]) {
  uint8_t state[16];

  memcpy(state, in, 16);
  add_round_key(state, schedule->round_key[schedule->nr]);

  for (int round = schedule->nr - 1; round > 0; round--) {
    shift_rows_by(state, 1);
    inv_byte_sub(state);
    add_round_key(state, schedule->round_key[round]);
    column_multiply(state, inv_mix_poly);
  }

  shift_rows_by(state, 1);
  inv_byte_sub(state);
  add_round_key(state, schedule->round_key[0]);
  memcpy(out, state, 16);
}
