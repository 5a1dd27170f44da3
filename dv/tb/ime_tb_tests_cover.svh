  // OUTCOMES BY REQUEST KIND, READ RESERVE AND CAPS ON BOTH PORTS

  task run_cover(string name, output bit found);
    found = 1;
    case (name)
      "outcome_handshake": outcome_handshake();
      "outcome_key_ue": outcome_key_ue();
      "read_reserve": read_reserve();
      "cap_each_port": cap_each_port();
      "bypass_error_and_short_beats": bypass_error_and_short_beats();
      default: found = 0;
    endcase
  endtask

  typedef enum int {
    REQ_READ,
    REQ_NARROW_READ,
    REQ_WRITE,
    REQ_RMW,
    REQ_NARROW_WRITE
  } req_kind_e;

  localparam int SWEEP_LINES = 6;  // lines a sweep request may touch from its first line

  // REQUEST SHAPES

  // A request of one kind in a line with at least one more line after it in its 4 KB page. The good shapes
  // touch at most two lines. The bad ones break a port rule: any narrow or partial request, or a two-beat
  // burst, on the coherent port, and FIXED, WRAP or a burst over 256 bytes on the I/O port.
  function ime_req kind_request(int port, req_kind_e kind, kid_t kid, line_idx_t line, bit bad);
    line_data_t data[$];
    line_mask_t masks[$];
    bit [7:0] bytes[$];
    bit enables[$];
    addr_t base;
    base = addr_of(line);
    case (kind)
      REQ_READ: begin
        if (port == PORT_COH) return up[port].read(base, bad ? 1 : 0, kid);
        if (bad) return up[port].read(base, 1, kid, -1, 6, AXI_BURST_FIXED);
        return up[port].read(base + 16, 1, kid);
      end

      REQ_NARROW_READ: begin
        if (port == PORT_COH) return up[port].read(base, 0, kid, -1, 4);
        if (bad) return up[port].read(base, 3, kid, -1, 4, AXI_BURST_WRAP);
        return up[port].read(base + 8, 5, kid, -1, 3);
      end

      REQ_WRITE: begin
        if (port == PORT_COH && !bad) return up[port].write_line(base, kid, random_line());
        full_masks(2, data, masks);
        if (port == PORT_IO && bad) return up[port].write(base, 1, kid, data, masks, -1, 6, AXI_BURST_FIXED);
        return up[port].write(base, 1, kid, data, masks);
      end

      REQ_RMW: begin
        data.push_back(random_line());
        masks.push_back(partial_mask());
        if (port == PORT_COH || !bad) return up[port].write(base, 0, kid, data, masks);
        data.push_back(random_line());
        masks.push_back('1);
        return up[port].write(base, 1, kid, data, masks, -1, 6, AXI_BURST_FIXED);
      end

      default: begin
        if (port == PORT_COH) begin
          repeat (64) bytes.push_back(8'($urandom));
          repeat (64) enables.push_back(1'b1);
          return up[port].write_narrow(base, 1, 5, kid, bytes, enables);
        end

        // 33 beats of 8 bytes are over the 256-byte limit
        if (bad) begin
          repeat (264) bytes.push_back(8'($urandom));
          random_enables(264, enables);
          return up[port].write_narrow(base, 32, 3, kid, bytes, enables);
        end
        repeat (28) bytes.push_back(8'($urandom));
        random_enables(28, enables);
        enables[$urandom_range(27)] = 1'b1;
        return up[port].write_narrow(base + 4, 6, 2, kid, bytes, enables);
      end
    endcase
  endfunction

  // Only whole-line reads and writes pass the coherent port's shape rules.
  function bit coherent_shape(req_kind_e kind);
    return kind == REQ_READ || kind == REQ_WRITE;
  endfunction

  // A request of a fresh page that must fail at its handshake and never reach the controller
  task handshake_case(int port, req_kind_e kind, kid_t kid, bit bad, err_cause_e cause);
    line_idx_t line;
    ime_req req;
    line = page_lines(SWEEP_LINES);
    for (int i = 0; i < SWEEP_LINES; i++) ds.forbid_line(line + i);
    req = kind_request(port, kind, kid, line, bad);
    expect_handshake_failure(req, cause);
    ds.forbidden.delete();
  endtask

  // HANDSHAKE CAUSES

  task outcome_handshake();
    kid_t valid_kid[3];
    kid_t zeroized_kid[3];
    kid_t outside_kid[3];
    kid_t outside_zeroized;
    ime_req req;
    int code;
    start();
    valid_kid = '{0, 40, 41};
    zeroized_kid = '{0, 42, 43};
    outside_kid = '{0, 300, 301};
    outside_zeroized = 302;
    program_key(40, CIPH_XTS128);
    program_key(41, CIPH_XTS256);
    program_key(300, CIPH_XTS128);
    program_key(301, CIPH_XTS256);
    program_key(42, CIPH_XTS128);
    program_key(43, CIPH_XTS256);
    program_key(302, CIPH_XTS256);
    foreach (zeroized_kid[c]) begin
      if (c == 0) continue;
      fw.ime_key_zeroize(zeroized_kid[c], code);
      if (code != 0) tb_fail($sformatf("ime_key_zeroize kid %0d returned code %0d", zeroized_kid[c], code));
    end
    fw.ime_key_zeroize(outside_zeroized, code);
    if (code != 0) tb_fail($sformatf("ime_key_zeroize kid %0d returned code %0d", outside_zeroized, code));

    // every kind on both ports in a shape the port refuses
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int kind = REQ_READ; kind <= REQ_NARROW_WRITE; kind++) begin
        foreach (valid_kid[c]) handshake_case(port, req_kind_e'(kind), valid_kid[c], 1, ERR_UNSUPPORTED);
      end
    end

    // a zeroized key ID, in every shape the port takes
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int kind = REQ_READ; kind <= REQ_NARROW_WRITE; kind++) begin
        if (port == PORT_COH && !coherent_shape(req_kind_e'(kind))) continue;
        for (int c = 1; c < 3; c++) handshake_case(port, req_kind_e'(kind), zeroized_kid[c], 0, ERR_KID_INVALID);
      end
    end

    // key IDs outside ALLOW, kid 0 included
    fw.ime_port_allow(PORT_COH, 1, 255);
    fw.ime_port_allow(PORT_IO, 1, 255);
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int kind = REQ_READ; kind <= REQ_NARROW_WRITE; kind++) begin
        if (port == PORT_COH && !coherent_shape(req_kind_e'(kind))) continue;
        foreach (outside_kid[c]) handshake_case(port, req_kind_e'(kind), outside_kid[c], 0, ERR_KID_RANGE);
      end

      // causes in order UNSUPPORTED, KID_RANGE, KID_INVALID
      handshake_case(port, REQ_READ, outside_zeroized, 0, ERR_KID_RANGE);
      handshake_case(port, REQ_WRITE, outside_zeroized, 1, ERR_UNSUPPORTED);
      handshake_case(port, REQ_READ, outside_kid[1], 1, ERR_UNSUPPORTED);

      // a valid key ID inside the range still passes
      for (int c = 1; c < 3; c++) begin
        req = kind_request(port, REQ_WRITE, valid_kid[c], page_lines(SWEEP_LINES), 0);
        env.wait_req(req);
        expect_resp(req, AXI_RESP_OKAY);
      end
    end
    fw.ime_port_allow(PORT_COH, 0, NUM_KIDS - 1);
    fw.ime_port_allow(PORT_IO, 0, NUM_KIDS - 1);

    // controller read errors on the read kinds
    foreach (valid_kid[c]) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int kind = REQ_READ; kind <= REQ_NARROW_READ; kind++) begin
          line_idx_t line;
          ime_err_record expected[$];
          if (port == PORT_COH && !coherent_shape(req_kind_e'(kind))) continue;
          line = page_lines(SWEEP_LINES);
          for (int i = 0; i < 2; i++) ds.read_error_lines[line + i] = 1;
          req = kind_request(port, req_kind_e'(kind), valid_kid[c], line, 0);
          env.wait_req(req);
          expect_resp(req, AXI_RESP_SLVERR);
          for (line_idx_t l = line_of(req.addr); l <= line_of(req.end_addr() - 1); l++)
            expected.push_back(line_entry(addr_of(l), valid_kid[c], port, 0, ERR_DS_RD));
          pop_expect_set(expected);
          ds.read_error_lines.delete();
        end
      end
    end
  endtask

  // UNCORRECTABLE KEY WORDS

  task double_flip(int bank, kid_t kid);
    int word;
    int low;
    word = $urandom_range(BANK_WORDS - 1);
    low = $urandom_range(SECDED_CODE_W - 2);
    flip_key_bit(bank, kid, word, low);
    flip_key_bit(bank, kid, word, $urandom_range(SECDED_CODE_W - 1, low + 1));
    model_key_fault_bank(kid, bank);
  endtask

  // Waits for a request that fails on its key and pops one KEY_UE entry for each of its lines.
  task expect_key_ue(ime_req req, ref int failed_ops);
    ime_err_record expected[$];
    env.wait_req(req);
    expect_resp(req, AXI_RESP_SLVERR);
    for (line_idx_t l = line_of(req.addr); l <= line_of(req.end_addr() - 1); l++) begin
      expected.push_back(line_entry(addr_of(l), req.kid, req.port, req.write, ERR_KEY_UE));
      failed_ops++;
    end
    pop_expect_set(expected);
  endtask

  // Kid 0 comes last, because only a reset clears its bank words. Each XTS key ID has a twin that holds
  // the same key, so its lines are read back through clean words after the failures.
  task outcome_key_ue();
    kid_t kids[3];
    kid_t twins[3];
    cipher_e modes[3];
    int read_bank[3];
    int write_bank[3];
    start();
    kids = '{44, 45, 0};
    twins = '{46, 47, 0};
    modes = '{CIPH_XTS128, CIPH_XTS256, CIPH_BYPASS};
    read_bank = '{BANK_RK2, BANK_RK1D, BANK_RK1D};
    write_bank = '{BANK_WK2, BANK_WK2, BANK_WK1};
    fw.write_ok(REG_IRQ_ENABLE, 32'(1) << IRQ_ECC_UE);

    foreach (kids[c]) begin
      kid_t kid;
      line_idx_t first;
      line_data_t plain[$];
      bit [31:0] uncorrectable;
      int failed_ops;
      bit read_early;
      kid = kids[c];
      if (kid != 0) begin
        bit [255:0] k1;
        bit [255:0] k2;
        k1 = random_key(modes[c]);
        k2 = random_key(modes[c]);
        install_key(kid, modes[c], k1, k2);
        install_key(twins[c], modes[c], k1, k2);
      end
      first = page_lines(16);
      write_batch(first, 12, kid, plain);
      fw.write_ok(REG_IRQ_STATUS, 32'h1f);
      fw.read_ok(REG_ECC_UE_COUNT, uncorrectable);
      double_flip(read_bank[c], kid);
      double_flip(write_bank[c], kid);
      failed_ops = 0;

      // reads, found before issue in R-K2 and after the controller read in R-K1D
      read_early = read_bank[c] == BANK_RK2;
      if (read_early) for (int i = 0; i < 4; i++) ds.forbid_line(first + i);
      expect_key_ue(kind_request(PORT_COH, REQ_READ, kid, first, 0), failed_ops);
      expect_key_ue(kind_request(PORT_IO, REQ_READ, kid, first + 1, 0), failed_ops);
      expect_key_ue(kind_request(PORT_IO, REQ_NARROW_READ, kid, first + 3, 0), failed_ops);
      ds.forbidden.delete();

      // writes, full lines and merges, nothing written
      for (int i = 4; i < 7; i++) ds.forbid_line(first + i);
      for (int i = 7; i < 12; i++) ds.forbidden_writes[first + i] = 1;
      expect_key_ue(kind_request(PORT_COH, REQ_WRITE, kid, first + 4, 0), failed_ops);
      expect_key_ue(kind_request(PORT_IO, REQ_WRITE, kid, first + 5, 0), failed_ops);
      expect_key_ue(kind_request(PORT_IO, REQ_RMW, kid, first + 7, 0), failed_ops);
      expect_key_ue(kind_request(PORT_IO, REQ_NARROW_WRITE, kid, first + 8, 0), failed_ops);
      ds.forbidden.delete();
      ds.forbidden_writes.delete();

      tb_info($sformatf("kid %0d %s, double flips in banks %0d and %0d: %0d failed line ops", kid,
                        mode_name(modes[c]), read_bank[c], write_bank[c], failed_ops));
      expect_register(REG_ECC_UE_COUNT, uncorrectable + failed_ops, $sformatf("kid %0d double flips", kid));
      expect_register(REG_IRQ_STATUS, (32'(1) << IRQ_ECC_UE) | (32'(1) << IRQ_ERR_LOG),
                      $sformatf("kid %0d double flips", kid));
      expect_irq(1, $sformatf("kid %0d double flips", kid));
      if (kid == 0) continue;

      // lines kept their data, and a new key repairs the words
      check_batch(first, plain, twins[c]);
      program_key(kid, modes[c]);
      write_batch(first, 12, kid, plain);
      check_batch(first, plain, kid);
    end
  endtask

  // READ RESERVE

  localparam int RESERVE_HEAVY_WEIGHT = 15;
  localparam int RESERVE_QUEUED = 160;  // read lines queued on the stalled port, over its share of 120

  ime_req reserve_reqs[NUM_PORTS][$];
  line_idx_t reserve_first[NUM_PORTS];
  int reserve_issued[NUM_PORTS];  // controller reads of each port's lines
  int reserve_held_peak[NUM_PORTS];
  int reserve_port_peak[NUM_PORTS];  // lines handshaken and not yet answered
  int reserve_share[NUM_PORTS];
  bit reserve_watching;

  // Every read here is of whole aligned lines, so each R beat answers one line.
  function int lines_done(int port, output int open_lines);
    int done_lines;
    done_lines = 0;
    open_lines = 0;
    foreach (reserve_reqs[port][i]) begin
      ime_req req;
      req = reserve_reqs[port][i];
      done_lines += req.r_beats;
      if (req.hs_cycle >= 0) open_lines += req.beats() - req.r_beats;
    end
    return done_lines;
  endfunction

  // A read sent to the controller and not yet answered upstream holds its read entry, so the
  // difference is a lower bound of the entries the port holds. It is taken at the falling edge,
  // after the bench has seen the rising one.
  task reserve_monitor();
    int next;
    next = ds.events.size();
    while (reserve_watching) begin
      @(negedge env.ctrl.clk);
      while (next < ds.events.size()) begin
        ime_ds_event seen;
        seen = ds.events[next++];
        if (seen.channel != "AR" || seen.id[DS_ID_W-1-:DS_KIND_W] != DS_KIND_READ) continue;
        for (int p = 0; p < NUM_PORTS; p++)
          if (line_of(seen.addr) - reserve_first[p] < RESERVE_QUEUED) reserve_issued[p]++;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        int held;
        int open_lines;
        held = reserve_issued[p] - lines_done(p, open_lines);
        if (held > reserve_held_peak[p]) reserve_held_peak[p] = held;
        if (open_lines > reserve_port_peak[p]) reserve_port_peak[p] = open_lines;
        if (held > reserve_share[p])
          tb_fail($sformatf("port %0d holds at least %0d read entries, its share is %0d", p, held,
                            reserve_share[p]));
      end
    end
  endtask

  // The heavy port at weight 15 stalls RREADY with 160 read lines queued and holds its whole share of
  // 120 entries. The light port at weight 1 then reads through the 8 entries left to it.
  task reserve_phase(int heavy);
    int light;
    longint start_cycle;
    light = 1 - heavy;
    fw.ime_port_share(heavy, RESERVE_HEAVY_WEIGHT, CAP_WINDOW);
    fw.ime_port_share(light, 1, CAP_WINDOW);
    reserve_share[heavy] = RD_TAGS * RESERVE_HEAVY_WEIGHT / (RESERVE_HEAVY_WEIGHT + 1);
    reserve_share[light] = RD_TAGS / (RESERVE_HEAVY_WEIGHT + 1);
    foreach (reserve_reqs[p]) begin
      reserve_reqs[p].delete();
      reserve_issued[p] = 0;
      reserve_held_peak[p] = 0;
      reserve_port_peak[p] = 0;
      reserve_first[p] = page_lines(RESERVE_QUEUED + 64);
    end
    reserve_watching = 1;
    fork
      reserve_monitor();
    join_none

    // heavy port fills its share
    up[heavy].rready_rate = 0;
    up[heavy].ar_gap = 0;
    for (int n = 0; n < RESERVE_QUEUED; n += (heavy == PORT_IO) ? 4 : 1)
      reserve_reqs[heavy].push_back(up[heavy].read(addr_of(reserve_first[heavy] + n), heavy == PORT_IO ? 3 : 0,
                                                   pick_kid()));
    start_cycle = cycle;
    while (reserve_issued[heavy] < reserve_share[heavy] && cycle - start_cycle < 4000) @(posedge env.ctrl.clk);
    env.wait_cycles(500);
    tb_info($sformatf("port %0d with RREADY low: %0d read lines at the controller, %0d handshaken", heavy,
                      reserve_issued[heavy], reserve_port_peak[heavy]));
    if (reserve_issued[heavy] < reserve_share[heavy])
      tb_fail($sformatf("bench error: port %0d reached %0d of its %0d read entries with %0d lines queued", heavy,
                        reserve_issued[heavy], reserve_share[heavy], RESERVE_QUEUED));

    // light port reads past the stalled one
    start_cycle = cycle;
    for (int n = 0; n < 32; n++) begin
      wait_room(light, 8);
      reserve_reqs[light].push_back(up[light].read(addr_of(reserve_first[light] + n), 0, pick_kid()));
      if (cycle - start_cycle > 8000) break;
    end
    foreach (reserve_reqs[light][i]) begin
      while (!reserve_reqs[light][i].done && cycle - start_cycle < 8000) @(posedge env.ctrl.clk);
      if (!reserve_reqs[light][i].done)
        tb_fail($sformatf("port %0d %s not answered in 8000 cycles while port %0d held RREADY low", light,
                          reserve_reqs[light][i].describe(), heavy));
    end
    tb_info($sformatf("port %0d read 32 lines in %0d cycles past the stalled port", light, cycle - start_cycle));
    if (up[heavy].reads_out.size() == 0) tb_fail("bench error: the stalled port had no read left");

    up[heavy].rready_rate = 100;
    env.wait_idle();
    reserve_watching = 0;
    @(posedge env.ctrl.clk);
    $display("FIGURE read_reserve_port%0d_held_entries %0d", heavy, reserve_held_peak[heavy]);
    $display("FIGURE read_reserve_port%0d_handshaken_lines %0d", heavy, reserve_port_peak[heavy]);
    $display("FIGURE read_reserve_port%0d_held_entries %0d", light, reserve_held_peak[light]);
    up[heavy].rready_rate = 80;
    up[heavy].ar_gap = 20;
  endtask

  task read_reserve();
    start();
    program_pool(8);
    ds.log_events = 1;
    reserve_phase(PORT_COH);
    reserve_phase(PORT_IO);
    ds.log_events = 0;
    ds.events.delete();
  endtask

  // CAPS ON BOTH PORTS

  // The other port reads at weight 15, so its read quota of 120 entries covers the controller's round
  // trip and only the capped port's lines stand between it and the read target. At weight 1 the capped
  // port still gets 256 lines a window, above any CAP drawn here, so its weight never holds it back.
  localparam int CAP_OTHER_WEIGHT = 15;

  bit cap_feed[NUM_PORTS];
  bit cap_feeding;
  line_idx_t cap_next[NUM_PORTS];

  // The capped port sends full-line writes and the other port reads. A capped port that also read would
  // be held to 8 read entries by its quota, and the lower bound of the cap does not hold for such a port.
  task cap_feeder(int capped);
    while (cap_feeding) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!cap_feed[p]) continue;
        while (p != capped && up[p].ar_queue.size() < 8) begin
          void'(up[p].read(addr_of(cap_next[p]), 0, pick_kid()));
          cap_next[p]++;
        end
        while (p == capped && up[p].aw_queue.size() < 8) begin
          void'(up[p].write_line(addr_of(cap_next[p]), pick_kid(), random_line()));
          cap_next[p]++;
        end
      end
      @(posedge env.ctrl.clk);
    end
  endtask

  task port_lines(int port, output longint lines);
    bit [31:0] value;
    fw.read_ok(port ? REG_PORT1_RD_LINES : REG_PORT0_RD_LINES, value);
    lines = value;
    fw.read_ok(port ? REG_PORT1_WR_LINES : REG_PORT0_WR_LINES, value);
    lines += value;
  endtask

  // ime_port_share through one APB access; returns the cycle the share takes effect
  task share_now(int port, int weight, int cap, output longint effect);
    ime_apb_txn txn;
    txn = new();
    txn.write = 1;
    txn.addr = port ? REG_PORT1_SHARE : REG_PORT0_SHARE;
    txn.wdata = (32'(cap) << SHARE_CAP) | 32'(weight);
    fw.apb.run(txn);
    if (txn.slverr) tb_fail($sformatf("PSLVERR on a write of %h to PORT%0d_SHARE", txn.wdata, port));
    effect = txn.cycle + SHARE_DELAY;
  endtask

  // CAP 0 stops the port, then a small CAP holds in the window that starts where it takes effect,
  // while the other port takes the slots the capped one gives up.
  task cap_phase_port(int capped, int cap);
    int other;
    longint effect;
    longint lines;
    longint other_start;
    longint other_beats;
    real other_rate;
    real other_floor;
    other = 1 - capped;
    fw.ime_port_share(other, CAP_OTHER_WEIGHT, CAP_WINDOW);
    share_now(capped, 1, 0, effect);
    cap_feed = '{0, 0};
    cap_feed[capped] = 1;
    cap_feeding = 1;
    fork
      cap_feeder(capped);
    join_none
    env.wait_cycles(64);
    fw.write_ok(capped ? REG_PORT1_RD_LINES : REG_PORT0_RD_LINES, 0);
    fw.write_ok(capped ? REG_PORT1_WR_LINES : REG_PORT0_WR_LINES, 0);
    env.wait_cycles(1000);
    port_lines(capped, lines);
    if (lines != 0) tb_fail($sformatf("port %0d admitted %0d lines under CAP 0", capped, lines));

    // the other port joins, then the cap opens
    cap_feed[other] = 1;
    env.wait_cycles(200);
    share_now(capped, 1, cap, effect);
    while (cycle < effect + 100) @(posedge env.ctrl.clk);
    other_start = cycle;
    other_beats = up[other].r_beats;
    while (cycle < effect + CAP_WINDOW - 200) @(posedge env.ctrl.clk);
    other_rate = real'(up[other].r_beats - other_beats) / real'(cycle - other_start);
    port_lines(capped, lines);
    tb_info($sformatf("CAP %0d on port %0d: %0d lines counted by cycle %0d of the window", cap, capped, lines,
                      cycle - effect));
    if (lines > cap)
      tb_fail($sformatf("port %0d admitted %0d lines within %0d cycles of CAP %0d taking effect", capped, lines,
                        cycle - effect, cap));

    // every line of the window is counted once the window has closed
    while (cycle < effect + CAP_WINDOW + 200) @(posedge env.ctrl.clk);
    port_lines(capped, lines);
    tb_info($sformatf("CAP %0d on port %0d: %0d lines counted by cycle %0d", cap, capped, lines, cycle - effect));
    if (lines < cap - CAP_SLACK)
      tb_fail($sformatf("port %0d admitted %0d lines in a window with CAP %0d while saturated", capped, lines, cap));

    // the read target less the capped port's lines
    other_floor = 0.95 - real'(cap) / real'(CAP_WINDOW - 300);
    $display("FIGURE cap_each_port_port%0d_read_rate_with_port%0d_capped %0.4f", other, capped, other_rate);
    if (other_rate < other_floor)
      tb_fail($sformatf("port %0d read %0.4f lines per cycle while port %0d was capped at %0d, expected %0.4f",
                        other, other_rate, capped, cap, other_floor));

    cap_feeding = 0;
    fw.ime_port_share(capped, 1, CAP_WINDOW);
    fw.ime_port_share(other, 1, CAP_WINDOW);
    env.wait_idle();
  endtask

  task cap_each_port();
    start();
    program_pool(64);
    bypass_rate = 0;
    foreach (up[p]) begin
      up[p].set_timing(0, 100);
      up[p].w_early_rate = 0;
    end
    ds.fixed_mode = 1;
    ds.fixed_latency = 60;
    foreach (cap_next[p]) cap_next[p] = fresh_lines(40000);
    cap_phase_port(PORT_COH, $urandom_range(200, 24));
    cap_phase_port(PORT_IO, $urandom_range(200, 24));
  endtask

  // BYPASS WRITE ERROR AND TWO-BYTE BEATS

  task bypass_error_and_short_beats();
    line_idx_t line;
    ime_req req;
    bit [7:0] bytes[$];
    bit enables[$];
    start();
    program_key(40, CIPH_XTS128);

    // a bypass line on the coherent port whose controller write fails
    line = page_lines(SWEEP_LINES);
    ds.write_error_lines[line] = 1;
    req = up[PORT_COH].write_line(addr_of(line), 0, random_line());
    env.wait_req(req);
    expect_resp(req, AXI_RESP_SLVERR);
    pop_expect(addr_of(line), 0, PORT_COH, 1, ERR_DS_WR);
    ds.write_error_lines.delete();

    // four whole lines in 128 two-byte beats on the I/O port, written and read back
    for (int c = 0; c < 2; c++) begin
      kid_t kid;
      kid = c == 0 ? kid_t'(0) : kid_t'(40);
      line = page_lines(SWEEP_LINES);
      bytes.delete();
      enables.delete();
      repeat (256) bytes.push_back(8'($urandom));
      repeat (256) enables.push_back(1'b1);
      req = up[PORT_IO].write_narrow(addr_of(line), 127, 1, kid, bytes, enables);
      env.wait_req(req);
      expect_resp(req, AXI_RESP_OKAY);
      req = up[PORT_IO].read(addr_of(line), 127, kid, -1, 1);
      env.wait_req(req);
      foreach (req.r_resp[b])
        if (req.r_resp[b] != AXI_RESP_OKAY) tb_fail($sformatf("%s: beat %0d failed", req.describe(), b));
    end
  endtask

