  // ECC, ERROR LOG, COUNTERS AND PORT CAP

  task run_csr(string name, output bit found);
    found = 1;
    case (name)
      "ecc_correctable": ecc_correctable();
      "ecc_uncorrectable": ecc_uncorrectable();
      "err_log_overflow": err_log_overflow();
      "port_cap": port_cap();
      "port_counters": port_counters();
      default: found = 0;
    endcase
  endtask

  localparam int SHARE_RESET = 32'h1000_0001;  // WEIGHT 1, CAP 4096

  // REGISTER CHECKS

  function string register_name(logic [APB_ADDR_W-1:0] addr);
    case (addr)
      REG_STATUS: return "STATUS";
      REG_IRQ_STATUS: return "IRQ_STATUS";
      REG_IRQ_ENABLE: return "IRQ_ENABLE";
      REG_ERR_STATUS: return "ERR_STATUS";
      REG_ECC_CE_COUNT: return "ECC_CE_COUNT";
      REG_ECC_UE_COUNT: return "ECC_UE_COUNT";
      REG_PORT0_RD_LINES: return "PORT0_RD_LINES";
      REG_PORT0_WR_LINES: return "PORT0_WR_LINES";
      REG_PORT0_ERR_LINES: return "PORT0_ERR_LINES";
      REG_PORT1_RD_LINES: return "PORT1_RD_LINES";
      REG_PORT1_WR_LINES: return "PORT1_WR_LINES";
      REG_PORT1_ERR_LINES: return "PORT1_ERR_LINES";
      REG_PORT0_MAC_FAIL: return "PORT0_MAC_FAIL";
      REG_PORT1_MAC_FAIL: return "PORT1_MAC_FAIL";
      REG_KEY_INFO: return "KEY_INFO";
      REG_PORT0_SHARE: return "PORT0_SHARE";
      default: return $sformatf("register %h", addr);
    endcase
  endfunction

  // Every predicted register against a read, and o_irq against the prediction. Bits the model
  // cannot pin down are named with the reason and left out.
  task compare_registers();
    logic [APB_ADDR_W-1:0] registers[$];
    bit [31:0] seen[$];
    bit [31:0] value;
    bit [31:0] known;
    int expected;
    int level;
    registers = {REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_ERR_STATUS, REG_ECC_CE_COUNT, REG_ECC_UE_COUNT,
                 REG_PORT0_RD_LINES, REG_PORT0_WR_LINES, REG_PORT0_ERR_LINES, REG_PORT1_RD_LINES,
                 REG_PORT1_WR_LINES, REG_PORT1_ERR_LINES, REG_PORT0_MAC_FAIL, REG_PORT1_MAC_FAIL};
    foreach (registers[i]) begin
      fw.read_ok(registers[i], value);
      known = count_expect(int'(registers[i]), expected);
      if ((value & known) != (32'(expected) & known))
        tb_fail($sformatf("%s reads %h, the model expects %h (bits %h known)", register_name(registers[i]), value,
                          expected, known));
      if (known != '1)
        tb_info($sformatf("%s compared on bits %h only: %s", register_name(registers[i]), known,
                          count_reason(int'(registers[i]))));
      seen.push_back(value);
    end

    level = count_irq_expect();
    if (env.apb.vif.irq !== |(seen[1][IRQ_W-1:0] & seen[2][IRQ_W-1:0]))
      tb_fail($sformatf("o_irq is %b with IRQ_STATUS %h and IRQ_ENABLE %h", env.apb.vif.irq, seen[1], seen[2]));
    if (level >= 0 && env.apb.vif.irq !== level[0])
      tb_fail($sformatf("o_irq is %b, the model expects %0d", env.apb.vif.irq, level));
  endtask

  // Read a register, compare it with the value the test worked out and with the model.
  task expect_register(logic [APB_ADDR_W-1:0] addr, bit [31:0] expected, string what);
    bit [31:0] value;
    bit [31:0] known;
    int predicted;
    fw.read_ok(addr, value);
    if (value != expected)
      tb_fail($sformatf("%s: %s reads %h, expected %h", what, register_name(addr), value, expected));
    known = count_expect(int'(addr), predicted);
    if ((32'(predicted) & known) != (expected & known))
      tb_fail($sformatf("%s: the counter model predicts %s %h (bits %h), the test %h", what, register_name(addr),
                        predicted, known, expected));
  endtask

  task expect_irq(bit level, string what);
    env.wait_cycles(3);
    if (env.apb.vif.irq !== level) tb_fail($sformatf("%s: o_irq is %b, expected %b", what, env.apb.vif.irq, level));
  endtask

  task clear_counters();
    foreach (up[p]) begin
      logic [APB_ADDR_W-1:0] base;
      base = p ? REG_PORT1_RD_LINES : REG_PORT0_RD_LINES;
      for (int c = 0; c < 3; c++) fw.write_ok(base + 4 * c, $urandom);
    end
    fw.write_ok(REG_ECC_CE_COUNT, 0);
    fw.write_ok(REG_ECC_UE_COUNT, 32'hffff_ffff);
    fw.write_ok(REG_IRQ_STATUS, 32'h1f);
  endtask

  // RESET UNDER TRAFFIC

  // Resets the engine with background traffic running, presents requests from the first cycle after
  // the reset, and checks that they are taken when the scrub ends and that every register is back.
  task reset_under_traffic(line_idx_t lines[$]);
    ime_req early[$];
    bit [31:0] status;
    longint last_closed;
    longint first_open;
    background(lines);
    env.wait_cycles($urandom_range(1200, 200));
    foreach (up[p]) up[p].set_timing(0, 100);
    stop_background = 1;
    env.reset($urandom_range(30, 2));
    while (background_running) @(posedge env.ctrl.clk);
    stop_background = 0;
    pool.delete();
    pool_mode.delete();

    // presented from the first cycle after the reset
    early.push_back(up[0].read(addr_of(lines[0]), 0, 0));
    early.push_back(up[1].write_line(addr_of(lines[1]), 0, random_line()));
    early.push_back(up[0].write_line(addr_of(lines[2]), 0, random_line()));
    early.push_back(up[1].read(addr_of(lines[3]), 0, 0));
    // The reset sets FWD_CTRL.ENABLE again, and the ports stay closed until the scrub ends, so a run
    // with forwarding off clears it here ahead of the first admission.
    if (fwd_off) forwarding_off();
    last_closed = -1;
    first_open = -1;
    do begin
      fw.read_ok(REG_STATUS, status);
      if (status[STATUS_SCRUB_DONE]) first_open = cycle;
      else last_closed = cycle;
    end while (first_open < 0);
    foreach (early[i]) begin
      env.wait_req(early[i]);
      expect_resp(early[i], AXI_RESP_OKAY);
      if (early[i].hs_cycle <= last_closed || early[i].hs_cycle > first_open + 2)
        tb_fail($sformatf("%s handshaken at %0d, STATUS.SCRUB_DONE read 0 at %0d and 1 at %0d",
                          early[i].describe(), early[i].hs_cycle, last_closed, first_open));
    end
    foreach (up[p]) up[p].set_timing(20, 80);
    env.wait_idle();
    compare_registers();
    expect_register(REG_PORT0_SHARE, SHARE_RESET, "after the reset");
  endtask

  // ECC

  // The MAC banks are read only for key IDs with integrity, so their targets get it.
  function bit mac_bank(int bank);
    return bank == BANK_RMAC || bank == BANK_WMAC;
  endfunction

  function bit read_side_bank(int bank);
    return bank == BANK_RK2 || bank == BANK_RK1D || bank == BANK_RMAC;
  endfunction

  task flip(int bank, kid_t kid, int code_word, int bit_index);
    sb.key_flip(bank, kid, code_word * SECDED_CODE_W + bit_index);
  endtask

  // Read and write line ops of kid on both ports. Reads check the data, writes are read back.
  task kid_accesses(kid_t kid, line_idx_t first, ref line_data_t plain[$], input int reads, input int writes,
                    output int read_ops, output int write_ops);
    ime_req req;
    read_ops = 0;
    write_ops = 0;
    for (int i = 0; i < reads; i++) begin
      read_and_wait(i % 2, first + i % 8, kid, req);
      expect_data(req, 0, plain[i%8]);
      read_ops++;
    end

    // a two-line burst is two ops
    req = up[PORT_IO].read(addr_of(first + 2), 1, kid);
    env.wait_req(req);
    expect_data(req, 0, plain[2]);
    expect_data(req, 1, plain[3]);
    read_ops += 2;

    for (int i = 0; i < writes; i++) begin
      int line;
      line = 8 + i % 8;
      plain[line] = random_line();
      write_and_wait((i + 1) % 2, first + line, kid, plain[line], req);
      expect_resp(req, AXI_RESP_OKAY);
      write_ops++;
      read_and_wait(i % 2, first + line, kid, req);
      expect_data(req, 0, plain[line]);
      read_ops++;
    end
  endtask

  task ecc_correctable();
    kid_t targets[NUM_BANKS];
    line_idx_t first[NUM_BANKS];
    line_data_t plain[$];
    line_data_t saved[NUM_BANKS][$];
    kid_t unchecked[NUM_BANKS];  // without integrity, for the MAC banks only
    line_idx_t unchecked_first[NUM_BANKS];
    line_data_t unchecked_saved[NUM_BANKS][$];
    line_idx_t lines[$];
    bit [31:0] corrected;
    int read_ops;
    int write_ops;
    int expected;
    start();
    program_pool(6);
    foreach (targets[b]) begin
      targets[b] = unused_kid();
      mac_key(targets[b], b % 2 ? CIPH_XTS128 : CIPH_XTS256, mac_bank(b));
      first[b] = page_lines(16);
      write_batch(first[b], 16, targets[b], plain);
      saved[b] = plain;
      if (mac_bank(b)) begin
        unchecked[b] = unused_kid();
        mac_key(unchecked[b], b % 2 ? CIPH_XTS256 : CIPH_XTS128, 0);
        unchecked_first[b] = page_lines(16);
        write_batch(unchecked_first[b], 16, unchecked[b], plain);
        unchecked_saved[b] = plain;
      end
    end
    clear_counters();
    line_set(page_lines(64), 64, lines);
    background(lines);

    // one single flip per bank, each on its own key ID, the interrupt enabled on every other bank
    foreach (targets[b]) begin
      bit enable;
      enable = (b % 2) == 0;
      fw.write_ok(REG_IRQ_ENABLE, 32'(enable) << IRQ_ECC_CE);
      fw.write_ok(REG_IRQ_STATUS, 32'h1f);
      expect_irq(0, $sformatf("bank %0d before the flip", b));
      fw.read_ok(REG_ECC_CE_COUNT, corrected);

      // a key ID without integrity never reads its MAC banks, so their flips are not counted
      if (mac_bank(b)) begin
        flip(b, unchecked[b], $urandom_range(BANK_WORDS - 1), $urandom_range(SECDED_CODE_W - 1));
        plain = unchecked_saved[b];
        kid_accesses(unchecked[b], unchecked_first[b], plain, 6, 4, read_ops, write_ops);
        expect_register(REG_ECC_CE_COUNT, corrected, $sformatf("bank %0d flip of a key ID without integrity", b));
        expect_register(REG_IRQ_STATUS, 0, $sformatf("bank %0d flip of a key ID without integrity", b));
      end

      flip(b, targets[b], $urandom_range(BANK_WORDS - 1), $urandom_range(SECDED_CODE_W - 1));
      plain = saved[b];
      kid_accesses(targets[b], first[b], plain, 6, 4, read_ops, write_ops);
      expected = read_side_bank(b) ? read_ops : write_ops;
      tb_info($sformatf("bank %0d kid %0d: %0d read ops, %0d write ops over a single flip", b, targets[b],
                        read_ops, write_ops));
      expect_register(REG_ECC_CE_COUNT, corrected + expected, $sformatf("bank %0d single flip", b));
      expect_register(REG_ECC_UE_COUNT, 0, $sformatf("bank %0d single flip", b));
      expect_register(REG_IRQ_STATUS, 32'(1) << IRQ_ECC_CE, $sformatf("bank %0d single flip", b));
      expect_irq(enable, $sformatf("bank %0d single flip, ECC_CE enabled %0d", b, enable));
    end
    stop_traffic();

    // the reset scrubs every flip
    reset_under_traffic(lines);
    program_pool(4);
    targets[0] = unused_kid();
    program_key(targets[0], CIPH_XTS256);
    first[0] = page_lines(16);
    write_batch(first[0], 16, targets[0], plain);
    kid_accesses(targets[0], first[0], plain, 4, 2, read_ops, write_ops);
    expect_register(REG_ECC_CE_COUNT, 0, "after the reset");
  endtask

  task ecc_uncorrectable();
    kid_t kid;
    line_idx_t first;
    line_idx_t write_first;
    line_idx_t lines[$];
    line_data_t plain[$];
    ime_req req;
    bit [31:0] uncorrectable;
    int expected;
    int switch_reads;
    start();
    program_pool(6);
    kid = unused_kid();
    program_key(kid, CIPH_XTS256);
    first = page_lines(16);
    write_first = page_lines(16);
    clear_counters();
    fw.write_ok(REG_IRQ_ENABLE, 32'(1) << IRQ_ECC_UE);
    line_set(page_lines(64), 64, lines);
    background(lines);

    // a double flip in each bank in turn, repaired by the next program of the key ID
    switch_reads = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      int word;
      int low;
      bit read_side;
      read_side = read_side_bank(bank);
      if (bank != 0) begin
        mac_key(kid, bank % 2 ? CIPH_XTS128 : CIPH_XTS256, mac_bank(bank));
        switch_reads++;
      end
      write_batch(first, 8, kid, plain);
      fw.write_ok(REG_IRQ_STATUS, 32'h1f);
      expect_irq(0, $sformatf("bank %0d before the flips", bank));
      fw.read_ok(REG_ECC_UE_COUNT, uncorrectable);
      word = $urandom_range(BANK_WORDS - 1);
      low = $urandom_range(SECDED_CODE_W - 2);
      flip(bank, kid, word, low);
      flip(bank, kid, word, $urandom_range(SECDED_CODE_W - 1, low + 1));
      model_key_fault(kid, read_side ? 0 : 1);
      expected = 0;

      // reads of the key ID
      for (int i = 0; i < 4; i++) begin
        if (bank == BANK_RK2) ds.forbid_line(first + i);
        read_and_wait(i % 2, first + i, kid, req);
        if (read_side) begin
          expect_resp(req, AXI_RESP_SLVERR);
          pop_expect(addr_of(first + i), kid, i % 2, 0, ERR_KEY_UE);
          expected++;
        end else begin
          expect_data(req, 0, plain[i]);
        end
      end
      req = up[PORT_IO].read(addr_of(first + 4), 1, kid);
      env.wait_req(req);
      if (read_side) begin
        ime_err_record pair[$];
        ime_err_record entry;
        expect_resp(req, AXI_RESP_SLVERR);
        for (int i = 4; i < 6; i++) begin
          entry = new(addr_of(first + i), kid, 1, 0, ERR_KEY_UE);
          pair.push_back(entry);
        end
        pop_expect_set(pair);
        expected += 2;
      end else begin
        expect_data(req, 0, plain[4]);
        expect_data(req, 1, plain[5]);
      end
      ds.forbidden.delete();

      // writes of the key ID
      for (int i = 0; i < 4; i++) begin
        if (!read_side) ds.forbid_line(write_first + i);
        write_and_wait((i + 1) % 2, write_first + i, kid, random_line(), req);
        if (read_side) begin
          expect_resp(req, AXI_RESP_OKAY);
        end else begin
          expect_resp(req, AXI_RESP_SLVERR);
          pop_expect(addr_of(write_first + i), kid, (i + 1) % 2, 1, ERR_KEY_UE);
          expected++;
        end
      end
      ds.forbidden.delete();

      tb_info($sformatf("bank %0d kid %0d: %0d failed line ops", bank, kid, expected));
      expect_register(REG_ECC_UE_COUNT, uncorrectable + expected, $sformatf("bank %0d double flip", bank));
      expect_register(REG_IRQ_STATUS, (32'(1) << IRQ_ECC_UE) | (32'(1) << IRQ_ERR_LOG),
                      $sformatf("bank %0d double flip", bank));
      expect_irq(1, $sformatf("bank %0d double flip", bank));
      fw.write_ok(REG_IRQ_STATUS, 32'(1) << IRQ_ECC_UE);
      expect_irq(0, $sformatf("bank %0d after ECC_UE was cleared", bank));
    end

    // the program reads the six old words once, then the key ID works again
    fw.read_ok(REG_ECC_UE_COUNT, uncorrectable);
    program_key(kid, CIPH_XTS128);
    expect_register(REG_ECC_UE_COUNT, uncorrectable + 1, "program over a double flip in W-MAC");
    write_batch(first, 8, kid, plain);
    check_batch(first, plain, kid);
    expect_register(REG_ECC_UE_COUNT, uncorrectable + 1, "after the repair");
    expect_register(REG_ECC_CE_COUNT, 0, "after the repair");
    tb_info($sformatf("%0d programs over double flips", switch_reads + 1));
    stop_traffic();

    // a reset in the middle of a failing key ID
    flip(BANK_RK2, kid, 0, 3);
    flip(BANK_RK2, kid, 0, 9);
    model_key_fault(kid, 0);
    reset_under_traffic(lines);
    program_pool(4);
    program_key(kid, CIPH_XTS256);
    write_batch(first, 8, kid, plain);
    check_batch(first, plain, kid);
    expect_register(REG_ECC_UE_COUNT, 0, "after the reset");
  endtask

  // ERROR LOG OVERFLOW

  // One error, waited for, so the log order is the order of the calls.
  task make_error(int kind, line_idx_t line, kid_t kid, kid_t bad, ref ime_err_record expected[$],
                  ref int per_port[NUM_PORTS]);
    ime_req req;
    ime_err_record entry;
    int port;
    case (kind % 4)
      0: begin
        port = 1;
        read_and_wait(port, line, bad, req);
        entry = new(addr_of(line), bad, port, 0, ERR_KID_INVALID);
        expected.push_back(entry);
      end
      1: begin
        port = 0;
        write_and_wait(port, line, bad, random_line(), req);
        entry = new(addr_of(line), bad, port, 1, ERR_KID_INVALID);
        expected.push_back(entry);
      end
      2: begin
        port = 0;
        ds.read_error_lines[line] = 1;
        read_and_wait(port, line, kid, req);
        entry = new(addr_of(line), kid, port, 0, ERR_DS_RD);
        expected.push_back(entry);
      end
      default: begin
        port = 1;
        ds.write_error_lines[line] = 1;
        write_and_wait(port, line, kid, random_line(), req);
        entry = new(addr_of(line), kid, port, 1, ERR_DS_WR);
        expected.push_back(entry);
      end
    endcase
    expect_resp(req, AXI_RESP_SLVERR);
    per_port[port]++;
  endtask

  task err_log_overflow();
    kid_t kid;
    kid_t bad;
    line_idx_t first;
    line_idx_t lines[$];
    ime_err_record expected[$];
    ime_req burst[$];
    int per_port[NUM_PORTS];
    int lost;
    start();
    program_pool(2);
    kid = pool[0];
    bad = unused_kid();
    first = page_lines(64);
    clear_counters();
    fw.write_ok(REG_IRQ_ENABLE, 32'(1) << IRQ_ERR_OVF);
    per_port = '{0, 0};

    // the log fills without an overflow
    for (int i = 0; i < ERR_LOG_DEPTH; i++) make_error(i, first + i, kid, bad, expected, per_port);
    expect_register(REG_ERR_STATUS, ERR_LOG_DEPTH, "16 errors");
    expect_register(REG_IRQ_STATUS, 32'(1) << IRQ_ERR_LOG, "16 errors");
    expect_irq(0, "16 errors with only ERR_OVF enabled");

    // eight more are lost
    for (int i = ERR_LOG_DEPTH; i < 24; i++) make_error(i, first + i, kid, bad, expected, per_port);
    expect_register(REG_ERR_STATUS, ERR_LOG_DEPTH | (8 << ERR_STATUS_OVERFLOW), "24 errors");
    expect_register(REG_IRQ_STATUS, (32'(1) << IRQ_ERR_LOG) | (32'(1) << IRQ_ERR_OVF), "24 errors");
    expect_irq(1, "24 errors");
    fw.write_ok(REG_IRQ_STATUS, 32'(1) << IRQ_ERR_OVF);
    expect_irq(0, "ERR_OVF cleared with the log still full");
    make_error(24, first + 24, kid, bad, expected, per_port);
    expect_register(REG_ERR_STATUS, ERR_LOG_DEPTH | (9 << ERR_STATUS_OVERFLOW), "25 errors");
    expect_irq(1, "an entry lost after ERR_OVF was cleared");
    expect_register(REG_PORT0_ERR_LINES, per_port[0], "25 errors");
    expect_register(REG_PORT1_ERR_LINES, per_port[1], "25 errors");

    // pops return the first 16 in order
    for (int i = 0; i < ERR_LOG_DEPTH; i++)
      pop_expect(expected[i].addr, expected[i].kid, expected[i].port, expected[i].write, expected[i].cause);
    expect_register(REG_ERR_STATUS, 9 << ERR_STATUS_OVERFLOW, "16 pops");
    expect_register(REG_ERR_INFO, 0, "16 pops");
    ds.read_error_lines.delete();
    ds.write_error_lines.delete();
    expected.delete();
    make_error(0, first + 32, kid, bad, expected, per_port);
    expect_register(REG_ERR_STATUS, 1 | (9 << ERR_STATUS_OVERFLOW), "an error after the log was drained");
    pop_expect(expected[0].addr, expected[0].kid, expected[0].port, expected[0].write, expected[0].cause);

    // OVERFLOW saturates at 255, the error counter does not
    for (int i = 0; i < 270; i++) burst.push_back(up[PORT_IO].read(addr_of(first + 40 + i % 16), 0, bad, 3));
    foreach (burst[i]) env.wait_req(burst[i]);
    foreach (burst[i]) expect_resp(burst[i], AXI_RESP_SLVERR);
    per_port[1] += 270;
    lost = 9 + 270 - ERR_LOG_DEPTH;
    tb_info($sformatf("%0d entries lost in all", lost));
    expect_register(REG_ERR_STATUS, ERR_LOG_DEPTH | (255 << ERR_STATUS_OVERFLOW), "270 more errors");
    expect_register(REG_PORT1_ERR_LINES, per_port[1], "270 more errors");
    expect_register(REG_PORT0_ERR_LINES, per_port[0], "270 more errors");

    // The model keeps the lost entries expected until the reset below, because OVERFLOW no longer
    // tells how many there were.
    for (int i = 0; i < ERR_LOG_DEPTH; i++) begin
      ime_err_record seen;
      fw.ime_err_pop(seen);
      if (!seen.valid || seen.cause != ERR_KID_INVALID || seen.port != 1)
        tb_fail($sformatf("pop %0d after the saturating burst returned %s", i,
                          seen.valid ? seen.describe() : "an empty log"));
    end
    expect_register(REG_ERR_STATUS, 255 << ERR_STATUS_OVERFLOW, "16 pops after the saturating burst");

    // a reset with failing requests in flight empties the log
    line_set(first, 16, lines);
    fork
      failing_reads(first + 48, bad);
      reset_under_traffic(lines);
    join
    expect_register(REG_ERR_STATUS, 0, "after the reset");
    expect_register(REG_ERR_INFO, 0, "after the reset");
    program_pool(2);
    bad = unused_kid();
    expected.delete();
    make_error(1, first + 33, pool[0], bad, expected, per_port);
    pop_expect(expected[0].addr, expected[0].kid, expected[0].port, expected[0].write, expected[0].cause);
  endtask

  // Reads of an invalid key ID on both ports until the next reset
  task failing_reads(line_idx_t first, kid_t bad);
    longint released;
    released = env.reset_release;
    for (int i = 0; env.reset_release == released && !env.in_reset; i++) begin
      if (up[i%2].outstanding() < 8) void'(up[i%2].read(addr_of(first + i % 8), 0, bad));
      @(posedge env.ctrl.clk);
    end
  endtask

  // PORT CAP

  // Admission is not visible at the ports, so port 0 is watched through PORT0_RD_LINES and PORT0_WR_LINES,
  // which count admitted lines, read back to back over APB every 2 cycles. Two consecutive reads form a
  // sample, and the difference of two samples lies between the admissions of the spans from the inner and
  // from the outer reads, so each pair of samples bounds one window starting at a read. Both counters are
  // taken to trail admission by the same number of cycles. Reads are used from the cycle the new share
  // takes effect plus counter_lag, measured on an idle engine from a handshake to the read that shows it.
  // The AR and AW handshakes give every window to the cycle but trail admission by the intake queue, by a
  // lag that differs between the channels, so their window counts are printed and not checked.
  localparam int CAP_SLACK = 16;  // lines a saturated port may fall short of CAP in a window
  localparam int SHARE_DELAY = 2;  // cycles from the end of a PORTn_SHARE access phase to its effect
  localparam int HANDSHAKE_SKIP = 64;  // handshake windows this close after the effect are not used
  localparam real SPARE_RATE = 0.95;  // part of its uncapped rate that port 1 keeps while port 0 is capped
  localparam real SHARE_TOLERANCE = 0.05;

  bit saturating;
  bit sampling;
  ime_req cap_log[$];  // every request of the saturating streams
  string cap_failures[$];
  longint sample_cycle[$];
  bit sample_write[$];
  longint sample_value[$];
  bit share_pending;
  bit [31:0] share_value;
  longint share_effect;
  int counter_lag;  // bound on the cycles from a handshake to a counter read that shows it
  int spare_fewest[$];  // port 1 lines in its leanest window of each capped phase
  string spare_phase[$];

  function void cap_check(bit pass, string text);
    if (pass) return;
    cap_failures.push_back(text);
    $display("CHECK FAILED: %s [test %s seed %0d cycle %0d]", text, test_name, test_seed, cycle);
  endfunction

  // Both ports, both channels, one fresh line per request so no two requests meet.
  task saturate(line_idx_t next[NUM_PORTS]);
    while (saturating) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        while (up[p].ar_queue.size() < 8) begin
          cap_log.push_back(up[p].read(addr_of(next[p]), 0, pick_kid()));
          next[p]++;
        end
        while (up[p].aw_queue.size() < 8) begin
          cap_log.push_back(up[p].write_line(addr_of(next[p]), pick_kid(), random_line()));
          next[p]++;
        end
      end
      @(posedge env.ctrl.clk);
    end
  endtask

  // Owns the APB while the streams run: the two port 0 line counters in turn, and a share write when asked.
  task sample_counters();
    bit write_side;
    write_side = 0;
    while (sampling) begin
      ime_apb_txn txn;
      txn = new();
      if (share_pending) begin
        txn.write = 1;
        txn.addr = REG_PORT0_SHARE;
        txn.wdata = share_value;
        fw.apb.run(txn);
        if (txn.slverr) tb_fail($sformatf("PSLVERR on a write of %h to PORT0_SHARE", share_value));
        share_effect = txn.cycle + SHARE_DELAY;
        share_pending = 0;
        continue;
      end
      txn.write = 0;
      txn.addr = write_side ? REG_PORT0_WR_LINES : REG_PORT0_RD_LINES;
      fw.apb.run(txn);
      if (txn.slverr) tb_fail($sformatf("PSLVERR on a read of register %h", txn.addr));
      sample_cycle.push_back(txn.cycle);
      sample_write.push_back(write_side);
      sample_value.push_back(longint'(txn.rdata));
      write_side = !write_side;
    end
  endtask

  // ime_port_share(0, weight, cap) through the sampler; returns the cycle it takes effect
  task set_share(int weight, int cap, output longint effect);
    share_value = (32'(cap) << SHARE_CAP) | 32'(weight);
    share_pending = 1;
    while (share_pending) @(posedge env.ctrl.clk);
    effect = share_effect;
  endtask

  // Lines of a port handshaken in every window of CAP_WINDOW cycles that starts in [first, last - CAP_WINDOW]
  function void handshake_windows(int port, longint first, longint last, output int fewest, output int most,
                                  output longint fewest_at, output longint most_at, output real mean);
    int per_cycle[];
    int total;
    longint all;
    per_cycle = new[last - first];
    foreach (cap_log[i]) begin
      if (cap_log[i].port == port && cap_log[i].hs_cycle >= first && cap_log[i].hs_cycle < last)
        per_cycle[cap_log[i].hs_cycle - first] += cap_log[i].beats();
    end
    total = 0;
    all = 0;
    for (int c = 0; c < CAP_WINDOW; c++) total += per_cycle[c];
    for (int c = 0; c < last - first; c++) all += per_cycle[c];
    mean = real'(all) * CAP_WINDOW / real'(last - first);
    fewest = total;
    most = total;
    fewest_at = first;
    most_at = first;
    for (longint start = 1; start + CAP_WINDOW <= last - first; start++) begin
      total += per_cycle[start + CAP_WINDOW - 1] - per_cycle[start - 1];
      if (total < fewest) begin
        fewest = total;
        fewest_at = first + start;
      end
      if (total > most) begin
        most = total;
        most_at = first + start;
      end
    end
  endfunction

  // From one idle handshake per channel to the first counter read that shows it
  task measure_counter_lag();
    counter_lag = 0;
    for (int write = 0; write < 2; write++) begin
      ime_req req;
      bit [31:0] value;
      line_idx_t line;
      line = fresh_lines(1);
      if (write) req = up[0].write_line(addr_of(line), 0, random_line());
      else req = up[0].read(addr_of(line), 0, 0);
      cap_log.push_back(req);
      while (req.hs_cycle < 0) @(posedge env.ctrl.clk);
      do fw.read_ok(write ? REG_PORT0_WR_LINES : REG_PORT0_RD_LINES, value); while (value == 0);
      if (cycle - req.hs_cycle > counter_lag) counter_lag = int'(cycle - req.hs_cycle);
      env.wait_req(req);
    end
    $display("FIGURE port_cap_counter_lag_cycles %0d", counter_lag);
  endtask

  // Bounds from the counter reads in [first, last]. most is the largest count that some
  // window of CAP_WINDOW cycles must have held at least, fewest the smallest that some window can have held at
  // most. Both start at a counter read, every 2 cycles.
  function void counter_windows(longint first, longint last, output int fewest, output int most,
                                output longint fewest_at, output longint most_at);
    longint early[$];
    longint late[$];
    longint total[$];
    int j;
    for (int k = 1; k < sample_cycle.size(); k++) begin
      if (sample_write[k] == sample_write[k-1]) continue;
      if (sample_cycle[k-1] < first || sample_cycle[k] > last) continue;
      early.push_back(sample_cycle[k-1]);
      late.push_back(sample_cycle[k]);
      total.push_back(sample_value[k-1] + sample_value[k]);
    end
    most = -1;
    fewest = -1;
    most_at = -1;
    fewest_at = -1;

    // at most: outer reads inside one window
    j = 0;
    foreach (early[i]) begin
      if (j < i) j = i;
      while (j + 1 < late.size() && late[j+1] - early[i] <= CAP_WINDOW) j++;
      if (late[j] - early[i] <= CAP_WINDOW && int'(total[j] - total[i]) > most) begin
        most = int'(total[j] - total[i]);
        most_at = early[i];
      end
    end

    // at least: inner reads around one window
    j = 0;
    foreach (late[i]) begin
      while (j < early.size() && early[j] - late[i] < CAP_WINDOW) j++;
      if (j >= early.size()) break;
      if (fewest < 0 || int'(total[j] - total[i]) < fewest) begin
        fewest = int'(total[j] - total[i]);
        fewest_at = late[i];
      end
    end
  endfunction

  task cap_phase(int weight, int cap, int span);
    longint effect;
    longint last;
    int fewest[2];
    int most[2];
    longint fewest_at[2];
    longint most_at[2];
    real mean[2];
    int counted_fewest;
    int counted_most;
    longint counted_fewest_at;
    longint counted_most_at;
    string name;
    name = $sformatf("CAP %0d WEIGHT %0d", cap, weight);
    set_share(weight, cap, effect);
    while (cycle < effect + span) @(posedge env.ctrl.clk);
    last = cycle;
    for (int p = 0; p < NUM_PORTS; p++)
      handshake_windows(p, effect + HANDSHAKE_SKIP, last, fewest[p], most[p], fewest_at[p], most_at[p], mean[p]);
    counter_windows(effect + counter_lag, last, counted_fewest, counted_most, counted_fewest_at, counted_most_at);
    tb_info($sformatf({"%s from cycle %0d: port 0 handshook %0d (at %0d) to %0d (at %0d) lines per window, the ",
                       "counters bound it to %0d (at %0d) to %0d (at %0d), port 1 handshook %0d to %0d"}, name, effect,
                      fewest[0], fewest_at[0], most[0], most_at[0], counted_fewest, counted_fewest_at, counted_most,
                      counted_most_at, fewest[1], most[1]));
    $display("FIGURE port_cap_%0d_weight_%0d_handshaken_most_lines_per_window %0d", cap, weight, most[0]);
    $display("FIGURE port_cap_%0d_weight_%0d_handshaken_fewest_lines_per_window %0d", cap, weight, fewest[0]);
    $display("FIGURE port_cap_%0d_weight_%0d_counted_most_lines_per_window %0d", cap, weight, counted_most);
    $display("FIGURE port_cap_%0d_weight_%0d_counted_fewest_lines_per_window %0d", cap, weight, counted_fewest);
    $display("FIGURE port_cap_%0d_weight_%0d_port1_fewest_lines_per_window %0d", cap, weight, fewest[1]);
    if (counted_most < 0 || counted_fewest < 0)
      tb_fail($sformatf("%s: too few counter reads for a whole window", name));

    if (cap < CAP_WINDOW) begin
      cap_check(counted_most <= cap,
                $sformatf("%s: the counters show at least %0d port 0 lines admitted in the window from cycle %0d",
                          name, counted_most, counted_most_at));
      cap_check(counted_fewest >= cap - CAP_SLACK,
                $sformatf({"%s: the counters show at most %0d port 0 lines admitted in the window from cycle %0d ",
                           "while saturated"}, name, counted_fewest, counted_fewest_at));
      cap_check(fewest[1] > 0, $sformatf("%s: port 1 was starved in the window from cycle %0d", name, fewest_at[1]));
      spare_fewest.push_back(fewest[1]);
      spare_phase.push_back($sformatf("%s (window from cycle %0d)", name, fewest_at[1]));
    end else begin
      // no cap: each port takes its weighted share of the lines
      real share;
      real worst;
      int other_fewest;
      int other_most;
      longint at;
      real other_mean;
      share = real'(weight) / real'(weight + 1);
      worst = 0;
      for (longint start = effect + HANDSHAKE_SKIP; start + CAP_WINDOW <= last; start += 64) begin
        int lines[2];
        longint unused_at;
        real unused_mean;
        real deviation;
        for (int p = 0; p < NUM_PORTS; p++)
          handshake_windows(p, start, start + CAP_WINDOW, lines[p], other_most, unused_at, at, unused_mean);
        deviation = (real'(lines[0]) / real'(lines[0] + lines[1]) - share) / share;
        if (deviation < 0) deviation = -deviation;
        if (deviation > worst) worst = deviation;
      end
      $display("FIGURE port_cap_%0d_weight_%0d_share_deviation_percent %0.2f", cap, weight, 100.0 * worst);
      cap_check(worst <= SHARE_TOLERANCE, $sformatf("%s: port 0 was %0.2f%% off its weighted share in a window", name,
                                                    100.0 * worst));

      // port 1 keeps at least its uncapped rate while port 0 is capped
      foreach (spare_fewest[i]) begin
        cap_check(real'(spare_fewest[i]) >= SPARE_RATE * mean[1],
                  $sformatf("%s: port 1 handshook %0d lines in its leanest window, %0.1f per window uncapped",
                            spare_phase[i], spare_fewest[i], mean[1]));
      end
      $display("FIGURE port_cap_port1_uncapped_lines_per_window %0.1f", mean[1]);
    end
  endtask

  task port_cap();
    line_idx_t next[NUM_PORTS];
    line_idx_t lines[$];
    longint effect;
    start();
    program_pool(8);
    foreach (up[p]) begin
      up[p].set_timing(0, 100);
      up[p].w_early_rate = 0;
    end
    ds.fixed_mode = 1;
    ds.fixed_latency = 60;
    next[0] = fresh_lines(80000);
    next[1] = fresh_lines(80000);
    fw.write_ok(REG_PORT0_RD_LINES, 0);
    fw.write_ok(REG_PORT0_WR_LINES, 0);
    measure_counter_lag();
    saturating = 1;
    sampling = 1;
    fork
      saturate(next);
      sample_counters();
    join_none

    // ime_port_share(port=0, weight=3, cap_lines_per_4k=3500), then new figures in mid-traffic, CAP 8,
    // CAP 0, and no cap, each checked from the cycle it takes effect
    cap_phase(3, 3500, 3 * CAP_WINDOW);
    cap_phase(1, 2000, 2 * CAP_WINDOW + 1024);
    cap_phase(2, 8, CAP_WINDOW + 1024);
    cap_phase(1, 0, CAP_WINDOW + 1024);
    cap_phase(3, CAP_WINDOW, 2 * CAP_WINDOW);
    set_share(1, CAP_WINDOW, effect);
    saturating = 0;
    sampling = 0;
    env.wait_idle();
    cap_log.delete();
    sample_cycle.delete();
    sample_write.delete();
    sample_value.delete();

    // a reset in capped traffic returns the share to its reset value
    fw.ime_port_share(0, 3, 3500);
    expect_register(REG_PORT0_SHARE, (32'(3500) << SHARE_CAP) | 3, "CAP 3500 WEIGHT 3");
    ds.fixed_mode = 0;
    line_set(page_lines(64), 64, lines);
    reset_under_traffic(lines);
    program_pool(4);
    random_traffic(300, 2'b11, lines, 50, 1);
    env.wait_idle();
    if (cap_failures.size() != 0)
      tb_fail($sformatf("%0d port cap check(s) failed, the first: %s", cap_failures.size(), cap_failures[0]));
  endtask

  // PORT COUNTERS

  // Random full-line mix with controller errors, key IDs that are invalid, and key IDs outside
  // the I/O port range. Failing key IDs only go in one-line requests.
  ime_req mix_log[$];

  task counter_mix(int count, line_idx_t lines[$], kid_t bad, kid_t outside);
    for (int n = 0; n < count; n++) begin
      int port;
      int choice;
      line_idx_t line;
      port = $urandom_range(1);
      wait_room(port, 16);
      line = lines[$urandom_range(lines.size() - 1)];
      choice = $urandom_range(99);
      if (choice < 4) begin
        if (chance(50)) mix_log.push_back(up[port].read(addr_of(line), 0, bad));
        else mix_log.push_back(up[port].write_line(addr_of(line), bad, random_line()));
      end else if (choice < 8 && port == PORT_IO) begin
        if (chance(50)) mix_log.push_back(up[port].read(addr_of(line), 0, outside));
        else mix_log.push_back(up[port].write_line(addr_of(line), outside, random_line()));
      end else if (port == PORT_IO && chance(50)) begin
        int len;
        line_data_t beats[$];
        line_mask_t masks[$];
        len = $urandom_range(3);
        if (int'(line[5:0]) + len > 63) len = 63 - int'(line[5:0]);
        if (chance(50)) mix_log.push_back(up[port].read(addr_of(line), len, pick_kid()));
        else begin
          for (int b = 0; b <= len; b++) begin
            beats.push_back(random_line());
            masks.push_back('1);
          end
          mix_log.push_back(up[port].write(addr_of(line), len, pick_kid(), beats, masks));
        end
      end else if (chance(50)) mix_log.push_back(up[port].read(addr_of(line), 0, pick_kid()));
      else mix_log.push_back(up[port].write_line(addr_of(line), pick_kid(), random_line()));
      if (chance(30)) @(posedge env.ctrl.clk);
    end
  endtask

  // Lines and failed requests per port and direction, counted from the requests of the mix
  task expect_tally(string what);
    int lines[NUM_PORTS][2];
    int failed[NUM_PORTS][2];
    lines = '{'{0, 0}, '{0, 0}};
    failed = '{'{0, 0}, '{0, 0}};
    foreach (mix_log[i]) begin
      ime_req req;
      req = mix_log[i];
      if (req.hs_cycle < 0 || req.dropped) tb_fail($sformatf("bench error: %s never completed", req.describe()));
      lines[req.port][req.write] += req.beats();
      if (req.write ? req.b_resp != AXI_RESP_OKAY : req.r_resp[0] != AXI_RESP_OKAY) failed[req.port][req.write]++;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      tb_info($sformatf("%s: port %0d took %0d read and %0d write lines, %0d reads and %0d writes failed", what, p,
                        lines[p][0], lines[p][1], failed[p][0], failed[p][1]));
      expect_register(p ? REG_PORT1_RD_LINES : REG_PORT0_RD_LINES, lines[p][0], what);
      expect_register(p ? REG_PORT1_WR_LINES : REG_PORT0_WR_LINES, lines[p][1], what);
      if (failed[p][0] + failed[p][1] == 0) tb_fail($sformatf("%s: no request of port %0d failed", what, p));
    end
    mix_log.delete();
  endtask

  task port_counters();
    line_idx_t lines[$];
    kid_t outside;
    kid_t bad;
    start();
    fw.ime_port_allow(1, 0, 255);
    for (int i = 0; i < 8; i++) begin
      kid_t kid;
      do kid = kid_t'($urandom_range(255, 1)); while (pool_mode.exists(kid));
      program_key(kid, chance(50) ? CIPH_XTS128 : CIPH_XTS256);
      pool.push_back(kid);
    end
    outside = kid_t'($urandom_range(511, 256));
    program_key(outside, CIPH_XTS128);
    do bad = unused_kid(); while (bad == outside);
    clear_counters();
    line_set(page_lines(256), 256, lines);

    // first mix, checked against the model in the middle of the test
    ds.read_error_rate = 2;
    ds.write_error_rate = 2;
    for (int part = 0; part < 3; part++) begin
      counter_mix(500, lines, bad, outside);
      env.wait_idle();
      drain_log();
    end
    expect_tally("first mix");
    compare_registers();
    drain_log();

    // a clear at a quiet point, then a second mix
    clear_counters();
    counter_mix(600, lines, bad, outside);
    env.wait_idle();
    expect_tally("second mix");
    compare_registers();
    drain_log();

    // a reset in the middle of the mix
    ds.read_error_rate = 0;
    ds.write_error_rate = 0;
    reset_under_traffic(lines);
    fw.ime_port_allow(1, 0, 255);
    for (int i = 0; i < 4; i++) begin
      kid_t kid;
      do kid = kid_t'($urandom_range(255, 1)); while (pool_mode.exists(kid));
      program_key(kid, CIPH_XTS256);
      pool.push_back(kid);
    end
    program_key(outside, CIPH_XTS256);
    mix_log.delete();
    ds.read_error_rate = 2;
    ds.write_error_rate = 2;
    counter_mix(600, lines, bad, outside);
    env.wait_idle();
    ds.read_error_rate = 0;
    ds.write_error_rate = 0;
  endtask
