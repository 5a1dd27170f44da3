  // KEY COMMANDS UNDER TRAFFIC

  localparam int KEY_STS_SWITCHED = 1;
  localparam int KEY_STS_KID = 16;

  typedef line_data_t line_list_t[$];

  longint command_cycle = -1;  // edge that took the last KEY_CMD write
  longint switch_seen_cycle = -1;  // first KEY_STS read of that command with SWITCHED set
  ime_req tracked[$];  // requests of the traffic generators
  line_list_t history[line_idx_t];  // plaintexts written to a line under the key being checked
  bit paused[kid_t];
  bit traffic_stop;
  int traffic_running;

  // First line of count lines inside one 4 KB page
  function line_idx_t page_lines(int count);
    line_idx_t first;
    first = fresh_lines(count + 64);
    return {first[LINE_IDX_W-1:6] + 1'b1, 6'd0};
  endfunction

  task install_key(kid_t kid, cipher_e mode, bit [255:0] k1, bit [255:0] k2);
    int code;
    fw.ime_key_program(kid, mode, k1, k2, code);
    if (code != 0) tb_fail($sformatf("ime_key_program kid %0d %s returned code %0d", kid, mode_name(mode), code));
    pool_mode[kid] = mode;
  endtask

  task send_command(key_op_e op, kid_t kid, cipher_e mode);
    ime_apb_txn txn;
    txn = new();
    txn.write = 1;
    txn.addr = REG_KEY_CMD;
    txn.wdata = fw.key_cmd_word(op, kid, mode);
    switch_seen_cycle = -1;
    fw.apb.run(txn);
    if (txn.slverr) tb_fail($sformatf("PSLVERR on KEY_CMD %s for kid %0d", op.name(), kid));
    command_cycle = txn.cycle;
  endtask

  task read_key_status(output bit [31:0] status);
    ime_apb_txn txn;
    txn = new();
    txn.write = 0;
    txn.addr = REG_KEY_STS;
    fw.apb.run(txn);
    if (txn.slverr) tb_fail("PSLVERR on a read of KEY_STS");
    status = txn.rdata;
    if (status[KEY_STS_SWITCHED] && switch_seen_cycle < 0) switch_seen_cycle = txn.cycle;
  endtask

  task wait_switch();
    bit [31:0] status;
    longint start;
    start = cycle;
    do begin
      read_key_status(status);
      if (cycle - start > fw.poll_limit) tb_fail("KEY_STS.SWITCHED never set");
    end while (!status[KEY_STS_SWITCHED] && status[KEY_STS_BUSY]);
  endtask

  task wait_command(output int code, output bit error, output bit [31:0] status);
    longint start;
    start = cycle;
    do begin
      read_key_status(status);
      if (cycle - start > fw.poll_limit) tb_fail($sformatf("key command still busy after %0d cycles", fw.poll_limit));
    end while (status[KEY_STS_BUSY]);
    code = status[KEY_STS_CODE+:4];
    error = status[KEY_STS_ERROR];
  endtask

  task expect_command_ok(string what);
    int code;
    bit error;
    bit [31:0] status;
    wait_command(code, error, status);
    if (error || code != 0) tb_fail($sformatf("%s ended with KEY_STS %h", what, status));
    if (switch_seen_cycle < 0) tb_fail($sformatf("%s ended without KEY_STS.SWITCHED", what));
  endtask

  // TRAFFIC HELPERS

  task write_batch(line_idx_t first, int count, kid_t kid, ref line_data_t plain[$]);
    ime_req reqs[$];
    plain.delete();
    for (int i = 0; i < count; i++) begin
      plain.push_back(random_line());
      reqs.push_back(up[i%2].write_line(addr_of(first + i), kid, plain[i]));
    end
    foreach (reqs[i]) env.wait_req(reqs[i]);
    foreach (reqs[i]) expect_resp(reqs[i], AXI_RESP_OKAY);
  endtask

  task check_batch(line_idx_t first, line_data_t plain[$], kid_t kid);
    ime_req reqs[$];
    foreach (plain[i]) reqs.push_back(up[(i+1)%2].read(addr_of(first + i), 0, kid));
    foreach (reqs[i]) env.wait_req(reqs[i]);
    foreach (reqs[i]) expect_data(reqs[i], 0, plain[i]);
  endtask

  task wait_handshakes(ime_req reqs[$]);
    foreach (reqs[i]) while (reqs[i].hs_cycle < 0) @(posedge env.ctrl.clk);
  endtask

  task wait_all(ime_req reqs[$]);
    foreach (reqs[i]) env.wait_req(reqs[i]);
  endtask

  function int count_open(ime_req reqs[$]);
    int open;
    open = 0;
    foreach (reqs[i]) if (!reqs[i].done) open++;
    return open;
  endfunction

  // A random read or full-line write inside count lines from a page-aligned first line
  function ime_req random_request(int port, kid_t kid, line_idx_t first, int count);
    line_idx_t line;
    int len;
    line_data_t beats[$];
    line_mask_t masks[$];
    line = first + $urandom_range(count - 1);
    len = 0;
    if (port == PORT_IO) begin
      len = $urandom_range(3);
      if (int'(line - first) + len >= count) len = count - 1 - int'(line - first);
    end
    if (chance(50)) return up[port].read(addr_of(line), len, kid);
    for (int b = 0; b <= len; b++) begin
      beats.push_back(random_line());
      masks.push_back('1);
    end
    return up[port].write(addr_of(line), len, kid, beats, masks);
  endfunction

  task kid_traffic(kid_t kid, line_idx_t first, int count, int limit);
    ime_req mine[$];
    int open[NUM_PORTS];
    traffic_running++;
    while (!traffic_stop) begin
      for (int i = mine.size() - 1; i >= 0; i--) if (mine[i].done) mine.delete(i);
      open = '{0, 0};
      foreach (mine[i]) open[mine[i].port]++;
      for (int p = 0; p < NUM_PORTS; p++) begin
        ime_req req;
        if (paused.exists(kid) || open[p] >= limit || chance(50)) continue;
        req = random_request(p, kid, first, count);
        mine.push_back(req);
        tracked.push_back(req);
      end
      @(posedge env.ctrl.clk);
    end
    traffic_running--;
  endtask

  task stop_kid_traffic();
    traffic_stop = 1;
    while (traffic_running != 0) @(posedge env.ctrl.clk);
    env.wait_idle();
    traffic_stop = 0;
  endtask

  task wait_kid_done(kid_t kid);
    foreach (tracked[i]) if (tracked[i].kid == kid) env.wait_req(tracked[i]);
  endtask

  // Data of every OKAY write of kid in tracked, by line
  function void record_writes(kid_t kid);
    foreach (tracked[i]) begin
      if (!tracked[i].write || tracked[i].kid != kid || !tracked[i].done || tracked[i].b_resp != AXI_RESP_OKAY)
        continue;
      for (int b = 0; b < tracked[i].beats(); b++) history[line_of(tracked[i].addr) + b].push_back(tracked[i].data[b]);
    end
  endfunction

  function bit known_value(line_idx_t line, line_data_t value);
    line_list_t values;
    if (!history.exists(line)) return 0;
    values = history[line];
    foreach (values[i]) if (values[i] == value) return 1;
    return 0;
  endfunction

  function void note_lines(line_idx_t first, line_data_t plain[$]);
    foreach (plain[i]) history[first + i].push_back(plain[i]);
  endfunction

  // Requests handshaken before the KEY_CMD write that must finish with the old key
  task issue_sentinels(kid_t kid, line_idx_t write_first, line_idx_t read_first, int count,
                       ref line_data_t write_plain[$], ref ime_req writes[$], ref ime_req reads[$]);
    write_plain.delete();
    writes.delete();
    reads.delete();
    for (int i = 0; i < count; i++) begin
      write_plain.push_back(random_line());
      writes.push_back(up[i%2].write_line(addr_of(write_first + i), kid, write_plain[i]));
      reads.push_back(up[(i+1)%2].read(addr_of(read_first + i), 0, kid));
    end
    wait_handshakes(writes);
    wait_handshakes(reads);
  endtask

  // Every request of kid handshaken before the KEY_CMD write succeeds, and every one handshaken
  // after software saw SWITCHED fails if the command was a zeroize.
  function void check_window(kid_t kid, bit zeroized, ref int early, ref int in_window, ref int late);
    foreach (tracked[i]) begin
      ime_req req;
      req = tracked[i];
      if (req.kid != kid || req.hs_cycle < 0) continue;
      if (req.hs_cycle < command_cycle) begin
        early++;
        expect_resp(req, AXI_RESP_OKAY);
      end else if (req.hs_cycle > switch_seen_cycle) begin
        late++;
        expect_resp(req, zeroized ? AXI_RESP_SLVERR : AXI_RESP_OKAY);
      end else begin
        in_window++;
      end
    end
  endfunction

  // KEY REPROGRAM UNDER TRAFFIC

  task key_reprogram_traffic();
    cipher_e next_modes[4];
    cipher_e mode;
    cipher_e next_mode;
    bit [255:0] k1;
    bit [255:0] k2;
    bit [255:0] next_k1;
    bit [255:0] next_k2;
    line_idx_t shared;
    line_idx_t other;
    start();
    program_key(5, CIPH_XTS128);
    mode = CIPH_XTS128;
    k1 = random_key(mode);
    k2 = random_key(mode);
    install_key(17, mode, k1, k2);
    next_modes = '{CIPH_XTS256, CIPH_XTS128, CIPH_XTS256, CIPH_XTS256};
    ds.latency_min = 30;
    ds.latency_max = 150;
    shared = page_lines(16);
    other = page_lines(64);

    foreach (next_modes[round]) begin
      line_data_t plain[$];
      line_data_t sentinel_plain[$];
      line_data_t read_plain[$];
      line_data_t post_plain[$];
      ime_req sentinel_writes[$];
      ime_req sentinel_reads[$];
      ime_req post_writes[$];
      line_idx_t sentinel_first;
      line_idx_t read_first;
      line_idx_t post_first;
      int in_flight;
      int early;
      int in_window;
      int late;
      int new_key_lines;

      // kid 18 keeps the key that kid 17 is about to lose
      install_key(18, mode, k1, k2);
      history.delete();
      tracked.delete();
      write_batch(shared, 16, 17, plain);
      note_lines(shared, plain);
      read_first = page_lines(8);
      write_batch(read_first, 8, 17, read_plain);
      sentinel_first = page_lines(8);
      post_first = page_lines(8);

      fork
        kid_traffic(17, shared, 16, 8);
        kid_traffic(5, other, 64, 8);
      join_none
      env.wait_cycles($urandom_range(600, 200));

      next_mode = next_modes[round];
      next_k1 = random_key(next_mode);
      next_k2 = random_key(next_mode);
      fw.write_key_data(next_mode, next_k1, next_k2);
      issue_sentinels(17, sentinel_first, read_first, 8, sentinel_plain, sentinel_writes, sentinel_reads);
      send_command(KEY_OP_PROGRAM, 17, next_mode);
      in_flight = count_open(sentinel_writes) + count_open(sentinel_reads);
      for (int p = 0; p < NUM_PORTS; p++) begin
        int open;
        open = 0;
        foreach (tracked[i]) if (tracked[i].port == p && tracked[i].kid == 17 && !tracked[i].done) open++;
        if (open == 0) tb_fail($sformatf("bench error: no kid 17 request in flight on port %0d at KEY_CMD", p));
      end
      if (in_flight == 0) tb_fail("bench error: every old-key request finished before KEY_CMD");

      // new-key writes while the old ones drain
      wait_switch();
      for (int i = 0; i < 8; i++) begin
        post_plain.push_back(random_line());
        post_writes.push_back(up[i%2].write_line(addr_of(post_first + i), 17, post_plain[i]));
      end
      expect_command_ok($sformatf("PROGRAM kid 17 %s", mode_name(next_mode)));
      stop_kid_traffic();

      // old-key requests
      foreach (sentinel_writes[i]) expect_resp(sentinel_writes[i], AXI_RESP_OKAY);
      foreach (sentinel_reads[i]) expect_data(sentinel_reads[i], 0, read_plain[i]);
      check_batch(sentinel_first, sentinel_plain, 18);

      // new-key requests
      foreach (post_writes[i]) expect_resp(post_writes[i], AXI_RESP_OKAY);
      check_batch(post_first, post_plain, 17);
      early = 0;
      in_window = 0;
      late = 0;
      check_window(17, 0, early, in_window, late);

      // Each shared line must read back under exactly one of the two keys.
      record_writes(17);
      new_key_lines = 0;
      for (int i = 0; i < 16; i++) begin
        ime_req by_new;
        ime_req by_old;
        bit new_ok;
        bit old_ok;
        read_and_wait(i % 2, shared + i, 17, by_new);
        read_and_wait((i + 1) % 2, shared + i, 18, by_old);
        expect_resp(by_new, AXI_RESP_OKAY);
        expect_resp(by_old, AXI_RESP_OKAY);
        new_ok = known_value(shared + i, by_new.r_data[0]);
        old_ok = known_value(shared + i, by_old.r_data[0]);
        if (new_ok == old_ok)
          tb_fail($sformatf("line %h after PROGRAM kid 17: written data seen under the new key %0d, old key %0d",
                            shared + i, new_ok, old_ok));
        if (new_ok) new_key_lines++;
      end
      tb_info($sformatf("round %0d %s to %s: %0d old-key requests open at KEY_CMD", round, mode_name(mode),
                        mode_name(next_mode), in_flight));
      tb_info($sformatf("kid 17 requests %0d before, %0d in the window, %0d after, %0d of 16 lines on the new key",
                        early, in_window, late, new_key_lines));
      mode = next_mode;
      k1 = next_k1;
      k2 = next_k2;
    end
  endtask

  // KEY ZEROIZE UNDER TRAFFIC

  task key_zeroize_traffic();
    bit [255:0] k1;
    bit [255:0] k2;
    line_idx_t shared;
    line_idx_t other;
    line_idx_t read_first;
    line_idx_t sentinel_first;
    line_idx_t after_first;
    line_data_t plain[$];
    line_data_t read_plain[$];
    line_data_t sentinel_plain[$];
    ime_req sentinel_writes[$];
    ime_req sentinel_reads[$];
    ime_req after_reqs[$];
    ime_req req;
    int in_flight;
    int early;
    int in_window;
    int late;
    start();
    program_key(5, CIPH_XTS128);
    k1 = random_key(CIPH_XTS256);
    k2 = random_key(CIPH_XTS256);
    install_key(17, CIPH_XTS256, k1, k2);
    install_key(18, CIPH_XTS256, k1, k2);
    ds.latency_min = 30;
    ds.latency_max = 150;
    shared = page_lines(16);
    other = page_lines(64);
    read_first = page_lines(8);
    sentinel_first = page_lines(8);
    after_first = page_lines(16);
    for (int i = 0; i < 16; i++) ds.forbid_line(after_first + i);

    write_batch(shared, 16, 17, plain);
    note_lines(shared, plain);
    write_batch(read_first, 8, 17, read_plain);
    fork
      kid_traffic(17, shared, 16, 6);
      kid_traffic(5, other, 64, 8);
    join_none
    env.wait_cycles($urandom_range(600, 200));

    issue_sentinels(17, sentinel_first, read_first, 8, sentinel_plain, sentinel_writes, sentinel_reads);
    send_command(KEY_OP_ZEROIZE, 17, CIPH_BYPASS);
    in_flight = count_open(sentinel_writes) + count_open(sentinel_reads);
    if (in_flight == 0) tb_fail("bench error: every old-key request finished before KEY_CMD");
    wait_switch();
    paused[17] = 1;

    // after SWITCHED, kid 17 fails at the handshake and never reaches the controller
    for (int i = 0; i < 4; i++) begin
      after_reqs.push_back(up[i%2].read(addr_of(after_first + i), 0, 17));
      after_reqs.push_back(up[(i+1)%2].write_line(addr_of(after_first + 8 + i), 17, random_line()));
    end
    expect_command_ok("ZEROIZE kid 17");
    wait_all(after_reqs);
    wait_kid_done(17);
    drain_log();
    for (int i = 4; i < 8; i++) begin
      after_reqs.push_back(up[i%2].read(addr_of(after_first + i), 0, 17));
      after_reqs.push_back(up[(i+1)%2].write_line(addr_of(after_first + 8 + i), 17, random_line()));
    end
    req = up[PORT_IO].read(addr_of(after_first + 4), 3, 17);
    after_reqs.push_back(req);
    wait_all(after_reqs);
    foreach (after_reqs[i]) expect_resp(after_reqs[i], AXI_RESP_SLVERR);
    drain_log();
    stop_kid_traffic();

    foreach (sentinel_writes[i]) expect_resp(sentinel_writes[i], AXI_RESP_OKAY);
    foreach (sentinel_reads[i]) expect_data(sentinel_reads[i], 0, read_plain[i]);
    early = 0;
    in_window = 0;
    late = 0;
    check_window(17, 1, early, in_window, late);

    // Kid 18 holds the old key, so every line written by kid 17 must read back as written.
    check_batch(sentinel_first, sentinel_plain, 18);
    record_writes(17);
    for (int i = 0; i < 16; i++) begin
      read_and_wait(i % 2, shared + i, 18, req);
      expect_resp(req, AXI_RESP_OKAY);
      if (!known_value(shared + i, req.r_data[0]))
        tb_fail($sformatf("line %h read under the old key returns %s, which kid 17 never wrote", shared + i,
                          line_text(req.r_data[0])));
    end
    tb_info($sformatf("%0d old-key requests open at KEY_CMD, kid 17 requests %0d before, %0d in the window, %0d after",
                      in_flight, early, in_window, late));
  endtask

  // KEY SWITCH INSIDE A BURST

  // Uses up the port 1 token bucket with kid 0 writes, so the next line waits for a token.
  task empty_bucket(line_idx_t scratch);
    ime_req req;
    longint start;
    for (int n = 0; n < 40; n++) begin
      start = cycle;
      write_and_wait(PORT_IO, scratch + n, 0, random_line(), req);
      if (cycle - start > 400) return;
    end
    tb_fail("bench error: port 1 never waited for a token with CAP 2");
  endtask

  // Kid 17 holds k1 and k2 in mode. A PROGRAM installs the XTS-256 next key.
  task burst_straddle(key_op_e op, cipher_e mode, bit [255:0] k1, bit [255:0] k2, bit [255:0] next_k1,
                      bit [255:0] next_k2);
    line_idx_t first;
    line_data_t beats[$];
    line_mask_t masks[$];
    ime_req burst;
    ime_req req;
    bit [31:0] base;
    bit [31:0] value;
    bit [31:0] at_switch;
    longint start;
    install_key(18, mode, k1, k2);
    first = page_lines(8);

    // port 1 throttled to 2 lines per 4,096 cycles
    fw.ime_port_share(PORT_IO, 1, 2);
    empty_bucket(page_lines(40));
    if (op == KEY_OP_PROGRAM) fw.write_key_data(CIPH_XTS256, next_k1, next_k2);
    fw.read_ok(REG_PORT1_WR_LINES, base);
    full_masks(4, beats, masks);
    burst = up[PORT_IO].write(addr_of(first), 3, 17, beats, masks);
    start = cycle;
    do begin
      fw.read_ok(REG_PORT1_WR_LINES, value);
      if (cycle - start > 3 * CAP_WINDOW) tb_fail("no line of the four-line burst admitted with CAP 2");
    end while (value == base);

    // switch while the rest of the burst waits for tokens
    send_command(op, 17, op == KEY_OP_PROGRAM ? CIPH_XTS256 : CIPH_BYPASS);
    wait_switch();
    fw.read_ok(REG_PORT1_WR_LINES, at_switch);
    fw.ime_port_share(PORT_IO, 1, CAP_WINDOW);
    expect_command_ok($sformatf("%s kid 17", op.name()));
    env.wait_req(burst);
    tb_info($sformatf("%s: AW at %0d, last W at %0d, KEY_CMD at %0d, SWITCHED seen at %0d", op.name(),
                      burst.hs_cycle, burst.last_w_cycle, command_cycle, switch_seen_cycle));
    tb_info($sformatf("%0d of 4 lines admitted when SWITCHED was seen", at_switch - base));
    if (at_switch - base >= 4) tb_fail("bench error: all four lines were admitted before the switch");

    // all four lines under the old key, which kid 18 still holds
    expect_resp(burst, AXI_RESP_OKAY);
    req = up[PORT_IO].read(addr_of(first), 3, 18);
    env.wait_req(req);
    for (int b = 0; b < 4; b++) expect_data(req, b, beats[b]);

    if (op == KEY_OP_PROGRAM) begin
      pool_mode[17] = CIPH_XTS256;
      req = up[PORT_COH].read(addr_of(first + 3), 0, 17);
      env.wait_req(req);
      expect_resp(req, AXI_RESP_OKAY);
    end else begin
      ds.forbid_line(first);
      req = up[PORT_COH].read(addr_of(first), 0, 17);
      env.wait_req(req);
      expect_resp(req, AXI_RESP_SLVERR);
      pop_expect_request(req, ERR_KID_INVALID);
      ds.forbidden.delete();
    end
  endtask

  task key_burst_straddle();
    bit [255:0] k1;
    bit [255:0] k2;
    bit [255:0] next_k1;
    bit [255:0] next_k2;
    start();
    k1 = random_key(CIPH_XTS128);
    k2 = random_key(CIPH_XTS128);
    next_k1 = random_key(CIPH_XTS256);
    next_k2 = random_key(CIPH_XTS256);
    install_key(17, CIPH_XTS128, k1, k2);
    burst_straddle(KEY_OP_PROGRAM, CIPH_XTS128, k1, k2, next_k1, next_k2);
    burst_straddle(KEY_OP_ZEROIZE, CIPH_XTS256, next_k1, next_k2, '0, '0);
  endtask

  // KEY SWITCH BEFORE ADMISSION

  localparam int HOLD_CAP = 0;  // port stopped with CAP 0
  localparam int HOLD_AHEAD = 1;  // W beat held back, or the port's read tags taken

  function logic [APB_ADDR_W-1:0] line_counter(int port, bit write);
    if (port == PORT_IO) return write ? REG_PORT1_WR_LINES : REG_PORT1_RD_LINES;
    return write ? REG_PORT0_WR_LINES : REG_PORT0_RD_LINES;
  endfunction

  // Kid 0 reads that the controller holds, until the port's read quota is taken
  task fill_read_tags(int port, line_idx_t first, int count);
    bit [31:0] previous;
    bit [31:0] admitted;
    longint start;
    for (int i = 0; i < count; i++) begin
      ds.hold_read_lines[first + i] = 1;
      void'(up[port].read(addr_of(first + i), 0, 0, i % 8));
    end
    start = cycle;
    while (up[port].ar_queue.size() != 0 || up[port].ar_valid) begin
      if (cycle - start > 4000) tb_fail($sformatf("bench error: port %0d took only part of %0d reads", port, count));
      @(posedge env.ctrl.clk);
    end
    fw.read_ok(line_counter(port, 0), admitted);
    do begin
      previous = admitted;
      env.wait_cycles(50);
      fw.read_ok(line_counter(port, 0), admitted);
    end while (admitted != previous);
  endtask

  // A line handshaken before a PROGRAM of its kid and admitted after the switch must use the old key.
  task late_admission(int port, bit write, cipher_e mode, int hold);
    bit [255:0] k1;
    bit [255:0] k2;
    bit [255:0] next_k1;
    bit [255:0] next_k2;
    cipher_e next_mode;
    line_idx_t line;
    line_data_t plain;
    logic [APB_ADDR_W-1:0] counter;
    bit [31:0] base;
    bit [31:0] at_switch;
    bit [31:0] after;
    bit [31:0] status;
    longint counted_at;
    longint released_at;
    longint start;
    ime_req req;
    ime_req check;
    string name;

    name = $sformatf("port %0d %s %s", port, direction_name(write), mode_name(mode));
    if (hold == HOLD_CAP) name = {name, " behind CAP 0"};
    else name = {name, write ? " with W held" : " behind a full read quota"};
    k1 = random_key(mode);
    k2 = random_key(mode);
    install_key(17, mode, k1, k2);
    install_key(18, mode, k1, k2);
    next_mode = chance(50) ? CIPH_XTS128 : CIPH_XTS256;
    next_k1 = random_key(next_mode);
    next_k2 = random_key(next_mode);
    line = page_lines(1);
    plain = random_line();
    counter = line_counter(port, write);
    if (!write) begin
      write_and_wait(1 - port, line, 17, plain, check);
      expect_resp(check, AXI_RESP_OKAY);
    end

    // hold the port
    if (hold == HOLD_CAP) begin
      fw.ime_port_share(port, 1, 0);
      env.wait_cycles(4);
    end else if (!write) begin
      fill_read_tags(port, page_lines(RD_TAGS / 2), RD_TAGS / 2);
    end
    fw.write_key_data(next_mode, next_k1, next_k2);
    fw.read_ok(counter, base);

    // handshake, then the command
    if (write) begin
      req = up[port].write_line(addr_of(line), 17, plain, 9);
      if (hold == HOLD_AHEAD) begin
        if (up[port].w_queue.size() != 1 || up[port].w_queue[0] != req)
          tb_fail($sformatf("bench error: port %0d has other W beats queued", port));
        up[port].w_queue.delete();
      end
    end else begin
      req = up[port].read(addr_of(line), 0, 17, 9);
    end
    start = cycle;
    while (req.hs_cycle < 0) begin
      if (cycle - start > 2000) tb_fail($sformatf("bench error: %s never handshaken while its port was held", name));
      @(posedge env.ctrl.clk);
    end
    send_command(KEY_OP_PROGRAM, 17, next_mode);
    pool_mode[17] = next_mode;
    wait_switch();
    fw.read_ok(counter, at_switch);
    counted_at = cycle;
    read_key_status(status);

    // The line counter read after SWITCHED shows that the line had not been admitted.
    if (req.hs_cycle >= command_cycle || switch_seen_cycle < 0)
      tb_fail($sformatf("bench error: %s handshaken at %0d, KEY_CMD at %0d, SWITCHED seen at %0d", name, req.hs_cycle,
                        command_cycle, switch_seen_cycle));
    if (at_switch != base || req.done)
      tb_fail($sformatf("bench error: %s admitted before the switch (line counter %0d then %0d at %0d)", name, base,
                        at_switch, counted_at));
    if (!status[KEY_STS_BUSY])
      tb_fail($sformatf("KEY_STS %h: PROGRAM kid 17 done while %s, handshaken before it, waits for admission", status,
                        name));

    // release the line
    released_at = cycle;
    if (hold == HOLD_CAP) fw.ime_port_share(port, 1, CAP_WINDOW);
    else if (write) up[port].w_queue.push_back(req);
    else ds.hold_read_lines.delete();
    expect_command_ok($sformatf("PROGRAM kid 17 %s", mode_name(next_mode)));
    env.wait_req(req);
    fw.read_ok(counter, after);
    if (after == at_switch) tb_fail($sformatf("%s completed without being counted as admitted", name));
    tb_info($sformatf("%s: handshake %0d, KEY_CMD %0d, SWITCHED seen %0d, not admitted at %0d, released %0d, done %0d",
                      name, req.hs_cycle, command_cycle, switch_seen_cycle, counted_at, released_at, req.done_cycle));

    // old key only, with kid 18 holding it
    if (write) begin
      expect_resp(req, AXI_RESP_OKAY);
      read_and_wait(1 - port, line, 18, check);
      expect_data(check, 0, plain);
      read_and_wait(port, line, 17, check);
      expect_resp(check, AXI_RESP_OKAY);
      if (check.r_data[0] == plain) tb_fail($sformatf("%s was stored under the new key", name));
    end else begin
      expect_data(req, 0, plain);
    end
    env.wait_idle();
  endtask

  task key_late_admission();
    cipher_e modes[2];
    int cases[$];
    start();
    modes = '{CIPH_XTS128, CIPH_XTS256};
    for (int i = 0; i < 16; i++) cases.push_back(i);
    cases.shuffle();
    foreach (cases[i]) late_admission(cases[i] % 2, (cases[i] / 2) % 2, modes[(cases[i]/4)%2], cases[i] / 8);
  endtask

  // KEY_DATA WHILE A COMMAND DRAINS

  // The controller holds every read for at least latency_min cycles, so the command cannot have drained.
  function void expect_still_busy(bit [31:0] status, longint newest);
    if (status[KEY_STS_BUSY]) return;
    if (cycle < newest + ds.latency_min)
      tb_fail($sformatf("KEY_STS %h: PROGRAM kid 17 ended while reads handshaken before it were at the controller",
                        status));
    tb_fail("bench error: PROGRAM kid 17 drained before the KEY_DATA writes ended");
  endfunction

  task key_data_while_draining();
    line_idx_t first;
    line_idx_t busy_lines;
    ime_req reqs[$];
    ime_req req;
    bit [31:0] status;
    bit slverr;
    bit error;
    int code;
    longint newest;
    start();
    program_key(5, CIPH_XTS256);
    program_key(17, CIPH_XTS128);
    busy_lines = page_lines(32);
    first = page_lines(8);

    // Slow controller reads keep old-epoch lines in flight for hundreds of cycles after the switch.
    ds.latency_min = 400;
    ds.latency_max = 700;
    for (int round = 0; round < 2; round++) begin
      cipher_e mode;
      int k1_words;
      mode = round ? CIPH_XTS256 : CIPH_XTS128;
      k1_words = round ? 8 : 4;
      reqs.delete();
      for (int i = 0; i < 16; i++) reqs.push_back(up[i%2].read(addr_of(busy_lines + i), 0, i % 4 ? 17 : 5));
      wait_handshakes(reqs);

      newest = 0;
      foreach (reqs[i]) if (reqs[i].hs_cycle > newest) newest = reqs[i].hs_cycle;
      fw.write_key_data(CIPH_XTS256, random_key(CIPH_XTS256), random_key(CIPH_XTS256));
      send_command(KEY_OP_PROGRAM, 17, CIPH_XTS256);
      wait_switch();
      read_key_status(status);
      expect_still_busy(status, newest);

      // k1 of the next key while busy
      for (int w = 0; w < k1_words; w++) begin
        fw.apb.write(REG_KEY_DATA0 + 4 * w, $urandom, slverr);
        if (!slverr) tb_fail($sformatf("KEY_DATA%0d write after SWITCHED with KEY_STS.BUSY set got no PSLVERR", w));
      end
      read_key_status(status);
      expect_still_busy(status, newest);
      expect_command_ok("PROGRAM kid 17");
      pool_mode[17] = CIPH_XTS256;
      wait_all(reqs);

      // k2 only after done
      for (int w = 8; w < 8 + k1_words; w++) fw.write_ok(REG_KEY_DATA0 + 4 * w, $urandom);
      send_command(KEY_OP_PROGRAM, 18, mode);
      wait_command(code, error, status);
      if (!error || code != KEY_ERR_WORDS_MISSING || status[KEY_STS_KID+:KID_W] != 18)
        tb_fail($sformatf("%s PROGRAM kid 18 with only k2 written: KEY_STS %h, expected ERROR, CODE WORDS_MISSING",
                          mode_name(mode), status));

      // kid 18 has no key
      ds.forbid_line(first);
      read_and_wait(round, first, 18, req);
      expect_resp(req, AXI_RESP_SLVERR);
      pop_expect_request(req, ERR_KID_INVALID);
      write_and_wait(1 - round, first, 18, random_line(), req);
      expect_resp(req, AXI_RESP_SLVERR);
      pop_expect_request(req, ERR_KID_INVALID);
      ds.forbidden.delete();
    end
  endtask

  // ZEROIZE OVER A STALLED RANDOM

  task key_random_stalled_zeroize();
    line_idx_t first;
    line_idx_t lines[$];
    line_data_t plain[$];
    ime_req req;
    bit [31:0] status;
    longint words;
    int code;
    bit error;
    start();
    program_key(5, CIPH_XTS128);
    pool = {kid_t'(5)};
    line_set(page_lines(64), 64, lines);
    first = page_lines(8);
    env.ent.stall_rate = 0;
    background(lines);

    for (int round = 0; round < 2; round++) begin
      program_key(17, round ? CIPH_XTS128 : CIPH_XTS256);
      write_batch(first, 8, 17, plain);

      // round 1 lets one or two of the four entropy words through before the source stops
      env.ent.stopped = 1;
      env.wait_cycles(4);
      words = env.ent.words_taken;
      send_command(KEY_OP_RANDOM, 18, CIPH_XTS256);
      if (round == 1) begin
        env.ent.stopped = 0;
        for (int n = 0; n < 200 && env.ent.words_taken == words; n++) @(posedge env.ctrl.clk);
        env.ent.stopped = 1;
      end
      env.wait_cycles(300);
      read_key_status(status);
      if (!status[KEY_STS_BUSY] || status[KEY_STS_SWITCHED])
        tb_fail($sformatf("KEY_STS %h while RANDOM waits for entropy, expected BUSY without SWITCHED", status));
      if (env.ent.words_taken - words >= 4) tb_fail("bench error: RANDOM got all four entropy words");
      tb_info($sformatf("RANDOM kid 18 stalled after %0d entropy words", env.ent.words_taken - words));

      send_command(KEY_OP_ZEROIZE, 17, CIPH_BYPASS);
      wait_command(code, error, status);
      if (!error || code != KEY_ERR_CANCELLED || status[KEY_STS_KID+:KID_W] != 17)
        tb_fail($sformatf("ZEROIZE kid 17 over a stalled RANDOM: KEY_STS %h, expected ERROR, CODE CANCELLED, KID 17",
                          status));
      if (switch_seen_cycle < 0) tb_fail($sformatf("ZEROIZE kid 17 over a stalled RANDOM ended without SWITCHED"));

      // the source comes back, and the cancelled command takes nothing
      words = env.ent.words_taken;
      env.ent.stopped = 0;
      env.wait_cycles(200);
      if (env.ent.words_taken != words)
        tb_fail($sformatf("%0d entropy words taken after the RANDOM was cancelled", env.ent.words_taken - words));
      read_key_status(status);
      if (status[KEY_STS_BUSY]) tb_fail($sformatf("KEY_STS %h busy after the cancel", status));

      // neither kid 17 nor kid 18 has a key
      for (int i = 0; i < 4; i++) ds.forbid_line(first + i);
      read_and_wait(0, first, 17, req);
      expect_resp(req, AXI_RESP_SLVERR);
      pop_expect_request(req, ERR_KID_INVALID);
      write_and_wait(1, first + 1, 17, random_line(), req);
      expect_resp(req, AXI_RESP_SLVERR);
      pop_expect_request(req, ERR_KID_INVALID);
      read_and_wait(1, first + 2, 18, req);
      expect_resp(req, AXI_RESP_SLVERR);
      pop_expect_request(req, ERR_KID_INVALID);
      write_and_wait(0, first + 3, 18, random_line(), req);
      expect_resp(req, AXI_RESP_SLVERR);
      pop_expect_request(req, ERR_KID_INVALID);
      ds.forbidden.delete();
    end
    stop_traffic();
  endtask

  // UNALIGNED I/O BURSTS

  function ime_err_record line_entry(addr_t addr, kid_t kid, int port, bit write, err_cause_e cause);
    ime_err_record entry;
    entry = new(addr, kid, port, write, cause);
    return entry;
  endfunction

  // Pops one entry per expected one and matches them in any order
  task pop_expect_set(ime_err_record expected[$]);
    ime_err_record seen;
    for (int n = expected.size(); n > 0; n--) begin
      int match;
      fw.ime_err_pop(seen);
      match = -1;
      foreach (expected[i]) if (expected[i].agrees_with(seen)) match = i;
      if (match < 0) begin
        string wanted;
        wanted = "";
        foreach (expected[i]) wanted = {wanted, " ", expected[i].describe()};
        tb_fail($sformatf("ime_err_pop returned %s, expected one of%s", seen.valid ? seen.describe() : "an empty log",
                          wanted));
      end
      expected.delete(match);
    end
  endtask

  task expect_handshake_failure(ime_req req, err_cause_e cause);
    env.wait_req(req);
    expect_resp(req, AXI_RESP_SLVERR);
    if (!req.write && req.r_beats != req.beats())
      tb_fail($sformatf("%s returned %0d beats", req.describe(), req.r_beats));
    pop_expect_request(req, cause);
  endtask

  task io_unaligned_256();
    kid_t kids[$];
    start();
    program_pool(2);
    kids = {kid_t'(0), pool[0], pool[1]};
    foreach (kids[k]) begin
      line_idx_t first;
      line_data_t old[$];
      line_data_t data[$];
      line_mask_t masks[$];
      ime_req req;
      addr_t start_addr;
      first = page_lines(8);
      start_addr = addr_of(first) + 'h20;
      write_batch(first, 5, kids[k], old);

      // 256 bytes from offset 0x20: partial head and tail lines are merged, the middle three written
      full_masks(5, data, masks);
      masks[0] = {{32{1'b1}}, 32'd0};
      masks[4] = {32'd0, {32{1'b1}}};
      req = up[PORT_IO].write(start_addr, 4, kids[k], data, masks);
      env.wait_req(req);
      expect_resp(req, AXI_RESP_OKAY);
      old[0] = merged(old[0], data[0], masks[0]);
      old[4] = merged(old[4], data[4], masks[4]);

      // the five-beat unaligned read returns five whole lines
      req = up[PORT_IO].read(start_addr, 4, kids[k]);
      env.wait_req(req);
      if (req.r_beats != 5) tb_fail($sformatf("%s returned %0d beats", req.describe(), req.r_beats));
      expect_data(req, 0, old[0]);
      for (int b = 1; b < 4; b++) expect_data(req, b, data[b]);
      expect_data(req, 4, old[4]);

      // with empty head and tail strobes the same burst succeeds
      full_masks(5, data, masks);
      masks[0] = '0;
      masks[4] = '0;
      ds.forbid_line(first);
      ds.forbid_line(first + 4);
      req = up[PORT_IO].write(start_addr, 4, kids[k], data, masks);
      env.wait_req(req);
      expect_resp(req, AXI_RESP_OKAY);
      ds.forbidden.delete();
      req = up[PORT_IO].read(start_addr + 'h10, 4, kids[k]);
      env.wait_req(req);
      expect_data(req, 0, old[0]);
      for (int b = 1; b < 4; b++) expect_data(req, b, data[b]);
      expect_data(req, 4, old[4]);

      // six beats unaligned, five aligned, and five crossing 4 KB
      for (int i = 0; i < 6; i++) ds.forbid_line(first + i);
      for (int i = 0; i < 5; i++) ds.forbid_line(first + 62 + i);
      expect_handshake_failure(up[PORT_IO].read(start_addr, 5, kids[k]), ERR_UNSUPPORTED);
      full_masks(6, data, masks);
      expect_handshake_failure(up[PORT_IO].write(start_addr, 5, kids[k], data, masks), ERR_UNSUPPORTED);
      expect_handshake_failure(up[PORT_IO].read(addr_of(first), 4, kids[k]), ERR_UNSUPPORTED);
      full_masks(5, data, masks);
      expect_handshake_failure(up[PORT_IO].write(addr_of(first), 4, kids[k], data, masks), ERR_UNSUPPORTED);
      expect_handshake_failure(up[PORT_IO].read(addr_of(first + 62) + 'h20, 4, kids[k]), ERR_UNSUPPORTED);
      ds.forbidden.delete();
    end
  endtask

  // A burst with partial head and tail lines, then a full write of the head line on the same ID. The
  // head merge must take effect before the full write, so the head line holds the full write's data.
  task io_partial_then_full();
    kid_t kids[$];
    start();
    program_pool(2);
    kids = {kid_t'(0), pool[0], pool[1]};
    for (int n = 0; n < 12; n++) begin
      kid_t kid;
      line_idx_t head;
      line_data_t old[$];
      line_data_t data[$];
      line_mask_t masks[$];
      line_data_t full;
      line_mask_t tail_mask;
      ime_req burst;
      ime_req second;
      ime_req req;
      int offset;
      int id;
      bit empty_ends;
      kid = kids[n%3];
      head = page_lines(8) + 2;
      offset = $urandom_range(63, 1);
      id = $urandom_range(7);
      empty_ends = (n % 4 == 3);
      write_batch(head, 3, kid, old);

      full_masks(3, data, masks);
      tail_mask = {MASK_W{1'b1}};
      tail_mask = ~(tail_mask << offset);
      masks[0] = empty_ends ? '0 : ~tail_mask;
      masks[2] = empty_ends ? '0 : tail_mask;
      full = random_line();
      if (empty_ends) ds.forbid_line(head + 2);
      burst = up[PORT_IO].write(addr_of(head) + offset, 2, kid, data, masks, id);
      second = up[PORT_IO].write_line(addr_of(head), kid, full, id);
      if (n % 2) second.w_early = 1;
      env.wait_req(burst);
      env.wait_req(second);
      expect_resp(burst, AXI_RESP_OKAY);
      expect_resp(second, AXI_RESP_OKAY);
      ds.forbidden.delete();

      // head from the later write, middle from the burst, tail merged or untouched
      req = up[PORT_IO].read(addr_of(head), 2, kid);
      env.wait_req(req);
      expect_data(req, 0, full);
      expect_data(req, 1, data[1]);
      expect_data(req, 2, empty_ends ? old[2] : merged(old[2], data[2], masks[2]));
    end
  endtask

  // PORT SHARING

  line_idx_t stream_next[NUM_PORTS];
  ime_req stream_log[$];  // reads queued by stream_reads
  bit stream_on[NUM_PORTS];

  task stream_reads(int max_len[NUM_PORTS]);
    while (!stop_background) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        while (stream_on[p] && up[p].ar_queue.size() < 8) begin
          int len;
          len = $urandom_range(max_len[p]);
          if (int'(stream_next[p][5:0]) + len > 63) len = 63 - int'(stream_next[p][5:0]);
          stream_log.push_back(up[p].read(addr_of(stream_next[p]), len, pick_kid()));
          stream_next[p] += len + 1;
        end
      end
      @(posedge env.ctrl.clk);
    end
  endtask

  task saturate_reads();
    foreach (up[p]) begin
      up[p].set_timing(0, 100);
      up[p].w_early_rate = 0;
    end
    ds.fixed_mode = 1;
    ds.fixed_latency = 60;
    bypass_rate = 0;
    stream_next[0] = fresh_lines(40000);
    stream_next[1] = fresh_lines(40000);
  endtask

  // Port 1 holds RREADY low with its read share in use while port 0 keeps reading.
  task rready_stall_share();
    longint window_start;
    longint beats_start;
    int held_lines;
    real figure;
    start();
    program_pool(16);
    fw.ime_port_share(0, 3, CAP_WINDOW);
    fw.ime_port_share(1, 1, CAP_WINDOW);
    saturate_reads();

    // port 1 fills what it may hold
    up[1].rready_rate = 0;
    stream_on = '{0, 1};
    stop_background = 0;
    fork
      stream_reads('{0, 3});
    join_none
    env.wait_cycles(2000);
    held_lines = 0;
    foreach (stream_log[i]) if (stream_log[i].hs_cycle >= 0) held_lines += stream_log[i].beats();

    stream_on = '{1, 0};
    env.wait_cycles(1000);
    window_start = cycle;
    beats_start = up[0].r_beats;
    env.wait_cycles(8000);
    figure = real'(up[0].r_beats - beats_start) / real'(cycle - window_start);
    $display("FIGURE rready_stall_port0_read_lines_per_cycle %0.4f", figure);
    tb_info($sformatf("port 1 had %0d read lines handshaken and RREADY low through the window", held_lines));
    stop_background = 1;
    up[1].rready_rate = 100;
    env.wait_idle();
    if (figure < 0.9)
      tb_fail($sformatf("port 0 read %0.4f lines per cycle while port 1 held RREADY low, expected at least 0.9",
                        figure));
  endtask

  // Worst relative distance of a port's read lines from its weighted share, over sliding windows
  function real worst_share_deviation(longint first, longint last, int weight0, int weight1, output real rate);
    real worst;
    real share[NUM_PORTS];
    longint total_lines;
    worst = 0;
    total_lines = 0;
    share[0] = real'(weight0) / real'(weight0 + weight1);
    share[1] = real'(weight1) / real'(weight0 + weight1);
    for (longint s = first; s + CAP_WINDOW <= last; s += 256) begin
      longint lines[NUM_PORTS];
      longint total;
      lines = '{0, 0};
      foreach (stream_log[i]) begin
        if (stream_log[i].hs_cycle >= s && stream_log[i].hs_cycle < s + CAP_WINDOW)
          lines[stream_log[i].port] += stream_log[i].beats();
      end
      total = lines[0] + lines[1];
      if (total == 0) tb_fail($sformatf("no read handshaken in the window from cycle %0d", s));
      for (int p = 0; p < NUM_PORTS; p++) begin
        real deviation;
        deviation = (real'(lines[p]) / real'(total) - share[p]) / share[p];
        if (deviation < 0) deviation = -deviation;
        if (deviation > worst) worst = deviation;
      end
    end
    foreach (stream_log[i]) begin
      if (stream_log[i].hs_cycle >= first && stream_log[i].hs_cycle < last) total_lines += stream_log[i].beats();
    end
    rate = real'(total_lines) / real'(last - first);
    return worst;
  endfunction

  task fair_share();
    int weights[2][NUM_PORTS];
    real worst_all;
    start();
    program_pool(16);
    saturate_reads();
    weights = '{'{3, 1}, '{1, 1}};
    worst_all = 0;

    foreach (weights[phase]) begin
      longint first;
      longint last;
      real worst;
      real rate;
      bit [31:0] counted;
      longint handshaken[NUM_PORTS];
      fw.ime_port_share(0, weights[phase][0], CAP_WINDOW);
      fw.ime_port_share(1, weights[phase][1], CAP_WINDOW);
      fw.write_ok(REG_PORT0_RD_LINES, 0);
      fw.write_ok(REG_PORT1_RD_LINES, 0);
      stream_log.delete();
      stream_on = '{1, 1};
      stop_background = 0;
      fork
        stream_reads('{0, 3});
      join_none
      env.wait_cycles(1500);
      first = cycle;
      env.wait_cycles(4 * CAP_WINDOW);
      last = cycle;
      stop_background = 1;
      env.wait_idle();

      worst = worst_share_deviation(first, last, weights[phase][0], weights[phase][1], rate);
      $display("FIGURE fair_share_%0dto%0d_worst_deviation_percent %0.2f", weights[phase][0], weights[phase][1],
               100.0 * worst);
      tb_info($sformatf("weights %0d:%0d, %0.4f read lines per cycle over both ports", weights[phase][0],
                        weights[phase][1], rate));
      if (worst > worst_all) worst_all = worst;

      // the admission counters agree with the handshakes
      handshaken = '{0, 0};
      foreach (stream_log[i]) handshaken[stream_log[i].port] += stream_log[i].beats();
      for (int p = 0; p < NUM_PORTS; p++) begin
        fw.read_ok(p ? REG_PORT1_RD_LINES : REG_PORT0_RD_LINES, counted);
        if (longint'(counted) != handshaken[p])
          tb_fail($sformatf("PORT%0d_RD_LINES %0d, %0d read lines handshaken since it was cleared", p, counted,
                            handshaken[p]));
      end
      if (worst > 0.05)
        tb_fail($sformatf("weights %0d:%0d: a port's read lines were %0.2f%% off its share in a 4,096-cycle window",
                          weights[phase][0], weights[phase][1], 100.0 * worst));
    end
    $display("FIGURE fair_share_worst_deviation_percent %0.2f", 100.0 * worst_all);
  endtask

  // KEY UPDATE ISOLATION

  int stall_worst[2];  // index 1 while a key command runs
  bit stall_measuring;
  bit stall_in_command;
  ime_req kid5_log[$];
  ime_req shared_id_log[$];  // kid 5 reads on the ARID that kid 17 also uses

  // Longest run of cycles with VALID high and READY low on AR, AW and W of both ports
  task stall_monitor();
    int run[NUM_PORTS][3];
    run = '{'{0, 0, 0}, '{0, 0, 0}};
    forever begin
      @(posedge env.ctrl.clk);
      for (int p = 0; p < NUM_PORTS; p++) begin
        bit waiting[3];
        waiting[0] = up[p].vif.arvalid && !up[p].vif.arready;
        waiting[1] = up[p].vif.awvalid && !up[p].vif.awready;
        waiting[2] = up[p].vif.wvalid && !up[p].vif.wready;
        for (int c = 0; c < 3; c++) begin
          run[p][c] = waiting[c] ? run[p][c] + 1 : 0;
          if (stall_measuring && run[p][c] > stall_worst[stall_in_command])
            stall_worst[stall_in_command] = run[p][c];
        end
      end
    end
  endtask

  // Kid 5 takes each line once, so its latency carries no same-line waits. Kid 17 keeps to IDs 16 to 23
  // except on ID 9, where it reads lines that nothing writes.
  task isolation_traffic(line_idx_t lines_5, line_idx_t lines_17, line_idx_t quiet_17);
    int count;
    line_idx_t next_5;
    count = 0;
    next_5 = lines_5;
    traffic_running++;
    while (!traffic_stop) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        line_idx_t line;
        if (up[p].outstanding() >= 12 || chance(40)) continue;
        if (chance(50)) kid5_log.push_back(up[p].read(addr_of(next_5), 0, 5, $urandom_range(7)));
        else kid5_log.push_back(up[p].write_line(addr_of(next_5), 5, random_line(), $urandom_range(7)));
        next_5++;
        if (!paused.exists(17) && chance(30)) begin
          line = lines_17 + $urandom_range(15);
          if (chance(50)) tracked.push_back(up[p].read(addr_of(line), 0, 17, $urandom_range(23, 16)));
          else tracked.push_back(up[p].write_line(addr_of(line), 17, random_line(), $urandom_range(23, 16)));
        end
      end

      // kid 17 and kid 5 on one ARID
      if (!paused.exists(17) && ++count % 40 == 0) begin
        tracked.push_back(up[0].read(addr_of(quiet_17 + $urandom_range(15)), 0, 17, 9));
        shared_id_log.push_back(up[0].read(addr_of(next_5), 0, 5, 9));
        next_5++;
      end
      @(posedge env.ctrl.clk);
    end
    traffic_running--;
  endtask

  task isolation_command(key_op_e op, cipher_e mode, ref longint starts[$], ref longint ends[$]);
    if (op == KEY_OP_PROGRAM) fw.write_key_data(mode, random_key(mode), random_key(mode));
    stall_in_command = 1;
    starts.push_back(cycle);
    send_command(op, 17, mode);
    if (op == KEY_OP_ZEROIZE) begin
      wait_switch();
      paused[17] = 1;
    end
    expect_command_ok($sformatf("%s kid 17", op.name()));
    env.wait_cycles(4);
    ends.push_back(cycle);
    stall_in_command = 0;
    if (op == KEY_OP_ZEROIZE) begin
      wait_kid_done(17);
      drain_log();
    end
  endtask

  function bit overlaps(ime_req req, longint starts[$], longint ends[$]);
    foreach (starts[i]) if (req.hs_cycle <= ends[i] && req.done_cycle >= starts[i]) return 1;
    return 0;
  endfunction

  // Worst latency of requests that overlap a command and of those that do not
  function void worst_latency(ime_req reqs[$], bit write, longint starts[$], longint ends[$],
                              longint measure_from, output int quiet, output int busy);
    quiet = 0;
    busy = 0;
    foreach (reqs[i]) begin
      int latency;
      if (reqs[i].write != write || !reqs[i].done || reqs[i].hs_cycle < measure_from) continue;
      latency = write ? int'(reqs[i].done_cycle - reqs[i].last_w_cycle) :
          int'(reqs[i].first_r_cycle - reqs[i].hs_cycle);
      if (overlaps(reqs[i], starts, ends)) begin
        if (latency > busy) busy = latency;
      end else if (latency > quiet) quiet = latency;
    end
  endfunction

  task key_isolation();
    line_idx_t lines_5;
    line_idx_t lines_17;
    line_idx_t quiet_17;
    line_data_t plain[$];
    longint starts[$];
    longint ends[$];
    longint measure_from;
    key_op_e ops[6];
    cipher_e modes[6];
    int read_quiet;
    int read_busy;
    int write_quiet;
    int write_busy;
    int shared_quiet;
    int shared_busy;
    int added[3];
    start();
    program_key(5, CIPH_XTS128);
    program_key(17, CIPH_XTS128);
    ds.fixed_mode = 1;
    ds.fixed_latency = 60;
    foreach (up[p]) begin
      up[p].set_timing(10, 100);
      up[p].w_early_rate = 0;
    end
    lines_5 = fresh_lines(40000);
    lines_17 = page_lines(16);
    quiet_17 = page_lines(16);
    write_batch(quiet_17, 16, 17, plain);
    fork
      stall_monitor();
      isolation_traffic(lines_5, lines_17, quiet_17);
    join_none
    env.wait_cycles(1000);
    measure_from = cycle;
    stall_measuring = 1;

    ops = '{KEY_OP_PROGRAM, KEY_OP_PROGRAM, KEY_OP_ZEROIZE, KEY_OP_PROGRAM, KEY_OP_ZEROIZE, KEY_OP_PROGRAM};
    modes = '{CIPH_XTS256, CIPH_XTS128, CIPH_BYPASS, CIPH_XTS256, CIPH_BYPASS, CIPH_XTS128};
    foreach (ops[i]) begin
      env.wait_cycles($urandom_range(1500, 800));
      isolation_command(ops[i], modes[i], starts, ends);
      if (ops[i] == KEY_OP_PROGRAM) paused.delete(17);
    end
    env.wait_cycles(1000);
    stall_measuring = 0;
    stop_kid_traffic();

    worst_latency(kid5_log, 0, starts, ends, measure_from, read_quiet, read_busy);
    worst_latency(kid5_log, 1, starts, ends, measure_from, write_quiet, write_busy);
    worst_latency(shared_id_log, 0, starts, ends, measure_from, shared_quiet, shared_busy);
    added = '{read_busy - read_quiet, write_busy - write_quiet, shared_busy - shared_quiet};
    $display("FIGURE key_isolation_stall_cycles %0d", stall_worst[1]);
    $display("FIGURE key_isolation_baseline_stall_cycles %0d", stall_worst[0]);
    $display("FIGURE key_isolation_read_latency_added %0d", added[0]);
    $display("FIGURE key_isolation_write_latency_added %0d", added[1]);
    $display("FIGURE key_isolation_shared_id_latency_added %0d", added[2]);
    tb_info($sformatf("kid 5 worst latency without and with a command: read %0d/%0d, write %0d/%0d, ID 9 read %0d/%0d",
                      read_quiet, read_busy, write_quiet, write_busy, shared_quiet, shared_busy));
    if (read_busy == 0 || write_busy == 0 || shared_busy == 0)
      tb_fail("bench error: no kid 5 request of some kind overlapped a key command");
    if (stall_worst[1] > 4)
      tb_fail($sformatf("a key command held VALID without READY for %0d cycles, limit 4", stall_worst[1]));
    foreach (added[i]) begin
      if (added[i] > 4) tb_fail($sformatf("a key command added %0d cycles to kid 5 latency, limit 4", added[i]));
    end
  endtask

  // STRAY CONTROLLER RESPONSES

  // Driven half a cycle before the edge, while the controller model leaves the channel idle.
  task inject_stray_r(ds_id_t id, bit [AXI_RESP_W-1:0] resp);
    bit taken;
    taken = 0;
    for (int tries = 0; tries < 50 && !taken; tries++) begin
      @(negedge env.ctrl.clk);
      if (ds.r_valid) tb_fail("bench error: controller model drives R during a stray R");
      ds.vif.rvalid = 1;
      ds.vif.rid = id;
      ds.vif.rdata = random_line();
      ds.vif.rresp = resp;
      ds.vif.rlast = 1;
      @(posedge env.ctrl.clk);
      taken = ds.vif.rready;
    end
    if (!taken) tb_fail($sformatf("stray R with ID %h not taken in 50 cycles", id));
    model_ds_stray(0);
  endtask

  task inject_stray_b(ds_id_t id, bit [AXI_RESP_W-1:0] resp);
    bit taken;
    taken = 0;
    for (int tries = 0; tries < 50 && !taken; tries++) begin
      @(negedge env.ctrl.clk);
      if (ds.b_valid) continue;
      ds.vif.bvalid = 1;
      ds.vif.bid = id;
      ds.vif.bresp = resp;
      @(posedge env.ctrl.clk);
      taken = ds.vif.bready;
    end
    if (!taken) tb_fail($sformatf("stray B with ID %h not taken in 50 cycles", id));
    model_ds_stray(1);
  endtask

  // Holds new AWs on both ports until no write is outstanding, so that no write tag is in use.
  int held_aw_gap[NUM_PORTS];

  task hold_writes(bit hold);
    if (!hold) begin
      foreach (up[p]) up[p].aw_gap = held_aw_gap[p];
      return;
    end
    foreach (up[p]) begin
      held_aw_gap[p] = up[p].aw_gap;
      up[p].aw_gap = 100;
    end
    while (up[0].aw_valid || up[1].aw_valid || up[0].writes_out.size() != 0 || up[1].writes_out.size() != 0 ||
           !ds.idle_writes())
      @(posedge env.ctrl.clk);
  endtask

  task expect_strays(int reads, int writes);
    ime_err_record seen;
    bit [31:0] status;
    string entries;
    int left[2];
    fw.read_ok(REG_ERR_STATUS, status);
    if (status[4:0] != reads + writes)
      tb_fail($sformatf("ERR_STATUS %h after %0d stray R and %0d stray B", status, reads, writes));
    left = '{reads, writes};
    entries = "";
    for (int n = 0; n < reads + writes; n++) begin
      fw.ime_err_pop(seen);
      if (!seen.valid || seen.cause != ERR_STRAY || seen.addr != 0 || seen.kid != 0 || seen.port != 0)
        tb_fail($sformatf("ime_err_pop returned %s, expected STRAY with address 0, kid 0 and port 0",
                          seen.valid ? seen.describe() : "an empty log"));
      entries = {entries, " ", seen.describe()};
      left[seen.write]--;
    end
    if (left[0] != 0 || left[1] != 0)
      tb_fail($sformatf("after %0d stray R and %0d stray B the log held%s", reads, writes, entries));
  endtask

  task stray_response();
    line_idx_t lines[$];
    bit [31:0] err_lines[NUM_PORTS];
    bit [31:0] value;
    start();
    program_pool(4);
    line_set(page_lines(64), 64, lines);
    for (int p = 0; p < NUM_PORTS; p++) fw.read_ok(p ? REG_PORT1_ERR_LINES : REG_PORT0_ERR_LINES, err_lines[p]);
    fw.write_ok(REG_IRQ_STATUS, 32'h1f);

    // idle engine, one of each
    inject_stray_r({DS_KIND_READ, 7'($urandom)}, AXI_RESP_OKAY);
    inject_stray_b({DS_KIND_WRITE, 7'($urandom)}, AXI_RESP_SLVERR);
    env.wait_cycles(20);
    fw.read_ok(REG_IRQ_STATUS, value);
    if (!value[IRQ_ERR_LOG]) tb_fail($sformatf("IRQ_STATUS %h without ERR_LOG after two stray responses", value));
    expect_strays(1, 1);

    // traffic runs normally afterwards
    random_traffic(400, 2'b11, lines, 50, 1);
    env.wait_idle();

    // Every write tag can be allocated under traffic, so a write B goes in only after new AWs are
    // held and every write has had its B. Kind 3 is stray at any time.
    fork
      random_traffic(600, 2'b11, lines, 50, 1);
      for (int n = 0; n < 3; n++) begin
        env.wait_cycles($urandom_range(200, 50));
        inject_stray_b({2'd3, 7'($urandom)}, AXI_RESP_OKAY);
        env.wait_cycles($urandom_range(100, 20));
        hold_writes(1);
        if (up[0].outstanding() + up[1].outstanding() == 0)
          tb_fail("bench error: the traffic ended before a stray write B");
        tb_info($sformatf("stray write B with %0d reads in flight and %0d writes held", up[0].reads_out.size() +
                          up[1].reads_out.size(), up[0].aw_queue.size() + up[1].aw_queue.size()));
        inject_stray_b({DS_KIND_WRITE, 7'($urandom)}, AXI_RESP_OKAY);
        hold_writes(0);
      end
    join
    env.wait_idle();
    expect_strays(0, 6);

    // unused kinds and an RMW tag, with no RMW engine
    inject_stray_r({DS_KIND_RMW, 7'($urandom_range(127, RMW_TAGS))}, AXI_RESP_OKAY);
    inject_stray_r({2'd3, 7'($urandom)}, AXI_RESP_SLVERR);
    inject_stray_b({2'd3, 7'($urandom)}, AXI_RESP_OKAY);
    env.wait_cycles(20);
    expect_strays(2, 1);
    random_traffic(400, 2'b11, lines, 50, 1);
    env.wait_idle();

    for (int p = 0; p < NUM_PORTS; p++) begin
      fw.read_ok(p ? REG_PORT1_ERR_LINES : REG_PORT0_ERR_LINES, value);
      if (value != err_lines[p])
        tb_fail($sformatf("PORT%0d_ERR_LINES went from %0d to %0d, STRAY entries must not count", p, err_lines[p],
                          value));
    end
  endtask

  // KEY STORE ERRORS ON ONE KEY ID

  task flip_key_bit(int bank, kid_t kid, int code_word, int bit_index);
    sb.key_flip(bank, kid, code_word * SECDED_CODE_W + bit_index);
  endtask

  task read_ecc_counts(output bit [31:0] corrected, output bit [31:0] uncorrectable);
    fw.read_ok(REG_ECC_CE_COUNT, corrected);
    fw.read_ok(REG_ECC_UE_COUNT, uncorrectable);
  endtask

  task key_ue_one_kid();
    line_idx_t lines[$];
    line_idx_t first;
    line_idx_t write_first;
    line_data_t plain[$];
    ime_req req;
    bit [31:0] corrected;
    bit [31:0] uncorrectable;
    bit [31:0] value;
    start();
    program_key(16, CIPH_XTS256);
    program_key(18, CIPH_XTS128);
    program_key(5, CIPH_XTS256);
    pool = {kid_t'(16), kid_t'(18), kid_t'(5)};
    program_key(17, CIPH_XTS256);
    first = page_lines(16);
    write_first = page_lines(16);
    write_batch(first, 16, 17, plain);
    fw.write_ok(REG_ECC_CE_COUNT, 0);
    fw.write_ok(REG_ECC_UE_COUNT, 0);
    fw.write_ok(REG_IRQ_STATUS, 32'h1f);
    line_set(page_lines(64), 64, lines);
    background(lines);

    // single flips, one in a data bit of R-K2 and one in a check bit of W-K1, are corrected
    flip_key_bit(BANK_RK2, 17, 2, 17);
    flip_key_bit(BANK_WK1, 17, 1, 66);
    for (int i = 0; i < 8; i++) begin
      read_and_wait(i % 2, first + i, 17, req);
      expect_data(req, 0, plain[i]);
    end
    for (int i = 8; i < 12; i++) begin
      plain[i] = random_line();
      write_and_wait(i % 2, first + i, 17, plain[i], req);
      expect_resp(req, AXI_RESP_OKAY);
      read_and_wait((i + 1) % 2, first + i, 17, req);
      expect_data(req, 0, plain[i]);
    end
    read_ecc_counts(corrected, uncorrectable);
    tb_info($sformatf("after 12 kid 17 reads and 4 writes with single flips: ECC_CE_COUNT %0d ECC_UE_COUNT %0d",
                      corrected, uncorrectable));
    if (corrected < 16 || uncorrectable != 0)
      tb_fail($sformatf("ECC_CE_COUNT %0d ECC_UE_COUNT %0d after 16 accesses over single flips, expected 16+ and 0",
                        corrected, uncorrectable));
    fw.read_ok(REG_IRQ_STATUS, value);
    if (!value[IRQ_ECC_CE] || value[IRQ_ECC_UE]) tb_fail($sformatf("IRQ_STATUS %h after single flips", value));

    // double flip in R-K2: reads fail before issue, writes still work
    flip_key_bit(BANK_RK2, 17, 0, 5);
    flip_key_bit(BANK_RK2, 17, 0, 40);
    model_key_fault(17, 0);
    fw.write_ok(REG_ECC_UE_COUNT, 0);
    for (int i = 0; i < 4; i++) begin
      ds.forbid_line(first + i);
      read_and_wait(i % 2, first + i, 17, req);
      expect_resp(req, AXI_RESP_SLVERR);
      pop_expect(addr_of(first + i), 17, i % 2, 0, ERR_KEY_UE);
    end
    ds.forbidden.delete();
    read_ecc_counts(corrected, uncorrectable);
    if (uncorrectable < 4) tb_fail($sformatf("ECC_UE_COUNT %0d after 4 failed reads, expected 4+", uncorrectable));
    req = up[PORT_IO].read(addr_of(first + 4), 1, 17);
    env.wait_req(req);
    expect_resp(req, AXI_RESP_SLVERR);
    drain_log();
    for (int i = 12; i < 16; i++) begin
      write_and_wait(i % 2, first + i, 17, random_line(), req);
      expect_resp(req, AXI_RESP_OKAY);
    end
    fw.read_ok(REG_IRQ_STATUS, value);
    if (!value[IRQ_ECC_UE]) tb_fail($sformatf("IRQ_STATUS %h without ECC_UE", value));

    // double flip in R-K1D: found after the controller read, SLVERR with zero data
    program_key(17, CIPH_XTS256);
    write_batch(first, 8, 17, plain);
    flip_key_bit(BANK_RK1D, 17, 3, 1);
    flip_key_bit(BANK_RK1D, 17, 3, 70);
    model_key_fault(17, 0);
    fw.write_ok(REG_ECC_UE_COUNT, 0);
    for (int i = 0; i < 4; i++) begin
      read_and_wait(i % 2, first + i, 17, req);
      expect_resp(req, AXI_RESP_SLVERR);
      pop_expect(addr_of(first + i), 17, i % 2, 0, ERR_KEY_UE);
    end
    read_ecc_counts(corrected, uncorrectable);
    if (uncorrectable < 4) tb_fail($sformatf("ECC_UE_COUNT %0d after 4 failed reads, expected 4+", uncorrectable));

    // double flips in W-K2 and then W-K1: writes fail before issue, reads still work
    for (int bank = BANK_WK2; bank <= BANK_WK1; bank++) begin
      program_key(17, CIPH_XTS128);
      write_batch(first, 4, 17, plain);
      flip_key_bit(bank, 17, 1, 0);
      flip_key_bit(bank, 17, 1, 71);
      model_key_fault(17, 1);
      for (int i = 0; i < 4; i++) begin
        ds.forbid_line(write_first + i);
        write_and_wait(i % 2, write_first + i, 17, random_line(), req);
        expect_resp(req, AXI_RESP_SLVERR);
        pop_expect(addr_of(write_first + i), 17, i % 2, 1, ERR_KEY_UE);
      end
      ds.forbidden.delete();
      check_batch(first, plain, 17);
    end
    stop_traffic();
  endtask
