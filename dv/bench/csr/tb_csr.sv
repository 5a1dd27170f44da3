// Directed testbench of the APB register block.
module tb_csr;
  import ime_pkg::*;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  logic psel, penable, pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [31:0] prdata;
  logic pready, pslverr, irq;
  logic kd_we; logic [3:0] kd_idx; logic [31:0] kd_wdata; logic kd_allowed;
  logic cmd_we; key_op_e cmd_op; logic cmd_xts256; logic cmd_integrity; kid_t cmd_kid; logic cmd_allowed;
  kid_t info_kid; logic info_valid, info_xts256, info_integrity;
  bit kid_valid[NUM_KIDS]; bit kid_xts256[NUM_KIDS]; bit kid_integrity[NUM_KIDS];
  key_sts_t key_sts; logic key_done;
  port_cfg_t [NUM_PORTS-1:0] port_cfg;
  logic scrub_done;
  logic [ERR_SRCS-1:0] err_valid; err_entry_t [ERR_SRCS-1:0] err;
  logic [NUM_BANKS-1:0] ecc_ce, ecc_ue;
  logic [NUM_PORTS-1:0] rd_line, wr_line, mac_fail;

  ime_csr u_dut (
    .i_clk(clk), .i_rst_n(rst_n), .i_psel(psel), .i_penable(penable), .i_pwrite(pwrite),
    .i_paddr(paddr), .i_pwdata(pwdata), .i_pstrb(pstrb), .o_prdata(prdata), .o_pready(pready),
    .o_pslverr(pslverr), .o_irq(irq), .o_kd_we(kd_we), .o_kd_idx(kd_idx), .o_kd_wdata(kd_wdata),
    .i_kd_allowed(kd_allowed), .o_cmd_we(cmd_we), .o_cmd_op(cmd_op), .o_cmd_xts256(cmd_xts256),
    .o_cmd_integrity(cmd_integrity),
    .o_cmd_kid(cmd_kid), .i_cmd_allowed(cmd_allowed), .i_key_sts(key_sts), .i_key_done(key_done),
    .o_info_kid(info_kid), .i_info_valid(info_valid), .i_info_xts256(info_xts256),
    .i_info_integrity(info_integrity),
    .o_port_cfg(port_cfg), .i_scrub_done(scrub_done), .i_err_valid(err_valid), .i_err(err),
    .i_ecc_ce(ecc_ce), .i_ecc_ue(ecc_ue), .i_rd_line(rd_line), .i_wr_line(wr_line),
    .i_mac_fail(mac_fail));

  // Key flags as the key store reports them for the queried kid
  assign info_valid = (info_kid == '0) || kid_valid[info_kid];
  assign info_xts256 = (info_kid != '0) && kid_xts256[info_kid];
  assign info_integrity = (info_kid != '0) && kid_integrity[info_kid];

  int kd_pulses, cmd_pulses;
  logic [3:0] last_kd_idx; logic [31:0] last_kd_data;
  key_op_e last_op; logic last_mode; logic last_integrity; kid_t last_kid;
  always @(posedge clk) begin
    if (kd_we) begin kd_pulses++; last_kd_idx = kd_idx; last_kd_data = kd_wdata; end
    if (cmd_we) begin
      cmd_pulses++; last_op = cmd_op; last_mode = cmd_xts256; last_integrity = cmd_integrity; last_kid = cmd_kid;
    end
    if (!pready) fail("PREADY low");
  end

  task automatic fail(string s);
    $display("TEST FAILED: %s", s);
    $fatal(1, "TEST FAILED");
  endtask

  task automatic apb(bit write, logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                     output logic [31:0] rdata, output logic err);
    psel <= 1; penable <= 0; pwrite <= write; paddr <= addr; pwdata <= data; pstrb <= write ? strb : 4'h0;
    @(posedge clk);
    penable <= 1;
    @(posedge clk);
    rdata = prdata; err = pslverr;
    psel <= 0; penable <= 0;
    @(posedge clk);
  endtask

  task automatic wr(logic [11:0] addr, logic [31:0] data, bit exp_err = 0, logic [3:0] strb = 4'hF);
    logic [31:0] r; logic e;
    apb(1, addr, data, strb, r, e);
    if (e !== exp_err) fail($sformatf("write %h pslverr %b, expected %b", addr, e, exp_err));
  endtask

  task automatic rd(logic [11:0] addr, logic [31:0] exp, bit exp_err = 0);
    logic [31:0] r; logic e;
    apb(0, addr, 0, 0, r, e);
    if (e !== exp_err) fail($sformatf("read %h pslverr %b, expected %b", addr, e, exp_err));
    if (r !== exp) fail($sformatf("read %h = %h, expected %h", addr, r, exp));
  endtask

  function automatic err_entry_t entry(int n, bit port, bit write, err_cause_e cause);
    err_entry_t e;
    e.addr = 40'h12_3456_7800 + 40'(n) * 64; e.kid = kid_t'(n + 3); e.port = port; e.write = write; e.cause = cause;
    return e;
  endfunction

  task automatic push(logic [ERR_SRCS-1:0] valid, err_entry_t e0, err_entry_t e1, err_entry_t e2, err_entry_t e3);
    err_valid <= valid; err <= {e3, e2, e1, e0};
    @(posedge clk);
  endtask

  task automatic check_head(err_entry_t e);
    rd(REG_ERR_ADDR_LO, e.addr[31:0]);
    rd(REG_ERR_ADDR_HI, {24'b0, e.addr[39:32]});
    rd(REG_ERR_INFO, {1'b1, 11'b0, e.cause, 2'b0, e.write, e.port, 3'b0, e.kid});
  endtask

  initial begin
    logic [31:0] r; logic e;
    err_entry_t ent[32];
    rst_n = 0; psel = 0; penable = 0; pwrite = 0; paddr = 0; pwdata = 0; pstrb = 0;
    kd_allowed = 1; cmd_allowed = 1; key_sts = '0; key_done = 0; scrub_done = 0;
    err_valid = 0; err = '0; ecc_ce = 0; ecc_ue = 0; rd_line = 0; wr_line = 0; mac_fail = 0;
    kid_valid[17] = 1; kid_xts256[17] = 1; kid_integrity[17] = 1;
    kid_valid[18] = 1; kid_integrity[18] = 1;
    kid_valid[300] = 1; kid_xts256[300] = 1;
    kd_pulses = 0; cmd_pulses = 0;
    for (int i = 0; i < 32; i++) ent[i] = entry(i, i[0], i[1], err_cause_e'(1 + (i % 7)));
    repeat (3) @(posedge clk);
    rst_n <= 1;
    @(posedge clk);

    // Reset values
    rd(REG_VERSION, 32'h0001_0100);
    rd(REG_STATUS, 0);
    scrub_done <= 1;
    key_sts <= '{busy: 1, switched: 0, done: 0, error: 0, code: KEY_ERR_NONE, kid: '0};
    rd(REG_STATUS, 3);
    rd(REG_IRQ_STATUS, 0);
    rd(REG_IRQ_ENABLE, 0);
    rd(REG_PORT0_ALLOW, 32'h01FF_0000);
    rd(REG_PORT1_ALLOW, 32'h01FF_0000);
    rd(REG_PORT0_SHARE, 32'h1000_0001);
    rd(REG_PORT1_SHARE, 32'h1000_0001);
    rd(REG_ERR_STATUS, 0);
    rd(REG_ERR_INFO, 0);
    rd(REG_ECC_CE_COUNT, 0);
    rd(REG_PORT1_ERR_LINES, 0);
    rd(REG_PORT0_MAC_FAIL, 0);
    rd(REG_PORT1_MAC_FAIL, 0);
    rd(REG_KEY_INFO, 32'h0000_0001);
    if (port_cfg[1].kid_hi != 511 || port_cfg[0].weight != 1 || port_cfg[0].cap != 4096) fail("port_cfg reset");

    // Port configuration
    wr(REG_PORT1_ALLOW, 32'h003F_0010);
    rd(REG_PORT1_ALLOW, 32'h003F_0010);
    if (port_cfg[1].kid_lo != 16 || port_cfg[1].kid_hi != 63) fail("allow not applied");
    wr(REG_PORT0_ALLOW, 32'hFFFF_FFFF);
    rd(REG_PORT0_ALLOW, 32'h01FF_01FF);
    wr(REG_PORT0_SHARE, (32'd3500 << 16) | 3);
    rd(REG_PORT0_SHARE, (32'd3500 << 16) | 3);
    if (port_cfg[0].weight != 3 || port_cfg[0].cap != 3500) fail("share not applied");
    wr(REG_PORT1_SHARE, (32'd5000 << 16) | 0);
    rd(REG_PORT1_SHARE, (32'd4096 << 16) | 1);
    wr(REG_PORT1_SHARE, 32'h0123_0004, 1, 4'h7);
    rd(REG_PORT1_SHARE, (32'd4096 << 16) | 1);

    // Unmapped and read-only
    rd(12'h01C, 0, 1);
    rd(12'h090, 0, 1);
    rd(12'h0D4, 0, 1);
    rd(12'h042, 0, 1);
    rd(12'hFFC, 0, 1);
    wr(12'h03C, 1, 1);
    wr(REG_VERSION, 5, 1);
    wr(REG_ERR_INFO, 5, 1);
    rd(REG_VERSION, 32'h0001_0100);

    // Key info: KID is kept, the flags come from the key store and writes to them are ignored
    wr(REG_KEY_INFO, 32'hFF11_FFFF);
    if (info_kid != 9'h111) fail("KEY_INFO.KID not passed to the key store");
    rd(REG_KEY_INFO, 32'h0111_0000);
    wr(REG_KEY_INFO, 32'd17 << 16);
    rd(REG_KEY_INFO, (32'd17 << 16) | 32'h31);
    wr(REG_KEY_INFO, 32'd18 << 16);
    rd(REG_KEY_INFO, (32'd18 << 16) | 32'h21);
    wr(REG_KEY_INFO, (32'd300 << 16) | 32'h20);
    rd(REG_KEY_INFO, (32'd300 << 16) | 32'h11);
    kid_valid[300] = 0; kid_xts256[300] = 0;
    rd(REG_KEY_INFO, 32'd300 << 16);
    wr(REG_KEY_INFO, 32'd5 << 16, 1, 4'h3);
    rd(REG_KEY_INFO, 32'd300 << 16);
    wr(REG_KEY_INFO, 0);
    rd(REG_KEY_INFO, 32'h1);
    if (kd_pulses != 0 || cmd_pulses != 0) fail("KEY_INFO write reached the key unit");

    // Key data
    wr(REG_KEY_DATA0 + 12'h3C, 32'hDEAD_BEEF);
    if (kd_pulses != 1 || last_kd_idx != 15 || last_kd_data != 32'hDEAD_BEEF) fail("key data write");
    rd(REG_KEY_DATA0 + 12'h3C, 0);
    kd_allowed <= 0;
    wr(REG_KEY_DATA0 + 12'h4, 32'h1234_5678, 1);
    wr(REG_KEY_DATA0 + 12'h8, 32'h1234_5678, 1, 4'h3);
    kd_allowed <= 1;
    wr(REG_KEY_DATA0 + 12'h8, 32'h1234_5678, 1, 4'h3);
    if (kd_pulses != 1) fail("refused key data write reached the key unit");

    // Key commands
    wr(REG_KEY_CMD, (32'd17 << 16) | (1 << 4) | 1);
    if (cmd_pulses != 1 || last_op != KEY_OP_PROGRAM || !last_mode || last_integrity || last_kid != 17)
      fail("key command");
    wr(REG_KEY_CMD, (32'd17 << 16) | 0, 1);
    wr(REG_KEY_CMD, 32'd3, 1);
    cmd_allowed <= 0;
    wr(REG_KEY_CMD, (32'd18 << 16) | 2, 1);
    cmd_allowed <= 1;
    wr(REG_KEY_CMD, (32'd18 << 16) | 2, 1, 4'hE);
    if (cmd_pulses != 1) fail("refused command reached the key unit");
    wr(REG_KEY_CMD, (32'd18 << 16) | (1 << 5) | 2);
    if (cmd_pulses != 2 || last_op != KEY_OP_RANDOM || last_mode || !last_integrity || last_kid != 18)
      fail("random command");
    wr(REG_KEY_CMD, (32'd19 << 16) | (1 << 5) | (1 << 4) | 1);
    if (cmd_pulses != 3 || last_op != KEY_OP_PROGRAM || !last_mode || !last_integrity || last_kid != 19)
      fail("program command with integrity");
    rd(REG_KEY_CMD, 0);
    key_sts <= '{busy: 0, switched: 1, done: 1, error: 1, code: KEY_ERR_K1_EQ_K2, kid: 9'd300};
    rd(REG_KEY_STS, (32'd300 << 16) | (1 << 4) | 4'hE);

    // Interrupts
    key_done <= 1;
    @(posedge clk);
    key_done <= 0;
    rd(REG_IRQ_STATUS, 32'h2);
    if (irq) fail("irq without enable");
    wr(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    rd(REG_IRQ_ENABLE, 32'h1F);
    if (!irq) fail("irq not raised");
    wr(REG_IRQ_STATUS, 32'h1);
    rd(REG_IRQ_STATUS, 32'h2);
    wr(REG_IRQ_STATUS, 32'h2);
    rd(REG_IRQ_STATUS, 32'h0);
    @(posedge clk);
    if (irq) fail("irq not cleared");
    ecc_ce <= 4'b1011;
    ecc_ue <= 4'b0100;
    @(posedge clk);
    ecc_ce <= 0;
    ecc_ue <= 0;
    rd(REG_ECC_CE_COUNT, 3);
    rd(REG_ECC_UE_COUNT, 1);
    rd(REG_IRQ_STATUS, 32'hC);
    ecc_ce <= 6'b110000;
    ecc_ue <= 6'b100000;
    @(posedge clk);
    ecc_ce <= 6'b010000;
    ecc_ue <= 6'b111111;
    @(posedge clk);
    ecc_ce <= 0;
    ecc_ue <= 0;
    rd(REG_ECC_CE_COUNT, 6);
    rd(REG_ECC_UE_COUNT, 8);
    wr(REG_ECC_CE_COUNT, 32'h55);
    rd(REG_ECC_CE_COUNT, 0);
    rd(REG_ECC_UE_COUNT, 8);
    wr(REG_IRQ_STATUS, 32'h1F);
    wr(REG_IRQ_ENABLE, 0);
    ecc_ce <= 4'b0001;
    wr(REG_IRQ_STATUS, 32'h4);
    ecc_ce <= 0;
    rd(REG_IRQ_STATUS, 32'h4);
    wr(REG_IRQ_STATUS, 32'h4);
    rd(REG_IRQ_STATUS, 32'h0);
    wr(REG_ECC_CE_COUNT, 0);

    // Line counters
    rd_line <= 2'b11;
    wr_line <= 2'b10;
    repeat (5) @(posedge clk);
    rd_line <= 0;
    wr_line <= 0;
    rd(REG_PORT0_RD_LINES, 5);
    rd(REG_PORT1_RD_LINES, 5);
    rd(REG_PORT0_WR_LINES, 0);
    rd(REG_PORT1_WR_LINES, 5);
    wr(REG_PORT1_RD_LINES, 0);
    rd(REG_PORT1_RD_LINES, 0);
    rd(REG_PORT0_RD_LINES, 5);

    // MAC failure counters, a clear counts the events of its own cycle after it
    mac_fail <= 2'b01;
    repeat (3) @(posedge clk);
    mac_fail <= 2'b11;
    repeat (4) @(posedge clk);
    mac_fail <= 2'b10;
    @(posedge clk);
    mac_fail <= 0;
    rd(REG_PORT0_MAC_FAIL, 7);
    rd(REG_PORT1_MAC_FAIL, 5);
    rd(REG_PORT0_ERR_LINES, 0);
    mac_fail <= 2'b11;
    wr(REG_PORT1_MAC_FAIL, 32'h1234);
    mac_fail <= 0;
    rd(REG_PORT1_MAC_FAIL, 2);
    rd(REG_PORT0_MAC_FAIL, 10);
    wr(REG_PORT0_MAC_FAIL, 0);
    wr(REG_PORT1_MAC_FAIL, 0);
    rd(REG_PORT0_MAC_FAIL, 0);
    rd(REG_PORT1_MAC_FAIL, 0);

    // Error log order, overflow and pop
    push(4'b1011, ent[0], ent[1], ent[31], ent[2]);
    err_valid <= '0;
    rd(REG_ERR_STATUS, 3);
    rd(REG_IRQ_STATUS, 32'h1);
    check_head(ent[0]);
    wr(REG_ERR_POP, 0);
    check_head(ent[1]);
    wr(REG_ERR_POP, 0);
    check_head(ent[2]);
    for (int i = 3; i < 17; i += 2) begin
      push(4'b0011, ent[i], ent[i + 1], ent[0], ent[0]);
    end
    err_valid <= '0;
    rd(REG_ERR_STATUS, 15);
    push(4'b1111, ent[17], ent[18], ent[19], ent[20]);
    err_valid <= '0;
    rd(REG_ERR_STATUS, (3 << 8) | 16);
    rd(REG_IRQ_STATUS, 32'h11);
    for (int i = 2; i <= 17; i++) begin
      check_head(ent[i]);
      wr(REG_ERR_POP, 0);
    end
    rd(REG_ERR_STATUS, (3 << 8) | 0);
    rd(REG_ERR_INFO, 0);
    wr(REG_ERR_POP, 0);
    rd(REG_ERR_STATUS, (3 << 8) | 0);
    // entries 0..20 were pushed, odd ones on port 1, and entry 19 to 20 partly dropped
    begin
      int p0 = 0, p1 = 0;
      for (int i = 0; i <= 20; i++) if (i[0]) p1++; else p0++;
      rd(REG_PORT0_ERR_LINES, p0);
      rd(REG_PORT1_ERR_LINES, p1);
    end
    begin
      err_entry_t stray;
      stray = '0;
      stray.cause = ERR_STRAY;
      push(4'b1000, ent[0], ent[0], ent[0], stray);
      err_valid <= '0;
      rd(REG_PORT0_ERR_LINES, 11);
      rd(REG_ERR_STATUS, (3 << 8) | 1);
    end

    // A MAC failure is logged and counted like any other cause
    begin
      err_entry_t mac_entry;
      mac_entry = entry(5, 1'b1, 1'b0, ERR_MAC);
      wr(REG_ERR_POP, 0);
      push(4'b0100, ent[0], ent[0], mac_entry, ent[0]);
      err_valid <= '0;
      rd(REG_ERR_STATUS, (3 << 8) | 1);
      check_head(mac_entry);
      rd(REG_ERR_INFO, 32'h8009_1008);
      rd(REG_PORT1_ERR_LINES, 11);
      rd(REG_PORT1_MAC_FAIL, 0);
    end

    // Lost entries saturate OVERFLOW at 255 and still count per port
    begin
      err_entry_t mac_entry;
      err_entry_t flood[4];
      mac_entry = entry(5, 1'b1, 1'b0, ERR_MAC);
      flood[0] = entry(40, 1'b0, 1'b1, ERR_DS_WR);
      flood[1] = entry(41, 1'b1, 1'b0, ERR_DS_RD);
      flood[2] = entry(42, 1'b0, 1'b0, ERR_KEY_UE);
      flood[3] = entry(43, 1'b1, 1'b1, ERR_MAC);
      wr(REG_IRQ_STATUS, 32'h1F);
      rd(REG_IRQ_STATUS, 0);

      // 15 of the first 264 entries fill the log and 249 are lost, so 3 becomes 252
      repeat (66) push(4'b1111, flood[0], flood[1], flood[2], flood[3]);
      err_valid <= '0;
      rd(REG_ERR_STATUS, (252 << 8) | 16);
      rd(REG_IRQ_STATUS, 32'h11);
      push(4'b1111, flood[0], flood[1], flood[2], flood[3]);
      err_valid <= '0;
      rd(REG_ERR_STATUS, (255 << 8) | 16);
      repeat (3) push(4'b1111, flood[0], flood[1], flood[2], flood[3]);
      err_valid <= '0;
      rd(REG_ERR_STATUS, (255 << 8) | 16);
      check_head(mac_entry);
      rd(REG_PORT0_ERR_LINES, 11 + 2 * 70);
      rd(REG_PORT1_ERR_LINES, 11 + 2 * 70);
    end

    $display("TEST PASSED");
    $finish;
  end
endmodule
