  // READ-AFTER-WRITE FORWARDING

  task run_raw(string name, output bit found);
    found = 1;
    case (name)
      "raw_basic": raw_basic();
      "raw_kid_mismatch": raw_kid_mismatch();
      "raw_key_switch": raw_key_switch();
      "raw_isolation": raw_isolation();
      "raw_chain": raw_chain();
      "raw_same_cycle": raw_same_cycle();
      "raw_write_fail": raw_write_fail();
      "raw_tag_reuse": raw_tag_reuse();
      "raw_rready_stall": raw_rready_stall();
      "raw_fwd_off": raw_fwd_off();
      "raw_rekey": raw_rekey();
      "raw_reset": raw_reset();
      "raw_k2_ue": raw_k2_ue();
      "raw_cam_empty": raw_cam_empty();
      "raw_latency": raw_latency();
      "raw_thru": raw_thru();
      "raw_loan": raw_loan();
      default: found = 0;
    endcase
    if (found) raw_end();
  endtask

  localparam int RAW_TAGS = 128;  // read and write tracker entries

  int raw_misses;  // forwarding checks that failed
  string raw_first_miss;
  int raw_forwarded[NUM_PORTS];  // reads that had to be forwarded since the counters were cleared

  // A forwarding check that fails is reported at once and fails the test at its end, after the data
  // checks, so that every data check of a test also runs on a build without forwarding.
  function void raw_miss(string reason);
    raw_misses++;
    if (raw_misses == 1) raw_first_miss = reason;
    $display("[%0d] FORWARDING CHECK FAILED: %s", cycle, reason);
  endfunction

  task raw_end();
    env.wait_idle();
    compare_registers();
    drain_log();
    sb.final_check();
    if (model_fwd_faults() != 0)
      raw_miss($sformatf("%0d FWD_CTRL or PORTn_RD_FWD access(es) disagreed with the model", model_fwd_faults()));
    if (raw_misses != 0) tb_fail($sformatf("%0d forwarding check(s) failed, the first: %s", raw_misses, raw_first_miss));
  endtask

  // REGISTERS

  task raw_enable(bit enable);
    bit slverr;
    fw.apb.write(FWD_CTRL_ADDR, 32'(enable), slverr);
    if (slverr) raw_miss($sformatf("PSLVERR on a write of %0d to FWD_CTRL", enable));
  endtask

  task raw_expect_enable(bit enable, string what);
    bit [31:0] value;
    bit slverr;
    fw.apb.read(FWD_CTRL_ADDR, value, slverr);
    if (slverr || value != 32'(enable))
      raw_miss($sformatf("%s: FWD_CTRL reads %h%s, expected %0d", what, value, slverr ? " with PSLVERR" : "", enable));
  endtask

  task raw_clear_counts();
    bit slverr;
    foreach (up[p]) begin
      fw.apb.write(p ? PORT1_RD_FWD_ADDR : PORT0_RD_FWD_ADDR, $urandom, slverr);
      if (slverr) raw_miss($sformatf("PSLVERR on a write of PORT%0d_RD_FWD", p));
      raw_forwarded[p] = 0;
    end
  endtask

  // PORTn_RD_FWD must equal the reads the test counted as forwarded, or be at least that when other reads
  // about may also have been forwarded. The model checks the value against its own bounds.
  task raw_check_counts(string what, bit exact = 1);
    foreach (up[p]) begin
      bit [31:0] value;
      bit slverr;
      fw.apb.read(p ? PORT1_RD_FWD_ADDR : PORT0_RD_FWD_ADDR, value, slverr);
      if (slverr || (exact ? value != raw_forwarded[p] : value < raw_forwarded[p]))
        raw_miss($sformatf("%s: PORT%0d_RD_FWD reads %0d%s, expected %s%0d", what, p, value,
                           slverr ? " with PSLVERR" : "", exact ? "" : "at least ", raw_forwarded[p]));
    end
  endtask

  // KEY SETTINGS

  kid_t raw_kid[5];
  string raw_label[5] = '{"bypass", "xts128", "xts256", "xts128_mac", "xts256_mac"};

  // Key ID 0 and one key ID of each mode, with and without integrity
  task raw_keys();
    raw_kid[0] = 0;
    for (int k = 1; k < 5; k++) begin
      raw_kid[k] = unused_kid();
      mac_key(raw_kid[k], (k % 2) ? CIPH_XTS128 : CIPH_XTS256, k >= 3);
    end
  endtask

  // PAIRS

  // The write's AW has been taken at the controller, so it has passed its key reads and is ordered ahead
  // of any read handshaken from now on. Its W may still be on the way.
  task raw_wait_issued(line_idx_t line, ime_req write_req);
    longint start;
    start = cycle;
    while (!ds.write_issued(line) && !write_req.done) begin
      if (cycle - start > 5000) tb_fail($sformatf("%s never reached the controller", write_req.describe()));
      @(posedge env.ctrl.clk);
    end
  endtask

  // A random read ID of the port that no queued or outstanding read uses, or -1 when there is none.
  // An older read of the same ID holds back the R of a forwarded read, so only a free ID bounds its latency.
  function int raw_free_read_id(int port);
    bit used[int];
    int free[$];
    foreach (up[port].ar_queue[i]) used[int'(up[port].ar_queue[i].id)] = 1;
    foreach (up[port].reads_out[i]) used[int'(up[port].reads_out[i].id)] = 1;
    if (up[port].ar_current != null) used[int'(up[port].ar_current.id)] = 1;
    for (int id = 0; id < 2 ** UP_ID_W; id++) if (!used.exists(id)) free.push_back(id);
    if (free.size() == 0) return -1;
    return free[$urandom_range(free.size() - 1)];
  endfunction

  // A full-line write whose B the controller holds, then a read of the line handshaken once the write is
  // at the controller. Nothing leaves the read a choice: it is forwarded when forwarded is set and must
  // go to the controller otherwise. The read returns the write's data unless another key ID reads it.
  task raw_pair(int write_port, int read_port, line_idx_t line, kid_t write_kid, kid_t read_kid, bit forwarded,
                output ime_req write_req, output ime_req read_req, input line_data_t data = random_line());
    int reads_before;
    int id;
    longint start;
    ds.hold_write_b_lines[line] = 1;
    write_req = up[write_port].write_line(addr_of(line), write_kid, data);
    raw_wait_issued(line, write_req);
    reads_before = ds.reads_of(line);
    id = raw_free_read_id(read_port);
    read_req = up[read_port].read(addr_of(line), 0, read_kid, id);
    start = cycle;
    while (!read_req.done && cycle - start < 80) @(posedge env.ctrl.clk);
    if (forwarded && !read_req.done && id >= 0)
      raw_miss($sformatf("%s had no R 80 cycles after its AR with the write's B held", read_req.describe()));
    if (!forwarded && read_req.done)
      raw_miss($sformatf("%s answered while the write's B was held, so it was forwarded", read_req.describe()));
    env.wait_cycles($urandom_range(8));
    ds.hold_write_b_lines.delete(line);
    env.wait_req(write_req);
    env.wait_req(read_req);
    expect_resp(write_req, AXI_RESP_OKAY);
    if (write_kid == read_kid) expect_data(read_req, 0, data);
    if (forwarded && ds.reads_of(line) != reads_before)
      raw_miss($sformatf("%s sent an AR to the controller", read_req.describe()));
    if (!forwarded && ds.reads_of(line) != reads_before + 1)
      raw_miss($sformatf("%s sent %0d ARs to the controller, expected 1", read_req.describe(),
                         ds.reads_of(line) - reads_before));
    if (forwarded) raw_forwarded[read_port]++;
  endtask

  // Writes of fresh lines, each read back at random soon after, for data checks under free timing
  task raw_loose(int count, kid_t kids[$]);
    ime_req reqs[$];
    line_idx_t first;
    first = fresh_lines(count);
    for (int i = 0; i < count; i++) begin
      kid_t kid;
      kid = kids[$urandom_range(kids.size() - 1)];
      reqs.push_back(up[$urandom_range(1)].write_line(addr_of(first + i), kid, random_line()));
      env.wait_cycles($urandom_range(40));
      reqs.push_back(up[$urandom_range(1)].read(addr_of(first + i), 0, kid));
    end
    wait_all(reqs);
  endtask

  // TAGS

  // Every read and write tag is free: with the controller holding every R and B, as many reads and
  // writes as the tracker has entries reach it at once.
  task raw_check_tags(string what);
    ime_req reqs[$];
    line_idx_t first;
    longint start;
    env.wait_idle();
    first = fresh_lines(2 * RAW_TAGS);
    ds.hold_all_write_b = 1;
    for (int i = 0; i < RAW_TAGS; i++) reqs.push_back(up[PORT_COH].write_line(addr_of(first + i), 0, random_line()));
    start = cycle;
    while (ds.writes_waiting() < RAW_TAGS && cycle - start < 4000) @(posedge env.ctrl.clk);
    if (ds.writes_waiting() != RAW_TAGS)
      tb_fail($sformatf("%s: %0d writes at the controller with every B held, expected %0d", what, ds.writes_waiting(),
                        RAW_TAGS));
    ds.hold_all_write_b = 0;
    wait_all(reqs);
    reqs.delete();
    ds.hold_all_reads = 1;
    for (int i = 0; i < RAW_TAGS; i++) reqs.push_back(up[i%2].read(addr_of(first + RAW_TAGS + i), 0, 0));
    start = cycle;
    while (ds.reads_waiting() < RAW_TAGS && cycle - start < 4000) @(posedge env.ctrl.clk);
    if (ds.reads_waiting() != RAW_TAGS)
      tb_fail($sformatf("%s: %0d reads at the controller with every R held, expected %0d", what, ds.reads_waiting(),
                        RAW_TAGS));
    ds.hold_all_reads = 0;
    wait_all(reqs);
    tb_info($sformatf("%s: %0d writes and %0d reads were at the controller at once", what, RAW_TAGS,
                      RAW_TAGS));
  endtask

  // TESTS

  // COUNTER TIMING

  bit raw_polling;
  bit raw_poll_running;
  ime_apb_txn raw_polls[$];

  // PORTn_RD_FWD read back to back, from a random phase so that some reads fall in the cycle after an
  // R beat whichever parity the R has
  task raw_poll_counter(int port);
    raw_poll_running = 1;
    raw_polls.delete();
    env.wait_cycles($urandom_range(1));
    while (raw_polling) begin
      ime_apb_txn txn;
      txn = new();
      txn.addr = port ? PORT1_RD_FWD_ADDR : PORT0_RD_FWD_ADDR;
      fw.apb.run(txn);
      raw_polls.push_back(txn);
    end
    raw_poll_running = 0;
  endtask

  // A forwarded read that returns OKAY is counted from the cycle after its first R beat is presented at
  // the latest, and never before its AR handshake. Returns the reads that fell in that cycle.
  function int raw_check_count_timing(ime_req read_req, int counted);
    int exact;
    if (read_req.first_rvalid_cycle < 0) raw_miss($sformatf("%s: no R beat was seen", read_req.describe()));
    foreach (raw_polls[i]) begin
      ime_apb_txn txn;
      txn = raw_polls[i];
      if (txn.aborted) continue;
      if (txn.slverr) raw_miss($sformatf("PSLVERR on a read of PORT%0d_RD_FWD", read_req.port));
      if (txn.cycle == read_req.first_rvalid_cycle + 1) exact++;
      if (txn.cycle > read_req.first_rvalid_cycle && txn.rdata != counted + 1)
        raw_miss($sformatf("%s: PORT%0d_RD_FWD reads %0d in cycle %0d, the first R beat was in cycle %0d, expected %0d",
                           read_req.describe(), read_req.port, txn.rdata, txn.cycle, read_req.first_rvalid_cycle,
                           counted + 1));
      if (txn.cycle <= read_req.hs_cycle && txn.rdata != counted)
        raw_miss($sformatf("%s: PORT%0d_RD_FWD reads %0d in cycle %0d, before the AR handshake in cycle %0d",
                           read_req.describe(), read_req.port, txn.rdata, txn.cycle, read_req.hs_cycle));
      if (txn.rdata != counted && txn.rdata != counted + 1)
        raw_miss($sformatf("%s: PORT%0d_RD_FWD reads %0d in cycle %0d, expected %0d or %0d", read_req.describe(),
                           read_req.port, txn.rdata, txn.cycle, counted, counted + 1));
    end
    return exact;
  endfunction

  task raw_basic();
    ime_req write_req;
    ime_req read_req;
    int pairs;
    int exact;
    start();
    raw_keys();
    raw_expect_enable(1, "after reset");
    raw_clear_counts();
    foreach (up[p]) up[p].track_rvalid = 1;
    foreach (raw_kid[k]) begin
      for (int n = 0; n < 8; n++) begin
        automatic int read_port = (n / 2) % 2;
        int counted;
        counted = raw_forwarded[read_port];
        raw_polling = 1;
        raw_poll_running = 1;
        fork
          raw_poll_counter(read_port);
        join_none
        raw_pair(n % 2, read_port, fresh_lines(1), raw_kid[k], raw_kid[k], 1, write_req, read_req);
        raw_polling = 0;
        while (raw_poll_running) @(posedge env.ctrl.clk);
        exact += raw_check_count_timing(read_req, counted);
        pairs++;
      end
    end
    foreach (up[p]) up[p].track_rvalid = 0;
    tb_info($sformatf("PORTn_RD_FWD read %0d times in the cycle after a forwarded read's first R beat", exact));
    if (exact == 0) tb_fail("no PORTn_RD_FWD read fell in the cycle after a forwarded read's first R beat");
    raw_check_counts("after pairs of every mode");
    raw_loose(200, {raw_kid[0], raw_kid[1], raw_kid[2], raw_kid[3], raw_kid[4]});
    raw_check_counts("after reads of free timing", 0);
    $display("FIGURE raw_basic %0d forwarded pairs, %0d and %0d reads counted on ports 0 and 1", pairs,
             raw_forwarded[0], raw_forwarded[1]);
  endtask

  task raw_kid_mismatch();
    ime_req write_req;
    ime_req read_req;
    int pairs;
    start();
    raw_keys();
    raw_clear_counts();
    foreach (raw_kid[w]) begin
      foreach (raw_kid[r]) begin
        if (w == r) continue;
        raw_pair($urandom_range(1), $urandom_range(1), fresh_lines(1), raw_kid[w], raw_kid[r], 0, write_req, read_req);
        pairs++;
      end
    end
    raw_check_counts("after reads of other key IDs");
    $display("FIGURE raw_kid_mismatch %0d reads of another key ID, none forwarded", pairs);
  endtask

  task raw_key_switch();
    kid_t kid;
    cipher_e mode;
    line_idx_t line;
    line_data_t data;
    ime_req write_req;
    ime_req read_req;
    ime_req reqs[$];
    int reads_before;
    int cases;
    start();
    kid = unused_kid();
    program_key(kid, CIPH_XTS128);
    raw_clear_counts();

    for (int round = 0; round < 4; round++) begin
      // B held across one switch, then across two with a zeroize between
      for (int switches = 1; switches <= 2; switches++) begin
        line = fresh_lines(1);
        data = random_line();
        ds.hold_write_b_lines[line] = 1;
        write_req = up[round%2].write_line(addr_of(line), kid, data);
        raw_wait_issued(line, write_req);
        mode = chance(50) ? CIPH_XTS128 : CIPH_XTS256;
        program_key(kid, mode);
        if (switches == 2) begin
          int code;
          fw.ime_key_zeroize(kid, code);
          if (code != 0) tb_fail($sformatf("ime_key_zeroize kid %0d returned code %0d", kid, code));
          ds.forbid_line(line + 1);
          read_and_wait(0, line + 1, kid, read_req);
          expect_resp(read_req, AXI_RESP_SLVERR);
          ds.forbidden.delete();
          program_key(kid, chance(50) ? CIPH_XTS128 : CIPH_XTS256);
        end
        reads_before = ds.reads_of(line);
        read_req = up[(round + 1) % 2].read(addr_of(line), 0, kid);
        env.wait_cycles(60);
        if (read_req.done) raw_miss($sformatf("%s answered with the write's B held, after %0d switches", read_req.describe(),
                                              switches));
        ds.hold_write_b_lines.delete(line);
        env.wait_req(write_req);
        env.wait_req(read_req);
        expect_resp(write_req, AXI_RESP_OKAY);
        expect_resp(read_req, AXI_RESP_OKAY);
        if (ds.reads_of(line) != reads_before + 1)
          raw_miss($sformatf("%s after %0d switches sent %0d ARs, expected 1", read_req.describe(), switches,
                             ds.reads_of(line) - reads_before));
        drain_log();
        cases++;
      end

      // a read handshaken before the switch and admitted after it, held back by a CAP of 0
      line = fresh_lines(1);
      data = random_line();
      ds.hold_write_b_lines[line] = 1;
      write_req = up[PORT_COH].write_line(addr_of(line), kid, data);
      raw_wait_issued(line, write_req);
      fw.ime_port_share(PORT_IO, 1, 0);
      reads_before = ds.reads_of(line);
      read_req = up[PORT_IO].read(addr_of(line), 0, kid);
      reqs = {read_req};
      wait_handshakes(reqs);
      fw.write_key_data(CIPH_XTS256, random_key(CIPH_XTS256), random_key(CIPH_XTS256));
      send_command(KEY_OP_PROGRAM, kid, CIPH_XTS256);
      if (read_req.hs_cycle >= command_cycle) tb_fail($sformatf("%s handshaken after the KEY_CMD write",
                                                               read_req.describe()));
      wait_switch();
      fw.ime_port_share(PORT_IO, 1, CAP_WINDOW);
      env.wait_cycles(60);
      if (read_req.done) raw_miss($sformatf("%s of the retiring key answered with the write's B held",
                                            read_req.describe()));
      ds.hold_write_b_lines.delete(line);
      env.wait_req(write_req);
      env.wait_req(read_req);
      expect_command_ok("program during a held read");
      pool_mode[kid] = CIPH_XTS256;
      expect_resp(write_req, AXI_RESP_OKAY);
      expect_data(read_req, 0, data);
      if (ds.reads_of(line) != reads_before + 1)
        raw_miss($sformatf("%s of the retiring key sent %0d ARs, expected 1", read_req.describe(),
                           ds.reads_of(line) - reads_before));
      cases++;
    end
    raw_check_counts("after reads across key switches");

    // the same key ID forwards again once no switch is in flight
    for (int n = 0; n < 4; n++) raw_pair(n % 2, n / 2, fresh_lines(1), kid, kid, 1, write_req, read_req);
    raw_check_counts("after pairs with the new key");
    $display("FIGURE raw_key_switch %0d reads across switches, none forwarded", cases);
  endtask

  // RAW STREAM

  bit raw_stream_on;
  int raw_streams_running;
  ime_req raw_stream_reads[$];

  // Writes of fresh lines as fast as the port takes them, each read back 32 cycles after its handshake
  task raw_stream(int port, line_idx_t first);
    line_idx_t next;
    ime_req written[$];
    next = first;
    raw_streams_running++;
    while (raw_stream_on || written.size() != 0) begin
      while (raw_stream_on && up[port].aw_queue.size() < 4) begin
        written.push_back(up[port].write_line(addr_of(next), pick_kid(), random_line()));
        next++;
      end
      while (written.size() != 0 && written[0].hs_cycle >= 0 && cycle >= written[0].hs_cycle + 32) begin
        ime_req write_req;
        write_req = written.pop_front();
        raw_stream_reads.push_back(up[port].read(write_req.addr, 0, write_req.kid));
      end
      @(posedge env.ctrl.clk);
    end
    raw_streams_running--;
  endtask

  task raw_stream_setup();
    program_pool(64);
    bypass_rate = 0;
    fw.ime_port_share(0, 1, CAP_WINDOW);
    fw.ime_port_share(1, 1, CAP_WINDOW);
    ds.fixed_mode = 1;
    ds.fixed_latency = 60;
    foreach (up[p]) begin
      up[p].set_timing(0, 100);
      up[p].w_early_rate = 0;
    end
  endtask

  task raw_stream_start();
    raw_stream_reads.delete();
    raw_stream_on = 1;
    foreach (up[p]) begin
      automatic int port = p;
      automatic line_idx_t first = fresh_lines(40000);
      fork
        raw_stream(port, first);
      join_none
    end
    while (raw_streams_running != NUM_PORTS) @(posedge env.ctrl.clk);
  endtask

  task raw_stream_stop();
    raw_stream_on = 0;
    while (raw_streams_running != 0) @(posedge env.ctrl.clk);
    env.wait_idle();
  endtask

  task raw_thru();
    longint ars_before;
    longint writes_before;
    longint reads_before;
    longint window_start;
    real write_rate;
    real read_rate;
    start();
    raw_stream_setup();
    raw_clear_counts();
    ars_before = ds.reads_taken_total;
    raw_stream_start();
    env.wait_cycles(2000);
    window_start = cycle;
    writes_before = up[0].b_count + up[1].b_count;
    reads_before = up[0].r_beats + up[1].r_beats;
    env.wait_cycles(20000);
    write_rate = real'(up[0].b_count + up[1].b_count - writes_before) / real'(cycle - window_start);
    read_rate = real'(up[0].r_beats + up[1].r_beats - reads_before) / real'(cycle - window_start);
    raw_stream_stop();
    $display("FIGURE raw_thru write %0.4f read %0.4f lines per cycle, %0d ARs for %0d reads", write_rate, read_rate,
             ds.reads_taken_total - ars_before, raw_stream_reads.size());
    if (write_rate < 0.95 || read_rate < 0.95)
      raw_miss($sformatf("RAW stream write %0.4f read %0.4f lines per cycle, target 0.95 each", write_rate, read_rate));
    if (ds.reads_taken_total != ars_before)
      raw_miss($sformatf("%0d ARs for the %0d reads of the RAW stream, expected none", ds.reads_taken_total - ars_before,
                         raw_stream_reads.size()));
    foreach (raw_stream_reads[i]) raw_forwarded[raw_stream_reads[i].port]++;
    raw_check_counts("after the stream");
  endtask

  // A key command, with the cycle of its KEY_CMD write and the first cycle in which KEY_STS reads BUSY
  // clear. That cycle is taken from o_irq with only KEY_DONE enabled: KEY_DONE is set in the cycle after
  // it, and o_irq rises one cycle later still.
  task raw_timed_command(key_op_e op, kid_t kid, cipher_e mode, output longint taken, output longint ended);
    ime_apb_txn txn;
    int code;
    bit error;
    longint start;
    if (op == KEY_OP_PROGRAM) begin
      fw.write_key_data(mode, random_key(mode), random_key(mode));
      pool_mode[kid] = mode;
    end
    fw.write_ok(REG_IRQ_ENABLE, 32'(1) << IRQ_KEY_DONE);
    fw.write_ok(REG_IRQ_STATUS, 32'(1) << IRQ_KEY_DONE);
    env.wait_cycles(3);
    if (env.apb.vif.irq !== 1'b0) tb_fail("o_irq high with KEY_DONE cleared before a key command");
    env.apb.irq_trace.delete();
    env.apb.irq_trace_on = 1;
    txn = new();
    txn.write = 1;
    txn.addr = REG_KEY_CMD;
    txn.wdata = fw.key_cmd_word(op, kid, mode);
    fw.apb.run(txn);
    if (txn.slverr) tb_fail($sformatf("PSLVERR on KEY_CMD %s for kid %0d", op.name(), kid));
    taken = txn.cycle;
    fw.finish_command(kid, code, error);
    if (code != 0 || error) tb_fail($sformatf("KEY_CMD %s for kid %0d ended with code %0d", op.name(), kid, code));
    start = cycle;
    while (env.apb.vif.irq !== 1'b1 && cycle - start < 8) @(posedge env.ctrl.clk);
    env.wait_cycles(1);
    env.apb.irq_trace_on = 0;
    ended = -1;
    for (longint c = taken + 1; c <= cycle; c++) begin
      if (env.apb.irq_trace.exists(c) && env.apb.irq_trace[c] === 1'b1) begin
        ended = c - 2;
        break;
      end
    end
    if (ended < taken) tb_fail($sformatf("no KEY_DONE on o_irq after KEY_CMD %s for kid %0d", op.name(), kid));
    fw.write_ok(REG_IRQ_STATUS, 32'(1) << IRQ_KEY_DONE);
    fw.write_ok(REG_IRQ_ENABLE, 0);
  endtask

  task raw_isolation();
    longint ars_before;
    longint starts[$];
    longint ends[$];
    int quiet_worst;
    int busy_worst;
    int busy_reads;
    kid_t other;
    start();
    raw_stream_setup();
    other = unused_kid();
    raw_clear_counts();
    ars_before = ds.reads_taken_total;
    raw_stream_start();
    env.wait_cycles(1500);
    for (int n = 0; n < 4; n++) begin
      longint taken;
      longint ended;
      if (n % 2 == 0) raw_timed_command(KEY_OP_PROGRAM, other, chance(50) ? CIPH_XTS128 : CIPH_XTS256, taken, ended);
      else raw_timed_command(KEY_OP_ZEROIZE, other, CIPH_BYPASS, taken, ended);
      starts.push_back(taken);
      ends.push_back(ended);
      tb_info($sformatf("key command %0d ran from cycle %0d to %0d", n, taken, ended));
      env.wait_cycles(800);
    end
    raw_stream_stop();

    // R latency of the reads handshaken from a KEY_CMD write to the end of its command against every other
    // read of the stream
    foreach (raw_stream_reads[i]) begin
      ime_req req;
      int latency;
      bit busy;
      req = raw_stream_reads[i];
      latency = int'(req.first_r_cycle - req.hs_cycle);
      raw_forwarded[req.port]++;
      busy = 0;
      foreach (starts[c]) if (req.hs_cycle >= starts[c] && req.hs_cycle <= ends[c]) busy = 1;
      if (busy) begin
        busy_reads++;
        if (latency > busy_worst) busy_worst = latency;
      end else if (latency > quiet_worst) quiet_worst = latency;
    end
    $display("FIGURE raw_isolation worst R latency %0d cycles during key commands, %0d otherwise, %0d ARs", busy_worst,
             quiet_worst, ds.reads_taken_total - ars_before);
    tb_info($sformatf("%0d of %0d stream reads were handshaken during a key command", busy_reads,
                      raw_stream_reads.size()));
    if (busy_reads == 0) tb_fail("no stream read was handshaken during a key command");
    if (busy_worst > quiet_worst + 4)
      raw_miss($sformatf("key commands moved the stream's R latency from %0d to %0d cycles, limit 4", quiet_worst,
                         busy_worst));
    if (ds.reads_taken_total != ars_before)
      raw_miss($sformatf("%0d ARs for the reads of the RAW stream, expected none", ds.reads_taken_total - ars_before));
    raw_check_counts("after the stream");
  endtask

  task raw_latency();
    int worst[5];
    int overall;
    string text;
    start();
    raw_keys();
    ds.fixed_mode = 1;
    ds.fixed_latency = 60;
    foreach (up[p]) begin
      up[p].set_timing(0, 100);
      up[p].w_early_rate = 0;
    end
    raw_clear_counts();
    foreach (raw_kid[k]) begin
      for (int n = 0; n < 4; n++) begin
        line_idx_t line;
        line_data_t data;
        ime_req write_req;
        ime_req read_req;
        int latency;
        int port;
        port = n % 2;
        line = fresh_lines(1);
        data = random_line();
        env.wait_idle();
        ds.hold_write_b_lines[line] = 1;
        write_req = up[port].write_line(addr_of(line), raw_kid[k], data);
        raw_wait_issued(line, write_req);
        env.wait_cycles(20);
        read_req = up[(n / 2) % 2].read(addr_of(line), 0, raw_kid[k]);
        env.wait_cycles(80);
        ds.hold_write_b_lines.delete(line);
        env.wait_req(read_req);
        env.wait_req(write_req);
        expect_data(read_req, 0, data);
        latency = int'(read_req.first_r_cycle - read_req.hs_cycle);
        if (latency > worst[k]) worst[k] = latency;
        raw_forwarded[(n / 2) % 2]++;
      end
    end
    text = "";
    foreach (worst[k]) begin
      text = {text, $sformatf(" %s %0d", raw_label[k], worst[k])};
      if (worst[k] > overall) overall = worst[k];
    end
    $display("FIGURE raw_latency first R beat after the AR handshake, worst %0d cycles:%s", overall, text);
    if (overall > 16) raw_miss($sformatf("forwarded read latency %0d cycles, target 16", overall));
    raw_check_counts("after the latency pairs");
  endtask

  task raw_chain();
    kid_t kid_a;
    kid_t kid_b;
    kid_t kid_c;
    line_idx_t line;
    line_data_t data;
    line_data_t beats[$];
    line_mask_t masks[$];
    ime_req first_write;
    ime_req other_read;
    ime_req second_write;
    ime_req read_req;
    ime_req merge;
    int reads_before;
    bit other_after;
    rekey_state_e state;
    bit error;
    bit refused;
    int holes;
    int code;
    rekey_ptr_t ptr;
    start();
    kid_a = unused_kid();
    mac_key(kid_a, CIPH_XTS128, chance(50));
    kid_b = unused_kid();
    mac_key(kid_b, CIPH_XTS256, 0);
    kid_c = unused_kid();
    mac_key(kid_c, CIPH_XTS256, chance(50));
    raw_clear_counts();

    for (int round = 0; round < 4; round++) begin
      // W1, a read of another key ID, W2 and a read forwarded from W2
      line = fresh_lines(1);
      ds.hold_write_b_lines[line] = 1;
      first_write = up[round%2].write_line(addr_of(line), kid_a, random_line());
      raw_wait_issued(line, first_write);
      other_read = up[(round + 1) % 2].read(addr_of(line), 0, kid_b);
      data = random_line();
      second_write = up[round%2].write_line(addr_of(line), kid_a, data);
      env.wait_cycles(40);

      // the read of the other key ID may be ordered before W2 or after it, so it may wait for W2's B
      ds.pass_write_b[line] = 1;
      env.wait_req(first_write);
      ds.pass_write_b.delete(line);
      raw_wait_issued(line, second_write);
      reads_before = ds.reads_of(line);
      read_req = up[(round / 2) % 2].read(addr_of(line), 0, kid_a);
      env.wait_cycles(80);
      if (!read_req.done) raw_miss($sformatf("%s behind W2 had no R with W2's B held", read_req.describe()));
      other_after = !other_read.done;
      ds.hold_write_b_lines.delete(line);
      env.wait_req(second_write);
      env.wait_req(other_read);
      env.wait_req(read_req);
      expect_data(read_req, 0, data);
      // The read of the other key ID is still open with W2's B held only when it was ordered after W2,
      // and then it sends its AR after that B
      if (ds.reads_of(line) != reads_before + int'(other_after))
        raw_miss($sformatf("%s behind W2 sent an AR", read_req.describe()));
      raw_forwarded[(round / 2) % 2]++;

      // a read-modify-write as the newest write of the line
      line = page_lines(1);
      ds.hold_write_b_lines[line] = 1;
      first_write = up[PORT_COH].write_line(addr_of(line), kid_a, random_line());
      raw_wait_issued(line, first_write);
      beats = {random_line()};
      masks = {line_mask_t'(64'h0000_ffff_0000_ff00)};
      merge = up[PORT_IO].write(addr_of(line), 0, kid_a, beats, masks);
      env.wait_cycles(20);
      ds.hold_merge_b = 1;
      ds.hold_write_b_lines.delete(line);
      env.wait_req(first_write);
      while (!ds.write_waiting(line, 1)) @(posedge env.ctrl.clk);
      reads_before = ds.reads_of(line);
      read_req = up[round%2].read(addr_of(line), 0, kid_a);
      env.wait_cycles(60);
      if (read_req.done) raw_miss($sformatf("%s behind a read-modify-write answered before its B", read_req.describe()));
      ds.hold_merge_b = 0;
      env.wait_req(merge);
      env.wait_req(read_req);
      expect_resp(merge, AXI_RESP_OKAY);
      expect_resp(read_req, AXI_RESP_OKAY);
      if (ds.reads_of(line) != reads_before + 1)
        raw_miss($sformatf("%s behind a read-modify-write sent %0d ARs, expected 1", read_req.describe(),
                           ds.reads_of(line) - reads_before));
    end

    // a job line as the newest write of the line, in a region written under SRC
    line = page_lines(4);
    write_batch(line, 4, kid_a, beats);
    ds.hold_write_b_lines[line] = 1;
    data = random_line();
    first_write = up[PORT_COH].write_line(addr_of(line), kid_a, data);
    raw_wait_issued(line, first_write);
    fw.ime_rekey_start(kid_a, kid_c, line, 4, refused, code);
    if (refused) tb_fail($sformatf("ime_rekey_start refused with code %0d", code));
    env.wait_cycles(40);
    ds.hold_merge_b = 1;
    ds.hold_write_b_lines.delete(line);
    env.wait_req(first_write);
    while (!ds.write_waiting(line, 1)) @(posedge env.ctrl.clk);
    reads_before = ds.reads_of(line);
    read_req = up[PORT_COH].read(addr_of(line), 0, kid_a);
    env.wait_cycles(60);
    if (read_req.done) raw_miss($sformatf("%s behind a job line answered before the job's B", read_req.describe()));
    ds.hold_merge_b = 0;
    env.wait_req(read_req);
    expect_data(read_req, 0, data);
    if (ds.reads_of(line) != reads_before + 1)
      raw_miss($sformatf("%s behind a job line sent %0d ARs, expected 1", read_req.describe(),
                         ds.reads_of(line) - reads_before));
    fw.ime_rekey_wait(state, error, holes, ptr);
    if (state != REKEY_DONE || error) tb_fail($sformatf("re-key job ended in %s, ERROR %0d", state.name(), error));
    fw.ime_rekey_release(refused, code);
    raw_check_counts("after the chains");
    $display("FIGURE raw_chain %0d reads forwarded from the second write, none behind a merge or a job line",
             raw_forwarded[0] + raw_forwarded[1]);
  endtask

  task raw_same_cycle();
    int same_cycle;
    int without_ar;
    int old_count;
    int new_count;
    line_idx_t lines[$];
    kid_t line_kid[$];
    line_data_t plain[$];
    start();
    program_pool(4);
    same_line_setup(8, lines, line_kid, plain);
    foreach (up[p]) up[p].set_timing(0, 100);
    for (int n = 0; n < 48; n++) begin
      int i;
      int write_port;
      int read_port;
      int reads_before;
      ime_req write_req;
      ime_req read_req;
      line_data_t old_data;
      env.wait_idle();
      i = $urandom_range(lines.size() - 1);
      old_data = plain[i];
      plain[i] = random_line();
      write_port = n % 2;
      read_port = (n / 2) % 2;
      reads_before = ds.reads_of(lines[i]);
      @(posedge env.ctrl.clk);
      write_req = up[write_port].write_line(addr_of(lines[i]), line_kid[i], plain[i]);
      write_req.w_early = (n / 4) % 2;
      read_req = up[read_port].read(addr_of(lines[i]), 0, line_kid[i]);
      env.wait_req(write_req);
      env.wait_req(read_req);
      if (write_req.hs_cycle == read_req.hs_cycle) same_cycle++;
      if (ds.reads_of(lines[i]) == reads_before) without_ar++;
      expect_resp(write_req, AXI_RESP_OKAY);
      expect_old_or_new(read_req, old_data, plain[i], old_count, new_count);
    end
    $display("FIGURE raw_same_cycle %0d of 48 pairs handshaken in one cycle, %0d reads without an AR, %0d new %0d old",
             same_cycle, without_ar, new_count, old_count);
    if (same_cycle < 12) tb_fail($sformatf("only %0d of 48 pairs were handshaken in one cycle", same_cycle));
  endtask

  task raw_write_fail();
    int banks[3] = '{BANK_WK2, BANK_WK1, BANK_WMAC};
    int failed_reads;
    ime_req write_req;
    ime_req read_req;
    ime_req reqs[$];
    line_idx_t line;
    line_data_t old_data;
    line_data_t data;
    kid_t kid;
    start();
    kid = unused_kid();
    raw_clear_counts();

    // KEY_UE on the write: no read returns its data, before or after its handshake
    foreach (banks[b]) begin
      mac_key(kid, chance(50) ? CIPH_XTS128 : CIPH_XTS256, banks[b] == BANK_WMAC);
      line = fresh_lines(1);
      old_data = random_line();
      write_and_wait(0, line, kid, old_data, write_req);
      flip_key_bit(banks[b], kid, 1, 3);
      flip_key_bit(banks[b], kid, 1, 60);
      model_key_fault_bank(kid, banks[b]);
      ds.forbidden_writes[line] = 1;
      reqs.delete();
      reqs.push_back(up[1].read(addr_of(line), 0, kid));
      data = random_line();
      write_req = up[b%2].write_line(addr_of(line), kid, data);
      for (int n = 0; n < 6; n++) begin
        env.wait_cycles($urandom_range(12));
        reqs.push_back(up[n%2].read(addr_of(line), 0, kid));
      end
      env.wait_req(write_req);
      expect_resp(write_req, AXI_RESP_SLVERR);
      for (int n = 0; n < 4; n++) reqs.push_back(up[n%2].read(addr_of(line), 0, kid));
      wait_all(reqs);
      foreach (reqs[r]) expect_data(reqs[r], 0, old_data);
      failed_reads += reqs.size();
      pop_expect(addr_of(line), kid, b % 2, 1, ERR_KEY_UE);
      ds.forbidden_writes.delete();
    end

    // DS_WR after the write forwarded: its data or the line the controller kept, never a mix
    mac_key(kid, CIPH_XTS256, 1);
    for (int n = 0; n < 4; n++) begin
      int reads_before;
      line = fresh_lines(1);
      old_data = random_line();
      write_and_wait(n % 2, line, kid, old_data, write_req);
      ds.write_error_lines[line] = 1;
      ds.hold_write_b_lines[line] = 1;
      data = random_line();
      write_req = up[n%2].write_line(addr_of(line), kid, data);
      raw_wait_issued(line, write_req);
      reads_before = ds.reads_of(line);
      read_req = up[(n + 1) % 2].read(addr_of(line), 0, kid);
      env.wait_cycles(80);
      if (!read_req.done) raw_miss($sformatf("%s had no R with the write's B held", read_req.describe()));
      ds.hold_write_b_lines.delete(line);
      env.wait_req(write_req);
      env.wait_req(read_req);
      expect_resp(write_req, AXI_RESP_SLVERR);
      if (read_req.r_resp[0] != AXI_RESP_OKAY || (read_req.r_data[0] != data && read_req.r_data[0] != old_data))
        tb_fail($sformatf("%s after DS_WR: expected %s or %s, seen resp %0d %s", read_req.describe(), line_text(data),
                          line_text(old_data), read_req.r_resp[0], line_text(read_req.r_data[0])));
      if (ds.reads_of(line) != reads_before) raw_miss($sformatf("%s sent an AR", read_req.describe()));
      raw_forwarded[(n + 1) % 2]++;
      pop_expect(addr_of(line), kid, n % 2, 1, ERR_DS_WR);
      ds.write_error_lines.delete();
      read_and_wait(n % 2, line, kid, read_req);
      expect_data(read_req, 0, old_data);
    end
    raw_check_counts("after writes that failed");
    $display("FIGURE raw_write_fail %0d reads beside writes failing with KEY_UE, 4 forwarded ahead of DS_WR",
             failed_reads);
  endtask

  // Writes and reads of a few lines from both ports, reads close behind writes, with the write tags
  // kept scarce so that a tag freed by a B is handed out again at once
  task raw_tag_reuse();
    line_idx_t lines[$];
    ime_req reqs[$];
    int without_ar;
    start();
    program_pool(8);
    line_set(fresh_lines(24), 24, lines);
    ds.latency_min = 20;
    ds.latency_max = 140;
    foreach (up[p]) up[p].set_timing(0, 90);
    for (int n = 0; n < 4000; n++) begin
      int port;
      line_idx_t line;
      kid_t kid;
      port = n % 2;
      wait_room(port, 96);
      line = lines[$urandom_range(lines.size() - 1)];
      kid = pool[line[2:0]];
      void'(up[port].write_line(addr_of(line), kid, random_line()));
      if (chance(60)) begin
        env.wait_cycles($urandom_range(3));
        void'(up[1-port].read(addr_of(line), 0, kid));
      end
    end
    env.wait_idle();
    raw_check_tags("after the random run");
    $display("FIGURE raw_tag_reuse 4000 writes and about 2400 reads on 24 lines, %0d controller reads",
             ds.reads_taken_total);
  endtask

  task raw_rready_stall();
    ime_req write_reqs[$];
    ime_req read_reqs[$];
    ime_req others[$];
    line_data_t plain[$];
    line_idx_t first;
    longint stalled_from;
    start();
    program_pool(4);
    raw_clear_counts();
    first = fresh_lines(32);
    up[PORT_COH].rready_rate = 0;
    for (int i = 0; i < 32; i++) begin
      plain.push_back(random_line());
      ds.hold_write_b_lines[first + i] = 1;
      write_reqs.push_back(up[i%2].write_line(addr_of(first + i), pool[i%4], plain[i]));
    end
    foreach (write_reqs[i]) raw_wait_issued(first + i, write_reqs[i]);
    foreach (write_reqs[i]) read_reqs.push_back(up[PORT_COH].read(addr_of(first + i), 0, pool[i%4]));
    wait_handshakes(read_reqs);
    stalled_from = cycle;
    env.wait_cycles(40);
    ds.hold_write_b_lines.delete();

    // forwarded reads held by RREADY hold read tags only, so writes keep flowing
    wait_all(write_reqs);
    for (int i = 0; i < 300; i++) others.push_back(up[i%2].write_line(addr_of(fresh_lines(1)), pool[i%4], random_line()));
    wait_all(others);
    if (count_open(read_reqs) != 32) tb_fail($sformatf("%0d reads answered with RREADY low", 32 - count_open(read_reqs)));
    tb_info($sformatf("300 writes done in %0d cycles with 32 reads stalled by RREADY", cycle - stalled_from));
    up[PORT_COH].rready_rate = 30;
    wait_all(read_reqs);
    foreach (read_reqs[i]) expect_data(read_reqs[i], 0, plain[i]);
    foreach (read_reqs[i]) if (ds.reads_of(first + i) != 0) raw_miss($sformatf("%s sent an AR", read_reqs[i].describe()));
    raw_forwarded[PORT_COH] = 32;
    up[PORT_COH].rready_rate = 80;
    raw_check_counts("after reads stalled by RREADY");
    $display("FIGURE raw_rready_stall 32 forwarded reads held by RREADY, 300 writes passed them in %0d cycles",
             cycle - stalled_from);
  endtask

  task raw_fwd_off();
    line_idx_t lines[$];
    ime_req write_req;
    ime_req read_req;
    start();
    program_pool(8);
    line_set(fresh_lines(32), 32, lines);
    background(lines);
    env.wait_cycles($urandom_range(600, 200));
    raw_enable(0);
    env.wait_cycles(4);
    raw_expect_enable(0, "after a clear");
    raw_clear_counts();
    for (int n = 0; n < 8; n++) raw_pair(n % 2, (n / 2) % 2, fresh_lines(1), pool[n%8], pool[n%8], 0, write_req, read_req);
    raw_check_counts("with forwarding off under traffic");
    raw_enable(1);
    env.wait_cycles(4);
    raw_expect_enable(1, "after a set");
    raw_clear_counts();
    for (int n = 0; n < 8; n++) raw_pair(n % 2, (n / 2) % 2, fresh_lines(1), pool[n%8], pool[n%8], 1, write_req, read_req);
    raw_check_counts("with forwarding on again under traffic", 0);
    stop_traffic();
    $display("FIGURE raw_fwd_off 8 reads not forwarded with ENABLE clear, 8 forwarded after it was set");
  endtask

  task raw_rekey();
    kid_t src;
    kid_t dst;
    kid_t other;
    line_idx_t base;
    line_data_t plain[$];
    rekey_state_e state;
    bit error;
    bit refused;
    int holes;
    int code;
    rekey_ptr_t ptr;
    ime_req write_req;
    ime_req read_req;
    start();
    src = unused_kid();
    mac_key(src, CIPH_XTS128, 0);
    dst = unused_kid();
    mac_key(dst, CIPH_XTS256, 1);
    other = unused_kid();
    mac_key(other, CIPH_XTS128, 0);
    base = page_lines(64);
    write_batch(base, 64, src, plain);
    fw.ime_rekey_share(1, CAP_WINDOW, 1);
    fw.ime_rekey_start(src, dst, base, 64, refused, code);
    if (refused) tb_fail($sformatf("ime_rekey_start refused with code %0d", code));
    begin
      bit [31:0] low;
      do fw.read_ok(REG_REKEY_PTR_LO, low); while (low < base[31:0] + 16);
    end
    fw.ime_rekey_stop(refused, code);
    fw.ime_rekey_wait(state, error, holes, ptr);
    if (state != REKEY_STOPPED || ptr < base + 6 || ptr > base + 52)
      tb_fail($sformatf("re-key job in %s with PTR %h, region %h to %h", state.name(), ptr, base, base + 64));
    tb_info($sformatf("job stopped at PTR %h, %0d lines re-keyed", ptr, ptr - base));
    raw_clear_counts();

    // both key IDs of the job are served with DST below PTR and with SRC from PTR up
    for (int n = 0; n < 8; n++) begin
      line_idx_t line;
      kid_t write_kid;
      kid_t read_kid;
      line = (n < 4) ? line_idx_t'(ptr) - 2 - n : line_idx_t'(ptr) + 1 + n;
      write_kid = (n % 2) ? src : dst;
      read_kid = (n % 4 < 2) ? src : dst;
      raw_pair(n % 2, (n / 2) % 2, line, write_kid, read_kid, 1, write_req, read_req);
      expect_data(read_req, 0, write_req.data[0]);
    end

    // a key ID outside the job reads another key ID's line
    raw_pair(0, 1, line_idx_t'(ptr) - 1, src, other, 0, write_req, read_req);
    raw_pair(1, 0, line_idx_t'(ptr) + 2, dst, other, 0, write_req, read_req);
    raw_check_counts("in the re-key region");
    fw.ime_rekey_resume(refused, code);
    fw.ime_rekey_wait(state, error, holes, ptr);
    if (state != REKEY_DONE || error) tb_fail($sformatf("re-key job ended in %s, ERROR %0d", state.name(), error));
    fw.ime_rekey_release(refused, code);
    $display("FIGURE raw_rekey 8 reads forwarded on both sides of PTR %h, 2 of another key ID not forwarded", ptr);
  endtask

  task raw_reset();
    line_idx_t lines[$];
    ime_req early[$];
    ime_req write_req;
    ime_req read_req;
    bit [31:0] status;
    start();
    program_pool(8);
    line_set(fresh_lines(16), 16, lines);
    for (int round = 0; round < 2; round++) begin
      background(lines);
      env.wait_cycles($urandom_range(800, 200));
      if (round == 0) raw_enable(0);
      env.wait_cycles($urandom_range(100));
      foreach (up[p]) up[p].set_timing(0, 100);
      stop_background = 1;
      env.reset($urandom_range(30, 2));
      while (background_running) @(posedge env.ctrl.clk);
      stop_background = 0;
      pool.delete();
      pool_mode.delete();

      // a write and a read of one line presented from the first cycle after the reset
      early.delete();
      early.push_back(up[0].write_line(addr_of(lines[0]), 0, random_line()));
      early.push_back(up[1].read(addr_of(lines[0]), 0, 0));
      do fw.read_ok(REG_STATUS, status); while (!status[STATUS_SCRUB_DONE]);
      wait_all(early);
      expect_resp(early[0], AXI_RESP_OKAY);
      expect_resp(early[1], AXI_RESP_OKAY);
      raw_expect_enable(1, "after reset");
      raw_check_counts("after reset");
      raw_pair(0, 1, fresh_lines(1), 0, 0, 1, write_req, read_req);
      raw_pair(1, 0, fresh_lines(1), 0, 0, 1, write_req, read_req);
      raw_check_counts("first pairs after reset");
      foreach (up[p]) up[p].set_timing(20, 80);
      program_pool(8);
      raw_clear_counts();
    end
    $display("FIGURE raw_reset 2 resets under traffic, FWD_CTRL and PORTn_RD_FWD back to reset values");
  endtask

  task raw_k2_ue();
    kid_t kid;
    line_idx_t first;
    ime_req write_reqs[$];
    ime_req read_reqs[$];
    line_data_t plain[$];
    int reads_before;
    bit [31:0] corrected;
    bit [31:0] uncorrectable;
    start();
    kid = unused_kid();
    mac_key(kid, CIPH_XTS256, 1);
    first = fresh_lines(8);
    flip_key_bit(BANK_RK2, kid, 2, 7);
    flip_key_bit(BANK_RK2, kid, 2, 50);
    model_key_fault_bank(kid, BANK_RK2);
    fw.write_ok(REG_ECC_UE_COUNT, 0);
    raw_clear_counts();
    for (int i = 0; i < 8; i++) begin
      plain.push_back(random_line());
      ds.hold_write_b_lines[first + i] = 1;
      write_reqs.push_back(up[i%2].write_line(addr_of(first + i), kid, plain[i]));
    end
    foreach (write_reqs[i]) raw_wait_issued(first + i, write_reqs[i]);
    reads_before = int'(ds.reads_taken_total);
    for (int i = 0; i < 8; i++) read_reqs.push_back(up[(i + 1) % 2].read(addr_of(first + i), 0, kid));
    env.wait_cycles(80);
    if (count_open(read_reqs) != 0) raw_miss($sformatf("%0d reads over a bad R-K2 word behind a write in the engine had no R",
                                                       count_open(read_reqs)));

    // a key command on the key ID must end while the writes still wait for their B
    if (count_open(read_reqs) == 0) program_key(kid, CIPH_XTS128);
    ds.hold_write_b_lines.delete();
    wait_all(read_reqs);
    foreach (read_reqs[i]) expect_resp(read_reqs[i], AXI_RESP_SLVERR);
    if (int'(ds.reads_taken_total) != reads_before) tb_fail("a read with a bad R-K2 word reached the controller");
    drain_log();
    if (pool_mode[kid] != CIPH_XTS128) program_key(kid, CIPH_XTS128);
    wait_all(write_reqs);
    foreach (write_reqs[i]) expect_resp(write_reqs[i], AXI_RESP_OKAY);
    read_ecc_counts(corrected, uncorrectable);
    if (uncorrectable < 8) tb_fail($sformatf("ECC_UE_COUNT %0d after 8 reads over a bad R-K2 word", uncorrectable));
    raw_check_counts("after reads over a bad R-K2 word");

    // the new key reads the old ciphertext, and forwards again
    for (int i = 0; i < 8; i++) begin
      ime_req write_req;
      ime_req read_req;
      read_and_wait(i % 2, first + i, kid, read_req);
      expect_resp(read_req, AXI_RESP_OKAY);
      raw_pair(i % 2, (i + 1) % 2, fresh_lines(1), kid, kid, 1, write_req, read_req);
    end
    raw_check_counts("after pairs with the new key");
    raw_check_tags("after reads over a bad R-K2 word");
    $display("FIGURE raw_k2_ue 8 reads failed with KEY_UE and no AR, the key command ended, ECC_UE_COUNT %0d",
             uncorrectable);
  endtask

  // Single-write lines, each read once in about the cycle the controller's B for its write arrives
  task raw_cam_empty();
    int reads_issued;
    int without_ar;
    ime_req reads[$];
    ime_req writes[$];
    line_idx_t first;
    start();
    program_pool(8);
    ds.fixed_mode = 1;
    ds.fixed_latency = 60;
    foreach (up[p]) up[p].set_timing(0, 100);
    first = fresh_lines(1500);
    fork
      begin
        for (int i = 0; i < 1500; i++) begin
          wait_room(i % 2, 48);
          writes.push_back(up[i%2].write_line(addr_of(first + i), pool[i%8], random_line()));
          if (chance(50)) @(posedge env.ctrl.clk);
        end
      end
      begin
        int next;
        bit scheduled[int];
        longint due[int];
        next = 0;
        while (reads_issued < 1500) begin
          for (int i = next; i < writes.size(); i++) begin
            if (scheduled.exists(i) || !ds.w_taken.exists(first + i)) continue;
            scheduled[i] = 1;
            due[i] = ds.w_taken[first + i] + 56 + $urandom_range(8);
          end
          while (scheduled.exists(next)) next++;
          foreach (due[i]) begin
            if (due[i] <= cycle) begin
              reads.push_back(up[(i + 1) % 2].read(addr_of(first + i), 0, pool[i%8]));
              due.delete(i);
              reads_issued++;
            end
          end
          @(posedge env.ctrl.clk);
        end
      end
    join
    wait_all(reads);
    env.wait_idle();
    for (int i = 0; i < 1500; i++) if (ds.reads_of(first + i) == 0) without_ar++;
    raw_check_tags("after reads meeting their write's B");
    $display("FIGURE raw_cam_empty 1500 lines read as their write ended, %0d without an AR, engine idle after",
             without_ar);
  endtask

  // A read forwarded from a write and held by RREADY, then a read of the line that fails after its own
  // controller read. The model first matches that controller read to the forwarded read as well, and
  // must take it back for the failing read.
  task raw_loan_pair(line_idx_t line, kid_t write_kid, kid_t fail_kid, int fault_bank, output ime_req forwarded_req,
                     output ime_req failing_req, input line_data_t data);
    ime_req write_req;
    int reads_before;
    longint start;
    ds.hold_write_b_lines[line] = 1;
    write_req = up[1].write_line(addr_of(line), write_kid, data);
    raw_wait_issued(line, write_req);
    foreach (up[p]) up[p].rready_rate = 0;
    reads_before = ds.reads_of(line);
    forwarded_req = up[0].read(addr_of(line), 0, write_kid, raw_free_read_id(0));
    env.wait_cycles(40);
    if (fault_bank >= 0) begin
      flip_key_bit(fault_bank, fail_kid, 1, 3);
      flip_key_bit(fault_bank, fail_kid, 1, 60);
      model_key_fault_bank(fail_kid, fault_bank);
    end
    ds.hold_write_b_lines.delete(line);
    env.wait_req(write_req);
    expect_resp(write_req, AXI_RESP_OKAY);
    if (ds.reads_of(line) != reads_before) raw_miss($sformatf("%s sent an AR", forwarded_req.describe()));
    failing_req = up[1].read(addr_of(line), 0, fail_kid, raw_free_read_id(1));
    start = cycle;
    while (ds.reads_of(line) == reads_before && cycle - start < 2000) @(posedge env.ctrl.clk);
    if (ds.reads_of(line) != reads_before + 1)
      tb_fail($sformatf("%s sent %0d ARs, expected 1", failing_req.describe(), ds.reads_of(line) - reads_before));
    env.wait_cycles(400);

    // the forwarded read's R first, so that it takes the controller read on loan
    up[0].rready_rate = 100;
    env.wait_req(forwarded_req);
    up[1].rready_rate = 100;
    env.wait_req(failing_req);
    foreach (up[p]) up[p].rready_rate = 80;
    expect_data(forwarded_req, 0, data);
    expect_resp(failing_req, AXI_RESP_SLVERR);
    raw_forwarded[0]++;
  endtask

  task raw_loan();
    kid_t kid;
    kid_t src;
    kid_t dst;
    kid_t other;
    line_idx_t line;
    line_idx_t base;
    line_data_t plain[$];
    ime_req forwarded_req;
    ime_req failing_req;
    rekey_state_e state;
    bit error;
    bit refused;
    int holes;
    int code;
    rekey_ptr_t ptr;
    start();
    ds.fixed_mode = 1;
    ds.fixed_latency = 60;
    raw_clear_counts();

    // KEY_UE on R-K1D after the controller read
    for (int n = 0; n < 2; n++) begin
      kid = unused_kid();
      mac_key(kid, n ? CIPH_XTS256 : CIPH_XTS128, n);
      line = fresh_lines(1);
      raw_loan_pair(line, kid, kid, BANK_RK1D, forwarded_req, failing_req, random_line());
      pop_expect(addr_of(line), kid, 1, 0, ERR_KEY_UE);
    end
    raw_check_counts("after reads failing on R-K1D");

    // MAC failure of a line that the remap serves, written by a key ID outside the job
    src = unused_kid();
    mac_key(src, CIPH_XTS128, 1);
    dst = unused_kid();
    mac_key(dst, CIPH_XTS256, 1);
    other = unused_kid();
    mac_key(other, CIPH_XTS128, 0);
    base = page_lines(8);
    write_batch(base, 8, src, plain);
    fw.ime_rekey_start(src, dst, base, 8, refused, code);
    if (refused) tb_fail($sformatf("ime_rekey_start refused with code %0d", code));
    fw.ime_rekey_wait(state, error, holes, ptr);
    if (state != REKEY_DONE || error) tb_fail($sformatf("re-key job ended in %s, ERROR %0d", state.name(), error));
    for (int n = 0; n < 4; n++)
      raw_loan_pair(base + 2 * n, other, n % 2 ? src : dst, -1, forwarded_req, failing_req, random_line());
    drain_log();
    raw_check_counts("after remapped reads failing their MAC");
    fw.ime_rekey_release(refused, code);
    $display("FIGURE raw_loan 6 forwarded reads whose controller read a failing read took back");
  endtask

