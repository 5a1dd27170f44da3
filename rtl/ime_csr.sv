// APB4 register block: key registers, port configuration, error log, interrupts and counters.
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
    input logic [NUM_PORTS-1:0] i_mac_fail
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
  localparam int INFO_CAUSE_LSB = 16;
  localparam int INFO_VALID_BIT = 31;
  localparam int ADDR_HI_W = ADDR_W - APB_DATA_W;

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
  kid_t info_kid_r;
  logic [NUM_PORTS-1:0][SRC_CNT_W-1:0] port_errors;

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
        read_data[INFO_CAUSE_LSB+:$bits(err_cause_e)] = log_head.cause;
        read_data[INFO_VALID_BIT] = (log_count_r != '0);
      end
      REG_ERR_POP: read_data = '0;
      REG_ECC_CE_COUNT: read_data = ecc_ce_count_r;
      REG_ECC_UE_COUNT: read_data = ecc_ue_count_r;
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

  // APB RESPONSE
  assign read_only_hit = (i_paddr == REG_VERSION) || (i_paddr == REG_STATUS)
      || (i_paddr == REG_KEY_STS) || (i_paddr == REG_ERR_STATUS) || (i_paddr == REG_ERR_ADDR_LO)
      || (i_paddr == REG_ERR_ADDR_HI) || (i_paddr == REG_ERR_INFO);
  assign write_refused = !strb_full || read_only_hit || (key_data_hit && !i_kd_allowed)
      || ((i_paddr == REG_KEY_CMD) && !cmd_ok);

  assign o_pready = 1'b1;
  assign o_pslverr = access && (!mapped || (i_pwrite && write_refused));
  assign o_prdata = (access && !i_pwrite && mapped) ? read_data : '0;

  // INTERRUPTS
  assign irq_set[IRQ_ERR_LOG] = (log_taken != '0);
  assign irq_set[IRQ_KEY_DONE] = i_key_done;
  assign irq_set[IRQ_ECC_CE] = |i_ecc_ce;
  assign irq_set[IRQ_ECC_UE] = |i_ecc_ue;
  assign irq_set[IRQ_ERR_OVF] = (log_dropped != '0);
  assign irq_clear = (write_ok && (i_paddr == REG_IRQ_STATUS)) ? i_pwdata[IRQ_W-1:0] : '0;
  assign irq_status_nxt = (irq_status_r & ~irq_clear) | irq_set;
  assign o_irq = irq_r;

  assign o_port_cfg = port_cfg_r;
  assign o_info_kid = info_kid_r;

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
        if (i_err_valid[k] && (i_err[k].port == p[0]) && (i_err[k].cause != ERR_STRAY)) begin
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
      end
      info_kid_r <= '0;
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
      end
      if (write_ok && (i_paddr == REG_KEY_INFO)) info_kid_r <= i_pwdata[KINFO_KID_LSB+:KID_W];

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

  a_cmd_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmd_we |-> (o_cmd_op != KEY_OP_NONE) && (o_cmd_kid != '0));
`endif

endmodule
