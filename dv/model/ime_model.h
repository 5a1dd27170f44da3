#ifndef IME_MODEL_H
#define IME_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Line data and keys are packed vectors as svBitVecVal words, byte b on bits [8b+7:8b].
   Every check returns 0 when the outcome is allowed, else the number of faults it printed. */

/* CONTROL */

/* Engine reset: drops every request in flight, invalidates every key ID but 0, empties the error log */
void model_reset(void);
/* The controller model has forgotten every stored line */
void model_memory_clear(void);
/* Simulation cycle shown in messages */
void model_set_cycle(unsigned long long cycle);
/* Faults found so far */
int model_error_count(void);
/* End of test: every request answered, every controller read used, every popped log entry explained */
int model_final_check(void);

/* REGISTERS */

/* Accepted KEY_DATA write */
int model_key_data(int word, int value);
/* Accepted KEY_CMD write (OP, MODE 0 XTS-128 or 1 XTS-256, KID, INTEGRITY) */
int model_key_command(int op, int mode, int kid, int integrity);
/* Entropy word taken by the engine */
int model_entropy_word(const uint32_t *word);
/* KEY_STS read; the first read showing SWITCHED commits the new key */
int model_key_status(int value);
/* STATUS read; SCRUB_DONE or a KEY_STS read without BUSY shows that the scrub has ended */
int model_status(int value);
/* KEY_INFO read with the key ID that was written to its KID field */
int model_key_info(int kid, int value);
/* Accepted PORTn_ALLOW write */
void model_port_allow(int port, int kid_lo, int kid_hi);
/* Test has put an uncorrectable error into a key word of the key ID (side 0 read banks, 1 write banks) */
void model_key_fault(int kid, int side);
/* Same, for one bank (0 R-K2, 1 R-K1D, 2 W-K2, 3 W-K1, 4 R-MAC, 5 W-MAC); R-K2 alone fails no merge. Call it in
   the cycle of the flip, because a read is judged by whether its words went bad before its handshake or
   its controller read. */
void model_key_fault_bank(int kid, int bank);
/* Entry popped by ime_err_pop, ERR_INFO.REKEY clear */
int model_err_entry(unsigned long long addr, int kid, int port, int write, int cause);
/* Same, with the REKEY bit of ERR_INFO as read */
int model_err_entry_rekey(unsigned long long addr, int kid, int port, int write, int rekey, int cause);
/* Expected error log entries not popped yet */
int model_err_outstanding(void);
/* Test has made the controller send a response with no request outstanding */
void model_ds_stray(int write);
/* Register read value; zero is never a key word, and tests use random keys so a chance match stays unlikely */
int model_leak_check(int value);

/* UPSTREAM PORTS */

/* AR or AW handshake; returns a request number for messages */
int model_req_begin(int port, int write, int id, unsigned long long addr, int len, int size, int burst,
                    int kid);
/* W handshake */
int model_w_beat(int port, const uint32_t *data, unsigned long long strb, int last);
/* R handshake */
int model_r_check(int port, int id, const uint32_t *data, int resp, int last);
/* B handshake */
int model_b_check(int port, int id, int resp);

/* CONTROLLER */

/* Controller R handshake for downstream ID {kind, tag}, with the data, response and RUSER it returns */
int model_ds_read(int id, unsigned long long addr, const uint32_t *data, int resp, int ruser);
/* Controller takes a W beat with its WUSER and will answer resp; an error leaves the line unchanged */
int model_ds_write(int id, unsigned long long addr, const uint32_t *data, int resp, int wuser);
/* Controller B handshake */
int model_ds_b(int id);
/* Contents and RUSER of a line the controller never stored */
void model_initial_line(unsigned long long addr, uint32_t *data);
int model_initial_mac(unsigned long long addr);
/* The controller model replaced a stored line and its MAC on the test's command */
void model_ds_store(unsigned long long addr, const uint32_t *data, int mac);
/* MAC of a ciphertext line under the key ID's current key, 0 without integrity */
int model_line_mac(int kid, unsigned long long addr, const uint32_t *data);

/* RE-KEY JOB

   Events of one edge are passed in this order: job admissions, then the APB access that completes at the
   edge, then port handshakes and controller events as today, then job line ends. A register read may
   show the job as it was before the first event of its cycle or as it is after the events passed so far,
   so model_set_cycle must be called at every edge. The job's fetch and write reach the controller with
   kind 2 in the ID and are passed to model_ds_read, model_ds_write and model_ds_b like a merge's. The
   model tells them from a merge of the I/O port by their contents. */

/* Every APB write to an offset from 0x180 to 0x1BF, taken or not, with its PSTRB and PSLVERR. Acts on the
   re-key registers (a REKEY_CTRL command is taken or refused here) and checks PSLVERR. Other offsets are
   ignored, so every APB write may be passed. */
int model_csr_write(int addr, int data, int strb, int slverr);
/* Every APB read: checks VERSION and the re-key registers (PRDATA and PSLVERR), ignores other offsets.
   A REKEY_STATUS read settles whether a START that KEY_BUSY may have refused was taken. */
int model_csr_read(int addr, int value, int slverr);
/* The job admitted its line (line index, byte address bits [39:6]), in the cycle of the admission. Checks
   the state, PTR, CONTEXTS and the room in the hole list, and starts the line's in-flight wait. */
int model_rekey_admit(unsigned long long line);
/* The job line of the line ended: written 1 once its write has had the controller's B (OKAY or not),
   written 0 when it ended without a write. The model decides the cause of a failed line from the fetch
   and the key faults it knows, and expects the error log entry, the hole and the stop. */
int model_rekey_line_end(unsigned long long line, int written);
/* Call when REKEY_STATUS first reads DONE: every region line but the holes must hold DST's ciphertext of
   its last plaintext with DST's MAC, and no line outside the region may have been written by the job. */
int model_rekey_done_check(void);
/* Expected value of VERSION or a re-key register at a quiet point; returns the mask of known bits */
int model_rekey_expect(int addr, int *expected);
/* The job holds the key ID (from the START that was taken to the RELEASE) */
int model_rekey_holds(int kid);

/* READ-AFTER-WRITE FORWARDING

   A read line may return the plaintext of a full-line write of its line that was still in the engine at
   the read's handshake, when forwarding was enabled then or later, the read is served with the key state
   the write was written with, and the read's R-K2 word is good. No MAC is checked for such a line. A
   write that fails before it is issued gives no read its data. FWD_CTRL and PORTn_RD_FWD accesses are
   passed to model_csr_write and model_csr_read with every other register. */

/* Register faults of FWD_CTRL and PORTn_RD_FWD so far, counted apart from model_error_count */
int model_fwd_faults(void);
/* Reads of the port that the model counts as forwarded since the counter was cleared: low were
   forwarded for certain, high may have been; returns 0 when a clear raced open reads */
int model_fwd_bounds(int port, int *low, int *high);
/* A write of one of the lines is in the engine or waits for its data */
int model_forward_possible(unsigned long long line, int count);

/* REGISTER COUNTERS (ime_counters.c) */

/* Engine reset */
void count_reset(void);
/* AR or AW handshake, full_lines 1 when every beat is a whole line with all strobes set; returns a handle */
int count_request(int port, int write, unsigned long long addr, int len, int size, int burst, int kid,
                  int full_lines);
/* Last R beat or B of the request, with the error log entries the reference model expects from it */
void count_request_end(int handle, int entries);
/* Controller read answered with an error */
void count_ds_read_error(unsigned long long addr);
/* Error log entries the reference model expects with no request, STRAY */
void count_log_stray(int entries);
/* Entry popped; matched 0 when the reference model did not expect it yet */
void count_log_pop(int port, int cause, int matched);
/* Backdoor flip of key store bit (code word * 72 + bit) in a bank word of the key ID */
void count_key_flip(int bank, int kid, int bit);
/* Accepted register write, and register read */
void count_csr_write(int addr, int data);
void count_csr_read(int addr, int data);
/* A read before this one has shown that the scrub ended since the reset */
int count_scrub_seen(void);
/* Expected register value at a quiet point; returns the mask of known bits, and why others are not */
int count_expect(int addr, int *expected);
const char *count_reason(int addr);
/* Expected o_irq, -1 when unknown */
int count_irq_expect(void);
/* A line of the port failed its MAC check, as the reference model decided */
void count_mac_fail(int port);
/* The job admitted a line, reading key words of SRC and DST */
void count_rekey_line(int src, int dst);
/* The job reached DONE or STOPPED, which sets IRQ_STATUS.REKEY */
void count_rekey_end(void);

#ifdef __cplusplus
}
#endif

#endif
