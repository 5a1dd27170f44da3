Guiro-IME design review
=======================

Each row is a fault that a reviewer showed by working a concrete case through the architecture plan, with the fix that went into the design. Rows 1 to 10 come from the first review of the plan and rows 11 to 16 from a second one. Rows 17 and 18 are faults that the read-modify-write ordering model (``rmw_order.m``) showed while the engine was planned, which no simulation test caught at first. Rows 19 to 23 come from the review of the integrity MAC plan, rows 24 to 28 from the review of the background re-key plan, rows 29 to 33 from the review of the read-after-write forwarding plan, rows 34 to 38 from the review of the clock gating plan, and rows 39 to 41 are faults found in release 1.4 after it was built. High severity means wrong data, a hang, a key that cannot be revoked or a timing path far over the clock. Medium means degraded service or a budget without margin.

Where a test is named, it is a top-level test unless a testbench is given. A Murphi run is part of ``make model``.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - Row
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - 1
     - Requests for a key ID were to be parked behind a key command. A write to line L from before the command, still in an intake, is admitted after a parked read of L from after it. The write waits for the read, the read for the command, and the command for the write, so KEY_STS stays busy for ever.
     - high
     - Parking removed. A global epoch bit, two in-flight counters and a retiring-key shadow let old and new requests run side by side.
     - ``key_switch.m`` (the command and every request that its master does not hold always complete), ``key_reprogram_traffic``, ``key_update_traffic``
   * - 2
     - Parked ops used the valid flag and mode seen at admission. After a zeroize a released write was stored under the all-zero key with OKAY, and after an XTS-128 to XTS-256 change a released op ran the new key with 10 rounds.
     - high
     - No parking. Valid flag and mode are latched at the handshake, and a request of the switched key ID that still waits in an intake is marked old and takes the retiring epoch at admission. Old ops keep their mode and read the old words from the shadow.
     - ``key_switch.m`` (one key per request), ``key_zeroize_traffic``, ``key_reprogram_traffic`` (XTS-128 to XTS-256 changes), key store testbench ``ks_traffic``
   * - 3
     - Parking stalled other key IDs far beyond 4 cycles. Released ops took admission slots, an overflowing parked op blocked its port queue, a shared AXI ID made other key IDs wait behind a parked read, and an entropy stall held the queue.
     - high
     - The only stall is the two switch cycles. Waiting for entropy delays only the command itself.
     - ``key_data_busy`` (other key IDs flow while RANDOM waits), ``key_isolation`` (kid 17 and kid 5 on one AXI ID included)
   * - 4
     - Reset between an AW and its W. The controller keeps the AW, pairs it with the next W after reset, and every later line lands one off. Late R and B of old tags complete the new holders of those tags.
     - high
     - The controller and both masters are reset with the engine, as the specification states. A stray R or B is dropped and logged as STRAY.
     - ``reset_mid_traffic``, ``stray_response``
   * - 5
     - One port fills all 128 read tags while the other is idle, then holds RREADY low. The other port gets no read tag for as long as the stall lasts.
     - medium
     - 8 read tags are reserved per port, and the weighted read quota applies at all times (row 13).
     - ``rready_stall_share``
   * - 6
     - A read handshaken after a write to its line, on the other channel or port, is admitted first and returns the old data.
     - medium
     - No change. AXI orders nothing between channels or ports, so the specification leaves the order open until the earlier response has left, and B leaves only after the controller's B.
     - ``read_after_write_b``, ``read_behind_write``, ``same_cycle_rw``
   * - 7
     - Both ports' response sequencers read the RDB, which has one read port, in the same cycle.
     - medium
     - One round-robin arbiter owns the RDB read port for both ports. The idle bypass is separate.
     - ``thru_read_both``
   * - 8
     - The admission cycle held the quota multiply, the DRR pick, a 240-entry CAM compare, the entry update and forwarding, about 4.2 ns against 2.35 ns.
     - high
     - Quota products are running registers, the admission cycle holds only the pick and the bank address, and the CAM has compare and update stages with forwarding.
     - CAM testbench ``cam_forwarding``, ``cam_lookup_meets_completion``. ``make synth``: the regulator, which holds the admission pick, has +231.7 ps of slack at the slow corner. The tracker with the CAM has +148.3 ps, and the linked top has +72.7 ps.
   * - 9
     - The first write lane stage held the tweak doubling, P xor Tj xor K0 and a full round, about 2.75 ns.
     - medium
     - The doubling moved into the tweak pipe's last stage, and P xor K0 is formed in the read-ahead cycle.
     - ``latency_idle``. ``make synth``: the tweak engine, whose last stage does the doubling, has +253.6 ps of slack, and the write lanes have +480.6 ps.
   * - 10
     - A loaded write holds its tag about 98 cycles, so 96 tags give about 0.98 line per cycle. Three more cycles on that loop miss 0.95.
     - medium
     - No change. The throughput test reports the margin, and any cycle lost on the write loop counts as a failed budget.
     - ``thru_write``
   * - 11
     - A four-line I/O write of kid 17 is handshaken, two lines are admitted, and the port runs out of tokens. Kid 17 is reprogrammed, and the last two lines are admitted under the new key. No single key reads the buffer back, and after a zeroize those lines fail instead.
     - high
     - Valid flag and mode are latched once per request at its handshake and carried by every line. A request that waits in an intake at the switch of its key ID is marked old as a whole, so the lines it still holds take the retiring epoch at admission, the epoch that its lines admitted before the switch already have.
     - ``key_switch.m`` (fails with per-line latching), ``key_burst_straddle``
   * - 12
     - A read on a wait list fails on a bad k2 word and frees its tag. The tag goes to a read of another line, which the first line's wake-up then releases past an older write, and the rest of the first list hangs.
     - high
     - A failed op keeps its tag and its place and is completed in the CAM, without a request, when woken. Its tag is freed after that and after its upstream response.
     - ``line_order.m`` (fails with the old rule), ``key_ue_one_kid``, CAM testbench ``murphi_fail_waiting_read``, ``failed_in_chain``, ``fail_at_wake``
   * - 13
     - With weights 3:1 and the coherent port idle, the I/O port takes 120 read tags and holds RREADY low. The coherent port then gets only its 8 reserved tags, about 0.08 line per cycle.
     - medium
     - The weighted read-tag quota applies at all times. The single-port throughput test sets weights 15:1, and a second test runs both ports.
     - ``thru_read``, ``thru_read_both``, ``rready_stall_share``
   * - 14
     - Firmware loads KEY_DATA for the next key while a command drains. The end of the command clears it, and the next PROGRAM installs k1 = 0 without an error.
     - high
     - A KEY_DATA write while busy gets PSLVERR. A PROGRAM is refused with WORDS_MISSING unless every word its mode uses was written since the last clear.
     - ``key_data_busy``, ``key_data_while_draining``, key store testbench ``ku_refuse``
   * - 15
     - The entropy source stops while a RANDOM command waits. Every later KEY_CMD is refused, so no key can be zeroized until a reset.
     - high
     - A ZEROIZE cancels a RANDOM that waits for entropy, reports CANCELLED and then runs.
     - ``key_switch.m`` (deadlocks without the cancel), ``key_data_busy``, ``key_random_stalled_zeroize``, key store testbench ``ku_cancel``
   * - 16
     - A device writes 256 bytes at address 0x20 in five 64-byte beats. A limit of 256 bytes on AxLEN and AxSIZE rejects it.
     - medium
     - The limit is in beats. AxLEN + 1 may be 4, or 5 when the start address is not line aligned, and the burst must not cross 4 KB.
     - ``io_bursts``, ``unsupported``, ``io_unaligned_256``
   * - 17
     - An RMW of line L is fetched, and its fetch R beat is taken as its CAM completion, as a read's R beat would be. The entry shows L free while the RMW's write is still to come, so a read of L admitted next is sent to the controller before that write and returns the old line.
     - high
     - The fetch R beat only feeds the merge. The RMW completes in the CAM at its B, or at its abort.
     - ``rmw_order.m``, ``rmw_fetch_not_completion`` (fails with the fault planted in a copy of the RTL)
   * - 18
     - A read of L is at the controller and an RMW of L waits behind it. The RMW's W-K2 word is uncorrectable, and it frees its tag at once. The wait list of L then names a free tag, which the next RMW admitted receives as its wake-up.
     - high
     - A failed RMW keeps its tag and its place in the list, as a failed write does, and is completed in the CAM when woken.
     - ``rmw_order.m``, ``rmw_k2_ue_waiting`` (fails on the CAM's wait-list assertion with the fault planted in a copy of the RTL)
   * - 19
     - The read-side MAC result was stored per read tag. Read tag 3 (XTS-256, integrity on, one ciphertext bit flipped) and the fetch of RMW tag 3 (XTS-128, good MAC) reach the lanes two cycles apart. The fetch's pass overwrites the read's fail and the tampered read returns OKAY. In the other order a good RMW fails and its bytes are lost.
     - high
     - The result is stored by fetch mark and tag (144 positions) and counts only when the integrity flag latched at the handshake is set.
     - ``mac_tag_alias`` (seeds 1 and 2), testbench ``read_lanes`` test ``read_lanes_mac_alias``
   * - 20
     - The write output buffer had 20 credits, held from the launch decision to the output handshake. An integrity line holds its credit 14 cycles longer, so an all-integrity XTS-256 stream runs at 20/33 = 0.61 line per cycle, and about 0.83 at half integrity.
     - high
     - The output buffer and its credits grow to 34 lines, which covers the 33 cycles that an integrity XTS-256 line holds its credit. The buffer is at least as deep as the credits.
     - ``mac_thru_write_all``, ``mac_thru_write_half``, testbench ``write_lanes`` tests ``wl_mac_throughput_256`` and ``wl_mac_backpressure``
   * - 21
     - The GHASH in Horner form puts two GF(2^128) multiplies in series in one stage (about 1 ns each at the slow corner) and needs five multipliers.
     - high
     - Power form (C0.H xor C1).H^4 xor (C2.H xor C3).H^2 xor L.H. One multiply per stage over three stages, four multipliers, and the squarings and L.H are XOR networks.
     - ``make synth`` of ``ime_mac_gen`` and ``ime_mac_check``, testbench ``mac`` against the C model
   * - 22
     - Integrity writes take about 39 and 47 cycles against the requirements' 26 and 34, and the longer write loop makes 96 write tags too few for the subchannel's rate.
     - medium
     - No design can form a MAC over ciphertext that does not exist yet, so integrity writes are listed as missing the write latency target. The write tracker grows to 128 tags, and the interface says why.
     - ``mac_latency_idle``, ``mac_thru_write_all``, known issues
   * - 23
     - H and Km came from k2 alone. A reprogram that keeps k2 and changes k1 keeps every old MAC valid, so a line written under the old key decrypts to garbage under the new one and returns OKAY.
     - low
     - H = AES(k2, D_H) and Km = AES(k1, D_M), so a change of either key changes every MAC.
     - ``mac_reprogram_traffic``, testbench ``key_store`` test ``ku_integrity``
   * - 24
     - Job line J of line L is admitted and PTR moves past L. A read and a full-line write of L follow, are served with DST and wait behind J in the CAM. J's fetch returns SLVERR, so J writes nothing and L becomes a hole on SRC. The read decrypts SRC's ciphertext under DST and returns garbage with OKAY, and the write is stored under DST on a line that the hole maps to SRC, so it is lost.
     - high
     - A remapped host op whose line has a job line in flight, one granted in the same cycle included, waits at admission until that job line has ended, so its served key follows the outcome. The wait on line PTR holds only while the job line can be granted in that cycle, so CAP 0, all CONTEXTS in use or a pending STOP never hold a host op, which then goes ahead under SRC.
     - ``rekey_fetch_fail`` (reads and writes of the line on both ports wait behind a job line that fails with RMW_FETCH, MAC, KEY_UE or DS_WR), ``rekey_ptr_storm`` (host ops on lines PTR to PTR + 3 from both ports with CAP 0 and then CONTEXTS 1, each done within the watchdog, and DONE once CAP is raised), ``rekey_unit_remap``, testbench ``regulator`` test ``reg_job_wait``
   * - 25
     - Both tweak passes of a job line carry the same write-side index. SRC is XTS-256 and enters the pipe in cycle c, leaving at c + 14. DST is bypass or XTS-128, enters at c + 1 and leaves at the early tap at c + 11. The context takes the T0s in arrival order, decrypts the fetch with DST's T0, and every line is rewritten as garbage without an error.
     - high
     - Each pass carries a pass bit through the tweak pipe and the copy of its valid bits, and the RMW context stores the fetch T0 and the write T0 by that bit.
     - ``rekey_modes`` (every pair of SRC and DST modes, bypass included, with and without integrity, beside host writes of both modes), testbench ``tweak_engine`` tests ``tweak_job_passes`` and ``tweak_job_ue``, testbench ``rmw_engine`` test ``rmw_engine_job_order``
   * - 26
     - A job moves a region from key ID 0 to VM key 40 while PORT1_ALLOW is [0, 0]. A device reads a line below PTR with key ID 0, is served with key 40 and gets the VM's plaintext. It can also write the line under key 40.
     - high
     - The served key ID must lie in the port's ALLOW range at admission. Otherwise the op fails with KID_RANGE, is logged with the served key ID, takes no CAM entry and never reaches the controller.
     - ``rekey_allow`` (one port allows SRC only and the other DST only, reads and writes on both sides of PTR, KID_RANGE and no controller access where the served key ID is outside the range), testbench ``regulator`` test ``reg_job_remap``
   * - 27
     - The error log is full. Two job fetches fail together and both log entries are dropped, while the status gives only the first failed line. Firmware repairs that one, finishes and releases, and the second hole reads as garbage under DST.
     - medium
     - The hole list stays readable over APB until RELEASE (REKEY_HOLE_IDX, REKEY_HOLE_LO and REKEY_HOLE_HI), and the job keeps a free entry for every job line in flight.
     - ``rekey_holes_log_full`` (log filled, several job fetches failed together, every hole read back over APB against the lines the controller failed), ``rekey_unit_holes``, ``rekey_counters``
   * - 28
     - The plan's rate of 0.08 line per cycle is the RMW loop without integrity and with mixed modes. XTS-256 on both sides gives about 0.080 and integrity on DST about 0.075. With 16 contexts a 4,096-cycle window holds at most about 340 job lines, so a floor of CAP - 16 cannot hold for CAP above about 350.
     - medium
     - The rate target is at least 0.07 line per cycle for every mode pair and integrity setting, and the cap floor is min(CAP, the job's rate alone x 4,096) - 16.
     - ``rekey_rate`` (every mode pair, with and without integrity on either side), ``rekey_cap`` (CAP 64, 300 and 4,096 written while the job runs)
   * - 29
     - Write W (line A, key ID 5, write tag 7) has its B picked in cycle P, and the CAM takes it in P+1, when a read R of A on the other port is looked up and matched to W. Tag 7 is handed out in P+2 to a write of line X under key ID 9, whose admission writes the forwarding copy of the write data at tag 7. R's outcome leaves in P+4 and the copy is read after that, so R returns key ID 9's plaintext of X with OKAY.
     - high
     - A completed write tag goes back to the free pool only after the whole depth from a read's lookup to its read of the write data copy, and an assertion covers that span.
     - ``line_order.m`` (the tag returns only after the forwarded reads' copy reads, and the planted fault of an early return fails in 9 steps), CAM testbench ``cam_fwd_event_in_lookup`` (completion of W one cycle before, in and after the read's lookup), ``raw_tag_reuse`` (write tags scarce, W's B taken in the read's lookup cycle, six seeds, every tag and CAM entry free at the end) and the WDB-F window assertion in the tracker
   * - 30
     - Same race with W the only op of A. W's completion empties A's entry in the cycle in which R's lookup matches it. The CAM keeps an emptying entry that a compare-stage lookup matched, expecting an insert, but R is forwarded and inserts nothing, so the entry stays valid with no op. Such entries pile up, the two spare entries run out, and admission hangs or a live entry is reused.
     - high
     - The keep rule holds only for a lookup that inserts, and an entry left with no op is freed. No valid entry holds no op, as an invariant and a proof.
     - ``make formal`` CAM property ``entry_busy`` with its planted fault, CAM testbench ``cam_fwd_meets_empty`` (312 forwards against emptying entries) and the forwarding random tests, which fail on any valid entry at their end, ``raw_cam_empty`` (single-write lines read about when their B arrives), ``line_order.m``
   * - 31
     - The read-after-write stream runs on key IDs 1 to 64 and firmware programs key ID 100. The plan's global flag clear and epoch compare stop forwarding for every write in flight, so about 16 cycles' worth of reads fall back from about 12 cycles to about 200, a 190-cycle stall of other key IDs against the 4-cycle isolation target.
     - medium
     - The forward flag is cleared only for writes whose served key ID is the one switched, and is not set for a write that uses the retiring-key shadow. The epoch compare becomes the test that the read does not use the shadow.
     - CAM testbench ``cam_fwd_switch`` (a switch of the write's key ID and one of another) and ``cam_fwd_shadow``, ``key_switch.m`` (a switch of another key ID, and the planted fault that clears every flag fails in 20 steps). ``raw_isolation`` (the stream with programs and zeroizes of an unrelated key ID stays forwarded, R latency within 4 cycles), ``raw_key_switch``
   * - 32
     - A forwarded read's R-K2 word is uncorrectable. Handled as for any read, it closes its epoch count at the failure and again at the outcome, sends the CAM a failure for an entry it never took, which corrupts the entry that tag last held, and its read tag waits for a CAM completion that never comes. The count ends one low, so the last old op may read the new key, or it wraps and no key command can end again.
     - high
     - A forwarded read closes its count once, when both its outcome and its R-K2 result are in. An uncorrectable k2 word only makes its response SLVERR with zero data and a KEY_UE entry. It sends the CAM nothing, and its tag is freed after its R beat.
     - ``key_switch.m`` and ``line_order.m`` (the planted faults of a double close and of a CAM failure fail in 11 and 5 steps), ``raw_k2_ue`` (forwarded reads with a double-bit R-K2 error, then a key command on that key ID that must end)
   * - 33
     - W waits behind an RMW, and reads of A are forwarded from it. At lane entry W's W-K1 or W-MAC word is uncorrectable, so W is never issued, and the next read of A returns the RMW's line. A master saw W's data and then older data although W was never stored, which breaks the rule that a line read with key k returns what was last written to it with k.
     - medium
     - A read is forwarded only from a write whose last key reads came back correctable (a keys-good event by write tag to the CAM). Earlier reads wait for W's B. Only a controller error can fail a write after it forwarded.
     - CAM testbench ``cam_fwd_before_kg`` and ``cam_fwd_same_cycle``, the CAM's forward source properties in ``make formal`` (a forwarded read names a write with its keys-good bit), ``line_order.m`` (forwarding before keys-good fails in 4 steps), ``raw_write_fail`` (KEY_UE at W-K2, W-K1 and W-MAC with reads looked up before and after the failure, and DS_WR after forwarding)
   * - 34
     - The read side's MAC core takes every R beat, and its side fields carry each line's outcome code into the outcome store, which every lane exit reads. If a line without integrity opened no MAC gate, read tag 5 could fail its MAC under an integrity key ID (code MAC stored at 5) and then be reused by a good read of a key ID without integrity whose side fields never load. The store keeps MAC, so the read returns SLVERR with zero data, logged and counted as a MAC failure. A plain controller SLVERR would log a stale cause, and a plain RMW fetch with a stale MAC code would abort.
     - high
     - Two gates per stage of the read side's MAC core: the side bank on the stage valid and the data bank on the stage valid and the check bit. Only checked lines enter the core's AES-128 pipe, and the side fields of every line run in a side chain beside it. Every enable is built from its bank's own load terms.
     - read lanes testbench ``read_lanes_outcome_reuse`` (integrity and plain reads and RMW fetches reusing store positions after a MAC failure, a controller SLVERR and a key error, outcome code checked at every exit), MAC testbench ``mac_check_mixed``, the twin compare of both benches, ``twin_mac_key_ue``, ``twin_mac_reset_traffic``
   * - 35
     - The key unit's staging gate opened only in a KEY_DATA write, the clear after a command and reset. A random program (key ID 18, XTS-128) writes the drawn entropy words into the staging register in the draw state with the gate closed, so the staging keeps the zeros of the last command and the k1 = k2 check refuses every random program, and words staged by firmware beforehand would become the key. A cancelled random program keeps its drawn k1 until the zeroize ends.
     - high
     - The staging gate is open in a taken KEY_DATA write, whenever the command state is not idle, and in reset.
     - key store testbench ``ku_random_staged``, ``ku_cancel_drawn`` and ``ku_gated_kinds`` with the twin compare and the gate edge counts, ``cg_key_commands`` (a random program over staged words, a cancelled random program and every command kind with the gates on), ``twin_cg_key_commands``
   * - 36
     - The budget row "gates on against gates open, same seed, identical every cycle" fails a correct design. ENABLE resets on, so only the gates-open run writes CG_CTRL, and that write shifts every later firmware sequence by a few cycles.
     - medium
     - One simulation of two tops on the same stimulus, the second with ``i_test_en`` high, every port compared every cycle. CG_CTRL writes go to both tops. Every figure line must equal release 1.3's.
     - the twin-top bench (``dv/tests/cg.list``: mixed random traffic with every feature, CG_CTRL written mid-traffic, the RAW stream, a re-key job, key commands with uncorrectable key words, reset mid-traffic), and every figure test run with the gates on
   * - 37
     - CI overruns. CG_CTRL's address in ``ime_pkg`` makes every mutant row run under the changed-rows rule, twin unit benches and a second run of every figure test add more, and ``make elab`` fails on the latch of the gate's simulation model.
     - medium
     - The release lands with a full ``make mutants`` run on its landing commit and the table's header moved to it. The twin-top bench replaces second figure runs. The cost of derived clocks was measured on one figure test and the write lanes bench before the rest was built. ``make elab`` reads the wrapper as a black box and requires exactly one 1-bit latch in it.
     - ``.ci/run`` on two cores, with its time in the README, and ``make elab``
   * - 38
     - The budget's counts did not match the pipes. The encrypt pipe has 13 stage registers for 14 rounds (9 for the MAC's 10), an early XTS-128 line leaves round 10 combinationally, the inverse pipe's early line leaves from its 20th register, and bypass lines take the XTS-128 tap. With "enable = previous valid" a lone XTS-128 line would open encrypt register 10 for nothing, and "bypass enters every stage" would fail a correct design or slow bypass to 32 cycles.
     - low
     - The register after a tap is enabled by its input valid and not the tap's exit. Bypass follows the XTS-128 rule. The counts are derived from the pipe depths: XTS-128 or bypass, encrypt 1 to 9 and inverse 1 to 20, XTS-256 1 to 13 and 1 to 28, the MAC's AES 1 to 9.
     - ``cg_single_line`` (one line alone in every mode, integrity on and off, bypass, each gate's openings against the rule), the predicted edge counts of the write lanes, tweak engine and read lanes testbenches (lines that ride past a taken tap included), ``cg_idle``
   * - 39
     - The I/O port's master holds RREADY low with 40 reads of kid 80 admitted and 24 more waiting in its intake for read entries, and firmware zeroizes kid 81. Every line op was counted in the retiring epoch from its AXI handshake, so the waiting reads kept the count up, KEY_STS.BUSY stayed set until RREADY rose and every later KEY_CMD got PSLVERR. A write whose W beat is held back did the same.
     - high
     - Line ops are counted from their admission. At the switch every request of the switched key ID that still waits in an intake is marked old and takes the retiring epoch at admission, and the drain waits for the retiring count and for the marked requests. Requests of other key IDs that wait in an intake no longer hold a command.
     - ``key_cmd_stalled_master`` (both cases, and a zeroize of the stalled reads' own key ID, which waits for them), ``key_late_admission`` with the planted fault ``epoch_at_admission``, ``key_switch.m`` (a request held in its intake for good, two commands in a row)
   * - 40
     - A job's first line fails on its fetch while seven more are in flight, so REKEY_STATUS reads RUNNING with STOPPING set. A STOP then got BAD_STATE, as did a second STOP after one that was taken, although a STOP while RUNNING is always taken.
     - medium
     - BAD_STATE for a STOP only when the state is not RUNNING. The reference model had the same fault and is mended with it.
     - ``rekey_stop_stopping``, the model's self-test
   * - 41
     - A job re-keys lines 0x200000 to 0x20000F from kid 150 to kid 151 and ends, and both ports then allow 150 only. Port 0 reads line 0x200000 with kid 150, which is served with kid 151 and fails with KID_RANGE as it should. The intake had counted the read at its grant, but a read that fails at admission makes no key read, so nothing closed the count. The next key command, a ZEROIZE of kid 152, retired that epoch and never ended its drain, and every later KEY_CMD got PSLVERR until reset.
     - high
     - The top drops the intake's read open in the cycle it arrives when the remap failed that read. A write that the remap fails already took no tag and was closed by the tracker.
     - ``key_cmd_after_remap_fail`` (reads and every write kind on both ports, both remap directions, jobs to and from key ID 0), ``key_cmd_after_op_failures`` (the same end check after every other failure at or after admission)
