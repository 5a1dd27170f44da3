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
/* Accepted KEY_CMD write (OP, MODE 0 XTS-128 or 1 XTS-256, KID) */
int model_key_command(int op, int mode, int kid);
/* Entropy word taken by the engine */
int model_entropy_word(const uint32_t *word);
/* KEY_STS read; the first read showing SWITCHED commits the new key */
int model_key_status(int value);
/* Accepted PORTn_ALLOW write */
void model_port_allow(int port, int kid_lo, int kid_hi);
/* Test has put an uncorrectable error into a key word of the key ID (side 0 read banks, 1 write banks) */
void model_key_fault(int kid, int side);
/* Entry popped by ime_err_pop */
int model_err_entry(unsigned long long addr, int kid, int port, int write, int cause);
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

/* Controller R handshake for downstream ID {kind, tag}, with the data and response it returns */
int model_ds_read(int id, unsigned long long addr, const uint32_t *data, int resp);
/* Controller takes a W beat and will answer resp; an error leaves the line unchanged */
int model_ds_write(int id, unsigned long long addr, const uint32_t *data, int resp);
/* Controller B handshake */
int model_ds_b(int id);
/* Contents of a line the controller never stored */
void model_initial_line(unsigned long long addr, uint32_t *data);

#ifdef __cplusplus
}
#endif

#endif
