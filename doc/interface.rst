Guiro-IME interface specification
=================================

Guiro-IME encrypts every line that a server SoC writes to one DDR5-6400 subchannel and decrypts every line it reads back. It sits between the last-level-cache memory port and the subchannel controller. Caches hold plaintext and DRAM holds only ciphertext. Lines are encrypted with AES-XTS-128 or AES-XTS-256 under one of 512 key IDs, and key ID 0 passes data through unchanged.

Sizes in this specification are the parameters of ``ime_pkg``.

Clock and reset
---------------

The block has one clock, ``i_clk`` (425 MHz, shared with the subchannel controller), and one synchronous active-low reset, ``i_rst_n``. Every port below is sampled on the rising edge of ``i_clk``.

The subchannel controller and both upstream masters are in the same reset domain and must be reset together with the engine. No transfer crosses a reset.

A reset does the following:

- every request in flight is dropped and no response is sent for it,
- every key ID except 0 becomes invalid, so firmware must program keys again,
- all registers return to their reset values and the error log is emptied,
- the key store is scrubbed to zero, which takes 512 cycles after ``i_rst_n`` is released.

No port accepts a transfer while the logic behind it is in reset or scrubbing. ``AWREADY``, ``WREADY``, ``ARREADY`` of both upstream ports stay low until ``STATUS.SCRUB_DONE`` is set. A request presented in the first cycle after that is accepted normally. The APB port responds during the scrub. Until the scrub ends, STATUS reads 0x0000_0002 (SCRUB_DONE 0, KEY_BUSY 1) and KEY_STS.BUSY reads 1. One key command is taken then, and it waits for the scrub to end before it starts. KEY_DATA writes are taken until that command is written. The downstream master presents nothing until a request arrives.

Ports
-----

Parameters:

============== ===== =========================================================
Parameter      Value Meaning
============== ===== =========================================================
``ADDR_W``     40    byte address width, upstream and downstream
``UP_ID_W``    8     upstream AXI ID width
``UP_USER_W``  9     upstream AxUSER width, the key ID is AxUSER[8:0]
``DS_ID_W``    9     downstream AXI ID width
``LINE_W``     512   data width of every AXI port, one 64-byte line
``APB_ADDR_W`` 12    APB address width
``ENT_W``      128   entropy word width
``MAC_W``      32    integrity MAC width on WUSER and RUSER
============== ===== =========================================================

Upstream ports
~~~~~~~~~~~~~~

There are two AXI4 slave ports with the same signals, prefixed ``s0_`` (coherent port) and ``s1_`` (I/O port). Inputs carry ``i_`` and outputs ``o_`` in front of the prefix, for example ``i_s0_awvalid`` and ``o_s0_awready``.

============ ========= ========= ================================================
Signal       Direction Width     Notes
============ ========= ========= ================================================
awid         in        UP_ID_W
awaddr       in        ADDR_W
awlen        in        8
awsize       in        3
awburst      in        2
awuser       in        UP_USER_W key ID
awvalid      in        1
awready      out       1
wdata        in        LINE_W    byte b of the bus on bits [8b+7:8b]
wstrb        in        64
wlast        in        1
wvalid       in        1
wready       out       1
bid          out       UP_ID_W
bresp        out       2         OKAY or SLVERR
bvalid       out       1
bready       in        1
arid         in        UP_ID_W
araddr       in        ADDR_W
arlen        in        8
arsize       in        3
arburst      in        2
aruser       in        UP_USER_W key ID
arvalid      in        1
arready      out       1
rid          out       UP_ID_W
rdata        out       LINE_W
rresp        out       2         OKAY or SLVERR
rlast        out       1
rvalid       out       1
rready       in        1
============ ========= ========= ================================================

AxLOCK, AxCACHE, AxPROT, AxQOS and AxREGION are not present. The interconnect must drop them. The AxUSER bits above bit 8 do not exist.

Downstream port
~~~~~~~~~~~~~~~

One AXI4 master to the subchannel controller, with the same signal names prefixed ``m_`` (``o_m_awvalid``, ``i_m_awready`` and so on) and without AxUSER. It adds two user signals for the integrity MAC:

=============== ========= ========= ===============================================
Signal          Direction Width     Notes
=============== ========= ========= ===============================================
``o_m_wuser``   out       MAC_W     MAC of the line on the W beat, 0 for a line without integrity
``i_m_ruser``   in        MAC_W     MAC stored with the line, returned on its R beat
=============== ========= ========= ===============================================

The controller must store WUSER with the line and return it on RUSER when the line is read. Every transfer is one line: AxLEN 0, AxSIZE 6, AxBURST INCR, a 64-byte aligned address, WSTRB all ones and WLAST 1. The ID is ``{kind[1:0], tag[6:0]}`` with kind 0 for a read, 1 for a write and 2 for the fetch or the write of a read-modify-write. At most one request per ID is outstanding, so the controller may return R and B in any order across IDs. WVALID is never raised before the AWVALID of its write. The controller may take W before AW. RRESP or BRESP other than OKAY is an error for the request. ``m_bready`` is high except in reset. ``m_rready`` can drop for two cycles during a key switch and while the tweak of the returned line is still being computed.

APB4 and other ports
~~~~~~~~~~~~~~~~~~~~

============== ========= ========== ===============================================
Signal         Direction Width      Notes
============== ========= ========== ===============================================
i_psel         in        1
i_penable      in        1
i_pwrite       in        1
i_paddr        in        APB_ADDR_W byte address, bits [1:0] must be 0
i_pwdata       in        32
i_pstrb        in        4          must be 4'hF on a write
o_prdata       out       32
o_pready       out       1          always high, no wait states
o_pslverr      out       1          see the register table
i_ent_valid    in        1          entropy word valid
i_ent_data     in        ENT_W      128 random bits
o_ent_ready    out       1          the engine takes the word in this cycle
o_irq          out       1          level, registered, see the interrupt timing
i_test_en      in        1          scan test enable, opens every clock gate, held low in function
============== ========= ========== ===============================================

PPROT is not present.

Data format and cryptography
----------------------------

A line is 64 bytes at a 64-byte aligned address. Its line index is ``addr[39:6]``. Byte b of a line is on data bits [8b+7:8b] of every port.

Each line is one XTS data unit of four 16-byte blocks, as in IEEE Std 1619, clause 5. Block j holds bytes 16j to 16j+15, and byte k of a block is input byte k of the AES state (FIPS-197, section 3.4). The tweak of a line is its line index as a 128-bit little-endian value, so byte 0 of the tweak is ``index[7:0]`` and bytes 5 to 15 are zero. The engine computes ``T0 = AES-Enc(k2, tweak)`` and ``Tj+1 = Tj x alpha`` in GF(2^128) with the little-endian convention of IEEE Std 1619 (shift left by one bit across the 16 bytes, byte 0 lowest, and XOR 0x87 into byte 0 when bit 7 of byte 15 was set). Ciphertext block j is ``AES-Enc(k1, Pj xor Tj) xor Tj``. Key ID 0 stores the plaintext unchanged.

A key ID holds one mode. XTS-128 uses a 128-bit k1 and a 128-bit k2, XTS-256 a 256-bit k1 and a 256-bit k2. Key byte 0 is the first byte of the key as FIPS-197 writes it.

Integrity MAC
-------------

A key ID can be programmed with integrity on (KEY_CMD.INTEGRITY). Every line written under such a key ID carries a 32-bit MAC on ``o_m_wuser`` with its W beat, and every line read under it, by a read or by the fetch of a read-modify-write, is checked against the MAC that the controller returns on ``i_m_ruser``. Lines of key IDs without integrity, key ID 0 included, are written with WUSER 0, and their RUSER is ignored. The upstream ports do not change.

The MAC keys are derived from the data keys when the command is prepared, before its switch. With AES-Enc under the key's mode (AES-128 for XTS-128, AES-256 for XTS-256):

- ``H = AES-Enc(k2, D_H)`` and ``Km = AES-Enc(k1, D_M)``,
- ``D_H`` is the block with byte 0 = 0x48, byte 15 = 0x80 and every other byte 0,
- ``D_M`` is the block with byte 0 = 0x4D, byte 15 = 0x80 and every other byte 0.

Read as 128-bit little-endian values, both are above every tweak input, so neither is ever the tweak of a line. H and Km are key material. No register, data beat or error log entry carries them, and a zeroize clears them.

The MAC of a line with ciphertext blocks C0 to C3 (block j is bytes 16j to 16j+15) at line index ``idx`` under key ID ``kid`` is:

- ``S = GHASH(H, C0 || C1 || C2 || C3 || L)``, the GHASH function of NIST SP 800-38D (section 6.4) over the 64 bytes of the line as additional authenticated data, no ciphertext, and the length block ``L`` of 512 bits of additional data and 0 bits of ciphertext (bytes 0 to 15 of L are 00 00 00 00 00 00 02 00 00 00 00 00 00 00 00 00). Byte k of a block is byte k of the GCM bit string, so bit 7 of byte 0 is its first bit.
- ``B`` is the 128-bit little-endian value ``idx + kid x 2^112``: bytes 0 to 4 hold the line index, byte 14 holds kid[7:0], bit 0 of byte 15 holds kid[8], and every other bit is 0.
- ``X = S xor B``, and the MAC is bytes 0 to 3 of ``AES-Enc(Km, X)`` under AES-128, byte 0 on WUSER[7:0].

The integrity flag, like the mode, is fixed at a request's AR or AW handshake for every line of the request, and follows the key switch window of the ordering rules. A command that turns integrity on or off therefore applies to requests handshaken after its switch.

Outcomes of a read line of a key ID with integrity on, in order of precedence:

=========================================== ==================== ======================================================
Case                                        RRESP, data          Error log cause, counters
=========================================== ==================== ======================================================
controller RRESP is not OKAY                SLVERR, zero         DS_RD, the MAC is not checked
R-K1D or R-MAC word uncorrectable           SLVERR, zero         KEY_UE
RUSER differs from the MAC of the line      SLVERR, zero         MAC, PORTn_MAC_FAIL + 1
otherwise                                   OKAY, the plaintext  none
=========================================== ==================== ======================================================

The fetch of a read-modify-write is checked the same way. A fetch that fails its MAC makes the read-modify-write fail with cause MAC. Nothing is written, the line keeps its old contents, the burst's B is SLVERR, PORT1_MAC_FAIL counts 1 and the log entry has the line's address, the key ID, port 1 and direction write. A W-MAC word that is uncorrectable fails a write or read-modify-write line with KEY_UE before it is issued.

The MAC detects a changed ciphertext or MAC bit, a line moved to another address, a line written under another key ID and a line written under an earlier key of the same key ID, each except with probability 2^-32. It cannot detect the replay of an older line with its MAC at the same address under the same key, because the engine keeps no per-line state, so such a read returns the older line with OKAY. A line never written under an integrity key fails its check when read under that key (unless the stored RUSER happens to match), so firmware must write every line of a page before its first read.

Registers
---------

All registers are 32 bits wide at 4-byte aligned offsets. All 12 bits of PADDR are decoded, so an address with bits [1:0] not zero is unmapped. A read of an unmapped offset returns PSLVERR with read data 0. A write to an unmapped or read-only offset, or with PSTRB other than 4'hF, returns PSLVERR and has no effect. Bits that the field table does not name read as 0, and writes to them are ignored without PSLVERR. The write-only registers read as 0 without PSLVERR. No register ever returns a key bit.

================= ====== ====== ==========================================================
Register          Offset Access Reset
================= ====== ====== ==========================================================
VERSION           0x000  RO     0x0001_0400
STATUS            0x004  RO     0x0000_0002 until the scrub ends
IRQ_STATUS        0x008  W1C    0
IRQ_ENABLE        0x00C  RW     0
KEY_CMD           0x010  WO     reads 0
KEY_STS           0x014  RO     0x0000_0001 until the scrub ends, then 0
KEY_INFO          0x018  RW     KID 0, VALID 1 (key ID 0)
FWD_CTRL          0x01C  RW     ENABLE 1
CG_CTRL           0x020  RW     ENABLE 1
KEY_DATA0..15     0x040  WO     reads 0, word i at 0x040 + 4i
PORT0_ALLOW       0x080  RW     KID_LO 0, KID_HI 511
PORT0_SHARE       0x084  RW     WEIGHT 1, CAP 4096
PORT1_ALLOW       0x088  RW     KID_LO 0, KID_HI 511
PORT1_SHARE       0x08C  RW     WEIGHT 1, CAP 4096
ERR_STATUS        0x0C0  RO     0
ERR_ADDR_LO       0x0C4  RO     0
ERR_ADDR_HI       0x0C8  RO     0
ERR_INFO          0x0CC  RO     0
ERR_POP           0x0D0  WO     reads 0
ECC_CE_COUNT      0x100  RW     0, any write clears
ECC_UE_COUNT      0x104  RW     0, any write clears
PORT0_RD_LINES    0x140  RW     0, any write clears
PORT0_WR_LINES    0x144  RW     0, any write clears
PORT0_ERR_LINES   0x148  RW     0, any write clears
PORT0_MAC_FAIL    0x14C  RW     0, any write clears
PORT1_RD_LINES    0x150  RW     0, any write clears
PORT1_WR_LINES    0x154  RW     0, any write clears
PORT1_ERR_LINES   0x158  RW     0, any write clears
PORT1_MAC_FAIL    0x15C  RW     0, any write clears
PORT0_RD_FWD      0x160  RW     0, any write clears
PORT1_RD_FWD      0x164  RW     0, any write clears
================= ====== ====== ==========================================================

Fields:

=============== ======= ================ ============================================================
Register        Bits    Field            Meaning
=============== ======= ================ ============================================================
VERSION         31:16   MAJOR            major version, 1
VERSION         15:8    MINOR            minor version, 4
STATUS          0       SCRUB_DONE       key store scrub finished, ports open
STATUS          1       KEY_BUSY         same as KEY_STS.BUSY
IRQ_STATUS      0       ERR_LOG          an entry was pushed into the error log
IRQ_STATUS      1       KEY_DONE         a key command ended (done or refused)
IRQ_STATUS      2       ECC_CE           a key word needed a single-bit correction
IRQ_STATUS      3       ECC_UE           a key word had an uncorrectable error
IRQ_STATUS      4       ERR_OVF          an error log entry was lost because the log was full
IRQ_STATUS      5       REKEY            a re-key run ended in DONE or STOPPED
IRQ_ENABLE      5:0     same bits        ``o_irq`` is high in the cycle after (IRQ_STATUS and IRQ_ENABLE) is not zero
KEY_CMD         1:0     OP               1 PROGRAM, 2 RANDOM, 3 ZEROIZE
KEY_CMD         4       MODE             0 XTS-128, 1 XTS-256 (ignored by ZEROIZE)
KEY_CMD         5       INTEGRITY        1 turns the integrity MAC on for the key ID (ignored by ZEROIZE)
KEY_CMD         24:16   KID              key ID 1 to 511
KEY_STS         0       BUSY             a command is running or the scrub has not ended
KEY_STS         1       SWITCHED         the running or last command has switched the key
KEY_STS         2       DONE             the last command ended
KEY_STS         3       ERROR            the last command was refused or cancelled
KEY_STS         7:4     CODE             1 K1_EQ_K2, 2 WORDS_MISSING, 3 CANCELLED, 4 REKEY_HELD
KEY_STS         24:16   KID              key ID of the last command
KEY_INFO        0       VALID            read only, the key ID in KID has a valid key (1 for key ID 0)
KEY_INFO        4       MODE             read only, mode of the key ID in KID, 0 XTS-128, 1 XTS-256 (0 when not valid)
KEY_INFO        5       INTEGRITY        read only, the key ID in KID has integrity on (0 when not valid)
KEY_INFO        24:16   KID              key ID to report, written by software
FWD_CTRL        0       ENABLE           read-after-write forwarding is on
CG_CTRL         0       ENABLE           clock gating of idle pipe stages is on
KEY_DATAi       31:0    WORD             key bytes 4i to 4i+3 of the staged key, byte 4i on bits [7:0]
PORTn_ALLOW     8:0     KID_LO           lowest key ID the port may use
PORTn_ALLOW     24:16   KID_HI           highest key ID the port may use
PORTn_SHARE     3:0     WEIGHT           arbitration weight 1 to 15, a written 0 is stored as 1
PORTn_SHARE     28:16   CAP              lines admitted per 4,096 cycles, values above 4,096 stored as 4,096, 4,096 means no cap
ERR_STATUS      4:0     COUNT            entries in the error log, 0 to 16
ERR_STATUS      15:8    OVERFLOW         entries lost, saturating at 255, cleared only by a reset
ERR_ADDR_LO     31:0    ADDR             address bits [31:0] of the oldest entry
ERR_ADDR_HI     7:0     ADDR             address bits [39:32] of the oldest entry
ERR_INFO        8:0     KID              key ID of the failed request
ERR_INFO        12      PORT             0 coherent, 1 I/O
ERR_INFO        13      WRITE            0 read, 1 write
ERR_INFO        14      REKEY            the entry is of a re-key job line
ERR_INFO        19:16   CAUSE            see the error table
ERR_INFO        31      VALID            the log is not empty
ERR_POP         any     any              a write removes the oldest entry, no effect when empty
ECC_CE_COUNT    31:0    COUNT            corrected key words read, saturating
ECC_UE_COUNT    31:0    COUNT            uncorrectable key words read, saturating
PORTn_RD_LINES  31:0    COUNT            read lines admitted from the port, wrapping
PORTn_WR_LINES  31:0    COUNT            write lines admitted from the port, wrapping
PORTn_ERR_LINES 31:0    COUNT            error log entries of the port, lost ones included, STRAY and REKEY entries excluded, wrapping
PORTn_MAC_FAIL  31:0    COUNT            lines of the port that failed their MAC check, reads and read-modify-write fetches, wrapping
PORTn_RD_FWD    31:0    COUNT            read lines of the port that were forwarded and returned OKAY, wrapping
=============== ======= ================ ============================================================

The ECC counters count bank reads. A bank word is 256 key bits in four SECDED code words, and each bank read adds 1 to ECC_CE_COUNT when at least one code word was corrected and 1 to ECC_UE_COUNT when at least one was uncorrectable, and sets the matching IRQ_STATUS bit. A read line op reads bank R-K2 at admission and bank R-K1D when the controller returns its data (a forwarded read reads R-K2 only), a write reads W-K2 at admission and W-K1 at lane entry, a read-modify-write reads W-K2, R-K1D and W-K1, and a re-key job line reads W-K2 twice (SRC's k2, then DST's, the second even when the first is uncorrectable), R-K1D of SRC and W-K1 of DST. An op that fails before a key access does not make it (a write whose k2 word is uncorrectable never reads W-K1), a write line with an empty byte mask reads no bank, and an op of key ID 0 reads the banks like any other. A read whose controller data came back with an error still reads R-K1D, and so does the fetch of a read-modify-write. Banks R-MAC and W-MAC are read only by lines of key IDs with integrity on, R-MAC together with R-K1D and W-MAC together with W-K1, and each such read counts as one more bank read. The switch of a key command reads the six bank words of its key ID once. A lookup that a retiring key serves from the shadow reads no bank and is not counted.

Every key switch, whether of a PROGRAM, a RANDOM or a ZEROIZE, rewrites the six bank words of its key ID, which also removes any bit error in them.

A request that fails at its handshake becomes exactly one line op, whatever its length. It adds 1 to PORTn_RD_LINES or PORTn_WR_LINES and costs one token, like any other line. IRQ_STATUS.ERR_LOG is set only by an entry that enters the log. An entry lost because the log is full sets ERR_OVF alone.

The error log holds 16 entries, and up to four entries can arrive in one cycle. An ERR_POP write removes the oldest entry, and a read in any later access phase sees the next one. A pop and new entries in the same cycle are all taken as far as the room after the pop allows, so a full log that is popped as an entry arrives stays full and loses nothing. An entry that finds no room is lost, and so is every entry of a cycle beyond the room left. Which entries of one cycle are kept when not all fit is free. Each lost entry adds 1 to ERR_STATUS.OVERFLOW, which saturates at 255 and is cleared only by a reset, and each still counts in PORTn_ERR_LINES.

The order of the entries in the log is free, even for the lines of one burst, of one AXI ID or of one port, and an entry can enter the log before or after the response of its request has left the engine. One case is fixed. When a request of one line fails and no other line fails between its handshake and its response, its entry is in the log at the latest in the cycle after its first R beat or its B is presented, so it is logged ahead of any request handshaken after that cycle. Otherwise software and tests match entries by their fields, not by their position.

ERR_ADDR_LO, ERR_ADDR_HI and ERR_INFO read 0 while the log is empty. A write that clears a counter takes effect first, and events of the same cycle are counted after it. An interrupt status bit that is set and cleared in the same cycle stays set.

Interrupt timing, with every register value taken as a read in that cycle would return it:

- A write of IRQ_STATUS or IRQ_ENABLE changes the register from the first cycle after its APB access phase.
- ``o_irq`` is registered. In every cycle it equals (IRQ_STATUS and IRQ_ENABLE) of the previous cycle reduced by OR, so it follows any change of either register one cycle later, and it is low in the first cycle after reset.
- ERR_LOG is set in the first cycle in which the new entry is in the log. ERR_OVF is set in the first cycle in which the lost entry is counted in ERR_STATUS.OVERFLOW, and ECC_CE and ECC_UE in the first cycle in which their counter has counted the bank read. A saturated count does not change, but the bit is set in the same cycle.
- KEY_DONE is set in the cycle after the first one in which KEY_STS reads BUSY 0 and DONE 1 at the end of a command.
- REKEY is set in the cycle after the first one in which REKEY_STATUS.STATE reads DONE or STOPPED at the end of a run.

KEY_DATA is a 512-bit write-only staging register. k1 is in words 0 to 7 and k2 in words 8 to 15, and XTS-128 uses only words 0 to 3 and 8 to 11. It reads as zero and is cleared when any command ends, whether it was done or refused. A KEY_DATA write while a command runs, from the KEY_CMD write that took it until KEY_STS.BUSY clears, returns PSLVERR and is ignored. During the scrub KEY_DATA writes are taken although BUSY reads 1, as long as no command has been taken.

A KEY_CMD write returns PSLVERR and is ignored when OP is 0, when KID is 0, or while a command runs. The one exception is a ZEROIZE written while a RANDOM command still waits for entropy, when its key ID is not held by a re-key job. The ZEROIZE is taken, the RANDOM command is cancelled and its partial key is cleared, and the zeroize runs. A ZEROIZE in the cycle in which the last entropy word is taken still cancels the RANDOM, and that word is dropped. The cancelled command is not reported separately. When the zeroize ends, KEY_STS shows ERROR with CODE CANCELLED, and the zeroize itself has taken effect.

Key commands
------------

A command that is taken sets KEY_STS.BUSY and clears SWITCHED, DONE, ERROR and CODE. Then:

- PROGRAM checks first that every KEY_DATA word its mode uses has been written since the last clear (else CODE WORDS_MISSING), then that k1 differs from k2 (else CODE K1_EQ_K2). A refused command ends a few cycles after the KEY_CMD write, when its check is done, with ERROR set, and nothing changes. BUSY reads 1 until then, as for any command.
- RANDOM takes two entropy words for XTS-128 (k1, then k2) or four for XTS-256 (k1 bits [127:0], k1 bits [255:128], k2 bits [127:0], k2 bits [255:128]). Each word is taken in a cycle where ``i_ent_valid`` and ``o_ent_ready`` are both high. Bit i of the word is bit i of that key part, so key byte 0 is bits [7:0]. A key with k1 equal to k2 is refused as above. The key bits are never visible in any register.
- ZEROIZE needs no data. The key ID becomes invalid.

A command that is not refused then switches the key. From the switch on, every request handshaken for that key ID uses the new key (or fails as an invalid key ID after a zeroize), and KEY_STS.SWITCHED is set. Every request handshaken before the switch finishes with the old key. The command then waits for two kinds of work:

- every line operation of any key ID that the engine admitted before the switch, until its last key access,
- every request of the command's own key ID handshaken before the switch, until the last key access of its last line.

When both are done, BUSY is cleared and DONE is set, and IRQ_STATUS.KEY_DONE is set. The next command can be written only then. While a command runs, requests of every key ID keep flowing. The switch itself holds AWREADY and ARREADY low on both ports and pauses the pipelines for at most two cycles.

A request of another key ID that had not been admitted at the switch is never waited for, so a master that holds RREADY or BREADY low or holds back its W beats cannot delay the command through such a request. A request of the command's own key ID must use the old key, so the command waits for it for as long as it waits in its port, whether its master holds it back (for example, its W beats have not come, or RREADY held low keeps the port's read entries) or its port's CAP is 0.

The first kind of work is bounded by the engine. Take a controller that returns every R and B within L cycles of its AR or W handshake and never holds ARREADY, AWREADY or WREADY low. When no request of the command's key ID is waiting for admission at the switch, BUSY reads 0 at most L + 450 cycles after SWITCHED first reads 1, provided no two of the operations admitted before the switch are to one line. Operations of one line complete one after another, so the worst case, with all 272 tracker entries held by one line at the switch, is 288 x L + 95,000 cycles.

Firmware sequences
------------------

The tests and the C header ``sw/ime_regs.h`` implement these sequences by name.

===================================================== =============================================================================
Sequence                                              Register steps
===================================================== =============================================================================
``ime_key_program(kid, mode, k1, k2, integrity)``     write KEY_DATA words (0..3 and 8..11 for XTS-128, 0..15 for XTS-256), write KEY_CMD {OP 1, MODE, INTEGRITY, KID}, poll KEY_STS until BUSY is clear, return CODE
``ime_key_random(kid, mode, integrity)``              write KEY_CMD {OP 2, MODE, INTEGRITY, KID}, poll KEY_STS until BUSY is clear, return CODE
``ime_key_info(kid)``                                 write KEY_INFO {KID}, read KEY_INFO, return VALID, MODE and INTEGRITY
``ime_key_zeroize(kid)``                              write KEY_CMD {OP 3, KID}, poll KEY_STS until BUSY is clear, return CODE
``ime_port_allow(port, kid_lo, kid_hi)``              write PORTn_ALLOW
``ime_port_share(port, weight, cap_lines_per_4k)``    write PORTn_SHARE
``ime_err_pop()``                                     read ERR_INFO, and if VALID read ERR_ADDR_LO and ERR_ADDR_HI, then write ERR_POP, and return address, kid, port, direction and cause
===================================================== =============================================================================

In the C header every key sequence also guards its steps, because its register write cannot see PSLVERR. It returns without a write for a key ID of 0 or above 511. Before it stages or writes, it polls KEY_STS until BUSY is clear and clears IRQ_STATUS.KEY_DONE. After its KEY_CMD write it polls KEY_STS until BUSY is clear. A command whose BUSY was never seen and whose KEY_DONE is still clear was refused, and so is one whose KEY_STS.KID is another key ID. Each poll stops after ``IME_KEY_POLL_LIMIT`` reads (1,000,000 unless the driver sets it). The sequence then returns CODE (0 to 4) or one of these results:

========================== ===== =====================================================
Result                     Value Meaning
========================== ===== =====================================================
``IME_KEY_RESULT_BAD_KID`` 0x10  key ID 0 or above 511, nothing written
``IME_KEY_RESULT_BUSY``    0x11  an earlier command still ran at the bound, nothing written
``IME_KEY_RESULT_REFUSED`` 0x12  the KEY_CMD write was not taken
``IME_KEY_RESULT_TIMEOUT`` 0x13  the command was taken and still ran at the bound
========================== ===== =====================================================

Because of the idle wait, the header's ``ime_key_zeroize`` cannot cancel a RANDOM that waits for entropy, which takes a plain KEY_CMD write. An interrupt handler must leave IRQ_STATUS.KEY_DONE alone while a key sequence runs. The testbench's tasks of the same names write the register steps of the table without these guards.

Requests
--------

Coherent port
~~~~~~~~~~~~~

The coherent port takes only whole lines: AxLEN 0, AxSIZE 6, a 64-byte aligned address and, for a write, WSTRB all ones. Any other request fails with cause UNSUPPORTED. WSTRB is checked at the W beat, and only for a write that passed its handshake checks, so a partial write whose key ID fails them fails with KID_RANGE or KID_INVALID instead. AxBURST is not checked on this port, so a one-beat request of any burst type, the reserved value 3 included, is taken as a line.

I/O port
~~~~~~~~

The I/O port takes INCR bursts of any beat size (AxSIZE 0 to 6) at any start address. Beats follow the AXI4 rules: the first beat covers the start address up to the end of its beat-size container, every later beat covers the next aligned container, and a beat's bytes sit on the byte lanes of their addresses (lane = address modulo 64). The burst limit is 256 bytes of beats. With a beat size of 2^AxSIZE bytes, AxLEN + 1 must be at most 256 / 2^AxSIZE, or one more when the start address is not aligned to the beat size. A burst must not cross a 4 KB boundary. Every AxBURST other than INCR fails with cause UNSUPPORTED, a one-beat FIXED burst and the reserved value 3 included, and so do longer bursts and bursts that cross 4 KB. A burst therefore touches at most five lines.

The engine works on lines. The beats of a burst that fall in one line form one line operation.

- A write line takes the union of the strobes of its beats. A strobe bit outside the byte lanes of its beat is ignored.
- When the union is all ones the line is written. When it is empty the line is left untouched and succeeds. Any other union is a read-modify-write: the line is read, decrypted with the request's key, the strobed bytes are replaced, and the line is encrypted with the same key and written back.
- A read line is read once and serves every beat of the burst that falls in it. Each R beat carries the whole decrypted line, so the bytes on the beat's own lanes are the bytes of its addresses. An unaligned 64-byte head beat therefore also carries the bytes below the start address.

A read-modify-write reads and writes one line. Its fetch and its write reach the controller as a read and a write with kind 2 in the ID. Nothing is written for a read-modify-write that fails before its write is issued, whatever the cause.

Key ID checks
~~~~~~~~~~~~~

The key ID is AxUSER[8:0]. It is checked once, at the AR or AW handshake, against the port's ALLOW range (KID_LO to KID_HI inclusive, key ID 0 included) and against the key ID's valid flag. Key ID 0 is always valid. The valid flag, the mode and the key that apply are fixed at that handshake for every line of the request, except where a re-key job serves the line with another key ID (see Remap).

A write of PORTn_ALLOW takes effect in the first cycle after its APB access phase. An AR or AW handshake of port n in that cycle or later is checked against the new range, and one in the access phase or earlier against the old range. Requests handshaken before are not checked again. When KID_LO is above KID_HI, the port takes no key ID, key ID 0 included. PORTn_SHARE acts on admission and never on these checks (see Sharing between ports).

Responses and errors
--------------------

Every beat of a failed read returns RRESP SLVERR with zero data. A write burst returns one B, which is SLVERR if any of its lines failed. The lines of a burst that did not fail are read or written normally. A request that fails before it is issued never reaches the controller. Each failed line pushes one entry into the error log with the address of its line. A request that fails at its handshake pushes one entry, with the address of its first line (the start address with bits [5:0] cleared).

=================== ===== ============================================== =====================
Cause               Code  Raised when                                    Reaches the controller
=================== ===== ============================================== =====================
KID_INVALID         1     the key ID has no valid key at the handshake   no
KID_RANGE           2     the key ID is outside the port's ALLOW range   no
KEY_UE              3     a key word of the line had a double-bit error  no, unless the error was found after the read was issued
DS_RD               4     the controller returned an error for a read    yes
DS_WR               5     the controller returned an error for a write   yes
RMW_FETCH           6     the fetch of a read-modify-write got an error  the fetch only
UNSUPPORTED         7     see the port rules above                       no
STRAY               8     a downstream R or B arrived with no request    not applicable
MAC                 9     the line read by a read or by the fetch of a   yes
                          read-modify-write failed its MAC check
=================== ===== ============================================== =====================

When a request fails for more than one reason at its handshake, the cause is the first of UNSUPPORTED, KID_RANGE, KID_INVALID. A stray downstream response is accepted, dropped and logged with address 0, key ID 0 and PORT 0. WRITE is 1 for a stray B and 0 for a stray R. A KEY_UE on the k2 word of a read is found before issue. A KEY_UE on the k1 word of a read is found after the controller returned the line, and the read returns SLVERR with zero data. A KEY_UE on either key word of a write is found before the write is issued.

A read-modify-write reads its key three times (k2 once for the tweak of both passes, k1 for the fetch decrypt and k1 for the write) and fails with KEY_UE when any of those words has a double-bit error. It fails with RMW_FETCH when its fetch returns an error, and with DS_WR when its write does. In the first two cases nothing is written and the line keeps its old contents. Every failure makes the burst's B SLVERR and pushes one log entry with the line's address, the key ID, port 1 and direction write.

The engine never retries a write or the write of a read-modify-write that ends in DS_WR. The line then holds whatever the controller kept, so a controller that drops a write on error leaves the old contents.

Single-bit errors in key words are corrected and counted in ECC_CE_COUNT. The key store is never written back by hardware.

Ordering
--------

Per port, R beats and B responses of one AXI ID are returned in the order of their requests' handshakes. Requests with different IDs never wait for each other, except that a port's later requests wait while its next operation waits at admission (see Remap). R beats of bursts with different IDs may interleave. A failed request keeps its place in its ID's order.

The following rules apply where requests meet on one line:

- Two requests on the same channel of the same port reach the controller in handshake order, except a read-modify-write and a write or read-modify-write of the I/O port with different AXI IDs, whose order is free (below).
- Between the read and the write channel, and between the two ports, the order of two requests to one line is free until the earlier one's response has left the engine. A write's B is sent only after the controller's B, so a master that needs a read to see its write waits for B.
- A read handshaken after the B of a write to its line was received returns that write or a later one.
- A read that overlaps writes to its line (handshaken before their B, with its last R beat after their AW handshake) returns exactly one of: the line as it was before those writes, or the line as written by one of them. It never returns a mix of two.
- A read and a write of one line admitted in the same cycle are ordered write first. Since admission is not visible at the ports, this is a case of the rule above.
- Several reads of one line may be in flight to the controller together. A write is sent to the controller only when no older operation on its line is in flight.

A read-modify-write counts as a write of its line from its AW handshake until its write's B, and as nothing more. Where it meets other requests on one line:

- All writes and read-modify-writes of one line, on the same port and AXI ID or not, take effect one at a time in admission order, and each read-modify-write merges into the line as the ones admitted before it left it. Two read-modify-writes of one line that are both in flight never lose each other's bytes.
- A read-modify-write and a write or another read-modify-write of the I/O port with the same AXI ID are admitted in handshake order, so a full-line write that follows a partial one overwrites it, and a partial one that follows a full-line write merges into it.
- Between the coherent port and the I/O port, and between different AXI IDs, which of two requests to one line goes first is free, as for plain writes. The outcome is always one of the two orders, never a mix.
- A read of the line returns the line as it was before a read-modify-write or as it is after it, never the fetched line or a partly merged one.
- The merge uses the read-modify-write's own key for the decrypt and the encrypt. When the line was last written with another key, the bytes it keeps are the decryption of the stored ciphertext under its key.
- A read-modify-write that fails leaves the line as it was, and the next operation on the line sees that.

Key switch window:

- a request handshaken before the KEY_CMD write uses the old key, however late its lines are admitted,
- a request handshaken after software has seen KEY_STS.SWITCHED for the command uses the new key,
- a request handshaken in between may use either, and uses one key for all its lines and all its key accesses.

A line read with key k returns what was last written to it with key k. A line written with one key and read with another returns the decryption of the stored ciphertext under the reading key, which is not the plaintext.

Read-after-write forwarding
---------------------------

A read of a line whose full-line write is still in the engine can take that write's plaintext from the engine instead of from the controller. Such a read is forwarded. It issues no AR, and its first R beat can leave about a dozen cycles after its AR handshake instead of after the write's B and a controller read. A forwarded read returns exactly the data that it would read from the controller once the write's B has arrived, so forwarding changes no ordering rule above and is seen only in latency, in the controller's traffic and in PORTn_RD_FWD.

A read line is forwarded when, at the point where the engine orders it among the operations on its line, all of these hold:

- forwarding is enabled (FWD_CTRL.ENABLE),
- the newest write-type operation on the line that is ordered before the read (a write, a read-modify-write or a re-key job line) is a full-line host write W that has not yet been completed by its controller B or by a failure,
- W has passed its last key reads (W-K1, and W-MAC for a key ID with integrity) and found them correctable,
- the read is served with the same key ID as W (after the re-key remap) and with the same key, that is, neither the read nor W is served from a retiring key of a key command that switched W's key ID after W was ordered.

Otherwise the read is ordered and sent to the controller as before. Reads behind a read-modify-write or a re-key job line, reads of another key ID than W, and reads ordered before W's key reads came back are never forwarded. A read and a write of one line ordered in the same cycle are ordered write first, and the read is not forwarded from that write, because the write cannot have passed its key reads yet. Whether a particular read that meets a write in flight is forwarded depends on cycle timing that the ports do not show, so a test may count forwarded reads only where the rules above leave no choice (for example, with forwarding enabled, a read of W's key ID after the re-key remap, handshaken after W's AW has been issued on the controller port and before W's B comes back, where W is a full-line host write, no key command on that key ID is in flight and no later write of the line was handshaken).

Outcomes of a forwarded read line:

=========================================== ==================== ======================================================
Case                                        RRESP, data          Error log cause, counters
=========================================== ==================== ======================================================
R-K2 word of the read uncorrectable         SLVERR, zero         KEY_UE, ECC_UE_COUNT + 1
otherwise                                   OKAY, W's plaintext  PORTn_RD_FWD + 1
=========================================== ==================== ======================================================

A forwarded read of a key ID with integrity returns OKAY, since its data never left the engine and no MAC is checked. It still reads R-K2 at admission, as every read does, and reads neither R-K1D nor R-MAC. It counts in PORTn_RD_LINES like every read line, and in the key switch window like every request: a forwarded read counts as done for a key command when its R-K2 read and its forward decision are both done. PORTn_RD_FWD has counted a forwarded line that returns OKAY by the cycle after the line's first R beat.

A write that fails before it is issued (KEY_UE on its W-K2, W-K1 or W-MAC word) never gives its data to a read, because forwarding waits for those key reads. Only a controller error can fail a write after it has forwarded (DS_WR). A read ordered after a write that ends in DS_WR, and before any later write of the line, returns either that write's data or the line as the controller holds it, and never a mix of the two.

FWD_CTRL.ENABLE is 1 after reset. A write that clears it stops forwarding for every read ordered after the cycle that follows its APB access phase. Reads that are already forwarded complete normally. Setting it again starts forwarding for reads ordered after the same point.

Performance with forwarding:

- A forwarded read of one line, with the engine otherwise idle, has its first R beat at most 16 cycles after its AR handshake, in every mode and with integrity on or off.
- Both ports write lines and read each one back about 32 cycles after the write's handshake, with 64 key IDs mixing XTS-128 and XTS-256 and a controller at 60-cycle latency: at least 0.95 write line and 0.95 read line per cycle for the two ports together over 20,000 cycles, every read forwarded and no AR issued for them.
- A key command on a key ID outside such a stream leaves the stream's reads forwarded. The worst R latency (AR handshake to first R beat) of the stream's reads handshaken while the command runs, from its KEY_CMD write to its end, is at most 4 cycles above the worst of the stream's other reads.
- Every other performance target holds with forwarding on and off.

Background re-key
-----------------

A re-key job re-encrypts a region of whole lines in place from a source key ID (SRC) to a destination key ID (DST), while both ports keep running. Firmware writes the job registers, starts the job over APB and is told by IRQ_STATUS.REKEY when the job has ended. The region stays readable and writable from both ports during the job under either key ID, so a VM's memory can move to a new key without stopping the VM. Key ID 0 is allowed on either side, so a job can also encrypt a plaintext region in place or decrypt one.

Registers
~~~~~~~~~

================= ====== ====== ==========================================================
Register          Offset Access Reset
================= ====== ====== ==========================================================
REKEY_SRC         0x180  RW     0
REKEY_DST         0x184  RW     0
REKEY_BASE_LO     0x188  RW     0
REKEY_BASE_HI     0x18C  RW     0
REKEY_LINES       0x190  RW     0
REKEY_SHARE       0x194  RW     WEIGHT 1, CONTEXTS 8, CAP 4096
REKEY_CTRL        0x198  WO     reads 0
REKEY_STATUS      0x19C  RO     0 (IDLE)
REKEY_PTR_LO      0x1A0  RO     0
REKEY_PTR_HI      0x1A4  RO     0
REKEY_FAIL_LO     0x1A8  RO     0
REKEY_FAIL_HI     0x1AC  RO     0
REKEY_HOLE_IDX    0x1B0  RW     0
REKEY_HOLE_LO     0x1B4  RO     0
REKEY_HOLE_HI     0x1B8  RO     0
REKEY_WRITTEN     0x1BC  RO     0
================= ====== ====== ==========================================================

=============== ======= ================ ============================================================
Register        Bits    Field            Meaning
=============== ======= ================ ============================================================
REKEY_SRC       8:0     KID              source key ID
REKEY_DST       8:0     KID              destination key ID
REKEY_BASE_LO   31:0    LINE             line index bits [31:0] of the first line (byte address bits [37:6])
REKEY_BASE_HI   1:0     LINE             line index bits [33:32] of the first line
REKEY_LINES     31:0    COUNT            number of lines in the region
REKEY_SHARE     3:0     WEIGHT           write arbitration weight of the job, 1 to 15, a written 0 is stored as 1
REKEY_SHARE     8:4     CONTEXTS         read-modify-write entries the job may hold, 1 to 16, 0 stored as 1, above 16 stored as 16
REKEY_SHARE     28:16   CAP              job lines admitted per 4,096 cycles, values above 4,096 stored as 4,096, 4,096 means no cap
REKEY_CTRL      0       START            start a job from IDLE
REKEY_CTRL      1       STOP             stop admitting job lines
REKEY_CTRL      2       RESUME           take a STOPPED job back to RUNNING from PTR
REKEY_CTRL      3       RELEASE          end a DONE or STOPPED job and its remap
REKEY_STATUS    1:0     STATE            0 IDLE, 1 RUNNING, 2 DONE, 3 STOPPED
REKEY_STATUS    2       STOPPING         RUNNING, and the run will end in STOPPED (see Job states)
REKEY_STATUS    3       ERROR            a job line has failed since START
REKEY_STATUS    4       REFUSED          the last REKEY_CTRL write was refused
REKEY_STATUS    11:8    CODE             refusal code of the last refused REKEY_CTRL write, see below
REKEY_STATUS    20:16   HOLES            number of holes, 0 to 16
REKEY_PTR_LO    31:0    LINE             PTR bits [31:0]
REKEY_PTR_HI    2:0     LINE             PTR bits [34:32]
REKEY_FAIL_LO   31:0    LINE             line index bits [31:0] of the first failed line since START
REKEY_FAIL_HI   1:0     LINE             line index bits [33:32] of the first failed line
REKEY_HOLE_IDX  3:0     INDEX            hole list entry shown by REKEY_HOLE_LO and REKEY_HOLE_HI
REKEY_HOLE_LO   31:0    LINE             line index bits [31:0] of hole INDEX
REKEY_HOLE_HI   1:0     LINE             line index bits [33:32] of hole INDEX
REKEY_HOLE_HI   31      VALID            INDEX is below HOLES
REKEY_WRITTEN   31:0    COUNT            job lines written since START, each counted at an OKAY B of its write
=============== ======= ================ ============================================================

PTR is BASE plus the number of job lines admitted since START, and it is the line that the job admits next. It is 35 bits wide, so a region that ends at the top of the 40-bit space reads PTR = 2^34 (REKEY_PTR_HI 4, REKEY_PTR_LO 0) once its last line is admitted.

REKEY_SRC, REKEY_DST, REKEY_BASE_LO, REKEY_BASE_HI and REKEY_LINES can be written only while the state is IDLE. A write in another state returns PSLVERR and is ignored. REKEY_SHARE and REKEY_HOLE_IDX can be written at any time, and a new REKEY_SHARE takes effect as a write of PORTn_SHARE does. REKEY_HOLE_LO, REKEY_HOLE_HI and REKEY_FAIL read 0 where no line is recorded. The access rules of the register map apply to the re-key registers as to any other, PSTRB included.

Job states
~~~~~~~~~~

A REKEY_CTRL write with exactly one bit of [3:0] set is a command. It is taken or refused in its access phase, and REKEY_STATUS shows the outcome from the next cycle. A taken command clears REFUSED and CODE. A refused one sets REFUSED and CODE and changes nothing else. A REKEY_CTRL write with PSTRB 4'hF never returns PSLVERR, taken or refused.

================ ===================== ================================================================
Command          From state            Result
================ ===================== ================================================================
START            IDLE                  RUNNING, PTR = BASE, holes, FAIL, WRITTEN and ERROR cleared
STOP             RUNNING               no job line is admitted after the access phase, lines in flight finish
RESUME           STOPPED               RUNNING, admitting from PTR, holes kept
RELEASE          DONE or STOPPED       IDLE, remap ends, holes cleared
================ ===================== ================================================================

Refusal codes, checked in this order for START:

==== ============= ==========================================================================
Code Name          Refused when
==== ============= ==========================================================================
9    BAD_CMD       the write has no bit or more than one bit of [3:0] set
1    NOT_IDLE      START while the state is not IDLE
8    BAD_STATE     STOP when not RUNNING, RESUME when not STOPPED, RELEASE when not DONE or STOPPED
2    SAME_KID      START with SRC equal to DST
6    KEY_BUSY      START while a key command on SRC or DST is running (KEY_STS.BUSY with KID equal to SRC or DST)
3    KID_INVALID   START with SRC or DST not valid (key ID 0 is always valid)
4    NO_LINES      START with LINES 0
5    PAST_TOP      START with BASE + LINES above 2^34, the region passing the top of the 40-bit space
7    HOLES_FULL    RESUME with 16 holes
==== ============= ==========================================================================

A RUNNING job admits one job line per line in index order, from PTR up, until PTR reaches BASE + LINES, a STOP is taken or a job line fails. A failed line stops admission as a STOP does, and lines already in flight finish normally. The run ends once no job line is in flight and the job will admit no more. It ends in DONE exactly when PTR = BASE + LINES and no job line admitted since the last START or RESUME has failed, and in STOPPED otherwise. STOPPING reads 1 while the state is RUNNING and the run can no longer end in DONE, because a job line of this run has failed, or because a STOP has been taken and PTR is below BASE + LINES.

- A STOP written while the state is RUNNING is always taken. Once the last line of the region has been admitted it no longer changes the end state, so a STOP that races the last admission ends in DONE or STOPPED according to PTR and the failures.
- A RESUME with PTR = BASE + LINES is taken. REKEY_STATUS reads RUNNING from the next cycle and DONE from the cycle after, because no job line is in flight.
- Holes left by earlier runs are kept in the hole list and counted in HOLES, but they do not keep a later run from ending in DONE.

With the host idle, REKEY_STATUS.STATE first reads DONE or STOPPED a set number of cycles after the last job line in flight ends, as the table gives, and IRQ_STATUS.REKEY follows as the interrupt timing states. Key ID 0 counts as XTS-128, and integrity on either side changes no figure. A STOP taken with no job line in flight ends the run from the next cycle.

============================================================================ ============================ =================================================================
The last job line in flight                                                  Counted from                 Cycles
============================================================================ ============================ =================================================================
is written, or its write gets BRESP other than OKAY                          the controller's B handshake 4
fails on its fetch's RRESP, on its MAC check or on SRC's R-K1D or R-MAC word the fetch's R handshake      28, or 36 for SRC XTS-256
fails on DST's W-K1 or W-MAC word                                            the fetch's R handshake      33, or 41 for SRC XTS-256
fails on SRC's or DST's W-K2 word, and sends no fetch                        its admission                18, or 21 for SRC XTS-256 with DST XTS-128, or 22 for DST XTS-256
============================================================================ ============================ =================================================================

From the START that is taken until the RELEASE, the job holds SRC and DST. The rule for a KEY_CMD written while a command runs is applied first. A ZEROIZE of a held key ID written while a RANDOM command waits for entropy therefore returns PSLVERR and is ignored, and the RANDOM command goes on. Otherwise a PROGRAM, RANDOM or ZEROIZE of a held key ID is taken and refused with KEY_STS CODE 4 (REKEY_HELD), with KEY_STS ERROR and DONE set and IRQ_STATUS.KEY_DONE, as any refused command. Commands on other key IDs run as usual.

A reset ends the job and its remap. A region line then holds DST's ciphertext if the job wrote it and SRC's if not, and a job line that was in flight at the reset may have been written or not. Firmware must keep its own record of how far the job got.

Job lines
~~~~~~~~~

A job line reads the line from the controller, decrypts it under SRC, encrypts it under DST and writes it back, using one read-modify-write entry with an empty merge mask. It holds its line from its admission to the controller's B of its write, exactly as a read-modify-write of the I/O port does, so every host operation on the line is ordered before or after it. The job's write carries the line's last plaintext under DST, with DST's MAC when DST has integrity on. Its fetch and its write reach the controller with kind 2 in the ID. A job line is never seen at an upstream port and counts in no PORTn counter, PORTn_MAC_FAIL included.

A job line that fails pushes one error log entry with the line's address, the key ID of the word or transfer that failed, PORT 0, WRITE 1, REKEY 1 and the cause:

=============================================================== =========== ======== ========================
Failure                                                         Cause       Key ID   Line written
=============================================================== =========== ======== ========================
the fetch returns RRESP other than OKAY                         RMW_FETCH   SRC      no
SRC's k2 word (W-K2), R-K1D word or R-MAC word is uncorrectable KEY_UE      SRC      no
the fetched line fails its MAC check under SRC                  MAC         SRC      no
DST's k2 word (W-K2), W-K1 word or W-MAC word is uncorrectable  KEY_UE      DST      no
the controller returns BRESP other than OKAY for the write      DS_WR       DST      as the controller kept it
=============================================================== =========== ======== ========================

The fetch outcomes take the precedence of a read line, so a fetch that returns an error and also meets a bad R-K1D word fails with RMW_FETCH. When both k2 words of one line are uncorrectable, the entry carries either key ID. A failed job line is handled the same way whatever its cause. It becomes a hole, sets ERROR, is recorded in REKEY_FAIL when it is the first failure since START, and stops admission. A line that fails with DS_WR is not written again and holds whatever the controller kept, as for a host write that ends in DS_WR. A controller that drops the write leaves SRC's ciphertext there, which the hole keeps readable under SRC.

Holes
~~~~~

The hole list has 16 entries. A failed job line is added to it and stays on SRC under the remap below until RELEASE. Entries are numbered 0 to HOLES - 1 in the order the failures were seen, and REKEY_HOLE_IDX selects the one shown. The job admits a new line only while the free entries of the list are more than the job lines in flight, so every failure finds an entry, and RESUME is refused with a full list. The list stays readable until RELEASE, so firmware can find every hole even when the error log has lost entries.

Remap
~~~~~

From START until RELEASE, a host line operation whose key ID is SRC or DST and whose line index L lies in [BASE, BASE + LINES) is served with the key that the line holds: DST when L is below PTR and is not a hole, SRC otherwise. The served key ID's mode and integrity flag replace the requested one's, and every later step of the operation (key reads, tweak, MAC, the KID of an error log entry) uses the served key ID. The requested key ID is still checked at the handshake for KID_INVALID and KID_RANGE, and the handshake places the operation before or after a key command as for any request. Operations of other key IDs and outside the region are never remapped.

The remap is decided at admission, where the order of operations on one line is fixed:

- The served key ID must lie in the port's ALLOW range at admission. Otherwise the operation fails with KID_RANGE, a write line with an empty byte mask included, never reaches the controller, and is logged with the served key ID and that cause.
- A remapped operation whose line has a job line in flight (admitted and not yet ended, a job line admitted in the same cycle included) waits at admission until that job line has ended. Its served key then follows the job line's outcome, DST when the job wrote the line and SRC when the line became a hole. Only the port whose next operation meets such a line waits.
- A remapped operation on line PTR never waits for a job line that cannot be admitted in that cycle. When the job is not RUNNING, has taken a STOP or seen a failure, has no token (CAP 0 included), has no free read-modify-write entry within its CONTEXTS, or has no room in the hole list, the operation goes ahead and is served with SRC. While the job line could be admitted, the operation may wait for it.
- Whether a host operation on line PTR or the job line of that line is admitted first is free. A host operation admitted first is served with SRC and the job line then re-encrypts what it left, and one admitted second waits for the job line as above.

A wait therefore lasts at most one round of write admission plus the time of one job line from its admission to its end.

A host read of a region line that is not a hole returns the line's last plaintext, whichever of SRC and DST it names. A host operation on a hole is served with SRC, as on any line that the job has not written. A host write or read-modify-write is stored under the key the remap gives. A host operation on the line that reaches the controller before the job's write of that line is served with SRC, and one after it with DST. At DONE every line of the region but the holes holds DST's ciphertext, and no line outside the region has changed.

Share
~~~~~

The job is a third requester of write admission beside the two ports, with its own REKEY_SHARE WEIGHT in the deficit round-robin and its own CAP, under the same rules as a port's. A job line costs two units and two write admission slots (the cycle of its grant and the next), because its two tweaks are computed one after the other. With both ports saturated, a backlogged job therefore admits (WEIGHTj / 2) / (WEIGHT0 + WEIGHT1 + WEIGHTj) of the write slots, where WEIGHTj is its own weight, or its rate alone where that is lower. That is 66 lines per 4,096-cycle window at weights 15:15:1 and 228 at 8:8:2, within 5% as for the port shares. Its CAP counts job lines, and a CAP of 0 stops admission without changing the state. The job and the I/O port share the 16 read-modify-write entries, and the job holds at most CONTEXTS of them.

Firmware sequences
~~~~~~~~~~~~~~~~~~

===================================================== =============================================================================
Sequence                                              Register steps
===================================================== =============================================================================
``ime_rekey_share(weight, cap, contexts)``            write REKEY_SHARE, with a cap above 4,096 written as 4,096 and CONTEXTS above 16 as 16
``ime_rekey_start(src, dst, base_line, lines)``       write REKEY_SRC, REKEY_DST, REKEY_BASE_LO, REKEY_BASE_HI, REKEY_LINES, write REKEY_CTRL {START}, read REKEY_STATUS, return REFUSED and CODE
``ime_rekey_wait()``                                  poll REKEY_STATUS until STATE is DONE or STOPPED, read REKEY_PTR_LO and REKEY_PTR_HI, return STATE, ERROR, HOLES and the 35-bit PTR
``ime_rekey_stop()``                                  write REKEY_CTRL {STOP}, read REKEY_STATUS, return REFUSED and CODE
``ime_rekey_resume()``                                write REKEY_CTRL {RESUME}, read REKEY_STATUS, return REFUSED and CODE
``ime_rekey_release()``                               write REKEY_CTRL {RELEASE}, read REKEY_STATUS, return REFUSED and CODE
===================================================== =============================================================================

Performance with a job
~~~~~~~~~~~~~~~~~~~~~~

- Re-key rate with the host idle, CONTEXTS 16 and a 60-cycle controller: at least 0.07 line per cycle for every pair of SRC and DST modes (bypass, XTS-128, XTS-256), with and without integrity on either side.
- Job lines admitted in any 4,096-cycle window: never above CAP, and at least min(CAP, the job's rate alone x 4,096) - 16 with the ports idle.
- Coherent median read latency at 0.5 and at 0.9 line per cycle, with a job at the defaults: at most 25% above the same run without a job.
- Both ports saturated at weights 3:1 and 1:1 with a job at the defaults: each port within 5% of its share of the ports' lines in every 4,096-cycle window, and the job still progressing.
- Key-update isolation of other key IDs while a job runs: at most 4 cycles.

Clock gating
------------

The engine stops the clock of each pipe stage register in the cycles in which no line enters it. Gating is not seen at the ports. For the same inputs, every valid, ready and handshake signal, ``o_irq``, ``o_pready`` and ``o_ent_ready`` are the same in every cycle whether CG_CTRL.ENABLE is 1 or 0 and whether ``i_test_en`` is high or low, and so is every payload (IDs, addresses, data, strobes, responses, user bits, PRDATA and PSLVERR) in every cycle in which its valid or APB access phase is high. Payloads outside those cycles come from registers without reset and are not specified. Every figure of the performance targets holds unchanged.

CG_CTRL.ENABLE is 1 after reset. A write that clears it opens every gate for every clock edge from the fourth edge after its APB access phase on, and a write that sets it lets the gates close again from the same point. Either write may be made at any time, including mid-traffic, because an open gate only loads stages that hold no line.

``i_test_en`` opens every gate through the gate cell's test enable, for scan shift. It must be held low in function. It is not registered, and like ENABLE it changes nothing at the other ports in any cycle.

Performance
-----------

These are the targets of the block, measured by the tests named in the README.

- One read line and one write line per cycle can be admitted. Sustained throughput is at least 0.95 line per cycle for an all-read and for an all-full-line-write stream, over 20,000 cycles, with 64 key IDs mixing XTS-128 and XTS-256 and a controller at 60-cycle latency without backpressure. The read figure holds with both ports reading at any weights, or with one port whose weight gives it enough read entries (15:1), because the read quota (see Sharing between ports) applies at all times. One port reading alone at 1:1 may hold only 64 read entries and reads about 0.63 line per cycle.
- Added read latency, from the controller's R handshake to the upstream RVALID, is at most 26 cycles for XTS-128 and 34 for XTS-256 when the engine is idle. Added write latency, from the upstream W handshake to the downstream WVALID, is held to the same figures. Key ID 0 has the XTS-128 latency.
- A key command stalls other key IDs for at most 4 cycles.
- With integrity on, the read throughput and latency targets above hold unchanged, and so does write throughput. The MAC of a write line is formed over its finished ciphertext, so a line with integrity on is ready in the output buffer 14 cycles after the same line without integrity would be. The 14 cycles are 3 GHASH stages, 10 AES-128 rounds under Km and 1 cycle in which the MAC is joined to its line in the buffer. With the engine idle, the added write latency of such a line is therefore exactly 14 cycles above that of a line without integrity, and at most 40 cycles for XTS-128 and 48 for XTS-256. The requirements hold these lines to 26 and 34 cycles as well, so integrity writes are listed as a missed target. Lines without integrity keep the figures above.

Sharing between ports
---------------------

The two ports share admission by weighted deficit round-robin with the PORTn_SHARE weights, one unit per line. Every admitted line costs one unit of deficit and counts against its port's cap, including lines that fail or have an empty byte mask. Reads and writes of a port count against one cap.

The cap is a ceiling over any window. Port p admits at most CAP lines in any 4,096 consecutive cycles, whether or not the window is aligned to anything. A port that has a line waiting in every cycle of a window, and that is not held back by its weight, its tracker quota or a full tag pool, admits at least CAP - 16 lines in that window. A CAP of 0 stops the port, and a CAP of 4,096 removes the cap. A port that is held back by its cap loses its turn, and the other port takes the slot. After reset no line has been admitted and the bounds hold from the first cycle. A write of PORTn_SHARE takes effect in the second cycle after its APB access phase, and both bounds hold with the new CAP and WEIGHT for every window that starts in that cycle or later.

The tracker has 128 read, 128 write and 16 read-modify-write entries. The requirements give 96 write entries, a size set for a write loop without the integrity MAC. The MAC path holds a loaded write's tag about 14 cycles longer (about 112 cycles from admission to the controller's B), at which 96 entries would give only about 0.86 line per cycle, so the write tracker has 128 entries. A port may hold at most its weighted share of the read entries (128 x WEIGHTp / (WEIGHT0 + WEIGHT1)) at any time, and 8 read entries are always kept for each port. A read entry is held from admission until the last R beat has left, so a master that stalls RREADY holds only its own share. Write entries are freed at the controller's B. A port may take more than its share of the write entries while the other port has no write waiting.
