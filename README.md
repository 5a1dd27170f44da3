# Guiro-IME

Guiro-IME is a multi-key inline memory encryption engine for one DDR5-6400 subchannel. It sits between a server SoC's last-level-cache memory port and the subchannel controller and encrypts every 64-byte line with AES-XTS-128 or AES-XTS-256 under one of 512 key IDs. Caches hold plaintext and DRAM holds only ciphertext. The RTL is SystemVerilog for one 425 MHz clock on ASAP7.

```
              coherent AXI4 (s0)          I/O AXI4 (s1)
                     |                          |
               +-----v-----+              +-----v-----+
               |  intake   |              |  intake   |   checks, line split, W join,
               +-----+-----+              +-----+-----+   per-ID R/B order
                     |      +------------+      |
                     +----->| regulator  |<-----+         weighted DRR, caps, quotas
                            +-----+------+
            +---------------------+----------------------+
            |                     |                      |
      +-----v------+      +-------v-------+      +-------v-------+
      |  tracker + |      | tweak engine  |      |   key store   |<-- key unit <-- entropy
      | hazard CAM |      | 2 AES pipes   |<-----| 4 SECDED banks|
      +-----+------+      +---+-------+---+      +---+-------+---+
            |                 |       |              |       |
            |          +------v--+  +-v-----------+  |       |
            |          |  read   |  |   write     |<-+       |
            |          |  lanes  |<-+---lanes     |          |
            |          | 4 x inv |  |  4 x enc    |          |
            |          +----^----+  +------+------+          |
            |               |              |                 |
      +-----v---------------+--------------v-----+           |
      |        downstream port (AXI4 master)     |      APB4 CSR block
      +-------------------+----------------------+
                          v
               subchannel controller
```

## Features

The list below says what the current RTL does. Features not built yet are in the known-issues list.

- Two AXI4 slave ports with 512-bit data and the key ID in AxUSER[8:0]. The coherent port takes whole lines. The I/O port takes INCR bursts of 64-byte beats up to 256 bytes at any alignment, splits them into lines and returns R and B in per-ID order.
- One AXI4 master with ID remap, accepting R and B out of order.
- AES-XTS-128 and AES-XTS-256 on every line with 512 key IDs, and key ID 0 as bypass. The tweak is the line index.
- Four encrypt lanes and four inverse lanes, each with an on-the-fly key schedule, and two tweak pipes, at one line per cycle.
- Tracker with 128 read, 96 write and 16 RMW tags, and a line-hazard CAM that keeps operations on one line in order.
- Share regulator with weighted deficit round-robin, per-port token buckets, tracker quotas and a read reserve.
- Key store with four SECDED-protected banks, scrub after reset, and key updates that take effect between two requests while other key IDs keep flowing.
- Key commands (program, random from the entropy port, zeroize) over APB4, an error log FIFO, interrupts, ECC and per-port counters, and a C register header (`sw/ime_regs.h`) with the firmware sequences.

## Using it

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | Yosys reads the whole design and fails on latches, loops, undriven or multiply driven nets |
| `make test` | builds every bench and runs every test list in `dv/tests/` |
| `make test TEST=name SEED=n` | runs one test with one seed |
| `make model` | runs the Murphi protocol models (needs the `rumur` package, outside CI) |

The CI command is `.ci/run`, which runs `make lint`, `make elab` and `make test`.

The specification is `doc/interface.rst`, the microarchitecture `doc/architecture.rst`, and the design review `doc/design_review.rst`.

## Measured results

All figures are from the simulation tests named in the table, run by `make test` (`make test TEST=name SEED=n` repeats one). The controller model runs at a fixed 60-cycle latency without backpressure for the throughput figures. A full `.ci/run` (lint, elab and 204 test runs) took about 24 minutes on 8 cores. No synthesis or layout has been run, so there is no clock, area or slack figure yet.

| Figure | Target | Measured | Test |
|---|---|---|---|
| Read throughput, one port, 64 key IDs mixing XTS-128 and XTS-256 | at least 0.95 line/cycle | 1.000 | `thru_read` |
| Write throughput, one port, same mix | at least 0.95 line/cycle | 1.000 | `thru_write` |
| Read and write throughput, both ports at 1:1 | at least 0.95 line/cycle | 1.000 and 1.000 | `thru_read_both`, `thru_write_both` |
| Added read latency, idle, XTS-128 / bypass / XTS-256 | at most 26 / 26 / 34 cycles | 24 / 24 / 32 | `latency_idle` |
| Added write latency, idle, XTS-128 / bypass / XTS-256 | at most 26 / 26 / 34 cycles | 25 / 25 / 33 | `latency_idle` |
| Worst deviation from share per 4,096-cycle window, 3:1 and 1:1 | within 5% | 0.51% and 0.15% | `fair_share` |
| Coherent read rate while the I/O master stalls RREADY at 3:1 | (design review) at least 0.9 line/cycle | 0.94 | `rready_stall_share` |
| Longest stall of another key ID during a key command | at most 4 cycles | 3 | `key_isolation` |
| Median coherent read latency with I/O RMW traffic | at most +25% | not measured, RMW not built | |
| Read lane latency, R beat to plaintext, XTS-128 / XTS-256 | | 22 / 30 cycles | `read_lanes_idle` |
| Write path, admission to ciphertext out, idle, XTS-128 / XTS-256 | | 23 / 31 cycles | `wl_idle` |

## Known issues

See `doc/known_issues.rst`. In short: the read-modify-write engine is not built, so partial-strobe lines on the I/O port fail with SLVERR; narrow I/O transfers are not supported; there is no synthesis, layout, coverage, formal or mutation run yet.
