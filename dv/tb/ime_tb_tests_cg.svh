  // CLOCK GATING

  task run_cg(string name, output bit found);
    found = 1;
    case (name)
      "cg_idle": cg_idle();
      "cg_single_line": cg_single_line();
      "cg_test_en": cg_test_en();
      "cg_ctrl": cg_ctrl();
      "cg_key_commands": cg_key_commands();
      "cg_flop_bits": cg_flop_bits();
      "cg_mix": cg_mix(0);
      "cg_mix_ctrl": cg_mix(1);
      default: found = 0;
    endcase
  endtask

  localparam int CG_SETTLE = 8;  // cycles from a CG_CTRL write to the gates following it, with margin
  localparam int CG_QUIET = 100;  // cycles after the last response before the engine counts as idle
  localparam int CG_DRAIN = 64;  // cycles after a lone line before its openings are counted
  localparam int ENCRYPT_STAGES = 13;
  localparam int MAC_AES_STAGES = 9;
  localparam int INVERSE_STAGES = 28;

  typedef struct {
    bit write;
    cipher_e mode;
    bit integrity;
  } cg_line_t;

  bit cg_toggle_stop;

  // GATE RULES

  // Stage number k of a gate named "<head>k].u_gate", or -1
  function int gate_index(string name, string head);
    int position;
    int index;
    if (name.len() <= head.len() || name.substr(0, head.len() - 1) != head) return -1;
    position = head.len();
    index = 0;
    while (position < name.len() && name[position] >= 8'h30 && name[position] <= 8'h39) begin
      index = index * 10 + int'(name[position] - 8'h30);
      position++;
    end
    if (position == head.len() || name.substr(position, name.len() - 1) != "].u_gate") return -1;
    return index;
  endfunction

  function string first_part(string name);
    for (int i = 0; i < name.len(); i++) if (name[i] == ".") return name.substr(0, i - 1);
    return name;
  endfunction

  function string last_part(string name);
    for (int i = name.len() - 1; i >= 0; i--) if (name[i] == ".") return name.substr(i + 1, name.len() - 1);
    return name;
  endfunction

  function bit has_text(string name, string text);
    for (int i = 0; i + text.len() <= name.len(); i++) if (name.substr(i, i + text.len() - 1) == text) return 1;
    return 0;
  endfunction

  // Openings of one gate for one line alone through the engine, -1 when the name fits no rule
  function int gate_opens(string name, cg_line_t line);
    int encrypt;
    int inverse;
    int stage;
    string leaf;
    encrypt = line.mode == CIPH_XTS256 ? 13 : 9;
    inverse = line.mode == CIPH_XTS256 ? 28 : 20;

    // pipe stage registers
    stage = gate_index(name, "u_write_lanes.u_lanes.g_stage[");
    if (stage < 0) stage = gate_index(name, "u_tweak_engine.u_wr_pipe.g_stage[");
    if (stage < 0) stage = gate_index(name, "u_tweak_engine.g_copy[");
    if (stage >= 0) return stage >= 1 && stage <= ENCRYPT_STAGES ? int'(line.write && stage <= encrypt) : -1;
    stage = gate_index(name, "u_tweak_engine.u_rd_pipe.g_stage[");
    if (stage >= 0) return stage >= 1 && stage <= ENCRYPT_STAGES ? int'(!line.write && stage <= encrypt) : -1;
    stage = gate_index(name, "u_mac_gen.u_core.u_aes.g_stage[");
    if (stage >= 0) return stage >= 1 && stage <= MAC_AES_STAGES ? int'(line.write && line.integrity) : -1;
    stage = gate_index(name, "u_mac_check.u_core.u_aes.g_stage[");
    if (stage >= 0) return stage >= 1 && stage <= MAC_AES_STAGES ? int'(!line.write && line.integrity) : -1;
    stage = gate_index(name, "u_read_lanes.u_pipe.g_stage[");
    if (stage >= 0) return stage >= 1 && stage <= INVERSE_STAGES ? int'(!line.write && stage <= inverse) : -1;

    // bank gates
    leaf = last_part(name);
    if (leaf.len() <= 7 || leaf.substr(0, 6) != "u_gate_") return -1;
    case (first_part(name))
      "u_key_unit": return leaf == "u_gate_staging" || leaf == "u_gate_command" ? 0 : -1;
      "u_mac_gen": return int'(line.write && line.integrity);
      "u_mac_check": return int'(!line.write && (line.integrity || has_text(name, "side")));
      "u_write_lanes": return int'(line.write);
      "u_read_lanes": return int'(!line.write);
      "u_tweak_engine": return has_text(leaf, "rd_") ? int'(!line.write) : has_text(leaf, "wr_") ? int'(line.write) : -1;
      default: return -1;
    endcase
  endfunction

  // Every gate found must fit a rule, and at least +CG_GATES of them must exist
  task check_gates_found();
    int bound;
    cg_line_t any_line;
    if (!$value$plusargs("CG_GATES=%d", bound)) bound = 0;
    any_line = '{write: 1, mode: CIPH_XTS128, integrity: 0};
    foreach (gate_paths[i])
      if (gate_opens(gate_paths[i], any_line) < 0) tb_fail($sformatf("clock gate %s fits no gating rule", gate_paths[i]));
    if (gate_paths.size() < bound)
      tb_fail($sformatf("%0d clock gates found, at least %0d expected", gate_paths.size(), bound));
    tb_info($sformatf("%0d clock gates found", gate_paths.size()));
  endtask

  // The copy chain beside the write tweak pipe opens exactly with it
  task check_copy_chain();
    longint unsigned pipe_edges[int];
    foreach (gate_paths[i]) begin
      int stage;
      stage = gate_index(gate_paths[i], "u_tweak_engine.u_wr_pipe.g_stage[");
      if (stage >= 0) pipe_edges[stage] = gate_edges[i];
    end
    foreach (gate_paths[i]) begin
      int stage;
      stage = gate_index(gate_paths[i], "u_tweak_engine.g_copy[");
      if (stage < 0) continue;
      if (!pipe_edges.exists(stage)) tb_fail($sformatf("clock gate %s has no write tweak stage beside it", gate_paths[i]));
      if (gate_edges[i] != pipe_edges[stage])
        tb_fail($sformatf("clock gate %s opened %0d times, write tweak stage %0d %0d times", gate_paths[i],
                          gate_edges[i], stage, pipe_edges[stage]));
    end
  endtask

  // COUNTING WINDOWS

  // Counts are taken at the falling edge, away from the gated edges
  task gate_window(int cycles, output longint unsigned earlier[$], output longint unsigned later[$]);
    @(negedge env.ctrl.clk);
    earlier = gate_edges;
    repeat (cycles) @(posedge env.ctrl.clk);
    @(negedge env.ctrl.clk);
    later = gate_edges;
  endtask

  task expect_gate_edges(longint unsigned earlier[$], longint unsigned later[$], int cycles, string what);
    foreach (gate_paths[i])
      if (later[i] - earlier[i] != cycles)
        tb_fail($sformatf("%s: clock gate %s gave %0d edges in %0d cycles, expected %0d", what, gate_paths[i],
                          later[i] - earlier[i], cycles, cycles));
  endtask

  function longint last_response();
    longint last;
    last = 0;
    foreach (up[p]) if (up[p].last_progress > last) last = up[p].last_progress;
    return last;
  endfunction

  // No gate edge for the given cycles, once the engine has been quiet for CG_QUIET cycles
  task expect_idle_gates(int cycles, string what);
    longint unsigned earlier[$];
    longint unsigned later[$];
    env.wait_idle();
    while (cycle < last_response() + CG_QUIET) @(posedge env.ctrl.clk);
    gate_window(cycles, earlier, later);
    expect_gate_edges(earlier, later, 0, what);
  endtask

  // Every line is written once under its own key ID before any read, because a line never written
  // under an integrity key fails its MAC check.
  task mixed_setup(int count, output line_idx_t first, ref kid_t line_kid[$]);
    ime_req reqs[$];
    mac_pool(8, 4);
    first = page_lines(count);
    line_kid.delete();
    for (int i = 0; i < count; i++) begin
      line_kid.push_back(chance(15) ? kid_t'(0) : pool[i%pool.size()]);
      reqs.push_back(up[i%2].write_line(addr_of(first + i), line_kid[i], random_line()));
    end
    wait_all(reqs);
    foreach (reqs[i]) expect_resp(reqs[i], AXI_RESP_OKAY);
  endtask

  // Reads, full-line writes, read-modify-writes and reads right behind writes. With errors, the
  // controller fails some transfers and some requests use a key ID that has no key.
  task mixed_traffic(int count, line_idx_t first, kid_t line_kid[$], bit errors);
    kid_t stranger;
    stranger = unused_kid();
    ds.read_error_rate = errors ? 1 : 0;
    ds.write_error_rate = errors ? 1 : 0;
    for (int n = 0; n < count && !stop_background; n++) begin
      int i;
      int port;
      i = $urandom_range(line_kid.size() - 1);
      port = $urandom_range(1);
      wait_room(port, 12);
      if (stop_background) break;
      if (errors && chance(2)) begin
        if (chance(50)) void'(up[port].read(addr_of(first + i), 0, stranger));
        else void'(up[port].write_line(addr_of(first + i), stranger, random_line()));
      end else begin
        case ($urandom_range(8))
          0, 1, 2: void'(up[port].read(addr_of(first + i), 0, line_kid[i]));
          3, 4: void'(up[port].write_line(addr_of(first + i), line_kid[i], random_line()));
          5, 6: void'(merge_write(first + i, line_kid[i], random_line(), partial_mask()));
          default: begin
            void'(up[port].write_line(addr_of(first + i), line_kid[i], random_line()));
            void'(up[$urandom_range(1)].read(addr_of(first + i), 0, line_kid[i]));
          end
        endcase
      end
      if (chance(30)) @(posedge env.ctrl.clk);
    end
    env.wait_idle();
    ds.read_error_rate = 0;
    ds.write_error_rate = 0;
  endtask

  task mixed_background(line_idx_t first, kid_t line_kid[$]);
    stop_background = 0;
    background_running = 1;
    fork
      begin
        mixed_traffic(1000000, first, line_kid, 0);
        background_running = 0;
      end
    join_none
  endtask

  // PLAIN TOP

  task cg_idle();
    line_idx_t first;
    kid_t line_kid[$];
    start();
    check_gates_found();
    mixed_setup(128, first, line_kid);
    mixed_traffic(800, first, line_kid, 0);
    expect_idle_gates(1000, "idle engine");
    check_copy_chain();
  endtask

  task cg_single_line();
    cg_line_t cases[$];
    kid_t kids[$];
    kid_t kid;
    start();
    check_gates_found();
    cases = '{
        '{write: 1, mode: CIPH_XTS128, integrity: 0},
        '{write: 1, mode: CIPH_XTS256, integrity: 0},
        '{write: 1, mode: CIPH_BYPASS, integrity: 0},
        '{write: 1, mode: CIPH_XTS128, integrity: 1},
        '{write: 1, mode: CIPH_XTS256, integrity: 1}
    };
    foreach (cases[c]) begin
      kid = 0;
      if (cases[c].mode != CIPH_BYPASS) begin
        kid = unused_kid();
        mac_key(kid, cases[c].mode, cases[c].integrity);
      end
      kids.push_back(kid);
    end

    foreach (cases[c]) begin
      line_idx_t line;
      line_data_t data;
      longint unsigned counts[3][$];
      ime_req req;
      string what;
      cg_line_t read_case;
      line = fresh_lines(1);
      data = random_line();
      what = $sformatf("%s line, integrity %0d", mode_name(cases[c].mode), cases[c].integrity);
      env.wait_idle();
      env.wait_cycles(CG_DRAIN);
      @(negedge env.ctrl.clk);
      counts[0] = gate_edges;

      write_and_wait(PORT_COH, line, kids[c], data, req);
      expect_resp(req, AXI_RESP_OKAY);
      env.wait_idle();
      env.wait_cycles(CG_DRAIN);
      @(negedge env.ctrl.clk);
      counts[1] = gate_edges;

      read_and_wait(PORT_COH, line, kids[c], req);
      expect_data(req, 0, data);
      env.wait_idle();
      env.wait_cycles(CG_DRAIN);
      @(negedge env.ctrl.clk);
      counts[2] = gate_edges;

      read_case = cases[c];
      read_case.write = 0;
      foreach (gate_paths[i]) begin
        int expected[2];
        expected[0] = gate_opens(gate_paths[i], cases[c]);
        expected[1] = gate_opens(gate_paths[i], read_case);
        for (int phase = 0; phase < 2; phase++) begin
          if (expected[phase] < 0) tb_fail($sformatf("clock gate %s fits no gating rule", gate_paths[i]));
          if (counts[phase+1][i] - counts[phase][i] != expected[phase])
            tb_fail($sformatf("%s %s: clock gate %s opened %0d times, expected %0d", what, phase ? "read" : "write",
                              gate_paths[i], counts[phase+1][i] - counts[phase][i], expected[phase]));
        end
      end
      tb_info($sformatf("%s: openings of %0d gates as expected for its write and its read", what, gate_paths.size()));
    end
  endtask

  task cg_test_en();
    line_idx_t first;
    kid_t line_kid[$];
    start();
    check_gates_found();
    mixed_setup(128, first, line_kid);
    mixed_background(first, line_kid);
    for (int n = 0; n < 6; n++) begin
      longint unsigned earlier[$];
      longint unsigned later[$];
      int hold;
      env.wait_cycles($urandom_range(300, 50));
      hold = $urandom_range(120, 20);
      @(posedge env.ctrl.clk);
      env.ctrl.test_en <= 1'b1;
      gate_window(hold, earlier, later);
      expect_gate_edges(earlier, later, hold, "i_test_en high");
      @(posedge env.ctrl.clk);
      env.ctrl.test_en <= 1'b0;
    end
    stop_traffic();
    expect_idle_gates(200, "idle after i_test_en fell");
    check_copy_chain();
  endtask

  task cg_ctrl();
    line_idx_t first;
    kid_t line_kid[$];
    ime_apb_txn txn;
    start();
    check_gates_found();

    // reset value and field
    expect_reads(REG_CG_CTRL, 1, "CG_CTRL after reset");
    expect_taken(REG_CG_CTRL, 0, "CG_CTRL");
    expect_reads(REG_CG_CTRL, 0, "CG_CTRL written 0");
    apb_access(1, REG_CG_CTRL, 32'h1, 4'h3, txn);
    if (!txn.slverr) tb_fail("a CG_CTRL write with PSTRB 3 returned no PSLVERR");
    expect_reads(REG_CG_CTRL, 0, "CG_CTRL after a refused write");
    expect_taken(REG_CG_CTRL, 32'hffff_fffe, "CG_CTRL with unnamed bits");
    expect_reads(REG_CG_CTRL, 0, "CG_CTRL written with unnamed bits only");
    expect_taken(REG_CG_CTRL, 32'h8000_0001, "CG_CTRL with unnamed bits");
    expect_reads(REG_CG_CTRL, 1, "CG_CTRL written 8000_0001");
    expect_refused(0, REG_CG_CTRL + 1, 0, 4'h0, "unaligned read of CG_CTRL");

    // ENABLE cleared under traffic opens every gate
    mixed_setup(128, first, line_kid);
    mixed_background(first, line_kid);
    for (int n = 0; n < 4; n++) begin
      longint unsigned earlier[$];
      longint unsigned later[$];
      int hold;
      env.wait_cycles($urandom_range(300, 50));
      hold = $urandom_range(150, 30);
      fw.write_ok(REG_CG_CTRL, 0);
      env.wait_cycles(CG_SETTLE);
      gate_window(hold, earlier, later);
      expect_gate_edges(earlier, later, hold, "CG_CTRL.ENABLE 0");
      fw.write_ok(REG_CG_CTRL, 1);
    end
    stop_traffic();
    expect_idle_gates(200, "idle after CG_CTRL.ENABLE was set again");

    // a reset sets ENABLE again
    fw.write_ok(REG_CG_CTRL, 0);
    env.reset(16);
    fw.wait_scrub();
    expect_reads(REG_CG_CTRL, 1, "CG_CTRL after a reset with ENABLE 0");
    expect_idle_gates(200, "idle after reset");
  endtask

  // KEY COMMANDS WITH THE GATES ON

  // Stored ciphertext is checked against the model, which knows the key from the entropy words,
  // so a line under a key built from the staged words fails there.
  task write_read_kid(kid_t kid, int count);
    line_idx_t first;
    line_data_t plain[$];
    ime_req req;
    first = fresh_lines(count);
    for (int i = 0; i < count; i++) begin
      plain.push_back(random_line());
      write_and_wait(i % 2, first + i, kid, plain[i], req);
      expect_resp(req, AXI_RESP_OKAY);
    end
    for (int i = 0; i < count; i++) begin
      read_and_wait((i + 1) % 2, first + i, kid, req);
      expect_data(req, 0, plain[i]);
    end
  endtask

  task expect_code(int code, int expected, string what);
    if (code != expected) tb_fail($sformatf("%s ended with CODE %0d, expected %0d", what, code, expected));
  endtask

  task cg_key_commands();
    line_idx_t lines[$];
    kid_t kid;
    kid_t cancelled;
    kid_t zeroized;
    bit [31:0] status;
    bit [255:0] k1;
    longint words;
    int code;
    bit error;
    start();
    check_gates_found();
    program_pool(4);
    line_set(fresh_lines(128), 128, lines);
    background(lines);

    // random programs over staged KEY_DATA words
    for (int round = 0; round < 2; round++) begin
      cipher_e mode;
      mode = round ? CIPH_XTS256 : CIPH_XTS128;
      kid = unused_kid();
      fw.write_key_data(mode, random_key(mode), random_key(mode));
      fw.ime_key_random(kid, mode, code, round);
      expect_code(code, 0, $sformatf("RANDOM %s over staged words", mode_name(mode)));
      pool_mode[kid] = mode;
      kid_integrity[kid] = round;
      write_read_kid(kid, 8);
      fw.run_command(KEY_OP_PROGRAM, unused_kid(), mode, code);
      expect_code(code, KEY_ERR_WORDS_MISSING, "PROGRAM without KEY_DATA after a RANDOM");
    end

    // every other command kind
    kid = unused_kid();
    mac_key(kid, CIPH_XTS256, 1);
    write_read_kid(kid, 8);
    kid = unused_kid();
    program_key(kid, CIPH_XTS128);
    write_read_kid(kid, 8);
    k1 = random_key(CIPH_XTS256);
    fw.ime_key_program(unused_kid(), CIPH_XTS256, k1, k1, code);
    expect_code(code, KEY_ERR_K1_EQ_K2, "PROGRAM with k1 equal to k2");
    zeroized = kid;
    fw.ime_key_zeroize(zeroized, code);
    expect_code(code, 0, "ZEROIZE");
    begin
      ime_req req;
      line_idx_t line;
      line = fresh_lines(1);
      ds.forbid_line(line);
      read_and_wait(0, line, zeroized, req);
      expect_resp(req, AXI_RESP_SLVERR);
      drain_log();
    end

    // a RANDOM cancelled by a ZEROIZE after part of its draw
    kid = unused_kid();
    program_key(kid, CIPH_XTS128);
    cancelled = unused_kid();
    env.ent.stopped = 1;
    env.wait_cycles(4);
    words = env.ent.words_taken;
    send_command(KEY_OP_RANDOM, cancelled, CIPH_XTS256);
    env.ent.stopped = 0;
    for (int n = 0; n < 200 && env.ent.words_taken == words; n++) @(posedge env.ctrl.clk);
    env.ent.stopped = 1;
    env.wait_cycles(100);
    send_command(KEY_OP_ZEROIZE, kid, CIPH_BYPASS);
    wait_command(code, error, status);
    if (!error || code != KEY_ERR_CANCELLED)
      tb_fail($sformatf("ZEROIZE over a stalled RANDOM: KEY_STS %h, expected ERROR and CODE CANCELLED", status));
    env.ent.stopped = 0;

    // nothing of the cancelled draw stays staged
    fw.run_command(KEY_OP_PROGRAM, cancelled, CIPH_XTS128, code);
    expect_code(code, KEY_ERR_WORDS_MISSING, "PROGRAM without KEY_DATA after a cancelled RANDOM");
    fw.ime_key_random(cancelled, CIPH_XTS256, code);
    expect_code(code, 0, "RANDOM after a cancelled RANDOM");
    pool_mode[cancelled] = CIPH_XTS256;
    write_read_kid(cancelled, 8);
    program_key(cancelled, CIPH_XTS128);
    write_read_kid(cancelled, 8);
    stop_traffic();
    check_copy_chain();
  endtask

  // CLOCKED FLOP BITS

  localparam int BITS_LINES = 2048;
  localparam int BITS_WARMUP = 400;  // cycles of traffic before a window
  localparam int BITS_WINDOW = 2000;

  longint bank_bits[string];  // flop bits behind each gate, from the generated table
  longint unit_free_bits[string];  // flop bits of each gated unit on the free-running clock
  int unsigned bits_state;

  // Own generator, so that the gated and the open run of a load offer the same requests
  function int bits_draw(int range);
    bits_state ^= bits_state << 13;
    bits_state ^= bits_state >> 17;
    bits_state ^= bits_state << 5;
    return int'(bits_state % range);
  endfunction

  task read_gate_bits();
    string path;
    string text;
    string kind;
    string name;
    int bits;
    int fd;
    if (!$value$plusargs("GATE_BITS=%s", path)) tb_fail("no gate bits table, +GATE_BITS is missing");
    fd = $fopen(path, "r");
    if (fd == 0) tb_fail($sformatf("cannot open the gate bits table %s", path));
    while ($fgets(text, fd) != 0) begin
      if (text.len() == 0 || text[0] == "#" || text[0] == "\n") continue;
      if ($sscanf(text, "%s %s %d", kind, name, bits) != 3) tb_fail($sformatf("%s: line '%s' unreadable", path, text));
      if (kind == "gate") bank_bits[name] = bits;
      else if (kind == "unit") unit_free_bits[name] = bits;
      else tb_fail($sformatf("%s: unknown row kind %s", path, kind));
    end
    $fclose(fd);
  endtask

  // Every probe needs a table row and every row a probe
  task match_gate_bits();
    bit probed[string];
    foreach (gate_paths[i]) begin
      probed[gate_paths[i]] = 1;
      if (!bank_bits.exists(gate_paths[i]))
        tb_fail($sformatf("clock gate %s has no row in the gate bits table", gate_paths[i]));
      if (!unit_free_bits.exists(first_part(gate_paths[i])))
        tb_fail($sformatf("unit of clock gate %s has no row in the gate bits table", gate_paths[i]));
    end
    foreach (bank_bits[name]) if (!probed.exists(name)) tb_fail($sformatf("gate bits table row %s has no probe", name));
  endtask

  // A read and a full-line write are each offered with the given percent chance in every cycle, on
  // a random port. A port that already holds 8 unsent requests of that kind is not offered more.
  task paced_traffic(int percent, line_idx_t first, kid_t line_kid[$]);
    while (!stop_background) begin
      for (int write = 0; write < 2; write++) begin
        int port;
        int i;
        if (bits_draw(100) >= percent) continue;
        port = bits_draw(NUM_PORTS);
        i = bits_draw(line_kid.size());
        if (!write && up[port].ar_queue.size() < 8) void'(up[port].read(addr_of(first + i), 0, line_kid[i]));
        if (write && up[port].aw_queue.size() < 8)
          void'(up[port].write_line(addr_of(first + i), line_kid[i], random_line()));
      end
      @(posedge env.ctrl.clk);
    end
  endtask

  function longint lines_finished();
    return up[0].r_beats + up[1].r_beats + up[0].b_count + up[1].b_count;
  endfunction

  // One window at one load, from a quiet engine, with the gates on or held open by i_test_en
  task bits_window(int percent, bit open, line_idx_t first, kid_t line_kid[$], output longint unsigned edges[$],
                   output longint lines);
    longint unsigned earlier[$];
    longint unsigned later[$];
    env.wait_idle();
    while (cycle < last_response() + CG_QUIET) @(posedge env.ctrl.clk);
    if (open) begin
      @(posedge env.ctrl.clk);
      env.ctrl.test_en <= 1'b1;
    end

    bits_state = 32'h9e37_79b9 ^ (test_seed * 32'd1000 + 32'(percent));
    stop_background = 0;
    fork
      paced_traffic(percent, first, line_kid);
    join_none
    env.wait_cycles(BITS_WARMUP);
    lines = lines_finished();
    gate_window(BITS_WINDOW, earlier, later);
    lines = lines_finished() - lines;
    stop_background = 1;
    env.wait_idle();

    if (open) begin
      @(posedge env.ctrl.clk);
      env.ctrl.test_en <= 1'b0;
    end
    edges.delete();
    foreach (later[i]) edges.push_back(later[i] - earlier[i]);
  endtask

  task cg_flop_bits();
    int loads[4];
    line_idx_t first;
    kid_t line_kid[$];
    longint free;
    longint total;
    real gated_on[4];
    start();
    check_gates_found();
    read_gate_bits();
    match_gate_bits();
    expect_reads(REG_CG_CTRL, 1, "CG_CTRL after reset");
    free = 0;
    foreach (unit_free_bits[name]) free += unit_free_bits[name];
    total = 0;
    foreach (bank_bits[name]) total += bank_bits[name];
    tb_info($sformatf("%0d gated banks of %0d flop bits, %0d free-running flop bits in %0d gated units",
                      bank_bits.size(), total, free, unit_free_bits.size()));

    mixed_setup(BITS_LINES, first, line_kid);
    ds.fixed_mode = 1;
    ds.fixed_latency = 60;
    foreach (up[p]) begin
      up[p].set_timing(0, 100);
      up[p].w_early_rate = 0;
    end

    loads = '{0, 25, 50, 100};
    foreach (loads[load]) begin
      longint unsigned edges[2][$];
      longint lines[2];
      longint clocked[2];
      real bits[2];
      real saving;
      for (int open = 0; open < 2; open++) begin
        bits_window(loads[load], open, first, line_kid, edges[open], lines[open]);
        clocked[open] = 0;
        foreach (gate_paths[i]) clocked[open] += longint'(edges[open][i]) * bank_bits[gate_paths[i]];
        bits[open] = real'(clocked[open]) / real'(BITS_WINDOW);
      end

      // held open, every bank loads in every cycle
      foreach (gate_paths[i])
        if (edges[1][i] != BITS_WINDOW)
          tb_fail($sformatf("i_test_en high at %0d%% load: clock gate %s gave %0d edges in %0d cycles", loads[load],
                            gate_paths[i], edges[1][i], BITS_WINDOW));
      if (clocked[1] != total * BITS_WINDOW)
        tb_fail($sformatf("gates open: %0d bits clocked in %0d cycles, the banks hold %0d", clocked[1], BITS_WINDOW,
                          total));

      // gates on
      if (loads[load] == 0)
        foreach (gate_paths[i])
          if (edges[0][i] != 0) tb_fail($sformatf("idle: clock gate %s gave %0d edges", gate_paths[i], edges[0][i]));
      if (loads[load] != 0 && (lines[0] == 0 || lines[1] == 0))
        tb_fail($sformatf("no line completed in the windows at %0d%% load", loads[load]));
      if (load > 0 && bits[0] <= gated_on[load-1])
        tb_fail($sformatf("gated bits per cycle %0.1f at %0d%% load, not above %0.1f at %0d%%", bits[0], loads[load],
                          gated_on[load-1], loads[load-1]));
      gated_on[load] = bits[0];

      saving = 100.0 * (bits[1] - bits[0]) / (bits[1] + real'(free));
      $display("FIGURE %s", $sformatf({"cg_flop_bits_load_%0d gated_on %0.1f gated_open %0.1f free %0d ",
                                        "saving_percent %0.1f lines_per_cycle %0.3f %0.3f"}, loads[load], bits[0],
                                       bits[1], free, saving, real'(lines[0]) / real'(BITS_WINDOW),
                                       real'(lines[1]) / real'(BITS_WINDOW)));
    end
  endtask

  // MIXED TRAFFIC FOR THE TWIN TOPS

  task cg_mix(bit toggle);
    line_idx_t first;
    kid_t line_kid[$];
    start();
    ds.set_backpressure(60, 30);
    foreach (up[p]) up[p].set_timing(30, 70);
    mixed_setup(128, first, line_kid);

    cg_toggle_stop = 0;
    if (toggle) begin
      fork
        begin
          bit enable;
          enable = 1;
          while (!cg_toggle_stop) begin
            env.wait_cycles($urandom_range(300, 20));
            enable = !enable;
            fw.write_ok(REG_CG_CTRL, 32'(enable));
          end
          fw.write_ok(REG_CG_CTRL, 1);
          cg_toggle_stop = 0;
        end
      join_none
    end

    mixed_traffic(3000, first, line_kid, 1);
    if (toggle) begin
      cg_toggle_stop = 1;
      while (cg_toggle_stop) @(posedge env.ctrl.clk);
    end
  endtask
