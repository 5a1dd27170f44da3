#ifndef IME_REGS_H
#define IME_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */
#define IME_VERSION_OFS          0x000u
#define IME_STATUS_OFS           0x004u
#define IME_IRQ_STATUS_OFS       0x008u
#define IME_IRQ_ENABLE_OFS       0x00Cu
#define IME_KEY_CMD_OFS          0x010u
#define IME_KEY_STS_OFS          0x014u
#define IME_KEY_INFO_OFS         0x018u
#define IME_FWD_CTRL_OFS         0x01Cu
#define IME_CG_CTRL_OFS          0x020u
#define IME_KEY_DATA_OFS(w)      (0x040u + 4u * (uint32_t)(w))
#define IME_PORT_ALLOW_OFS(p)    (0x080u + 8u * (uint32_t)(p))
#define IME_PORT_SHARE_OFS(p)    (0x084u + 8u * (uint32_t)(p))
#define IME_ERR_STATUS_OFS       0x0C0u
#define IME_ERR_ADDR_LO_OFS      0x0C4u
#define IME_ERR_ADDR_HI_OFS      0x0C8u
#define IME_ERR_INFO_OFS         0x0CCu
#define IME_ERR_POP_OFS          0x0D0u
#define IME_ECC_CE_COUNT_OFS     0x100u
#define IME_ECC_UE_COUNT_OFS     0x104u
#define IME_PORT_RD_LINES_OFS(p)  (0x140u + 0x10u * (uint32_t)(p))
#define IME_PORT_WR_LINES_OFS(p)  (0x144u + 0x10u * (uint32_t)(p))
#define IME_PORT_ERR_LINES_OFS(p) (0x148u + 0x10u * (uint32_t)(p))
#define IME_PORT_MAC_FAIL_OFS(p)  (0x14Cu + 0x10u * (uint32_t)(p))
#define IME_PORT_RD_FWD_OFS(p)    (0x160u + 4u * (uint32_t)(p))
#define IME_REKEY_SRC_OFS        0x180u
#define IME_REKEY_DST_OFS        0x184u
#define IME_REKEY_BASE_LO_OFS    0x188u
#define IME_REKEY_BASE_HI_OFS    0x18Cu
#define IME_REKEY_LINES_OFS      0x190u
#define IME_REKEY_SHARE_OFS      0x194u
#define IME_REKEY_CTRL_OFS       0x198u
#define IME_REKEY_STATUS_OFS     0x19Cu
#define IME_REKEY_PTR_LO_OFS     0x1A0u
#define IME_REKEY_PTR_HI_OFS     0x1A4u
#define IME_REKEY_FAIL_LO_OFS    0x1A8u
#define IME_REKEY_FAIL_HI_OFS    0x1ACu
#define IME_REKEY_HOLE_IDX_OFS   0x1B0u
#define IME_REKEY_HOLE_LO_OFS    0x1B4u
#define IME_REKEY_HOLE_HI_OFS    0x1B8u
#define IME_REKEY_WRITTEN_OFS    0x1BCu

#define IME_VERSION_VALUE 0x00010400u
#define IME_KEY_DATA_WORDS 16u
#define IME_NUM_PORTS 2u
#define IME_ERR_LOG_DEPTH 16u

/* STATUS */
#define IME_STATUS_SCRUB_DONE (1u << 0)
#define IME_STATUS_KEY_BUSY   (1u << 1)

/* IRQ_STATUS AND IRQ_ENABLE */
#define IME_IRQ_ERR_LOG  (1u << 0)
#define IME_IRQ_KEY_DONE (1u << 1)
#define IME_IRQ_ECC_CE   (1u << 2)
#define IME_IRQ_ECC_UE   (1u << 3)
#define IME_IRQ_ERR_OVF  (1u << 4)
#define IME_IRQ_REKEY    (1u << 5)
#define IME_IRQ_ALL      0x3Fu

/* KEY_CMD */
#define IME_KEY_CMD_OP_SHIFT   0
#define IME_KEY_CMD_OP_MASK    (0x3u << IME_KEY_CMD_OP_SHIFT)
#define IME_KEY_CMD_MODE_SHIFT 4
#define IME_KEY_CMD_MODE_MASK  (0x1u << IME_KEY_CMD_MODE_SHIFT)
#define IME_KEY_CMD_INTEGRITY_SHIFT 5
#define IME_KEY_CMD_INTEGRITY_MASK  (0x1u << IME_KEY_CMD_INTEGRITY_SHIFT)
#define IME_KEY_CMD_KID_SHIFT  16
#define IME_KEY_CMD_KID_MASK   (0x1FFu << IME_KEY_CMD_KID_SHIFT)

#define IME_KEY_OP_NONE    0u
#define IME_KEY_OP_PROGRAM 1u
#define IME_KEY_OP_RANDOM  2u
#define IME_KEY_OP_ZEROIZE 3u

#define IME_MODE_XTS128 0u
#define IME_MODE_XTS256 1u

#define IME_INTEGRITY_OFF 0u
#define IME_INTEGRITY_ON  1u

/* KEY_STS */
#define IME_KEY_STS_BUSY       (1u << 0)
#define IME_KEY_STS_SWITCHED   (1u << 1)
#define IME_KEY_STS_DONE       (1u << 2)
#define IME_KEY_STS_ERROR      (1u << 3)
#define IME_KEY_STS_CODE_SHIFT 4
#define IME_KEY_STS_CODE_MASK  (0xFu << IME_KEY_STS_CODE_SHIFT)
#define IME_KEY_STS_KID_SHIFT  16
#define IME_KEY_STS_KID_MASK   (0x1FFu << IME_KEY_STS_KID_SHIFT)

#define IME_KEY_ERR_NONE          0u
#define IME_KEY_ERR_K1_EQ_K2      1u
#define IME_KEY_ERR_WORDS_MISSING 2u
#define IME_KEY_ERR_CANCELLED     3u
#define IME_KEY_ERR_REKEY_HELD    4u

/* KEY_INFO */
#define IME_KEY_INFO_VALID      (1u << 0)
#define IME_KEY_INFO_MODE       (1u << 4)
#define IME_KEY_INFO_INTEGRITY  (1u << 5)
#define IME_KEY_INFO_KID_SHIFT  16
#define IME_KEY_INFO_KID_MASK   (0x1FFu << IME_KEY_INFO_KID_SHIFT)

/* FWD_CTRL */
#define IME_FWD_CTRL_ENABLE (1u << 0)

/* CG_CTRL */
#define IME_CG_CTRL_ENABLE (1u << 0)

/* PORTn_ALLOW */
#define IME_ALLOW_KID_LO_SHIFT 0
#define IME_ALLOW_KID_LO_MASK  (0x1FFu << IME_ALLOW_KID_LO_SHIFT)
#define IME_ALLOW_KID_HI_SHIFT 16
#define IME_ALLOW_KID_HI_MASK  (0x1FFu << IME_ALLOW_KID_HI_SHIFT)

/* PORTn_SHARE */
#define IME_SHARE_WEIGHT_SHIFT 0
#define IME_SHARE_WEIGHT_MASK  (0xFu << IME_SHARE_WEIGHT_SHIFT)
#define IME_SHARE_CAP_SHIFT    16
#define IME_SHARE_CAP_MASK     (0x1FFFu << IME_SHARE_CAP_SHIFT)
#define IME_SHARE_CAP_NONE     4096u

/* ERR_STATUS */
#define IME_ERR_STATUS_COUNT_SHIFT 0
#define IME_ERR_STATUS_COUNT_MASK  (0x1Fu << IME_ERR_STATUS_COUNT_SHIFT)
#define IME_ERR_STATUS_OVERFLOW_SHIFT 8
#define IME_ERR_STATUS_OVERFLOW_MASK  (0xFFu << IME_ERR_STATUS_OVERFLOW_SHIFT)

/* ERR_ADDR_HI */
#define IME_ERR_ADDR_HI_MASK 0xFFu

/* ERR_INFO */
#define IME_ERR_INFO_KID_SHIFT   0
#define IME_ERR_INFO_KID_MASK    (0x1FFu << IME_ERR_INFO_KID_SHIFT)
#define IME_ERR_INFO_PORT        (1u << 12)
#define IME_ERR_INFO_WRITE       (1u << 13)
#define IME_ERR_INFO_REKEY       (1u << 14)
#define IME_ERR_INFO_CAUSE_SHIFT 16
#define IME_ERR_INFO_CAUSE_MASK  (0xFu << IME_ERR_INFO_CAUSE_SHIFT)
#define IME_ERR_INFO_VALID       (1u << 31)

#define IME_CAUSE_NONE        0u
#define IME_CAUSE_KID_INVALID 1u
#define IME_CAUSE_KID_RANGE   2u
#define IME_CAUSE_KEY_UE      3u
#define IME_CAUSE_DS_RD       4u
#define IME_CAUSE_DS_WR       5u
#define IME_CAUSE_RMW_FETCH   6u
#define IME_CAUSE_UNSUPPORTED 7u
#define IME_CAUSE_STRAY       8u
#define IME_CAUSE_MAC         9u

/* REKEY_SRC AND REKEY_DST */
#define IME_REKEY_KID_SHIFT 0
#define IME_REKEY_KID_MASK  (0x1FFu << IME_REKEY_KID_SHIFT)

/* LINE INDEX BITS [33:32] IN REKEY_BASE_HI, REKEY_FAIL_HI AND REKEY_HOLE_HI */
#define IME_REKEY_LINE_HI_MASK 0x3u

/* PTR BITS [34:32] IN REKEY_PTR_HI, PTR READS 2^34 AT DONE FOR A REGION ENDING AT THE TOP */
#define IME_REKEY_PTR_HI_MASK 0x7u

/* REKEY_SHARE */
#define IME_REKEY_SHARE_WEIGHT_SHIFT   0
#define IME_REKEY_SHARE_WEIGHT_MASK    (0xFu << IME_REKEY_SHARE_WEIGHT_SHIFT)
#define IME_REKEY_SHARE_CONTEXTS_SHIFT 4
#define IME_REKEY_SHARE_CONTEXTS_MASK  (0x1Fu << IME_REKEY_SHARE_CONTEXTS_SHIFT)
#define IME_REKEY_SHARE_CAP_SHIFT      16
#define IME_REKEY_SHARE_CAP_MASK       (0x1FFFu << IME_REKEY_SHARE_CAP_SHIFT)
#define IME_REKEY_CONTEXTS_MAX         16u

/* REKEY_CTRL */
#define IME_REKEY_CTRL_START   (1u << 0)
#define IME_REKEY_CTRL_STOP    (1u << 1)
#define IME_REKEY_CTRL_RESUME  (1u << 2)
#define IME_REKEY_CTRL_RELEASE (1u << 3)

/* REKEY_STATUS */
#define IME_REKEY_STATUS_STATE_SHIFT 0
#define IME_REKEY_STATUS_STATE_MASK  (0x3u << IME_REKEY_STATUS_STATE_SHIFT)
#define IME_REKEY_STATUS_STOPPING    (1u << 2)
#define IME_REKEY_STATUS_ERROR       (1u << 3)
#define IME_REKEY_STATUS_REFUSED     (1u << 4)
#define IME_REKEY_STATUS_CODE_SHIFT  8
#define IME_REKEY_STATUS_CODE_MASK   (0xFu << IME_REKEY_STATUS_CODE_SHIFT)
#define IME_REKEY_STATUS_HOLES_SHIFT 16
#define IME_REKEY_STATUS_HOLES_MASK  (0x1Fu << IME_REKEY_STATUS_HOLES_SHIFT)

#define IME_REKEY_IDLE    0u
#define IME_REKEY_RUNNING 1u
#define IME_REKEY_DONE    2u
#define IME_REKEY_STOPPED 3u

#define IME_REKEY_ERR_NONE        0u
#define IME_REKEY_ERR_NOT_IDLE    1u
#define IME_REKEY_ERR_SAME_KID    2u
#define IME_REKEY_ERR_KID_INVALID 3u
#define IME_REKEY_ERR_NO_LINES    4u
#define IME_REKEY_ERR_PAST_TOP    5u
#define IME_REKEY_ERR_KEY_BUSY    6u
#define IME_REKEY_ERR_HOLES_FULL  7u
#define IME_REKEY_ERR_BAD_STATE   8u
#define IME_REKEY_ERR_BAD_CMD     9u

/* REKEY_HOLE_IDX AND REKEY_HOLE_HI */
#define IME_REKEY_HOLE_IDX_MASK 0xFu
#define IME_REKEY_HOLE_HI_VALID (1u << 31)
#define IME_REKEY_HOLES         16u

/* ACCESS HOOKS */
/* A testbench or driver may define both hooks before including this header. */
#ifndef IME_READ32
#define IME_READ32(base, ofs) \
  (*(volatile uint32_t *)((volatile uint8_t *)(base) + (ofs)))
#endif

#ifndef IME_WRITE32
#define IME_WRITE32(base, ofs, value) \
  (*(volatile uint32_t *)((volatile uint8_t *)(base) + (ofs)) = (uint32_t)(value))
#endif

/* KEY ID FLAGS */
struct ime_key_flags {
  uint32_t valid;
  uint32_t mode;
  uint32_t integrity;
};

/* ERROR LOG ENTRY */
struct ime_err {
  uint64_t addr;
  uint32_t kid;
  uint32_t port;
  uint32_t write;
  uint32_t cause;
};

/* OUTCOME OF A REKEY_CTRL WRITE */
struct ime_rekey_reply {
  uint32_t refused;
  uint32_t code;
};

/* END OF A RE-KEY RUN */
struct ime_rekey_end {
  uint32_t state;
  uint32_t error;
  uint32_t holes;
  uint64_t ptr;
};

/* KEY SEQUENCE RESULTS */
/* Kept above the 4-bit KEY_STS CODE to avoid a clash with a command's code */
#define IME_KEY_RESULT_BAD_KID 0x10u  /* key ID 0 or above 511, nothing written */
#define IME_KEY_RESULT_BUSY    0x11u  /* an earlier command still ran, nothing written */
#define IME_KEY_RESULT_REFUSED 0x12u  /* KEY_CMD write not taken */
#define IME_KEY_RESULT_TIMEOUT 0x13u  /* command taken and still running */

/* KEY_STS reads per poll. A driver may set its own bound before including this header. */
#ifndef IME_KEY_POLL_LIMIT
#define IME_KEY_POLL_LIMIT 1000000u
#endif

/* FIRMWARE SEQUENCES */
static inline uint32_t ime_key_cmd_word(uint32_t op, uint32_t kid, uint32_t mode,
                                        uint32_t integrity)
{
  return ((op << IME_KEY_CMD_OP_SHIFT) & IME_KEY_CMD_OP_MASK)
      | ((mode << IME_KEY_CMD_MODE_SHIFT) & IME_KEY_CMD_MODE_MASK)
      | ((integrity << IME_KEY_CMD_INTEGRITY_SHIFT) & IME_KEY_CMD_INTEGRITY_MASK)
      | ((kid << IME_KEY_CMD_KID_SHIFT) & IME_KEY_CMD_KID_MASK);
}

/* Returns 1 once KEY_STS shows no command running, 0 at the poll bound */
static inline int ime_key_idle(volatile void *base)
{
  uint32_t polls;

  for (polls = 0u; polls < IME_KEY_POLL_LIMIT; polls++) {
    if ((IME_READ32(base, IME_KEY_STS_OFS) & IME_KEY_STS_BUSY) == 0u) {
      return 1;
    }
  }
  return 0;
}

/* A KEY_CMD or KEY_DATA write during a command gets PSLVERR, which the write hook cannot
   report, so every sequence waits for an idle unit first. KEY_DONE is then cleared and read
   back at the end to tell a taken command from a refused write. An interrupt handler must
   leave KEY_DONE alone while a sequence runs. */
static inline uint32_t ime_key_begin(volatile void *base, uint32_t kid)
{
  if (kid == 0u || kid > (IME_KEY_CMD_KID_MASK >> IME_KEY_CMD_KID_SHIFT)) {
    return IME_KEY_RESULT_BAD_KID;
  }
  if (!ime_key_idle(base)) {
    return IME_KEY_RESULT_BUSY;
  }
  IME_WRITE32(base, IME_IRQ_STATUS_OFS, IME_IRQ_KEY_DONE);
  return IME_KEY_ERR_NONE;
}

static inline uint32_t ime_key_end(volatile void *base, uint32_t kid)
{
  uint32_t sts = 0u;
  uint32_t polls;
  int seen_busy = 0;

  for (polls = 0u; polls < IME_KEY_POLL_LIMIT; polls++) {
    sts = IME_READ32(base, IME_KEY_STS_OFS);
    if ((sts & IME_KEY_STS_BUSY) == 0u) {
      break;
    }
    seen_busy = 1;
  }
  if (polls == IME_KEY_POLL_LIMIT) {
    return IME_KEY_RESULT_TIMEOUT;
  }

  /* A refused write leaves KEY_STS on the previous command, which may show the same key ID
     and outcome. Only KEY_DONE tells them apart when no BUSY was seen. It rises the cycle
     after BUSY falls, so it is read after KEY_STS. */
  if (!seen_busy && (IME_READ32(base, IME_IRQ_STATUS_OFS) & IME_IRQ_KEY_DONE) == 0u) {
    return IME_KEY_RESULT_REFUSED;
  }
  if (((sts & IME_KEY_STS_KID_MASK) >> IME_KEY_STS_KID_SHIFT) != kid) {
    return IME_KEY_RESULT_REFUSED;
  }

  if ((sts & IME_KEY_STS_ERROR) == 0u) {
    return IME_KEY_ERR_NONE;
  }
  return (sts & IME_KEY_STS_CODE_MASK) >> IME_KEY_STS_CODE_SHIFT;
}

/* k1 and k2 hold 4 words for XTS-128 or 8 for XTS-256, key byte 4w on bits [7:0] of word w. */
static inline uint32_t ime_key_program(volatile void *base, uint32_t kid, uint32_t mode,
                                       const uint32_t *k1, const uint32_t *k2,
                                       uint32_t integrity)
{
  uint32_t words = (mode == IME_MODE_XTS256) ? 8u : 4u;
  uint32_t result = ime_key_begin(base, kid);
  uint32_t w;

  if (result != IME_KEY_ERR_NONE) {
    return result;
  }

  for (w = 0u; w < words; w++) {
    IME_WRITE32(base, IME_KEY_DATA_OFS(w), k1[w]);
    IME_WRITE32(base, IME_KEY_DATA_OFS(8u + w), k2[w]);
  }
  IME_WRITE32(base, IME_KEY_CMD_OFS,
              ime_key_cmd_word(IME_KEY_OP_PROGRAM, kid, mode, integrity));
  return ime_key_end(base, kid);
}

static inline uint32_t ime_key_random(volatile void *base, uint32_t kid, uint32_t mode,
                                      uint32_t integrity)
{
  uint32_t result = ime_key_begin(base, kid);

  if (result != IME_KEY_ERR_NONE) {
    return result;
  }

  IME_WRITE32(base, IME_KEY_CMD_OFS,
              ime_key_cmd_word(IME_KEY_OP_RANDOM, kid, mode, integrity));
  return ime_key_end(base, kid);
}

/* Waits for a running command like the other sequences, so it does not cancel a RANDOM that
   waits for entropy. Cancelling one takes a plain KEY_CMD write. */
static inline uint32_t ime_key_zeroize(volatile void *base, uint32_t kid)
{
  uint32_t result = ime_key_begin(base, kid);

  if (result != IME_KEY_ERR_NONE) {
    return result;
  }

  IME_WRITE32(base, IME_KEY_CMD_OFS, ime_key_cmd_word(IME_KEY_OP_ZEROIZE, kid, 0u, 0u));
  return ime_key_end(base, kid);
}

static inline struct ime_key_flags ime_key_info(volatile void *base, uint32_t kid)
{
  struct ime_key_flags flags;
  uint32_t info;

  IME_WRITE32(base, IME_KEY_INFO_OFS, (kid << IME_KEY_INFO_KID_SHIFT) & IME_KEY_INFO_KID_MASK);
  info = IME_READ32(base, IME_KEY_INFO_OFS);
  flags.valid = ((info & IME_KEY_INFO_VALID) != 0u) ? 1u : 0u;
  flags.mode = ((info & IME_KEY_INFO_MODE) != 0u) ? IME_MODE_XTS256 : IME_MODE_XTS128;
  flags.integrity = ((info & IME_KEY_INFO_INTEGRITY) != 0u) ? 1u : 0u;
  return flags;
}

static inline void ime_port_allow(volatile void *base, uint32_t port, uint32_t kid_lo,
                                  uint32_t kid_hi)
{
  IME_WRITE32(base, IME_PORT_ALLOW_OFS(port),
              ((kid_lo << IME_ALLOW_KID_LO_SHIFT) & IME_ALLOW_KID_LO_MASK)
                  | ((kid_hi << IME_ALLOW_KID_HI_SHIFT) & IME_ALLOW_KID_HI_MASK));
}

/* A weight of 0 is stored as 1, and a cap above 4096 as 4096 (no cap). */
static inline void ime_port_share(volatile void *base, uint32_t port, uint32_t weight,
                                  uint32_t cap_lines_per_4k)
{
  /* Clamp here, because the 13-bit field would wrap a cap above 8191. */
  if (cap_lines_per_4k > IME_SHARE_CAP_NONE) {
    cap_lines_per_4k = IME_SHARE_CAP_NONE;
  }
  IME_WRITE32(base, IME_PORT_SHARE_OFS(port),
              ((weight << IME_SHARE_WEIGHT_SHIFT) & IME_SHARE_WEIGHT_MASK)
                  | ((cap_lines_per_4k << IME_SHARE_CAP_SHIFT) & IME_SHARE_CAP_MASK));
}

/* Returns 1 and fills *err when the log held an entry, 0 when it was empty. */
static inline int ime_err_pop(volatile void *base, struct ime_err *err)
{
  uint32_t info = IME_READ32(base, IME_ERR_INFO_OFS);
  uint32_t lo;
  uint32_t hi;

  if ((info & IME_ERR_INFO_VALID) == 0u) {
    return 0;
  }
  lo = IME_READ32(base, IME_ERR_ADDR_LO_OFS);
  hi = IME_READ32(base, IME_ERR_ADDR_HI_OFS);
  err->addr = ((uint64_t)(hi & IME_ERR_ADDR_HI_MASK) << 32) | lo;
  err->kid = (info & IME_ERR_INFO_KID_MASK) >> IME_ERR_INFO_KID_SHIFT;
  err->port = ((info & IME_ERR_INFO_PORT) != 0u) ? 1u : 0u;
  err->write = ((info & IME_ERR_INFO_WRITE) != 0u) ? 1u : 0u;
  err->cause = (info & IME_ERR_INFO_CAUSE_MASK) >> IME_ERR_INFO_CAUSE_SHIFT;
  IME_WRITE32(base, IME_ERR_POP_OFS, 1u);
  return 1;
}

/* A weight of 0 is stored as 1, CONTEXTS 0 as 1 and above 16 as 16, a cap above 4096 as 4096. */
static inline void ime_rekey_share(volatile void *base, uint32_t weight, uint32_t cap_lines_per_4k,
                                   uint32_t contexts)
{
  /* Clamp here, because the 13-bit and 5-bit fields would wrap a larger value. */
  if (cap_lines_per_4k > IME_SHARE_CAP_NONE) {
    cap_lines_per_4k = IME_SHARE_CAP_NONE;
  }
  if (contexts > IME_REKEY_CONTEXTS_MAX) {
    contexts = IME_REKEY_CONTEXTS_MAX;
  }
  IME_WRITE32(base, IME_REKEY_SHARE_OFS,
              ((weight << IME_REKEY_SHARE_WEIGHT_SHIFT) & IME_REKEY_SHARE_WEIGHT_MASK)
                  | ((contexts << IME_REKEY_SHARE_CONTEXTS_SHIFT) & IME_REKEY_SHARE_CONTEXTS_MASK)
                  | ((cap_lines_per_4k << IME_REKEY_SHARE_CAP_SHIFT) & IME_REKEY_SHARE_CAP_MASK));
}

/* One REKEY_CTRL command and its outcome, which REKEY_STATUS shows from the next cycle */
static inline struct ime_rekey_reply ime_rekey_ctrl(volatile void *base, uint32_t command)
{
  struct ime_rekey_reply reply;
  uint32_t status;

  IME_WRITE32(base, IME_REKEY_CTRL_OFS, command);
  status = IME_READ32(base, IME_REKEY_STATUS_OFS);
  reply.refused = ((status & IME_REKEY_STATUS_REFUSED) != 0u) ? 1u : 0u;
  reply.code = (status & IME_REKEY_STATUS_CODE_MASK) >> IME_REKEY_STATUS_CODE_SHIFT;
  return reply;
}

/* base_line is a line index, byte address bits [39:6]. */
static inline struct ime_rekey_reply ime_rekey_start(volatile void *base, uint32_t src,
                                                     uint32_t dst, uint64_t base_line,
                                                     uint32_t lines)
{
  IME_WRITE32(base, IME_REKEY_SRC_OFS, (src << IME_REKEY_KID_SHIFT) & IME_REKEY_KID_MASK);
  IME_WRITE32(base, IME_REKEY_DST_OFS, (dst << IME_REKEY_KID_SHIFT) & IME_REKEY_KID_MASK);
  IME_WRITE32(base, IME_REKEY_BASE_LO_OFS, (uint32_t)base_line);
  IME_WRITE32(base, IME_REKEY_BASE_HI_OFS, (uint32_t)(base_line >> 32) & IME_REKEY_LINE_HI_MASK);
  IME_WRITE32(base, IME_REKEY_LINES_OFS, lines);
  return ime_rekey_ctrl(base, IME_REKEY_CTRL_START);
}

static inline struct ime_rekey_end ime_rekey_wait(volatile void *base)
{
  struct ime_rekey_end end;
  uint32_t status;
  uint32_t lo;
  uint32_t hi;

  do {
    status = IME_READ32(base, IME_REKEY_STATUS_OFS);
    end.state = (status & IME_REKEY_STATUS_STATE_MASK) >> IME_REKEY_STATUS_STATE_SHIFT;
  } while (end.state != IME_REKEY_DONE && end.state != IME_REKEY_STOPPED);

  lo = IME_READ32(base, IME_REKEY_PTR_LO_OFS);
  hi = IME_READ32(base, IME_REKEY_PTR_HI_OFS);
  end.error = ((status & IME_REKEY_STATUS_ERROR) != 0u) ? 1u : 0u;
  end.holes = (status & IME_REKEY_STATUS_HOLES_MASK) >> IME_REKEY_STATUS_HOLES_SHIFT;
  end.ptr = ((uint64_t)(hi & IME_REKEY_PTR_HI_MASK) << 32) | lo;
  return end;
}

static inline struct ime_rekey_reply ime_rekey_stop(volatile void *base)
{
  return ime_rekey_ctrl(base, IME_REKEY_CTRL_STOP);
}

static inline struct ime_rekey_reply ime_rekey_resume(volatile void *base)
{
  return ime_rekey_ctrl(base, IME_REKEY_CTRL_RESUME);
}

static inline struct ime_rekey_reply ime_rekey_release(volatile void *base)
{
  return ime_rekey_ctrl(base, IME_REKEY_CTRL_RELEASE);
}

#endif
