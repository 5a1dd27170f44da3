// Shared sizes, types and register map of the inline memory encryption engine.
package ime_pkg;

  // LINE AND BUS
  localparam int LINE_BYTES = 64;
  localparam int LINE_W = 8 * LINE_BYTES;
  localparam int MASK_W = LINE_BYTES;
  localparam int BLOCK_W = 128;
  localparam int BLOCKS = LINE_W / BLOCK_W;
  localparam int LINE_OFS_W = 6;
  localparam int ADDR_W = 40;
  localparam int LINE_IDX_W = ADDR_W - LINE_OFS_W;
  localparam int MAX_BURST_LINES = 5;  // 256 B at any alignment
  localparam int BURST_CNT_W = 3;

  // UPSTREAM AXI
  localparam int NUM_PORTS = 2;
  localparam int PORT_COH = 0;
  localparam int PORT_IO = 1;
  localparam int UP_ID_W = 8;
  localparam int UP_USER_W = 9;
  localparam int AXI_LEN_W = 8;
  localparam int AXI_SIZE_W = 3;
  localparam int AXI_BURST_W = 2;
  localparam int AXI_RESP_W = 2;
  localparam logic [AXI_SIZE_W-1:0] AXI_SIZE_LINE = 3'd6;
  localparam logic [AXI_BURST_W-1:0] AXI_BURST_FIXED = 2'd0;
  localparam logic [AXI_BURST_W-1:0] AXI_BURST_INCR = 2'd1;
  localparam logic [AXI_BURST_W-1:0] AXI_BURST_WRAP = 2'd2;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_OKAY = 2'd0;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_SLVERR = 2'd2;

  // KEYS
  localparam int KID_W = 9;
  localparam int NUM_KIDS = 1 << KID_W;
  localparam int KEY_W = 256;
  localparam int NR_XTS128 = 10;
  localparam int NR_XTS256 = 14;
  localparam int SECDED_DATA_W = 64;
  localparam int SECDED_CODE_W = 72;
  localparam int BANK_WORDS = KEY_W / SECDED_DATA_W;
  localparam int BANK_W = BANK_WORDS * SECDED_CODE_W;
  localparam int NUM_BANKS = 6;
  localparam int BANK_RK2 = 0;
  localparam int BANK_RK1D = 1;
  localparam int BANK_WK2 = 2;
  localparam int BANK_WK1 = 3;
  localparam int KEY_DATA_WORDS = 16;
  localparam int EPOCH_CNT_W = 10;
  localparam int ENT_W = 128;

  // INTEGRITY MAC
  localparam int MAC_W = 32;
  localparam int MAC_LATENCY = 13;  // three GHASH stages, ten AES-128 rounds
  localparam int BANK_RMAC = 4;
  localparam int BANK_WMAC = 5;
  localparam logic [BLOCK_W-1:0] MAC_DERIVE_H = {8'h80, 112'h0, 8'h48};
  localparam logic [BLOCK_W-1:0] MAC_DERIVE_M = {8'h80, 112'h0, 8'h4D};
  localparam logic [BLOCK_W-1:0] MAC_LENGTH_BLOCK = {64'h0, 64'h0002_0000_0000_0000};
  localparam int WOB_LINES = 34;  // write output buffer lines and output credits
  localparam int WOB_SLOT_W = 6;

  // TRACKER
  localparam int RD_TAGS = 128;
  localparam int WR_TAGS = 128;
  localparam int RMW_TAGS = 16;
  localparam int WR_INDEXES = WR_TAGS + RMW_TAGS;  // write-side index, RMW tag t at WR_TAGS + t
  localparam int RD_TAG_W = 7;
  localparam int WR_TAG_W = 8;  // wide enough for every write-side index
  localparam int RMW_TAG_W = 4;
  localparam int WDBF_LATENCY = 2;  // forward read request to its line out of the WDB copy
  localparam int WR_TAG_HOLD = 3;  // cycles a completed write tag waits before its pool
  localparam int CAM_TAGS = RD_TAGS + WR_TAGS + RMW_TAGS;
  localparam int CAM_TAG_W = 9;
  localparam int CAM_WR_BASE = RD_TAGS;
  localparam int CAM_RMW_BASE = RD_TAGS + WR_TAGS;
  localparam int RD_RESERVE = 8;
  localparam int BSLOTS = 128;
  localparam int BSLOT_W = 7;

  // DOWNSTREAM AXI
  localparam int DS_KIND_W = 2;
  localparam int DS_TAG_W = 7;
  localparam int DS_ID_W = DS_KIND_W + DS_TAG_W;

  // REGULATOR
  localparam int WEIGHT_W = 4;
  localparam int CAP_W = 13;  // lines per 4,096 cycles, 4,096 means no cap
  localparam int CAP_WINDOW = 4096;

  // RE-KEY JOB
  localparam int REKEY_HOLES = 16;
  localparam int REKEY_HOLE_W = 4;
  localparam int REKEY_CTX_W = 5;  // CONTEXTS 1 to 16
  localparam int REKEY_LINES_W = 32;

  // APB AND ERROR LOG
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;
  localparam int ERR_LOG_DEPTH = 16;
  localparam int ERR_SRCS = 4;
  localparam int ERR_SRC_TRK_RD = 0;
  localparam int ERR_SRC_TRK_WR = 1;
  localparam int ERR_SRC_RD_LANES = 2;
  localparam int ERR_SRC_DS = 3;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [LINE_IDX_W-1:0] line_idx_t;
  typedef logic [LINE_IDX_W:0] rekey_ptr_t;  // PTR reaches 2^34 at the top of the line space
  typedef logic [LINE_W-1:0] line_data_t;
  typedef logic [MASK_W-1:0] line_mask_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [KEY_W-1:0] key_t;
  typedef logic [KID_W-1:0] kid_t;
  typedef logic [BANK_W-1:0] bank_word_t;
  typedef logic [RD_TAG_W-1:0] rd_tag_t;
  typedef logic [WR_TAG_W-1:0] wr_tag_t;
  typedef logic [RMW_TAG_W-1:0] rmw_tag_t;
  typedef logic [CAM_TAG_W-1:0] cam_tag_t;
  typedef logic [BSLOT_W-1:0] bslot_t;
  typedef logic [UP_ID_W-1:0] up_id_t;
  typedef logic [DS_ID_W-1:0] ds_id_t;
  typedef logic [DS_TAG_W-1:0] ds_tag_t;
  typedef logic [EPOCH_CNT_W-1:0] epoch_cnt_t;
  typedef logic [WOB_SLOT_W-1:0] wob_slot_t;

  typedef enum logic [1:0] {
    CIPH_BYPASS = 2'd0,
    CIPH_XTS128 = 2'd1,
    CIPH_XTS256 = 2'd2
  } cipher_e;

  typedef enum logic [3:0] {
    ERR_NONE        = 4'd0,
    ERR_KID_INVALID = 4'd1,
    ERR_KID_RANGE   = 4'd2,
    ERR_KEY_UE      = 4'd3,
    ERR_DS_RD       = 4'd4,
    ERR_DS_WR       = 4'd5,
    ERR_RMW_FETCH   = 4'd6,
    ERR_UNSUPPORTED = 4'd7,
    ERR_STRAY       = 4'd8,
    ERR_MAC         = 4'd9
  } err_cause_e;

  typedef enum logic [DS_KIND_W-1:0] {
    DS_KIND_READ  = 2'd0,
    DS_KIND_WRITE = 2'd1,
    DS_KIND_RMW   = 2'd2
  } ds_kind_e;

  typedef enum logic [1:0] {
    KEY_OP_NONE    = 2'd0,
    KEY_OP_PROGRAM = 2'd1,
    KEY_OP_RANDOM  = 2'd2,
    KEY_OP_ZEROIZE = 2'd3
  } key_op_e;

  typedef enum logic [3:0] {
    KEY_ERR_NONE          = 4'd0,
    KEY_ERR_K1_EQ_K2      = 4'd1,
    KEY_ERR_WORDS_MISSING = 4'd2,
    KEY_ERR_CANCELLED     = 4'd3,
    KEY_ERR_REKEY_HELD    = 4'd4
  } key_err_e;

  typedef enum logic [1:0] {
    REKEY_IDLE    = 2'd0,
    REKEY_RUNNING = 2'd1,
    REKEY_DONE    = 2'd2,
    REKEY_STOPPED = 2'd3
  } rekey_state_e;

  typedef enum logic [3:0] {
    REKEY_OK          = 4'd0,
    REKEY_NOT_IDLE    = 4'd1,
    REKEY_SAME_KID    = 4'd2,
    REKEY_KID_INVALID = 4'd3,
    REKEY_NO_LINES    = 4'd4,
    REKEY_PAST_TOP    = 4'd5,
    REKEY_KEY_BUSY    = 4'd6,
    REKEY_HOLES_FULL  = 4'd7,
    REKEY_BAD_STATE   = 4'd8,
    REKEY_BAD_CMD     = 4'd9
  } rekey_code_e;

  // Line operation from an intake to admission
  typedef struct packed {
    line_idx_t  line;
    kid_t       kid;
    cipher_e    cipher;
    logic       integrity;  // MAC on the line's R beat is checked
    logic       epoch;
    err_cause_e err;        // set when the request failed at its handshake
  } rd_line_t;

  typedef struct packed {
    line_idx_t  line;
    kid_t       kid;
    cipher_e    cipher;
    logic       integrity;  // line gets a MAC on its W beat
    logic       epoch;
    err_cause_e err;
    logic       counted;  // line is in the epoch in-flight count
    logic       rmw;      // partial byte mask
    logic       noop;     // empty byte mask, nothing to write
    bslot_t     bslot;
    logic       job;            // re-key line: fetch under src_*, write under kid
    kid_t       src_kid;
    cipher_e    src_cipher;
    logic       src_integrity;
    logic       src_epoch;
  } wr_line_t;

  // MAC keys as held in banks R-MAC and W-MAC
  typedef struct packed {
    block_t km;
    block_t h;
  } mac_key_t;

  // Error log entry
  typedef struct packed {
    addr_t      addr;
    kid_t       kid;
    logic       port;
    logic       write;
    logic       rekey;  // a line of the re-key job
    err_cause_e cause;
  } err_entry_t;

  // Key command status seen by software
  typedef struct packed {
    logic     busy;
    logic     switched;
    logic     done;
    logic     error;
    key_err_e code;
    kid_t     kid;
  } key_sts_t;

  // Per-port configuration from the registers
  typedef struct packed {
    kid_t                kid_lo;
    kid_t                kid_hi;
    logic [WEIGHT_W-1:0] weight;
    logic [CAP_W-1:0]    cap;
  } port_cfg_t;

  // Re-key job registers
  typedef struct packed {
    kid_t                     src;
    kid_t                     dst;
    line_idx_t                base;
    logic [REKEY_LINES_W-1:0] lines;
  } rekey_cfg_t;

  typedef struct packed {
    logic [WEIGHT_W-1:0]    weight;
    logic [CAP_W-1:0]       cap;
    logic [REKEY_CTX_W-1:0] contexts;
  } rekey_share_t;

  typedef struct packed {
    rekey_state_e            state;
    logic                    stopping;  // STOP or a failure seen, ops still in flight
    logic                    error;     // a line of the job failed
    logic                    refused;   // the last control write was refused
    rekey_code_e             code;
    logic [REKEY_HOLE_W:0]   holes;
  } rekey_status_t;

  // KEY SWITCH TESTS
  // Op served by the retiring key
  function automatic logic uses_shadow(input kid_t kid, input logic epoch, input logic shadow_live,
                                       input kid_t shadow_kid, input logic key_epoch);
    return shadow_live && (kid == shadow_kid) && (epoch != key_epoch);
  endfunction

  // Forward flag kept through a switch
  function automatic logic keeps_flag(input kid_t kid, input logic switching,
                                      input kid_t shadow_kid);
    return !(switching && (kid == shadow_kid));
  endfunction

  // REGISTER MAP (byte offsets)
  localparam logic [APB_ADDR_W-1:0] REG_VERSION = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_KEY_CMD = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_KEY_STS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_KEY_INFO = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_FWD_CTRL = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_CG_CTRL = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_KEY_DATA0 = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_PORT0_ALLOW = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_PORT0_SHARE = 12'h084;
  localparam logic [APB_ADDR_W-1:0] REG_PORT1_ALLOW = 12'h088;
  localparam logic [APB_ADDR_W-1:0] REG_PORT1_SHARE = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_STATUS = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_ADDR_LO = 12'h0C4;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_ADDR_HI = 12'h0C8;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_INFO = 12'h0CC;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_POP = 12'h0D0;
  localparam logic [APB_ADDR_W-1:0] REG_ECC_CE_COUNT = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_ECC_UE_COUNT = 12'h104;
  localparam logic [APB_ADDR_W-1:0] REG_PORT0_RD_LINES = 12'h140;
  localparam logic [APB_ADDR_W-1:0] REG_PORT0_WR_LINES = 12'h144;
  localparam logic [APB_ADDR_W-1:0] REG_PORT0_ERR_LINES = 12'h148;
  localparam logic [APB_ADDR_W-1:0] REG_PORT0_MAC_FAIL = 12'h14C;
  localparam logic [APB_ADDR_W-1:0] REG_PORT1_RD_LINES = 12'h150;
  localparam logic [APB_ADDR_W-1:0] REG_PORT1_WR_LINES = 12'h154;
  localparam logic [APB_ADDR_W-1:0] REG_PORT1_ERR_LINES = 12'h158;
  localparam logic [APB_ADDR_W-1:0] REG_PORT1_MAC_FAIL = 12'h15C;
  localparam logic [APB_ADDR_W-1:0] REG_PORT0_RD_FWD = 12'h160;
  localparam logic [APB_ADDR_W-1:0] REG_PORT1_RD_FWD = 12'h164;
  localparam logic [APB_ADDR_W-1:0] REG_REKEY_SRC = 12'h180;
  localparam logic [APB_ADDR_W-1:0] REG_REKEY_DST = 12'h184;
  localparam logic [APB_ADDR_W-1:0] REG_REKEY_BASE_LO = 12'h188;
  localparam logic [APB_ADDR_W-1:0] REG_REKEY_BASE_HI = 12'h18C;
  localparam logic [APB_ADDR_W-1:0] REG_REKEY_LINES = 12'h190;
  localparam logic [APB_ADDR_W-1:0] REG_REKEY_SHARE = 12'h194;
  localparam logic [APB_ADDR_W-1:0] REG_REKEY_CTRL = 12'h198;
  localparam logic [APB_ADDR_W-1:0] REG_REKEY_STATUS = 12'h19C;
  localparam logic [APB_ADDR_W-1:0] REG_REKEY_PTR_LO = 12'h1A0;
  localparam logic [APB_ADDR_W-1:0] REG_REKEY_PTR_HI = 12'h1A4;
  localparam logic [APB_ADDR_W-1:0] REG_REKEY_FAIL_LO = 12'h1A8;
  localparam logic [APB_ADDR_W-1:0] REG_REKEY_FAIL_HI = 12'h1AC;
  localparam logic [APB_ADDR_W-1:0] REG_REKEY_HOLE_IDX = 12'h1B0;
  localparam logic [APB_ADDR_W-1:0] REG_REKEY_HOLE_LO = 12'h1B4;
  localparam logic [APB_ADDR_W-1:0] REG_REKEY_HOLE_HI = 12'h1B8;
  localparam logic [APB_ADDR_W-1:0] REG_REKEY_WRITTEN = 12'h1BC;

  localparam logic [APB_DATA_W-1:0] IME_VERSION = 32'h0001_0400;

  // Interrupt status bits
  localparam int IRQ_ERR_LOG = 0;
  localparam int IRQ_KEY_DONE = 1;
  localparam int IRQ_ECC_CE = 2;
  localparam int IRQ_ECC_UE = 3;
  localparam int IRQ_ERR_OVF = 4;
  localparam int IRQ_REKEY = 5;
  localparam int IRQ_W = 6;

endpackage
