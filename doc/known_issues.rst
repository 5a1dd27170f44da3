Known issues
============

This list holds every feature not built yet, every missed or unmeasured target, every test that fails and every weakness we found by a probe or by reasoning. A failing test stays in its test list and is also named in ``dv/tests/known_failures.txt``, so that ``make test`` reports it as known and CI still passes.

Features not built
------------------

- The read-modify-write engine is not built. A partial-strobe line on the I/O port fails with SLVERR and cause UNSUPPORTED and is not written, and the rest of its burst is written normally. The RMW tag pool exists, and the downstream port has no RMW fetch input yet.
- When the RMW engine is added, the R-K1D lookup of an RMW fetch must not count as the op's last key read. The top level ties that lookup's close flag high today, which is correct only while every R-K1D lookup belongs to a read.
- Narrow transfers (AxSIZE below 6) on the I/O port fail with UNSUPPORTED.
- Target 3b (coherent read latency with the I/O port running pure RMW traffic) cannot be measured without the RMW engine. The corner cases "RMW whose fetch returns SLVERR" and "zeroizing a key ID mid-RMW" are untested for the same reason.
- ``make coverage``, ``make formal`` and ``make mutants`` do not exist yet. The hazard CAM carries one-expression properties for SymbiYosys, but no proof has been run.
- ``make synth`` and ``make pnr`` do not exist yet, so no clock, area or slack figure has been measured.

Weaknesses found by probes
--------------------------

- A rough timing probe (Yosys and ABC on ASAP7 RVT at the slow corner, then OpenSTA, one lane of the encrypt pipe, no placement and no buffering) put the early-tap stage at about -270 ps and the exit path at about -360 ps. Most of it is one unbuffered mode bit that drives 446 loads. The real figure needs ``make synth``.
- Under full-rate mixed traffic almost every XTS-128 line rides to the last stage of its pipe, because the last-stage slot is nearly always taken. Throughput is not affected, but loaded XTS-128 latency equals XTS-256 latency. The latency target is for an idle engine and is met.
- A full CI run takes well over the ten minutes that the requirements aim at (about 24 minutes on 8 cores, and longer on 2). Most of it is the Verilator build of the top-level testbench (about 10 minutes on 8 cores) and of the write-lane testbench.

Failing tests
-------------

None listed at present.
