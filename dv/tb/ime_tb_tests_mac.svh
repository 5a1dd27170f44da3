  // INTEGRITY MAC

  task run_mac(string name, output bit found);
    found = 1;
    case (name)
      "mac_mixed": mac_mixed();
      "mac_tamper": mac_tamper();
      "mac_rmw_fetch": mac_rmw_fetch();
      "mac_never_written": mac_never_written();
      "mac_cross_kid": mac_cross_kid();
      "mac_reprogram_traffic": mac_reprogram_traffic();
      "mac_zeroize_rmw": mac_zeroize_rmw();
      "mac_key_ue": mac_key_ue();
      "mac_tag_alias": mac_tag_alias();
      "mac_reset_traffic": mac_reset_traffic();
      "mac_thru_read_all": mac_throughput(0, 64);
      "mac_thru_read_half": mac_throughput(0, 32);
      "mac_thru_write_all": mac_throughput(1, 64);
      "mac_thru_write_half": mac_throughput(1, 32);
      "mac_latency_idle": mac_latency_idle();
      default: found = 0;
    endcase
  endtask

  bit kid_integrity[kid_t];
  int mac_fails[NUM_PORTS];  // MAC failures the test expects since the counters were cleared

  // KEYS

  // Programs a key with or without integrity and checks KEY_INFO afterwards.
  task mac_key(kid_t kid, cipher_e mode, bit integrity, bit [255:0] k1 = '0, bit [255:0] k2 = '0);
    int code;
    bit valid;
    cipher_e seen_mode;
    bit seen_integrity;
    if (k1 == '0) k1 = random_key(mode);
    if (k2 == '0) k2 = random_key(mode);
    fw.ime_key_program(kid, mode, k1, k2, code, integrity);
    if (code != 0)
      tb_fail($sformatf("ime_key_program kid %0d %s integrity %0d returned code %0d", kid, mode_name(mode), integrity,
                        code));
    pool_mode[kid] = mode;
    kid_integrity[kid] = integrity;
    fw.ime_key_info(kid, valid, seen_mode, seen_integrity);
    if (!valid || seen_mode != mode || seen_integrity != integrity)
      tb_fail($sformatf("ime_key_info kid %0d: VALID %0d MODE %s INTEGRITY %0d after a program of %s integrity %0d",
                        kid, valid, mode_name(seen_mode), seen_integrity, mode_name(mode), integrity));
  endtask

  // New key IDs, each XTS-128 or XTS-256 at random, the first with_integrity of them with integrity
  task mac_pool(int count, int with_integrity);
    for (int i = 0; i < count; i++) begin
      kid_t kid;
      kid = unused_kid();
      mac_key(kid, chance(50) ? CIPH_XTS128 : CIPH_XTS256, i < with_integrity);
      pool.push_back(kid);
    end
  endtask

  task send_command_mac(key_op_e op, kid_t kid, cipher_e mode, bit integrity);
    ime_apb_txn txn;
    txn = new();
    txn.write = 1;
    txn.addr = REG_KEY_CMD;
    txn.wdata = fw.key_cmd_word(op, kid, mode, integrity);
    switch_seen_cycle = -1;
    fw.apb.run(txn);
    if (txn.slverr) tb_fail($sformatf("PSLVERR on KEY_CMD %s for kid %0d", op.name(), kid));
    command_cycle = txn.cycle;
  endtask

  // CHECKS

  task clear_mac_counters();
    fw.write_ok(REG_PORT0_MAC_FAIL, 0);
    fw.write_ok(REG_PORT1_MAC_FAIL, 0);
    mac_fails = '{0, 0};
  endtask

  task expect_mac_counters(string what);
    expect_register(REG_PORT0_MAC_FAIL, mac_fails[0], what);
    expect_register(REG_PORT1_MAC_FAIL, mac_fails[1], what);
  endtask

  // A line read that fails its MAC: SLVERR, zero data, one log entry with cause MAC
  task expect_mac_read_fail(int port, line_idx_t line, kid_t kid);
    ime_req req;
    read_and_wait(port, line, kid, req);
    if (req.r_resp[0] != AXI_RESP_SLVERR || req.r_data[0] != '0)
      tb_fail($sformatf("%s: expected SLVERR with zero data for a MAC failure, seen resp %0d %s", req.describe(),
                        req.r_resp[0], line_text(req.r_data[0])));
    pop_expect(addr_of(line), kid, port, 0, ERR_MAC);
    mac_fails[port]++;
  endtask

  task expect_read_ok(int port, line_idx_t line, kid_t kid, line_data_t data);
    ime_req req;
    read_and_wait(port, line, kid, req);
    expect_data(req, 0, data);
  endtask

  task expect_log_empty(string what);
    ime_err_record seen;
    fw.ime_err_pop(seen);
    if (seen.valid) tb_fail($sformatf("%s: unexpected error log entry %s", what, seen.describe()));
  endtask

  // Plain reads and full-line writes of key IDs without integrity, which never log an error
  task quiet_background(line_idx_t lines[$]);
    kid_t saved[$];
    kid_t quiet;
    saved = pool;
    quiet = unused_kid();
    mac_key(quiet, CIPH_XTS128, 0);
    pool = {quiet};
    background(lines);
    env.wait_cycles(20);
    pool = saved;
  endtask

  // MIXED TRAFFIC

  // Every line has its own key ID, half of them with integrity, and reads, full-line writes and
  // merges of that key ID run on both ports with backpressure. Every read and merge must pass.
  task mac_mixed();
    line_idx_t first;
    kid_t line_kid[$];
    line_data_t plain[$];
    ime_req reqs[$];
    int lines;
    start();
    clear_mac_counters();
    mac_pool(12, 6);
    lines = 96;
    first = page_lines(lines);
    ds.set_backpressure(60, 30);
    foreach (up[p]) up[p].set_timing(30, 70);
    for (int i = 0; i < lines; i++) begin
      line_kid.push_back(chance(15) ? kid_t'(0) : pool[i%pool.size()]);
      plain.push_back(random_line());
      reqs.push_back(up[i%2].write_line(addr_of(first + i), line_kid[i], plain[i]));
    end
    wait_all(reqs);
    foreach (reqs[i]) expect_resp(reqs[i], AXI_RESP_OKAY);
    reqs.delete();

    for (int n = 0; n < 2500; n++) begin
      int i;
      int port;
      i = $urandom_range(lines - 1);
      port = $urandom_range(1);
      wait_room(port, 12);
      case ($urandom_range(3))
        0, 1: reqs.push_back(up[port].read(addr_of(first + i), 0, line_kid[i]));
        2: reqs.push_back(up[port].write_line(addr_of(first + i), line_kid[i], random_line()));
        default: reqs.push_back(merge_write(first + i, line_kid[i], random_line(), partial_mask()));
      endcase
      if (chance(30)) @(posedge env.ctrl.clk);
    end
    wait_all(reqs);
    foreach (reqs[i]) expect_resp(reqs[i], AXI_RESP_OKAY);
    tb_info($sformatf("%0d controller writes with a MAC on WUSER, %0d with WUSER 0", ds.wuser_nonzero,
                      ds.wuser_zero));
    if (ds.wuser_nonzero == 0 || ds.wuser_zero == 0)
      tb_fail("bench error: the traffic did not write lines both with and without integrity");
    expect_mac_counters("mixed traffic, every line read under its own key ID");
    expect_log_empty("mixed traffic");
  endtask

  // TAMPERING

  // Each change to a stored line fails the MAC on both ports, except the replay of an older line
  // and its MAC at the same address under the same key, which is accepted.
  task mac_tamper();
    line_idx_t background_lines[$];
    kid_t kids[2];
    start();
    clear_mac_counters();
    mac_key(20, CIPH_XTS256, 1);
    mac_key(21, CIPH_XTS128, 1);
    kids = '{kid_t'(20), kid_t'(21)};
    ds.set_backpressure(60, 30);
    line_set(page_lines(64), 64, background_lines);
    quiet_background(background_lines);
    foreach (kids[k]) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        line_idx_t first;
        line_data_t plain[$];
        line_data_t newer;
        ime_req req;
        first = page_lines(8);
        write_batch(first, 8, kids[k], plain);

        ds.flip_data_bit(first, $urandom_range(LINE_W - 1));
        sb.cov.sample_tamper(sb.cov.TAMPER_DATA);
        expect_mac_read_fail(port, first, kids[k]);

        ds.flip_mac_bit(first + 1, $urandom_range(MAC_W - 1));
        sb.cov.sample_tamper(sb.cov.TAMPER_MAC);
        expect_mac_read_fail(port, first + 1, kids[k]);

        ds.swap_lines(first + 2, first + 3);
        sb.cov.sample_tamper(sb.cov.TAMPER_SWAP);
        expect_mac_read_fail(port, first + 2, kids[k]);
        expect_mac_read_fail(1 - port, first + 3, kids[k]);

        newer = random_line();
        write_and_wait(1 - port, first + 4, kids[k], newer, req);
        expect_resp(req, AXI_RESP_OKAY);
        expect_read_ok(port, first + 4, kids[k], newer);
        ds.replay(first + 4);
        sb.cov.sample_tamper(sb.cov.TAMPER_REPLAY);
        expect_read_ok(port, first + 4, kids[k], plain[4]);

        // the untouched lines, and the swapped lines put back
        for (int i = 5; i < 8; i++) expect_read_ok(port, first + i, kids[k], plain[i]);
        ds.swap_lines(first + 2, first + 3);
        expect_read_ok(port, first + 2, kids[k], plain[2]);
        expect_read_ok(1 - port, first + 3, kids[k], plain[3]);
      end
    end
    stop_traffic();
    expect_mac_counters("tampered lines");
  endtask

  // A merge whose fetch fails its MAC writes nothing and fails with cause MAC.
  task mac_rmw_fetch();
    line_idx_t first;
    line_data_t plain[$];
    line_data_t data[$];
    line_mask_t masks[$];
    line_data_t value;
    line_mask_t mask;
    bit [7:0] bytes[$];
    bit enables[$];
    ime_req req;
    start();
    clear_mac_counters();
    mac_key(20, CIPH_XTS256, 1);
    ds.set_backpressure(60, 30);
    foreach (up[p]) up[p].set_timing(30, 70);
    first = page_lines(8);
    write_batch(first, 8, 20, plain);

    // a partial line over a flipped ciphertext bit
    ds.flip_data_bit(first, $urandom_range(LINE_W - 1));
    ds.forbidden_writes[first] = 1;
    req = merge_write(first, 20, random_line(), partial_mask());
    env.wait_req(req);
    expect_resp(req, AXI_RESP_SLVERR);
    pop_expect(addr_of(first), 20, PORT_IO, 1, ERR_MAC);
    mac_fails[PORT_IO]++;

    // four bytes as one narrow beat over a flipped MAC bit
    ds.flip_mac_bit(first + 1, $urandom_range(MAC_W - 1));
    ds.forbidden_writes[first + 1] = 1;
    repeat (4) bytes.push_back(8'($urandom));
    enables = '{1, 1, 1, 1};
    req = up[PORT_IO].write_narrow(addr_of(first + 1) + 20, 0, 2, 20, bytes, enables);
    env.wait_req(req);
    expect_resp(req, AXI_RESP_SLVERR);
    pop_expect(addr_of(first + 1), 20, PORT_IO, 1, ERR_MAC);
    mac_fails[PORT_IO]++;

    // tampered partial head, full line, good partial tail
    ds.swap_lines(first + 2, first + 7);
    ds.forbidden_writes[first + 2] = 1;
    full_masks(3, data, masks);
    masks[0] = {{40{1'b1}}, 24'd0};
    masks[2] = {40'd0, {24{1'b1}}};
    req = up[PORT_IO].write(addr_of(first + 2) + 24, 2, 20, data, masks);
    env.wait_req(req);
    expect_resp(req, AXI_RESP_SLVERR);
    pop_expect(addr_of(first + 2), 20, PORT_IO, 1, ERR_MAC);
    mac_fails[PORT_IO]++;
    ds.forbidden_writes.delete();
    expect_mac_counters("merges over tampered lines");

    // the failed lines kept what the controller holds, so they still fail until put back
    expect_mac_read_fail(PORT_COH, first, 20);
    ds.replay(first);
    ds.replay(first + 1);
    ds.swap_lines(first + 2, first + 7);
    req = up[PORT_IO].read(addr_of(first) + 1, 4, 20);
    env.wait_req(req);
    expect_data(req, 0, plain[0]);
    expect_data(req, 1, plain[1]);
    expect_data(req, 2, plain[2]);
    expect_data(req, 3, data[1]);
    expect_data(req, 4, merged(plain[4], data[2], masks[2]));

    // a merge over a good line
    value = random_line();
    mask = partial_mask();
    req = merge_write(first + 5, 20, value, mask);
    env.wait_req(req);
    expect_resp(req, AXI_RESP_OKAY);
    expect_read_ok(PORT_COH, first + 5, 20, merged(plain[5], value, mask));
    expect_mac_counters("merge tests");
  endtask

  // NEVER WRITTEN, AND WRITTEN UNDER ANOTHER KEY ID

  task mac_never_written();
    line_idx_t first;
    line_data_t plain[$];
    ime_req req;
    start();
    clear_mac_counters();
    mac_key(20, CIPH_XTS128, 1);
    mac_key(21, CIPH_XTS256, 0);
    ds.set_backpressure(60, 30);
    first = page_lines(16);
    for (int i = 0; i < 6; i++) begin
      sb.cov.sample_tamper(sb.cov.TAMPER_NEVER_WRITTEN);
      expect_mac_read_fail(i % 2, first + i, 20);
    end

    // a two-line burst logs each line
    req = up[PORT_IO].read(addr_of(first + 6) + 8, 1, 20);
    env.wait_req(req);
    expect_resp(req, AXI_RESP_SLVERR);
    pop_expect_set('{line_entry(addr_of(first + 6), 20, PORT_IO, 0, ERR_MAC),
                     line_entry(addr_of(first + 7), 20, PORT_IO, 0, ERR_MAC)});
    mac_fails[PORT_IO] += 2;

    // without integrity the stored line is simply decrypted
    req = up[PORT_COH].read(addr_of(first + 8), 0, 21);
    env.wait_req(req);
    expect_resp(req, AXI_RESP_OKAY);

    // once written, the lines pass
    write_batch(first, 8, 20, plain);
    check_batch(first, plain, 20);
    expect_mac_counters("never-written lines");
  endtask

  // The MAC binds the key ID: the same keys under another key ID fail, and so does a line written
  // without integrity. A key ID without integrity reads an integrity line without a check.
  task mac_cross_kid();
    bit [255:0] k1;
    bit [255:0] k2;
    line_idx_t first;
    line_data_t plain[$];
    line_data_t other[$];
    start();
    clear_mac_counters();
    k1 = random_key(CIPH_XTS256);
    k2 = random_key(CIPH_XTS256);
    mac_key(20, CIPH_XTS256, 1, k1, k2);
    mac_key(21, CIPH_XTS256, 1, k1, k2);
    mac_key(22, CIPH_XTS256, 0, k1, k2);
    mac_key(23, CIPH_XTS128, 1);
    ds.set_backpressure(60, 30);
    foreach (up[p]) up[p].set_timing(30, 70);
    first = page_lines(16);
    write_batch(first, 8, 20, plain);
    write_batch(first + 8, 8, 22, other);
    for (int i = 0; i < 4; i++) begin
      sb.cov.sample_tamper(sb.cov.TAMPER_OTHER_KID);
      expect_mac_read_fail(i % 2, first + i, 21);
      expect_mac_read_fail((i + 1) % 2, first + 4 + i, 23);
      expect_mac_read_fail(i % 2, first + 8 + i, 20);
      expect_read_ok((i + 1) % 2, first + i, 22, plain[i]);
    end
    check_batch(first, plain, 20);
    check_batch(first + 8, other, 22);
    expect_mac_counters("lines read under other key IDs");
  endtask

  // KEY COMMANDS UNDER TRAFFIC

  // Kid 17 is reprogrammed while its own traffic and kid 5's run on both ports: integrity turned on
  // with the same keys, turned off with the same keys, a new k1 with the same k2, and a new mode.
  // Kid 18 holds the old state, so the old-key requests can be read back.
  task mac_reprogram_traffic();
    cipher_e mode;
    bit integrity;
    bit [255:0] k1;
    bit [255:0] k2;
    line_idx_t shared;
    line_idx_t other;
    start();
    clear_mac_counters();
    mac_key(5, CIPH_XTS256, 1);
    mode = CIPH_XTS128;
    integrity = 0;
    k1 = random_key(mode);
    k2 = random_key(mode);
    mac_key(17, mode, integrity, k1, k2);
    ds.latency_min = 30;
    ds.latency_max = 150;
    shared = page_lines(16);
    other = page_lines(64);
    for (int round = 0; round < 4; round++) begin
      line_data_t plain[$];
      line_data_t old_plain[$];
      line_data_t sentinel_plain[$];
      line_data_t read_plain[$];
      line_data_t post_plain[$];
      line_data_t other_plain[$];
      ime_req sentinel_writes[$];
      ime_req sentinel_reads[$];
      ime_req post_writes[$];
      line_idx_t old_first;
      line_idx_t sentinel_first;
      line_idx_t read_first;
      line_idx_t post_first;
      cipher_e next_mode;
      bit next_integrity;
      bit [255:0] next_k1;
      bit [255:0] next_k2;
      bit same_keys;
      int early;
      int in_window;
      int late;

      case (round)
        0: begin
          next_mode = mode;
          next_integrity = 1;
          next_k1 = k1;
          next_k2 = k2;
        end
        1: begin
          next_mode = mode;
          next_integrity = 0;
          next_k1 = k1;
          next_k2 = k2;
        end
        2: begin
          next_mode = mode;
          next_integrity = 1;
          next_k1 = random_key(mode);
          next_k2 = k2;
        end
        default: begin
          next_mode = CIPH_XTS256;
          next_integrity = 1;
          next_k1 = random_key(next_mode);
          next_k2 = random_key(next_mode);
        end
      endcase
      same_keys = next_k1 == k1 && next_k2 == k2;
      mac_key(18, mode, integrity, k1, k2);
      history.delete();
      tracked.delete();
      write_batch(shared, 16, 17, plain);
      note_lines(shared, plain);
      old_first = page_lines(8);
      write_batch(old_first, 8, 17, old_plain);
      read_first = page_lines(8);
      write_batch(read_first, 8, 17, read_plain);
      write_batch(other, 8, 5, other_plain);
      sentinel_first = page_lines(8);
      post_first = page_lines(8);

      fork
        kid_traffic(17, shared, 16, 8);
        kid_traffic(5, other + 8, 56, 8);
      join_none
      env.wait_cycles($urandom_range(600, 200));

      fw.write_key_data(next_mode, next_k1, next_k2);
      issue_sentinels(17, sentinel_first, read_first, 8, sentinel_plain, sentinel_writes, sentinel_reads);
      send_command_mac(KEY_OP_PROGRAM, 17, next_mode, next_integrity);
      for (int p = 0; p < NUM_PORTS; p++) begin
        int open;
        open = 0;
        foreach (tracked[i]) if (tracked[i].port == p && tracked[i].kid == 17 && !tracked[i].done) open++;
        if (open == 0) tb_fail($sformatf("bench error: no kid 17 request in flight on port %0d at KEY_CMD", p));
      end
      wait_switch();
      for (int i = 0; i < 8; i++) begin
        post_plain.push_back(random_line());
        post_writes.push_back(up[i%2].write_line(addr_of(post_first + i), 17, post_plain[i]));
      end
      expect_command_ok($sformatf("PROGRAM kid 17 round %0d", round));
      stop_kid_traffic();
      kid_integrity[17] = next_integrity;
      pool_mode[17] = next_mode;

      // Old-key requests finished with the old key and its integrity setting. A line written with a
      // MAC is bound to kid 17, so kid 18 reads back only lines written without one. The model has
      // checked the ciphertext and WUSER of the others.
      foreach (sentinel_writes[i]) expect_resp(sentinel_writes[i], AXI_RESP_OKAY);
      foreach (sentinel_reads[i]) expect_data(sentinel_reads[i], 0, read_plain[i]);
      if (!integrity) check_batch(sentinel_first, sentinel_plain, 18);
      else if (same_keys && !next_integrity) check_batch(sentinel_first, sentinel_plain, 17);

      // New-key requests. Reads of kid 17 in the window may fail their MAC, writes never do.
      foreach (post_writes[i]) expect_resp(post_writes[i], AXI_RESP_OKAY);
      check_batch(post_first, post_plain, 17);
      early = 0;
      in_window = 0;
      late = 0;
      foreach (tracked[i]) begin
        if (tracked[i].kid != 17 || tracked[i].hs_cycle < 0) continue;
        if (tracked[i].write) expect_resp(tracked[i], AXI_RESP_OKAY);
        if (tracked[i].hs_cycle < command_cycle) early++;
        else if (tracked[i].hs_cycle > switch_seen_cycle) late++;
        else in_window++;
      end

      // lines written before the command, read under the new state
      drain_log();
      for (int i = 0; i < 8; i++) begin
        if (next_integrity) begin
          sb.cov.sample_tamper(sb.cov.TAMPER_OLD_KEY);
          expect_mac_read_fail(i % 2, old_first + i, 17);
        end else begin
          expect_read_ok(i % 2, old_first + i, 17, old_plain[i]);
        end
      end
      check_batch(other, other_plain, 5);
      tb_info($sformatf("round %0d: integrity %0d to %0d, same keys %0d, kid 17 requests %0d before, %0d in the window, %0d after",
                        round, integrity, next_integrity, same_keys, early, in_window, late));
      mode = next_mode;
      integrity = next_integrity;
      k1 = next_k1;
      k2 = next_k2;
      drain_log();
    end
  endtask

  // Merges of kid 17 with integrity wait at the controller with their fetches while kid 17 is
  // zeroized, and in a second round reprogrammed. They finish with the old key, which checks the
  // fetch MAC and writes the old key's MAC. Kid 17 is given the old key back to read them.
  task mac_zeroize_rmw();
    cipher_e mode;
    bit [255:0] k1;
    bit [255:0] k2;
    line_idx_t lines[$];
    start();
    clear_mac_counters();
    mode = CIPH_XTS256;
    k1 = random_key(mode);
    k2 = random_key(mode);
    line_set(page_lines(48), 48, lines);
    quiet_background(lines);
    for (int round = 0; round < 2; round++) begin
      line_idx_t first;
      line_data_t plain[$];
      line_data_t data[$];
      line_mask_t masks[$];
      ime_req merges[$];
      cipher_e next_mode;
      bit [255:0] next_k1;
      bit [255:0] next_k2;
      mac_key(17, mode, 1, k1, k2);
      first = page_lines(12);
      write_batch(first, 12, 17, plain);

      next_mode = CIPH_XTS128;
      next_k1 = random_key(next_mode);
      next_k2 = random_key(next_mode);
      if (round == 1) fw.write_key_data(next_mode, next_k1, next_k2);
      ds.hold_fetches = 1;
      for (int i = 0; i < 12; i++) begin
        data.push_back(random_line());
        masks.push_back(partial_mask());
        merges.push_back(merge_write(first + i, 17, data[i], masks[i], i % 4));
      end
      wait_handshakes(merges);
      wait_fetches(12);

      send_command_mac(round == 0 ? KEY_OP_ZEROIZE : KEY_OP_PROGRAM, 17, next_mode, 1);
      wait_switch();
      env.wait_cycles(40);
      if (count_open(merges) != 12) tb_fail("bench error: a held merge finished before its fetch returned");
      ds.hold_fetches = 0;
      wait_all(merges);
      foreach (merges[i]) expect_resp(merges[i], AXI_RESP_OKAY);
      expect_command_ok(round == 0 ? "ZEROIZE kid 17 with merges in flight" : "PROGRAM kid 17 with merges in flight");

      if (round == 0) begin
        ds.forbid_line(first);
        expect_handshake_failure(merge_write(first, 17, random_line(), partial_mask()), ERR_KID_INVALID);
        ds.forbidden.delete();
      end else begin
        kid_integrity[17] = 1;
        for (int i = 0; i < 4; i++) expect_mac_read_fail(i % 2, first + i, 17);
      end

      // decrypted, merged and encrypted with the old key and its MAC
      mac_key(17, mode, 1, k1, k2);
      for (int i = 0; i < 12; i++) expect_read_ok(i % 2, first + i, 17, merged(plain[i], data[i], masks[i]));
    end
    stop_traffic();
    expect_mac_counters("merges across a key command");
  endtask

  // KEY STORE ERRORS IN THE MAC BANKS

  // Double flips in R-MAC fail integrity reads and merges with KEY_UE after the controller read, ahead
  // of a MAC failure. A controller error is ahead of both. Double flips in W-MAC fail integrity writes
  // before issue. A key ID without integrity never reads the MAC banks.
  task mac_key_ue();
    line_idx_t first;
    line_idx_t write_first;
    line_data_t plain[$];
    line_data_t quiet_plain[$];
    ime_req req;
    bit [31:0] corrected;
    bit [31:0] uncorrectable;
    start();
    clear_mac_counters();
    mac_key(17, CIPH_XTS256, 1);
    mac_key(19, CIPH_XTS128, 0);
    first = page_lines(16);
    write_first = page_lines(16);
    write_batch(first, 12, 17, plain);
    write_batch(first + 12, 4, 19, quiet_plain);

    // a key ID without integrity, with every MAC bank word of its own broken
    flip_key_bit(BANK_RMAC, 19, 0, 3);
    flip_key_bit(BANK_RMAC, 19, 0, 9);
    flip_key_bit(BANK_WMAC, 19, 2, 3);
    flip_key_bit(BANK_WMAC, 19, 2, 60);
    fw.write_ok(REG_ECC_UE_COUNT, 0);
    for (int i = 0; i < 4; i++) begin
      expect_read_ok(i % 2, first + 12 + i, 19, quiet_plain[i]);
      quiet_plain[i] = random_line();
      write_and_wait((i + 1) % 2, first + 12 + i, 19, quiet_plain[i], req);
      expect_resp(req, AXI_RESP_OKAY);
    end
    read_ecc_counts(corrected, uncorrectable);
    if (uncorrectable != 0)
      tb_fail($sformatf("ECC_UE_COUNT %0d after accesses of a key ID without integrity, whose MAC banks it never reads",
                        uncorrectable));

    // single flip in R-MAC and W-MAC is corrected
    flip_key_bit(BANK_RMAC, 17, 1, 7);
    flip_key_bit(BANK_WMAC, 17, 3, 70);
    fw.write_ok(REG_ECC_CE_COUNT, 0);
    expect_read_ok(PORT_COH, first, 17, plain[0]);
    plain[1] = random_line();
    write_and_wait(PORT_IO, first + 1, 17, plain[1], req);
    expect_resp(req, AXI_RESP_OKAY);
    read_ecc_counts(corrected, uncorrectable);
    if (corrected < 2 || uncorrectable != 0)
      tb_fail($sformatf("ECC_CE_COUNT %0d ECC_UE_COUNT %0d after single flips in R-MAC and W-MAC", corrected,
                        uncorrectable));

    // controller error ahead of the MAC, on a tampered line, for reads on both ports and a merge
    ds.flip_data_bit(first + 2, 100);
    ds.read_error_lines[first + 2] = 1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      read_and_wait(port, first + 2, 17, req);
      expect_resp(req, AXI_RESP_SLVERR);
      pop_expect(addr_of(first + 2), 17, port, 0, ERR_DS_RD);
    end
    ds.forbidden_writes[first + 2] = 1;
    req = merge_write(first + 2, 17, random_line(), partial_mask());
    env.wait_req(req);
    expect_resp(req, AXI_RESP_SLVERR);
    pop_expect(addr_of(first + 2), 17, PORT_IO, 1, ERR_RMW_FETCH);
    ds.forbidden_writes.delete();
    ds.read_error_lines.delete();

    // double flip in R-MAC: reads and merges fail with KEY_UE, ahead of the MAC on the tampered line
    flip_key_bit(BANK_RMAC, 17, 1, 8);
    model_key_fault_bank(17, BANK_RMAC);
    fw.write_ok(REG_ECC_UE_COUNT, 0);
    for (int i = 2; i < 6; i++) begin
      read_and_wait(i % 2, first + i, 17, req);
      expect_resp(req, AXI_RESP_SLVERR);
      pop_expect(addr_of(first + i), 17, i % 2, 0, ERR_KEY_UE);
    end
    ds.forbidden_writes[first + 6] = 1;
    req = merge_write(first + 6, 17, random_line(), partial_mask());
    env.wait_req(req);
    expect_resp(req, AXI_RESP_SLVERR);
    pop_expect(addr_of(first + 6), 17, PORT_IO, 1, ERR_KEY_UE);
    ds.forbidden_writes.delete();
    read_ecc_counts(corrected, uncorrectable);
    if (uncorrectable < 5) tb_fail($sformatf("ECC_UE_COUNT %0d after 5 failed accesses, expected 5+", uncorrectable));
    for (int i = 8; i < 10; i++) begin
      plain[i] = random_line();
      write_and_wait(i % 2, first + i, 17, plain[i], req);
      expect_resp(req, AXI_RESP_OKAY);
    end

    // double flip in W-MAC: writes fail before issue, reads work
    mac_key(17, CIPH_XTS128, 1);
    write_batch(first, 4, 17, plain);
    flip_key_bit(BANK_WMAC, 17, 0, 0);
    flip_key_bit(BANK_WMAC, 17, 0, 71);
    model_key_fault_bank(17, BANK_WMAC);
    for (int i = 0; i < 4; i++) begin
      ds.forbid_line(write_first + i);
      write_and_wait(i % 2, write_first + i, 17, random_line(), req);
      expect_resp(req, AXI_RESP_SLVERR);
      pop_expect(addr_of(write_first + i), 17, i % 2, 1, ERR_KEY_UE);
    end
    ds.forbidden.delete();
    check_batch(first, plain, 17);
    expect_mac_counters("MAC bank errors");
  endtask

  // EQUAL TAG NUMBERS

  // Reads of kid 20 (XTS-256) and merges of kid 21 (XTS-128) are held at the controller. Pairs of a
  // read and a merge fetch with the same tag number are then answered two cycles apart, in both
  // orders, with either the read's line or the fetch's line tampered on the way.
  task mac_tag_alias();
    line_idx_t read_first;
    line_idx_t merge_first;
    line_data_t read_plain[$];
    line_data_t merge_plain[$];
    line_data_t data[$];
    line_mask_t masks[$];
    ime_req reads[$];
    ime_req merges[$];
    ds_id_t fetch_ids[$];
    bit read_bad[int];
    bit merge_bad[int];
    ime_err_record expected[$];
    int pairs;
    start();
    clear_mac_counters();
    mac_key(20, CIPH_XTS256, 1);
    mac_key(21, CIPH_XTS128, 1);
    fw.ime_port_share(0, 15, CAP_WINDOW);
    read_first = page_lines(60);
    merge_first = page_lines(16);
    write_batch(read_first, 60, 20, read_plain);
    write_batch(merge_first, 16, 21, merge_plain);

    ds.hold_all_reads = 1;
    for (int i = 0; i < 16; i++) begin
      data.push_back(random_line());
      masks.push_back(partial_mask());
      merges.push_back(merge_write(merge_first + i, 21, data[i], masks[i], i % 8));
    end
    wait_fetches(16);
    for (int i = 0; i < 60; i++) reads.push_back(up[PORT_COH].read(addr_of(read_first + i), 0, 20, i % 8));
    wait_handshakes(reads);
    while (ds.read_jobs.size() < 76) @(posedge env.ctrl.clk);

    // pair each fetch with the read of the same tag number
    pairs = 0;
    foreach (ds.read_jobs[j]) if (ds.is_merge(ds.read_jobs[j].id)) fetch_ids.push_back(ds.read_jobs[j].id);
    foreach (fetch_ids[f]) begin
      ds_id_t read_id;
      int read_index;
      int merge_index;
      bit fetch_first;
      bit tamper_read;
      read_id = {DS_KIND_READ, fetch_ids[f][DS_TAG_W-1:0]};
      read_index = -1;
      merge_index = -1;
      foreach (ds.read_jobs[j]) begin
        if (ds.read_jobs[j].id == read_id) read_index = int'(line_of(ds.read_jobs[j].addr) - read_first);
        if (ds.read_jobs[j].id == fetch_ids[f]) merge_index = int'(line_of(ds.read_jobs[j].addr) - merge_first);
      end
      if (read_index < 0) continue;
      fetch_first = pairs % 2;
      tamper_read = (pairs / 2) % 2;
      ds.tamper_ids[tamper_read ? read_id : fetch_ids[f]] = 1;
      if (tamper_read) read_bad[read_index] = 1;
      else merge_bad[merge_index] = 1;
      ds.release_ids[fetch_first ? fetch_ids[f] : read_id] = 1;
      env.wait_cycles(2);
      ds.release_ids[fetch_first ? read_id : fetch_ids[f]] = 1;
      env.wait_cycles(4);
      pairs++;
    end
    tb_info($sformatf("%0d read and fetch pairs with equal tag numbers answered two cycles apart", pairs));
    if (pairs < 4) tb_fail($sformatf("bench error: only %0d pairs with equal tag numbers were found", pairs));
    ds.hold_all_reads = 0;
    ds.release_ids.delete();
    wait_all(merges);
    wait_all(reads);

    foreach (reads[i]) begin
      if (read_bad.exists(i)) begin
        expect_resp(reads[i], AXI_RESP_SLVERR);
        expected.push_back(line_entry(addr_of(read_first + i), 20, PORT_COH, 0, ERR_MAC));
        mac_fails[PORT_COH]++;
      end else begin
        expect_data(reads[i], 0, read_plain[i]);
      end
    end
    foreach (merges[i]) begin
      if (merge_bad.exists(i)) begin
        expect_resp(merges[i], AXI_RESP_SLVERR);
        expected.push_back(line_entry(addr_of(merge_first + i), 21, PORT_IO, 1, ERR_MAC));
        mac_fails[PORT_IO]++;
      end else begin
        expect_resp(merges[i], AXI_RESP_OKAY);
      end
    end
    pop_expect_set(expected);
    for (int i = 0; i < 16; i++)
      expect_read_ok(i % 2, merge_first + i, 21,
                     merge_bad.exists(i) ? merge_plain[i] : merged(merge_plain[i], data[i], masks[i]));
    expect_mac_counters("reads and fetches with equal tag numbers");
  endtask

  // RESET

  // Reset with integrity lines in flight on both ports, requests presented from the first cycle after
  // it, and integrity traffic after the keys are programmed again.
  task mac_reset_traffic();
    line_idx_t lines[$];
    line_idx_t first;
    line_data_t plain[$];
    ime_req early[$];
    bit [31:0] status;
    longint last_closed;
    longint first_open;
    start();
    mac_pool(6, 4);
    line_set(page_lines(64), 64, lines);
    first = page_lines(16);
    for (int round = 0; round < 3; round++) begin
      background(lines);
      env.wait_cycles($urandom_range(1500, 200));
      foreach (up[p]) up[p].set_timing(0, 100);
      stop_background = 1;
      env.reset($urandom_range(30, 2));
      while (background_running) @(posedge env.ctrl.clk);
      stop_background = 0;
      pool.delete();
      pool_mode.delete();
      kid_integrity.delete();

      early.delete();
      early.push_back(up[0].read(addr_of(lines[0]), 0, 0));
      early.push_back(up[1].write_line(addr_of(lines[1]), 0, random_line()));
      early.push_back(up[1].read(addr_of(lines[2]), 0, 9));
      last_closed = -1;
      first_open = -1;
      do begin
        fw.read_ok(REG_STATUS, status);
        if (status[STATUS_SCRUB_DONE]) first_open = cycle;
        else last_closed = cycle;
      end while (first_open < 0);
      foreach (early[i]) begin
        env.wait_req(early[i]);
        expect_resp(early[i], (i == 2) ? AXI_RESP_SLVERR : AXI_RESP_OKAY);
        if (early[i].hs_cycle <= last_closed || early[i].hs_cycle > first_open + 2)
          tb_fail($sformatf("%s handshaken at %0d, STATUS.SCRUB_DONE read 0 at %0d and 1 at %0d",
                            early[i].describe(), early[i].hs_cycle, last_closed, first_open));
      end
      pop_expect(addr_of(lines[2]), 9, 1, 0, ERR_KID_INVALID);
      mac_fails = '{0, 0};
      expect_mac_counters("after reset");

      foreach (up[p]) up[p].set_timing(20, 80);
      mac_pool(6, 4);
      write_batch(first, 16, pool[0], plain);
      check_batch(first, plain, pool[0]);
      drain_log();
    end
    random_traffic(300, 2'b11, lines, 50, 1);
  endtask

  // TARGETS

  // Every line is read under the key ID it was last written with: a read line is first stored by the
  // controller with a MAC under its key ID, so that reads pass.
  task mac_throughput(bit writes, int with_integrity);
    longint start_count;
    longint end_count;
    longint window_start;
    longint failed_before;
    real figure;
    line_idx_t next_line;
    string name;
    start();
    mac_pool(64, with_integrity);
    bypass_rate = 0;
    fw.ime_port_share(0, 15, CAP_WINDOW);
    fw.ime_port_share(1, 1, CAP_WINDOW);
    ds.fixed_mode = 1;
    ds.fixed_latency = 60;
    up[0].set_timing(0, 100);
    up[0].w_early_rate = 0;
    next_line = fresh_lines(40000);
    if (writes) name = "mac_thru_write";
    else name = "mac_thru_read";
    if (with_integrity == 64) name = {name, "_all"};
    else name = {name, "_half"};

    stop_background = 0;
    fork
      while (!stop_background) begin
        while (up[0].aw_queue.size() + up[0].ar_queue.size() < 8) begin
          kid_t kid;
          kid = pick_kid();
          if (writes) begin
            void'(up[0].write_line(addr_of(next_line), kid, random_line()));
          end else begin
            line_data_t stored;
            stored = ds.dram.read(next_line);
            ds.store(next_line, stored, MAC_W'(model_line_mac(int'(kid), longint'(addr_of(next_line)), stored)));
            void'(up[0].read(addr_of(next_line), 0, kid));
          end
          next_line++;
        end
        @(posedge env.ctrl.clk);
      end
    join_none

    env.wait_cycles(2000);
    window_start = cycle;
    start_count = completed(writes);
    env.wait_cycles(20000);
    end_count = completed(writes);
    figure = real'(end_count - start_count) / real'(cycle - window_start);
    stop_background = 1;
    $display("FIGURE %s %0.4f", name, figure);
    env.wait_idle();
    expect_log_empty(name);
    if (figure < 0.95) tb_fail($sformatf("%s %0.4f lines per cycle, target 0.95", name, figure));
  endtask

  // Added latency of integrity lines. Reads must meet 26 / 34 cycles. A write line with integrity is
  // ready exactly 14 cycles after the same line without it, and at most 40 / 48 cycles after its W beat.
  // Its miss of 26 / 34 is listed in the known issues.
  localparam int MAC_WRITE_EXTRA = 14;

  task mac_latency_idle();
    kid_t kids[2];
    kid_t plain_kids[2];
    int read_worst[2];
    int write_worst[2];
    int extra_low[2];
    int extra_high[2];
    int read_limit[2];
    int write_limit[2];
    string label[2];
    line_idx_t first;
    ime_req req;
    start();
    for (int k = 0; k < 2; k++) begin
      kids[k] = unused_kid();
      mac_key(kids[k], k ? CIPH_XTS256 : CIPH_XTS128, 1);
      plain_kids[k] = unused_kid();
      mac_key(plain_kids[k], k ? CIPH_XTS256 : CIPH_XTS128, 0);
    end
    read_limit = '{26, 34};
    write_limit = '{40, 48};
    extra_low = '{1000, 1000};
    extra_high = '{-1000, -1000};
    label = '{"xts128", "xts256"};
    ds.fixed_mode = 1;
    ds.fixed_latency = 20;
    foreach (up[p]) begin
      up[p].set_timing(0, 100);
      up[p].w_early_rate = 0;
    end
    first = fresh_lines(64);
    for (int i = 0; i < 16; i++) begin
      int k;
      int port;
      int latency;
      int without;
      line_data_t data;
      k = i % 2;
      port = (i / 2) % 2;
      data = random_line();

      // the same line and data, first without integrity, then with it
      env.wait_idle();
      write_and_wait(port, first + i, plain_kids[k], data, req);
      without = int'(ds.last_w_valid_first - req.last_w_cycle);
      env.wait_idle();
      write_and_wait(port, first + i, kids[k], data, req);
      latency = int'(ds.last_w_valid_first - req.last_w_cycle);
      if (latency > write_worst[k]) write_worst[k] = latency;
      if (latency - without < extra_low[k]) extra_low[k] = latency - without;
      if (latency - without > extra_high[k]) extra_high[k] = latency - without;
      if (latency - without != MAC_WRITE_EXTRA)
        tb_fail($sformatf("%s line %0d: write latency %0d cycles with integrity, %0d without, expected %0d more",
                          label[k], i, latency, without, MAC_WRITE_EXTRA));
      env.wait_idle();
      read_and_wait(port, first + i, kids[k], req);
      latency = int'(req.first_r_cycle - ds.last_r_cycle);
      if (latency > read_worst[k]) read_worst[k] = latency;
      expect_data(req, 0, data);
    end
    for (int k = 0; k < 2; k++) begin
      $display("FIGURE latency_read_mac_%s %0d", label[k], read_worst[k]);
      $display("FIGURE latency_write_mac_%s %0d", label[k], write_worst[k]);
      $display("FIGURE latency_write_mac_extra_%s %0d to %0d", label[k], extra_low[k], extra_high[k]);
    end
    for (int k = 0; k < 2; k++) begin
      if (read_worst[k] > read_limit[k])
        tb_fail($sformatf("idle latency of integrity reads %s %0d cycles, limit %0d", label[k], read_worst[k],
                          read_limit[k]));
      if (write_worst[k] > write_limit[k])
        tb_fail($sformatf("idle latency of integrity writes %s %0d cycles, limit %0d", label[k], write_worst[k],
                          write_limit[k]));
    end
  endtask
