// APB4 register block: key, port and re-key registers, error log, interrupts and counters.
module ime_csr
  import ime_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4 SLAVE
    input  logic                    i_psel,
    input  logic                    i_penable,
    input  logic                    i_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_paddr,
    input  logic [  APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_pstrb,
    output logic [  APB_DATA_W-1:0] o_prdata,
    output logic                    o_pready,
    output logic                    o_pslverr,
    output logic                    o_irq,

    // KEY UNIT
    output logic            o_kd_we,
    output logic     [ 3:0] o_kd_idx,
    output logic     [31:0] o_kd_wdata,
    input  logic            i_kd_allowed,
    output logic            o_cmd_we,
    output key_op_e         o_cmd_op,
    output logic            o_cmd_xts256,
    output logic            o_cmd_integrity,
    output kid_t            o_cmd_kid,
    input  logic            i_cmd_allowed,
    input  key_sts_t        i_key_sts,
    input  logic            i_key_done,

    // KEY INFO QUERY
    output kid_t o_info_kid,
    input  logic i_info_valid,
    input  logic i_info_xts256,
    input  logic i_info_integrity,

    // CONFIGURATION AND STATUS
    output port_cfg_t [NUM_PORTS-1:0] o_port_cfg,
    input  logic                      i_scrub_done,

    // ERROR LOG PUSHES
    input logic       [ERR_SRCS-1:0] i_err_valid,
    input err_entry_t [ERR_SRCS-1:0] i_err,

    // ECC EVENTS
    input logic [NUM_BANKS-1:0] i_ecc_ce,
    input logic [NUM_BANKS-1:0] i_ecc_ue,

    // LINE COUNTERS
    input logic [NUM_PORTS-1:0] i_rd_line,
    input logic [NUM_PORTS-1:0] i_wr_line,
    input logic [NUM_PORTS-1:0] i_mac_fail,

    // READ-AFTER-WRITE FORWARDING
    output logic                 o_fwd_enable,
    input  logic [NUM_PORTS-1:0] i_rd_fwd,

    // CLOCK GATING
    output logic o_cg_enable,  // CG_CTRL.ENABLE, one register behind the field

    // RE-KEY JOB
    output rekey_cfg_t                       o_rekey_cfg,
    output rekey_share_t                     o_rekey_share,
    output logic                             o_rekey_ctrl_valid,  // REKEY_CTRL write, access phase
    output logic          [             3:0] o_rekey_ctrl,
    output logic          [REKEY_HOLE_W-1:0] o_rekey_hole_index,
    input  rekey_status_t                    i_rekey_status,
    input  rekey_ptr_t                       i_rekey_ptr,
    input  line_idx_t                        i_rekey_fail_line,
    input  logic                             i_rekey_hole_valid,
    input  line_idx_t                        i_rekey_hole_line,
    input  logic          [            31:0] i_rekey_written,
    input  logic                             i_rekey_end,
    input  logic                             i_rekey_held
);

  localparam int KEY_DATA_BYTES = 4 * KEY_DATA_WORDS;
  localparam int WORD_OFS_W = 2;
  localparam int CNT_W = 32;
  localparam int LOG_PTR_W = $clog2(ERR_LOG_DEPTH);
  localparam int LOG_CNT_W = LOG_PTR_W + 1;
  localparam int OVF_W = 8;
  localparam int SRC_CNT_W = $clog2(ERR_SRCS + 1);
  localparam int BANK_CNT_W = $clog2(NUM_BANKS + 1);
  localparam logic [CAP_W-1:0] CAP_NONE = CAP_W'(CAP_WINDOW);
  localparam logic [WEIGHT_W-1:0] WEIGHT_MIN = WEIGHT_W'(1);
  localparam logic [APB_ADDR_W-1:0] KEY_DATA_SPAN = APB_ADDR_W'(KEY_DATA_BYTES);
  localparam logic [APB_ADDR_W-1:0] KEY_DATA_END = REG_KEY_DATA0 + KEY_DATA_SPAN;
  localparam logic [LOG_CNT_W-1:0] LOG_FULL = LOG_CNT_W'(ERR_LOG_DEPTH);
  localparam logic [REKEY_CTX_W-1:0] CONTEXTS_MIN = REKEY_CTX_W'(1);
  localparam logic [REKEY_CTX_W-1:0] CONTEXTS_MAX = REKEY_CTX_W'(RMW_TAGS);
  localparam logic [REKEY_CTX_W-1:0] CONTEXTS_RESET = REKEY_CTX_W'(8);
  localparam int LINE_HI_W = LINE_IDX_W - APB_DATA_W;
  localparam int REKEY_CTRL_W = 4;

  // FIELD POSITIONS
  localparam int CMD_OP_LSB = 0;
  localparam int CMD_MODE_BIT = 4;
  localparam int CMD_INTEGRITY_BIT = 5;
  localparam int CMD_KID_LSB = 16;
  localparam int STS_BUSY_BIT = 0;
  localparam int STS_SWITCHED_BIT = 1;
  localparam int STS_DONE_BIT = 2;
  localparam int STS_ERROR_BIT = 3;
  localparam int STS_CODE_LSB = 4;
  localparam int STS_KID_LSB = 16;
  localparam int KINFO_VALID_BIT = 0;
  localparam int KINFO_MODE_BIT = 4;
  localparam int KINFO_INTEGRITY_BIT = 5;
  localparam int KINFO_KID_LSB = 16;
  localparam int STATUS_SCRUB_BIT = 0;
  localparam int STATUS_KEY_BUSY_BIT = 1;
  localparam int ALLOW_LO_LSB = 0;
  localparam int ALLOW_HI_LSB = 16;
  localparam int SHARE_WEIGHT_LSB = 0;
  localparam int SHARE_CAP_LSB = 16;
  localparam int ERRS_COUNT_LSB = 0;
  localparam int ERRS_OVF_LSB = 8;
  localparam int INFO_KID_LSB = 0;
  localparam int INFO_PORT_BIT = 12;
  localparam int INFO_WRITE_BIT = 13;
  localparam int INFO_REKEY_BIT = 14;
  localparam int INFO_CAUSE_LSB = 16;
  localparam int INFO_VALID_BIT = 31;
  localparam int ADDR_HI_W = ADDR_W - APB_DATA_W;
  localparam int REKEY_CONTEXTS_LSB = 4;
  localparam int REKEY_STATE_LSB = 0;
  localparam int REKEY_STOPPING_BIT = 2;
  localparam int REKEY_ERROR_BIT = 3;
  localparam int REKEY_REFUSED_BIT = 4;
  localparam int REKEY_CODE_LSB = 8;
  localparam int REKEY_HOLES_LSB = 16;
  localparam int REKEY_HOLE_VALID_BIT = 31;
  localparam int FWD_ENABLE_BIT = 0;
  localparam int CG_ENABLE_BIT = 0;

  localparam logic [NUM_PORTS-1:0][APB_ADDR_W-1:0] ALLOW_ADDR = {REG_PORT1_ALLOW, REG_PORT0_ALLOW};
  localparam logic [NUM_PORTS-1:0][APB_ADDR_W-1:0] SHARE_ADDR = {REG_PORT1_SHARE, REG_PORT0_SHARE};
  localparam logic [NUM_PORTS-1:0][APB_ADDR_W-1:0] RD_LINES_ADDR = {
    REG_PORT1_RD_LINES, REG_PORT0_RD_LINES
  };
  localparam logic [NUM_PORTS-1:0][APB_ADDR_W-1:0] WR_LINES_ADDR = {
    REG_PORT1_WR_LINES, REG_PORT0_WR_LINES
  };
  localparam logic [NUM_PORTS-1:0][APB_ADDR_W-1:0] ERR_LINES_ADDR = {
    REG_PORT1_ERR_LINES, REG_PORT0_ERR_LINES
  };
  localparam logic [NUM_PORTS-1:0][APB_ADDR_W-1:0] MAC_FAIL_ADDR = {
    REG_PORT1_MAC_FAIL, REG_PORT0_MAC_FAIL
  };
  localparam logic [NUM_PORTS-1:0][APB_ADDR_W-1:0] RD_FWD_ADDR = {
    REG_PORT1_RD_FWD, REG_PORT0_RD_FWD
  };

  function automatic logic [BANK_CNT_W-1:0] bank_events(logic [NUM_BANKS-1:0] events);
    logic [BANK_CNT_W-1:0] sum;
    sum = '0;
    for (int b = 0; b < NUM_BANKS; b++) sum = sum + BANK_CNT_W'(events[b]);
    return sum;
  endfunction

  function automatic logic [CNT_W-1:0] saturating_add(logic [CNT_W-1:0] count,
                                                      logic [BANK_CNT_W-1:0] events);
    logic [CNT_W:0] sum;
    sum = {1'b0, count} + (CNT_W + 1)'(events);
    return sum[CNT_W] ? '1 : sum[CNT_W-1:0];
  endfunction

  // APB ACCESS
  logic access;
  logic write_ok;
  logic strb_full;
  logic key_data_hit;
  logic cmd_ok;
  logic mapped;
  logic write_refused;
  logic read_only_hit;
  logic job_reg_hit;
  logic [APB_DATA_W-1:0] read_data;

  // REGISTERS
  logic [IRQ_W-1:0] irq_status_r;
  logic [IRQ_W-1:0] irq_status_nxt;
  logic [IRQ_W-1:0] irq_enable_r;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;
  logic irq_r;
  port_cfg_t [NUM_PORTS-1:0] port_cfg_r;
  logic [CNT_W-1:0] ecc_ce_count_r;
  logic [CNT_W-1:0] ecc_ue_count_r;
  logic [NUM_PORTS-1:0][CNT_W-1:0] rd_lines_r;
  logic [NUM_PORTS-1:0][CNT_W-1:0] wr_lines_r;
  logic [NUM_PORTS-1:0][CNT_W-1:0] err_lines_r;
  logic [NUM_PORTS-1:0][CNT_W-1:0] mac_fail_r;
  logic [NUM_PORTS-1:0][CNT_W-1:0] rd_fwd_r;
  logic fwd_enable_r;
  logic cg_enable_r;
  logic cg_enable_out_r;
  kid_t info_kid_r;
  logic [NUM_PORTS-1:0][SRC_CNT_W-1:0] port_errors;
  rekey_cfg_t rekey_cfg_r;
  rekey_share_t rekey_share_r;
  logic [REKEY_HOLE_W-1:0] hole_index_r;
  line_idx_t hole_line;
  logic [WEIGHT_W-1:0] share_weight;
  logic [REKEY_CTX_W-1:0] share_contexts;
  logic [CAP_W-1:0] share_cap;

  // ERROR LOG
  err_entry_t [ERR_LOG_DEPTH-1:0] log_r;
  err_entry_t [ERR_LOG_DEPTH-1:0] log_nxt;
  logic [LOG_PTR_W-1:0] log_rd_r;
  logic [LOG_CNT_W-1:0] log_count_r;
  logic [LOG_CNT_W-1:0] log_count_nxt;
  logic [LOG_CNT_W-1:0] log_space;
  logic [OVF_W-1:0] overflow_r;
  logic [OVF_W:0] overflow_sum;
  logic [SRC_CNT_W-1:0] log_taken;
  logic [SRC_CNT_W-1:0] log_dropped;
  logic log_pop;
  err_entry_t log_head;

  // ADDRESS DECODE
  assign access = i_psel && i_penable;
  assign strb_full = (i_pstrb == '1);
  assign write_ok = access && i_pwrite && strb_full;
  assign key_data_hit = (i_paddr >= REG_KEY_DATA0)
      && (i_paddr < KEY_DATA_END)
      && (i_paddr[WORD_OFS_W-1:0] == '0);

  assign log_head = (log_count_r != '0) ? log_r[log_rd_r] : '0;

  always_comb begin
    mapped = 1'b1;
    read_data = '0;
    case (i_paddr)
      REG_VERSION: read_data = IME_VERSION;
      REG_STATUS: begin
        read_data[STATUS_SCRUB_BIT] = i_scrub_done;
        read_data[STATUS_KEY_BUSY_BIT] = i_key_sts.busy;
      end
      REG_IRQ_STATUS: read_data[IRQ_W-1:0] = irq_status_r;
      REG_IRQ_ENABLE: read_data[IRQ_W-1:0] = irq_enable_r;
      REG_KEY_CMD: read_data = '0;
      REG_KEY_STS: begin
        read_data[STS_BUSY_BIT] = i_key_sts.busy;
        read_data[STS_SWITCHED_BIT] = i_key_sts.switched;
        read_data[STS_DONE_BIT] = i_key_sts.done;
        read_data[STS_ERROR_BIT] = i_key_sts.error;
        read_data[STS_CODE_LSB+:$bits(key_err_e)] = i_key_sts.code;
        read_data[STS_KID_LSB+:KID_W] = i_key_sts.kid;
      end
      REG_FWD_CTRL: read_data[FWD_ENABLE_BIT] = fwd_enable_r;
      REG_CG_CTRL: read_data[CG_ENABLE_BIT] = cg_enable_r;
      REG_KEY_INFO: begin
        read_data[KINFO_VALID_BIT] = i_info_valid;
        read_data[KINFO_MODE_BIT] = i_info_xts256;
        read_data[KINFO_INTEGRITY_BIT] = i_info_integrity;
        read_data[KINFO_KID_LSB+:KID_W] = info_kid_r;
      end
      REG_ERR_STATUS: begin
        read_data[ERRS_COUNT_LSB+:LOG_CNT_W] = log_count_r;
        read_data[ERRS_OVF_LSB+:OVF_W] = overflow_r;
      end
      REG_ERR_ADDR_LO: read_data = log_head.addr[APB_DATA_W-1:0];
      REG_ERR_ADDR_HI: read_data[ADDR_HI_W-1:0] = log_head.addr[ADDR_W-1:APB_DATA_W];
      REG_ERR_INFO: begin
        read_data[INFO_KID_LSB+:KID_W] = log_head.kid;
        read_data[INFO_PORT_BIT] = log_head.port;
        read_data[INFO_WRITE_BIT] = log_head.write;
        read_data[INFO_REKEY_BIT] = log_head.rekey;
        read_data[INFO_CAUSE_LSB+:$bits(err_cause_e)] = log_head.cause;
        read_data[INFO_VALID_BIT] = (log_count_r != '0);
      end
      REG_ERR_POP: read_data = '0;
      REG_ECC_CE_COUNT: read_data = ecc_ce_count_r;
      REG_ECC_UE_COUNT: read_data = ecc_ue_count_r;
      REG_REKEY_SRC: read_data[KID_W-1:0] = rekey_cfg_r.src;
      REG_REKEY_DST: read_data[KID_W-1:0] = rekey_cfg_r.dst;
      REG_REKEY_BASE_LO: read_data = rekey_cfg_r.base[APB_DATA_W-1:0];
      REG_REKEY_BASE_HI: read_data[LINE_HI_W-1:0] = rekey_cfg_r.base[LINE_IDX_W-1:APB_DATA_W];
      REG_REKEY_LINES: read_data = rekey_cfg_r.lines;
      REG_REKEY_SHARE: begin
        read_data[SHARE_WEIGHT_LSB+:WEIGHT_W] = rekey_share_r.weight;
        read_data[REKEY_CONTEXTS_LSB+:REKEY_CTX_W] = rekey_share_r.contexts;
        read_data[SHARE_CAP_LSB+:CAP_W] = rekey_share_r.cap;
      end
      REG_REKEY_CTRL: read_data = '0;
      REG_REKEY_STATUS: begin
        read_data[REKEY_STATE_LSB+:$bits(rekey_state_e)] = i_rekey_status.state;
        read_data[REKEY_STOPPING_BIT] = i_rekey_status.stopping;
        read_data[REKEY_ERROR_BIT] = i_rekey_status.error;
        read_data[REKEY_REFUSED_BIT] = i_rekey_status.refused;
        read_data[REKEY_CODE_LSB+:$bits(rekey_code_e)] = i_rekey_status.code;
        read_data[REKEY_HOLES_LSB+:REKEY_HOLE_W+1] = i_rekey_status.holes;
      end
      REG_REKEY_PTR_LO: read_data = i_rekey_ptr[APB_DATA_W-1:0];
      REG_REKEY_PTR_HI: read_data[LINE_HI_W:0] = i_rekey_ptr[LINE_IDX_W:APB_DATA_W];
      REG_REKEY_FAIL_LO: read_data = i_rekey_fail_line[APB_DATA_W-1:0];
      REG_REKEY_FAIL_HI: read_data[LINE_HI_W-1:0] = i_rekey_fail_line[LINE_IDX_W-1:APB_DATA_W];
      REG_REKEY_HOLE_IDX: read_data[REKEY_HOLE_W-1:0] = hole_index_r;
      REG_REKEY_HOLE_LO: read_data = hole_line[APB_DATA_W-1:0];
      REG_REKEY_HOLE_HI: begin
        read_data[LINE_HI_W-1:0] = hole_line[LINE_IDX_W-1:APB_DATA_W];
        read_data[REKEY_HOLE_VALID_BIT] = i_rekey_hole_valid;
      end
      REG_REKEY_WRITTEN: read_data = i_rekey_written;
      default: mapped = key_data_hit;
    endcase

    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_paddr == ALLOW_ADDR[p]) begin
        mapped = 1'b1;
        read_data[ALLOW_LO_LSB+:KID_W] = port_cfg_r[p].kid_lo;
        read_data[ALLOW_HI_LSB+:KID_W] = port_cfg_r[p].kid_hi;
      end
      if (i_paddr == SHARE_ADDR[p]) begin
        mapped = 1'b1;
        read_data[SHARE_WEIGHT_LSB+:WEIGHT_W] = port_cfg_r[p].weight;
        read_data[SHARE_CAP_LSB+:CAP_W] = port_cfg_r[p].cap;
      end
      if (i_paddr == RD_LINES_ADDR[p]) begin
        mapped = 1'b1;
        read_data = rd_lines_r[p];
      end
      if (i_paddr == WR_LINES_ADDR[p]) begin
        mapped = 1'b1;
        read_data = wr_lines_r[p];
      end
      if (i_paddr == ERR_LINES_ADDR[p]) begin
        mapped = 1'b1;
        read_data = err_lines_r[p];
      end
      if (i_paddr == MAC_FAIL_ADDR[p]) begin
        mapped = 1'b1;
        read_data = mac_fail_r[p];
      end
      if (i_paddr == RD_FWD_ADDR[p]) begin
        mapped = 1'b1;
        read_data = rd_fwd_r[p];
      end
    end
  end

  // KEY UNIT REQUESTS
  assign o_kd_idx = i_paddr[WORD_OFS_W+:4];
  assign o_kd_wdata = i_pwdata;
  assign o_kd_we = write_ok && key_data_hit && i_kd_allowed;

  assign o_cmd_op = key_op_e'(i_pwdata[CMD_OP_LSB+:$bits(key_op_e)]);
  assign o_cmd_xts256 = i_pwdata[CMD_MODE_BIT];
  assign o_cmd_integrity = i_pwdata[CMD_INTEGRITY_BIT];
  assign o_cmd_kid = i_pwdata[CMD_KID_LSB+:KID_W];
  assign cmd_ok = (o_cmd_op != KEY_OP_NONE) && (o_cmd_kid != '0) && i_cmd_allowed;
  assign o_cmd_we = write_ok && (i_paddr == REG_KEY_CMD) && cmd_ok;

  // RE-KEY JOB
  // An index at or above HOLES reads line 0
  assign hole_line = i_rekey_hole_valid ? i_rekey_hole_line : '0;

  assign share_weight = i_pwdata[SHARE_WEIGHT_LSB+:WEIGHT_W];
  assign share_contexts = i_pwdata[REKEY_CONTEXTS_LSB+:REKEY_CTX_W];
  assign share_cap = i_pwdata[SHARE_CAP_LSB+:CAP_W];

  assign o_rekey_ctrl_valid = write_ok && (i_paddr == REG_REKEY_CTRL);
  assign o_rekey_ctrl = i_pwdata[REKEY_CTRL_W-1:0];
  assign o_rekey_cfg = rekey_cfg_r;
  assign o_rekey_share = rekey_share_r;
  assign o_rekey_hole_index = hole_index_r;

  // APB RESPONSE
  assign job_reg_hit = (i_paddr == REG_REKEY_SRC) || (i_paddr == REG_REKEY_DST)
      || (i_paddr == REG_REKEY_BASE_LO) || (i_paddr == REG_REKEY_BASE_HI)
      || (i_paddr == REG_REKEY_LINES);
  assign read_only_hit = (i_paddr == REG_VERSION) || (i_paddr == REG_STATUS)
      || (i_paddr == REG_KEY_STS) || (i_paddr == REG_ERR_STATUS) || (i_paddr == REG_ERR_ADDR_LO)
      || (i_paddr == REG_ERR_ADDR_HI) || (i_paddr == REG_ERR_INFO)
      || (i_paddr == REG_REKEY_STATUS) || (i_paddr == REG_REKEY_PTR_LO)
      || (i_paddr == REG_REKEY_PTR_HI) || (i_paddr == REG_REKEY_FAIL_LO)
      || (i_paddr == REG_REKEY_FAIL_HI) || (i_paddr == REG_REKEY_HOLE_LO)
      || (i_paddr == REG_REKEY_HOLE_HI) || (i_paddr == REG_REKEY_WRITTEN);
  assign write_refused = !strb_full || read_only_hit || (key_data_hit && !i_kd_allowed)
      || ((i_paddr == REG_KEY_CMD) && !cmd_ok) || (job_reg_hit && i_rekey_held);

  assign o_pready = 1'b1;
  assign o_pslverr = access && (!mapped || (i_pwrite && write_refused));
  assign o_prdata = (access && !i_pwrite && mapped) ? read_data : '0;

  // INTERRUPTS
  assign irq_set[IRQ_ERR_LOG] = (log_taken != '0);
  assign irq_set[IRQ_KEY_DONE] = i_key_done;
  assign irq_set[IRQ_ECC_CE] = |i_ecc_ce;
  assign irq_set[IRQ_ECC_UE] = |i_ecc_ue;
  assign irq_set[IRQ_ERR_OVF] = (log_dropped != '0);
  assign irq_set[IRQ_REKEY] = i_rekey_end;
  assign irq_clear = (write_ok && (i_paddr == REG_IRQ_STATUS)) ? i_pwdata[IRQ_W-1:0] : '0;
  assign irq_status_nxt = (irq_status_r & ~irq_clear) | irq_set;
  assign o_irq = irq_r;

  assign o_port_cfg = port_cfg_r;
  assign o_info_kid = info_kid_r;
  assign o_fwd_enable = fwd_enable_r;
  assign o_cg_enable = cg_enable_out_r;

  // ERROR LOG PUSHES
  // A pop in the same cycle frees its place for that cycle's pushes.
  assign log_pop = write_ok && (i_paddr == REG_ERR_POP) && (log_count_r != '0);
  assign log_space = LOG_FULL - log_count_r + LOG_CNT_W'(log_pop);

  always_comb begin
    log_nxt = log_r;
    log_taken = '0;
    log_dropped = '0;
    for (int k = 0; k < ERR_SRCS; k++) begin
      if (i_err_valid[k]) begin
        if (LOG_CNT_W'(log_taken) < log_space) begin
          log_nxt[log_rd_r+log_count_r[LOG_PTR_W-1:0]+LOG_PTR_W'(log_taken)] = i_err[k];
          log_taken = log_taken + 1'b1;
        end else begin
          log_dropped = log_dropped + 1'b1;
        end
      end
    end
  end

  assign log_count_nxt = log_count_r + LOG_CNT_W'(log_taken) - LOG_CNT_W'(log_pop);
  assign overflow_sum  = {1'b0, overflow_r} + (OVF_W + 1)'(log_dropped);

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_errors[p] = '0;
      for (int k = 0; k < ERR_SRCS; k++) begin
        if (i_err_valid[k] && (i_err[k].port == p[0]) && (i_err[k].cause != ERR_STRAY)
            && !i_err[k].rekey) begin
          port_errors[p] = port_errors[p] + 1'b1;
        end
      end
    end
  end

  // CONTROL REGISTERS
  // A counter write clears the count, and events of the same cycle are counted after the clear.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r <= 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        port_cfg_r[p].kid_lo <= '0;
        port_cfg_r[p].kid_hi <= '1;
        port_cfg_r[p].weight <= WEIGHT_MIN;
        port_cfg_r[p].cap <= CAP_NONE;
        rd_lines_r[p] <= '0;
        wr_lines_r[p] <= '0;
        err_lines_r[p] <= '0;
        mac_fail_r[p] <= '0;
        rd_fwd_r[p] <= '0;
      end
      info_kid_r <= '0;
      fwd_enable_r <= 1'b1;
      cg_enable_r <= 1'b1;
      cg_enable_out_r <= 1'b1;
      rekey_cfg_r <= '0;
      rekey_share_r.weight <= WEIGHT_MIN;
      rekey_share_r.contexts <= CONTEXTS_RESET;
      rekey_share_r.cap <= CAP_NONE;
      hole_index_r <= '0;
      ecc_ce_count_r <= '0;
      ecc_ue_count_r <= '0;
      log_rd_r <= '0;
      log_count_r <= '0;
      overflow_r <= '0;
    end else begin
      irq_status_r <= irq_status_nxt;
      if (write_ok && (i_paddr == REG_IRQ_ENABLE)) irq_enable_r <= i_pwdata[IRQ_W-1:0];
      irq_r <= |(irq_status_r & irq_enable_r);

      for (int p = 0; p < NUM_PORTS; p++) begin
        if (write_ok && (i_paddr == ALLOW_ADDR[p])) begin
          port_cfg_r[p].kid_lo <= i_pwdata[ALLOW_LO_LSB+:KID_W];
          port_cfg_r[p].kid_hi <= i_pwdata[ALLOW_HI_LSB+:KID_W];
        end
        if (write_ok && (i_paddr == SHARE_ADDR[p])) begin
          port_cfg_r[p].weight <= (i_pwdata[SHARE_WEIGHT_LSB+:WEIGHT_W] == '0) ? WEIGHT_MIN
              : i_pwdata[SHARE_WEIGHT_LSB+:WEIGHT_W];
          port_cfg_r[p].cap <= (i_pwdata[SHARE_CAP_LSB+:CAP_W] > CAP_NONE) ? CAP_NONE
              : i_pwdata[SHARE_CAP_LSB+:CAP_W];
        end
        rd_lines_r[p] <= ((write_ok && (i_paddr == RD_LINES_ADDR[p])) ? '0 : rd_lines_r[p])
            + CNT_W'(i_rd_line[p]);
        wr_lines_r[p] <= ((write_ok && (i_paddr == WR_LINES_ADDR[p])) ? '0 : wr_lines_r[p])
            + CNT_W'(i_wr_line[p]);
        err_lines_r[p] <= ((write_ok && (i_paddr == ERR_LINES_ADDR[p])) ? '0 : err_lines_r[p])
            + CNT_W'(port_errors[p]);
        mac_fail_r[p] <= ((write_ok && (i_paddr == MAC_FAIL_ADDR[p])) ? '0 : mac_fail_r[p])
            + CNT_W'(i_mac_fail[p]);
        rd_fwd_r[p] <= ((write_ok && (i_paddr == RD_FWD_ADDR[p])) ? '0 : rd_fwd_r[p])
            + CNT_W'(i_rd_fwd[p]);
      end
      if (write_ok && (i_paddr == REG_KEY_INFO)) info_kid_r <= i_pwdata[KINFO_KID_LSB+:KID_W];
      if (write_ok && (i_paddr == REG_FWD_CTRL)) fwd_enable_r <= i_pwdata[FWD_ENABLE_BIT];
      if (write_ok && (i_paddr == REG_CG_CTRL)) cg_enable_r <= i_pwdata[CG_ENABLE_BIT];
      cg_enable_out_r <= cg_enable_r;

      if (write_ok && !i_rekey_held) begin
        if (i_paddr == REG_REKEY_SRC) rekey_cfg_r.src <= i_pwdata[KID_W-1:0];
        if (i_paddr == REG_REKEY_DST) rekey_cfg_r.dst <= i_pwdata[KID_W-1:0];
        if (i_paddr == REG_REKEY_BASE_LO) rekey_cfg_r.base[APB_DATA_W-1:0] <= i_pwdata;
        if (i_paddr == REG_REKEY_BASE_HI) begin
          rekey_cfg_r.base[LINE_IDX_W-1:APB_DATA_W] <= i_pwdata[LINE_HI_W-1:0];
        end
        if (i_paddr == REG_REKEY_LINES) rekey_cfg_r.lines <= i_pwdata;
      end
      if (write_ok && (i_paddr == REG_REKEY_SHARE)) begin
        rekey_share_r.weight <= (share_weight == '0) ? WEIGHT_MIN : share_weight;
        rekey_share_r.contexts <= (share_contexts == '0) ? CONTEXTS_MIN
            : (share_contexts > CONTEXTS_MAX) ? CONTEXTS_MAX : share_contexts;
        rekey_share_r.cap <= (share_cap > CAP_NONE) ? CAP_NONE : share_cap;
      end
      if (write_ok && (i_paddr == REG_REKEY_HOLE_IDX)) begin
        hole_index_r <= i_pwdata[REKEY_HOLE_W-1:0];
      end

      ecc_ce_count_r <= saturating_add(
          (write_ok && (i_paddr == REG_ECC_CE_COUNT)) ? '0 : ecc_ce_count_r, bank_events(i_ecc_ce)
      );
      ecc_ue_count_r <= saturating_add(
          (write_ok && (i_paddr == REG_ECC_UE_COUNT)) ? '0 : ecc_ue_count_r, bank_events(i_ecc_ue)
      );

      if (log_pop) log_rd_r <= log_rd_r + 1'b1;
      log_count_r <= log_count_nxt;
      overflow_r  <= overflow_sum[OVF_W] ? '1 : overflow_sum[OVF_W-1:0];
    end
  end

  // DATA REGISTERS
  always_ff @(posedge i_clk) begin
    log_r <= log_nxt;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_penable_needs_psel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_penable |-> i_psel);

  a_apb_setup_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_psel && !i_penable) |=> i_psel && i_penable && $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && $stable(
      i_pwdata
  ) && $stable(
      i_pstrb
  ));

  a_log_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) log_count_nxt <= LOG_FULL);

  a_log_accounted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(log_taken) + int'(log_dropped)) == $countones(
      i_err_valid
  ));

  a_key_writes_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_kd_we && o_cmd_we));

  a_rekey_share_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rekey_share_r.weight != '0) && (rekey_share_r.contexts >= CONTEXTS_MIN)
      && (rekey_share_r.contexts <= CONTEXTS_MAX) && (rekey_share_r.cap <= CAP_NONE));

  a_job_regs_kept_while_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rekey_held |=> $stable(rekey_cfg_r));

  a_rekey_ctrl_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rekey_ctrl_valid |-> !o_pslverr);

  a_cmd_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmd_we |-> (o_cmd_op != KEY_OP_NONE) && (o_cmd_kid != '0));
`endif

endmodule
