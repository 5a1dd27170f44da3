  // REGISTER, RESET, INTERRUPT, PORT AND BURST RULES

  task run_rules(string name, output bit found);
    found = 1;
    case (name)
      "reg_access": reg_access();
      "reset_scrub": reset_scrub();
      "irq_timing": irq_timing();
      "err_log_full_pop": err_log_full_pop();
      "allow_timing": allow_timing();
      "burst_types": burst_types();
      default: found = 0;
    endcase
  endtask

  localparam int REG_RO = 0;
  localparam int REG_WO = 1;
  localparam int REG_RW = 2;
  localparam bit [31:0] KEY_CMD_UNNAMED = 32'hfe00_ffcc;

  function ime_apb_txn apb_txn(bit write, logic [APB_ADDR_W-1:0] addr, bit [31:0] data, bit [3:0] strb = 4'hf);
    ime_apb_txn txn;
    txn = new();
    txn.write = write;
    txn.addr = addr;
    txn.wdata = data;
    txn.strb = strb;
    return txn;
  endfunction

  task apb_access(bit write, logic [APB_ADDR_W-1:0] addr, bit [31:0] data, bit [3:0] strb, output ime_apb_txn txn);
    txn = apb_txn(write, addr, data, strb);
    fw.apb.run(txn);
  endtask

  // Transactions queued together run back to back, one every 2 cycles
  task apb_batch(ime_apb_txn batch[$]);
    foreach (batch[i]) fw.apb.queue.push_back(batch[i]);
    foreach (batch[i]) while (!batch[i].done) @(posedge env.ctrl.clk);
  endtask

  // Access and named bits of an aligned offset, mapped 0 for a hole in the map
  function bit [31:0] named_bits(logic [APB_ADDR_W-1:0] addr, output bit mapped, output int access);
    mapped = 1;
    access = REG_RW;
    if (addr >= REG_KEY_DATA0 && addr < REG_KEY_DATA0 + 4 * KEY_DATA_WORDS) begin
      access = REG_WO;
      return '1;
    end
    case (addr)
      REG_VERSION: begin
        access = REG_RO;
        return '1;
      end
      REG_STATUS: begin
        access = REG_RO;
        return 32'h0000_0003;
      end
      REG_IRQ_STATUS, REG_IRQ_ENABLE: return 32'h0000_003f;
      REG_KEY_CMD, REG_ERR_POP: begin
        access = REG_WO;
        return '1;
      end
      REG_KEY_STS: begin
        access = REG_RO;
        return 32'h01ff_00ff;
      end
      REG_KEY_INFO: return 32'h01ff_0031;
      REG_FWD_CTRL, REG_CG_CTRL: return 32'h0000_0001;
      REG_PORT0_ALLOW, REG_PORT1_ALLOW: return 32'h01ff_01ff;
      REG_PORT0_SHARE, REG_PORT1_SHARE: return 32'h1fff_000f;
      REG_ERR_STATUS: begin
        access = REG_RO;
        return 32'h0000_ff1f;
      end
      REG_ERR_ADDR_LO, REG_ERR_INFO, REG_ERR_ADDR_HI: begin
        access = REG_RO;
        return addr == REG_ERR_ADDR_LO ? '1 : addr == REG_ERR_ADDR_HI ? 32'h0000_00ff : 32'h800f_31ff;
      end
      REG_ECC_CE_COUNT, REG_ECC_UE_COUNT, REG_PORT0_RD_LINES, REG_PORT0_WR_LINES, REG_PORT0_ERR_LINES,
          REG_PORT0_MAC_FAIL, REG_PORT1_RD_LINES, REG_PORT1_WR_LINES, REG_PORT1_ERR_LINES, REG_PORT1_MAC_FAIL,
          REG_PORT0_RD_FWD, REG_PORT1_RD_FWD:
      return '1;
      REG_REKEY_SRC, REG_REKEY_DST: return 32'h0000_01ff;
      REG_REKEY_BASE_LO, REG_REKEY_LINES: return '1;
      REG_REKEY_BASE_HI: return 32'h0000_0003;
      REG_REKEY_SHARE: return 32'h1fff_01ff;
      REG_REKEY_HOLE_IDX: return 32'h0000_000f;
      REG_REKEY_CTRL: begin
        access = REG_WO;
        return 32'h0000_000f;
      end
      REG_REKEY_STATUS: begin
        access = REG_RO;
        return 32'h001f_0f1f;
      end
      REG_REKEY_PTR_LO, REG_REKEY_FAIL_LO, REG_REKEY_HOLE_LO, REG_REKEY_WRITTEN: begin
        access = REG_RO;
        return '1;
      end
      REG_REKEY_PTR_HI: begin
        access = REG_RO;
        return 32'h0000_0007;
      end
      REG_REKEY_FAIL_HI, REG_REKEY_HOLE_HI: begin
        access = REG_RO;
        return addr == REG_REKEY_HOLE_HI ? 32'h8000_0003 : 32'h0000_0003;
      end
      default: begin
        mapped = 0;
        return '0;
      end
    endcase
  endfunction

  // REGISTER ACCESS

  // Every mapped register read once: no PSLVERR, unnamed bits 0, write-only registers 0
  task read_map(output bit [31:0] values[logic [APB_ADDR_W-1:0]], input string what);
    for (int offset = 0; offset < (1 << APB_ADDR_W); offset += 4) begin
      logic [APB_ADDR_W-1:0] addr;
      bit mapped;
      int access;
      bit [31:0] named;
      ime_apb_txn txn;
      addr = offset[APB_ADDR_W-1:0];
      named = named_bits(addr, mapped, access);
      if (!mapped) continue;
      apb_access(0, addr, 0, 4'h0, txn);
      if (txn.slverr) tb_fail($sformatf("%s: PSLVERR on a read of %h", what, addr));
      if ((txn.rdata & ~named) != 0)
        tb_fail($sformatf("%s: register %h reads %h, unnamed bits set (named %h)", what, addr, txn.rdata, named));
      if (access == REG_WO && txn.rdata != 0)
        tb_fail($sformatf("%s: write-only register %h reads %h", what, addr, txn.rdata));
      if (addr == REG_VERSION && txn.rdata != VERSION_1_4)
        tb_fail($sformatf("%s: VERSION reads %h, expected %h", what, txn.rdata, VERSION_1_4));
      values[addr] = txn.rdata;
    end
  endtask

  task expect_refused(bit write, logic [APB_ADDR_W-1:0] addr, bit [31:0] data, bit [3:0] strb, string what);
    ime_apb_txn txn;
    apb_access(write, addr, data, strb, txn);
    if (!txn.slverr)
      tb_fail($sformatf("%s: %s of %h (PSTRB %h) returned no PSLVERR", what, write ? "write" : "read", addr, strb));
    if (!write && txn.rdata != 0) tb_fail($sformatf("%s: refused read of %h returned %h", what, addr, txn.rdata));
  endtask

  task expect_taken(logic [APB_ADDR_W-1:0] addr, bit [31:0] data, string what);
    ime_apb_txn txn;
    apb_access(1, addr, data, 4'hf, txn);
    if (txn.slverr) tb_fail($sformatf("%s: write of %h to %h returned PSLVERR", what, data, addr));
  endtask

  task expect_reads(logic [APB_ADDR_W-1:0] addr, bit [31:0] expected, string what);
    bit [31:0] value;
    fw.read_ok(addr, value);
    if (value != expected) tb_fail($sformatf("%s: register %h reads %h, expected %h", what, addr, value, expected));
  endtask

  task compare_maps(bit [31:0] first_map[logic [APB_ADDR_W-1:0]], bit [31:0] later_map[logic [APB_ADDR_W-1:0]],
                    string what);
    foreach (first_map[addr]) begin
      if (later_map[addr] != first_map[addr])
        tb_fail($sformatf("%s: register %h went from %h to %h", what, addr, first_map[addr], later_map[addr]));
    end
  endtask

  task reg_access();
    kid_t kid;
    kid_t other;
    kid_t bad;
    line_idx_t first;
    bit [31:0] first_map[logic [APB_ADDR_W-1:0]];
    bit [31:0] later_map[logic [APB_ADDR_W-1:0]];
    bit [255:0] k1;
    bit [255:0] k2;
    bit [3:0] partial[$];
    ime_req req;
    int code;
    bit error;
    bit slverr;
    ime_err_record entry;
    start();
    kid = unused_kid();
    mac_key(kid, CIPH_XTS256, 1);
    other = unused_kid();
    bad = unused_kid();
    first = page_lines(16);
    partial = '{4'h0, 4'h1, 4'h3, 4'h7, 4'he, 4'h8, 4'h5};

    // log entries with high address bits, some counts and an interrupt
    for (int i = 0; i < 3; i++) begin
      ds.forbid_line(first + i);
      read_and_wait(i % 2, first + i, bad, req);
      expect_resp(req, AXI_RESP_SLVERR);
    end
    write_and_wait(0, first + 4, kid, random_line(), req);
    fw.write_ok(REG_IRQ_ENABLE, 32'h0000_0003);
    fw.write_ok(REG_KEY_INFO, 32'(kid) << KEY_INFO_KID);
    fw.write_ok(REG_PORT1_SHARE, (32'(700) << SHARE_CAP) | 32'd6);
    read_map(first_map, "first pass");
    if (first_map[REG_ERR_ADDR_HI] == 0 || first_map[REG_ERR_STATUS][4:0] != 3)
      tb_fail($sformatf("bench error: ERR_STATUS %h ERR_ADDR_HI %h", first_map[REG_ERR_STATUS],
                        first_map[REG_ERR_ADDR_HI]));
    if (first_map[REG_KEY_INFO] != ((32'(kid) << KEY_INFO_KID) | 32'h31))
      tb_fail($sformatf("KEY_INFO reads %h for kid %0d, XTS-256 with integrity", first_map[REG_KEY_INFO], kid));

    // unaligned offsets, holes in the map, read-only registers and partial strobes
    foreach (first_map[addr]) begin
      bit mapped;
      int access;
      void'(named_bits(addr, mapped, access));
      for (int b = 1; b < 4; b++) begin
        expect_refused(0, addr + b, 0, 4'h0, "unaligned read");
        expect_refused(1, addr + b, '1, 4'hf, "unaligned write");
      end
      if (access == REG_RO) expect_refused(1, addr, '1, 4'hf, "write to a read-only register");
      else expect_refused(1, addr, '1, partial[$urandom_range(partial.size() - 1)], "write with a partial PSTRB");
    end
    for (int offset = 0; offset < (1 << APB_ADDR_W); offset += 4) begin
      bit mapped;
      int access;
      void'(named_bits(offset[APB_ADDR_W-1:0], mapped, access));
      if (mapped) continue;
      expect_refused(0, offset[APB_ADDR_W-1:0], 0, 4'h0, "read of a hole in the map");
      expect_refused(1, offset[APB_ADDR_W-1:0], $urandom, 4'hf, "write to a hole in the map");
    end
    env.wait_cycles(4);
    if (env.apb.vif.irq !== 1'b1) tb_fail("o_irq fell after refused writes");
    read_map(later_map, "after the refused accesses");
    compare_maps(first_map, later_map, "refused accesses");

    // KEY_DATA words refused by offset or strobe are not staged
    k1 = random_key(CIPH_XTS128);
    k2 = random_key(CIPH_XTS128);
    for (int w = 0; w < 12; w++) begin
      logic [APB_ADDR_W-1:0] addr;
      if (w % 8 >= 4) continue;
      addr = REG_KEY_DATA0 + 4 * w;
      if (w == 11) begin
        for (int b = 1; b < 4; b++) expect_refused(1, addr + b, k2[96+:32], 4'hf, "unaligned KEY_DATA write");
        foreach (partial[i]) expect_refused(1, addr, k2[96+:32], partial[i], "KEY_DATA write with a partial PSTRB");
      end else begin
        fw.write_ok(addr, w < 8 ? k1[32*w+:32] : k2[32*(w-8)+:32]);
      end
    end
    for (int w = 0; w < KEY_DATA_WORDS; w++) expect_reads(REG_KEY_DATA0 + 4 * w, 0, "staged KEY_DATA");
    fw.start_command(KEY_OP_PROGRAM, other, CIPH_XTS128, slverr);
    if (slverr) tb_fail("PSLVERR on KEY_CMD PROGRAM");
    fw.finish_command(other, code, error);
    if (!error || code != KEY_ERR_WORDS_MISSING)
      tb_fail($sformatf("PROGRAM without a taken KEY_DATA11: ERROR %0d CODE %0d, expected WORDS_MISSING", error, code));

    // unnamed bits are dropped from writes without PSLVERR
    fw.write_key_data(CIPH_XTS128, k1, k2);
    expect_taken(REG_KEY_CMD, fw.key_cmd_word(KEY_OP_PROGRAM, other, CIPH_XTS128) | KEY_CMD_UNNAMED,
                 "KEY_CMD with unnamed bits");
    fw.finish_command(other, code, error);
    if (error || code != 0) tb_fail($sformatf("PROGRAM with unnamed bits set ended with CODE %0d", code));
    pool_mode[other] = CIPH_XTS128;
    begin
      line_data_t data;
      data = random_line();
      write_and_wait(1, first + 5, other, data, req);
      expect_resp(req, AXI_RESP_OKAY);
      read_and_wait(0, first + 5, other, req);
      expect_data(req, 0, data);
    end
    expect_taken(REG_KEY_INFO, 32'hfe00_ffff | (32'(other) << KEY_INFO_KID), "KEY_INFO with unnamed bits");
    expect_reads(REG_KEY_INFO, 32'(other) << KEY_INFO_KID | 32'h1, "KEY_INFO of an XTS-128 key without integrity");
    expect_taken(REG_KEY_INFO, 32'hfe00_ffff | (32'(bad) << KEY_INFO_KID), "KEY_INFO with unnamed bits");
    expect_reads(REG_KEY_INFO, 32'(bad) << KEY_INFO_KID, "KEY_INFO of a key ID without a key");
    expect_taken(REG_IRQ_ENABLE, 32'hffff_ffc0, "IRQ_ENABLE with unnamed bits only");
    expect_reads(REG_IRQ_ENABLE, 0, "IRQ_ENABLE written with unnamed bits only");
    expect_taken(REG_IRQ_ENABLE, '1, "IRQ_ENABLE all ones");
    expect_reads(REG_IRQ_ENABLE, 32'h3f, "IRQ_ENABLE written with all ones");
    expect_taken(REG_IRQ_STATUS, 32'hffff_ffc0, "IRQ_STATUS with unnamed bits only");
    expect_reads(REG_IRQ_STATUS, (32'(1) << IRQ_ERR_LOG) | (32'(1) << IRQ_KEY_DONE),
                 "IRQ_STATUS written with unnamed bits only");
    expect_taken(REG_IRQ_STATUS, '1, "IRQ_STATUS all ones");
    expect_reads(REG_IRQ_STATUS, 0, "IRQ_STATUS written with all ones");
    expect_taken(REG_IRQ_ENABLE, 0, "IRQ_ENABLE");
    expect_taken(REG_PORT0_SHARE, 32'hfff0_fff0, "PORT0_SHARE with WEIGHT 0 and CAP 8191");
    expect_reads(REG_PORT0_SHARE, (32'(4096) << SHARE_CAP) | 32'd1, "PORT0_SHARE written with WEIGHT 0 and CAP 8191");
    expect_taken(REG_PORT1_SHARE, 32'he000_fff0 | (32'(100) << SHARE_CAP) | 32'd5, "PORT1_SHARE with unnamed bits");
    expect_reads(REG_PORT1_SHARE, (32'(100) << SHARE_CAP) | 32'd5, "PORT1_SHARE written with unnamed bits");
    expect_taken(REG_PORT1_SHARE, (32'(4096) << SHARE_CAP) | 32'd1, "PORT1_SHARE");
    expect_taken(REG_ECC_UE_COUNT, '1, "ECC_UE_COUNT");
    expect_taken(REG_PORT1_RD_LINES, 32'h8000_0000, "PORT1_RD_LINES");
    expect_reads(REG_PORT1_RD_LINES, 0, "PORT1_RD_LINES after a write");
    fw.ime_err_pop(entry, '1);
    if (!entry.valid) tb_fail("ERR_POP with every bit set: the error log is empty");
    expect_reads(REG_ERR_STATUS, 2, "one pop");
    drain_log();

    // PORTn_ALLOW drops unnamed bits, and its named fields act on the handshake checks
    for (int port = 0; port < NUM_PORTS; port++) begin
      logic [APB_ADDR_W-1:0] addr;
      addr = port ? REG_PORT1_ALLOW : REG_PORT0_ALLOW;
      expect_taken(addr, 32'hfe00_fe00 | (32'(other) << ALLOW_HI) | 32'(other), "PORTn_ALLOW with unnamed bits");
      expect_reads(addr, (32'(other) << ALLOW_HI) | 32'(other), "PORTn_ALLOW written with unnamed bits");
      read_and_wait(port, first + 5, other, req);
      expect_resp(req, AXI_RESP_OKAY);
      ds.forbid_line(first + 6);
      read_and_wait(port, first + 6, kid, req);
      expect_resp(req, AXI_RESP_SLVERR);
      pop_expect_request(req, ERR_KID_RANGE);
      fw.ime_port_allow(port, 0, NUM_KIDS - 1);
    end
    drain_log();
    read_map(later_map, "at the end");
  endtask

  // RESET AND SCRUB

  typedef struct {
    longint at;
    logic [APB_ADDR_W-1:0] addr;
    bit [31:0] value;
  } reg_sample_t;

  // Reads STATUS and KEY_STS in turn, back to back, for the given number of cycles
  task sample_scrub(int cycles, ref reg_sample_t samples[$]);
    ime_apb_txn batch[$];
    samples.delete();
    for (int i = 0; i < cycles / 2; i++) batch.push_back(apb_txn(0, i % 2 ? REG_KEY_STS : REG_STATUS, 0, 4'h0));
    apb_batch(batch);
    foreach (batch[i]) begin
      reg_sample_t sample;
      if (batch[i].slverr) tb_fail($sformatf("PSLVERR on a read of %h during the scrub", batch[i].addr));
      if (i > 0 && batch[i].cycle != batch[i-1].cycle + 2) tb_fail("bench error: scrub reads not back to back");
      sample.at = batch[i].cycle;
      sample.addr = batch[i].addr;
      sample.value = batch[i].rdata;
      samples.push_back(sample);
    end
  endtask

  task reset_scrub();
    reg_sample_t samples[$];
    longint release_edge;
    longint last_running;
    longint first_done;
    kid_t kid;
    kid_t second;
    bit [255:0] k1;
    bit [255:0] k2;
    bit [31:0] value;
    bit slverr;
    int code;
    bit error;
    start();

    // o_irq high going into a one-cycle reset
    kid = unused_kid();
    program_key(kid, CIPH_XTS128);
    fw.write_ok(REG_IRQ_ENABLE, 32'(1) << IRQ_KEY_DONE);
    env.wait_cycles(3);
    if (env.apb.vif.irq !== 1'b1) tb_fail("bench error: o_irq low with KEY_DONE set and enabled");
    env.apb.irq_trace.delete();
    env.apb.irq_trace_on = 1;
    release_edge = env.reset_release;
    env.reset(1);
    while (env.reset_release == release_edge) @(posedge env.ctrl.clk);
    pool.delete();
    pool_mode.delete();
    release_edge = env.reset_release;

    // STATUS 0x2 and KEY_STS 0x1 until the scrub ends, then 0x1 and 0
    sample_scrub(560, samples);
    env.apb.irq_trace_on = 0;
    last_running = -1;
    first_done = -1;
    foreach (samples[i]) begin
      bit running;
      bit [31:0] done_value;
      running = samples[i].addr == REG_STATUS ? samples[i].value == 32'h2 : samples[i].value == 32'h1;
      done_value = samples[i].addr == REG_STATUS ? 32'h1 : 32'h0;
      if (!running && samples[i].value != done_value)
        tb_fail($sformatf("%s reads %h at cycle %0d after the reset", samples[i].addr == REG_STATUS ? "STATUS" :
                          "KEY_STS", samples[i].value, samples[i].at - release_edge));
      if (running && first_done >= 0)
        tb_fail($sformatf("%s reads %h at cycle %0d after the reset, after the scrub was seen to end at cycle %0d",
                          samples[i].addr == REG_STATUS ? "STATUS" : "KEY_STS", samples[i].value,
                          samples[i].at - release_edge, first_done - release_edge));
      if (running) last_running = samples[i].at;
      else if (first_done < 0) first_done = samples[i].at;
    end
    if (samples[0].at - release_edge > 4 || last_running < 0 || first_done < 0 || samples[$].at - first_done < 10)
      tb_fail($sformatf("bench error: first scrub read %0d cycles after the reset", samples[0].at - release_edge));
    $display("FIGURE scrub_last_running_read_cycle %0d", last_running - release_edge);
    $display("FIGURE scrub_first_done_read_cycle %0d", first_done - release_edge);
    if (last_running - release_edge > 512 || first_done - release_edge < 512)
      tb_fail($sformatf("scrub seen running %0d and ended %0d cycles after the reset, expected 512", last_running -
                        release_edge, first_done - release_edge));

    // o_irq is low from the first cycle after the reset
    for (longint e = release_edge; e < release_edge + 8; e++) begin
      if (!env.apb.irq_trace.exists(e) || env.apb.irq_trace[e] !== 1'b0)
        tb_fail($sformatf("o_irq is not low %0d cycles after the reset", e - release_edge));
    end
    if (!env.apb.irq_trace.exists(release_edge - 1) || env.apb.irq_trace[release_edge - 1] !== 1'b1)
      tb_fail("bench error: o_irq was not high in the reset cycle");

    // during the scrub: KEY_DATA taken, one KEY_CMD taken, then both refused
    env.reset(16);
    while (env.reset_release == release_edge) @(posedge env.ctrl.clk);
    release_edge = env.reset_release;
    kid = unused_kid();
    do second = unused_kid(); while (second == kid);
    k1 = random_key(CIPH_XTS256);
    k2 = random_key(CIPH_XTS256);
    for (int w = 0; w < KEY_DATA_WORDS; w++) begin
      fw.apb.write(REG_KEY_DATA0 + 4 * w, w < 8 ? k1[32*w+:32] : k2[32*(w-8)+:32], slverr);
      if (slverr) tb_fail($sformatf("KEY_DATA%0d write during the scrub returned PSLVERR", w));
    end
    fw.start_command(KEY_OP_PROGRAM, kid, CIPH_XTS256, slverr);
    if (slverr) tb_fail("KEY_CMD PROGRAM during the scrub returned PSLVERR");
    fw.read_ok(REG_KEY_STS, value);
    if (value != ((32'(kid) << KEY_CMD_KID) | 32'h1))
      tb_fail($sformatf("KEY_STS reads %h after a command was taken during the scrub", value));
    for (int w = 0; w < KEY_DATA_WORDS; w += 3) begin
      fw.apb.write(REG_KEY_DATA0 + 4 * w, $urandom, slverr);
      if (!slverr) tb_fail($sformatf("KEY_DATA%0d write after the scrub's command was taken returned no PSLVERR", w));
    end
    fw.start_command(KEY_OP_RANDOM, second, CIPH_XTS128, slverr);
    if (!slverr) tb_fail("a second KEY_CMD during the scrub returned no PSLVERR");
    fw.start_command(KEY_OP_ZEROIZE, kid, CIPH_BYPASS, slverr);
    if (!slverr) tb_fail("a ZEROIZE over the scrub's PROGRAM returned no PSLVERR");
    fw.read_ok(REG_STATUS, value);
    if (value != 32'h2)
      tb_fail($sformatf("STATUS reads %h %0d cycles after the reset, the scrub's accesses were not all in it", value,
                        cycle - release_edge));

    // the command starts after the scrub, and its key works
    fw.finish_command(kid, code, error);
    if (error || code != 0) tb_fail($sformatf("PROGRAM taken during the scrub ended with CODE %0d", code));
    fw.read_ok(REG_STATUS, value);
    if (value != 32'h1) tb_fail($sformatf("STATUS reads %h after the command ended", value));
    pool_mode[kid] = CIPH_XTS256;
    begin
      line_idx_t first;
      line_data_t plain[$];
      first = page_lines(8);
      write_batch(first, 8, kid, plain);
      check_batch(first, plain, kid);
    end
    fw.apb.write(REG_KEY_DATA0, $urandom, slverr);
    if (slverr) tb_fail("KEY_DATA write after the command ended returned PSLVERR");
  endtask

  // INTERRUPT TIMING

  // An IRQ_ENABLE or IRQ_STATUS write in access phase A changes o_irq at A + 2
  task irq_write_edge(logic [APB_ADDR_W-1:0] addr, bit [31:0] data, bit old_level, bit new_level, string what);
    ime_apb_txn txn;
    longint access;
    apb_access(1, addr, data, 4'hf, txn);
    if (txn.slverr) tb_fail($sformatf("%s: PSLVERR", what));
    access = txn.cycle;
    env.wait_cycles(4);
    for (longint e = access; e <= access + 3; e++) begin
      bit expected;
      expected = (e <= access + 1) ? old_level : new_level;
      if (!env.apb.irq_trace.exists(e) || env.apb.irq_trace[e] !== expected)
        tb_fail($sformatf("%s: o_irq %b at %0d cycles after the access phase, expected %b", what,
                          env.apb.irq_trace[e], e - access, expected));
    end
  endtask

  // One command with KEY_DONE enabled, KEY_STS polled back to back from the given phase
  task key_done_edge(key_op_e op, kid_t kid, cipher_e mode, bit refuse, int phase, ref int bracketed);
    ime_apb_txn txn;
    ime_apb_txn command;
    ime_apb_txn batch[$];
    longint command_edge;
    longint busy_edge;
    longint done_edge;
    longint rise;
    bit [255:0] k1;
    bit [255:0] k2;
    if (op == KEY_OP_PROGRAM) begin
      k1 = random_key(mode);
      k2 = refuse ? k1 : random_key(mode);
      fw.write_key_data(mode, k1, k2);
    end
    fw.write_ok(REG_IRQ_STATUS, 32'h1f);
    env.wait_cycles(3);
    if (env.apb.vif.irq !== 1'b0) tb_fail("o_irq high after IRQ_STATUS was cleared");

    // phase 0 queues the reads with the KEY_CMD write, phase 1 after it, which shifts them by a cycle
    batch.delete();
    command = apb_txn(1, REG_KEY_CMD, fw.key_cmd_word(op, kid, mode));
    if (phase) fw.apb.run(command);
    else batch.push_back(command);
    for (int i = 0; i < 32; i++) batch.push_back(apb_txn(0, REG_KEY_STS, 0, 4'h0));
    apb_batch(batch);
    if (command.slverr) tb_fail($sformatf("PSLVERR on KEY_CMD %s", op.name()));
    command_edge = command.cycle;
    busy_edge = command_edge;
    done_edge = -1;
    forever begin
      foreach (batch[i]) begin
        if (batch[i] == command || done_edge >= 0) continue;
        if (batch[i].rdata[KEY_STS_BUSY]) busy_edge = batch[i].cycle;
        else if (batch[i].rdata[2]) done_edge = batch[i].cycle;
        else tb_fail($sformatf("KEY_STS %h: neither BUSY nor DONE", batch[i].rdata));
      end
      if (done_edge >= 0) break;
      if (cycle - command_edge > fw.poll_limit) tb_fail("key command never ended");
      batch.delete();
      apb_access(0, REG_KEY_STS, 0, 4'h0, txn);
      batch.push_back(txn);
    end
    if (!refuse) pool_mode[kid] = (op == KEY_OP_ZEROIZE) ? CIPH_BYPASS : mode;
    if (op == KEY_OP_ZEROIZE) pool_mode.delete(kid);
    env.wait_cycles(6);
    rise = -1;
    for (longint e = command_edge; e <= cycle && rise < 0; e++) if (env.apb.irq_trace[e]) rise = e;

    // KEY_DONE rises in the cycle after the first BUSY 0 DONE 1 read cycle, o_irq one cycle later
    if (rise < 0) tb_fail($sformatf("%s kid %0d: o_irq never rose with KEY_DONE enabled", op.name(), kid));
    tb_info($sformatf("%s kid %0d: KEY_STS BUSY at %0d, done at %0d, o_irq rose at %0d after the KEY_CMD access",
                      op.name(), kid, busy_edge - command_edge, done_edge - command_edge, rise - command_edge));
    if (rise > done_edge + 2 || rise < busy_edge + 3)
      tb_fail($sformatf({"%s kid %0d: KEY_STS read BUSY at cycle %0d and DONE at %0d, so o_irq must rise in ",
                         "cycles %0d to %0d, it rose at %0d"}, op.name(), kid, busy_edge - command_edge,
                        done_edge - command_edge, busy_edge + 3 - command_edge, done_edge + 2 - command_edge,
                        rise - command_edge));
    if (busy_edge == done_edge - 2) bracketed++;
  endtask

  task irq_timing();
    kid_t kid;
    int bracketed;
    start();
    env.apb.irq_trace_on = 1;
    kid = unused_kid();
    program_key(kid, CIPH_XTS128);

    // enable and status writes, KEY_DONE pending
    irq_write_edge(REG_IRQ_ENABLE, 32'(1) << IRQ_ECC_UE, 0, 0, "enable of a clear bit");
    irq_write_edge(REG_IRQ_ENABLE, 32'(1) << IRQ_KEY_DONE, 0, 1, "enable of KEY_DONE");
    irq_write_edge(REG_IRQ_STATUS, 32'(1) << IRQ_ERR_LOG, 1, 1, "clear of another bit");
    irq_write_edge(REG_IRQ_ENABLE, 32'h1d, 1, 0, "disable of KEY_DONE");
    irq_write_edge(REG_IRQ_ENABLE, 32'h1f, 0, 1, "enable of every bit");
    irq_write_edge(REG_IRQ_STATUS, 32'(1) << IRQ_KEY_DONE, 1, 0, "clear of KEY_DONE");
    for (int i = 0; i < 4; i++) begin
      program_key(kid, CIPH_XTS256);
      irq_write_edge(REG_IRQ_STATUS, 32'h1f, 1, 0, "clear of KEY_DONE with every bit enabled");
      env.wait_cycles($urandom_range(5));
    end

    // KEY_DONE against KEY_STS, each command polled from both phases
    fw.write_ok(REG_IRQ_ENABLE, 32'(1) << IRQ_KEY_DONE);
    bracketed = 0;
    for (int i = 0; i < 12; i++) begin
      case (i / 2 % 4)
        0: key_done_edge(KEY_OP_PROGRAM, kid, i % 4 ? CIPH_XTS256 : CIPH_XTS128, 0, i % 2, bracketed);
        1: key_done_edge(KEY_OP_PROGRAM, kid, CIPH_XTS128, 1, i % 2, bracketed);
        2: key_done_edge(KEY_OP_RANDOM, kid, CIPH_XTS256, 0, i % 2, bracketed);
        default: key_done_edge(KEY_OP_ZEROIZE, kid, CIPH_BYPASS, 0, i % 2, bracketed);
      endcase
    end
    $display("FIGURE irq_key_done_bracketed_commands %0d", bracketed);
    if (bracketed < 6) tb_fail($sformatf("only %0d of 12 commands had a BUSY read two cycles before DONE", bracketed));
    env.apb.irq_trace_on = 0;
    fw.write_ok(REG_IRQ_STATUS, 32'h1f);
    fw.write_ok(REG_IRQ_ENABLE, 0);
  endtask

  // FULL ERROR LOG

  // ERR_INFO and ERR_ADDR_LO of the head, without a pop
  task expect_head(ime_err_record expected, string what);
    bit [31:0] info;
    bit [31:0] addr_lo;
    fw.read_ok(REG_ERR_INFO, info);
    fw.read_ok(REG_ERR_ADDR_LO, addr_lo);
    if (!info[ERR_INFO_VALID] || info[KID_W-1:0] != expected.kid || addr_lo != expected.addr[31:0] ||
        info[ERR_INFO_CAUSE+:4] != expected.cause)
      tb_fail($sformatf("%s: head ERR_INFO %h ERR_ADDR_LO %h, expected %s", what, info, addr_lo,
                        expected.describe()));
  endtask

  task err_log_full_pop();
    kid_t bad;
    line_idx_t next;
    ime_err_record expected[$];
    ime_err_record entry;
    ime_req req;
    bit [31:0] status;
    bit [31:0] irq;
    int overflow;
    int cases[3];  // entry before the pop, in its cycle, after it
    start();
    bad = unused_kid();
    next = page_lines(64);
    up[1].set_timing(0, 100);
    fw.write_ok(REG_IRQ_ENABLE, (32'(1) << IRQ_ERR_LOG) | (32'(1) << IRQ_ERR_OVF));
    env.apb.irq_trace_on = 1;
    overflow = 0;
    cases = '{0, 0, 0};

    for (int trial = 0; trial < 48 && (cases[1] < 3 || cases[0] == 0 || cases[2] == 0); trial++) begin
      ime_apb_txn txn;
      longint rise;
      bit kept;

      // the log full, the interrupt low
      while (expected.size() < ERR_LOG_DEPTH) begin
        ds.forbid_line(next);
        read_and_wait(1, next, bad, req);
        expect_resp(req, AXI_RESP_SLVERR);
        entry = new(addr_of(next), bad, 1, 0, ERR_KID_INVALID);
        expected.push_back(entry);
        next++;
      end
      fw.write_ok(REG_IRQ_STATUS, 32'h1f);
      env.wait_cycles(3);
      fw.read_ok(REG_ERR_STATUS, status);
      if (status != (ERR_LOG_DEPTH | (overflow << ERR_STATUS_OVERFLOW)))
        tb_fail($sformatf("trial %0d: ERR_STATUS %h before the pop, expected %0d entries and %0d lost", trial, status,
                          ERR_LOG_DEPTH, overflow));

      // a new failure and a pop at a sweeping distance from it
      ds.forbid_line(next);
      fork
        begin
          env.wait_cycles(trial % 8);
          apb_access(1, REG_ERR_POP, 0, 4'hf, txn);
        end
        req = up[1].read(addr_of(next), 0, bad);
      join
      if (txn.slverr) tb_fail("PSLVERR on ERR_POP");
      sb.err_entry(expected[0]);
      env.wait_req(req);
      expect_resp(req, AXI_RESP_SLVERR);
      env.wait_cycles(8);
      rise = -1;
      for (longint e = req.hs_cycle; e <= cycle && rise < 0; e++) if (env.apb.irq_trace[e]) rise = e;
      if (rise < 0) tb_fail($sformatf("trial %0d: neither ERR_LOG nor ERR_OVF was set by a failed read", trial));
      fw.read_ok(REG_IRQ_STATUS, irq);
      fw.read_ok(REG_ERR_STATUS, status);
      kept = irq[IRQ_ERR_LOG];
      if (irq[IRQ_ERR_LOG] == irq[IRQ_ERR_OVF])
        tb_fail($sformatf("trial %0d: IRQ_STATUS %h, exactly one of ERR_LOG and ERR_OVF expected", trial, irq));

      // the entry is in the log, or counted lost, from rise - 1, and the pop acts from the access phase + 1
      tb_info($sformatf("trial %0d: ERR_POP access %0d cycles after the handshake, the entry %s from %0d", trial,
                        txn.cycle - req.hs_cycle, kept ? "kept" : "lost", rise - 1 - req.hs_cycle));
      expected.pop_front();
      if (rise - 1 <= txn.cycle) begin
        cases[0]++;
        if (kept) tb_fail($sformatf("trial %0d: an entry that came before the pop into a full log was kept", trial));
        overflow++;
      end else begin
        cases[(rise - 1 == txn.cycle + 1) ? 1 : 2]++;
        if (!kept)
          tb_fail($sformatf("trial %0d: an entry %0s the pop's cycle was lost (ERR_STATUS %h)", trial,
                            (rise - 1 == txn.cycle + 1) ? "in" : "after", status));
        entry = new(addr_of(next), bad, 1, 0, ERR_KID_INVALID);
        expected.push_back(entry);
      end
      next++;
      if (status != (expected.size() | (overflow << ERR_STATUS_OVERFLOW)))
        tb_fail($sformatf("trial %0d: ERR_STATUS %h, expected %0d entries and %0d lost", trial, status,
                          expected.size(), overflow));
      expect_head(expected[0], $sformatf("trial %0d", trial));
    end
    env.apb.irq_trace_on = 0;
    $display("FIGURE err_log_pop_trials_entry_before_after %0d %0d", cases[0], cases[2]);
    $display("FIGURE err_log_pop_trials_same_cycle %0d", cases[1]);
    if (cases[1] < 3 || cases[0] == 0 || cases[2] == 0)
      tb_fail($sformatf("the sweep put %0d entries before, %0d in and %0d after the pop's cycle", cases[0], cases[1],
                        cases[2]));

    // nothing lost, oldest first, each new entry last
    foreach (expected[i])
      pop_expect(expected[i].addr, expected[i].kid, expected[i].port, expected[i].write, expected[i].cause);
    fw.read_ok(REG_ERR_STATUS, status);
    if (status != (overflow << ERR_STATUS_OVERFLOW))
      tb_fail($sformatf("ERR_STATUS %h after the log was drained, %0d lost", status, overflow));
    fw.write_ok(REG_IRQ_STATUS, 32'h1f);
    fw.write_ok(REG_IRQ_ENABLE, 0);
    up[1].set_timing(20, 80);
  endtask

  // PORTn_ALLOW TIMING

  bit allow_feeding;
  line_idx_t allow_next;
  ime_req allow_sent[$];
  int allow_seen[2][4];  // handshakes per channel at the closing access phase, after it, at the opening one, after it

  // Back-to-back one-line reads and writes of one key ID on fresh lines
  task allow_feed(int port, kid_t kid);
    while (allow_feeding) begin
      while (up[port].ar_queue.size() < 4) begin
        allow_sent.push_back(up[port].read(addr_of(allow_next), 0, kid));
        allow_next++;
      end
      while (up[port].aw_queue.size() < 4) begin
        allow_sent.push_back(up[port].write_line(addr_of(allow_next), kid, random_line()));
        allow_next++;
      end
      @(posedge env.ctrl.clk);
    end
  endtask

  // Two ALLOW writes back to back, the first shutting the key ID out and the second letting it in. A handshake
  // in cycles first + 1 to second fails, one in the access phase of the first or after the second passes.
  task allow_window(int port, kid_t kid, bit [31:0] closed);
    ime_apb_txn pair[$];
    longint shut;
    longint opened;
    ime_err_record failures[$];
    logic [APB_ADDR_W-1:0] addr;
    addr = port ? REG_PORT1_ALLOW : REG_PORT0_ALLOW;
    allow_sent.delete();
    allow_feeding = 1;
    fork
      allow_feed(port, kid);
    join_none
    env.wait_cycles($urandom_range(40, 20));
    pair = '{apb_txn(1, addr, closed), apb_txn(1, addr, 32'(NUM_KIDS - 1) << ALLOW_HI)};
    apb_batch(pair);
    if (pair[0].slverr || pair[1].slverr) tb_fail("PSLVERR on a PORTn_ALLOW write");
    shut = pair[0].cycle;
    opened = pair[1].cycle;
    if (opened != shut + 2) tb_fail("bench error: the two ALLOW writes were not back to back");
    env.wait_cycles(20);
    allow_feeding = 0;
    env.wait_cycles(2);
    wait_all(allow_sent);
    foreach (allow_sent[i]) begin
      ime_req req;
      bit fail;
      longint at;
      req = allow_sent[i];
      at = req.hs_cycle;
      fail = at > shut && at <= opened;
      expect_resp(req, fail ? AXI_RESP_SLVERR : AXI_RESP_OKAY);
      if (at == shut) allow_seen[req.write][0]++;
      if (at == shut + 1) allow_seen[req.write][1]++;
      if (at == opened) allow_seen[req.write][2]++;
      if (at == opened + 1) allow_seen[req.write][3]++;
      if (fail) begin
        ime_err_record entry;
        entry = new(addr_of(line_of(req.addr)), kid, port, req.write, ERR_KID_RANGE);
        failures.push_back(entry);
      end
    end
    pop_expect_set(failures);
  endtask

  task allow_timing();
    kid_t kid;
    line_idx_t next;
    start();
    do kid = kid_t'($urandom_range(NUM_KIDS - 3, 2)); while (pool_mode.exists(kid));
    program_key(kid, CIPH_XTS256);
    pool.push_back(kid);
    program_pool(1);
    allow_next = fresh_lines(20000);
    foreach (up[p]) begin
      up[p].set_timing(0, 90);
      up[p].w_early_rate = 0;
    end

    for (int port = 0; port < NUM_PORTS; port++) begin
      int round;
      bit covered;
      allow_seen = '{'{0, 0, 0, 0}, '{0, 0, 0, 0}};
      round = 0;
      do begin
        bit [31:0] closed;
        case (round % 3)
          0: closed = (32'(NUM_KIDS - 1) << ALLOW_HI) | 32'(kid + 1);
          1: closed = (32'(kid - 1) << ALLOW_HI);
          default: closed = (32'($urandom_range(kid - 1)) << ALLOW_HI) | 32'($urandom_range(NUM_KIDS - 1, kid));
        endcase
        allow_window(port, kid, closed);
        covered = 1;
        foreach (allow_seen[w, c]) if (allow_seen[w][c] == 0) covered = 0;
        round++;
      end while (!covered && round < 12);
      tb_info($sformatf({"port %0d after %0d rounds: reads handshaken at the edges %0d %0d %0d %0d, ",
                         "writes %0d %0d %0d %0d"},
                        port, round, allow_seen[0][0], allow_seen[0][1], allow_seen[0][2], allow_seen[0][3],
                        allow_seen[1][0], allow_seen[1][1], allow_seen[1][2], allow_seen[1][3]));
      if (!covered) tb_fail($sformatf("port %0d: no handshake in some cycle around the ALLOW writes", port));
    end
    foreach (up[p]) up[p].set_timing(20, 80);
    next = allow_next;

    // an empty range takes no key ID, key ID 0 and key IDs without a key included
    for (int port = 0; port < NUM_PORTS; port++) begin
      kid_t kids[$];
      kid_t low;
      kid_t high;
      ime_req req;
      low = kid_t'($urandom_range(NUM_KIDS - 1, 1));
      high = kid_t'($urandom_range(low - 1));
      kids = '{0, kid, pool[1], low, high, kid_t'(NUM_KIDS - 1), unused_kid()};
      for (int range = 0; range < 2; range++) begin
        if (range) fw.ime_port_allow(port, low, high);
        else fw.ime_port_allow(port, 1, 0);
        foreach (kids[k]) begin
          ds.forbid_line(next);
          if (k % 2) write_and_wait(port, next, kids[k], random_line(), req);
          else read_and_wait(port, next, kids[k], req);
          expect_resp(req, AXI_RESP_SLVERR);
          pop_expect_request(req, ERR_KID_RANGE);
          next++;
        end
      end
      fw.ime_port_allow(port, 0, NUM_KIDS - 1);
    end
  endtask

  // BURST TYPES AND COHERENT PARTIAL WRITES

  task burst_types();
    kid_t kid;
    kid_t bad;
    kid_t outside;
    kid_t gone[2];  // XTS-128, XTS-256
    line_idx_t first;
    line_data_t data[$];
    line_mask_t masks[$];
    ime_req req;
    bit [AXI_BURST_W-1:0] bursts[$];
    int code;
    start();
    do kid = kid_t'($urandom_range(299, 1)); while (pool_mode.exists(kid));
    program_key(kid, CIPH_XTS128);
    do outside = kid_t'($urandom_range(NUM_KIDS - 1, 300)); while (pool_mode.exists(outside));
    program_key(outside, CIPH_XTS256);
    do bad = unused_kid(); while (bad >= outside);
    first = page_lines(64);
    bursts = '{AXI_BURST_FIXED, AXI_BURST_WRAP, 2'd3, AXI_BURST_INCR};

    // the coherent port serves a one-beat request of every burst type as a line
    for (int i = 0; i < 24; i++) begin
      kid_t chosen;
      line_data_t value;
      line_idx_t line;
      chosen = i % 3 == 2 ? kid_t'(0) : i % 3 ? outside : kid;
      line = first + i;
      full_masks(1, data, masks);
      value = data[0];
      req = up[PORT_COH].write(addr_of(line), 0, chosen, data, masks, -1, 6, bursts[i%4]);
      env.wait_req(req);
      expect_resp(req, AXI_RESP_OKAY);
      req = up[PORT_COH].read(addr_of(line), 0, chosen, -1, 6, bursts[(i+1)%4]);
      env.wait_req(req);
      expect_data(req, 0, value);
    end

    // many in flight with backpressure
    begin
      ime_req reqs[$];
      line_data_t plain[$];
      for (int i = 0; i < 32; i++) begin
        full_masks(1, data, masks);
        plain.push_back(data[0]);
        reqs.push_back(up[PORT_COH].write(addr_of(first + 24 + i), 0, kid, data, masks, -1, 6,
                                          bursts[$urandom_range(3)]));
      end
      wait_all(reqs);
      foreach (reqs[i]) expect_resp(reqs[i], AXI_RESP_OKAY);
      reqs.delete();
      for (int i = 0; i < 32; i++)
        reqs.push_back(up[PORT_COH].read(addr_of(first + 24 + i), 0, kid, -1, 6, bursts[$urandom_range(3)]));
      wait_all(reqs);
      foreach (reqs[i]) expect_data(reqs[i], 0, plain[i]);
    end

    // the I/O port refuses AxBURST 3 and a one-beat FIXED burst
    first = page_lines(64);
    for (int i = 0; i < 16; i++) ds.forbid_line(first + i);
    expect_unsupported(up[PORT_IO].read(addr_of(first), 0, kid, -1, 6, 3));
    expect_unsupported(up[PORT_IO].read(addr_of(first + 1), 3, kid, -1, 6, 3));
    expect_unsupported(up[PORT_IO].read(addr_of(first + 5) + 4, 7, kid, -1, 2, 3));
    expect_unsupported(up[PORT_IO].read(addr_of(first + 6), 0, 0, -1, 6, 3));
    expect_unsupported(up[PORT_IO].read(addr_of(first + 7), 0, kid, -1, 6, AXI_BURST_FIXED));
    full_masks(1, data, masks);
    expect_unsupported(up[PORT_IO].write(addr_of(first + 8), 0, kid, data, masks, -1, 6, 3));
    expect_unsupported(up[PORT_IO].write(addr_of(first + 8), 0, bad, data, masks, -1, 6, 3));
    expect_unsupported(up[PORT_IO].write(addr_of(first + 9), 0, kid, data, masks, -1, 6, AXI_BURST_FIXED));
    full_masks(2, data, masks);
    masks[1] = {32'h0, 32'hffff_ffff};
    expect_unsupported(up[PORT_IO].write(addr_of(first + 10), 1, kid, data, masks, -1, 6, 3));

    // a coherent partial write fails its key ID check first
    fw.ime_port_allow(PORT_COH, 0, outside - 1);
    for (int i = 0; i < 12; i++) begin
      kid_t chosen;
      err_cause_e cause;
      line_idx_t line;
      line = first + 16 + i;
      ds.forbid_line(line);
      full_masks(1, data, masks);
      case (i % 4)
        0: masks[0] = line_mask_t'({$urandom, $urandom}) & ~line_mask_t'(1);
        1: masks[0] = '0;
        2: masks[0] = {32'h0, 32'hffff_ffff};
        default: masks[0] = ~(line_mask_t'(1) << $urandom_range(63));
      endcase
      case (i % 3)
        0: begin
          chosen = bad;
          cause = ERR_KID_INVALID;
        end
        1: begin
          chosen = outside;
          cause = ERR_KID_RANGE;
        end
        default: begin
          chosen = unused_kid();
          if (chosen < outside) chosen = kid_t'(NUM_KIDS - 1);
          cause = ERR_KID_RANGE;
        end
      endcase
      req = up[PORT_COH].write(addr_of(line), 0, chosen, data, masks, -1, 6, bursts[i%4]);
      expect_handshake_failure(req, cause);
    end

    // UNSUPPORTED still comes first for a static rule, and for a partial strobe of a good key ID
    full_masks(1, data, masks);
    masks[0] = {32'h0, 32'hffff_ffff};
    ds.forbid_line(first + 30);
    expect_unsupported(up[PORT_COH].write(addr_of(first + 30) + 16, 0, bad, data, masks));
    ds.forbid_line(first + 31);
    expect_unsupported(up[PORT_COH].write(addr_of(first + 31), 0, kid, data, masks));
    ds.forbid_line(first + 32);
    expect_unsupported(up[PORT_COH].write(addr_of(first + 32), 0, 0, data, masks, -1, 6, 3));

    // zeroized XTS-128 and XTS-256 key IDs inside ALLOW give KID_INVALID
    foreach (gone[g]) begin
      do gone[g] = unused_kid(); while (gone[g] >= outside || gone[g] == bad);
      program_key(gone[g], g ? CIPH_XTS256 : CIPH_XTS128);
      fw.ime_key_zeroize(gone[g], code);
      if (code != 0) tb_fail($sformatf("ime_key_zeroize kid %0d returned code %0d", gone[g], code));
    end
    for (int i = 0; i < 16; i++) begin
      kid_t chosen;
      err_cause_e cause;
      line_idx_t line;

      // kid 0 and the XTS-128 kid fall below ALLOW in the second half
      if (i == 8) fw.ime_port_allow(PORT_COH, kid + 1, NUM_KIDS - 1);
      if (i < 8) begin
        chosen = gone[i%2];
        cause = ERR_KID_INVALID;
      end else begin
        chosen = i % 2 ? kid : kid_t'(0);
        cause = ERR_KID_RANGE;
      end

      line = first + 40 + i;
      ds.forbid_line(line);
      full_masks(1, data, masks);
      case ((i / 2) % 4)
        0: masks[0] = {32'h0, 32'hffff_ffff};
        1: masks[0] = {32'hffff_ffff, 32'h0};
        2: masks[0] = line_mask_t'(1) << $urandom_range(63);
        default: masks[0] = ~(line_mask_t'(1) << $urandom_range(63));
      endcase
      req = up[PORT_COH].write(addr_of(line), 0, chosen, data, masks, -1, 6, bursts[(i+i/2)%4]);
      expect_handshake_failure(req, cause);
    end

    fw.ime_port_allow(PORT_COH, 0, NUM_KIDS - 1);
    ds.forbidden.delete();
  endtask
