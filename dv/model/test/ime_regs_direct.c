#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "ime_regs.h"

/* DEFAULT ACCESS HOOKS */

/* The header's own hooks on a plain word array, so a byte offset scaled by the word size shows
   up at the wrong word. The array holds 0x1C0 words to keep such an access inside it. Offsets and
   fields are the interface's. */

static uint32_t space[0x1C0];
static int direct_failures;

/* Every word but the listed ones must still read 0 */
static void expect_words(const char *name, const uint32_t (*words)[2], int count) {
  for (uint32_t word = 0; word < sizeof(space) / 4; word++) {
    uint32_t want = 0;
    for (int i = 0; i < count; i++)
      if (words[i][0] == word * 4) want = words[i][1];
    if (space[word] != want) {
      printf("FAIL default hooks, %s: word at %#x is %#x, expected %#x\n", name, word * 4, space[word], want);
      direct_failures++;
    }
  }
}

static void expect_word(const char *name, uint32_t offset, uint32_t expected) {
  for (uint32_t word = 0; word < sizeof(space) / 4; word++) {
    uint32_t want = word * 4 == offset ? expected : 0;
    if (space[word] != want) {
      printf("FAIL default hooks, %s: word at %#x is %#x, expected %#x\n", name, word * 4, space[word], want);
      direct_failures++;
    }
  }
}

int run_regs_direct(void) {
  struct ime_err entry;

  memset(space, 0, sizeof(space));
  ime_port_allow(space, 1, 3, 400);
  expect_word("ime_port_allow port 1", 0x088, 3u | 400u << 16);

  memset(space, 0, sizeof(space));
  ime_port_share(space, 0, 9, 1000);
  expect_word("ime_port_share port 0", 0x084, 9u | 1000u << 16);

  memset(space, 0, sizeof(space));
  ime_port_share(space, 1, 2, 77);
  expect_word("ime_port_share port 1", 0x08C, 2u | 77u << 16);

  /* KEY_STS already DONE with CODE K1_EQ_K2. The KEY_DONE clear lands in plain memory as a 1,
     which the sequence then reads back as the end of its command. */
  memset(space, 0, sizeof(space));
  space[0x014 / 4] = 1u << 2 | 1u << 3 | 1u << 4 | 77u << 16;
  uint32_t code = ime_key_zeroize(space, 77);
  space[0x014 / 4] = 0;
  const uint32_t zeroize_words[][2] = {{0x008, 1u << 1}, {0x010, 3u | 77u << 16}};
  expect_words("ime_key_zeroize", zeroize_words, 2);
  if (code != 1) {
    printf("FAIL default hooks, ime_key_zeroize returns %u, expected 1\n", code);
    direct_failures++;
  }

  /* key ID 0 touches nothing */
  memset(space, 0, sizeof(space));
  code = ime_key_random(space, 0, 1, 1);
  expect_words("ime_key_random kid 0", NULL, 0);
  if (code != IME_KEY_RESULT_BAD_KID) {
    printf("FAIL default hooks, ime_key_random kid 0 returns %u, expected IME_KEY_RESULT_BAD_KID\n", code);
    direct_failures++;
  }

  /* KEY_STS stuck at BUSY, with the header's own poll bound */
  memset(space, 0, sizeof(space));
  space[0x014 / 4] = 1u;
  const uint32_t key[8] = {1, 2, 3, 4, 5, 6, 7, 8};
  code = ime_key_program(space, 9, 0, key, key + 4, 0);
  const uint32_t busy_words[][2] = {{0x014, 1u}};
  expect_words("ime_key_program behind BUSY", busy_words, 1);
  if (code != IME_KEY_RESULT_BUSY) {
    printf("FAIL default hooks, ime_key_program behind BUSY returns %u, expected IME_KEY_RESULT_BUSY\n", code);
    direct_failures++;
  }

  memset(space, 0, sizeof(space));
  memset(&entry, 0, sizeof(entry));
  space[0x0CC / 4] = 0x155u | 1u << 12 | 6u << 16 | 1u << 31;
  space[0x0C4 / 4] = 0x89ABCDC0u;
  space[0x0C8 / 4] = 0x5Eu;
  if (!ime_err_pop(space, &entry) || entry.addr != 0x5E89ABCDC0ull || entry.kid != 0x155 || entry.port != 1 ||
      entry.write != 0 || entry.cause != 6) {
    printf("FAIL default hooks, ime_err_pop: address %#llx kid %u port %u write %u cause %u\n",
           (unsigned long long)entry.addr, entry.kid, entry.port, entry.write, entry.cause);
    direct_failures++;
  }

  memset(space, 0, sizeof(space));
  ime_rekey_share(space, 3, 300, 12);
  expect_word("ime_rekey_share", 0x194, 3u | 12u << 4 | 300u << 16);

  /* REKEY_STATUS already shows START refused with SAME_KID */
  memset(space, 0, sizeof(space));
  space[0x19C / 4] = 1u << 4 | 2u << 8;
  struct ime_rekey_reply reply = ime_rekey_start(space, 7, 7, 0x2F0001234ull, 900);
  const uint32_t start_words[][2] = {
    {0x180, 7}, {0x184, 7}, {0x188, 0xF0001234u}, {0x18C, 2}, {0x190, 900}, {0x198, 1}, {0x19C, 1u << 4 | 2u << 8},
  };
  expect_words("ime_rekey_start", start_words, 7);
  if (reply.refused != 1 || reply.code != 2) {
    printf("FAIL default hooks, ime_rekey_start returns REFUSED %u CODE %u, expected 1 and 2\n", reply.refused,
           reply.code);
    direct_failures++;
  }

  /* STOPPED with an error, 3 holes and PTR above 2^32 */
  memset(space, 0, sizeof(space));
  space[0x19C / 4] = 3u | 1u << 3 | 3u << 16;
  space[0x1A0 / 4] = 0x00000040u;
  space[0x1A4 / 4] = 1u;
  struct ime_rekey_end end = ime_rekey_wait(space);
  if (end.state != 3 || end.error != 1 || end.holes != 3 || end.ptr != 0x100000040ull) {
    printf("FAIL default hooks, ime_rekey_wait: state %u error %u holes %u ptr %#llx\n", end.state, end.error,
           end.holes, (unsigned long long)end.ptr);
    direct_failures++;
  }

  memset(space, 0, sizeof(space));
  reply = ime_rekey_release(space);
  expect_word("ime_rekey_release", 0x198, 1u << 3);
  if (reply.refused != 0 || reply.code != 0) {
    printf("FAIL default hooks, ime_rekey_release returns REFUSED %u CODE %u on a clear status\n", reply.refused,
           reply.code);
    direct_failures++;
  }

  if (direct_failures == 0) printf("PASS regs: default access hooks at byte offsets\n");
  return direct_failures;
}
