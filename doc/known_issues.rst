Known issues
============

This list holds every feature not built yet, every missed or unmeasured target, every test that fails and every weakness we found by a probe or by reasoning. A failing test stays in its test list and is also named in ``dv/tests/known_failures.txt``, so that ``make test`` reports it as known and CI still passes. No test is listed there at present.

Missed targets
--------------

- Only the regulator has been laid out to the end (``make pnr``, routed with no DRC, +91.5 ps setup at WC and +22.6 ps hold at BC). The key unit had two attempts. The first, at 40% utilisation, was killed for memory after 48 minutes of detailed route with 3,616 violations left. The second, at 25% utilisation, reached global route with +527 ps of setup slack and +3.8 ps of hold slack (each the worst over both corners) and was at 1,001 violations in detailed route when its run was stopped. The CSR block, the downstream port and the key store have configurations in ``pnr/`` that have not been run. The machine was heavily loaded at the time.
- No CAM property is proved. ``make formal`` checks each one to a depth of 8 or 10 cycles only, and abc pdr did not close any of them in 10 to 15 minutes (see the formal section of ``doc/architecture.rst``).
- ``ime_hazard_cam_spare`` reaches 88.9% of branches in ``make coverage`` (8 of 9), under the 90% target. The missed arm is the refill of the second candidate when only one tag is free, which is reachable and has no test. The coverage figures were taken on the RTL as it stood before the timing and regulator changes of this release, when ``port_cap`` still failed.
- The functional coverage of the top bench has gaps that are reachable: 33 bins of op kind by cipher, port and outcome (mostly narrow requests that fail on the key ID or on a key word), one burst shape (a full-size beat with an unaligned start and both partial ends), the two capped regulator bins (from the run before ``port_cap`` passed) and the two read reserve bins (no test holds more than 120 read lines on one port). ``make coverage`` lists each one.
- ``make coverage`` takes about 84 minutes with three jobs and ``make formal`` about 16 CPU minutes, so both run outside CI.
- Release 1.0 is not declared, because the layout has not landed.

Not built or not run
--------------------

- ``make gls`` ran the key unit on its ``make synth`` netlist, because the key unit has no routed netlist.
- The figures of ``make synth`` have no placement, so wires and buffering of high-fanout nets are not in them. The runs use the ASAP7 RVT slow-corner libraries and the stock ABC script without ``&dch``, which took most of the ABC time on the larger units. On the CSR block this left about 6% of delay on the table, so the slacks are slightly pessimistic.
- A gate-level simulation of a unit with register files needs a model of ``fakeregfile_128x64`` with its Liberty pins, because the platform's Verilog model of that macro is single-port.

Weaknesses found by probes and by reasoning
-------------------------------------------

- Under full-rate mixed traffic almost every XTS-128 line rides to the last stage of its pipe, because the last-stage slot is nearly always taken. Throughput is not affected, but loaded XTS-128 latency equals XTS-256 latency. The latency target is for an idle engine and is met.
- A read-modify-write holds its context from admission to the controller's B, about 190 cycles with a 60-cycle controller. With 16 contexts a pure RMW stream runs at about 0.09 line per cycle (``rmw_occupancy``). The requirements set no RMW rate.
- ``port_cap`` sees admission only through the port line counters, which it reads every 2 cycles. Its window bounds therefore blur by a few lines (3,493 to 3,495 at CAP 3,500), and an overshoot of one line would not be caught there. The regulator testbench checks every sliding window exactly.
- The cap's lower bound of CAP - 16 holds for a port that is granted whenever it has a token. A port whose reads are held back by its read quota still spends tokens on writes, and a key switch pauses a full bucket, so such a port can fall further below CAP in a window.
- No planted fault makes the regulator's read reserve property fail, because the read quota alone already leaves 8 read tags to the other port. The reserve logic never blocks a grant that the quota does not block.
- The end-of-test register compare leaves a register out where the specification leaves its value open: a counter clear that races events, the ECC counters after a flipped key bit meets a key command or a controller read error on that key ID. The test log says so each time, and the tests avoid those windows.
- The read-modify-write ordering model (``murphi/rmw_order.m``) runs at one line, one write tag and two RMW tags. Every planted fault in it tripped an ordering or CAM check first, so its data checks have not been shown to fail on their own.
- ``rmw_k2_ue_waiting`` catches its planted fault through the CAM's wait-list assertion, not through its own data checks. With assertions off the fault has not been tried.
- The mutant ``m42`` (tag 0 left out of the CAM's reset loop) is only seen when the random initial state leaves tag 0 not idle. Its row runs seed 2 of ``cam_rand_few_lines``, where it is caught, and seed 1 misses it.
- The mutants ``m37`` and ``m41`` survive their tests because they are equivalent. ``m37`` was proved so with Yosys's ``equiv_simple`` and ``equiv_induct`` passes (``dv/mutants/equiv.sh``) with the RAM wrapper as a black box. ``m41`` was proved the same way with the CAM array cut to 8 and to 32 entries, and the run at the full 242 entries had not finished after 40 minutes.
- Two mutants are waived. ``m04`` cannot differ in simulation because Verilator truncates the out-of-range index, and ``m24`` is equivalent by reasoning (the head bit of a free entry is never read and is overwritten at allocation). No eqy proof was run for ``m24``.
