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
            |          +--+-^----+  +--^---+------+          |
            |             |  \        |   |                 |
            |             |  +v-------+-+ |                 |
            |             |  | RMW      | |                 |
            |             |  | engine   | |                 |
            |             |  +----------+ |                 |
            |             |                |                 |
      +-----v---------------+--------------v-----+           |
      |        downstream port (AXI4 master)     |      APB4 CSR block
      +-------------------+----------------------+
                          v
               subchannel controller
```

## Features

The list below says what the current RTL does. Features not built yet are in the known-issues list.

- Two AXI4 slave ports with 512-bit data and the key ID in AxUSER[8:0]. The coherent port takes whole lines. The I/O port takes INCR bursts of any beat size up to 256 bytes of beats at any alignment, with any WSTRB, joins the beats of each line, and returns R and B in per-ID order.
- Read-modify-write for partial lines on the I/O port: 16 contexts that fetch, decrypt, merge and re-encrypt in parallel while the line is held in the hazard CAM. A failed fetch or a bad key word writes nothing.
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
| `make synth` | synthesizes each unit to ASAP7, then links the unit netlists under the top, and times each unit and the top with OpenSTA at the slow corner (outside CI) |
| `make synth UNITS="name ... top"` | runs only the named rows of `syn/units.txt`, and `top` links the unit netlists already built under the top and times them in one OpenSTA run |
| `make pnr` | lays out the small units with the OpenROAD flow and prints their figures (outside CI, `PNR_UNITS=...` picks units) |
| `make gls` | runs the regulator and key unit tests on their gates in Icarus Verilog (outside CI) |
| `make mutants` | applies each row of `dv/mutants/mutants.tsv` to a copy of the RTL and runs its unit test |
| `make model` | runs the Murphi protocol models (needs the `rumur` package, outside CI) |

The CI command is `.ci/run`, which runs `make lint`, `make elab`, `make test` and `make mutants`. The rows of `dv/mutants/mutants.tsv` are deliberate test bugs, applied only to copies of the RTL to measure the testbenches.

The specification is `doc/interface.rst`, the microarchitecture `doc/architecture.rst`, and the design review `doc/design_review.rst`.

## Measured results

### Simulation

The figures below are from the tests named in the table, run by `make test` (`make test TEST=name SEED=n` repeats one), on seed 1 unless a range is given. The controller model runs at a fixed 60-cycle latency without backpressure for the throughput figures. A full `.ci/run` on 8 cores took 18 min 12 s. Lint, elab and the 251 test runs took about 10 minutes of it and the 30 mutants about 8. The run used about 120 CPU minutes, so a 2-core machine needs at least an hour, but the 2-core time has not been measured.

| Figure | Target | Measured | Test |
|---|---|---|---|
| Read throughput, one port, 64 key IDs mixing XTS-128 and XTS-256 | at least 0.95 line/cycle | 1.000 | `thru_read` |
| Write throughput, one port, same mix | at least 0.95 line/cycle | 1.000 | `thru_write` |
| Read and write throughput, both ports at 1:1 | at least 0.95 line/cycle | 1.000 and 1.000 | `thru_read_both`, `thru_write_both` |
| Added read latency, idle, XTS-128 / bypass / XTS-256 | at most 26 / 26 / 34 cycles | 24 / 24 / 32 | `latency_idle` |
| Added write latency, idle, XTS-128 / bypass / XTS-256 | at most 26 / 26 / 34 cycles | 25 / 25 / 33 | `latency_idle` |
| Worst deviation from share per 4,096-cycle window, 3:1 and 1:1 | within 5% | 0.51% and 0.15% | `fair_share` |
| Median coherent read latency (AR to last R), I/O port idle and running pure RMW | rise of at most 25% | 99 and 99 cycles, +0.0% | `rmw_share_latency` |
| Longest stall of another key ID during a key command, seeds 1 and 2 | at most 4 cycles | 2 and 3 | `key_isolation` |
| Port 0 lines per 4,096-cycle window at CAP 3,500, weight 3, both ports saturated | at most 3,500, at least 3,484 | 3,499 to 3,501 (fails, see known issues) | `port_cap` |
| Coherent read rate while the I/O master stalls RREADY at 3:1 | (design review) at least 0.9 line/cycle | 0.94 | `rready_stall_share` |
| RMWs in flight under a pure RMW stream, and its line rate | 16 contexts | 16, 0.086 line/cycle | `rmw_occupancy` |

### Synthesis

`make synth` synthesizes each unit on its own at full size with Yosys (`read_slang`) onto the ASAP7 RVT cells and the platform's RAM macros, and times it with OpenSTA at the slow corner against one 2,353 ps clock (425 MHz), with 30% of the period as input and output delay on every port. The whole top has not been synthesized in one run. The figures below are from that target on the RTL of this release. There is no placement, so wires and buffering of high-fanout nets are not in them.

| Unit | Cells | Area (um2) | Worst setup slack (ps) |
|---|---|---|---|
| `ime_intake` (coherent) | 97,115 | 14,165 | +185.9 |
| `ime_intake` (I/O) | 97,866 | 14,215 | +69.8 |
| `ime_regulator` | 4,476 | 514 | +292.4 |
| `ime_tracker` with the hazard CAM | 260,059 | 35,682 | -274.5 |
| `ime_key_store` (16 RAM macros) | 42,210 | 30,397 | +294.5 |
| `ime_key_unit` | 6,872 | 913 | +729.9 |
| `ime_tweak_engine` | 142,101 | 20,195 | +252.0 |
| `ime_write_lanes` (10 register files) | 317,425 | 47,740 | -179.5 |
| `ime_read_lanes` (11 register files) | 305,097 | 48,673 | +316.8 |
| `ime_rmw_engine` | 66,721 | 9,928 | +1152.2 |
| `ime_ds_port` | 11,199 | 1,693 | +578.3 |
| `ime_csr` | 11,279 | 1,408 | +390.0 |

The two negative figures are listed in the known issues. In the tracker every one of the ten worst paths runs from the completion pick into the write tag pool or the release counts. In the write lanes they run from the tweak pipe's early-launch tag input to the W-K1 lookup outputs, a path that crosses the unit with the port delays on both ends.

### Layout

`make pnr` takes the small units through the OpenROAD flow on ASAP7, one at a time on three threads, from Yosys (`read_slang`, RAM macros as in `make synth`) to detailed route. Each unit has its own `pnr/<unit>/config.mk`. All units share one SDC with the clock and port delays of `make synth`, and for hold every input also has a minimum delay of 30 ps (the fastest clock-to-Q of an ASAP7 flop at the fast corner) and every output a minimum delay of 0. Setup is timed at the slow corner (WC, 0.63 V, 100 C) and hold at the fast corner (BC, 0.77 V, 25 C). `pnr/report.py` prints the figures from the flow's reports and fails on a missing report, a failed flow step, negative slack or any DRC.

No unit finished detailed route on this release, so the table has no routed figure yet. The machine was shared by many other jobs at the time (load average 20 to 50 on 8 cores, memory nearly full). The first key unit run, at 40% utilisation, was killed for memory after 48 minutes of detailed route with 3,616 violations left. The second run, with the die widened for the unit's 985 ports, gave the figures below after global route and was still in detailed route when this was written. The other four units have their configurations in `pnr/` but have not been run.

| Unit | Stage reached | Instances | Core area (um2) | Util | Setup slack (ps) | Hold slack (ps) | Wire (um) | Time to global route | Peak memory |
|---|---|---|---|---|---|---|---|---|---|
| `ime_key_unit` | global route | 9,584 | 4,315 | 26.9% | +527.2 | +3.8 | 75,119 (global) | 24 min | 3.8 GB (route, first run) |
| `ime_csr` | not run | | | | | | | | |
| `ime_ds_port` | not run | | | | | | | | |
| `ime_key_store` | not run | | | | | | | | |
| `ime_regulator` | not run | | | | | | | | |

After global route the flow reports one setup and one hold figure, each the worst over both corners, so the slacks above are not yet split into WC setup and BC hold. `pnr/report.py` gives that split, with TNS and the DRC count, once a unit finishes.

The units below are beyond the layout budget of this machine, which routes about 30,000 cells an hour, so their timing rests on `make synth`.

| Unit | Cells in `make synth` |
|---|---|
| `ime_write_lanes` | 317,425 |
| `ime_read_lanes` | 305,097 |
| `ime_tracker` with the hazard CAM | 260,059 |
| `ime_tweak_engine` | 142,101 |
| `ime_intake` (I/O) | 97,866 |
| `ime_intake` (coherent) | 97,115 |
| `ime_rmw_engine` | 66,721 |
| `ime_top` | over 1,362,000 (the sum of the units) |

### Gate-level simulation

`make gls` runs the gates of `ime_regulator` and `ime_key_unit` in Icarus Verilog with the ASAP7 RVT cell models, in which every flop starts at X. It takes the routed netlist of `make pnr` where there is one and the netlist of `make synth` otherwise.

- The regulator bench runs closed-loop on the gates, on the first seed of each test. A second top module checks that the grants and admission controls are known in every cycle after reset. The same bench on the RTL must print the same lines. The RTL goes through Yosys `proc` first, because Icarus cannot parse the RTL's concurrent assertions.
- The key unit tests are in the key store bench, which uses DPI and queues of structs that Icarus does not support. That bench runs on the RTL in Verilator and records the key unit ports every cycle (`gls_ku_capture`), and the gates replay the inputs in Icarus (`gls_ku_replay`). Control outputs must be known from the first reset edge, the switch words must be known while `o_sw_req` is asserted, and every known output bit must match the RTL. The bench's checks on the staging registers (`kd_r`, `exp_dec_key`) look inside the RTL and are not repeated on the gates.

For Icarus the regulator bench keeps its hold records as packed vectors, writes `cfg` fields through two tasks, and picks the test with an if chain. Its reset task now clears the bench inputs at the release of reset. Before, a tag release driven in the last cycle before reset could stay on the port through reset into the first cycle after it. Icarus showed this and Verilator did not, because the two order the reset task and the per-cycle step differently at the same clock edge.

On this release `make gls` ran on the `make synth` netlists, because neither unit has a routed netlist yet, and took 38 minutes on the loaded machine.

| Unit | Runs | Checks | Gates | Against the RTL |
|---|---|---|---|---|
| `ime_regulator` | 10 tests, seed 1 | 3,128,175 bench checks and every cycle known after reset | all pass | same output on every run |
| `ime_key_unit` | 5 tests, 11 seeds, 69,307 cycles | bench passes on the RTL, then every cycle replayed | all pass | no mismatch |

## Known issues

See `doc/known_issues.rst`. In short: `port_cap` fails by one line in a window, two units miss the clock in unit synthesis (tracker by 275 ps, write lanes by 180 ps), and there is no layout, coverage or formal run yet.
