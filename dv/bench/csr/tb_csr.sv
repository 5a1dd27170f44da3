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
  logic fwd_enable; logic [NUM_PORTS-1:0] rd_fwd;
  logic cg_enable;
  rekey_cfg_t rekey_cfg; rekey_share_t rekey_share; logic rekey_ctrl_valid; logic [3:0] rekey_ctrl;
  logic [REKEY_HOLE_W-1:0] rekey_hole_index;
  rekey_status_t rekey_status; rekey_ptr_t rekey_ptr; line_idx_t rekey_fail_line, rekey_hole_line;
  logic rekey_hole_valid; logic [31:0] rekey_written; logic rekey_end; logic rekey_held;
  string test_name;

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
    .i_mac_fail(mac_fail), .o_fwd_enable(fwd_enable), .i_rd_fwd(rd_fwd), .o_cg_enable(cg_enable), .o_rekey_cfg(rekey_cfg), .o_rekey_share(rekey_share),
    .o_rekey_ctrl_valid(rekey_ctrl_valid), .o_rekey_ctrl(rekey_ctrl), .o_rekey_hole_index(rekey_hole_index),
    .i_rekey_status(rekey_status), .i_rekey_ptr(rekey_ptr), .i_rekey_fail_line(rekey_fail_line),
    .i_rekey_hole_valid(rekey_hole_valid), .i_rekey_hole_line(rekey_hole_line), .i_rekey_written(rekey_written),
    .i_rekey_end(rekey_end), .i_rekey_held(rekey_held));

  // Key flags as the key store reports them for the queried kid
  assign info_valid = (info_kid == '0) || kid_valid[info_kid];
  assign info_xts256 = (info_kid != '0) && kid_xts256[info_kid];
  assign info_integrity = (info_kid != '0) && kid_integrity[info_kid];

  int kd_pulses, cmd_pulses, ctrl_pulses;
  logic [3:0] last_kd_idx; logic [31:0] last_kd_data;
  key_op_e last_op; logic last_mode; logic last_integrity; kid_t last_kid;
  logic [3:0] last_ctrl;
  always @(posedge clk) begin
    if (kd_we) begin kd_pulses++; last_kd_idx = kd_idx; last_kd_data = kd_wdata; end
    if (cmd_we) begin
      cmd_pulses++; last_op = cmd_op; last_mode = cmd_xts256; last_integrity = cmd_integrity; last_kid = cmd_kid;
    end
    if (rekey_ctrl_valid) begin ctrl_pulses++; last_ctrl = rekey_ctrl; end
    if (!pready) fail("PREADY low");
  end

  // A REKEY_CTRL command reaches the job exactly in the access phase of a full REKEY_CTRL write
  always @(negedge clk) begin
    if (rst_n && rekey_ctrl_valid !== (psel && penable && pwrite && paddr == 12'h198 && pstrb == 4'hF))
      fail($sformatf("o_rekey_ctrl_valid %b in a cycle with psel %b penable %b pwrite %b paddr %h pstrb %h",
                     rekey_ctrl_valid, psel, penable, pwrite, paddr, pstrb));
  end

  // Read data and PSLVERR in the middle of each access phase
  logic [31:0] access_rdata; logic access_err;
  always @(negedge clk) begin
    if (psel && penable) begin access_rdata = prdata; access_err = pslverr; end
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
    e.rekey = 1'b0;
    return e;
  endfunction

  task automatic push(logic [ERR_SRCS-1:0] valid, err_entry_t e0, err_entry_t e1, err_entry_t e2, err_entry_t e3);
    err_valid <= valid; err <= {e3, e2, e1, e0};
    @(posedge clk);
  endtask

  task automatic check_head(err_entry_t e);
    rd(REG_ERR_ADDR_LO, e.addr[31:0]);
    rd(REG_ERR_ADDR_HI, {24'b0, e.addr[39:32]});
    rd(REG_ERR_INFO, {1'b1, 11'b0, e.cause, 1'b0, e.rekey, e.write, e.port, 3'b0, e.kid});
  endtask

  task automatic test_registers();
    logic [31:0] r; logic e;
    err_entry_t ent[32];
    kid_valid[17] = 1; kid_xts256[17] = 1; kid_integrity[17] = 1;
    kid_valid[18] = 1; kid_integrity[18] = 1;
    kid_valid[300] = 1; kid_xts256[300] = 1;
    for (int i = 0; i < 32; i++) ent[i] = entry(i, i[0], i[1], err_cause_e'(1 + (i % 7)));

    // Reset values
    rd(REG_VERSION, 32'h0001_0400);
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
    rd(12'h024, 0, 1);
    rd(12'h090, 0, 1);
    rd(12'h0D4, 0, 1);
    rd(12'h042, 0, 1);
    rd(12'hFFC, 0, 1);
    wr(12'h03C, 1, 1);
    wr(REG_VERSION, 5, 1);
    wr(REG_ERR_INFO, 5, 1);
    rd(REG_VERSION, 32'h0001_0400);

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
    rd(REG_IRQ_ENABLE, 32'h3F);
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
  endtask

  // RE-KEY REGISTERS
  // Offsets and fields typed from the interface table
  localparam bit [11:0] OFS_SRC = 12'h180;
  localparam bit [11:0] OFS_DST = 12'h184;
  localparam bit [11:0] OFS_BASE_LO = 12'h188;
  localparam bit [11:0] OFS_BASE_HI = 12'h18C;
  localparam bit [11:0] OFS_LINES = 12'h190;
  localparam bit [11:0] OFS_SHARE = 12'h194;
  localparam bit [11:0] OFS_CTRL = 12'h198;
  localparam bit [11:0] OFS_STATUS = 12'h19C;
  localparam bit [11:0] OFS_PTR_LO = 12'h1A0;
  localparam bit [11:0] OFS_PTR_HI = 12'h1A4;
  localparam bit [11:0] OFS_FAIL_LO = 12'h1A8;
  localparam bit [11:0] OFS_FAIL_HI = 12'h1AC;
  localparam bit [11:0] OFS_HOLE_IDX = 12'h1B0;
  localparam bit [11:0] OFS_HOLE_LO = 12'h1B4;
  localparam bit [11:0] OFS_HOLE_HI = 12'h1B8;
  localparam bit [11:0] OFS_WRITTEN = 12'h1BC;
  localparam bit [11:0] OFS_IRQ_STATUS = 12'h008;
  localparam bit [11:0] OFS_IRQ_ENABLE = 12'h00C;
  localparam bit [31:0] IRQ_BIT_REKEY = 32'h20;
  localparam bit [11:0] REKEY_OFFSETS[16] = '{
      OFS_SRC, OFS_DST, OFS_BASE_LO, OFS_BASE_HI, OFS_LINES, OFS_SHARE, OFS_CTRL, OFS_STATUS, OFS_PTR_LO,
      OFS_PTR_HI, OFS_FAIL_LO, OFS_FAIL_HI, OFS_HOLE_IDX, OFS_HOLE_LO, OFS_HOLE_HI, OFS_WRITTEN};
  localparam bit [11:0] GAP_OFFSETS[5] = '{12'h17C, 12'h1C0, 12'h1C4, 12'h181, 12'h19E};

  // Bench model of the written fields
  bit [8:0] src_model, dst_model;
  bit [33:0] base_model;
  bit [31:0] lines_model;
  bit [3:0] weight_model;
  bit [4:0] contexts_model;
  bit [12:0] cap_model;
  bit [3:0] hole_index_model;
  int ctrl_expected;

  task automatic model_rekey_reset();
    src_model = 0; dst_model = 0; base_model = 0; lines_model = 0;
    weight_model = 1; contexts_model = 8; cap_model = 4096; hole_index_model = 0;
  endtask

  function automatic bit gap_offset(bit [11:0] addr);
    foreach (GAP_OFFSETS[i]) if (addr == GAP_OFFSETS[i]) return 1;
    return 0;
  endfunction

  function automatic bit job_register(bit [11:0] addr);
    return addr inside {OFS_SRC, OFS_DST, OFS_BASE_LO, OFS_BASE_HI, OFS_LINES};
  endfunction

  function automatic bit read_only(bit [11:0] addr);
    return addr inside {OFS_STATUS, OFS_PTR_LO, OFS_PTR_HI, OFS_FAIL_LO, OFS_FAIL_HI, OFS_HOLE_LO, OFS_HOLE_HI,
                        OFS_WRITTEN};
  endfunction

  function automatic bit [31:0] status_word(rekey_status_t status);
    return 32'(status.state) | 32'(status.stopping) << 2 | 32'(status.error) << 3 | 32'(status.refused) << 4
        | 32'(status.code) << 8 | 32'(status.holes) << 16;
  endfunction

  function automatic bit [31:0] expected_read(bit [11:0] addr);
    case (addr)
      OFS_SRC: return 32'(src_model);
      OFS_DST: return 32'(dst_model);
      OFS_BASE_LO: return base_model[31:0];
      OFS_BASE_HI: return 32'(base_model[33:32]);
      OFS_LINES: return lines_model;
      OFS_SHARE: return 32'(weight_model) | 32'(contexts_model) << 4 | 32'(cap_model) << 16;
      OFS_CTRL: return 0;
      OFS_STATUS: return status_word(rekey_status);
      OFS_PTR_LO: return rekey_ptr[31:0];
      OFS_PTR_HI: return 32'(rekey_ptr[34:32]);
      OFS_FAIL_LO: return rekey_fail_line[31:0];
      OFS_FAIL_HI: return 32'(rekey_fail_line[33:32]);
      OFS_HOLE_IDX: return 32'(hole_index_model);
      OFS_HOLE_LO: return rekey_hole_valid ? rekey_hole_line[31:0] : 0;
      OFS_HOLE_HI: return {rekey_hole_valid, 29'b0, rekey_hole_valid ? rekey_hole_line[33:32] : 2'b0};
      OFS_WRITTEN: return rekey_written;
      default: return 0;
    endcase
  endfunction

  // A write as the interface takes it: bad strobes and read-only offsets return PSLVERR, and the
  // job registers only take a write while the job holds nothing
  function automatic bit model_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
    if (strb != 4'hF || read_only(addr) || (job_register(addr) && rekey_held)) return 1;
    case (addr)
      OFS_SRC: src_model = data[8:0];
      OFS_DST: dst_model = data[8:0];
      OFS_BASE_LO: base_model[31:0] = data;
      OFS_BASE_HI: base_model[33:32] = data[1:0];
      OFS_LINES: lines_model = data;
      OFS_SHARE: begin
        weight_model = (data[3:0] == 0) ? 1 : data[3:0];
        contexts_model = (data[8:4] == 0) ? 1 : (data[8:4] > 16) ? 16 : data[8:4];
        cap_model = (data[28:16] > 4096) ? 4096 : data[28:16];
      end
      OFS_CTRL: ctrl_expected++;
      OFS_HOLE_IDX: hole_index_model = data[3:0];
      default: ;
    endcase
    return 0;
  endfunction

  task automatic check_rekey_outputs(string where);
    if (rekey_cfg.src !== src_model || rekey_cfg.dst !== dst_model || rekey_cfg.base !== base_model
        || rekey_cfg.lines !== lines_model)
      fail($sformatf("%s: o_rekey_cfg %h, model src %0d dst %0d base %h lines %h", where, rekey_cfg, src_model,
                     dst_model, base_model, lines_model));
    if (rekey_share.weight !== weight_model || rekey_share.contexts !== contexts_model
        || rekey_share.cap !== cap_model)
      fail($sformatf("%s: o_rekey_share %h, model weight %0d contexts %0d cap %0d", where, rekey_share,
                     weight_model, contexts_model, cap_model));
    if (rekey_hole_index !== hole_index_model)
      fail($sformatf("%s: o_rekey_hole_index %0d, model %0d", where, rekey_hole_index, hole_index_model));
    if (ctrl_pulses != ctrl_expected)
      fail($sformatf("%s: %0d REKEY_CTRL pulses, expected %0d", where, ctrl_pulses, ctrl_expected));
  endtask

  task automatic rekey_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit refused;
    refused = model_write(addr, data, strb);
    wr(addr, data, refused, strb);
    if (!refused && addr == OFS_CTRL && last_ctrl !== data[3:0])
      fail($sformatf("REKEY_CTRL bits %h, written %h", last_ctrl, data[3:0]));
    check_rekey_outputs($sformatf("write %h = %h strobe %h held %b", addr, data, strb, rekey_held));
  endtask

  task automatic rekey_read(bit [11:0] addr);
    rd(addr, expected_read(addr));
  endtask

  task automatic randomize_job_inputs();
    rekey_status.state <= rekey_state_e'($urandom_range(3));
    rekey_status.stopping <= $urandom_range(1);
    rekey_status.error <= $urandom_range(1);
    rekey_status.refused <= $urandom_range(1);
    rekey_status.code <= rekey_code_e'($urandom_range(15));
    rekey_status.holes <= 5'($urandom_range(16));
    rekey_ptr <= {$urandom, $urandom};
    rekey_fail_line <= {$urandom, $urandom};
    rekey_hole_valid <= $urandom_range(1);
    rekey_hole_line <= {$urandom, $urandom};
    rekey_written <= $urandom;
    @(posedge clk);
  endtask

  function automatic bit [31:0] random_word();
    case ($urandom_range(5))
      0: return 0;
      1: return '1;
      2: return 32'(1) << $urandom_range(31);
      default: return $urandom;
    endcase
  endfunction

  task automatic test_rekey();
    model_rekey_reset();
    ctrl_expected = 0;

    // Reset values
    foreach (REKEY_OFFSETS[i]) rekey_read(REKEY_OFFSETS[i]);
    rd(OFS_SHARE, 32'h1000_0081);
    check_rekey_outputs("reset");
    rd(REG_VERSION, 32'h0001_0400);

    // Every field of the written registers, and nothing beyond them
    rekey_write(OFS_SRC, 32'hFFFF_FFFF);
    rd(OFS_SRC, 32'h0000_01FF);
    rekey_write(OFS_DST, 32'hFFFF_FE2A);
    rd(OFS_DST, 32'h0000_002A);
    rekey_write(OFS_BASE_LO, 32'hDEAD_BEEF);
    rekey_write(OFS_BASE_HI, 32'hFFFF_FFFE);
    rd(OFS_BASE_HI, 32'h0000_0002);
    if (rekey_cfg.base !== 34'h2_DEAD_BEEF) fail("REKEY_BASE halves not joined into one line index");
    rekey_write(OFS_LINES, 32'h8000_0001);
    rekey_write(OFS_HOLE_IDX, 32'hFFFF_FFF9);
    rd(OFS_HOLE_IDX, 32'h0000_0009);
    rekey_write(OFS_CTRL, 32'hFFFF_FFF4);
    rd(OFS_CTRL, 0);

    // REKEY_SHARE clamps
    rekey_write(OFS_SHARE, 32'hFFFF_FFFF);
    rd(OFS_SHARE, 32'h1000_010F);
    rekey_write(OFS_SHARE, 32'h0000_0000);
    rd(OFS_SHARE, 32'h0000_0011);
    rekey_write(OFS_SHARE, (32'd4097 << 16) | (32'd17 << 4) | 32'd3);
    rd(OFS_SHARE, (32'd4096 << 16) | (32'd16 << 4) | 32'd3);
    rekey_write(OFS_SHARE, (32'd4096 << 16) | (32'd16 << 4) | 32'd15);
    rd(OFS_SHARE, 32'h1000_010F);
    rekey_write(OFS_SHARE, (32'd4095 << 16) | (32'd15 << 4) | 32'd1);
    rd(OFS_SHARE, (32'd4095 << 16) | (32'd15 << 4) | 32'd1);
    rekey_write(OFS_SHARE, 32'hE000_FE00 | (32'd300 << 16) | (32'd1 << 4) | 32'd0);
    rd(OFS_SHARE, (32'd300 << 16) | (32'd1 << 4) | 32'd1);
    for (int c = 0; c < 32; c++) begin
      rekey_write(OFS_SHARE, (32'($urandom_range(8191)) << 16) | (32'(c) << 4) | 32'($urandom_range(15)));
      rekey_read(OFS_SHARE);
    end

    // Job registers refuse writes while the job holds SRC and DST; SHARE, HOLE_IDX and CTRL do not
    rekey_held <= 1;
    @(posedge clk);
    foreach (REKEY_OFFSETS[i]) begin
      if (!read_only(REKEY_OFFSETS[i])) rekey_write(REKEY_OFFSETS[i], random_word());
      rekey_read(REKEY_OFFSETS[i]);
    end
    rekey_write(OFS_SRC, 32'h0000_0155, 4'h3);
    rekey_held <= 0;
    @(posedge clk);
    foreach (REKEY_OFFSETS[i]) if (job_register(REKEY_OFFSETS[i])) rekey_write(REKEY_OFFSETS[i], random_word());

    // Read-only fields from the job
    for (int n = 0; n < 40; n++) begin
      randomize_job_inputs();
      foreach (REKEY_OFFSETS[i]) if (read_only(REKEY_OFFSETS[i])) rekey_read(REKEY_OFFSETS[i]);
    end
    rekey_status <= '{state: REKEY_STOPPED, stopping: 0, error: 1, refused: 1, code: REKEY_HOLES_FULL, holes: 16};
    rekey_hole_valid <= 1;
    rekey_hole_line <= 34'h3_0000_0040;
    rekey_fail_line <= 34'h1_8000_0000;
    @(posedge clk);
    rd(OFS_STATUS, 32'h0010_071B);
    rd(OFS_HOLE_LO, 32'h0000_0040);
    rd(OFS_HOLE_HI, 32'h8000_0003);
    rd(OFS_FAIL_LO, 32'h8000_0000);
    rd(OFS_FAIL_HI, 32'h0000_0001);
    rekey_hole_valid <= 0;
    @(posedge clk);
    rd(OFS_HOLE_LO, 0);
    rd(OFS_HOLE_HI, 0);

    // Random accesses of the whole block, held and not, with bad strobes and gap offsets
    for (int n = 0; n < 1500; n++) begin
      bit [11:0] addr;
      bit [3:0] strb;
      if ($urandom_range(4) == 0) begin
        rekey_held <= !rekey_held;
        @(posedge clk);
      end
      if ($urandom_range(4) == 0) randomize_job_inputs();
      addr = ($urandom_range(19) == 0) ? GAP_OFFSETS[$urandom_range(4)] : REKEY_OFFSETS[$urandom_range(15)];
      strb = ($urandom_range(9) == 0) ? 4'($urandom_range(14)) : 4'hF;
      if (gap_offset(addr)) begin
        if ($urandom_range(1)) wr(addr, random_word(), 1, strb);
        else rd(addr, 0, 1);
        check_rekey_outputs("gap offset");
      end else if ($urandom_range(1)) begin
        rekey_write(addr, random_word(), strb);
      end else begin
        rekey_read(addr);
      end
    end
    rekey_held <= 0;

    // ERR_INFO.REKEY, and entries of the job stay out of PORTn_ERR_LINES
    begin
      err_cause_e job_causes[4] = '{ERR_RMW_FETCH, ERR_MAC, ERR_KEY_UE, ERR_DS_WR};
      err_entry_t job_entry[4];
      err_entry_t host_entry[4];
      for (int k = 0; k < 4; k++) begin
        job_entry[k] = entry(50 + k, k[0], 1'b1, job_causes[k]);
        job_entry[k].rekey = 1'b1;
        host_entry[k] = entry(60 + k, k[1], k[0], ERR_DS_RD);
      end
      wr(REG_PORT0_ERR_LINES, 0);
      wr(REG_PORT1_ERR_LINES, 0);
      wr(REG_IRQ_STATUS, 32'h3F);
      push(4'b0001, job_entry[0], host_entry[0], host_entry[0], host_entry[0]);
      push(4'b0010, host_entry[0], host_entry[1], host_entry[0], host_entry[0]);
      push(4'b1000, host_entry[0], host_entry[0], host_entry[0], job_entry[1]);
      err_valid <= '0;
      rd(REG_ERR_STATUS, 3);
      rd(REG_IRQ_STATUS, 32'h1);
      check_head(job_entry[0]);
      rd(REG_ERR_INFO, 32'h8006_6035);
      wr(REG_ERR_POP, 0);
      check_head(host_entry[1]);
      wr(REG_ERR_POP, 0);
      check_head(job_entry[1]);
      rd(REG_ERR_INFO, 32'h8009_7036);
      wr(REG_ERR_POP, 0);
      rd(REG_PORT0_ERR_LINES, 1);
      rd(REG_PORT1_ERR_LINES, 0);

      // one cycle with every source, then a full log that drops job entries
      push(4'b1111, job_entry[2], host_entry[1], job_entry[3], host_entry[2]);
      err_valid <= '0;
      rd(REG_ERR_STATUS, 4);
      rd(REG_PORT0_ERR_LINES, 2);
      rd(REG_PORT1_ERR_LINES, 1);
      repeat (4) push(4'b1111, job_entry[0], job_entry[1], job_entry[2], job_entry[3]);
      err_valid <= '0;
      rd(REG_ERR_STATUS, (4 << 8) | 16);
      rd(REG_PORT0_ERR_LINES, 2);
      rd(REG_PORT1_ERR_LINES, 1);
      rd(REG_IRQ_STATUS, 32'h11);
      for (int i = 0; i < 16; i++) wr(REG_ERR_POP, 0);
      rd(REG_ERR_STATUS, (4 << 8) | 0);
    end
    check_rekey_outputs("end");
  endtask

  // IRQ_STATUS.REKEY is set in the cycle after the job's end pulse
  task automatic test_rekey_irq();
    logic [31:0] r;
    logic e;
    rd(OFS_IRQ_STATUS, 0);
    wr(OFS_IRQ_ENABLE, IRQ_BIT_REKEY);
    rd(OFS_IRQ_ENABLE, IRQ_BIT_REKEY);
    wr(OFS_IRQ_ENABLE, 32'hFFFF_FFE0);
    rd(OFS_IRQ_ENABLE, IRQ_BIT_REKEY);
    wr(OFS_IRQ_ENABLE, 32'hFFFF_FFFF);
    rd(OFS_IRQ_ENABLE, 32'h3F);
    wr(OFS_IRQ_ENABLE, IRQ_BIT_REKEY);

    for (int trial = 0; trial < 6; trial++) begin
      // the pulse in the access phase of the read: still clear
      fork
        apb(0, OFS_IRQ_STATUS, 0, 0, r, e);
        begin
          @(posedge clk);
          rekey_end <= 1;
          rekey_status.state <= trial[0] ? REKEY_STOPPED : REKEY_DONE;
          @(negedge clk);
          if (!(psel && penable)) fail("end pulse outside the access phase");
          @(posedge clk);
          rekey_end <= 0;
        end
      join
      if (access_err || access_rdata[5] !== 1'b0)
        fail($sformatf("IRQ_STATUS %h in the cycle of the end", access_rdata));
      rd(OFS_IRQ_STATUS, IRQ_BIT_REKEY);
      rekey_read(OFS_STATUS);
      if (!irq) fail("o_irq low with REKEY set and enabled");
      wr(OFS_IRQ_STATUS, IRQ_BIT_REKEY);
      rd(OFS_IRQ_STATUS, 0);
      rekey_status.state <= REKEY_IDLE;

      // the pulse in the setup phase: set in the access phase that follows
      fork
        apb(0, OFS_IRQ_STATUS, 0, 0, r, e);
        begin
          rekey_end <= 1;
          @(posedge clk);
          rekey_end <= 0;
        end
      join
      if (access_err || access_rdata !== IRQ_BIT_REKEY)
        fail($sformatf("IRQ_STATUS %h in the cycle after the end", access_rdata));
      wr(OFS_IRQ_STATUS, 32'h1F);
      rd(OFS_IRQ_STATUS, IRQ_BIT_REKEY);
      wr(OFS_IRQ_STATUS, IRQ_BIT_REKEY);

      // o_irq follows IRQ_STATUS one cycle later
      @(posedge clk);
      rekey_end <= 1;
      @(negedge clk);
      if (irq) fail("o_irq in the cycle of the end");
      @(posedge clk);
      rekey_end <= 0;
      @(negedge clk);
      if (irq) fail("o_irq in the cycle IRQ_STATUS.REKEY is set");
      @(negedge clk);
      if (!irq) fail("o_irq low in the cycle after IRQ_STATUS.REKEY is set");

      // a clear in the cycle of a new set keeps the bit
      fork
        wr(OFS_IRQ_STATUS, IRQ_BIT_REKEY);
        begin
          @(posedge clk);
          rekey_end <= 1;
          @(posedge clk);
          rekey_end <= 0;
        end
      join
      rd(OFS_IRQ_STATUS, IRQ_BIT_REKEY);
      wr(OFS_IRQ_STATUS, IRQ_BIT_REKEY);
      rd(OFS_IRQ_STATUS, 0);
      repeat (2) @(posedge clk);
      if (irq) fail("o_irq after REKEY was cleared");
    end

    // disabled, the bit is set and o_irq stays low
    wr(OFS_IRQ_ENABLE, 32'h1F);
    @(posedge clk);
    rekey_end <= 1;
    @(posedge clk);
    rekey_end <= 0;
    repeat (3) begin
      @(negedge clk);
      if (irq) fail("o_irq with REKEY disabled");
    end
    rd(OFS_IRQ_STATUS, IRQ_BIT_REKEY);
  endtask

  // FORWARDING REGISTERS
  // Offsets and fields typed from the interface table. The model follows every APB access and
  // count pulse at the falling edge, where the inputs of the cycle are stable, and checks the
  // read data, PSLVERR and o_fwd_enable of the same cycle before it steps.
  localparam bit [11:0] OFS_FWD_CTRL = 12'h01C;
  localparam bit [11:0] OFS_RD_FWD[2] = '{12'h160, 12'h164};

  bit fwd_model_on;
  bit enable_model;
  bit [31:0] rd_fwd_model[2];
  bit pulses_on;
  int pulse_percent;
  int fwd_reads, fwd_clears, fwd_refused, fwd_pulses, enable_changes;

  function automatic bit fwd_register(bit [11:0] addr);
    return addr inside {OFS_FWD_CTRL, OFS_RD_FWD[0], OFS_RD_FWD[1]};
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !pulses_on) rd_fwd <= '0;
    else rd_fwd <= {1'($urandom_range(99) < pulse_percent), 1'($urandom_range(99) < pulse_percent)};
  end

  always @(negedge clk) begin
    if (rst_n && fwd_model_on) begin
      bit access;
      bit full;
      bit [31:0] want;
      access = psel && penable;
      full = pstrb == 4'hF;
      if (fwd_enable !== enable_model) fail($sformatf("o_fwd_enable %b, model %b", fwd_enable, enable_model));
      if (access && fwd_register(paddr)) begin
        if (pslverr !== (pwrite && !full))
          fail($sformatf("%s %h strobe %h: PSLVERR %b", pwrite ? "write" : "read", paddr, pstrb, pslverr));
        if (!pwrite) begin
          want = (paddr == OFS_FWD_CTRL) ? 32'(enable_model) : rd_fwd_model[paddr == OFS_RD_FWD[1]];
          if (prdata !== want) fail($sformatf("read %h = %h, model %h", paddr, prdata, want));
          fwd_reads++;
        end else if (!full) begin
          fwd_refused++;
        end
      end
      for (int p = 0; p < 2; p++) begin
        bit clear;
        clear = access && pwrite && full && paddr == OFS_RD_FWD[p];
        if (clear) fwd_clears++;
        rd_fwd_model[p] = (clear ? 32'h0 : rd_fwd_model[p]) + 32'(rd_fwd[p]);
        fwd_pulses += int'(rd_fwd[p]);
      end
      if (access && pwrite && full && paddr == OFS_FWD_CTRL) begin
        if (enable_model != pwdata[0]) enable_changes++;
        enable_model = pwdata[0];
      end
    end
  end

  task automatic test_fwd();
    logic [31:0] r;
    logic e;
    bit [11:0] addr;
    bit [31:0] value;
    pulse_percent = 40;

    // Reset values, before any pulse
    rd(OFS_FWD_CTRL, 32'h1);
    rd(OFS_RD_FWD[0], 0);
    rd(OFS_RD_FWD[1], 0);
    if (fwd_enable !== 1'b1) fail("o_fwd_enable is not 1 after reset");
    enable_model = 1;
    rd_fwd_model = '{0, 0};
    fwd_model_on = 1;

    // ENABLE alone is stored, and the other bits read 0
    wr(OFS_FWD_CTRL, 32'hFFFF_FFFE);
    rd(OFS_FWD_CTRL, 32'h0);
    wr(OFS_FWD_CTRL, 32'h8000_0001);
    rd(OFS_FWD_CTRL, 32'h1);
    wr(OFS_FWD_CTRL, 32'h0, 1, 4'h7);
    rd(OFS_FWD_CTRL, 32'h1);

    // Random accesses against the model while both ports count
    pulses_on = 1;
    repeat (600) begin
      case ($urandom_range(5))
        0: addr = OFS_FWD_CTRL;
        1, 2: addr = OFS_RD_FWD[0];
        default: addr = OFS_RD_FWD[1];
      endcase
      value = random_word();
      if ($urandom_range(1)) apb(0, addr, 0, 0, r, e);
      else apb(1, addr, value, ($urandom_range(9) == 0) ? 4'($urandom_range(14)) : 4'hF, r, e);
      repeat ($urandom_range(6)) @(posedge clk);
    end

    // The counters wrap: both are forced near the top while no pulse comes
    pulses_on = 0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    force u_dut.rd_fwd_r = {32'hFFFF_FFFE, 32'hFFFF_FFFD};
    @(posedge clk);
    @(negedge clk);
    release u_dut.rd_fwd_r;
    rd_fwd_model = '{32'hFFFF_FFFD, 32'hFFFF_FFFE};
    rd(OFS_RD_FWD[0], 32'hFFFF_FFFD);
    rd(OFS_RD_FWD[1], 32'hFFFF_FFFE);
    pulses_on = 1;
    pulse_percent = 100;
    repeat (5) @(posedge clk);
    pulses_on = 0;
    repeat (2) @(posedge clk);
    if (rd_fwd_model[0] >= 32'hFFFF_FFFD || rd_fwd_model[1] >= 32'hFFFF_FFFE) fail("counters did not wrap");
    apb(0, OFS_RD_FWD[0], 0, 0, r, e);
    apb(0, OFS_RD_FWD[1], 0, 0, r, e);

    $display("FWD_CTRL and PORTn_RD_FWD: %0d reads, %0d clears, %0d refused writes, %0d pulses, %0d enable changes",
             fwd_reads, fwd_clears, fwd_refused, fwd_pulses, enable_changes);
    if (fwd_reads < 200 || fwd_clears < 50 || fwd_refused == 0 || enable_changes < 10) fail("access mix too thin");
  endtask

  // CLOCK GATING REGISTER
  // CG_CTRL takes the FWD_CTRL rules, and o_cg_enable shows the field of the cycle before. The
  // model steps at the falling edge like the forwarding model, and a reset sets both to 1.
  localparam bit [11:0] OFS_CG_CTRL = 12'h020;
  localparam bit [11:0] OFS_UNMAPPED = 12'h024;

  bit cg_model_on;
  bit cg_field_model;
  bit cg_field_before;
  int cg_reads, cg_refused, cg_changes, cg_unmapped;

  always @(negedge clk) begin
    if (cg_model_on) begin
      bit access;
      bit full;
      access = psel && penable;
      full = pstrb == 4'hF;
      if (cg_enable !== cg_field_before)
        fail($sformatf("o_cg_enable %b, field one cycle before %b", cg_enable, cg_field_before));
      if (access && paddr == OFS_CG_CTRL) begin
        if (pslverr !== (pwrite && !full))
          fail($sformatf("%s CG_CTRL strobe %h: PSLVERR %b", pwrite ? "write" : "read", pstrb, pslverr));
        if (!pwrite) begin
          if (prdata !== 32'(cg_field_model)) fail($sformatf("CG_CTRL read %h, model %h", prdata, cg_field_model));
          cg_reads++;
        end else if (!full) begin
          cg_refused++;
        end
      end
      if (access && paddr == OFS_UNMAPPED) begin
        if (pslverr !== 1'b1 || prdata !== 32'h0) fail("access to 0x024 not refused");
        cg_unmapped++;
      end
      cg_field_before = cg_field_model;
      if (!rst_n) begin
        cg_field_model = 1'b1;
        cg_field_before = 1'b1;
      end else if (access && pwrite && full && paddr == OFS_CG_CTRL) begin
        if (cg_field_model != pwdata[0]) cg_changes++;
        cg_field_model = pwdata[0];
      end
    end
  end

  task automatic test_cg();
    logic [31:0] r;
    logic e;
    bit [11:0] addr;

    // Reset values
    if (cg_enable !== 1'b1) fail("o_cg_enable is not 1 after reset");
    rd(OFS_CG_CTRL, 32'h1);
    cg_field_model = 1;
    cg_field_before = 1;
    cg_model_on = 1;
    enable_model = 1;
    rd_fwd_model = '{0, 0};
    fwd_model_on = 1;

    // ENABLE alone is stored, reserved bits read 0, a partial strobe is refused
    wr(OFS_CG_CTRL, 32'hFFFF_FFFE);
    rd(OFS_CG_CTRL, 32'h0);
    wr(OFS_CG_CTRL, 32'h0, 1, 4'hE);
    wr(OFS_CG_CTRL, 32'h1, 1, 4'h1);
    rd(OFS_CG_CTRL, 32'h0);
    wr(OFS_CG_CTRL, 32'h8000_0001);
    rd(OFS_CG_CTRL, 32'h1);

    // Random accesses to CG_CTRL, FWD_CTRL and the unmapped word after CG_CTRL
    repeat (500) begin
      case ($urandom_range(5))
        0, 1, 2: addr = OFS_CG_CTRL;
        3, 4: addr = OFS_FWD_CTRL;
        default: addr = OFS_UNMAPPED;
      endcase
      if ($urandom_range(1)) apb(0, addr, 0, 0, r, e);
      else apb(1, addr, random_word(), ($urandom_range(7) == 0) ? 4'($urandom_range(14)) : 4'hF, r, e);
      repeat ($urandom_range(3)) @(posedge clk);
    end

    // A reset with the field clear brings both back to 1
    fwd_model_on = 0;
    wr(OFS_CG_CTRL, 32'h0);
    rd(OFS_CG_CTRL, 32'h0);
    rst_n <= 0;
    repeat (2) @(posedge clk);
    rst_n <= 1;
    @(posedge clk);
    rd(OFS_CG_CTRL, 32'h1);
    if (cg_enable !== 1'b1) fail("o_cg_enable is not 1 after the second reset");

    $display("CG_CTRL: %0d reads, %0d refused writes, %0d enable changes, %0d unmapped accesses",
             cg_reads, cg_refused, cg_changes, cg_unmapped);
    if (cg_reads < 100 || cg_refused == 0 || cg_changes < 20 || cg_unmapped < 20) fail("access mix too thin");
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "csr_registers";
    rst_n = 0; psel = 0; penable = 0; pwrite = 0; paddr = 0; pwdata = 0; pstrb = 0;
    kd_allowed = 1; cmd_allowed = 1; key_sts = '0; key_done = 0; scrub_done = 0;
    err_valid = 0; err = '0; ecc_ce = 0; ecc_ue = 0; rd_line = 0; wr_line = 0; mac_fail = 0;
    fwd_model_on = 0; pulses_on = 0; pulse_percent = 0;
    cg_model_on = 0; cg_reads = 0; cg_refused = 0; cg_changes = 0; cg_unmapped = 0;
    fwd_reads = 0; fwd_clears = 0; fwd_refused = 0; fwd_pulses = 0; enable_changes = 0;
    rekey_status = '0; rekey_ptr = '0; rekey_fail_line = '0; rekey_hole_valid = 0; rekey_hole_line = '0;
    rekey_written = '0; rekey_end = 0; rekey_held = 0;
    kd_pulses = 0; cmd_pulses = 0; ctrl_pulses = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1;
    @(posedge clk);
    case (test_name)
      "csr_registers": test_registers();
      "csr_rekey": test_rekey();
      "csr_rekey_irq": test_rekey_irq();
      "csr_fwd": test_fwd();
      "csr_cg": test_cg();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    $display("TEST PASSED");
    $finish;
  end
endmodule
