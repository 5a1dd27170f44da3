class ime_tb_tests;
  ime_tb_env env;
  ime_scoreboard sb;
  ime_firmware fw;
  ime_up_master up[NUM_PORTS];
  ime_ds_slave ds;

  kid_t pool[$];
  cipher_e pool_mode[kid_t];
  line_idx_t region;  // first line of the test's address region
  bit stop_background;
  bit background_running;
  int bypass_rate = 10;  // percent of random requests on kid 0
  bit fwd_off;  // +FWD_OFF, forwarding cleared before any traffic

  function new(ime_tb_env env);
    this.env = env;
    sb = env.sb;
    fw = env.fw;
    up = env.up;
    ds = env.ds;
    region = {2'b01, 12'($urandom), 20'd0};
  endfunction

  task run(string name);
    case (name)
      "smoke_coherent": smoke(PORT_COH);
      "smoke_io": smoke(PORT_IO);
      "random_mix": random_mix();
      "io_bursts": io_bursts();
      "read_after_write_b": read_after_write_b();
      "read_behind_write": read_behind_write();
      "write_behind_reads": write_behind_reads();
      "same_cycle_rw": same_cycle_rw();
      "key_program_idle": key_program_idle();
      "key_random_idle": key_random_idle();
      "key_zeroize_idle": key_zeroize_idle();
      "key_k1_eq_k2": key_k1_eq_k2();
      "key_data_busy": key_data_busy();
      "key_no_leak": key_no_leak();
      "key_update_traffic": key_update_traffic();
      "key_cmd_stalled_master": key_cmd_stalled_master();
      "kid_invalid": kid_invalid();
      "kid_out_of_range": kid_out_of_range();
      "unsupported": unsupported();
      "ds_slverr": ds_slverr();
      "err_log": err_log();
      "backpressure_all": backpressure_all();
      "reset_mid_traffic": reset_mid_traffic();
      "thru_read": throughput(0, 0);
      "thru_write": throughput(1, 0);
      "thru_read_both": throughput(0, 1);
      "thru_write_both": throughput(1, 1);
      "latency_idle": latency_idle();
      "key_reprogram_traffic": key_reprogram_traffic();
      "key_zeroize_traffic": key_zeroize_traffic();
      "key_burst_straddle": key_burst_straddle();
      "key_late_admission": key_late_admission();
      "key_data_while_draining": key_data_while_draining();
      "key_random_stalled_zeroize": key_random_stalled_zeroize();
      "io_unaligned_256": io_unaligned_256();
      "io_partial_then_full": io_partial_then_full();
      "rready_stall_share": rready_stall_share();
      "key_isolation": key_isolation();
      "fair_share": fair_share();
      "stray_response": stray_response();
      "key_ue_one_kid": key_ue_one_kid();
      default: begin
        bit found;
        run_rmw(name, found);
        if (!found) run_mac(name, found);
        if (!found) run_csr(name, found);
        if (!found) run_cover(name, found);
        if (!found) run_rules(name, found);
        if (!found) run_rekey(name, found);
        if (!found) run_raw(name, found);
        if (!found) run_cg(name, found);
        if (!found) tb_fail($sformatf("unknown test %s", name));
      end
    endcase
    finish();
  endtask

  `include "ime_tb_tests_review.svh"
  `include "ime_tb_tests_rmw.svh"
  `include "ime_tb_tests_csr.svh"
  `include "ime_tb_tests_cover.svh"
  `include "ime_tb_tests_mac.svh"
  `include "ime_tb_tests_rules.svh"
  `include "ime_tb_tests_rekey.svh"
  `include "ime_tb_tests_raw.svh"
  `include "ime_tb_tests_cg.svh"

  // COMMON STEPS

  task start();
    env.reset(16);
    fw.wait_scrub();
    if (fwd_off) forwarding_off();
  endtask

  task finish();
    env.wait_idle();
    compare_registers();
    drain_log();
    sb.final_check();
    if (fwd_off) check_forwarding_off();
    $display("requests %0d, R beats %0d, controller writes %0d, controller reads %0d, entropy words %0d",
             sb.requests, sb.r_beats, sb.ds_writes, sb.ds_reads, sb.entropy_words);
    $display("TEST PASSED");
    $finish;
  endtask

  // FORWARDING OFF

  task forwarding_off();
    bit [31:0] value;
    fw.write_ok(FWD_CTRL_ADDR, 0);
    fw.read_ok(FWD_CTRL_ADDR, value);
    if (value != 0) tb_fail($sformatf("FWD_CTRL reads %h after a write of 0", value));
  endtask

  // A reset in the test would have set ENABLE again, so it is read back as well as both counters.
  task check_forwarding_off();
    bit [31:0] enable;
    bit [31:0] forwarded[NUM_PORTS];
    fw.read_ok(FWD_CTRL_ADDR, enable);
    foreach (forwarded[p]) fw.read_ok(p ? PORT1_RD_FWD_ADDR : PORT0_RD_FWD_ADDR, forwarded[p]);
    $display("forwarding off: FWD_CTRL %h, PORT0_RD_FWD %0d, PORT1_RD_FWD %0d", enable, forwarded[0], forwarded[1]);
    if (enable != 0) tb_fail($sformatf("FWD_CTRL reads %h at the end of a run with forwarding off", enable));
    foreach (forwarded[p])
      if (forwarded[p] != 0) tb_fail($sformatf("PORT%0d_RD_FWD counts %0d reads with forwarding off", p, forwarded[p]));
    if (model_fwd_faults() != 0)
      tb_fail($sformatf("%0d FWD_CTRL or PORTn_RD_FWD access(es) disagreed with the model", model_fwd_faults()));
  endtask

  function addr_t addr_of(line_idx_t line);
    return {line, 6'd0};
  endfunction

  function line_idx_t fresh_lines(int count);
    line_idx_t first;
    first = region;
    region += count + 64;
    return first;
  endfunction

  task program_key(kid_t kid, cipher_e mode);
    bit [255:0] k1;
    bit [255:0] k2;
    int code;
    k1 = random_key(mode);
    k2 = random_key(mode);
    fw.ime_key_program(kid, mode, k1, k2, code);
    if (code != 0) tb_fail($sformatf("ime_key_program kid %0d %s returned code %0d", kid, mode_name(mode), code));
    pool_mode[kid] = mode;
  endtask

  function kid_t unused_kid();
    kid_t kid;
    do kid = kid_t'($urandom_range(NUM_KIDS - 1, 1)); while (pool_mode.exists(kid));
    return kid;
  endfunction

  // New key IDs, each XTS-128 or XTS-256 at random.
  task program_pool(int count);
    for (int i = 0; i < count; i++) begin
      kid_t kid;
      kid = unused_kid();
      program_key(kid, chance(50) ? CIPH_XTS128 : CIPH_XTS256);
      pool.push_back(kid);
    end
  endtask

  function kid_t pick_kid();
    if (pool.size() == 0 || chance(bypass_rate)) return 0;
    return pool[$urandom_range(pool.size() - 1)];
  endfunction

  task wait_room(int port, int limit);
    while (up[port].outstanding() >= limit) @(posedge env.ctrl.clk);
  endtask

  task write_and_wait(int port, line_idx_t line, kid_t kid, line_data_t data, output ime_req req);
    req = up[port].write_line(addr_of(line), kid, data);
    env.wait_req(req);
  endtask

  task read_and_wait(int port, line_idx_t line, kid_t kid, output ime_req req);
    req = up[port].read(addr_of(line), 0, kid);
    env.wait_req(req);
  endtask

  function void expect_resp(ime_req req, bit [AXI_RESP_W-1:0] resp);
    if (req.write && req.b_resp != resp)
      tb_fail($sformatf("%s: BRESP expected %0d seen %0d", req.describe(), resp, req.b_resp));
    if (!req.write) begin
      foreach (req.r_resp[i]) begin
        if (req.r_resp[i] != resp)
          tb_fail($sformatf("%s beat %0d: RRESP expected %0d seen %0d", req.describe(), i, resp, req.r_resp[i]));
      end
    end
  endfunction

  function void expect_data(ime_req req, int beat, line_data_t data);
    if (req.r_resp[beat] != AXI_RESP_OKAY || req.r_data[beat] != data)
      tb_fail($sformatf("%s beat %0d: expected OKAY %s seen resp %0d %s", req.describe(), beat, line_text(data),
                        req.r_resp[beat], line_text(req.r_data[beat])));
  endfunction

  // Random full-line traffic from a line set, on the ports in port_mask.
  task random_traffic(int count, int port_mask, line_idx_t lines[$], int read_rate, bit io_bursts = 0,
                      int limit = 24);
    for (int n = 0; n < count && !stop_background; n++) begin
      int port;
      line_idx_t line;
      kid_t kid;
      do port = $urandom_range(NUM_PORTS - 1); while (!port_mask[port]);
      wait_room(port, limit);
      if (stop_background) break;
      line = lines[$urandom_range(lines.size() - 1)];
      kid = pick_kid();
      if (port == PORT_IO && io_bursts) begin
        int len;
        line_data_t beats[$];
        line_mask_t masks[$];
        len = $urandom_range(3);
        if (int'(line[5:0]) + len > 63) len = 63 - int'(line[5:0]);
        if (chance(read_rate)) void'(up[port].read(addr_of(line), len, kid));
        else begin
          for (int b = 0; b <= len; b++) begin
            beats.push_back(random_line());
            masks.push_back('1);
          end
          void'(up[port].write(addr_of(line), len, kid, beats, masks));
        end
      end else if (chance(read_rate)) void'(up[port].read(addr_of(line), 0, kid));
      else void'(up[port].write_line(addr_of(line), kid, random_line()));
      if (chance(30)) @(posedge env.ctrl.clk);
    end
  endtask

  function void line_set(line_idx_t first, int count, ref line_idx_t lines[$]);
    lines.delete();
    for (int i = 0; i < count; i++) lines.push_back(first + i);
  endfunction

  // ERROR LOG

  // Pop every entry for the model. Entries lost to an overflow stay expected in the model.
  task drain_log();
    ime_err_record seen;
    bit [31:0] status;
    int lost;
    fw.read_ok(REG_ERR_STATUS, status);
    lost = status[ERR_STATUS_OVERFLOW+:8];
    do fw.ime_err_pop(seen); while (seen.valid);
    if (sb.log_outstanding() != lost)
      tb_fail($sformatf("%0d expected error log entries never popped, ERR_STATUS.OVERFLOW %0d",
                        sb.log_outstanding(), lost));
  endtask

  // Pop one entry and compare it with the one the test expects.
  task pop_expect(addr_t addr, kid_t kid, int port, bit write, err_cause_e cause);
    ime_err_record expected;
    ime_err_record seen;
    expected = new(addr, kid, port, write, cause);
    fw.ime_err_pop(seen);
    if (!expected.agrees_with(seen))
      tb_fail($sformatf("ime_err_pop expected %s seen %s", expected.describe(),
                        seen.valid ? seen.describe() : "an empty log"));
  endtask

  // A request that fails at its handshake logs the address of its first line.
  task pop_expect_request(ime_req req, err_cause_e cause);
    pop_expect({line_of(req.addr), 6'd0}, req.kid, req.port, req.write, cause);
  endtask

  // SMOKE

  task smoke(int port);
    kid_t kids[$];
    line_idx_t first;
    line_data_t plain[$];
    ime_req reqs[$];
    ime_req req;
    bit [31:0] value;
    logic [APB_ADDR_W-1:0] counter_base;
    start();
    fw.read_ok(REG_VERSION, value);
    if (value != VERSION_1_4) tb_fail($sformatf("VERSION reads %h, expected %h", value, VERSION_1_4));
    program_pool(2);
    kids = {kid_t'(0), pool[0], pool[1]};
    first = fresh_lines(64);
    counter_base = port ? REG_PORT1_RD_LINES : REG_PORT0_RD_LINES;
    for (int c = 0; c < 3; c++) fw.write_ok(counter_base + 4 * c, 0);

    foreach (kids[k]) begin
      for (int i = 0; i < 4; i++) begin
        line_data_t data;
        data = random_line();
        write_and_wait(port, first + 8 * k + i, kids[k], data, req);
        expect_resp(req, AXI_RESP_OKAY);
        read_and_wait(port, first + 8 * k + i, kids[k], req);
        expect_data(req, 0, data);
      end
    end

    // a batch with several outstanding
    for (int i = 0; i < 16; i++) begin
      plain.push_back(random_line());
      reqs.push_back(up[port].write_line(addr_of(first + 32 + i), kids[i%3], plain[i]));
    end
    foreach (reqs[i]) env.wait_req(reqs[i]);
    foreach (reqs[i]) expect_resp(reqs[i], AXI_RESP_OKAY);
    reqs.delete();
    for (int i = 0; i < 16; i++) reqs.push_back(up[port].read(addr_of(first + 32 + i), 0, kids[i%3]));
    foreach (reqs[i]) env.wait_req(reqs[i]);
    foreach (reqs[i]) expect_data(reqs[i], 0, plain[i]);

    // 28 lines each way were admitted on this port
    for (int c = 0; c < 3; c++) begin
      fw.read_ok(counter_base + 4 * c, value);
      if (value != ((c == 2) ? 0 : 28))
        tb_fail($sformatf("port %0d line counter at %h reads %0d, expected %0d", port, counter_base + 4 * c, value,
                          (c == 2) ? 0 : 28));
    end
  endtask

  // RANDOM TRAFFIC

  task random_mix();
    line_idx_t lines[$];
    start();
    program_pool(64);
    line_set(fresh_lines(256), 256, lines);
    random_traffic(3000, 2'b11, lines, 50);
  endtask

  task io_bursts();
    line_idx_t lines[$];
    line_idx_t first;
    line_data_t beats[$];
    line_mask_t masks[$];
    ime_req req;
    start();
    program_pool(8);

    // full-line bursts of one to four lines
    line_set(fresh_lines(512), 512, lines);
    random_traffic(600, 2'b10, lines, 50, 1);
    env.wait_idle();

    // a four-line write read back by a five-beat unaligned read
    for (int n = 0; n < 20; n++) begin
      kid_t kid;
      int offset;
      first = fresh_lines(8);
      if (first[5:0] > 58) first = first + 8;
      kid = pick_kid();
      beats.delete();
      masks.delete();
      for (int b = 0; b < 4; b++) begin
        beats.push_back(random_line());
        masks.push_back('1);
      end
      req = up[PORT_IO].write(addr_of(first), 3, kid, beats, masks);
      env.wait_req(req);
      expect_resp(req, AXI_RESP_OKAY);
      offset = $urandom_range(63, 1);
      req = up[PORT_IO].read(addr_of(first) + offset, 4, kid);
      env.wait_req(req);
      if (req.r_beats != 5) tb_fail($sformatf("%s returned %0d beats", req.describe(), req.r_beats));
      for (int b = 0; b < 4; b++) expect_data(req, b, beats[b]);
    end

    // unaligned five-beat reads mixed with single-line traffic
    for (int n = 0; n < 100; n++) begin
      line_idx_t line;
      line = lines[$urandom_range(lines.size() - 1)];
      if (line[5:0] > 59) line = line - 8;
      wait_room(PORT_IO, 16);
      void'(up[PORT_IO].read(addr_of(line) + $urandom_range(63, 1), 4, pick_kid()));
      if (chance(50)) void'(up[PORT_COH].write_line(addr_of(lines[$urandom_range(lines.size() - 1)]),
                                                     pick_kid(), random_line()));
    end
  endtask

  // SAME-LINE ORDERING

  // One key per line, so the old and the new plaintext are both known.
  task same_line_setup(int count, ref line_idx_t lines[$], ref kid_t line_kid[$], ref line_data_t plain[$]);
    ime_req req;
    line_set(fresh_lines(count), count, lines);
    line_kid.delete();
    plain.delete();
    foreach (lines[i]) begin
      line_kid.push_back(pick_kid());
      plain.push_back(random_line());
      write_and_wait($urandom_range(1), lines[i], line_kid[i], plain[i], req);
      expect_resp(req, AXI_RESP_OKAY);
    end
  endtask

  function void expect_old_or_new(ime_req req, line_data_t old_data, line_data_t new_data, ref int old_count,
                                  ref int new_count);
    if (req.r_resp[0] != AXI_RESP_OKAY || (req.r_data[0] != old_data && req.r_data[0] != new_data))
      tb_fail($sformatf("%s: expected old %s or new %s, seen resp %0d %s", req.describe(), line_text(old_data),
                        line_text(new_data), req.r_resp[0], line_text(req.r_data[0])));
    if (req.r_data[0] == new_data) new_count++;
    else old_count++;
  endfunction

  task background(line_idx_t lines[$]);
    stop_background = 0;
    background_running = 1;
    fork
      begin
        random_traffic(1000000, 2'b11, lines, 50, 0, 8);
        background_running = 0;
      end
    join_none
  endtask

  task stop_traffic();
    stop_background = 1;
    while (background_running) @(posedge env.ctrl.clk);
    env.wait_idle();
    stop_background = 0;
  endtask

  task read_after_write_b();
    line_idx_t lines[$];
    line_idx_t other[$];
    kid_t line_kid[$];
    line_data_t plain[$];
    ime_req req;
    start();
    program_pool(8);
    same_line_setup(16, lines, line_kid, plain);
    line_set(fresh_lines(64), 64, other);
    background(other);
    for (int n = 0; n < 60; n++) begin
      int i;
      i = $urandom_range(lines.size() - 1);
      plain[i] = random_line();
      write_and_wait($urandom_range(1), lines[i], line_kid[i], plain[i], req);
      expect_resp(req, AXI_RESP_OKAY);
      read_and_wait($urandom_range(1), lines[i], line_kid[i], req);
      expect_data(req, 0, plain[i]);
    end
    stop_traffic();
  endtask

  task read_behind_write();
    line_idx_t lines[$];
    kid_t line_kid[$];
    line_data_t plain[$];
    int old_count;
    int new_count;
    start();
    program_pool(8);
    same_line_setup(8, lines, line_kid, plain);
    for (int n = 0; n < 80; n++) begin
      int i;
      ime_req write_req;
      ime_req read_req;
      line_data_t old_data;
      i = $urandom_range(lines.size() - 1);
      old_data = plain[i];
      plain[i] = random_line();
      write_req = up[$urandom_range(1)].write_line(addr_of(lines[i]), line_kid[i], plain[i]);
      env.wait_cycles($urandom_range(6));
      read_req = up[$urandom_range(1)].read(addr_of(lines[i]), 0, line_kid[i]);
      env.wait_req(write_req);
      env.wait_req(read_req);
      expect_resp(write_req, AXI_RESP_OKAY);
      expect_old_or_new(read_req, old_data, plain[i], old_count, new_count);
    end
    tb_info($sformatf("reads behind writes: %0d returned the new line, %0d the old one", new_count, old_count));
  endtask

  task write_behind_reads();
    line_idx_t lines[$];
    kid_t line_kid[$];
    line_data_t plain[$];
    int old_count;
    int new_count;
    start();
    program_pool(8);
    ds.latency_min = 60;
    ds.latency_max = 200;
    same_line_setup(8, lines, line_kid, plain);
    for (int n = 0; n < 30; n++) begin
      int i;
      ime_req reads[$];
      ime_req write_req;
      ime_req req;
      line_data_t old_data;
      i = $urandom_range(lines.size() - 1);
      old_data = plain[i];
      plain[i] = random_line();
      for (int r = 0; r < 4; r++) reads.push_back(up[$urandom_range(1)].read(addr_of(lines[i]), 0, line_kid[i]));
      env.wait_cycles($urandom_range(12, 1));
      write_req = up[$urandom_range(1)].write_line(addr_of(lines[i]), line_kid[i], plain[i]);
      env.wait_req(write_req);
      expect_resp(write_req, AXI_RESP_OKAY);
      foreach (reads[r]) begin
        env.wait_req(reads[r]);
        expect_old_or_new(reads[r], old_data, plain[i], old_count, new_count);
      end
      read_and_wait($urandom_range(1), lines[i], line_kid[i], req);
      expect_data(req, 0, plain[i]);
    end
    tb_info($sformatf("reads ahead of writes: %0d returned the new line, %0d the old one", new_count, old_count));
  endtask

  task same_cycle_rw();
    line_idx_t lines[$];
    kid_t line_kid[$];
    line_data_t plain[$];
    int old_count;
    int new_count;
    int same_cycle;
    start();
    program_pool(8);
    same_line_setup(8, lines, line_kid, plain);
    foreach (up[p]) up[p].set_timing(0, 100);
    for (int n = 0; n < 40; n++) begin
      int i;
      int write_port;
      int read_port;
      ime_req write_req;
      ime_req read_req;
      line_data_t old_data;
      env.wait_idle();
      i = $urandom_range(lines.size() - 1);
      old_data = plain[i];
      plain[i] = random_line();
      write_port = n % 2;
      read_port = (n / 2) % 2;
      @(posedge env.ctrl.clk);
      write_req = up[write_port].write_line(addr_of(lines[i]), line_kid[i], plain[i]);
      write_req.w_early = 1;
      read_req = up[read_port].read(addr_of(lines[i]), 0, line_kid[i]);
      env.wait_req(write_req);
      env.wait_req(read_req);
      if (write_req.hs_cycle == read_req.hs_cycle) same_cycle++;
      expect_resp(write_req, AXI_RESP_OKAY);
      expect_old_or_new(read_req, old_data, plain[i], old_count, new_count);
    end
    $display("FIGURE same_cycle_pairs %0d", same_cycle);
    tb_info($sformatf("same-cycle pairs: %0d new, %0d old", new_count, old_count));
    if (same_cycle == 0) tb_fail("no read and write of one line were handshaken in the same cycle");
  endtask

  // KEY COMMANDS

  task key_program_idle();
    kid_t kid_a;
    kid_t kid_b;
    line_idx_t first;
    line_data_t plain[$];
    ime_req req;
    bit [31:0] value;
    start();
    kid_a = unused_kid();
    program_key(kid_a, CIPH_XTS128);
    kid_b = unused_kid();
    program_key(kid_b, CIPH_XTS256);
    first = fresh_lines(64);
    for (int i = 0; i < 32; i++) begin
      plain.push_back(random_line());
      write_and_wait(i % 2, first + i, i < 16 ? kid_a : kid_b, plain[i], req);
      expect_resp(req, AXI_RESP_OKAY);
    end
    for (int i = 0; i < 32; i++) begin
      read_and_wait((i / 2) % 2, first + i, i < 16 ? kid_a : kid_b, req);
      expect_data(req, 0, plain[i]);
    end

    // KEY_DONE is raised by every command and cleared by a write of one
    fw.read_ok(REG_IRQ_STATUS, value);
    if (!value[IRQ_KEY_DONE]) tb_fail($sformatf("IRQ_STATUS %h without KEY_DONE after a command", value));
    fw.write_ok(REG_IRQ_STATUS, 32'(1) << IRQ_KEY_DONE);
    fw.read_ok(REG_IRQ_STATUS, value);
    if (value[IRQ_KEY_DONE]) tb_fail($sformatf("IRQ_STATUS %h, KEY_DONE not cleared", value));

    // New keys and modes: old lines now decrypt to something else.
    program_key(kid_a, CIPH_XTS256);
    program_key(kid_b, CIPH_XTS128);
    for (int i = 0; i < 32; i++) begin
      read_and_wait(i % 2, first + i, i < 16 ? kid_a : kid_b, req);
      expect_resp(req, AXI_RESP_OKAY);
      if (req.r_data[0] == plain[i]) tb_fail($sformatf("%s still returns the plaintext of the old key", req.describe()));
    end
    for (int i = 0; i < 32; i++) begin
      plain[i] = random_line();
      write_and_wait(i % 2, first + i, i < 16 ? kid_a : kid_b, plain[i], req);
      read_and_wait((i + 1) % 2, first + i, i < 16 ? kid_a : kid_b, req);
      expect_data(req, 0, plain[i]);
    end
  endtask

  task key_random_idle();
    kid_t kids[$];
    line_idx_t first;
    line_data_t plain[$];
    ime_req req;
    int code;
    start();
    env.ent.stall_rate = 60;
    for (int k = 0; k < 3; k++) begin
      kids.push_back(unused_kid());
      pool_mode[kids[k]] = (k == 1) ? CIPH_XTS256 : CIPH_XTS128;
      fw.ime_key_random(kids[k], pool_mode[kids[k]], code);
      if (code != 0) tb_fail($sformatf("ime_key_random kid %0d returned code %0d", kids[k], code));
    end
    first = fresh_lines(64);
    for (int i = 0; i < 24; i++) begin
      plain.push_back(random_line());
      write_and_wait(i % 2, first + i, kids[i%3], plain[i], req);
      expect_resp(req, AXI_RESP_OKAY);
      read_and_wait((i / 2) % 2, first + i, kids[i%3], req);
      expect_data(req, 0, plain[i]);
    end

    // a second random key on the same kid
    fw.ime_key_random(kids[0], CIPH_XTS256, code);
    if (code != 0) tb_fail($sformatf("ime_key_random kid %0d returned code %0d", kids[0], code));
    for (int i = 0; i < 24; i += 3) begin
      read_and_wait(0, first + i, kids[0], req);
      expect_resp(req, AXI_RESP_OKAY);
      plain[i] = random_line();
      write_and_wait(1, first + i, kids[0], plain[i], req);
      read_and_wait(0, first + i, kids[0], req);
      expect_data(req, 0, plain[i]);
    end
  endtask

  task key_zeroize_idle();
    kid_t kid_a;
    kid_t kid_b;
    line_idx_t first;
    line_idx_t lines[$];
    line_data_t plain[$];
    ime_req req;
    ime_req reqs[$];
    int code;
    bit slverr;
    start();
    kid_a = unused_kid();
    program_key(kid_a, CIPH_XTS256);
    kid_b = unused_kid();
    program_key(kid_b, CIPH_XTS128);
    pool = {kid_b};
    bypass_rate = 0;
    first = fresh_lines(32);
    for (int i = 0; i < 16; i++) begin
      plain.push_back(random_line());
      write_and_wait(i % 2, first + i, kid_a, plain[i], req);
      expect_resp(req, AXI_RESP_OKAY);
    end

    fw.ime_key_zeroize(kid_a, code);
    if (code != 0) tb_fail($sformatf("ime_key_zeroize kid %0d returned code %0d", kid_a, code));

    // kid_a now fails on both ports and never reaches the controller
    for (int i = 0; i < 16; i++) ds.forbid_line(first + i);
    line_set(fresh_lines(64), 64, lines);
    background(lines);
    for (int i = 0; i < 16; i++) begin
      reqs.push_back(up[i%2].read(addr_of(first + i), 0, kid_a));
      reqs.push_back(up[(i+1)%2].write_line(addr_of(first + i), kid_a, random_line()));
    end
    foreach (reqs[i]) env.wait_req(reqs[i]);
    foreach (reqs[i]) expect_resp(reqs[i], AXI_RESP_SLVERR);
    stop_traffic();
    drain_log();

    // kid 0 cannot be zeroized
    fw.apb.write(REG_KEY_CMD, fw.key_cmd_word(KEY_OP_ZEROIZE, 0, CIPH_BYPASS), slverr);
    if (!slverr) tb_fail("KEY_CMD ZEROIZE of kid 0 was not refused with PSLVERR");

    // reprogrammed, the old lines decrypt under the new key
    ds.forbidden.delete();
    program_key(kid_a, CIPH_XTS128);
    for (int i = 0; i < 16; i++) begin
      read_and_wait(i % 2, first + i, kid_a, req);
      expect_resp(req, AXI_RESP_OKAY);
      if (req.r_data[0] == plain[i]) tb_fail($sformatf("%s returns the plaintext of a zeroized key", req.describe()));
    end
  endtask

  task key_k1_eq_k2();
    kid_t kid;
    bit [255:0] key;
    line_idx_t first;
    line_data_t plain[$];
    ime_req req;
    int code;
    bit error;
    bit slverr;
    start();
    kid = unused_kid();
    first = fresh_lines(16);

    // refused on a kid without a key, which stays invalid
    key = random_key(CIPH_XTS128);
    fw.ime_key_program(kid, CIPH_XTS128, key, key, code);
    if (code != KEY_ERR_K1_EQ_K2) tb_fail($sformatf("XTS-128 k1 == k2: CODE %0d, expected K1_EQ_K2", code));
    key = random_key(CIPH_XTS256);
    fw.ime_key_program(kid, CIPH_XTS256, key, key, code);
    if (code != KEY_ERR_K1_EQ_K2) tb_fail($sformatf("XTS-256 k1 == k2: CODE %0d, expected K1_EQ_K2", code));
    ds.forbid_line(first);
    read_and_wait(0, first, kid, req);
    expect_resp(req, AXI_RESP_SLVERR);
    pop_expect_request(req, ERR_KID_INVALID);
    write_and_wait(1, first, kid, random_line(), req);
    expect_resp(req, AXI_RESP_SLVERR);
    pop_expect_request(req, ERR_KID_INVALID);
    ds.forbidden.delete();

    // refused on a kid with a key, which keeps it
    program_key(kid, CIPH_XTS256);
    for (int i = 0; i < 8; i++) begin
      plain.push_back(random_line());
      write_and_wait(i % 2, first + i, kid, plain[i], req);
    end
    key = random_key(CIPH_XTS128);
    fw.ime_key_program(kid, CIPH_XTS128, key, key, code);
    if (code != KEY_ERR_K1_EQ_K2) tb_fail($sformatf("XTS-128 k1 == k2: CODE %0d, expected K1_EQ_K2", code));
    for (int i = 0; i < 8; i++) begin
      read_and_wait(i % 2, first + i, kid, req);
      expect_data(req, 0, plain[i]);
    end

    // only three of the eight XTS-128 words written
    key = random_key(CIPH_XTS128);
    for (int w = 0; w < 3; w++) fw.write_ok(REG_KEY_DATA0 + 4 * w, key[32*w+:32]);
    fw.start_command(KEY_OP_PROGRAM, kid, CIPH_XTS128, slverr);
    if (slverr) tb_fail("PSLVERR on KEY_CMD PROGRAM");
    fw.finish_command(kid, code, error);
    if (!error || code != KEY_ERR_WORDS_MISSING)
      tb_fail($sformatf("PROGRAM with words missing: ERROR %0d CODE %0d, expected WORDS_MISSING", error, code));

    // KEY_DATA was cleared by the refused command, so a PROGRAM with no writes is refused too
    fw.start_command(KEY_OP_PROGRAM, kid, CIPH_XTS128, slverr);
    if (slverr) tb_fail("PSLVERR on KEY_CMD PROGRAM");
    fw.finish_command(kid, code, error);
    if (!error || code != KEY_ERR_WORDS_MISSING)
      tb_fail($sformatf("PROGRAM after a clear: ERROR %0d CODE %0d, expected WORDS_MISSING", error, code));
    for (int i = 0; i < 8; i++) begin
      read_and_wait(i % 2, first + i, kid, req);
      expect_data(req, 0, plain[i]);
    end

    // a proper key afterwards still works
    program_key(kid, CIPH_XTS128);
    for (int i = 0; i < 8; i++) begin
      plain[i] = random_line();
      write_and_wait(i % 2, first + i, kid, plain[i], req);
      read_and_wait((i + 1) % 2, first + i, kid, req);
      expect_data(req, 0, plain[i]);
    end
  endtask

  task key_data_busy();
    kid_t kid_a;
    kid_t kid_b;
    line_idx_t lines[$];
    line_idx_t first;
    ime_req req;
    bit [31:0] value;
    bit slverr;
    bit error;
    int code;
    start();
    program_pool(4);
    line_set(fresh_lines(64), 64, lines);
    kid_a = unused_kid();
    kid_b = unused_kid();

    // RANDOM waits for entropy while other kids keep flowing
    env.ent.stopped = 1;
    background(lines);
    fw.start_command(KEY_OP_RANDOM, kid_a, CIPH_XTS256, slverr);
    if (slverr) tb_fail("PSLVERR on KEY_CMD RANDOM");
    env.wait_cycles(200);
    fw.read_ok(REG_KEY_STS, value);
    if (!value[KEY_STS_BUSY]) tb_fail($sformatf("KEY_STS %h not busy while RANDOM waits for entropy", value));
    fw.read_ok(REG_STATUS, value);
    if (!value[STATUS_KEY_BUSY]) tb_fail($sformatf("STATUS %h: KEY_BUSY clear while a command runs", value));
    for (int w = 0; w < KEY_DATA_WORDS; w += 5) begin
      fw.apb.write(REG_KEY_DATA0 + 4 * w, $urandom, slverr);
      if (!slverr) tb_fail($sformatf("KEY_DATA%0d write while busy got no PSLVERR", w));
    end
    fw.start_command(KEY_OP_PROGRAM, kid_b, CIPH_XTS128, slverr);
    if (!slverr) tb_fail("KEY_CMD PROGRAM while busy got no PSLVERR");
    fw.start_command(KEY_OP_RANDOM, kid_b, CIPH_XTS128, slverr);
    if (!slverr) tb_fail("KEY_CMD RANDOM while busy got no PSLVERR");
    if (up[0].idle() && up[1].idle()) tb_fail("bench error: no traffic while the command was busy");
    env.ent.stopped = 0;
    fw.finish_command(kid_a, code, error);
    if (error) tb_fail($sformatf("RANDOM ended with CODE %0d", code));
    pool_mode[kid_a] = CIPH_XTS256;
    stop_traffic();

    // the random key works, and KEY_DATA takes writes again
    first = fresh_lines(8);
    for (int i = 0; i < 8; i++) begin
      line_data_t data;
      data = random_line();
      write_and_wait(i % 2, first + i, kid_a, data, req);
      read_and_wait((i + 1) % 2, first + i, kid_a, req);
      expect_data(req, 0, data);
    end
    fw.apb.write(REG_KEY_DATA0, $urandom, slverr);
    if (slverr) tb_fail("KEY_DATA write after the command ended got PSLVERR");

    // ZEROIZE cancels a RANDOM that waits for entropy
    program_key(kid_b, CIPH_XTS128);
    env.ent.stopped = 1;
    fw.start_command(KEY_OP_RANDOM, kid_b, CIPH_XTS256, slverr);
    if (slverr) tb_fail("PSLVERR on KEY_CMD RANDOM");
    env.wait_cycles(50);
    fw.start_command(KEY_OP_ZEROIZE, kid_b, CIPH_BYPASS, slverr);
    if (slverr) tb_fail("ZEROIZE while RANDOM waits for entropy got PSLVERR");
    fw.finish_command(kid_b, code, error);
    if (!error || code != KEY_ERR_CANCELLED)
      tb_fail($sformatf("ZEROIZE over RANDOM: ERROR %0d CODE %0d, expected CANCELLED", error, code));
    env.ent.stopped = 0;
    first = fresh_lines(4);
    ds.forbid_line(first);
    read_and_wait(0, first, kid_b, req);
    expect_resp(req, AXI_RESP_SLVERR);
    pop_expect_request(req, ERR_KID_INVALID);
  endtask

  task key_no_leak();
    line_idx_t lines[$];
    bit [31:0] value;
    bit slverr;
    int code;
    start();
    program_pool(16);
    for (int k = 0; k < 6; k++) begin
      kid_t kid;
      kid = unused_kid();
      pool_mode[kid] = chance(50) ? CIPH_XTS128 : CIPH_XTS256;
      fw.ime_key_random(kid, pool_mode[kid], code);
      if (code != 0) tb_fail($sformatf("ime_key_random kid %0d returned code %0d", kid, code));
      pool.push_back(kid);
    end
    line_set(fresh_lines(128), 128, lines);
    background(lines);

    // failed requests take the error path of both ports
    for (int i = 0; i < 8; i++) begin
      ds.forbid_line(lines[0] + 200 + i);
      void'(up[i%2].read(addr_of(lines[0] + 200 + i), 0, unused_kid()));
      // AxSIZE 5 on the coherent port and a FIXED burst on the I/O port are unsupported
      void'(up[i%2].read(addr_of(lines[0] + 200 + i), 0, pool[i], -1, (i % 2) ? 6 : 5,
                         (i % 2) ? AXI_BURST_FIXED : AXI_BURST_INCR));
    end

    // every offset of the map, with key words staged in KEY_DATA
    for (int round = 0; round < 3; round++) begin
      for (int w = 0; w < KEY_DATA_WORDS; w++) fw.write_ok(REG_KEY_DATA0 + 4 * w, $urandom);
      for (int offset = 0; offset < 'h180; offset += 4) begin
        fw.apb.read(offset[APB_ADDR_W-1:0], value, slverr);
        if ((offset >= REG_KEY_DATA0 && offset < REG_KEY_DATA0 + 4 * KEY_DATA_WORDS) || offset == REG_KEY_CMD ||
            offset == REG_ERR_POP) begin
          if (value != 0 || slverr)
            tb_fail($sformatf("write-only register %h read %h PSLVERR %0d, expected 0", offset, value, slverr));
        end
        if (slverr && value != 0) tb_fail($sformatf("PSLVERR read of %h returned %h", offset, value));
      end
      program_key(pool[round], pool_mode[pool[round]]);
    end
    stop_traffic();
  endtask

  // Kid 17 is reprogrammed, given random keys, changed in mode and zeroized while its
  // reads and writes to shared lines run on both ports.
  task key_update_traffic();
    kid_t kid;
    line_idx_t lines[$];
    int code;
    start();
    program_pool(3);
    kid = 17;
    program_key(kid, CIPH_XTS128);
    pool = {kid, kid, kid, pool};
    bypass_rate = 0;
    env.ent.stall_rate = 50;
    line_set(fresh_lines(24), 24, lines);
    background(lines);
    for (int round = 0; round < 8; round++) begin
      env.wait_cycles($urandom_range(600, 100));
      case (round % 4)
        0: program_key(kid, CIPH_XTS256);
        1: fw.ime_key_random(kid, CIPH_XTS128, code);
        2: program_key(kid, CIPH_XTS128);
        default: begin
          fw.ime_key_zeroize(kid, code);
          env.wait_cycles($urandom_range(200, 20));
          program_key(kid, CIPH_XTS256);
        end
      endcase
      if (code != 0) tb_fail($sformatf("key command on kid %0d returned code %0d", kid, code));
    end
    stop_traffic();
  endtask

  // KEY COMMANDS BESIDE A STALLED MASTER

  // Cycles to BUSY clear from the KEY_CMD write, or from the admission of the last request the command waits for
  localparam int KEY_BUSY_BOUND = 2000;
  // The interface's bound from SWITCHED to BUSY clear is the controller latency plus this
  localparam int KEY_DRAIN_BOUND = 450;

  longint held_reads_issued = -1;  // cycle by which every held read had reached the controller

  task wait_taken(ime_req reqs[$], string what);
    longint start;
    start = cycle;
    foreach (reqs[i]) begin
      while (reqs[i].hs_cycle < 0) begin
        if (cycle - start > 4000) tb_fail($sformatf("bench error: %s, %s never handshaken", what, reqs[i].describe()));
        @(posedge env.ctrl.clk);
      end
    end
  endtask

  // KEY_CMD write without PSLVERR, then BUSY clear within the bound
  task expect_key_command(key_op_e op, kid_t kid, cipher_e mode, string what);
    bit [31:0] status;
    send_command(op, kid, mode);
    do begin
      read_key_status(status);
      if (status[KEY_STS_BUSY] && switch_seen_cycle >= 0
          && cycle - switch_seen_cycle > ds.fixed_latency + KEY_DRAIN_BOUND)
        tb_fail($sformatf("%s: KEY_STS %h, BUSY still set %0d cycles after SWITCHED was seen at %0d, bound %0d", what,
                          status, cycle - switch_seen_cycle, switch_seen_cycle, ds.fixed_latency + KEY_DRAIN_BOUND));
      if (status[KEY_STS_BUSY] && cycle - command_cycle > KEY_BUSY_BOUND)
        tb_fail($sformatf("%s: KEY_STS %h, BUSY still set %0d cycles after the KEY_CMD write at %0d, bound %0d", what,
                          status, cycle - command_cycle, command_cycle, KEY_BUSY_BOUND));
    end while (status[KEY_STS_BUSY]);
    if (!status[KEY_STS_DONE] || status[KEY_STS_ERROR] || status[KEY_STS_KID+:KID_W] != kid || switch_seen_cycle < 0)
      tb_fail($sformatf("%s: KEY_STS %h at the end, expected DONE without ERROR for kid %0d after SWITCHED", what,
                        status, kid));
    tb_info($sformatf("%s: KEY_CMD at %0d, BUSY seen clear at %0d", what, command_cycle, cycle));
  endtask

  // A zeroized key ID fails a read on the coherent port and a write on the given port, both logged
  task expect_kid_gone(kid_t kid, int write_port);
    line_idx_t line;
    ime_req req;
    line = fresh_lines(2);
    ds.forbid_line(line);
    ds.forbid_line(line + 1);
    read_and_wait(PORT_COH, line, kid, req);
    expect_resp(req, AXI_RESP_SLVERR);
    pop_expect_request(req, ERR_KID_INVALID);
    write_and_wait(write_port, line + 1, kid, random_line(), req);
    expect_resp(req, AXI_RESP_SLVERR);
    pop_expect_request(req, ERR_KID_INVALID);
    ds.forbidden.delete(line);
    ds.forbidden.delete(line + 1);
  endtask

  function int count_handshaken(ime_req reqs[$]);
    int count;
    count = 0;
    foreach (reqs[i]) if (reqs[i].hs_cycle >= 0) count++;
    return count;
  endfunction

  function int count_issued(ime_req reqs[$]);
    int count;
    count = 0;
    foreach (reqs[i]) count += ds.reads_of(line_of(reqs[i].addr));
    return count;
  endfunction

  // The I/O port holds RREADY low with 40 reads of kid 80 admitted, then presents 150 more. Those that the
  // port takes fill its share of the read entries and wait in the intake.
  task stalled_reads();
    line_idx_t first;
    line_data_t plain[$];
    ime_req reads[$];
    ime_req later[$];
    ime_req pending;
    bit [31:0] status;
    longint presented;
    longint released;
    int taken;
    int issued;
    program_key(80, CIPH_XTS128);
    program_key(81, CIPH_XTS256);
    program_key(84, CIPH_XTS128);
    first = fresh_lines(190);
    write_batch(first, 190, 80, plain);

    up[PORT_IO].rready_rate = 0;
    up[PORT_IO].ar_gap = 0;
    for (int i = 0; i < 40; i++) reads.push_back(up[PORT_IO].read(addr_of(first + i), 0, 80));
    wait_taken(reads, "first 40 reads of kid 80");
    env.wait_cycles(1500);
    issued = count_issued(reads);
    if (issued != 40) tb_fail($sformatf("bench error: %0d of the 40 held reads reached the controller", issued));
    expect_key_command(KEY_OP_ZEROIZE, 81, CIPH_BYPASS, "ZEROIZE kid 81 with 40 reads of kid 80 held by RREADY");

    // The reads the port did not take by the time it stops taking them are dropped, except the one on
    // ARVALID, which AXI keeps presented.
    presented = cycle;
    for (int i = 40; i < 190; i++) later.push_back(up[PORT_IO].read(addr_of(first + i), 0, 80));
    do begin
      taken = count_handshaken(later);
      env.wait_cycles(200);
    end while (count_handshaken(later) != taken);
    up[PORT_IO].ar_queue.delete();
    pending = up[PORT_IO].ar_valid ? up[PORT_IO].ar_current : null;
    foreach (later[i]) if (later[i].hs_cycle >= 0) reads.push_back(later[i]);
    if (pending != null) ds.forbid_line(line_of(pending.addr));
    env.wait_cycles(int'(presented + 1500 - cycle));
    issued = count_issued(reads);
    if (issued > RD_TAGS / 2)
      tb_fail($sformatf("%0d reads of the I/O port reached the controller with RREADY low, its share is %0d", issued,
                        RD_TAGS / 2));
    if (issued == reads.size()) tb_fail("bench error: no handshaken read waits for a read entry");
    tb_info($sformatf("%0d reads of kid 80 handshaken, %0d of them at the controller, %0d in the intake", reads.size(),
                      issued, reads.size() - issued));
    expect_key_command(KEY_OP_ZEROIZE, 81, CIPH_BYPASS,
                       $sformatf("second ZEROIZE kid 81 with %0d reads of kid 80 in the intake",
                                 reads.size() - issued));
    expect_key_command(KEY_OP_ZEROIZE, 84, CIPH_BYPASS, "ZEROIZE kid 84 after it");
    expect_kid_gone(81, PORT_COH);
    expect_kid_gone(84, PORT_COH);

    // A zeroize of kid 80 itself waits for its reads, and ends within the bound once they are admitted.
    held_reads_issued = -1;
    fork
      begin
        foreach (reads[i]) while (ds.reads_of(line_of(reads[i].addr)) == 0) @(posedge env.ctrl.clk);
        held_reads_issued = cycle;
      end
    join_none
    send_command(KEY_OP_ZEROIZE, 80, CIPH_BYPASS);
    wait_switch();
    env.wait_cycles(300);
    read_key_status(status);
    if (!status[KEY_STS_BUSY])
      tb_fail($sformatf("KEY_STS %h: ZEROIZE kid 80 ended while reads of kid 80 handshaken before it wait", status));
    released = cycle;
    up[PORT_IO].rready_rate = 100;
    do begin
      read_key_status(status);
      if (!status[KEY_STS_BUSY] && held_reads_issued < 0)
        tb_fail($sformatf("KEY_STS %h: ZEROIZE kid 80 ended before the reads of kid 80 it waits for were admitted",
                          status));
      if (status[KEY_STS_BUSY] && held_reads_issued >= 0 && cycle - held_reads_issued > KEY_BUSY_BOUND)
        tb_fail($sformatf("KEY_STS %h: ZEROIZE kid 80 still BUSY %0d cycles after its last read reached the controller",
                          status, cycle - held_reads_issued));
      if (cycle - released > fw.poll_limit)
        tb_fail($sformatf("bench error: reads of kid 80 wait %0d cycles after RREADY went high", cycle - released));
    end while (status[KEY_STS_BUSY]);
    if (status[KEY_STS_ERROR] || !status[KEY_STS_DONE] || status[KEY_STS_KID+:KID_W] != 80)
      tb_fail($sformatf("ZEROIZE kid 80: KEY_STS %h at the end, expected DONE without ERROR", status));
    tb_info($sformatf("ZEROIZE kid 80: KEY_CMD at %0d, RREADY high at %0d, last held read issued at %0d, done by %0d",
                      command_cycle, released, held_reads_issued, cycle));

    // every read handshaken before the command returns its line under the old key, the pending one fails
    wait_all(reads);
    foreach (reads[i]) expect_data(reads[i], 0, plain[line_of(reads[i].addr)-first]);
    if (pending != null) begin
      env.wait_req(pending);
      if (pending.hs_cycle <= switch_seen_cycle)
        tb_fail($sformatf("bench error: %s handshaken at %0d, before SWITCHED was seen at %0d", pending.describe(),
                          pending.hs_cycle, switch_seen_cycle));
      expect_resp(pending, AXI_RESP_SLVERR);
      pop_expect_request(pending, ERR_KID_INVALID);
      ds.forbidden.delete(line_of(pending.addr));
    end
    expect_kid_gone(80, PORT_IO);
    up[PORT_IO].ar_gap = 20;
  endtask

  // The I/O port handshakes a write of kid 82 and holds its W beat back.
  task held_w_beat();
    line_idx_t line;
    line_data_t data;
    bit [255:0] k1;
    bit [255:0] k2;
    ime_req req;
    ime_req held[$];
    ime_req check;
    program_key(82, CIPH_XTS128);
    program_key(83, CIPH_XTS256);
    line = fresh_lines(1);
    data = random_line();
    up[PORT_IO].hold_w = 1;
    req = up[PORT_IO].write_line(addr_of(line), 82, data);
    held.push_back(req);
    wait_taken(held, "write of kid 82");
    env.wait_cycles(100);
    if (req.w_sent != 0) tb_fail("bench error: the W beat of the held write was sent");
    expect_key_command(KEY_OP_ZEROIZE, 83, CIPH_BYPASS, "ZEROIZE kid 83 with a write of kid 82 waiting for its W beat");

    // a further command, a PROGRAM of a new key ID
    k1 = random_key(CIPH_XTS256);
    do k2 = random_key(CIPH_XTS256); while (k2 == k1);
    fw.write_key_data(CIPH_XTS256, k1, k2);
    expect_key_command(KEY_OP_PROGRAM, 85, CIPH_XTS256, "PROGRAM kid 85 after it");
    pool_mode[85] = CIPH_XTS256;
    expect_kid_gone(83, PORT_COH);

    // the write lands under kid 82 once its W beat is sent
    up[PORT_IO].hold_w = 0;
    env.wait_req(req);
    expect_resp(req, AXI_RESP_OKAY);
    read_and_wait(PORT_COH, line, 82, check);
    expect_data(check, 0, data);
    write_and_wait(PORT_IO, line, 85, data, check);
    expect_resp(check, AXI_RESP_OKAY);
    read_and_wait(PORT_COH, line, 85, check);
    expect_data(check, 0, data);
  endtask

  // Seeds alternate the order of the two cases.
  task key_cmd_stalled_master();
    start();
    ds.fixed_mode = 1;
    ds.fixed_latency = 40;
    if (test_seed % 2) begin
      stalled_reads();
      held_w_beat();
    end else begin
      held_w_beat();
      stalled_reads();
    end
  endtask

  // ERRORS

  task kid_invalid();
    line_idx_t first;
    kid_t bad[$];
    ime_req req;
    start();
    program_pool(4);
    first = fresh_lines(64);
    for (int i = 0; i < 6; i++) bad.push_back(unused_kid());
    for (int i = 0; i < 32; i++) ds.forbid_line(first + i);
    for (int i = 0; i < 24; i++) begin
      int port;
      port = i % 2;
      if ((i / 2) % 2) write_and_wait(port, first + i, bad[i%6], random_line(), req);
      else read_and_wait(port, first + i, bad[i%6], req);
      expect_resp(req, AXI_RESP_SLVERR);
      pop_expect_request(req, ERR_KID_INVALID);
    end

    // I/O bursts fail as a whole with one log entry
    req = up[PORT_IO].read(addr_of(first + 24), 3, bad[0]);
    env.wait_req(req);
    expect_resp(req, AXI_RESP_SLVERR);
    pop_expect_request(req, ERR_KID_INVALID);

    // mixed with valid traffic
    begin
      line_idx_t lines[$];
      line_set(fresh_lines(64), 64, lines);
      background(lines);
      for (int i = 0; i < 40; i++) begin
        wait_room(i % 2, 16);
        if (chance(50)) void'(up[i%2].read(addr_of(first + i % 32), 0, bad[i%6]));
        else void'(up[i%2].write_line(addr_of(first + i % 32), bad[i%6], random_line()));
        env.wait_cycles($urandom_range(3));
      end
      stop_traffic();
    end
  endtask

  task kid_out_of_range();
    kid_t low;
    kid_t mid;
    kid_t high;
    line_idx_t first;
    line_idx_t lines[$];
    ime_req req;
    typedef struct {
      int port;
      kid_t kid;
      bit ok;
    } range_case_t;
    range_case_t cases[$];
    start();
    low = 20;
    mid = 150;
    high = 300;
    program_key(low, CIPH_XTS128);
    program_key(mid, CIPH_XTS256);
    program_key(high, CIPH_XTS128);
    fw.ime_port_allow(1, 16, 63);
    fw.ime_port_allow(0, 100, 200);
    cases = '{'{1, mid, 0}, '{1, low, 1}, '{1, 0, 0}, '{1, 5, 0}, '{1, 16, 0}, '{1, 64, 0},
              '{0, mid, 1}, '{0, low, 0}, '{0, high, 0}, '{0, 0, 0}, '{0, 120, 0}, '{0, 201, 0}};
    first = fresh_lines(64);
    foreach (cases[c]) begin
      for (int direction = 0; direction < 2; direction++) begin
        line_idx_t line;
        line = first + 2 * c + direction;
        if (!cases[c].ok) ds.forbid_line(line);
        if (direction) write_and_wait(cases[c].port, line, cases[c].kid, random_line(), req);
        else read_and_wait(cases[c].port, line, cases[c].kid, req);
        expect_resp(req, cases[c].ok ? AXI_RESP_OKAY : AXI_RESP_SLVERR);
        // kid 16 and 120 lie inside the range but have no key yet
        if (!cases[c].ok)
          pop_expect_request(req, (cases[c].kid == 16 || cases[c].kid == 120) ? ERR_KID_INVALID : ERR_KID_RANGE);
      end
    end

    // range edges are inclusive
    program_key(16, CIPH_XTS128);
    program_key(63, CIPH_XTS256);
    program_key(100, CIPH_XTS128);
    program_key(200, CIPH_XTS256);
    read_and_wait(1, first + 40, 16, req);
    expect_resp(req, AXI_RESP_OKAY);
    read_and_wait(1, first + 41, 63, req);
    expect_resp(req, AXI_RESP_OKAY);
    read_and_wait(0, first + 42, 100, req);
    expect_resp(req, AXI_RESP_OKAY);
    read_and_wait(0, first + 43, 200, req);
    expect_resp(req, AXI_RESP_OKAY);

    // full range again, kid 0 passes
    ds.forbidden.delete();
    fw.ime_port_allow(0, 0, NUM_KIDS - 1);
    fw.ime_port_allow(1, 0, NUM_KIDS - 1);
    pool = {low, mid, high};
    line_set(fresh_lines(64), 64, lines);
    random_traffic(200, 2'b11, lines, 50);
  endtask

  function void full_masks(int beats, ref line_data_t data[$], ref line_mask_t masks[$]);
    data.delete();
    masks.delete();
    for (int b = 0; b < beats; b++) begin
      data.push_back(random_line());
      masks.push_back('1);
    end
  endfunction

  // One request that must fail at its handshake, with one log entry.
  task expect_unsupported(ime_req req);
    env.wait_req(req);
    expect_resp(req, AXI_RESP_SLVERR);
    if (!req.write && req.r_beats != req.beats())
      tb_fail($sformatf("%s returned %0d beats", req.describe(), req.r_beats));
    pop_expect_request(req, ERR_UNSUPPORTED);
  endtask

  task unsupported();
    kid_t kid;
    line_idx_t page;
    line_data_t data[$];
    line_mask_t masks[$];
    line_data_t plain[$];
    ime_req req;
    start();
    program_pool(2);
    kid = pool[0];
    page = fresh_lines(256);
    page = {page[LINE_IDX_W-1:6], 6'd0} + 64;
    for (int i = 0; i < 64; i++) ds.forbid_line(page + i);
    for (int i = 0; i < 4; i++) ds.forbid_line(page + 64 + i);

    // coherent port takes whole lines only
    expect_unsupported(up[PORT_COH].read(addr_of(page), 1, kid));
    expect_unsupported(up[PORT_COH].read(addr_of(page + 1), 0, kid, -1, 5));
    expect_unsupported(up[PORT_COH].read(addr_of(page + 2) + 8, 0, kid));
    full_masks(1, data, masks);
    masks[0] = {32'hffff_ffff, 32'hffff_fffe};
    expect_unsupported(up[PORT_COH].write(addr_of(page + 3), 0, kid, data, masks));
    masks[0] = '0;
    expect_unsupported(up[PORT_COH].write(addr_of(page + 4), 0, kid, data, masks));
    full_masks(2, data, masks);
    expect_unsupported(up[PORT_COH].write(addr_of(page + 5), 1, kid, data, masks));
    full_masks(1, data, masks);
    expect_unsupported(up[PORT_COH].write(addr_of(page + 6), 0, kid, data, masks, -1, 4));
    expect_unsupported(up[PORT_COH].write(addr_of(page + 7) + 32, 0, kid, data, masks));

    // I/O burst type, size, length and 4 KB crossing
    expect_unsupported(up[PORT_IO].read(addr_of(page + 8), 1, kid, -1, 6, AXI_BURST_FIXED));
    expect_unsupported(up[PORT_IO].read(addr_of(page + 8), 3, kid, -1, 6, AXI_BURST_WRAP));
    expect_unsupported(up[PORT_IO].read(addr_of(page + 12), 0, kid, -1, 7));
    expect_unsupported(up[PORT_IO].read(addr_of(page + 12), 8, kid, -1, 5));
    expect_unsupported(up[PORT_IO].read(addr_of(page + 12) + 2, 65, kid, -1, 2));
    expect_unsupported(up[PORT_IO].read(addr_of(page + 63) + 60, 4, kid, -1, 0));
    expect_unsupported(up[PORT_IO].read(addr_of(page + 16), 4, kid));
    expect_unsupported(up[PORT_IO].read(addr_of(page + 24) + 4, 5, kid));
    expect_unsupported(up[PORT_IO].read(addr_of(page + 62), 3, kid));
    expect_unsupported(up[PORT_IO].read(addr_of(page + 63) + 16, 1, kid));
    full_masks(2, data, masks);
    expect_unsupported(up[PORT_IO].write(addr_of(page + 32), 1, kid, data, masks, -1, 6, AXI_BURST_FIXED));
    full_masks(4, data, masks);
    expect_unsupported(up[PORT_IO].write(addr_of(page + 36), 3, kid, data, masks, -1, 6, AXI_BURST_WRAP));
    full_masks(5, data, masks);
    expect_unsupported(up[PORT_IO].write(addr_of(page + 40), 4, kid, data, masks));
    full_masks(3, data, masks);
    expect_unsupported(up[PORT_IO].write(addr_of(page + 62), 2, kid, data, masks));
    full_masks(9, data, masks);
    expect_unsupported(up[PORT_IO].write(addr_of(page + 20), 8, kid, data, masks, -1, 5));
    full_masks(1, data, masks);
    expect_unsupported(up[PORT_IO].write(addr_of(page + 21), 0, kid, data, masks, -1, 7));

    // a partial line inside a burst is merged
    ds.forbidden.delete();
    for (int i = 0; i < 3; i++) begin
      plain.push_back(random_line());
      write_and_wait(0, page + 48 + i, kid, plain[i], req);
    end
    full_masks(3, data, masks);
    masks[1] = {56'd0, 8'hff};
    req = up[PORT_IO].write(addr_of(page + 48), 2, kid, data, masks);
    env.wait_req(req);
    expect_resp(req, AXI_RESP_OKAY);
    req = up[PORT_IO].read(addr_of(page + 48), 2, kid);
    env.wait_req(req);
    expect_data(req, 0, data[0]);
    expect_data(req, 1, {plain[1][LINE_W-1:64], data[1][63:0]});
    expect_data(req, 2, data[2]);
    plain[1] = {plain[1][LINE_W-1:64], data[1][63:0]};
    plain[2] = data[2];
    req = up[PORT_IO].read(addr_of(page + 49) + 32, 0, kid, -1, 5);
    env.wait_req(req);
    expect_data(req, 0, plain[1]);

    // an empty mask leaves the line alone and succeeds
    full_masks(2, data, masks);
    masks[0] = '0;
    ds.forbid_line(page + 48);
    req = up[PORT_IO].write(addr_of(page + 48), 1, kid, data, masks);
    env.wait_req(req);
    expect_resp(req, AXI_RESP_OKAY);
    ds.forbidden.delete();
    req = up[PORT_IO].read(addr_of(page + 48), 1, kid);
    env.wait_req(req);
    expect_resp(req, AXI_RESP_OKAY);
    expect_data(req, 1, data[1]);

    // an unaligned write start is a merged head line, and strobes below the start address are ignored
    full_masks(2, data, masks);
    masks[0] = '1;
    req = up[PORT_IO].write(addr_of(page + 50) + 16, 1, kid, data, masks);
    env.wait_req(req);
    expect_resp(req, AXI_RESP_OKAY);
    req = up[PORT_IO].read(addr_of(page + 50), 1, kid);
    env.wait_req(req);
    expect_data(req, 0, {data[0][LINE_W-1:128], plain[2][127:0]});
    expect_data(req, 1, data[1]);
  endtask

  task ds_slverr();
    line_idx_t first;
    line_idx_t lines[$];
    line_data_t plain[$];
    ime_req req;
    start();
    program_pool(4);
    bypass_rate = 0;
    first = fresh_lines(64);
    for (int i = 0; i < 32; i++) begin
      plain.push_back(random_line());
      write_and_wait(i % 2, first + i, pool[i%4], plain[i], req);
    end

    // lines 0..15 fail on read, 16..31 on write
    for (int i = 0; i < 16; i++) ds.read_error_lines[first + i] = 1;
    for (int i = 16; i < 32; i++) ds.write_error_lines[first + i] = 1;
    for (int i = 0; i < 8; i++) begin
      read_and_wait(i % 2, first + i, pool[i%4], req);
      expect_resp(req, AXI_RESP_SLVERR);
      pop_expect(addr_of(first + i), pool[i%4], i % 2, 0, ERR_DS_RD);
      write_and_wait((i + 1) % 2, first + 16 + i, pool[i%4], random_line(), req);
      expect_resp(req, AXI_RESP_SLVERR);
      pop_expect(addr_of(first + 16 + i), pool[i%4], (i + 1) % 2, 1, ERR_DS_WR);
    end
    ds.write_error_lines.delete();
    for (int i = 16; i < 24; i++) begin
      read_and_wait(i % 2, first + i, pool[i%4], req);
      expect_data(req, 0, plain[i]);
    end

    // two bad lines at the head of an I/O burst
    req = up[PORT_IO].read(addr_of(first + 14), 3, pool[2]);
    env.wait_req(req);
    if (req.r_resp[0] != AXI_RESP_SLVERR || req.r_resp[1] != AXI_RESP_SLVERR)
      tb_fail($sformatf("%s: beats 0 and 1 should fail", req.describe()));
    if (req.r_resp[2] != AXI_RESP_OKAY || req.r_resp[3] != AXI_RESP_OKAY)
      tb_fail($sformatf("%s: beats 2 and 3 should pass", req.describe()));
    drain_log();
    ds.read_error_lines.delete();

    // random errors under load
    ds.read_error_rate = 3;
    ds.write_error_rate = 3;
    line_set(fresh_lines(128), 128, lines);
    random_traffic(400, 2'b11, lines, 50, 1);
    env.wait_idle();
    ds.read_error_rate = 0;
    ds.write_error_rate = 0;
  endtask

  task err_log();
    line_idx_t first;
    kid_t kid;
    kid_t bad;
    ime_req req;
    ime_req failed[$];
    ime_err_record seen;
    bit [31:0] value;
    bit [31:0] start_count[NUM_PORTS];
    start();
    program_pool(2);
    kid = pool[0];
    bad = unused_kid();
    first = fresh_lines(64);
    for (int i = 0; i < 32; i++) ds.forbid_line(first + i);

    // empty log
    fw.ime_err_pop(seen);
    if (seen.valid) tb_fail($sformatf("ime_err_pop on an empty log returned %s", seen.describe()));
    fw.write_ok(REG_IRQ_ENABLE, 32'h1f);

    // each cause alone, popped at once
    read_and_wait(0, first, bad, req);
    pop_expect_request(req, ERR_KID_INVALID);
    write_and_wait(1, first + 1, bad, random_line(), req);
    pop_expect_request(req, ERR_KID_INVALID);
    fw.ime_port_allow(1, 1, NUM_KIDS - 1);
    write_and_wait(1, first + 2, 0, random_line(), req);
    pop_expect_request(req, ERR_KID_RANGE);
    fw.ime_port_allow(1, 0, NUM_KIDS - 1);
    req = up[PORT_COH].read(addr_of(first + 3), 1, bad);
    env.wait_req(req);
    pop_expect_request(req, ERR_UNSUPPORTED);
    ds.forbidden.delete();
    ds.read_error_lines[first + 40] = 1;
    ds.write_error_lines[first + 41] = 1;
    read_and_wait(1, first + 40, kid, req);
    pop_expect(addr_of(first + 40), kid, 1, 0, ERR_DS_RD);
    write_and_wait(0, first + 41, kid, random_line(), req);
    pop_expect(addr_of(first + 41), kid, 0, 1, ERR_DS_WR);
    for (int i = 0; i < 32; i++) ds.forbid_line(first + i);

    // three in a row come out in order, with the interrupt
    fw.write_ok(REG_IRQ_STATUS, 32'h1f);
    read_and_wait(1, first + 4, bad, req);
    failed.push_back(req);
    write_and_wait(0, first + 5, bad, random_line(), req);
    failed.push_back(req);
    req = up[PORT_COH].read(addr_of(first + 6), 1, kid);
    env.wait_req(req);
    failed.push_back(req);
    fw.read_ok(REG_ERR_STATUS, value);
    if (value[4:0] != 3) tb_fail($sformatf("ERR_STATUS %h after three errors", value));
    fw.read_ok(REG_IRQ_STATUS, value);
    if (!value[IRQ_ERR_LOG]) tb_fail($sformatf("IRQ_STATUS %h without ERR_LOG", value));
    if (!env.apb.vif.irq) tb_fail("o_irq low with ERR_LOG set and enabled");
    pop_expect_request(failed[0], ERR_KID_INVALID);
    pop_expect_request(failed[1], ERR_KID_INVALID);
    pop_expect_request(failed[2], ERR_UNSUPPORTED);
    fw.write_ok(REG_IRQ_STATUS, 32'h1f);
    env.wait_cycles(2);
    if (env.apb.vif.irq) tb_fail("o_irq high after IRQ_STATUS was cleared");

    // 20 errors overflow the 16 entries, the oldest are kept
    fw.read_ok(REG_PORT0_ERR_LINES, start_count[0]);
    fw.read_ok(REG_PORT1_ERR_LINES, start_count[1]);
    failed.delete();
    for (int i = 0; i < 20; i++) begin
      if (i % 3 == 0) read_and_wait(1, first + 8 + i, bad, req);
      else write_and_wait(0, first + 8 + i, bad, random_line(), req);
      failed.push_back(req);
    end
    fw.read_ok(REG_ERR_STATUS, value);
    if (value[4:0] != ERR_LOG_DEPTH || value[ERR_STATUS_OVERFLOW+:8] != 4)
      tb_fail($sformatf("ERR_STATUS %h after 20 errors, expected count 16 overflow 4", value));
    fw.read_ok(REG_IRQ_STATUS, value);
    if (!value[IRQ_ERR_OVF]) tb_fail($sformatf("IRQ_STATUS %h without ERR_OVF", value));
    for (int p = 0; p < NUM_PORTS; p++) begin
      fw.read_ok(p ? REG_PORT1_ERR_LINES : REG_PORT0_ERR_LINES, value);
      if (value - start_count[p] != (p ? 7 : 13))
        tb_fail($sformatf("PORT%0d_ERR_LINES rose by %0d, expected %0d", p, value - start_count[p], p ? 7 : 13));
    end
    for (int i = 0; i < ERR_LOG_DEPTH; i++) pop_expect_request(failed[i], ERR_KID_INVALID);
    fw.ime_err_pop(seen);
    if (seen.valid) tb_fail($sformatf("ime_err_pop after 16 pops returned %s", seen.describe()));
    fw.write_ok(REG_IRQ_STATUS, 32'h1f);
  endtask

  // BACKPRESSURE AND RESET

  task backpressure_all();
    line_idx_t lines[$];
    int code;
    kid_t kid;
    start();
    program_pool(8);
    ds.set_backpressure(30, 60);
    ds.latency_min = 2;
    ds.latency_max = 150;
    foreach (up[p]) up[p].set_timing(50, 30);
    env.ent.stall_rate = 80;
    line_set(fresh_lines(96), 96, lines);
    fork
      random_traffic(1500, 2'b11, lines, 50, 1);
      begin
        env.wait_cycles(3000);
        kid = unused_kid();
        fw.ime_key_random(kid, CIPH_XTS256, code);
        if (code != 0) tb_fail($sformatf("ime_key_random returned code %0d", code));
        pool.push_back(kid);
      end
    join
  endtask

  task reset_mid_traffic();
    line_idx_t lines[$];
    ime_req early[$];
    ime_req req;
    bit [31:0] status;
    longint last_closed;
    longint first_open;
    start();
    program_pool(8);
    line_set(fresh_lines(64), 64, lines);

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

      // presented from the first cycle after reset, accepted when the scrub ends
      early.delete();
      early.push_back(up[0].read(addr_of(lines[0]), 0, 0));
      early.push_back(up[1].read(addr_of(lines[1]), 0, 0));
      early.push_back(up[0].write_line(addr_of(lines[2]), 0, random_line()));
      early.push_back(up[1].write_line(addr_of(lines[3]), 0, random_line()));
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
      tb_info($sformatf("scrub ended between %0d and %0d, %0d cycles after reset", last_closed, first_open,
                        first_open - env.reset_release));

      // keys are gone until programmed again
      foreach (up[p]) up[p].set_timing(20, 80);
      program_pool(1);
      ds.forbid_line(lines[4]);
      read_and_wait(0, lines[4], unused_kid(), req);
      expect_resp(req, AXI_RESP_SLVERR);
      ds.forbidden.delete();
      drain_log();
      program_pool(7);
    end
    random_traffic(300, 2'b11, lines, 50, 1);
  endtask

  // TARGETS

  task throughput(bit writes, bit both);
    int ports;
    longint start_count;
    longint end_count;
    longint window_start;
    real figure;
    line_idx_t next_line[NUM_PORTS];
    string name;
    start();
    program_pool(64);
    bypass_rate = 0;
    if (both) begin
      fw.ime_port_share(0, 1, CAP_WINDOW);
      fw.ime_port_share(1, 1, CAP_WINDOW);
    end else begin
      fw.ime_port_share(0, 15, CAP_WINDOW);
      fw.ime_port_share(1, 1, CAP_WINDOW);
    end
    ds.fixed_mode = 1;
    ds.fixed_latency = 60;
    foreach (up[p]) begin
      up[p].set_timing(0, 100);
      up[p].w_early_rate = 0;
    end
    ports = both ? 2 : 1;
    for (int p = 0; p < ports; p++) next_line[p] = fresh_lines(40000);
    name = {writes ? "thru_write" : "thru_read", both ? "_both" : ""};

    stop_background = 0;
    fork
      while (!stop_background) begin
        for (int p = 0; p < ports; p++) begin
          while (up[p].aw_queue.size() + up[p].ar_queue.size() < 8) begin
            if (writes) void'(up[p].write_line(addr_of(next_line[p]), pick_kid(), random_line()));
            else void'(up[p].read(addr_of(next_line[p]), 0, pick_kid()));
            next_line[p]++;
          end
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
    if (figure < 0.95) tb_fail($sformatf("%s %0.4f lines per cycle, target 0.95", name, figure));
  endtask

  function longint completed(bit writes);
    return writes ? up[0].b_count + up[1].b_count : up[0].r_beats + up[1].r_beats;
  endfunction

  task latency_idle();
    kid_t kids[3];
    int read_worst[3];
    int write_worst[3];
    int limit[3];
    string label[3];
    line_idx_t first;
    ime_req req;
    start();
    kids[0] = 0;
    kids[1] = unused_kid();
    program_key(kids[1], CIPH_XTS128);
    kids[2] = unused_kid();
    program_key(kids[2], CIPH_XTS256);
    limit = '{26, 26, 34};
    label = '{"bypass", "xts128", "xts256"};
    ds.fixed_mode = 1;
    ds.fixed_latency = 20;
    foreach (up[p]) begin
      up[p].set_timing(0, 100);
      up[p].w_early_rate = 0;
    end
    first = fresh_lines(64);
    for (int i = 0; i < 24; i++) begin
      int k;
      int port;
      int latency;
      line_data_t data;
      k = i % 3;
      port = (i / 3) % 2;
      data = random_line();
      env.wait_idle();
      write_and_wait(port, first + i, kids[k], data, req);
      latency = int'(ds.last_w_valid_first - req.last_w_cycle);
      if (latency > write_worst[k]) write_worst[k] = latency;
      env.wait_idle();
      read_and_wait(port, first + i, kids[k], req);
      latency = int'(req.first_r_cycle - ds.last_r_cycle);
      if (latency > read_worst[k]) read_worst[k] = latency;
      expect_data(req, 0, data);
    end
    for (int k = 0; k < 3; k++) begin
      $display("FIGURE latency_read_%s %0d", label[k], read_worst[k]);
      $display("FIGURE latency_write_%s %0d", label[k], write_worst[k]);
    end
    for (int k = 0; k < 3; k++) begin
      if (read_worst[k] > limit[k] || write_worst[k] > limit[k])
        tb_fail($sformatf("idle latency %s read %0d write %0d cycles, limit %0d", label[k], read_worst[k],
                          write_worst[k], limit[k]));
    end
  endtask
endclass
