Guiro-IME microarchitecture
===========================

Guiro-IME runs on one clock (``i_clk``, 425 MHz, the subchannel controller's clock) with one synchronous active-low reset. Every datapath carries one 64-byte line as one 512-bit beat per cycle, which is 27.2 GB/s in each direction against the 25.6 GB/s of a DDR5-6400 subchannel. Requests arrive on two AXI4 slave ports, are cut into line operations, and are admitted into a tracker at a rate of at most one read line and one write line per cycle. They leave on one AXI4 master to the controller. The registers sit on an APB4 slave in the same clock domain, and random keys are drawn from a 128-bit valid/ready entropy port.

All sizes follow from that rate and live as parameters in ``ime_pkg``. We have four 128-bit AES lanes per direction, so a line goes through in one pass, and enough read tags to cover a controller round trip of about 100 cycles at line rate. There is one build.

.. code-block:: text

      s0 coherent AXI4          s1 I/O AXI4                  APB4    entropy
           |                        |                          |        |
     +-----v------+           +-----v------+              +----v----+   |
     | ime_intake |           | ime_intake |              | ime_csr |   |
     +-----+------+           +-----+------+              +----+----+   |
           | line ops               | line ops                 |        |
        +--v------------------------v--+                  +----v--------v-+
        |        ime_regulator         |                  |  ime_key_unit |
        +---------------+--------------+                  +-------+-------+
                        | one read + one write line per cycle     |
           +------------v------------+                    +-------v-------+
           | ime_tracker             |<------------------>| ime_key_store |
           |   tag pools             |  epoch, counts     | 6 SECDED banks|
           |   ime_hazard_cam        |                    | shadow, epoch |
           +--+---------+---------+--+                    +-------+-------+
              |         |         |                               |
              |   +-----v---------v------+                        |
              |   |   ime_tweak_engine   |<-----------------------+ R-K2, W-K2
              |   | read pipe, write pipe|                        |
              |   +-----+----------+-----+                        |
              |         | T0       | T0                           |
              |         |  +-------+----------------+-------------+
              |         |  | R-K1D |                | W-K1
              |   +-----v--v---+ +-v----------------v-+
              |   | read lanes | | write lanes        |
              |   | RTB, RDB   | | WDB, WTB, output   |
              |   | 4 x inverse| | 4 x encrypt        |
              |   +-----^------+ +-------+------------+
              | AR      | R              | AW, W
           +--v---------+----------------v--+
           |          ime_ds_port           |
           +---------------+----------------+
                           |  AXI4 master, ID = {kind, tag}
                  subchannel controller

Units
-----

============================ ================================ =====================================================================
Unit                         Module                           Owns
============================ ================================ =====================================================================
Port intake, two instances   ime_intake                       AXI slave channels, request checks, burst split into line ops, W join, key flags latched at the handshake, old marks at a key switch, per-ID R and B order, B merge
Share regulator              ime_regulator                    read and write admission picks, weighted deficit round-robin, token buckets, tracker quotas
Tracker                      ime_tracker, ime_tracker_ar,     tag pools, per-tag state, AR issue with the fetch, completion routing
                             ime_tracker_done, ime_tag_pool
Line-hazard CAM              ime_hazard_cam and its array,    one entry per busy line, read counts, write flags, wait lists, wake-ups
                             spare, tags and wake units
Key store                    ime_key_store                    six SECDED key banks, valid, mode and integrity flags, global epoch bit, two in-flight counters, retiring-key shadow, scrub
Key unit                     ime_key_unit, ime_key_expander   KEY_DATA staging, command sequencing, entropy draw, forward key expansion, MAC key derivation, switch request
Tweak engine                 ime_tweak_engine                 read-side and write-side AES encrypt pipes, GF(2^128) doubling
Write lanes                  ime_write_lanes                  WDB, WTB, lane entry scheduler, four encrypt lanes with one shared key schedule, write output buffer and its credits
Read lanes                   ime_read_lanes, ime_read_pipe    RTB, four inverse lanes with one shared reverse key schedule, RDB and its read arbiter
Read MAC check               ime_mac_check                    MAC of every returned line beside the inverse lanes, outcome store joined at the lane exit
RMW engine                   ime_rmw_engine                   16 RMW contexts with the merge buffer, fetch pick, merge, merged line for lane entry
Downstream port              ime_ds_port                      AXI master, AR and AW/W issue, R and B decode by ID, stray responses
CSR block                    ime_csr                          registers, error log FIFO, interrupts, per-port counters
Re-key job                   ime_rekey                        job registers and states, line walker, hole list, remap and wait compares for the regulator
============================ ================================ =====================================================================

Shared pieces are ``ime_pkg`` (sizes and types), ``ime_aes_pkg`` (GF(2^8) arithmetic, S-box, MixColumn and its inverse), the AES round stages (``ime_aes_enc_round`` in every encrypt pipe ``ime_aes_enc_pipe`` of the tweak engine and the write lanes, ``ime_aes_dec_round`` in ``ime_read_pipe``), the SECDED encoder and decoder, the RAM wrappers ``ime_ram_1rw`` and ``ime_ram_1r1w``, and the pickers ``ime_rr_pick`` and ``ime_pick_first``. The top is ``ime_top``.

Tags
----

A line op holds a tag from admission until the engine is done with it. There are 128 read tags, 128 write tags and 16 RMW tags. The downstream ID is ``{kind, tag}`` (kind 0 read, 1 write, 2 RMW), so the controller sees at most one request per ID and can return R and B in any order. The CAM links its wait lists through one 9-bit tag space of 272 tags in which read tag t is t, write tag t is 128 + t and RMW tag t is 256 + t. A CAM tag is a read tag exactly when it is below 128.

Write and RMW tags are freed by the tracker's completion pick. The freed tag is registered first, which keeps the free decode and the pool's refill out of the pick's cycle. An RMW tag goes to its pool in the next cycle and can be handed out from the second cycle after the pick. A write tag waits WR_TAG_HOLD (3) more cycles, because a read looked up while the CAM takes the write's B can still be forwarded from it, and WDB-F is read at the write's tag after the forward outcome. Without the wait, a new write could take the tag and overwrite WDB-F before that read. The release counts to the regulator are formed at the same point as the pool's frees, and the regulator registers its tag flags, so it never grants a tag sooner than the pool has it.

Read tags are freed by the intakes and can be handed out in the next cycle. A forwarded read can send its R beat while its tweak is still in the pipe, and the pipe exit writes the RTB at the tag, so the tracker holds such a release until the tweak has left. The regulator counts read releases from the tracker (``o_rd_rel``), one per port and cycle, and never ahead of the pool.

The completion pick sends up to two write completions per cycle. Slot 0 is a round-robin pick over the tags that owe a completion, and slot 1 takes the highest owed tag that slot 0 left. A write that takes no tag completes on slot 1 instead. We find the two highest owed tags and their records (port, B slot and error flag) from the owed flags in parallel with the round-robin pick, which then only chooses between them. This keeps a second prefix chain and the record mux off the end of the round-robin pick.

Each port also has 128 B slots. A write burst takes one slot at its AW handshake, the slot collects the results of the burst's lines, and B leaves from the slot in per-ID order. This keeps upstream B backpressure away from the write tags.

Read path
---------

1. The intake takes the AR, checks the request and the key ID against the port's ALLOW range, and latches the key's valid flag and mode. The burst is split into line ops (at most five on the I/O port).
2. The regulator admits at most one read line per cycle. The line takes a read tag, enters the CAM and is counted in the in-flight counter of its epoch (see Key updates). A request that already failed at its handshake still takes a tag, so that its SLVERR keeps its place in the ID order, but it takes no CAM entry and never reaches the controller.
3. The read tweak pipe looks up k2 in bank R-K2, encrypts the line index, and writes T0 into the RTB at the tag.
4. The tracker sends the AR once the CAM has granted the line and its tweak has entered the pipe. An R beat that arrives before its tweak is done is held, for at most the tweak pipe latency.
5. On the controller's R beat the tag gives the key ID, bank R-K1D gives the decryption start words and the RTB gives T0. The doubling forms T1 to T3, the four inverse lanes decrypt, and the result goes to the RDB at the tag. A line of a key ID with integrity is checked against its RUSER beside the lanes, and the outcome joins the line at the lane exit (see Read side under Integrity MAC). This R beat is the read's completion for the CAM.
6. Each intake asks for its lines in per-ID order. One round-robin arbiter owns the RDB read port for both intakes, because the controller delivers at most one line per cycle. An idle engine bypasses the RDB write and read. The tag is freed after the line's last upstream R beat.

Write path
----------

1. The intake takes the AW, checks it and latches the key flags as for a read. W beats are joined into line ops with a 64-bit byte mask.
2. The regulator admits at most one write line per cycle. The line takes a write tag, its plaintext goes into the WDB, it enters the CAM, and it is counted in its epoch as a read is.
3. The write tweak pipe looks up k2 in bank W-K2 and writes T0 into the WTB.
4. The lane entry scheduler starts one line per cycle whose tweak is done, whose CAM grant has arrived and for which an output credit is free. The launch is decided a cycle before the W-K1 lookup, and the lookup then leaves from a register. The WDB and WTB reads follow a cycle after the lookup, so key, data and tweak meet at the first round. A fresh write in an idle engine takes T0 straight from the tweak pipe.
5. Four encrypt lanes produce the ciphertext, which is XORed with the tweaks and goes into the write output buffer. The downstream port sends the AW and the W beat, never the W before its AW.
6. The controller's B completes the write for the CAM and frees the tag. The result goes to the burst's B slot.

On the I/O port a full mask is a write and an empty mask is a no-op that succeeds. A partial mask needs a read-modify-write.

Read-modify-write
-----------------

A partial-mask line from the I/O port is fetched, decrypted, merged and encrypted again by ``ime_rmw_engine``. The engine has 16 contexts, one per RMW tag, and each holds the line index, the new data with its byte mask (16 x 576 flops) and T0 (16 x 128 flops). Contexts run independently, so all 16 can be in flight, and a fetch can issue and a merged line can launch in the cycle where other contexts wait on DRAM.

RMW tag t is CAM tag 256 + t and write-side index 128 + t. The write-side index (8 bits, 144 positions) is the tag that the tweak pipe, the write lanes and the downstream port carry, and the tracker's write records use it too. The downstream port turns an index of 128 or more into the ID {2, t}.

1. At admission the line takes an RMW tag and enters the CAM as a write. Its data and mask go to the engine, not to the WDB, and its kid, mode and epoch are written into a 16-entry table in the read lanes and into the write lanes' tag table.
2. The write tweak pipe reads W-K2 and computes T0 once. T0 goes to the engine and serves both passes.
3. A context asks for a fetch once its CAM grant and its T0 are both in. A round-robin pick over the 16 contexts is registered a cycle ahead of the AR stage. The AR stage alternates priority between the read queue and the fetch when both wait, so neither can hold the channel.
4. The controller's R beat goes through the read lanes with the RMW's own kid, mode and epoch and with T0 from the engine. Its R-K1D lookup has close 0, because the fetch is not the op's last key read. The fetched line goes to the engine and never to the RDB or an intake.
5. The engine registers the fetched line and merges it in place. Bytes whose mask bit is set keep the new data and the rest take the decrypted line.
6. The merged line is ready for the lane entry scheduler. At lane entry the plaintext and T0 come from the engine in the cycle where a write would read the WDB and WTB, and the W-K1 lookup closes the epoch count.
7. The write lanes send the ciphertext to the downstream port with the write-side index. The controller's B completes the op in the CAM and reports to the burst's B slot, and the tag and its context are freed once the completion and any log entry are out.

The inverse pipe carries only a read tag, so the read lanes run a copy of its valid bits, its cipher bits and its tap rule beside it with one fetch mark per stage. XTS-128 lines leave out of order at the tap, and the copy follows them exactly (an assertion compares the two).

Lane entry
~~~~~~~~~~

The stored candidate of the lane entry scheduler is picked by one round-robin pointer over 144 positions, the 128 write tags and the 16 RMW contexts. A write is a candidate once its grant and T0 are in, and an RMW once its line is merged. A stored candidate that loses to a fresh write wins the next cycle, so stored candidates launch at least every other cycle in which a launch is possible. With one pointer over both classes, a waiting position is served within 143 stored launches, so neither woken writes nor merged lines can starve the other.

The launch decision in cycle D sends the W-K1 lookup in D+1, reads the WDB and WTB in D+2 and whitens in D+3. It uses the following inputs:

- the stored candidate and the per-tag go and tweak flags (go and tweak flags exist for the 128 write tags only), and the CAM grants of cycle D,
- the output credit count, which takes a credit at the decision,
- the early stall flag of the key store, which is high in the cycle before each of the two switch stall cycles,
- the tweak pipe's notice of a fresh T0, which is registered and comes three cycles before the T0 leaves the pipe.

The pipe's own exit notice comes only two cycles ahead, so the tweak engine keeps a copy of the write pipe's valid bits, XTS-256 bits and tags beside it with the same tap rule, and an assertion compares the copy with the pipe. A fresh write must have its grant by its notice cycle to launch fresh. A stored candidate launches at the earliest two cycles after it is picked. An idle write always launches fresh, so the registered decision adds nothing to the idle latency.

A credit is held from the decision to the output handshake, 19 cycles for an XTS-256 line at line rate and 33 when the line also takes a MAC. There are 34 credits and the output buffer has one line per credit (see Write side below).

Failures
~~~~~~~~

=============== ================ ===========================================================================================================================
Cause           Found            Handling
=============== ================ ===========================================================================================================================
KEY_UE on W-K2  write tweak pipe no fetch, the CAM completes the op at its wake-up (or at the failure if it was granted), the tracker closes the epoch count
RMW_FETCH       fetched line     no AW and no W, the failure is the op's CAM completion, the tracker closes the epoch count
KEY_UE on R-K1D fetched line     as for RMW_FETCH
KEY_UE on W-K1  lane entry       no AW and no W, the W-K1 lookup closes the epoch count
DS_WR           controller B     the B is the op's CAM completion
=============== ================ ===========================================================================================================================

Every failure makes the burst's B SLVERR and pushes {line address, kid, port 1, write, cause} into the error log. The tag is freed only after the CAM completion, as the line ordering rule for failed ops requires. A fetch that returns SLVERR and also meets a bad R-K1D word reports RMW_FETCH.

Key commands
~~~~~~~~~~~~

An RMW takes its epoch bit at admission and keeps it for all three key reads, and its count is closed only at W-K1 or at its failure. An RMW handshaken before a program or zeroize of its kid therefore decrypts and encrypts with the old key from the shadow, whether it was admitted before the switch or was marked old in the intake. The command waits for it like any other old op, and other kids keep the 4-cycle limit.

Timing
~~~~~~

The fetch pick and the lane entry pick are registered, and both are the same unit (``ime_rr_candidate``), a round-robin pick whose result is held in a register until it is taken. The W-K1 lookup leaves the write lanes from a register, so its path to the key store's RAM address starts at a flop. The merge writes each context from its own mask and data, so the merge path has no 16-way read. The 16-way reads of T0 and of the merged line are registered at their outputs, like a RAM read.

Line ordering
-------------

Admission order is the order that counts. On one port and channel it equals the handshake order. A read and a write admitted in the same cycle are ordered write first. AXI gives no order between the read and write channels or between ports, so the interface leaves the order of two requests to one line open until the earlier response has left.

The CAM holds one entry per line that has ops in the engine. An entry keeps the line index, the number of reads in flight, a write-in-flight flag, and the head and tail of a wait list linked through the tags.

- A read is granted at once when its line has no write in flight and nothing waiting. Several reads of one line can be in flight together.
- A write is granted only when nothing is in flight on its line and nothing waits.
- Anything else joins the tail of the wait list.
- A read completes at its controller R beat and a write at its controller B. Completion is indexed by the tag, which holds the entry index, so it never searches.
- When the head can go, it is woken. Reads that follow a woken read wake behind it, one per cycle. A write at the head waits until no read is in flight.
- An entry with nothing in flight and an empty list is freed.

An op that fails after admission (an uncorrectable k2 word found by the tweak pipe) keeps its tag and its place in the list. When its turn comes, the CAM completes it without a request. Its tag is freed only after that and, for a read, after its SLVERR beat has left. If the failure is found after the CAM granted the op but before the request was sent, the failure itself is the op's CAM completion. Freeing the tag any earlier would leave a stale tag in the list, which the next holder of that tag would then receive as its wake-up.

The CAM has 274 entries, one per tag and two spares that are picked a cycle ahead, so allocation never searches. A lookup against all entries followed by the entry update does not fit in one 2.35 ns cycle. The CAM therefore has a lookup register, a compare stage and an update stage, and each new lookup is also compared against the two ops in the update stage. An entry that is emptying is kept when a lookup in the compare stage matches it, because that lookup inserts into it in the next cycle. A grant leaves three cycles after the lookup. Completions and failures arrive through their own registered stage, indexed by tag. Two wake slots pick ready entries a cycle ahead, and a slot follows a chain of waiting reads at one per cycle. The CAM result is needed only at AR issue or lane entry, several cycles later, so no latency budget moves.

Read forwarding in the CAM
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every entry also keeps its youngest write-type op, which is the last write, RMW or job line looked up on the line. We keep its tag, whether it is a full-line host write, its served key ID, a forward flag and a keys-good bit. A newer write-side lookup replaces it, a read leaves it alone, and its completion, failure or failure mark clears it. The write lanes send a keys-good event by write tag once W-K1 (and W-MAC with integrity) came back correctable, and the CAM takes it through a registered stage indexed by the tag's entry, as it takes completions.

The flag is set at the write's lookup unless the write uses the retiring-key shadow, that is, when the shadow is live for its key ID and its epoch bit is not the current one. A switch (``i_switch``, cycle S+1) clears it for every write of the switched key ID in the entries and in the lookup and update stages, and leaves the writes of other key IDs alone.

A read lookup is forwarded when its entry's youngest op is a held host write of the read's key ID with its flag and keys-good bit set, the read does not use the shadow, and ``i_fwd_enable`` was set in the read's lookup cycle. The key ID compare, the shadow test and the flag and keys-good tests run per entry in the compare stage beside the line compare, so the update stage only gains the forward outcome. A write one cycle ahead of the read (in the update stage) or beside it in the same cycle becomes the youngest op of the line and cannot have good keys yet, so either one stops the forward.

The forward outcome (``o_fwd_valid``, read tag, write tag) leaves from the update stage, three cycles after the lookup, in place of a grant. A forwarded read takes no entry, no wait list place and no grant, and the tracker sends the CAM no completion or failure for it. The timing rules that the testbench and the checker follow are these:

- A lookup sees the completions, failures and keys-good events of its own cycle. A completion of W in the read's lookup cycle stops the forward, and a keys-good event in that cycle allows it.
- Events one cycle after the lookup come too late. A read whose W completes in the next cycle is forwarded, and W's entry is then freed as usual because the forwarded read does not insert.
- The shadow inputs and the epoch bit are sampled in the compare stage, one cycle after the lookup. They change in the switch cycles, which stall lookups, and when the shadow is cleared, which cannot happen while an op that uses it is still in the CAM's stages. The offset therefore never changes a result.

The keep rule for an emptying entry still holds only for a compare-stage match. A read can only be forwarded while its write is held, so its entry is never emptying in its compare cycle, and no valid entry is left without an op.

======================= ===========================================================================
Port                    Meaning
======================= ===========================================================================
``i_fwd_enable``        FWD_CTRL.ENABLE, sampled with the read lookup
``i_wr_lk_host``        the write lookup is a full-line host write (a write tag)
``i_wr_lk_kid``         served key ID of the write lookup, after the re-key remap
``i_wr_lk_epoch``       epoch bit of the write lookup
``i_rd_lk_kid``         served key ID of the read lookup
``i_rd_lk_epoch``       epoch bit of the read lookup
``i_key_epoch``         current epoch bit of the key store
``i_shadow_live``       the retiring-key shadow holds ``i_shadow_kid``
``i_shadow_kid``        key ID in the shadow
``i_switch``            cycle S+1 of a switch of ``i_shadow_kid``
``i_kg_valid``          keys-good event of the write with CAM tag ``i_kg_tag``
``o_fwd_valid``         the read lookup with tag ``o_fwd_rd_tag`` is forwarded from ``o_fwd_wr_tag``
======================= ===========================================================================

The youngest ops live in ``ime_hazard_cam_fwd``. At full size the CAM alone synthesizes to 295,267 cells and 38,649 um2 against 232,952 cells and 30,342 um2 without forwarding, and its worst setup slack at the slow corner is +485.0 ps against +490.7 ps. The worst path is unchanged (wake slot to round-robin pointer), and the forward decision has +581.2 ps.

Forwarded reads
---------------

A forwarded read leaves the CAM as a forward outcome (read tag, write tag) three cycles after its lookup. From there it takes a fixed path that no backpressure can hold, because the write tag's return delay is a fixed count.

1. In the outcome cycle the tracker sends a WDB-F read request to the write lanes. WDB-F is a second copy of the WDB (128 x 512, 1R1W, 8 fakeregfile_128x64), written at admission beside the WDB and read only here, so lane entry keeps the WDB's read port. The request is registered in ``ime_write_data_buffer`` and the RAM read follows, so the line is out WDBF_LATENCY (2) cycles after the request.
2. The line is written into the FDB in the read lanes by read tag (128 x 512, 1R1W, 8 fakeregfile_128x64), and the tag's forwarded flag is set. The RDB's write port stays with the lane exit, which can write a line every cycle.
3. In the FDB write cycle the tracker decides the read's completion. A read whose R-K2 word was good gets an OKAY notice, which takes the read completion port ahead of failed reads and also counts in PORTn_RD_FWD. From the next cycle the intake can ask for the line, and the read-data arbiter reads the FDB instead of the RDB for a tag whose forwarded flag is set, still one line per cycle for both intakes.
4. A read whose R-K2 word is uncorrectable never starts its tweak. It fails when its tweak leaves the pipe, with KEY_UE, SLVERR and zero data, and sends the CAM nothing, because it holds no entry. It still makes its WDB-F read, so the write tag's return never depends on the k2 result.

The read closes its epoch count once. A tweak starts two cycles after admission, ahead of any outcome, so a read with a good k2 word closes at its outcome on the tracker's third close port. A read with a bad k2 word closes with the other failed ops at its tweak exit, which always follows its outcome.

A forwarded read can send its R beat while its tweak is still in the pipe, and the pipe's exit writes the RTB at the read tag. The intake's release of such a tag is held and goes to the pool in the cycle after that exit. The regulator counts the release in the cycle after the pool has the tag (``o_rd_rel``, one per port and cycle, owed releases in later cycles).

A completed write tag goes back to its pool WR_TAG_HOLD (3) cycles later than an RMW tag. A read looked up in the cycle in which the CAM takes W's B can still be forwarded from W, and its WDB-F read comes up to six cycles after that lookup. An assertion in ``ime_tracker_fwd`` checks that no admission writes W's WDB-F line between a forwarded read's lookup and its WDB-F read.

FWD_CTRL.ENABLE is registered in the CSR block and reaches the CAM one cycle after the APB access phase, where it is sampled with the read's lookup.

Key updates
-----------

One global epoch bit orders key updates for all 512 key IDs. A line op takes its epoch bit when it leaves its intake at admission, and it is counted in the in-flight counter of that epoch from admission until its last key read (R-K1D for a read, W-K1 for a write) or its failure. Two counters exist, one for the current epoch and one for the retiring epoch. They are 10 bits wide, which covers every tag.

The intake registers each counted grant and sends it to the key store a cycle later with the line's epoch bit, which keeps the count adders off the grant path. A re-key job line is counted in the current epoch on an input of its own, also a cycle after its grant. A line op that failed at its handshake is not counted. A read that the remap fails with KID_RANGE at admission makes no key read, so the top drops its intake's open when it arrives a cycle later. A write that the remap fails takes no tag, and the tracker closes it with the other counted writes that take none, an empty line among them.

A key command (PROGRAM, RANDOM or ZEROIZE) first prepares its words. PROGRAM checks KEY_DATA and refuses k1 equal to k2, RANDOM draws two or four entropy words, and the expander computes the decryption start words. The switch then takes two cycles.

- In cycle S the key store reads kid K's six bank words into the retiring-key shadow.
- In cycle S+1 it writes the new words into all six banks, sets K's valid flag, mode and integrity flag, and flips the epoch. On the same edge each intake marks old every counted request of kid K that it still holds.
- In S and S+1 both intakes hold AWREADY and ARREADY low, the regulator admits nothing and every bank lookup pauses. ``o_bank_stall`` is registered and high in exactly those two cycles. The banks are single-port, and S reads them while S+1 writes them.

A request that waits in an intake carries no epoch, only its old mark. The mark is kept on the AR queue entries, the burst being split, the AW queue entries and the joined write lines, and it moves with its request from queue to split and from AW entry to each of its line ops. A marked line leaves with the retiring epoch and any other line with the current one. The marks are set and the epoch flips on one edge while nothing is handshaken or admitted, so a line of K handshaken before S gets the retiring epoch whether it was admitted before S or after S+1, and a request handshaken after S+1 is never marked.

A lookup of kid K whose op epoch differs from the current epoch takes its words from the shadow while the shadow is live. Every other lookup reads the bank. An op of K handshaken before S therefore uses the old key for every key read of every line, and an op handshaken after S+1 uses the new one. The CAM's shadow test and forward flag keep their meaning, because an op of K has the retiring epoch exactly when it was handshaken before S.

The drain ends when the retiring counter is zero, no open into the retiring epoch arrives in that cycle and neither intake holds a marked request (``o_old_pending``). The arriving opens are checked because the last marked line is counted a cycle after it leaves its intake, when its mark is already gone. The shadow is then cleared and KEY_STS.BUSY drops. The command thus waits for the ops of every key ID admitted before S and for the requests of K handshaken before S, and never for a request of another key ID that still waits in an intake. A master can hold a command only through a request of K.

One epoch bit is enough. The retiring counter covers only admitted ops, which reach their last key read in a time that the engine and the controller set, and the marked requests belong to the running command's own key ID. A second command is accepted only after the drain, so when the epoch flips again no op or mark of the older epoch is left. A request of another key ID that waits across several commands carries no epoch and takes the current one when it leaves.

The bound in the interface comes from the engine's queues, for a controller that answers within L cycles and never holds its ready signals low. These are upper bounds per op in cycles:

=============== =============================== ======================
Op              Admission to last key read,     Grant to completion
                alone on its line
=============== =============================== ======================
read            L + 270                         L + 270
write           310                             L + 370
RMW or job line L + 400                         2 x L + 460
=============== =============================== ======================

A read waits for at most 127 reads ahead in the AR queue, and each is loaded within two cycles, because the AR stage alternates with the fetch. A write or a merged RMW waits for lane entry, where the pointer over 144 positions serves a stored candidate within 143 stored launches at one per two cycles, and then for at most 34 lines in the output buffer. An RMW's fetch is picked among 16 contexts. With no two ops on one line, every op admitted before S has made its last key read by S + L + 400, and BUSY reads 0 four cycles later. Ops of one line are granted one after another in admission order, and each op ahead adds its time to completion and the CAM's six cycles of wake-up. For 128 reads, 128 writes and 16 RMWs on one line that comes to less than 288 x L + 95,000 cycles.

ZEROIZE switches K to zero words with its valid flag clear. Requests handshaken afterwards fail as KID_INVALID, and requests handshaken before it finish with the old key from the shadow. A ZEROIZE written while a RANDOM command still waits for entropy cancels it. The partial key is cleared, CANCELLED is reported, and the zeroize runs. Any other KEY_CMD write and every KEY_DATA write while a command is busy get PSLVERR and are ignored. A PROGRAM is refused unless every KEY_DATA word its mode uses has been written since the last clear, and KEY_DATA is cleared after every command.

Key store
---------

A bank word holds 256 key bits as four SECDED (72,64) code words, 288 bits in all. Each bank is 512 deep, single-port, and read at one point of the pipeline.

====== ========== =========================== ==============================
Bank   Copy       Holds                       Read at
====== ========== =========================== ==============================
R-K2   read side  k2                          read admission, for the tweak
R-K1D  read side  k1 decryption start words   controller R beat
W-K2   write side k2                          write admission, for the tweak
W-K1   write side k1                          lane entry
R-MAC  read side  Km and H                    controller R beat, with R-K1D
W-MAC  write side Km and H                    lane entry, with W-K1
====== ========== =========================== ==============================

A lookup returns its words two cycles after the request. A single-bit error is corrected and counted. A double-bit error fails only the line that read it, with SLVERR and an error log entry. Hardware never writes a word back, because every bank port is busy every cycle at line rate. The shadow keeps the uncorrectable flags of the words it copied, so an old op that meets a bad old word still fails.

After reset the key store writes zero with valid check bits into all 512 words of every bank, which takes 512 cycles. Until then every valid flag is clear, STATUS.SCRUB_DONE is low and both intakes hold their ready signals low.

AES pipelines
-------------

The AES arithmetic follows Lin, Yeh and Yang, introduction to Rijndael, with the 128-bit block only. We compute the S-box inverse in the composite field GF((2^4)^2) and fold the basis changes into the affine maps.

- The tweak pipes and the write lanes run one round per stage, 14 stages, with the key schedule computed beside the data. The four write lanes share one schedule, because the four blocks of a line always use the same key and enter together.
- The read lanes run each inverse round in two stages, 28 stages in all, with a reverse key schedule from the decryption start words shared by the four lanes.
- XTS-128 lines leave at an early tap (stage 10, or 20 in the inverse pipe) when that tap is free in their exit cycle, and otherwise ride to the last stage. Each pipe has exactly one output per cycle and never stalls. Lines may leave out of order, which is safe because every consumer is indexed by tag and the CAM never has two ops of one line in the lanes.
- The tweak pipe's last stage has no MixColumn, so it also does the GF(2^128) doubling and hands T0 to T3 on. P xor K0 is formed in the read-ahead cycle before lane entry, so the first lane stage holds only a round.
- Key ID 0 is bypass. Its lines flow through the same pipes with the rounds disabled and take the XTS-128 timing.

Latency budget
--------------

These are budgets in cycles for an idle engine. A unit that needs another cycle must win it back elsewhere on the same path.

Write path, from the upstream W beat to the downstream W beat:

========================================== ======= =======
Segment                                    XTS-128 XTS-256
========================================== ======= =======
intake                                     1       1
admission pick and bank address            1       1
bank read and SECDED                       2       2
tweak pipe, last stage also doubles        10      14
encrypt lanes                              10      14
output                                     1       1
total                                      25      33
target                                     26      34
========================================== ======= =======

Read path, from the downstream R beat to the upstream R beat:

========================================== ======= =======
Segment                                    XTS-128 XTS-256
========================================== ======= =======
R capture and tag lookup                   1       1
bank and RTB read                          1       1
SECDED and doubling                        1       1
inverse lanes                              20      28
tweak XOR and RDB bypass                   1       1
R output                                   1       1
total                                      25      33
target                                     26      34
========================================== ======= =======

Write throughput has less margin than read. A loaded write holds its tag for about 98 cycles (pipes, WTB, the 60-cycle controller and B), and about 112 when the line also goes through the MAC path. The 128 write tags give about 1.14 line per cycle on the longer loop, where the 96 tags of the first release would give only 0.86.

RAMs
----

Every RAM sits behind one of the two wrappers. An array over 4,096 bits maps to ASAP7 macros, and a smaller one stays in flops.

=================================== ============= ===== ===========================================
RAM                                 Depth x width Ports Macros
=================================== ============= ===== ===========================================
Key banks R-K2, R-K1D, W-K2, W-K1   512 x 288     1RW   2 fakeram7_256x256 and 2 fakeram7_256x32 each
MAC key banks R-MAC, W-MAC          512 x 288     1RW   2 fakeram7_256x256 and 2 fakeram7_256x32 each
RTB (read lanes)                    128 x 128     1R1W  2 fakeregfile_128x64
RDB (read lanes)                    128 x 512     1R1W  8 fakeregfile_128x64
WDB (write lanes)                   128 x 512     1R1W  8 fakeregfile_128x64
WTB (write lanes)                   128 x 128     1R1W  2 fakeregfile_128x64
Line RAM (read lanes)               128 x 34      1R1W  1 fakeregfile_128x64
Log RAM (read lanes)                128 x 44      1R1W  1 fakeregfile_128x64
MAC key table (write MAC unit)      144 x 256     1R1W  8 fakeregfile_128x64
=================================== ============= ===== ===========================================

The write output buffer (34 lines), the error log (16 entries), the small per-tag tables and the RMW merge buffer (16 x 576 and 16 x 128 for T0) stay in flops.

The macro mapping is selected by the define ``IME_SYNTH_MACROS``, which only ``make synth`` sets, and simulation uses the flop model of each wrapper. A macro's read data is not held after a write or an idle cycle, so each wrapper keeps its last read word in a register and muxes it out, which matches the flop model. Note that the register file's Liberty view says nothing about a read and a write of one address in the same cycle, so the wrapper's old-data behaviour for that case holds for the flop model only.

Paths between units
-------------------

``make synth`` times each unit on its own with 30% of the period as input and output delay on every port. It then synthesizes the top's own gates with the units as black boxes, links the unit netlists under them and times the whole engine in one OpenSTA run at the slow corner against the same 2,353 ps clock. In that run the port delays apply only at the ports of ``ime_top``, so a path between two units is timed with the real logic on both sides, and the RAM macros are timed from their Liberty views. ``make synth UNITS=top`` repeats only the top run from the unit netlists already built, so a changed unit can be re-timed in place. The linked top takes about 6.5 GB in OpenSTA, and the top run does not start on a machine with less than 7,000 MB free (``TOP_MB``).

=================================== =============
Top run (``make synth``)            Result
=================================== =============
Worst setup slack                   +30.9 ps
Total negative slack                0
Failing endpoints                   0
Worst slack between two units       +30.9 ps
=================================== =============

The worst path of the whole engine is also the worst path between two units. The run took 532 s and 6.5 GB in OpenSTA.

The worst path between two units (+30.9 ps) is the loop of the RDB read request and grant. It starts at the R order queue's read pointer in the coherent intake, leaves it as the RDB request after 24 cells (1,143 ps), crosses the read lanes' grant in 3 cells (148 ps) and ends at the tail flags of the I/O intake's R order queue after 22 more (1,022 ps). The same loop from the I/O intake has +97.6 ps. The completion tag of the read lanes into the R order queues, the worst path of release 1.0, has +415.2 ps. Each intake sends its opens (``o_rd_open``, ``o_wr_open``) and their epoch bits to the key store from flops, so they are not in the table. The W-K1 lookup request leaves the write lanes from flops, so the tweak engine's early tag ends inside the write lanes and does not reach the key store in the same cycle.

The table lists every unit output that reaches another unit and is not driven straight from a flop or a RAM macro. A buffer or an inverter after the flop is not counted as logic. The top run derives the list from the linked netlists (``syn/cross.tcl``) and writes it to ``signals.txt`` in its build folder. For each unit output that reaches an input of another unit, directly or through the top's gates, the driver is followed back through buffers and inverters. The slack of a bus is the least slack on the first gates it drives in the receiving units, which only paths through the bus reach, and the worst path through that gate gives the cells and delay spent in each unit on the way.

- *logic after a flop* means that the worst path through the bus starts at a flop or a RAM macro of the sending unit.
- *logic from X* means that the worst path enters the sending unit at an input and starts at X (a top port or another unit).
- *wired from i_x* means that the output is the unit's input with no gate between them.
- In the path column each unit on the worst path shows its cells and picoseconds, and *port 706* is the input delay of a top port.

================================== ===================================================================== ============================ =============================================================================================== ==========
Signal (bits)                      To                                                                    Driver                       Worst path (cells/ps per unit)                                                                  Slack (ps)
================================== ===================================================================== ============================ =============================================================================================== ==========
``intake0.o_rdb_req``              read_lanes                                                            logic after a flop           intake0 24/1143 > read_lanes 3/148 > intake1 22/1022                                            30.9
``read_lanes.o_rdb_gnt`` (2)       intake0, intake1                                                      logic from intake0           intake0 24/1143 > read_lanes 3/148 > intake1 22/1022                                            30.9
``intake1.o_rdb_req``              read_lanes                                                            logic after a flop           intake1 22/1103 > read_lanes 3/111 > intake0 24/1023                                            97.6
``intake1.o_wr_line`` (73)         regulator, rekey                                                      logic after a flop           intake1 6/322 > rekey 18/700 > regulator 8/256 > tracker 20/783                                 272.9
``regulator.o_wr_adm_line`` (75)   read_lanes, rmw_engine, tracker, tweak_engine, write_lanes            logic from intake1           intake1 6/322 > rekey 18/700 > regulator 8/256 > tracker 20/783                                 272.9
``rekey.o_cand_remap`` (4)         regulator                                                             logic from intake1           intake1 6/322 > rekey 18/700 > regulator 8/256 > tracker 20/783                                 272.9
``intake0.o_wr_line`` (71)         regulator, rekey                                                      logic after a flop           intake0 7/363 > rekey 18/679 > regulator 8/224 > tracker 20/783                                 284.8
``csr.o_cmd_kid`` (9)              key_unit                                                              wired from ``i_pwdata``      port 706 > key_unit 9/395 > csr 6/210 > top 1/0                                                 336.5
``key_unit.o_cmd_allowed``         csr                                                                   logic from ``i_pwdata``      port 706 > key_unit 9/395 > csr 6/210 > top 1/0                                                 336.5
``regulator.o_wr_adm_valid``       key_store, read_lanes, rmw_engine, tracker, tweak_engine, write_lanes logic from intake1           intake1 6/322 > rekey 18/700 > regulator 8/256 > top 2/98 > write_lanes 2/561                   366.1
``rekey.o_cand_dst`` (4)           regulator                                                             logic from intake0           intake0 7/359 > rekey 11/577 > regulator 6/235 > tracker 20/783                                 380.3
``read_lanes.o_done_tag`` (7)      intake0, intake1                                                      logic after a flop           read_lanes 7/448 > intake1 34/1481                                                              415.2
``regulator.o_wr_grant`` (2)       csr, intake0, intake1                                                 logic from intake1           intake1 6/312 > rekey 12/517 > regulator 3/172 > csr 16/847                                     485.7
``rekey.o_cand_wait`` (4)          regulator                                                             logic from intake1           intake1 6/312 > rekey 12/517 > regulator 3/172 > csr 16/847                                     485.7
``csr.o_cmd_we``                   key_unit                                                              logic from ``i_pwdata``      port 706 > key_unit 9/395 > csr 2/85 > key_unit 16/652                                          507.6
``csr.o_cmd_op`` (2)               key_unit                                                              wired from ``i_pwdata``      port 706 > key_unit 3/190 > csr 6/210 > top 1/0                                                 541.0
``regulator.o_rd_grant`` (2)       csr, intake0, intake1, key_store                                      logic from intake0           intake0 1/114 > rekey 10/555 > regulator 2/120 > intake0 23/984                                 571.1
``intake0.o_rdb_tag`` (7)          read_lanes                                                            logic after a flop           intake0 21/976 > read_lanes 12/726                                                              627.9
``intake1.o_rdb_tag`` (7)          read_lanes                                                            logic after a flop           intake1 20/950 > read_lanes 12/745                                                              634.5
``rekey.o_cand_ptr_wait`` (4)      regulator                                                             logic from intake0           intake0 7/357 > rekey 8/356 > regulator 4/139 > csr 16/844                                      637.9
``tweak_engine.o_wk2_kid`` (9)     key_store                                                             logic from intake1           intake1 6/322 > rekey 19/708 > regulator 7/302 > tweak_engine 2/74 > key_store 7/241            688.0
``intake1.o_ar_kid`` (9)           key_store                                                             wired from ``i_aruser``      port 706 > key_store 14/623 > intake1 10/325                                                    688.6
``key_store.o_flag_valid`` (6)     intake0, intake1, rekey                                               logic from ``i_s1_aruser``   port 706 > key_store 14/623 > intake1 10/325                                                    688.6
``intake0.o_ar_kid`` (9)           key_store                                                             wired from ``i_aruser``      port 706 > key_store 14/600 > intake0 10/334                                                    703.2
``tracker.o_rmw_rel_cnt`` (4)      regulator                                                             logic after a flop           tracker 13/645 > regulator 24/957                                                               731.6
``key_store.o_info_xts256``        csr                                                                   logic from csr               csr 1/103 > key_store 13/567 > csr 4/235 > top 1/0                                              741.3
``tweak_engine.o_wk2_req``         key_store                                                             logic from intake1           intake1 6/322 > rekey 18/700 > regulator 8/256 > top 2/98 > tweak_engine 2/78 > key_store 3/106 743.6
``regulator.o_job_grant``          rekey                                                                 logic from intake0           intake0 7/357 > regulator 12/572 > rekey 16/630                                                 787.0
``csr.o_rekey_ctrl_valid``         rekey                                                                 logic from ``i_paddr``       port 706 > csr 7/319 > rekey 14/498                                                             809.0
``intake1.o_aw_kid`` (9)           key_store                                                             wired from ``i_awuser``      port 706 > key_store 15/587 > intake1 9/227                                                     814.3
``intake1.o_wr_valid``             regulator, rekey                                                      logic after a flop           intake1 6/315 > top 2/44 > rekey 4/118 > regulator 8/256 > tracker 20/783                       817.8
``key_store.o_info_integrity``     csr                                                                   logic from csr               csr 1/103 > key_store 13/570 > csr 3/142 > top 1/0                                              831.5
``key_store.o_info_valid``         csr                                                                   logic from csr               csr 1/92 > key_store 14/553 > csr 3/168 > top 1/0                                               833.4
``intake0.o_wr_valid``             regulator, rekey                                                      logic after a flop           intake0 7/357 > top 2/61 > rekey 2/79 > regulator 8/228 > tracker 20/766                        843.1
``read_lanes.o_rk1d_epoch``        key_store                                                             logic from ds_port           ds_port 1/135 > read_lanes 12/508 > key_store 18/842                                            847.6
``key_store.o_flag_xts256`` (6)    intake0, intake1, rekey                                               logic from ``i_s1_aruser``   port 706 > key_store 13/631 > intake1 6/121                                                     875.7
``rekey.o_hole_line`` (34)         csr                                                                   logic from csr               csr 1/94 > rekey 10/389 > csr 6/284 > top 1/0                                                   880.2
``read_lanes.o_rk1d_req``          key_store                                                             wired from ``i_r_valid``     ds_port 13/557 > top 1/44 > key_store 18/848                                                    884.1
``key_store.o_flag_integrity`` (6) intake0, intake1, rekey                                               logic from ``i_s1_aruser``   port 706 > key_store 14/640 > intake1 5/102                                                     886.2
``intake0.o_aw_kid`` (9)           key_store                                                             wired from ``i_awuser``      port 706 > key_store 14/597 > intake0 5/102                                                     928.6
``rekey.o_hole_valid``             csr                                                                   logic from csr               csr 1/106 > rekey 7/286 > csr 7/327 > top 1/0                                                   928.6
``csr.o_kd_we``                    key_unit                                                              logic from ``i_pwrite``      port 706 > csr 5/274 > key_unit 9/402                                                           952.3
``ds_port.o_ar_ready``             tracker                                                               logic from ``i_m_arready``   port 706 > ds_port 3/126 > tracker 15/534                                                       968.5
``csr.o_rekey_ctrl`` (4)           rekey                                                                 wired from ``i_pwdata``      port 706 > rekey 17/646                                                                         980.4
``regulator.o_rd_adm_line`` (51)   key_store, read_lanes, tracker, tweak_engine                          logic from rekey             rekey 20/808 > regulator 8/261 > tracker 8/292                                                  984.3
``tracker.o_wr_adm_tag`` (7)       tweak_engine, write_lanes                                             logic from intake0           intake0 7/357 > regulator 12/553 > tracker 5/324 > tweak_engine 3/100                           1000.2
``tweak_engine.o_rk2_kid`` (9)     key_store                                                             wired from ``i_rd_kid``      rekey 20/808 > regulator 6/293 > key_store 3/201                                                1000.3
``tracker.o_fetch_take``           rmw_engine                                                            logic from ``i_m_arready``   port 706 > ds_port 3/110 > tracker 6/209 > rmw_engine 9/301                                     1008.4
``ds_port.o_w_ready``              write_lanes                                                           logic from ``i_m_wready``    port 706 > ds_port 4/168 > write_lanes 12/452                                                   1019.5
``tweak_engine.o_rk2_req``         key_store                                                             wired from ``i_rd_valid``    rekey 20/808 > regulator 8/261 > top 2/71 > key_store 3/129                                     1033.9
``regulator.o_rd_adm_valid``       read_lanes, tracker, tweak_engine                                     logic from intake0           intake0 1/114 > rekey 10/555 > regulator 3/215 > tracker 9/414                                  1036.7
``rekey.o_req_valid``              regulator                                                             logic from key_store         key_store 1/94 > rekey 2/40 > regulator 8/380 > tracker 20/764                                  1057.0
``regulator.o_wr_adm_port``        tracker                                                               logic from intake1           intake1 6/311 > rekey 14/591 > regulator 3/130 > tracker 6/252                                  1060.4
``tracker.o_wr_rel_cnt`` (4)       regulator                                                             logic after a flop           tracker 6/325 > regulator 24/921                                                                1085.4
``rekey.o_held``                   csr, key_unit                                                         logic after a flop           rekey 3/159 > key_unit 4/175 > csr 6/210 > top 1/0                                              1103.1
``key_unit.o_sw_k2`` (256)         key_store                                                             logic after a flop           key_unit 11/697 > key_store 9/489                                                               1117.2
``read_lanes.o_done_valid``        intake0, intake1                                                      logic after a flop           read_lanes 6/417 > intake0 18/790                                                               1126.1
``read_lanes.o_rk1d_close``        key_store                                                             wired from ``i_r_fetch``     ds_port 1/104 > top 2/47 > read_lanes 3/175 > key_store 18/852                                  1153.7
``tweak_engine.o_wk2_epoch``       key_store                                                             logic from intake0           intake0 7/357 > regulator 12/553 > tweak_engine 2/78 > key_store 6/167                          1179.5
``tracker.o_job_rel_cnt`` (2)      regulator                                                             logic after a flop           tracker 11/554 > regulator 15/568                                                               1208.6
``key_unit.o_sts`` (6)             csr, rekey                                                            logic from key_store         key_store 1/101 > key_unit 2/81 > csr 4/232 > top 1/0                                           1232.8
``key_unit.o_sw_k1`` (256)         key_store                                                             logic after a flop           key_unit 11/677 > key_store 9/383                                                               1243.1
``csr.o_kd_idx`` (4)               key_unit                                                              wired from ``i_paddr``       port 706 > key_unit 9/365                                                                       1262.9
``key_unit.o_kd_allowed``          csr                                                                   logic after a flop           key_unit 4/202 > csr 5/177 > top 1/0                                                            1268.1
``tweak_engine.o_rt_start``        tracker                                                               logic after a flop           tweak_engine 2/134 > tracker 24/916                                                             1284.0
``tracker.o_wr_adm_tag``           tweak_engine, write_lanes                                             wired from ``i_wr_adm_line`` intake0 7/357 > regulator 12/553 > write_lanes 3/94                                             1299.0
``regulator.o_wr_adm_mask`` (64)   rmw_engine                                                            logic from intake0           intake0 7/357 > regulator 12/552 > rmw_engine 4/126                                             1299.8
``write_lanes.o_out_data`` (512)   ds_port                                                               logic after a flop           write_lanes 20/876 > ds_port 5/119                                                              1348.9
``write_lanes.o_out_mac`` (32)     ds_port                                                               logic after a flop           write_lanes 20/876 > ds_port 5/119                                                              1348.9
``regulator.o_wr_adm_data`` (512)  rmw_engine, write_lanes                                               logic from intake0           intake0 7/357 > regulator 10/483 > rmw_engine 4/128                                             1366.7
``write_lanes.o_out_tag`` (8)      ds_port                                                               logic after a flop           write_lanes 20/876 > ds_port 3/59                                                               1398.4
``read_lanes.o_rmac_kid`` (9)      key_store                                                             logic from ds_port           ds_port 1/135 > read_lanes 12/523 > key_store 6/264                                             1422.2
``read_lanes.o_rk1d_kid`` (9)      key_store                                                             logic from ds_port           ds_port 1/135 > read_lanes 12/524 > key_store 7/244                                             1431.2
``write_lanes.o_out_line`` (34)    ds_port                                                               logic after a flop           write_lanes 20/875 > ds_port 2/34                                                               1434.8
``read_lanes.o_query_tag`` (7)     mac_check                                                             logic after a flop           read_lanes 5/273 > mac_check 15/619                                                             1451.0
``csr.o_kd_wdata`` (32)            key_unit                                                              wired from ``i_pwdata``      port 706 > key_unit 4/169                                                                       1459.4
``key_unit.o_sw_mac`` (256)        key_store                                                             logic after a flop           key_unit 8/394 > key_store 9/429                                                                1479.8
``key_unit.o_sw_k1d`` (256)        key_store                                                             logic after a flop           key_unit 9/443 > key_store 9/378                                                                1481.3
``read_lanes.o_rmac_epoch``        key_store                                                             logic from ds_port           ds_port 1/135 > read_lanes 12/496 > key_store 6/217                                             1495.9
``ds_port.o_r_valid``              read_lanes, tracker                                                   logic after a flop           ds_port 13/557 > top 1/44 > read_lanes 1/42 > rmw_engine 5/182                                  1509.4
``read_lanes.o_t0_req``            rmw_engine                                                            logic from ds_port           ds_port 13/557 > top 1/44 > read_lanes 1/42 > rmw_engine 5/182                                  1509.4
``csr.o_cmd_xts256``               key_unit                                                              wired from ``i_pwdata``      port 706 > key_unit 3/82                                                                        1546.9
``csr.o_cmd_integrity``            key_unit                                                              wired from ``i_pwdata``      port 706 > key_unit 3/81                                                                        1547.0
``read_lanes.o_rmac_req``          key_store                                                             logic from ds_port           ds_port 12/552 > top 1/41 > read_lanes 1/39 > key_store 3/123                                   1547.1
``rekey.o_req_line`` (2)           regulator                                                             wired from ``i_epoch``       key_store 1/114 > regulator 1/59 > tracker 16/596                                               1565.9
``read_lanes.o_done_err``          intake0, intake1                                                      logic after a flop           read_lanes 8/383 > intake1 7/283                                                                1678.6
``ds_port.o_err_valid``            csr                                                                   logic after a flop           ds_port 4/201 > csr 10/445                                                                      1687.5
``key_unit.o_sw_req``              key_store                                                             logic after a flop           key_unit 7/338 > key_store 9/292                                                                1703.6
``tweak_engine.o_rk2_epoch``       key_store                                                             wired from ``i_rd_epoch``    csr 1/103 > regulator 7/382 > key_store 5/155                                                   1705.3
``regulator.o_wr_adm_job``         key_store                                                             logic from job_open_r$_SDFF_PN0_ top 1/107 > key_store 12/514                                                                    1712.4
``read_lanes.o_t0_tag`` (4)        rmw_engine                                                            wired from ``i_r_tag``       ds_port 1/135 > rmw_engine 12/478                                                               1720.5
``regulator.o_rd_adm_port``        read_lanes, tracker                                                   logic from csr               csr 1/103 > regulator 7/364 > tracker 4/142                                                     1735.7
``read_lanes.o_done_data`` (512)   intake0, intake1                                                      logic after a flop           read_lanes 10/472 > intake1 4/132                                                               1740.9
``intake0.o_wr_data`` (512)        regulator                                                             logic after a flop           intake0 7/351 > regulator 2/100 > rmw_engine 4/128                                              1754.5
``key_unit.o_sw_valid``            key_store                                                             logic after a flop           key_unit 5/272 > key_store 8/317                                                                1756.0
``read_lanes.o_query_fetch``       mac_check                                                             logic after a flop           read_lanes 4/190 > mac_check 11/382                                                             1761.2
``intake0.o_old_pending``          key_store                                                             logic after a flop           intake0 3/204 > top 1/36 > key_store 9/320                                                      1773.9
``intake1.o_old_pending``          key_store                                                             logic from intake0           intake0 3/204 > top 1/36 > key_store 9/320                                                      1773.9
``write_lanes.o_out_valid``        ds_port                                                               logic after a flop           write_lanes 4/243 > ds_port 8/310                                                               1791.3
``ds_port.o_b_valid``              tracker                                                               logic after a flop           ds_port 2/132 > tracker 9/398                                                                   1804.3
``intake1.o_wr_data`` (512)        regulator                                                             logic after a flop           intake1 6/311 > regulator 1/74 > rmw_engine 4/128                                               1820.8
``intake0.o_wr_mask`` (64)         regulator                                                             logic after a flop           intake0 6/303 > regulator 3/89 > rmw_engine 4/126                                               1826.0
``read_lanes.o_rdb_data`` (512)    intake0, intake1                                                      logic after a flop           read_lanes 8/378 > intake0 4/126                                                                1840.5
``read_lanes.o_fetch_tag`` (4)     rmw_engine                                                            logic after a flop           read_lanes 7/456 > rmw_engine 1/0                                                               1841.5
``intake1.o_wr_mask`` (64)         regulator                                                             logic after a flop           intake1 6/312 > regulator 2/53 > rmw_engine 4/127                                               1843.4
``rmw_engine.o_fetch_line`` (34)   tracker                                                               logic after a flop           rmw_engine 9/392 > tracker 4/102                                                                1850.7
``read_lanes.o_fetch_data`` (512)  rmw_engine                                                            logic after a flop           read_lanes 10/468 > rmw_engine 1/0                                                              1855.1
``write_lanes.o_rmw_read_en``      rmw_engine                                                            logic after a flop           write_lanes 2/123 > rmw_engine 7/276                                                            1934.2
``read_lanes.o_fetch_err``         rmw_engine                                                            logic after a flop           read_lanes 8/383 > rmw_engine 1/0                                                               1934.5
``intake0.o_rd_line``              regulator                                                             logic from key_store         key_store 1/114 > intake0 1/45 > regulator 2/73 > key_store 6/171                               1941.3
``intake1.o_rd_line``              regulator                                                             logic from key_store         key_store 1/114 > intake1 1/45 > regulator 1/52 > key_store 6/171                               1961.5
``read_lanes.o_beat_line`` (34)    mac_check                                                             logic after a flop           read_lanes 7/372 > mac_check 1/0                                                                1961.6
``write_lanes.o_fwd_data`` (512)   read_lanes                                                            logic after a flop           write_lanes 6/332 > read_lanes 1/0                                                              1970.6
``write_lanes.o_mkey_we``          mac_gen                                                               logic after a flop           write_lanes 2/133 > mac_gen 2/163                                                               2007.0
``read_lanes.o_fetch_valid``       rmw_engine                                                            logic after a flop           read_lanes 5/255 > rmw_engine 2/31                                                              2048.0
``write_lanes.o_wmac_req``         key_store                                                             logic after a flop           write_lanes 2/131 > key_store 3/123                                                             2049.1
``ds_port.o_err``                  csr                                                                   logic after a flop           ds_port 3/153 > csr 3/94                                                                        2087.1
``read_lanes.o_query_valid``       mac_check                                                             logic after a flop           read_lanes 3/150 > mac_check 3/100                                                              2093.5
``read_lanes.o_fetch_cause`` (4)   rmw_engine                                                            wired from ``i_cause``       mac_check 1/103 > rmw_engine 1/0                                                                2229.2
================================== ===================================================================== ============================ =============================================================================================== ==========

Share regulator
---------------

- Each admission point runs weighted deficit round-robin between the ports with the PORTn_SHARE weights. A line costs one unit, and a port that is not eligible loses its turn and its remaining credit.
- Each port has a token bucket that both admission points draw on, and a line is admitted only against a token. For CAP from 1 to 4,095 the bucket holds D = 1 + floor(CAP / 512) lines (1 to 8) and refills CAP - D + 1 lines per 4,096 cycles. The refill is added every cycle to a 12-bit fraction and each carry is one line, so no divide is needed. A CAP of 0 gives an empty bucket with no refill, and a CAP of 4,096 bypasses the bucket.
- The fraction stands still while the bucket is full and the port admits nothing. A full bucket therefore always refills again from just after a carry, and any 4,096 consecutive cycles hold at most D lines from the bucket and D - 1 less than the refill, which is CAP. With a constant increment every 4,096 advancing cycles give exactly CAP - D + 1 carries, so a port that is admitted whenever it has a token keeps at most one token and admits at least CAP - D lines in any window. CAP below the old bucket depth of 16 needs no special case, because D is 1 for every CAP below 512.
- The regulator keeps the CAP of the previous cycle. In the cycle in which a new CAP is first seen, which is the first cycle after the APB access phase, the bucket is cut to the new depth and the fraction is cleared, and the refill registered for the next cycle uses the new CAP. Every window that starts in the second cycle after the access phase then obeys the new CAP, whatever the old CAP left behind.
- We chose a small depth because it is paid for in the floor of a saturated port. The depth still covers a port that waits for its turn for a few cycles, and over seeds 1 to 40 of ``reg_cap_window`` (``make test TEST=reg_cap_window SEED=n``) a saturated capped port admitted no fewer than CAP - 8 lines in any window with the other port idle, and no fewer than CAP - 9 against a port of a third of its weight.
- The read-tag quota applies at all times. Port p is not admitted for a read while held_rd[p] x (w0 + w1) >= 128 x w_p. The left side is a running register stepped by w0 + w1 on each allocation and free, so the admission cycle holds only a compare.
- Each port keeps 8 read tags that the other port cannot take, because read tags are held until the upstream R beat and a master that holds RREADY low must not starve the other port.
- Write and RMW quotas apply only while the other port has a line waiting at that admission point. One port alone can then fill the write pool, which the single-port write throughput target needs. Write tags are freed at the controller's B, so they need no reserve.

The regulator's properties are proved with SymbiYosys by ``formal/regulator/regulator.sby`` on the unit with a 16-cycle window and a bucket of at most 4 lines, and every other size as built. The weights are fixed at any value per trace, and CAP may change in any cycle. The same properties are bound into the regulator testbench at full size.

=============================================================== ============== =====================
Property                                                        Task           Method
=============================================================== ============== =====================
No admission without a token, bucket within its depth           bucket         k-induction, depth 4
At most CAP lines in any window after the CAP was seen          bucket         k-induction, depth 4
Deficit credit from 1 to the turn port's weight                 arbiter        abc pdr
An eligible port is admitted within 16 cycles                   arbiter        abc pdr
Read quota, read reserve of 8, write and RMW quotas, pool sizes quota          k-induction, depth 4
Job: no grant without a token, at most CAP lines in any window  bucket         k-induction, depth 4
Job: no write grant in the cycle after a job grant              arbiter        abc pdr
Job: a job that requests alone waits at most one cycle          arbiter        abc pdr
Job: a grant leaves the RMW pool within its size                quota          k-induction, depth 4
=============================================================== ============== =====================

The window check is a shift register of the last 16 admissions per port in the checker, with helper properties that bound every slice of it by the bucket and the carries still to come. Each property but the read reserve has a planted fault in ``formal/regulator/faults.tsv`` (the job's five among them), and ``make formal`` applies each fault to a copy of the sources and expects its property to fail. A bucket or arbiter fault runs under abc pdr, which finds a counterexample of any length, and a quota fault as a bounded search of 24 cycles, because abc pdr is slow on the quota products. The two window cap faults (``refill_at_cap`` and ``change_keeps_tokens``) are also bounded searches, with abc bmc3 to depth 40. pdr took 382 and 527 CPU seconds on them and returned traces of 25 and 35 frames, while bmc3 finds a 19-frame trace for each in about 5 CPU seconds. Note that no fault in the reserve logic alone can break the reserve, because the read quota already stops a port at 128 x 15 / 16 = 120 read tags, which leaves 8 for the other port.

Flow control
------------

- Each intake holds its ready signals low when its queues are full, in reset, during the scrub and in the two switch cycles.
- Admission skips a port whose tag pool, quota or tokens are exhausted, so the other port keeps flowing.
- Downstream AR or AW backpressure fills the issue queue and then the write output buffer. Output credits then stop lane entry, and tags run out, which stops admission. The lanes themselves never stall.
- The engine drops ``m_rready`` only in the two switch cycles and while an R beat waits for its tweak. ``m_bready`` is always high.
- Upstream R backpressure holds data in the RDB until the port's read tags run out. Upstream B backpressure holds only B slots. A read completes for the CAM when the controller returns it, so an upstream stall never delays a write to the same line.

Errors
------

A failed line gets SLVERR on its R beats or in its burst's B, and it never reaches the controller when the failure is found before issue. It pushes {address, key ID, port, direction, cause} into the 16-entry error log, which counts the entries it loses. A failed read returns zero data. The other lines of an I/O burst are read or written normally.

Causes found at the handshake (UNSUPPORTED, KID_RANGE, KID_INVALID, first one wins) fail the whole request without a CAM entry. A KEY_UE on a k2 word is found before issue, and the op is handled in the CAM as described under line ordering. A KEY_UE on the R-K1D word of a read is found after the controller returned the line, so the read already completed in the CAM and only its response changes. A KEY_UE on W-K1 is found at lane entry, before the AW.

Reset
-----

There is one clock domain, and the controller and both upstream masters are reset together with the engine, so no transfer crosses a reset. A reset clears all control state, drops every request in flight and clears every key valid flag, and then the scrub runs. As a defence, a downstream R or B whose ID has no request outstanding is accepted, dropped and logged as STRAY. Firmware must program its keys again after a reset.

Protocol models
---------------

The line ordering, the read-modify-write and the key switch are model-checked in Murphi with rumur. ``make model`` runs all three models, and ``line_order.m`` twice, outside CI. Each model is message-level and atomic per step. Steps interleave in every order, which covers every relative timing of the real pipeline but not its exact cycles.

``line_order.m`` follows line ops from admission through the CAM, the controller and the upstream response. It checks the following:

- no two ops of one line are sent out of admission order, except two reads,
- no read is sent while an older write of its line is in flight or waiting,
- a write is sent only when nothing is in flight on its line and nothing older waits,
- every read returns the last successful write admitted before it,
- the CAM counts and wait lists match the ops, and no stale tag is completed or woken,
- every op completes exactly once, there is no deadlock, and from every state all ops can complete.

The line-order model also has read-after-write forwarding. Each CAM entry keeps its youngest write-type op (tag, whether it is a full-line host write, served key ID, forward flag, keys-good bit). Every newer write replaces it, and its completion or its drop clears it. A write is issued only after its keys-good event, and before that event it can still fail with KEY_UE, after which it never gets one. A read that hits an entry takes two steps, a compare that decides the forward outcome and an update that inserts the read or, for a forwarded read, does nothing. Completions, drops, wake-ups and keys-good events can fall between the two. A read is forwarded when the youngest write-type op is a host write with its keys-good bit and flag set and the read's served key ID. The forwarded read takes no entry, sends no AR and reads WDB-F at the write's tag in a later step. Its R-K2 word can fail, which makes it SLVERR and sends nothing to the CAM. A write tag whose B is taken goes back to the pool only after the WDB-F read of every read forwarded from it. Besides the checks above, the model checks the following:

- a forwarded read returns the line and the key ID of the youngest write admitted before it on its line, and never the data of a write that failed before it was issued,
- no valid entry is left without an op, unless a lookup that inserts into it is between its two steps,
- the youngest write of an entry names a write-type op that is still on that entry.

With forwarding on, two lines do not fit the time, so ``make model`` runs ``line_order.m`` as committed, with 1 line and forwarding, and again with 2 lines and ``FORWARDING`` false. The second copy is made by sed in the build folder. Without forwarding a read that hits an entry is inserted at admission, a write is sent without a keys-good event, and the youngest-write fields and WDB-F stay undefined. That run has exactly the 953,757 states of the model before forwarding was added. A CAM lookup that ignores the line address fails it in one step, while the one-line run passes with that fault.

``rmw_order.m`` has the same rules with RMW tags added. An RMW enters the CAM as a write at admission, sends its fetch at its grant, merges the fetched line and sends the write of the merged line at lane entry, and the controller's B completes it. A fetch error or a bad R-K1D word at the fetch return, or a bad W-K1 word at lane entry, aborts it. The abort is its CAM completion, taken as a separate step, and the tag is freed after it. A bad W-K2 word is handled as for a write. Every write and RMW gets a fresh line value at admission, and for an RMW that value stands for its bytes merged into the line that the older ops left. Besides the checks above, the model checks the following:

- every fetch returns exactly the line that the writes and RMWs admitted before it left, and an RMW never loses bytes of an older one,
- a failed RMW sends no write, the line is unchanged at its abort, and younger reads and fetches see the line as it was before it,
- a write-type op never has its fetch or its write at the controller together with another op of its line,
- a free tag is named by no wait list, no link and no controller request.

``key_switch.m`` follows requests from their handshake through the intake, their admission and every key read of every line, against PROGRAM, RANDOM and ZEROIZE commands and an entropy source that can stop for good. A line is counted from its admission, in the retiring epoch if its request is marked old and in the current epoch otherwise. S+1 marks every request of the switched key ID that still waits in the intake, and the command ends when the retiring count is zero and no request is marked. A master can hold a one-line request in the intake for good, with no fairness assumed for it. It lets go only after a switch of the request's own key ID has marked it, because that command must wait for it. The model checks the following:

- every key read of a request returns the one key that applied at its handshake,
- a request waiting in the intake holds the key it will be admitted with, which is the shadow key when it is marked and the bank key otherwise,
- no op of an old epoch reads after the shadow is cleared,
- old marks are only on requests of the key ID whose command drains,
- the two counters match the admitted lines, and no switch starts while the previous one drains,
- from every state the running command can complete, although a held request never moves before it is marked, and every request that is not held can complete.

Two cover points must each be reached, or the run fails. In the first, a command ends while a request of another key ID is held that has waited since before the switch. In the second, a request held across such a command meets a command on its own key ID and is marked. With lines counted from the handshake instead, neither point is reached, and with the points removed the command check fails. The shortest case has 9 steps. Key ID 1 is programmed, a read of key ID 1 is handshaken and held, the command ends, and a program of key ID 0 then waits for ever on the held read, which is counted in the retiring epoch.

The key-switch model also has forwarding. A request is a read or a write, and a write has one line. A write line sets its forward flag at its W-K2 read unless it uses the retiring-key shadow, closes its count at W-K1 and is then held until its B, so any number of commands, a zeroize among them, can switch its key ID while it is held. S+1 clears the flag of every write line of the switched key ID. A read line not yet admitted can be forwarded from any held write line of its key ID whose flag is set, provided the read does not use the shadow. The forwarded line then waits for its forward outcome and its R-K2 result in either order, and its R-K2 word can fail. The model also checks the following:

- a forwarded read is served with the key that its write used,
- a forward flag is set exactly when its write's key is still the current key of its key ID, so a switch of another key ID never clears it,
- a forwarded read closes its count once, after both its outcome and its R-K2 result, and every count returns to zero without wrapping.

================ ======================================================================================================== ========= =============
Model            Size                                                                                                     States    CPU time
================ ======================================================================================================== ========= =============
``line_order.m`` 1 line, 2 read and 2 write tags, 2 CAM entries, 4 line values, 2 key IDs                                 151,680   about 15 s
``line_order.m`` 2 lines without forwarding, 2 read and 2 write tags, 2 CAM entries, 4 line values                        953,757   about 2.6 min
``rmw_order.m``  1 line, 2 read, 1 write and 2 RMW tags, 1 CAM entry, 4 line values                                       1,009,845 about 3 min
``key_switch.m`` 2 key IDs, 2 requests (reads of 1 or 2 lines, writes of 1, one held), 2 key reads per line, 4 key values 1,971,300 about 3.5 min
================ ======================================================================================================== ========= =============

No model found an error. CPU time is the total over all verifier threads, so each finishes inside five minutes even on one core. The proof of the liveness properties runs on one thread after the search, so the key-switch model also takes about 2 minutes of wall time. Its two request slots are a scalarset, so states that differ only in the order of the slots are counted once. The RMW model is the smallest in which an RMW meets a read, a write and another RMW on one line.

Forwarding made the line-order and key-switch models smaller than before. The line-order model with forwarding has 1 line, and the key-switch model had 3 requests of 1 or 2 lines (2,299,336 states). These sizes did not finish inside five minutes:

- line order with forwarding, 2 lines, had passed 4.8 million states after 5 minutes on two threads, and 1.2 million after 3 minutes with the second line kept to key ID 0 and host writes,
- line order with 1 line and 3 read tags had passed 1.2 million states after 3 minutes, and with 3 write tags 0.8 million after 2 minutes, each with its queue still growing,
- key switch with 3 requests of one line each explored 3.5 million states in 3 minutes, in an earlier version that dropped the keys of held writes sooner, and was still proving liveness a minute later,
- key switch with holds on any request at any time, two at once included, had 3,073,524 states and took 5.0 minutes on one thread.

With the RMW tags set to zero, the rules of ``rmw_order.m`` gave the same 953,757 states as the two-line ``line_order.m`` before forwarding was added.

The models leave out the following:

- Port identity. The CAM sees only the two admission points, so the line-order models have one read and one write admission per step from either port.
- The CAM's pipeline (lookup, compare and update stages, forwarding, the two wake slots). The CAM testbench covers it cycle by cycle. The line-order model splits only a read's lookup into compare and update, and admits nothing while a read is between them, so a lookup never meets another lookup in the update stage.
- Forwarding on two lines. Entries of two lines, and a tag reused by a write of another line, are left to the CAM proofs and the top tests. The model's WDB-F also holds the line of each word, so a forwarded read that takes another line's data would fail the check.
- Writes of two key IDs in ``line_order.m``. Every write is served with key ID 0 and reads with key ID 0 or 1, which gives both results of the key ID compare.
- Forward flags cleared by a switch in ``line_order.m``. There a write's flag is chosen at admission (a host write that uses the shadow has it clear), and the clear at S+1 is checked in ``key_switch.m``.
- Holds in ``key_switch.m`` other than one one-line request before its admission. A two-line read whose second line waits after the first was admitted, and a second held request, wait only for a finite number of steps.
- Intake order. Requests are admitted in any order, so nothing waits behind a held request. A request queued behind it in the same intake would be a second held request.
- Line addresses in ``key_switch.m``. A read may be forwarded from any held write of its key ID, which covers every youngest write of its line.
- The cycle count of the write tag's return delay. The model returns the tag after the WDB-F reads of its forwarded reads, and the RTL assertion checks that the fixed delay covers them.
- The forwarding enable bit, PORTn_RD_FWD, the FDB and the read-data arbiter, and DS_WR after a write forwarded.
- A second line in the RMW model. The RMW does not change how entries are taken and freed, and ``line_order.m`` covers two lines without forwarding. There the wait list check also rejects a tag that sits in two lists, because every listed op must name its own entry.
- The byte mask. The merge is a fresh value, so the RMW model checks that the fetch sees the right line but not which bytes survive. The RMW engine tests check the merge itself.
- The RMW engine's fetch pick, the AR stage alternation and the lane entry pointer, which decide only when an op moves.
- B slots, the upstream B and the log entry of a failed RMW.
- The three key reads of an RMW against key commands. ``key_switch.m`` has two key reads per line.
- KEY_DATA staging, the k1 equal to k2 check and the WORDS_MISSING check. Directed tests cover them.
- Key ID 0, the ALLOW range check and reset.
- The real bank timing. In the model S and S+1 are atomic steps, and a variant without the handshake block and lookup pause also passed at the earlier size of three requests (2,299,336 states). It was not rerun with forwarding. The stall is there for the single-port banks and the registered flags, not for the protocol.

Writing the models forced a few decisions, and the design follows them:

- A line that fails after the CAM granted it but before its request was sent completes in the CAM at its failure, without waiting for a wake-up.
- A failed op at the head of a list wakes under the normal condition for its kind, so a failed write waits for the reads in flight.
- A failed read's SLVERR may leave before its CAM completion. The tag is freed after both.
- A read ordered after a failed write returns the last write before it that succeeded.
- A line takes its epoch at its own admission, so across a switch of another key ID the two lines of one request can be counted in different epochs. Only a request of the switched key ID keeps its lines in one epoch, through its old mark.
- A request that fails at its handshake is not counted in an epoch counter. A k2 failure closes the line at once, and a k1 failure counts as the last key read.
- k2 reads follow line order within a request (lines are admitted in order), while k1 reads may come in any order.
- An RMW holds the write flag of its entry from its grant to its B or its abort. A read admitted behind it waits through the fetch and the merge and returns the merged line, although DRAM still holds the old line until the write.
- The fetch must return exactly the line that the older ops left. An RMW never fetches early and patches in the bytes of an older write later.
- A younger RMW merges into the line as it was before a failed RMW, and a younger read returns that line.
- The log push may delay the CAM completion of an aborted RMW, because nothing else on its line moves before that completion.
- The write of an RMW is sent only after the R beat of its fetch has been taken, because both use the ID {2, t}.
- An RMW and a read admitted in the same cycle are ordered RMW first, as for a write, because the RMW uses the write admission point.
- The youngest write of an entry is cleared when its op leaves the CAM by any path, the drop of a failed write at its wake included. The keys-good event is matched by write tag alone, so a field that still named a dropped write would take the event of the tag's next holder on another line.
- The entry keeps an emptying entry only for a lookup that will insert. The compare stage therefore passes its forward outcome to the release logic with the entry it matched.
- A forwarded read's WDB-F read must come within a fixed number of cycles of its lookup, never held by the FDB, the read-data arbiter or RREADY, because the write tag's return delay is a fixed count from the CAM taking the B. The model lets that read come at any time and holds the tag until it is done.
- A forwarded read makes its WDB-F read even when its R-K2 word failed, and then returns zero data, so the tag's return never depends on the k2 result.
- A write's forward flag is set at its W-K2 read, the point where its shadow use is known, and S+1 clears it for every write of the switched key ID that is admitted, whether it waits for W-K1 or is held after it.
- A write's count closes at W-K1 although the write stays held for forwarding until its B, so further commands on its key ID can run while it is held. The flag, not the epoch bit, keeps such a write from forwarding.
- A forwarded read's R-K2 read uses the shadow selection of its epoch like any key read, so its count stays open until that read is back, even when the outcome came first.

With a review fix undone, each model fails in a few steps. The cases below are the traces in short, with the tests that cover them.

- Failed op freed at once. W1 and W2 to line L are admitted and W2 waits. W1 fails after its grant and completes. W2 fails and frees its tag. L's next wake-up finds a head tag that is not waiting. (CAM testbench: ``murphi_fail_waiting_read``, ``failed_in_chain``, ``fail_at_wake``.)
- RMW tag freed at the fetch error. M is admitted, granted and fetched, the fetch returns an error, and the tag is freed at once. The entry keeps its write flag with no op behind it and the line stays locked. (Top-level test ``rmw_fetch_slverr`` reads the failed lines back and would hang. Tracker testbench ``trk_rmw_fetch_error`` fails the fetch of an RMW that holds its line while RMWs, writes and reads of the line wait behind it and take every other RMW tag. It fails if the tag returns to the pool before the RMW's completion and log entry are out, if the op behind it is not granted within 200 cycles of the failure, or if the waiting ops are granted out of order. With this fault planted in a copy of the RTL it reports the line still locked, and with the tag freed in the cycle of the failure it reports the tag back in the pool too early.)
- Fetch before the grant. R is admitted and granted, and M is admitted behind it and waits. M sends its fetch as soon as its T0 is in, while R is still at the controller. (RMW engine testbench ``rmw_engine_order``, which fails a fetch that comes before its tweak and grant.)
- Fetch R beat taken as the completion. M's fetch returns and clears the write flag of its entry, as a read's R beat would. The entry then shows the line free while M's write is still to come, and a read admitted next would be granted ahead of it. (Top-level test ``rmw_fetch_not_completion``, which holds the RMW's B at the controller and fails if a read of the line reaches the controller before that B. It fails with this fault planted in a copy of the RTL.)
- Write after a W-K1 failure. M is fetched and merged, its W-K1 word fails at lane entry, and its write is still sent. (Top-level test ``rmw_ue`` with the fault in W-K1 reads the line back and expects the old data.)
- Waiting RMW freed at its W-K2 failure. R is in flight and M waits behind it. M's W-K2 word fails and M frees its tag at once. The wait list then names a free tag. (Top-level test ``rmw_k2_ue_waiting``, which holds a read of the line at the controller while an RMW with a bad W-K2 word waits behind it and all other RMW tags are taken. With this fault planted in a copy of the RTL it stops on the CAM's wait-list assertion.)
- Key flags latched per line instead of per request. A one-line request for kid K is handshaken, kid K is reprogrammed, and the line is admitted after the switch. It reads the new key although the request preceded the command. (Top-level test ``key_late_admission``, which holds a one-line read or write back after its handshake with a CAP of 0, a held W beat or a full read quota, fails unless the port's line counter still shows the line waiting after SWITCHED is read, and expects the old key on both ports and in both modes.)
- Second command before done. A request is handshaken after one switch, two more switches follow before it reads its key, and the single epoch bit makes it look current. It reads the newest key. (Key store testbench ``ku_refuse`` and top-level test ``key_data_busy`` check that a command written while busy is refused.)
- No cancel on ZEROIZE. A RANDOM command waits for entropy, the source stops, and no command can ever run again. (Top-level test ``key_data_busy``, key store testbench ``ku_cancel``.)
- Done without draining. The command ends right after S+1 and clears the shadow. An op of kid K handshaken before the switch then makes a key read with no shadow to serve it. (Key store testbench ``ks_traffic``.)

Each forwarding fix was undone in a scratch copy of its model, and each copy failed.

- Write tag returned at its B (``line_order.m``, 9 steps). W is admitted and gets keys-good, R is forwarded from it, W is sent and its B taken, the tag goes straight back to the pool and a new write of the line takes it and writes WDB-F. R's WDB-F read then returns the new write's data. (Top-level test ``raw_tag_reuse``, which keeps write tags scarce and takes W's B in the read's lookup cycle, and the WDB-F window assertion in ``ime_tracker_fwd``.)
- Entry kept for a forwarded lookup (``line_order.m``, 6 steps). W is the only op of its line and has keys-good. R's compare forwards it, W's B empties the entry between R's compare and update, and the entry is kept for R although R will insert nothing, so a valid entry holds no op. (CAM proof property ``entry_busy``, CAM testbench ``cam_fwd_meets_empty``.)
- Forward before keys-good (``line_order.m``, 4 steps). W and R are admitted in one cycle and R is forwarded at once. W's W-K1 word then fails, so W is never stored, and R returns W's data. (CAM testbench ``cam_fwd_before_kg`` and ``cam_fwd_same_cycle``.)
- Forwarded read's k2 failure sent to the CAM (``line_order.m``, 5 steps). R is forwarded from W and keeps the entry index of its lookup. Its R-K2 word fails and the failure releases a read on W's entry, which holds none. (Top-level test ``raw_k2_ue`` and the CAM's assertion that a failure names a tag held in the CAM.)
- Count closed at the forwarded read's k2 failure (``key_switch.m``, 11 steps). Key ID 1 is programmed, W and a two-line read of key ID 1 are handshaken, W passes W-K1, the read's first line is forwarded and its R-K2 word fails. The count drops at the failure although the outcome is still to come, so the counts no longer match the live lines. (Top-level test ``raw_k2_ue``, which runs a key command on the key ID after the failed forwarded reads, and that command must end.)
- Every flag cleared at a switch (``key_switch.m``, 20 steps). A write of key ID 1 stays in the engine across a zeroize and a program of key ID 1, a second write of key ID 1 is admitted, and a program of key ID 0 clears that write's flag, although its key is still current. (CAM testbench ``cam_fwd_switch``, a switch of another key ID.)
- Epoch compare instead of the flag and the shadow test (``key_switch.m``, 18 steps). W of key ID 1 is held, key ID 1 is programmed twice, and a read handshaken after that has W's epoch bit again. It is forwarded and served with a key other than W's. (CAM testbench ``cam_fwd_switch`` and ``cam_fwd_shadow``.)
- No flag clear at S+1 (``key_switch.m``, 11 steps). W of key ID 1 is held and key ID 1 is programmed. W's flag stays set with a retired key, which the flag check rejects before any read comes. (CAM testbench ``cam_fwd_switch`` and ``cam_fwd_shadow``.)
- No shadow test on the read (``key_switch.m``, 12 steps). A read of key ID 1 is handshaken before a program of key ID 1 and a write after it, and the read is forwarded from the write. It is served with the old key and the write used the new one. (CAM testbench ``cam_fwd_switch`` and ``cam_fwd_shadow``.)

Formal checks
-------------

The line-hazard CAM is checked with SymbiYosys at reduced sizes. ``make formal`` runs every task of ``formal/*/*.sby`` and then every planted fault of ``formal/*/faults.tsv``. Grant, drop, order, held, the forward properties and the CAM's own invariants are proved together by 1-induction in one task (``all``). The wait bound is still a bounded check, which covers every input sequence of up to its depth in cycles from reset.

The harness ``ime_hazard_cam_proof`` drives the CAM's inputs freely under the tracker's protocol:

- a write or RMW lookup takes a free write-side tag and a read lookup a free read tag, and a tag is free from the cycle after its completion or its drop,
- a completion names a granted op that has not failed, and a failure names an op whose insert is done (three cycles after its lookup) and that has not failed before,
- no tag appears twice among the completions and failures of one cycle,
- a write lookup is a full-line host write exactly when its tag is a write tag, and a keys-good event names a granted host write that has not failed,
- the epoch bit and the shadow hold from a cycle with a lookup into the next, and a switch comes only when neither its cycle nor the one before has a lookup, because the key store's switch cycles stall lookups,
- a forwarded read gets no completion and no failure,
- for the wait bound only, every granted op completes or fails within 2 cycles of its grant.

The checker ``ime_hazard_cam_check`` keeps shadow state per tag (admitted, granted, failed, line, admission order against every other tag, and for forwarding the key ID, host bit, flag, keys-good bit and whether it is the newest write-type op of its line) and asserts the properties below. At each read lookup it applies the forward rule to its own shadow and keeps the outcome and the source tag with the read. Every property has a one-expression form for Yosys and concurrent twins. The checker is bound into every CAM by one bind file, which both the CAM testbench and the harness read, so all hazard_cam tests check the twins at full size. Under ``FORMAL`` the bind gives the checker the harness's completion and wait bounds.

=========== ==========================================================================================
Property    Statement
=========== ==========================================================================================
grant       A grant names an admitted op that was not granted before and did not fail two or more cycles earlier. No tag is granted twice in one cycle.
drop        A drop names an admitted op that failed. No tag is dropped twice in one cycle.
order       A read is never granted while an older write or RMW of its line has not left, and a write or RMW is never granted while any older op of its line has not left. A failed op that was never granted is dropped under the same rule.
held        From its insert until it leaves, an op is waiting or live in the CAM on a valid entry, and a granted op that has not failed is counted in its entry's read count or write flag. So no completion or failure releases the place of another op.
bound       An op admitted behind K ops of its line is granted or dropped at most 5 + 6K cycles after its lookup. A failed op that was granted is dropped at most 3 cycles after its failure.
fwd source  A forward names a read three cycles after its lookup and the youngest write-type op of its line at that lookup, which was held and had not failed (``fwd_youngest``). That op is a host write of the read's key ID, the read does not use the shadow and forwarding was on (``fwd_key``), and the op's flag and keys-good bit were set (``fwd_flag``). The read is never granted and holds no place in the CAM (``fwd_no_entry``).
fwd taken   A read that meets the forward rule is never granted and is forwarded three cycles after its lookup.
entry       No valid entry is left without an op unless an insert in the update stage targets it (``entry_busy``), and an entry's youngest op is a write-side tag that waits or is live on it and has not failed (``entry_youngest``). Both are asserts of the CAM itself.
internal    The CAM's own invariants (entry counts, free and candidate entries, wait list heads and links, grant conditions) and the inductive invariants below.
=========== ==========================================================================================

The sizes are 4 read, 3 write and 2 RMW tags, a 2-bit line index, 2-bit key IDs, 11 entries (one per tag and two spares), 4 completion ports and 2 failure ports. The planted faults are deliberate test bugs applied to a copy of the RTL.

Inductive invariants
~~~~~~~~~~~~~~~~~~~~

The harness also instantiates ``ime_hazard_cam_inv``, which reads the CAM's internal state and the checker's shadow state and asserts the invariants that make the properties inductive:

- An op in the compare or update stage is admitted in the shadow with its line, is one or two cycles old and is neither granted nor failed. A hit in the update stage names the valid entry of its line, and a miss means that no valid entry holds the line.
- A waiting or live tag sits on a valid entry that holds its shadow line. An admitted op two or more cycles old is waiting or live, or its drop is on the outputs. A completion in the event stage names a live tag that the shadow has already released.
- A waiting tag is not granted in the shadow. A live tag is granted in the shadow or its grant is on the outputs. A failed waiting tag is marked, or its mark is in the event stage, and a failed live tag has its done event in the event stage.
- Every event names a tag in range, with that tag's entry and kind, and no two events of one cycle name the same tag.
- An entry's read count equals the number of its live read tags, and its write flag is set exactly when one write tag is live on it. Its listed flag is set exactly when a tag waits on it, and then its head and tail are waiting tags of that entry.
- Valid entries hold distinct lines. Every entry is exactly one of valid, free or a candidate, and both candidates are held from the first cycle after reset.
- The shadow admission order is a strict total order on the admitted ops. An op further down the pipeline is older, and of two ops in one stage the write is older. A wait list's head is its oldest waiting tag and its tail the youngest, and the next link of every other waiting tag names the following waiting tag of the entry in admission order.
- A wake slot holds the head of a listed valid entry that has no write live and, for a write head, no read live. The two slots hold different entries, and the results of one cycle name distinct tags in range.
- A write in the compare or update stage carries the shadow's key ID, host bit and flag, has no keys-good event and is the newest write-type op of its line, unless a newer one follows it in the compare stage. A read in either stage carries the forward decision and source that the checker took at its lookup.
- An entry's youngest op, unless an event of this cycle removes it, is a live write-side tag at least two cycles old on the entry's line that has not failed, with the shadow's key ID, host bit, flag and keys-good bit, and it is the newest write-type op of the line unless a newer one is still in the stages. Conversely the newest write-type op of a line that is settled and has not failed is its entry's youngest op. Of two live write-side ops of one line only the younger can be the newest.
- A read that meets the forward rule is never waiting or live in the CAM, and its outcome is on the outputs when it is two cycles past its lookup register.

Task ``all`` asserts the properties, the whole set and the RTL's own formal asserts at once. Every property needs the whole set as induction helpers, and when each property had its own task, five inductions proved the same set again (1,413 CPU seconds in their last run, against 179 for the one task). ``chformal -early`` checks each assert in the cycle of its expression, which makes depth 1 plain 1-induction. We map the tag states, which Yosys keeps as a memory, to flip-flops with ``memory_map``. On the memory form bitwuzla did not finish two of the per-invariant checks that we used to find the hard steps within 5 minutes, and after the mapping it took 18 and 30 seconds on them. yices did not finish the step of an earlier version of the set within 14 minutes on the memory form and was not tried after the mapping.

The read count is decremented by event, while the invariant counts by tag. The invariant module therefore also states that both counts of the completions of one cycle agree, and that the count splits into the reads that leave and the reads that stay, so that neither the count nor the release of an entry needs the whole counting argument in the step.

=========== ======== =============================== ============================ ========================
Property    Task     Result                          Planted fault                Outcome
=========== ======== =============================== ============================ ========================
grant       all      proved, 1-induction, bitwuzla   ``grant_failed_waiter``      killed at frame 9
drop        all      proved, 1-induction, bitwuzla   ``drop_every_pop``           killed at frame 9
order       all      proved, 1-induction, bitwuzla   ``read_passes_write``        killed at frame 6
\                                                    ``write_passes_read``        killed at frame 6
held        all      proved, 1-induction, bitwuzla   ``release_busy_entry``       killed at frame 6
\                                                    ``release_stale_event_tag``  killed at frame 7
fwd source  all      proved, 1-induction, bitwuzla   ``fwd_past_newer_write``     killed at frame 9
\                                                    ``fwd_any_key``              killed at frame 9
\                                                    ``fwd_flag_kept``            killed at frame 9
\                                                    ``fwd_read_inserts``         killed at frame 9
fwd taken   all      proved, 1-induction, bitwuzla   ``fwd_late_keys_good``       killed at frame 9
entry       all      proved, 1-induction, bitwuzla   ``fwd_past_completion``      killed at frame 8
\                                                    ``fwd_failed_youngest``      killed at frame 8
internal    all      proved, 1-induction, bitwuzla   none
bound       bound    bounded, depth 10, abc bmc3     ``keep_failed_granted``      killed at frame 9
=========== ======== =============================== ============================ ========================

The forward faults drop, in turn, the update-stage write from the forward test, the key ID compare, the flag clear of a switch, the read's exemption from the insert, the completion bypass of the compare (a read forwarded past a completion in its lookup cycle, which leaves its kept entry without an op), the keys-good bypass of the compare, and the clear of the youngest op at a failure mark.

A planted fault usually breaks an invariant too, and a depth-1 base case is too short to show its trace. ``make formal`` therefore runs each fault as an abc bmc3 search with only its property kept, to depth 8 for order and held, 12 for the forward faults and 10 for the rest, and counts the fault as caught only when that property fails.

Task ``all`` took 256.3 CPU seconds (``/usr/bin/time``, user and system), ``bound`` 12.8 and the fourteen CAM faults 10.1 to 12.3 each. ``formal/run.sh`` on a copy of the tree that holds only the CAM's proofs took 426.8 CPU seconds and 6.1 minutes of wall time with ``FORMAL_JOBS=2`` on a shared machine. CI runs ``make formal`` beside the tests. The concurrent twins of every property run in CI through the CAM and regulator testbenches.

The wait bound stays bounded because a proof would need a ranking invariant that ties the wait count of each waiting op to the ops still ahead of it, the wake picks and the round-robin pointer, and we did not write one. One frame more of bmc3 costs about five times the last. At depth 10 the wait part of bound can only fail for ops with nothing ahead (5 cycles), while its part for failed granted ops is fully tested.

Proofs of the bare properties were tried with abc pdr before the invariants were written. On a copy of the CAM cut to 6 entries, grant, order, held and bound had reached frames 7, 5, 6 and 7 after 11 minutes without closing.

In the testbench the checker uses the full sizes and the bound 9 + 16K, armed until a granted op is first left incomplete for more than 8 cycles. Each run prints how many cycles and grants the bound was armed for.

Integrity MAC
-------------

Key unit and key store
~~~~~~~~~~~~~~~~~~~~~~

The key unit derives H and Km in the prepare step of every PROGRAM and RANDOM, in the state that already runs the forward key expansion, so the switch does not change. The expander runs twice, first over k2 and then over k1. Beside it a single AES encrypt round per cycle takes its round key from the expander's window, because the window already advances by one round key per cycle.

====== ======== ====== ==================================== ==================
Pass   Expands  Block  Result                               Cycles (128 / 256)
====== ======== ====== ==================================== ==================
1      k2       D_H    H, kept in its own register          11 / 15
2      k1       D_M    Km, left in the round register       11 / 15
====== ======== ====== ==================================== ==================

From the cycle after a start, the low half of the window holds round key r - 1 in round step r, in both modes. For AES-256 the expander stops after round key 14 is formed, and that key sits in the high half of the window, so the final round takes it from there one cycle after the expander's done pulse. The second pass starts in the cycle of the first pass's final round, which is the last cycle that uses k2's window. The window that the k1 pass ends with is the decryption start words, as before. The prepare step grows from 11 and 14 cycles to 22 and 30, which only delays the command's own completion.

Both passes run whether KEY_CMD.INTEGRITY is set or not, so the MAC banks of a key ID without integrity hold MAC keys that no lookup uses. INTEGRITY is latched with the mode when the command is taken, and it is forced to 0 for a ZEROIZE.

H and Km are treated like k1 and k2. They leave the unit on ``o_sw_mac`` only while the switch is requested, and the round register, the H register and the expander window are cleared when the command ends, whether it was done or refused, and by reset.

The key store has two more banks, R-MAC and W-MAC, each holding ``mac_key_t`` (Km in bits 255 to 128, H below) as one 288-bit bank word of four SECDED code words. They have the same form as the key banks and share their logic:

- The switch reads all six words of kid K into the shadow in S and writes all six in S+1, so the stall stays at two cycles. The shadow grows to six words with their uncorrectable flags.
- A MAC lookup goes through the same two-cycle pipeline, with the epoch and shadow selection of the k1 lookup it rides beside. An uncorrectable MAC word sets ``o_lk_ue`` of its bank and is returned as zero.
- A MAC lookup is never the last key read of its op, so the in-flight counters take closes only from the four key banks. An assertion requires ``i_lk_close`` to be 0 on the MAC banks.
- The scrub after reset writes zero into the MAC banks with the others.

The INTEGRITY flag is a 512-bit register beside the valid and mode flags. S+1 writes it as valid and INTEGRITY, so a zeroize clears it. It is read on ``o_flag_integrity`` with the same index as ``o_flag_xts256``, and a fifth read port (``i_info_kid`` to ``o_info_valid``, ``o_info_xts256`` and ``o_info_integrity``) serves KEY_INFO. The CSR block keeps KEY_INFO.KID in a register, so the 512-to-1 flag select starts at a flop.

The CSR block passes KEY_CMD bit 5 to the key unit and counts ``i_mac_fail`` pulses per port in PORTn_MAC_FAIL, which wrap and are cleared by any write. MAC failures reach the error log through the existing sources with cause MAC, so ERR_LINES counts them like any other cause. The ECC counters add up the events of all six banks.

The key store testbench checks the new parts against its bank model. The expected MAC words come from the C model's AES, and one test also checks H and Km of fixed keys against values computed with OpenSSL.

=============== ============================================================================================
Test            Checks
=============== ============================================================================================
ks_mac          MAC lookups beside every k1 lookup, shadow hits, single and double flips in MAC words, scrub
ku_integrity    INTEGRITY and KEY_INFO in both modes, reprogram with a new k1 and the same k2, zeroize with INTEGRITY set, RANDOM with integrity
ku_derive_kat   H and Km of fixed AES-128 and AES-256 keys against OpenSSL
csr_registers   KEY_INFO, KEY_CMD.INTEGRITY, PORTn_MAC_FAIL, a MAC log entry, ECC events of six banks
=============== ============================================================================================

``make synth`` of the three units at the slow corner:

============== ====== ============== ====== ==============
Unit           Cells  Setup slack    Cells  Setup slack
               before before (ps)    after  after (ps)
============== ====== ============== ====== ==============
ime_key_store  42,210 +294.5         65,498 +305.5
ime_key_unit   6,872  +729.9         12,501 +743.6
ime_csr        11,279 +390.0         12,014 +372.5
============== ====== ============== ====== ==============

The worst paths of the key store are still the flag selects from ``i_flag_kid`` and now ``i_info_kid``, and those of the key unit start at the expander's mode flag.

Write tags and flags
~~~~~~~~~~~~~~~~~~~~

The MAC path holds a loaded write's tag about 14 cycles longer, from about 98 to about 112 cycles, and 96 write tags would then carry only about 0.86 line per cycle. ``WR_TAGS`` is therefore 128, and every size that depends on it follows from the package:

================================ ====== ========= ==========================================================
Space                            Bits   Positions Numbering
================================ ====== ========= ==========================================================
CAM tag                          9      272       read t is t, write t is 128 + t, RMW t is 256 + t
Write-side index (``wr_tag_t``)  8      144       write t is t, RMW t is 128 + t (``WR_INDEXES``)
Downstream ID tag                7      128       ``{kind, tag}`` as before, no change
================================ ====== ========= ==========================================================

- The CAM has 274 entries. Its top tag bit now marks only RMW tags, so the tracker tells a read from a write-side op by comparing the tag with 128.
- The write pool hands out 7-bit tags and the tracker widens them to the write-side index. The tracker's write records, the completion pick and its two highest-owed-tag search cover 144 positions.
- The tracker sends up to two lane entries per cycle. Slot 1 takes the highest granted write that slot 0 left, and, as in the completion pick, the two highest requests are found in parallel with the round-robin pick of slot 0. A second pick behind slot 0 missed the clock by 869 ps at 128 tags.
- The regulator's held counts and quota products are sized for the larger of the two pools. The write quota is 128 x WEIGHTp / (WEIGHT0 + WEIGHT1), and a port alone can still fill the whole write pool.
- The downstream port knows write IDs {1, 0} to {1, 127}, which is every write ID, so a stray write B can no longer carry an unused write tag. It is still found by the outstanding flags.

Each line op carries an ``integrity`` flag beside its cipher in ``rd_line_t`` and ``wr_line_t``. The intake latches it at the AR or AW handshake from the key store's ``o_flag_integrity`` (the same index 2 x port + write as ``o_flag_xts256``), so a key command that turns integrity on or off follows the key switch window like the mode. The flag is 0 for key ID 0 and for every request that fails at its handshake, which covers a key ID without a valid key, and for a coherent-port line that fails with a partial mask. The regulator passes it through with the line.

The lanes take the flag at admission, where they take the cipher today, and keep it in their per-tag records. The downstream port carries the MAC with the line on the write side and RUSER with the beat on the read side:

====================== =========================== ======== ===================================================
Unit                   Port                        Width    Source or meaning
====================== =========================== ======== ===================================================
``ime_intake``         ``i_ar_kid_integrity``      1        key store ``o_flag_integrity[2p]``
``ime_intake``         ``i_aw_kid_integrity``      1        key store ``o_flag_integrity[2p + 1]``
``ime_read_lanes``     ``i_adm_integrity``         1        ``rd_adm_line.integrity``, read admission
``ime_read_lanes``     ``i_rmw_adm_integrity``     1        ``wr_adm_line.integrity``, RMW admission
``ime_write_lanes``    ``i_adm_integrity``         1        ``wr_adm_line.integrity``, write admission
``ime_ds_port``        ``i_w_mac``                 MAC_W    MAC of the line on ``i_w_data`` (write lanes ``o_out_mac``)
``ime_ds_port``        ``o_r_mac``                 MAC_W    RUSER of the beat on ``o_r_data`` (read lanes ``i_r_mac``)
====================== =========================== ======== ===================================================

The W queue of the downstream port holds the MAC beside the data, so ``o_m_wuser`` changes only with ``o_m_wdata`` and is held with it under WREADY backpressure. RUSER enters the R queue with its beat and leaves with it. A stray R beat drops its RUSER with its data. The tracker, the tweak engine and the RMW engine do not use the flag, because none of them depends on whether a line has a MAC.

Write side
~~~~~~~~~~

The MAC of a write line is formed in ``ime_mac_gen``, a unit beside the write lanes. It keeps H and Km of every line in the lanes, forms the binding block B and runs the line MAC pipe ``ime_mac_core``, which the read side uses too. The write lanes make the W-MAC lookup, hand each integrity line to the MAC unit as it leaves the lanes, and join the MAC to its line in the output buffer. Lines without integrity never touch the MAC unit.

``ime_mac_core`` takes one line per cycle, never stalls and returns the MAC exactly ``MAC_LATENCY`` (13) cycles after the line. Its inputs must come from flops or a RAM output, because the first stage already holds a full multiply.

========= ===============================================================================================
Stage     Work
========= ===============================================================================================
1         C0.H and C2.H (``ime_ghash_mul``), H^2, H^4 and L.H xor B xor Km (``ime_ghash_map``)
2         (C0.H xor C1).H^4 and (C2.H xor C3).H^2 (``ime_ghash_mul``)
3         S xor B xor Km, the XOR of the two products and the stage 1 term
4 to 13   AES-128 under Km, the encrypt pipe in its AES-128 build, then the first four bytes in a register
========= ===============================================================================================

We fold B and Km into the L.H term in stage 1, where all three are known, so stage 3 is one three-input XOR and the AES pipe gets a state already whitened with round key 0, as the lanes do. The multiplier works in the GCM bit order. Each product bit is one AND of two 128-bit slices and one XOR tree, and each result bit of the reduction is one XOR over the product bits that fold onto it. H^2, H^4 and L.H are fixed linear maps whose rows are computed at elaboration, so they are XOR networks of a few levels.

A write line with integrity goes through these steps, counted from the launch decision D and the lane exit E:

1. In D+1 the write lanes send the W-MAC lookup beside W-K1, with the same kid and epoch and close 0.
2. In D+3 the W-MAC word comes back with W-K1. An uncorrectable W-MAC word drops the line exactly as a bad k1 word does, on ``o_ue_valid`` with cause KEY_UE, and the line gets no AW and no W. Otherwise H and Km are written into the key table at the line's write-side index (144 x 256).
3. In E-1 the encrypt pipe's exit notice reads the key table, so the read address comes from flops.
4. In E the line takes a slot of the output buffer, and its ciphertext after the tweak XOR, its kid, its line index and its slot number are registered for the MAC unit.
5. In E+1 the line enters ``ime_mac_core`` with H and Km from the table, and in E+14 its MAC comes back with the slot number. The MAC is written into the slot and the slot joins the ready queue.
6. In E+15 the line is offered to the downstream port with its MAC.

A key table entry is read once, at the exit of its line, and the next line of the same index rewrites it before its own exit, so the table keeps no valid bits. A line without integrity takes its slot and joins the ready queue in E, so it reaches the port in E+1 as before, and its MAC field is 0.

The output buffer has 34 slots (tag, line index, ciphertext and MAC) in flops, a free list of slot numbers and a ready queue of slot numbers. The ready queue takes two slot numbers in a cycle, the slot of a returning MAC first and then a plain line leaving the lanes, so neither path waits. The head of the ready queue selects the slot on ``o_out_*``. Lines leave in the order they became ready, which the downstream port allows because the CAM never has two ops of one line in the lanes.

A credit is held from the launch decision to the output handshake: 19 cycles for an XTS-256 line at line rate and 33 with the MAC (the MAC register and the 13 pipe stages). The 34 credits therefore keep an all-integrity XTS-256 stream at line rate. Every line that holds a credit and has left the lanes sits in a slot, so the buffer cannot overflow under AW or W backpressure.

New ports of ``ime_write_lanes``:

===================== ====== ============= ==========================================================
Port                  Dir    Width         Meaning
===================== ====== ============= ==========================================================
``i_adm_integrity``   in     1             the admitted line gets a MAC
``o_wmac_req``        out    1             W-MAC lookup, kid and epoch on ``o_wk1_kid``, ``o_wk1_epoch``
``i_wmac_valid``      in     1             W-MAC word returned, same cycle as ``i_wk1_valid``
``i_wmac_ue``         in     1             the W-MAC word is uncorrectable
``o_mkey_we``         out    1             the W-MAC word of this cycle belongs to ``o_mkey_tag``
``o_mkey_tag``        out    8             write-side index of that line
``o_mac_read_valid``  out    1             the key table is read at ``o_mac_read_tag``, the line follows
``o_mac_read_tag``    out    8             write-side index of the next line to the MAC unit
``o_mac_valid``       out    1             an integrity line enters the MAC unit
``o_mac_text``        out    512           its ciphertext
``o_mac_kid``         out    9             its key ID
``o_mac_line``        out    34            its line index
``o_mac_slot``        out    6             its output buffer slot
``i_mac_valid``       in     1             a MAC comes back
``i_mac_slot``        in     6             the slot it belongs to
``i_mac``             in     32            the MAC
``o_out_mac``         out    32            MAC of the line on ``o_out_data``, 0 without integrity
===================== ====== ============= ==========================================================

``ime_mac_gen`` takes the W-MAC word (``i_key``) straight from the key store, ``i_key_we`` and ``i_key_tag`` from ``o_mkey_we`` and ``o_mkey_tag``, and the line from the ``o_mac_*`` ports. Its ``o_valid``, ``o_slot`` and ``o_mac`` come from the pipe's output register. Every signal between the two units leaves a flop.

``make synth`` on each unit alone, at the slow corner against the 2,353 ps clock with 30% of the period as input and output delay:

=================== ======= ========= ================================================================
Unit                Cells   WNS (ps)  Worst path
=================== ======= ========= ================================================================
``ime_mac_gen``     189,782 +908.6    ``i_text`` through a stage 1 multiply into the stage 1 register
``ime_write_lanes`` 350,143 +480.6    ``i_rmw_ready`` into the round-robin state of the lane entry pick
=================== ======= ========= ================================================================

The write lanes grew from 317,249 cells, mostly by the 34-slot output buffer. In the linked top run (``make synth``) the MAC units meet the clock with the rest of the engine, and no path through them is among the worst.

Read side
~~~~~~~~~

``ime_mac_check`` checks every line that the controller returns, for a read or for the fetch of an RMW. It is a unit of its own at the top, beside the read lanes, and it runs the same ``ime_mac_core`` as the write side over the ciphertext as it was received. The read lanes stay the owner of the R beat, the lookups and the exit.

1. At admission the read lanes write the integrity flag beside kid, mode and epoch into their tag tables (128 read tags and 16 RMW tags). The flag is the one the intake latched at the handshake.
2. At the R beat the lanes send the R-MAC lookup in the same cycle as R-K1D, with the same kid and epoch and close 0, for lines with the flag only.
3. In the capture cycle the lanes pass the ciphertext, RUSER, kid, flag and line index to the check. A read takes its line index from a RAM read at the R beat, and a fetch takes it from the RMW engine together with T0.
4. Two cycles after the beat, H and Km arrive with the k1 words and the line enters the MAC pipe with its binding block B. Every line enters, so that one write port serves every outcome. The data register loads only for lines with integrity, which keeps the pipe quiet for the others.
5. Thirteen cycles later the check compares the MAC with RUSER and writes a 2-bit outcome into a store of 144 positions, read tag t at t and RMW tag t at 128 + t.
6. In the cycle before a line leaves the inverse lanes, the lanes name it to the check, which reads its outcome into a register. The line and its outcome leave together.

A read and a fetch with the same tag number can be in the lanes together, so the store is indexed by the fetch mark as well as the tag. The lanes already keep the fetch mark beside the pipe, and the pipe names its next output from the stage ahead of the tap and the stage ahead of the end. An assertion compares the lanes' prediction with the pipe.

=========== ============================================= ========================= =========================
Outcome     Condition, in order of precedence             Read                      Fetch
=========== ============================================= ========================= =========================
controller  RRESP not OKAY                                SLVERR, log DS_RD         fails with RMW_FETCH
key         R-K1D word, or R-MAC word of an integrity     SLVERR, log KEY_UE        fails with KEY_UE
            line, uncorrectable
MAC         integrity line and RUSER differs from the MAC SLVERR, log MAC, pulse    fails with MAC, pulse on
                                                                                    port 1
pass        otherwise                                     OKAY, plaintext           merged
=========== ============================================= ========================= =========================

The first two outcomes are known at pipe entry and already zero the line in the inverse pipe, as before. A MAC failure zeroes the line at the exit and sets its error flag. A line without integrity never gets the MAC outcome, whatever its RUSER.

Timing
^^^^^^

Read latency does not change. Every line leaves the inverse pipe in the same cycle as without the check, and the check only has to be done first. The earliest exit is 20 cycles after pipe entry, at the XTS-128 tap, and the outcome is stored 14 cycles after pipe entry, so 6 cycles are spare. An elaboration check in ``ime_mac_check`` ties this to MAC_LATENCY, and an assertion checks every read of the store against a written entry.

The MAC pipe is fed from flops only: the check's own capture register for the data, kid and line, and the key store's output register for H and Km. The outcome read crosses from the lanes to the check as a registered stage tag through a 2-way mux into a 144-way mux of 2 bits, and the outcome leaves the check from a register. At the exit it gates the 512 data bits, one AND level behind the pipe's existing output mux.

Error log and counter
^^^^^^^^^^^^^^^^^^^^^

Every failed read is now logged one cycle after it leaves the lanes, whatever its cause. The controller and key errors used to be logged two cycles after the R beat, but a MAC failure is only known at the exit, and with one log port and at most one line leaving per cycle no two entries can meet. The entry fields come from a log RAM written at admission ({port, kid, line}) and read in the cycle before the exit, beside the outcome. The entry is therefore 20 to 28 cycles later than before, and still ahead of the line's upstream R beat.

The lanes pulse ``o_mac_fail`` to the CSR block one cycle after a line leaves with the MAC outcome: the read's own port, or port 1 for a fetch. Because one line leaves per cycle, at most one pulse is high in any cycle.

A fetch that fails its MAC goes to the RMW engine with its error flag and cause MAC, like any other failed fetch. The engine drops the context without a merge, nothing is written and the line keeps its old contents. The tracker logs {address, kid, port 1, write, MAC} and the burst's B is SLVERR.

Storage
^^^^^^^

The tag place RAM is replaced by two RAMs of 128 words, because the line index is now read at the R beat (for B) and the log fields at the exit, and a 1R1W RAM has one read port.

=================================== ============= ===== ====================
RAM or flops                        Depth x width Ports Macros
=================================== ============= ===== ====================
Line RAM (read lanes)               128 x 34      1R1W  1 fakeregfile_128x64
Log RAM (read lanes)                128 x 44      1R1W  1 fakeregfile_128x64
Outcome store (MAC check)           144 x 2       flops
Capture (MAC check)                 1 x 600       flops
=================================== ============= ===== ====================

The side band through the MAC pipe carries the fetch mark, tag, early outcome, flag and RUSER (43 bits).

Verification
^^^^^^^^^^^^

The read lanes testbench runs the lanes and the check together against a key store stand-in. Expected MACs come from the C model, the same GHASH and MAC functions that the model's own tests check against OpenSSL. At start the testbench also checks the model's line GHASH against OpenSSL's AES-128-GCM on 20 random keys and lines (the tag of an empty plaintext with the line as additional data). Every line is checked for its exit cycle, error flag, data, fetch cause, log entry and MAC failure pulse.

===================== ====================================================================================
Test                  Adds for the MAC
===================== ====================================================================================
read_lanes_random     half the key IDs with integrity, 5% tampered lines, 2% R-MAC word errors
read_lanes_errors     controller, key and R-MAC word errors of 15 to 25% with 30% tampering, so every
                      pair of causes meets, and the precedence is checked line by line
read_lanes_mac        all key IDs with integrity, 25% tampered (a ciphertext bit or a RUSER bit), 30% fetches
read_lanes_mac_alias  16 read tags only, 60% fetches, 30% tampered: a read and a fetch of one tag number
                      meet with exactly one failing, in both orders
read_lanes_idle       latency with and without integrity, unchanged
===================== ====================================================================================

The RMW engine testbench adds fetches that fail with cause MAC and checks that they are never merged or written and fail with that cause, and it checks the line index that the engine returns with T0.

Background re-key
-----------------

A re-key job moves a region of lines, [BASE, BASE + LINES), from key ID SRC to key ID DST in place while both ports keep running. We build it as a stream of line ops that a new unit, ``ime_rekey``, offers to the write admission point as a third requester beside the two ports. Each job line is a read-modify-write with an empty mask whose fetch is decrypted under SRC and whose write is encrypted under DST. Host ops of SRC or DST on region lines are served at admission with the key that the line holds at that point.

========================== ==========================================================================================
Unit                       Re-key part
========================== ==========================================================================================
``ime_rekey`` (new)        job registers and states, line walker and PTR, lines of the job ops in flight, hole list, remap and wait compares for the regulator's head candidates, refusal codes, held key IDs
``ime_regulator``          third requester of the write pick, two-slot grant, the job's token bucket and RMW tag count, remap select and ALLOW check of the served key ID
``ime_tracker``            job flag per RMW tag, both tweak passes before a fetch or a k2 failure, ends of job lines on completion slot 0, log entries with the REKEY flag and the failing key ID
``ime_tweak_engine``       second W-K2 pass under DST in the cycle after the grant, pass bit through the write pipe and its copy
``ime_rmw_engine``         fetch T0 and write T0 per context, stored by pass bit, empty mask for a job line
``ime_read_lanes``         job flag per RMW tag, so that a failed job fetch pulses no port counter
``ime_key_unit``           REKEY_HELD refusal of a command on a held key ID
``ime_csr``                re-key registers, IRQ_STATUS.REKEY, ERR_INFO.REKEY, port counters that leave job entries out
========================== ==========================================================================================

Job line
~~~~~~~~

The job line for line PTR carries DST's key ID, mode and integrity flag in the usual fields of ``wr_line_t`` and SRC's in its ``src_*`` fields. At its grant it takes an RMW tag and enters the CAM as a write, so it holds the line from admission to the controller's B of its write, exactly as a host RMW does. PTR steps by one at each grant.

The two tweaks come from the write tweak pipe with bank W-K2:

1. In the grant cycle the pipe takes the line with SRC's key ID and looks up SRC's k2 (pass 0).
2. The regulator leaves the next write slot empty, and the tweak engine looks up DST's k2 for the same write-side index in that cycle (pass 1).
3. The passes can leave the pipe in either order, because XTS-128 leaves at the tap and XTS-256 at the end, and a host line can hold the tap for one pass only. Each pass carries a pass bit through the pipe and through the copy of its valid bits that gives the exit notice.
4. The RMW engine stores the fetch T0 and the write T0 of the context by that bit, never by arrival order. The context asks for its fetch only once both T0s and its CAM grant are in.

A host RMW still makes one pass and uses its T0 for both halves.

The read lanes' RMW table takes SRC's key ID, mode and integrity flag at admission, so the fetch reads R-K1D (and R-MAC) of SRC. The merge keeps the whole fetched line, because the mask is empty. At lane entry the write lanes read W-K1 (and W-MAC) of DST, take the write T0, and send the line as an ordinary RMW write with ID {2, t}.

A job line has no handshake and no B slot. It takes the epoch of its admission cycle for both W-K2 passes and is counted in that epoch like any RMW, so a key command on another key ID waits for it as usual. Its second W-K2 lookup falls in the cycle after the grant, so ``ime_rekey`` offers no request in the cycle before a switch stall. The tracker sends the ends of job lines to ``ime_rekey`` on completion slot 0 only, so the unit sees at most one end per cycle, and it returns freed job tags to the regulator on a count of their own.

Remap at admission
~~~~~~~~~~~~~~~~~~

The CAM takes its order at admission, so the served key is decided there and compared with the PTR that matches that order. It cannot move to the handshake, because a host op handshaken before the job line of its line but admitted after it would then be served with the wrong key.

``ime_rekey`` compares the four head candidates that the intakes hold in registers (the read and write heads of both ports) in parallel with the regulator's picks:

- the key ID against SRC and DST, and the line against the region bounds and PTR,
- the line against the 16 hole entries,
- the line against the lines of the job ops in flight, one per RMW tag.

A candidate is remapped when the job is held, its key ID is SRC or DST and its line is in the region. It is served with DST when its line is below PTR and is not a hole, and with SRC otherwise. The regulator then replaces the key ID, mode and integrity flag of the line with the served ones, and the op keeps the epoch that it latched at its handshake. The ALLOW checks of SRC and DST against both ports use settled inputs only, so the served line and a KID_RANGE failure are a select at the end of the admission path. A read that fails KID_RANGE there still takes its read tag, as a request that fails at its handshake does. A write head that fails takes no tag in the tracker, and the regulator counts its tag as usual and gives it back in the next cycle, which keeps the remap compare off the pool flags.

In-flight wait
~~~~~~~~~~~~~~

A remapped host op must not be admitted behind a job line of its line that is still in flight. Its served key depends on how that job line ends (DST when it writes the line, SRC when it fails and leaves a hole), and admission cannot know that earlier. Served with DST behind a job line that then fails, a read would decrypt SRC's ciphertext under DST and a write would be stored under DST on a line that the hole maps to SRC.

The wait of a candidate is set when its key ID is SRC or DST and either of these holds:

- its line matches a job line in flight,
- its line is PTR and the job line of PTR can be granted in this cycle.

The job's request is a register formed from next-state values (RUNNING, no stop or failure, a line left, a context free within CONTEXTS, room in the hole list), and the wait on PTR is also qualified by the job's token and a free RMW tag. A host op therefore never waits on a job line that cannot be granted. With CAP 0, all CONTEXTS in use or a stop pending, a host op on line PTR goes ahead and is served with SRC, and the job line of that line is then ordered after it. The interface leaves free which of the two goes first, and the model and the controller-side ciphertext check accept either order.

The waits leave the compare late in the cycle. The picks therefore use the waits of the last cycle, and a wait of this cycle only drops the grant, so the first cycle of a wait loses its slot. A head that waits with its port's turn keeps the turn and its credit, and the slot goes to the others without charge. While a port's write head waits with the turn, the job and the other port take the free slots in turn, because the head may be waiting for the job's line at PTR and the job must not be shut out. Every wait ends within one round of the write pick plus one job line's loop.

Write pick
~~~~~~~~~~

The job is the third requester of the write pick, with its own weight and token bucket:

- The job takes its turn when the turn passes from port 1 to port 0. Its weight is counted in units and a line costs two, so a unit it cannot spend is kept for its next turn, and a weight of 1 gives one job line every second round.
- Outside its turn the job is granted only when no port is eligible. Its pick then stays off the ports' eligibility, and an idle write side never holds it back.
- A job grant blocks the write slot of the next cycle for the second tweak pass. The ports keep their place through the job's turn.
- The job's bucket follows the port rules and draws one token per job line, so CAP counts job lines.
- The job and the I/O port share the 16 RMW tags. The regulator counts the job's tags in the RMW pool, and ``ime_rekey`` drops its request when CONTEXTS job lines are in flight.

Holes
~~~~~

A failed job line is written into the 16-entry hole list at the next free index, and its line then compares as a hole in the remap until RELEASE. The walker raises its request only while the holes plus the job lines in flight are fewer than 16, so every failure finds an entry. START and RELEASE clear the list.

Failures
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 14 50 18

   * - Cause
     - Found
     - Handling
     - Log key ID
   * - KEY_UE on W-K2
     - write tweak pipe
     - the tracker waits for the other pass, then fails the line as an RMW k2 failure, and no fetch is sent
     - SRC for pass 0, DST for pass 1
   * - RMW_FETCH
     - fetched line
     - no AW and no W, the failure is the CAM completion
     - SRC
   * - KEY_UE on R-K1D or R-MAC
     - fetched line
     - as for RMW_FETCH
     - SRC
   * - MAC
     - fetched line
     - as for RMW_FETCH
     - SRC
   * - KEY_UE on W-K1 or W-MAC
     - lane entry
     - no AW and no W
     - DST
   * - DS_WR
     - controller B
     - the B is the CAM completion, and the line ends as failed
     - DST

The tracker keeps both key IDs of a job line and logs the one whose word or transfer failed, with port 0, direction write and the REKEY flag. Every failure reaches ``ime_rekey`` as a failed end. The unit adds the hole, sets ERROR, records the first failed line since START and stops admitting. Only an OKAY B counts as a written line. The tracker waits for the second tweak pass before it fails a line on a bad k2 word, so the line fails and closes once and its tag is never freed with a pass still in the pipe.

End states
~~~~~~~~~~

``ime_rekey`` keeps a stop flag (a STOP taken while RUNNING) and a failure flag for the current run, both cleared by START and RESUME. The request drops when either is set. The run ends in the cycle in which no job line is left in flight and either the walker has reached BASE + LINES or one of the flags is set. It ends in DONE exactly when PTR = BASE + LINES and the failure flag is clear, and in STOPPED otherwise. A STOP that comes after the last grant therefore changes nothing, and holes of earlier runs play no part. A RESUME with PTR at the end goes to RUNNING and ends in DONE in the next cycle, since nothing is in flight. The end raises a one-cycle pulse for IRQ_STATUS.REKEY.

PTR and the end of the region are 35 bits wide, so a region that ends at the top of the 40-bit space ends with PTR = 2^34. The end of the region is summed a cycle ahead of any command, which keeps the adder off the command path. A write of a job register reaches the unit at least a cycle before the access phase of the next APB transfer, so the sum is current when a START is checked.

Key commands on held key IDs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The key unit gets the held flag and SRC and DST from ``ime_rekey``. A command on a held key ID is taken and refused with REKEY_HELD in its start step, without a switch or an entropy draw. A ZEROIZE cancels a RANDOM that waits for entropy only when its key ID is not held, because a held one would only be refused. Otherwise the KEY_CMD write gets PSLVERR and the RANDOM goes on. START is refused with KEY_BUSY while a command on SRC or DST runs, so a command taken before the job started never switches a held key.

Verification
~~~~~~~~~~~~

The reference model applies the remap rule and the holes. A host read returns the last plaintext written to its line whichever key the line holds, so the plaintext checks keep their order rules. The stored ciphertext is checked at the controller. A write of a region line that reaches the controller before the job's write of that line must be under SRC and one after it under DST, and the job's own write must carry the line's last plaintext under DST. At DONE every region line but the holes decrypts under DST, and no line outside the region has changed.

``ime_rekey`` has a testbench of its own against a behavioural model (``rekey_unit_*``), and the tweak engine, RMW engine, tracker, regulator, key unit, read lanes and CSR benches each have tests of their re-key parts (``tweak_job_passes``, ``rmw_engine_job_order``, ``trk_rekey``, ``reg_job_wait``, ``ku_rekey_held``, ``read_lanes_rekey``, ``csr_rekey`` among them). The top-level tests are listed in ``dv/tests/rekey.list``.

Clock gating
------------

The line pipes hold most of the engine's flops and, without gating, load every cycle whether a line is in them or not. We stop the clock of a pipe stage register in every cycle in which no line enters it. Nothing at the ports changes, not by one cycle.

Gates and enables
~~~~~~~~~~~~~~~~~

Each gate is an ``ime_clock_gate`` and clocks one register bank, the whole set of fields that moves with a line through one stage. The four lanes of a direction always carry the four blocks of one line, so one gate serves all four. A gate is open for the next rising edge when its enable is high while the clock is low. The enable is the bank's own load term ORed with ``gate_open``, and the cell's test enable is ``i_test_en``. Each gated unit registers CG_CTRL.ENABLE once (``cg_enable_r``, reset 0) and forms ``gate_open = !i_rst_n || !cg_enable_r``, so every gate is open in reset and while gating is disabled. The CSR block adds one register between the field and the units, so a CG_CTRL write reaches the gates a few cycles after its access phase. Every load term leaves a flop through a few gates.

===================================================== ======== ==========================================================
Gate                                                  Count    Load term
===================================================== ======== ==========================================================
``ime_aes_enc_pipe`` ``g_stage[k].u_gate``            13 or 9  the valid of round k's input, and for k = 10 that valid and not the early exit
``ime_read_pipe`` ``g_stage[s].u_gate``               28       the valid of stage s-1, and for s = 21 that valid and not the early exit
tweak engine ``g_copy[k].u_gate``                     10       the next value of the copy chain's valid bit k (same tap rule)
tweak engine ``u_gate_rd_entry``, ``u_gate_wr_entry`` 2        the registered wait valid of each pipe
write lanes ``u_gate_read_ahead``                     1        the fetch valid of the read-ahead cycle (the whitened data and key)
write lanes ``u_gate_entry``                          1        lane entry (P xor K0 and the entry fields)
read lanes ``u_gate_capture``, ``u_gate_secded``      2        the R beat, and the valid of the capture stage
MAC core ``u_gate_<stage>_side``                      4        the stage valid (inner, outer, folded, output)
MAC core ``u_gate_<stage>_data``                      4        the stage valid and the line's check bit (output: the AES exit)
MAC core ``g_chain[k].u_gate_side``                   9        the side chain's valid of the stage before
key unit ``u_gate_staging``                           1        a taken KEY_DATA write, or the command state not idle
key unit ``u_gate_command``                           1        the command state not idle
===================================================== ======== ==========================================================

The engine has five encrypt pipes (the write lanes and the two tweak pipes with 13 gates, the AES-128 of each MAC core with 9) and one inverse pipe. The valid bits and every control flop (state machines, counters, pointers, credits, the tweak engine's copy valids, the fetch mark chain of the read lanes) stay on the free-running clock with their synchronous reset. So do the registers that load on admission inputs that arrive late in the cycle, the write lanes' lookup and fetch registers and the tweak engine's wait registers, because their load term would come too late for a gate enable. The CAM, tracker, intakes, regulator, re-key engine, RMW engine, downstream port, CSR block and key store are not gated, and the RAM macros have their own enables.

A line that leaves at an early tap does not enter the register after it, so that register's enable is its input valid and not the tap's exit. Bypass lines take the XTS-128 tap. A line that rides past the tap because the tap's exit slot is taken enters every register and opens every gate on its way. One line alone therefore opens encrypt registers 1 to 9 (XTS-128 and bypass) or 1 to 13 (XTS-256), inverse registers 1 to 20 or 1 to 28, and the MAC's AES registers 1 to 9.

The MAC core takes every R beat on the read side, and its side fields (fetch mark, tag, outcome code, check bit) carry each line's outcome code to the outcome store, which every read and fetch reads at its lane exit. Its side banks are therefore gated by the stage valid alone, and only its data banks (products, tail, Km, AES state and key window) by the stage valid and the check bit. Only a checked line enters the core's AES-128 pipe. The side fields of every line run beside it in a side chain of the same depth, so a line leaves the core ``MAC_LATENCY`` cycles after it entered, as before. The generator ties the check bit high, because every line it takes has integrity.

In the key unit the staging gate must be open whenever the command state is not idle, because the entropy draw writes the staging words in the draw state, and a cancelling zeroize and the end of every command clear them. The command gate clocks the expander's window and round state and the AES state that derives H and Km, and is open while a command runs. The expander gets that gated clock as ``i_window_clk``. Both banks keep their synchronous reset and wipe terms, which take effect because the gates are open in reset and while a command runs.

A gated register holds its last line when its stage is empty. Every reader of a gated field qualifies it with the stage's valid. The write lanes' tag of a key read error (``key_event_tag_r``) must load for lines that are dropped at entry as well, so it stays on the free-running clock.

Gate cell
~~~~~~~~~

``ime_clock_gate`` instantiates ``ICGx1_ASAP7_75t_R`` under ``IME_SYNTH_MACROS``, which ``make synth`` and the layout configuration define. It is a latch-based integrated gate with its enable sampled while the clock is low, and its SE pin takes ``i_test_en``. The platform marks the ICG cells don't-use and maps the flow's own clock gate module to a wire, so the wrapper instantiates the cell itself, and the layout configuration of a gated unit takes ICG off the don't-use list. No gate is built from a generic latch and AND.

In simulation the wrapper is a latch, transparent while the clock is low, ANDed with the clock by a continuous assignment. Verilator schedules such a derived clock in the same time step as its source, so a gated flop samples the values of the cycle before and never the value that a free-running flop writes on the same edge. A clock made by a nonblocking assignment would race the flops on the source clock and is not used. ``make elab`` excepts only this latch from its no-latch check.

Verification
~~~~~~~~~~~~

Each gated unit's testbench runs two copies of the unit side by side on the same stimulus, one with its gates enabled and one with them held open (by ``i_test_en`` on odd seeds and by a cleared enable on even seeds). It compares every control output in every cycle and every payload in every cycle its valid is high. This finds a reader of an empty stage. The same benches count the rising edges at every gate output, through a probe bound into ``ime_clock_gate``, and compare each count with the one they derive from the lines they sent into each stage, which finds an enable stuck open. At the top, every test runs with the gates on. The twin-top bench runs a gated top beside one with ``i_test_en`` high on the same stimulus and compares every port in every cycle.
