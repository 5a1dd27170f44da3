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

- Two AXI4 slave ports (512-bit data, key ID in AxUSER[8:0]) and one AXI4 master with ID remap.
- AES-XTS-128 and AES-XTS-256 per line, key ID 0 as bypass.
- APB4 registers and a C register header (`sw/ime_regs.h`) with the firmware sequences.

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

No figure has been measured yet.

## Known issues

See `doc/known_issues.rst`.
