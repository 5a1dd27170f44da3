Known issues
============

This list holds every feature not built yet, every missed or unmeasured target, every test that fails and every weakness we found by a probe or by reasoning. A failing test stays in its test list and is also named in ``dv/tests/known_failures.txt``, so that ``make test`` reports it as known and CI still passes.

Failing tests
-------------

- ``port_cap`` (seed 1). With CAP 3,500 and both ports saturated, one 4,096-cycle window held 3,501 port-0 lines, one over the test's bound of at most CAP in every window. The token bucket can hold up to 16 lines, so the line count of a sliding window can exceed CAP by the bucket's content at the window start. The test keeps the strict bound. Either the cap becomes a sliding-window count or the specification allows the bucket content, and that decision is open. The later phases of the test (a new cap and weight in mid-traffic, CAP 0) did not run because the test stops at the first failed check.

Missed targets
--------------

- Two units miss the 2,353 ps clock at the slow corner in ``make synth``. One fix was tried on each path, and a second has not been made.

  ========================= ================= ===================================================================================================
  Unit                      Worst slack (ps)  Path and what was tried
  ========================= ================= ===================================================================================================
  ``ime_tracker``           -274.5            From the registered completion pick through the free decode into the write tag pool's free vector and the release counts. Taking the pool's refill pick out of that cycle moved the figure from -795.1 ps. 132 endpoints fail. The next step is a register between the completion pick and the frees.
  ``ime_write_lanes``       -179.5            From the early-launch tag of the tweak pipe through the launch decision to the W-K1 lookup outputs, with 706 ps of port delay at each end. Reading both key records beside the launch pick did not help (-173.2 ps before it). The real path ends at the key store's RAM address pins, and only a top-level run can time it.
  ========================= ================= ===================================================================================================

Not built or not run
--------------------

- ``make pnr``, ``make coverage`` and ``make formal`` do not exist yet. The hazard CAM carries one-expression properties for SymbiYosys, but no proof has been run.
- ``make synth`` times each unit on its own with 30% of the period as input and output delay. The whole top has not been synthesized in one run, and no unit has been placed, so the figures have no wire load and no buffering of high-fanout nets.
- The synthesis runs use the ASAP7 RVT slow-corner libraries and the stock ABC script without ``&dch``, which took most of the ABC time on the larger units. On the CSR block this left about 6% of delay on the table, so the slacks are slightly pessimistic.
- The 2-core time of ``.ci/run`` has not been measured. The 8-core run takes about 18 minutes and about 120 CPU minutes.
- ``make mutants`` has no rows for ``ime_rmw_engine`` yet, because every draw so far came before the engine's own tests passed. The next draw adds them.
- A gate-level simulation of a synthesized unit needs a model of ``fakeregfile_128x64`` with its Liberty pins, because the platform's Verilog model of that macro is single-port.

Weaknesses found by probes and by reasoning
-------------------------------------------

- Under full-rate mixed traffic almost every XTS-128 line rides to the last stage of its pipe, because the last-stage slot is nearly always taken. Throughput is not affected, but loaded XTS-128 latency equals XTS-256 latency. The latency target is for an idle engine and is met.
- A read-modify-write holds its context from admission to the controller's B, about 190 cycles with a 60-cycle controller. With 16 contexts a pure RMW stream runs at about 0.09 line per cycle (``rmw_occupancy``). The requirements set no RMW rate.
- ``rmw_share_latency`` measures the coherent port at about half a line per cycle of reads. The requirement does not state the coherent load.
- The end-of-test register compare leaves a register out where the specification leaves its value open: a counter clear that races events, the ECC counters after a flipped key bit meets a key command or a controller read error on that key ID. The test log says so each time, and the tests avoid those windows.
- The read-modify-write ordering model (``murphi/rmw_order.m``) runs at one line, one write tag and two RMW tags. Every planted fault in it tripped an ordering or CAM check first, so its data checks have not been shown to fail on their own. Two of its planted faults have no matching simulation test yet: a fetch's R beat taken as the RMW's CAM completion, and a waiting RMW that frees its tag when its k2 word is uncorrectable.
- The mutant ``m37`` survives its test because it is equivalent. It was proved so with Yosys's ``equiv_simple`` and ``equiv_induct`` passes (``dv/mutants/equiv.sh``) with the RAM wrapper as a black box. An eqy run of the same pair split the key store into about 10,000 partitions and was stopped after 570 of them, all proved.
- Two mutants are waived. ``m04`` cannot differ in simulation because Verilator truncates the out-of-range index, and ``m24`` is equivalent by reasoning (the head bit of a free entry is never read and is overwritten at allocation). No eqy proof was run for ``m24``.
