  // READ-MODIFY-WRITE AND NARROW TRANSFERS

  task run_rmw(string name, output bit found);
    found = 1;
    case (name)
      "rmw_storm": rmw_storm();
      "rmw_fetch_slverr": rmw_fetch_slverr();
      "rmw_zeroize_mid": rmw_zeroize_mid();
      "key_reprogram_both_ports": key_reprogram_both_ports();
      "rmw_ue": rmw_ue();
      "io_narrow": io_narrow();
      "rmw_share_latency": rmw_share_latency();
      "rmw_occupancy": rmw_occupancy();
      "rmw_reset": rmw_reset();
      "rmw_fetch_not_completion": rmw_fetch_not_completion();
      "rmw_k2_ue_waiting": rmw_k2_ue_waiting();
      default: found = 0;
    endcase
  endtask

  // MERGE HELPERS

  function line_data_t merged(line_data_t old_data, line_data_t data, line_mask_t mask);
    line_data_t value;
    value = old_data;
    for (int b = 0; b < MASK_W; b++) if (mask[b]) value[8*b+:8] = data[8*b+:8];
    return value;
  endfunction

  // Never empty and never full
  function line_mask_t partial_mask();
    line_mask_t mask;
    int first;
    int count;
    case ($urandom_range(3))
      0: mask = line_mask_t'({$urandom, $urandom});
      1: begin
        first = $urandom_range(MASK_W - 1);
        count = $urandom_range(MASK_W - first, 1);
        mask = '0;
        for (int b = first; b < first + count; b++) mask[b] = 1'b1;
      end
      2: begin
        mask = '0;
        mask[$urandom_range(MASK_W-1)] = 1'b1;
      end
      default: begin
        mask = '1;
        mask[$urandom_range(MASK_W-1)] = 1'b0;
      end
    endcase
    if (mask == '0) mask[0] = 1'b1;
    if (mask == '1) mask[MASK_W-1] = 1'b0;
    return mask;
  endfunction

  function ime_req merge_write(line_idx_t line, kid_t kid, line_data_t data, line_mask_t mask, int id = -1);
    line_data_t beats[$];
    line_mask_t masks[$];
    beats.push_back(data);
    masks.push_back(mask);
    return up[PORT_IO].write(addr_of(line), 0, kid, beats, masks, id);
  endfunction

  // Random strobes over the bytes of a burst, in one of four patterns
  function void random_enables(int count, ref bit enables[$]);
    int pattern;
    int first;
    int last;
    pattern = $urandom_range(3);
    first = $urandom_range(count - 1);
    last = $urandom_range(count - 1, first);
    enables.delete();
    for (int i = 0; i < count; i++) begin
      case (pattern)
        0: enables.push_back(1'b1);
        1: enables.push_back(chance(70));
        2: enables.push_back(chance(5));
        default: enables.push_back(i >= first && i <= last);
      endcase
    end
  endfunction

  // Beat count limit of the I/O port for a start address and beat size
  function int burst_limit(addr_t start, int size);
    return 256 / (1 << size) + ((start & addr_t'((1 << size) - 1)) != 0);
  endfunction

  // A read or write of any beat size inside count lines from first, which must lie in one 4 KB page
  // with at least 6 lines to spare at the end.
  function ime_req io_mixed_request(line_idx_t first, int count, kid_t kid, int read_rate, int id = -1);
    int size;
    int limit;
    int len;
    addr_t start;
    bit [7:0] bytes[$];
    bit enables[$];
    size = chance(25) ? 6 : $urandom_range(5);
    start = addr_of(first + $urandom_range(count - 1)) + $urandom_range(63);
    if (chance(50)) start = start & ~addr_t'((1 << size) - 1);
    limit = burst_limit(start, size);
    len = chance(70) ? $urandom_range((limit < 8 ? limit : 8) - 1) : $urandom_range(limit - 1);
    if (chance(read_rate)) return up[PORT_IO].read(start, len, kid, id, size);
    repeat (up[PORT_IO].span(start, len, size)) bytes.push_back(8'($urandom));
    random_enables(bytes.size(), enables);
    return up[PORT_IO].write_narrow(start, len, size, kid, bytes, enables, id);
  endfunction

  // Narrow, partial and full I/O traffic with whole-line coherent traffic on the same lines
  task rmw_traffic(int count, line_idx_t first, int lines, int read_rate, int limit = 8, int coherent_rate = 40);
    background_running = 1;
    for (int n = 0; n < count && !stop_background; n++) begin
      int port;
      kid_t kid;
      port = chance(coherent_rate) ? PORT_COH : PORT_IO;
      wait_room(port, limit);
      if (stop_background) break;
      kid = pick_kid();
      if (port == PORT_IO) begin
        void'(io_mixed_request(first, lines, kid, read_rate));
      end else begin
        line_idx_t line;
        line = first + $urandom_range(lines - 1);
        if (chance(read_rate)) void'(up[PORT_COH].read(addr_of(line), 0, kid));
        else void'(up[PORT_COH].write_line(addr_of(line), kid, random_line()));
      end
      if (chance(30)) @(posedge env.ctrl.clk);
    end
    background_running = 0;
  endtask

  task pop_all();
    ime_err_record seen;
    do fw.ime_err_pop(seen); while (seen.valid);
  endtask

  task wait_fetches(int count);
    longint start;
    start = cycle;
    while (ds.fetches_waiting() < count) begin
      if (cycle - start > 5000)
        tb_fail($sformatf("%0d merge fetches reached the controller, %0d expected", ds.fetches_waiting(), count));
      @(posedge env.ctrl.clk);
    end
  endtask

  // RANDOM TRAFFIC

  task rmw_storm();
    line_idx_t first;
    int code;
    start();
    program_pool(6);
    program_key(17, CIPH_XTS256);
    pool = {kid_t'(17), kid_t'(17), pool};
    first = page_lines(40);
    up[PORT_IO].stray_strobe_rate = 30;
    ds.set_backpressure(60, 30);
    ds.latency_min = 4;
    ds.latency_max = 200;
    ds.read_error_rate = 2;
    ds.write_error_rate = 2;
    foreach (up[p]) up[p].set_timing(30, 70);
    env.ent.stall_rate = 50;

    stop_background = 0;
    background_running = 1;
    fork
      rmw_traffic(4000, first, 32, 35, 12);
      begin
        for (int round = 0; round < 8 && background_running; round++) begin
          env.wait_cycles($urandom_range(3000, 800));
          case (round % 4)
            0: program_key(17, CIPH_XTS128);
            1: begin
              fw.ime_key_random(17, CIPH_XTS256, code);
              if (code != 0) tb_fail($sformatf("ime_key_random kid 17 returned code %0d", code));
            end
            2: begin
              fw.ime_key_zeroize(17, code);
              if (code != 0) tb_fail($sformatf("ime_key_zeroize kid 17 returned code %0d", code));
              env.wait_cycles($urandom_range(400, 50));
              program_key(17, CIPH_XTS256);
            end
            default: program_key(pool[2+round%6], chance(50) ? CIPH_XTS128 : CIPH_XTS256);
          endcase
          pop_all();
        end
      end
    join
    env.wait_idle();
    tb_info($sformatf("storm: %0d merge IDs at most at the controller at once", ds.merges_out_peak));
  endtask

  // MERGE FETCH ERROR

  task rmw_fetch_slverr();
    kid_t kids[$];
    start();
    program_pool(2);
    kids = {kid_t'(0), pool[0], pool[1]};
    foreach (kids[k]) begin
      line_idx_t first;
      line_data_t old[$];
      line_data_t data[$];
      line_mask_t masks[$];
      line_data_t full;
      line_mask_t mask;
      ime_req req;
      bit [7:0] bytes[$];
      bit enables[$];
      kid_t kid;
      kid = kids[k];
      first = page_lines(8);
      write_batch(first, 6, kid, old);
      for (int i = 0; i < 6; i++) ds.read_error_lines[first + i] = 1;
      ds.forbidden_writes[first] = 1;
      ds.forbidden_writes[first + 1] = 1;
      ds.forbidden_writes[first + 4] = 1;

      // a partial line on its own
      full = random_line();
      mask = partial_mask();
      req = merge_write(first, kid, full, mask);
      env.wait_req(req);
      expect_resp(req, AXI_RESP_SLVERR);
      pop_expect(addr_of(first), kid, PORT_IO, 1, ERR_RMW_FETCH);

      // four bytes as one narrow beat
      repeat (4) bytes.push_back(8'($urandom));
      enables = '{1, 1, 1, 1};
      req = up[PORT_IO].write_narrow(addr_of(first + 1) + 20, 0, 2, kid, bytes, enables);
      env.wait_req(req);
      expect_resp(req, AXI_RESP_SLVERR);
      pop_expect(addr_of(first + 1), kid, PORT_IO, 1, ERR_RMW_FETCH);

      // partial head whose fetch fails, full line, partial tail whose fetch works
      ds.read_error_lines.delete(first + 3);
      ds.read_error_lines.delete(first + 4);
      ds.read_error_lines[first + 2] = 1;
      ds.forbidden_writes.delete(first + 4);
      ds.forbidden_writes[first + 2] = 1;
      full_masks(3, data, masks);
      masks[0] = {{40{1'b1}}, 24'd0};
      masks[2] = {40'd0, {24{1'b1}}};
      req = up[PORT_IO].write(addr_of(first + 2) + 24, 2, kid, data, masks);
      env.wait_req(req);
      expect_resp(req, AXI_RESP_SLVERR);
      pop_expect(addr_of(first + 2), kid, PORT_IO, 1, ERR_RMW_FETCH);
      ds.read_error_lines.delete();
      ds.forbidden_writes.delete();

      // the failed lines keep their data, the others took theirs
      req = up[PORT_IO].read(addr_of(first) + 1, 4, kid);
      env.wait_req(req);
      expect_data(req, 0, old[0]);
      expect_data(req, 1, old[1]);
      expect_data(req, 2, old[2]);
      expect_data(req, 3, data[1]);
      expect_data(req, 4, merged(old[4], data[2], masks[2]));
    end
  endtask

  // KEY COMMANDS AGAINST MERGES IN FLIGHT

  // Merges of kid 17 wait with their fetches at the controller while kid 17 is zeroized and then
  // reprogrammed. Kid 18 holds a copy of the old key, so it can read what they wrote.
  task rmw_zeroize_mid();
    cipher_e mode;
    bit [255:0] k1;
    bit [255:0] k2;
    line_idx_t lines[$];
    start();
    program_pool(2);
    mode = CIPH_XTS256;
    k1 = random_key(mode);
    k2 = random_key(mode);
    line_set(page_lines(48), 48, lines);
    background(lines);
    for (int round = 0; round < 2; round++) begin
      line_idx_t first;
      line_data_t plain[$];
      line_data_t data[$];
      line_mask_t masks[$];
      ime_req merges[$];
      ime_req req;
      cipher_e next_mode;
      bit [255:0] next_k1;
      bit [255:0] next_k2;
      install_key(17, mode, k1, k2);
      install_key(18, mode, k1, k2);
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

      send_command(round == 0 ? KEY_OP_ZEROIZE : KEY_OP_PROGRAM, 17, next_mode);
      wait_switch();
      env.wait_cycles(40);
      if (count_open(merges) != 12) tb_fail("bench error: a held merge finished before its fetch returned");
      ds.hold_fetches = 0;
      wait_all(merges);
      foreach (merges[i]) expect_resp(merges[i], AXI_RESP_OKAY);
      expect_command_ok(round == 0 ? "ZEROIZE kid 17 with merges in flight" : "PROGRAM kid 17 with merges in flight");

      // decrypted and encrypted with the old key
      for (int i = 0; i < 12; i++) begin
        read_and_wait(i % 2, first + i, 18, req);
        expect_data(req, 0, merged(plain[i], data[i], masks[i]));
      end

      if (round == 0) begin
        ds.forbid_line(first);
        expect_handshake_failure(merge_write(first, 17, random_line(), partial_mask()), ERR_KID_INVALID);
        ds.forbidden.delete();
      end else begin
        line_data_t prior;
        line_data_t value;
        line_mask_t mask;
        // a new merge decrypts the old ciphertext with the new key and keeps those bytes
        read_and_wait(PORT_COH, first, 17, req);
        prior = req.r_data[0];
        value = random_line();
        mask = partial_mask();
        req = merge_write(first, 17, value, mask);
        env.wait_req(req);
        expect_resp(req, AXI_RESP_OKAY);
        read_and_wait(PORT_IO, first, 17, req);
        expect_data(req, 0, merged(prior, value, mask));
      end
    end
    stop_traffic();
  endtask

  // Reads of kid 17 on both ports and merges on the I/O port are in flight at a PROGRAM of kid 17.
  // Kid 18 keeps the old key and kid 19 is given the new one, so both sides can be read back.
  task key_reprogram_both_ports();
    cipher_e mode;
    cipher_e next_mode;
    bit [255:0] k1;
    bit [255:0] k2;
    bit [255:0] next_k1;
    bit [255:0] next_k2;
    line_idx_t lines[$];
    start();
    program_key(5, CIPH_XTS128);
    pool = {kid_t'(5)};
    bypass_rate = 20;
    mode = CIPH_XTS128;
    k1 = random_key(mode);
    k2 = random_key(mode);
    install_key(17, mode, k1, k2);
    ds.latency_min = 60;
    ds.latency_max = 250;
    line_set(page_lines(48), 48, lines);
    for (int round = 0; round < 4; round++) begin
      line_idx_t read_first;
      line_idx_t merge_first;
      line_data_t read_plain[$];
      line_data_t merge_plain[$];
      line_data_t new_view[$];
      line_data_t data[$];
      line_mask_t masks[$];
      ime_req early_reads[$];
      ime_req early_merges[$];
      ime_req late_reads[$];
      ime_req late_merges[$];
      ime_req req;
      int open_reads[NUM_PORTS];
      int open_merges;
      next_mode = (round % 2) ? CIPH_XTS128 : CIPH_XTS256;
      next_k1 = random_key(next_mode);
      next_k2 = random_key(next_mode);
      install_key(18, mode, k1, k2);
      install_key(19, next_mode, next_k1, next_k2);
      read_first = page_lines(16);
      merge_first = page_lines(16);
      write_batch(read_first, 16, 17, read_plain);
      write_batch(merge_first, 16, 17, merge_plain);
      for (int i = 0; i < 16; i++) begin
        read_and_wait(i % 2, merge_first + i, 19, req);
        new_view.push_back(req.r_data[0]);
        data.push_back(random_line());
        masks.push_back(partial_mask());
      end

      background(lines);
      fw.write_key_data(next_mode, next_k1, next_k2);
      for (int i = 0; i < 8; i++) begin
        early_reads.push_back(up[i%2].read(addr_of(read_first + i), 0, 17));
        early_merges.push_back(merge_write(merge_first + i, 17, data[i], masks[i]));
      end
      wait_handshakes(early_reads);
      wait_handshakes(early_merges);
      send_command(KEY_OP_PROGRAM, 17, next_mode);
      open_reads = '{0, 0};
      foreach (early_reads[i]) if (!early_reads[i].done) open_reads[early_reads[i].port]++;
      open_merges = count_open(early_merges);
      if (open_reads[0] == 0 || open_reads[1] == 0 || open_merges == 0)
        tb_fail($sformatf("bench error: at KEY_CMD %0d/%0d reads and %0d merges of kid 17 were open", open_reads[0],
                          open_reads[1], open_merges));
      wait_switch();
      for (int i = 8; i < 16; i++) begin
        late_reads.push_back(up[i%2].read(addr_of(read_first + i), 0, 17));
        late_merges.push_back(merge_write(merge_first + i, 17, data[i], masks[i]));
      end
      expect_command_ok($sformatf("PROGRAM kid 17 %s to %s", mode_name(mode), mode_name(next_mode)));
      wait_all(late_reads);
      wait_all(late_merges);
      stop_traffic();

      // old key before the command, new key after SWITCHED was seen
      foreach (early_reads[i]) expect_data(early_reads[i], 0, read_plain[i]);
      foreach (early_merges[i]) expect_resp(early_merges[i], AXI_RESP_OKAY);
      foreach (late_merges[i]) expect_resp(late_merges[i], AXI_RESP_OKAY);
      for (int i = 0; i < 8; i++) begin
        read_and_wait(i % 2, merge_first + i, 18, req);
        expect_data(req, 0, merged(merge_plain[i], data[i], masks[i]));
      end
      for (int i = 8; i < 16; i++) begin
        ime_req view;
        read_and_wait(i % 2, read_first + i, 19, view);
        expect_data(late_reads[i-8], 0, view.r_data[0]);
        read_and_wait((i + 1) % 2, merge_first + i, 17, req);
        expect_data(req, 0, merged(new_view[i], data[i], masks[i]));
      end
      tb_info($sformatf("round %0d: %0d/%0d reads and %0d merges of kid 17 open at KEY_CMD", round, open_reads[0],
                        open_reads[1], open_merges));
      mode = next_mode;
      k1 = next_k1;
      k2 = next_k2;
    end
  endtask

  // UNCORRECTABLE KEY WORDS

  // Kid 19 always holds the key of kid 17, so lines can be checked through a clean copy of the key.
  // Kid 17 has integrity while a MAC bank is flipped, and kid 19 never has, so it reads those lines
  // without a MAC check.
  task rmw_ue();
    line_idx_t lines[$];
    line_idx_t first;
    line_data_t plain[$];
    line_data_t merge_data[$];
    line_mask_t merge_masks[$];
    line_data_t data[$];
    line_mask_t masks[$];
    ime_err_record expected[$];
    ime_req req;
    bit [255:0] k1;
    bit [255:0] k2;
    start();
    program_key(16, CIPH_XTS256);
    program_key(18, CIPH_XTS128);
    program_key(5, CIPH_XTS256);
    pool = {kid_t'(16), kid_t'(18), kid_t'(5)};
    line_set(page_lines(48), 48, lines);
    stop_background = 0;
    fork
      rmw_traffic(1000000, lines[0], 40, 40);
    join_none

    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bit merge_fails;
      bit write_fails;
      bit read_fails;
      cipher_e mode;
      mode = (bank % 2) ? CIPH_XTS128 : CIPH_XTS256;
      k1 = random_key(mode);
      k2 = random_key(mode);
      mac_key(17, mode, mac_bank(bank), k1, k2);
      install_key(19, mode, k1, k2);
      first = page_lines(16);
      write_batch(first, 12, 17, plain);
      merge_fails = bank != BANK_RK2;
      write_fails = !read_side_bank(bank);
      read_fails = read_side_bank(bank);
      flip_key_bit(bank, 17, bank % 2, 3);
      flip_key_bit(bank, 17, bank % 2, 60);
      model_key_fault_bank(17, bank);

      // merges of kid 17, with a merge of kid 16 on the next line each time
      merge_data.delete();
      merge_masks.delete();
      for (int i = 0; i < 4; i++) begin
        ime_req other;
        merge_data.push_back(random_line());
        merge_masks.push_back(partial_mask());
        if (merge_fails) ds.forbidden_writes[first + i] = 1;
        req = merge_write(first + i, 17, merge_data[i], merge_masks[i]);
        other = merge_write(first + 8 + i, 16, random_line(), partial_mask());
        env.wait_req(req);
        env.wait_req(other);
        expect_resp(req, merge_fails ? AXI_RESP_SLVERR : AXI_RESP_OKAY);
        expect_resp(other, AXI_RESP_OKAY);
        if (merge_fails) pop_expect(addr_of(first + i), 17, PORT_IO, 1, ERR_KEY_UE);
      end

      // partial head and tail around a full line
      full_masks(3, data, masks);
      masks[0] = {{16{1'b1}}, 48'd0};
      masks[2] = {48'd0, {16{1'b1}}};
      if (merge_fails) begin
        ds.forbidden_writes[first + 4] = 1;
        ds.forbidden_writes[first + 6] = 1;
      end
      if (write_fails) ds.forbidden_writes[first + 5] = 1;
      req = up[PORT_IO].write(addr_of(first + 4) + 48, 2, 17, data, masks);
      env.wait_req(req);
      expect_resp(req, (merge_fails || write_fails) ? AXI_RESP_SLVERR : AXI_RESP_OKAY);
      expected.delete();
      if (merge_fails) begin
        expected.push_back(line_entry(addr_of(first + 4), 17, PORT_IO, 1, ERR_KEY_UE));
        expected.push_back(line_entry(addr_of(first + 6), 17, PORT_IO, 1, ERR_KEY_UE));
      end
      if (write_fails) expected.push_back(line_entry(addr_of(first + 5), 17, PORT_IO, 1, ERR_KEY_UE));
      pop_expect_set(expected);
      ds.forbidden_writes.delete();

      // read side, then every line through the clean copy
      read_and_wait(PORT_IO, first + 7, 17, req);
      if (read_fails) begin
        expect_resp(req, AXI_RESP_SLVERR);
        pop_expect(addr_of(first + 7), 17, PORT_IO, 0, ERR_KEY_UE);
      end else begin
        expect_data(req, 0, plain[7]);
      end
      req = up[PORT_IO].read(addr_of(first) + 1, 4, 19);
      env.wait_req(req);
      for (int i = 0; i < 4; i++)
        expect_data(req, i, merge_fails ? plain[i] : merged(plain[i], merge_data[i], merge_masks[i]));
      expect_data(req, 4, merge_fails ? plain[4] : merged(plain[4], data[0], masks[0]));
      req = up[PORT_IO].read(addr_of(first + 5), 1, 19);
      env.wait_req(req);
      expect_data(req, 0, write_fails ? plain[5] : data[1]);
      expect_data(req, 1, merge_fails ? plain[6] : merged(plain[6], data[2], masks[2]));
      tb_info($sformatf("bank %0d: merges %s, full writes %s, reads %s", bank, merge_fails ? "fail" : "pass",
                        write_fails ? "fail" : "pass", read_fails ? "fail" : "pass"));
    end
    stop_traffic();
  endtask

  // NARROW TRANSFERS

  // Plaintext of a line set under one key, updated by the test as its requests complete
  line_data_t shadow[line_idx_t];

  function void shadow_write(ime_req req);
    for (int beat = 0; beat < req.beats(); beat++) begin
      for (addr_t a = req.beat_addr(beat); a < req.beat_end(beat); a++) begin
        line_idx_t line;
        line = line_of(a);
        if (req.strb[beat][a[5:0]]) shadow[line][8*a[5:0]+:8] = req.data[beat][8*a[5:0]+:8];
      end
    end
  endfunction

  // One line after the strobed bytes of a write request landed on it
  function line_data_t applied(ime_req req, line_idx_t line, line_data_t old_data);
    line_data_t value;
    value = old_data;
    for (int beat = 0; beat < req.beats(); beat++)
      for (addr_t a = req.beat_addr(beat); a < req.beat_end(beat); a++)
        if (line_of(a) == line && req.strb[beat][a[5:0]]) value[8*a[5:0]+:8] = req.data[beat][8*a[5:0]+:8];
    return value;
  endfunction

  function void shadow_check(ime_req req);
    expect_resp(req, AXI_RESP_OKAY);
    if (req.r_beats != req.beats()) tb_fail($sformatf("%s returned %0d beats", req.describe(), req.r_beats));
    for (int beat = 0; beat < req.beats(); beat++) begin
      for (addr_t a = req.beat_addr(beat); a < req.beat_end(beat); a++) begin
        bit [7:0] expected;
        expected = shadow[line_of(a)][8*a[5:0]+:8];
        if (req.r_data[beat][8*a[5:0]+:8] != expected)
          tb_fail($sformatf("%s beat %0d byte %h: expected %h seen %h", req.describe(), beat, a, expected,
                            req.r_data[beat][8*a[5:0]+:8]));
      end
    end
  endfunction

  task narrow_write(addr_t start, int len, int size, kid_t kid, int id = -1, bit full = 0);
    bit [7:0] bytes[$];
    bit enables[$];
    ime_req req;
    repeat (up[PORT_IO].span(start, len, size)) bytes.push_back(8'($urandom));
    random_enables(bytes.size(), enables);
    if (full) foreach (enables[i]) enables[i] = 1'b1;
    req = up[PORT_IO].write_narrow(start, len, size, kid, bytes, enables, id);
    env.wait_req(req);
    expect_resp(req, AXI_RESP_OKAY);
    shadow_write(req);
  endtask

  task narrow_read(addr_t start, int len, int size, kid_t kid, int id = -1);
    ime_req req;
    req = up[PORT_IO].read(start, len, kid, id, size);
    env.wait_req(req);
    shadow_check(req);
  endtask

  task io_narrow();
    kid_t kids[$];
    start();
    program_pool(2);
    kids = {kid_t'(0), pool[0], pool[1]};
    up[PORT_IO].stray_strobe_rate = 30;
    foreach (kids[k]) begin
      kid_t kid;
      line_idx_t first;
      line_idx_t page;
      line_data_t plain[$];
      ime_req batch[$];
      kid = kids[k];
      first = page_lines(16);
      write_batch(first, 16, kid, plain);
      shadow.delete();
      foreach (plain[i]) shadow[first + i] = plain[i];

      // every size, aligned and unaligned, short and at the length limit, read back whole
      for (int size = 0; size < AXI_SIZE_LINE; size++) begin
        for (int n = 0; n < 6; n++) begin
          addr_t start_addr;
          int limit;
          int len;
          int id;
          start_addr = addr_of(first + $urandom_range(7)) + $urandom_range(63);
          if (n % 2 == 0) start_addr = start_addr & ~addr_t'((1 << size) - 1);
          limit = burst_limit(start_addr, size);
          case (n / 2)
            0: len = 0;
            1: len = $urandom_range(limit - 1);
            default: len = limit - 1;
          endcase
          id = $urandom_range(7);
          narrow_write(start_addr, len, size, kid, id, n == 4);
          narrow_read(start_addr, len, size, kid, id);
          narrow_read(addr_of(line_of(start_addr)) + 1, 4, AXI_SIZE_LINE, kid);
        end
      end

      // reads of any size over lines written above
      for (int n = 0; n < 24; n++) begin
        addr_t start_addr;
        int size;
        size = $urandom_range(AXI_SIZE_LINE);
        start_addr = addr_of(first + $urandom_range(7)) + $urandom_range(63);
        narrow_read(start_addr, $urandom_range(burst_limit(start_addr, size) - 1), size, kid, $urandom_range(7));
      end

      // several IDs at once, each on its own pair of lines, with same-ID writes following each other
      for (int round = 0; round < 4; round++) begin
        batch.delete();
        for (int n = 0; n < 12; n++) begin
          int id;
          int size;
          addr_t start_addr;
          int len;
          int room;
          bit [7:0] bytes[$];
          bit enables[$];
          id = n % 6;
          size = $urandom_range(5);
          start_addr = addr_of(first + 2 * id) + $urandom_range(63);
          room = (128 - (int'(start_addr[5:0]) & ~((1 << size) - 1))) / (1 << size);
          len = $urandom_range(room - 1);
          repeat (up[PORT_IO].span(start_addr, len, size)) bytes.push_back(8'($urandom));
          random_enables(bytes.size(), enables);
          batch.push_back(up[PORT_IO].write_narrow(start_addr, len, size, kid, bytes, enables, id));
        end
        wait_all(batch);
        foreach (batch[i]) begin
          expect_resp(batch[i], AXI_RESP_OKAY);
          shadow_write(batch[i]);
        end
        batch.delete();
        for (int id = 0; id < 6; id++) batch.push_back(up[PORT_IO].read(addr_of(first + 2 * id), 1, kid, id));
        for (int id = 0; id < 6; id++)
          batch.push_back(up[PORT_IO].read(addr_of(first + 2 * id) + 3, 31, kid, id, 2));
        wait_all(batch);
        foreach (batch[i]) shadow_check(batch[i]);
      end

      // one past the length limit, and crossing 4 KB, fail at the handshake
      page = page_lines(70);
      for (int i = 0; i < 70; i++) ds.forbid_line(page + i);
      for (int size = 0; size <= AXI_SIZE_LINE; size++) begin
        bit [7:0] bytes[$];
        bit enables[$];
        addr_t start_addr;
        start_addr = addr_of(page + 8) + 64'(1 << size);
        if (size > 0 && burst_limit(start_addr, size) < 256) begin
          expect_handshake_failure(up[PORT_IO].read(start_addr, burst_limit(start_addr, size), kid, -1, size),
                                   ERR_UNSUPPORTED);
          start_addr = start_addr + 1;
          repeat (up[PORT_IO].span(start_addr, burst_limit(start_addr, size), size)) bytes.push_back(8'($urandom));
          random_enables(bytes.size(), enables);
          expect_handshake_failure(up[PORT_IO].write_narrow(start_addr, burst_limit(start_addr, size), size, kid,
                                                            bytes, enables), ERR_UNSUPPORTED);
        end
        start_addr = addr_of(page + 63) + 48 + 64'(size % 2);
        bytes.delete();
        repeat (up[PORT_IO].span(start_addr, 64 >> size, size)) bytes.push_back(8'($urandom));
        random_enables(bytes.size(), enables);
        if (size < AXI_SIZE_LINE) begin
          expect_handshake_failure(up[PORT_IO].write_narrow(start_addr, 64 >> size, size, kid, bytes, enables),
                                   ERR_UNSUPPORTED);
          expect_handshake_failure(up[PORT_IO].read(start_addr, 64 >> size, kid, -1, size), ERR_UNSUPPORTED);
        end
      end
      expect_handshake_failure(up[PORT_IO].read(addr_of(page + 8), 0, kid, -1, 7), ERR_UNSUPPORTED);
      ds.forbidden.delete();

      // the longest bursts: 256 single bytes, and 65 words from an unaligned start
      narrow_write(addr_of(first + 8), 255, 0, kid);
      narrow_read(addr_of(first + 8), 255, 0, kid);
      narrow_write(addr_of(first + 8) + 2, 64, 2, kid);
      narrow_read(addr_of(first + 8) + 1, 64, 2, kid);
      narrow_read(addr_of(first + 8) + 1, 4, AXI_SIZE_LINE, kid);
    end
  endtask

  // TARGETS

  function int median(int values[$]);
    values.sort();
    return values[values.size()/2];
  endfunction

  // Coherent reads at about half a line per cycle and at about 0.9, each with the I/O port idle and then
  // running partial writes only. Latency is taken from the AR handshake to the last R beat. At 0.9 the
  // coherent port gets weight 7, because at weight 1 of 2 its read-tag quota of 64 allows only about
  // 0.64 line per cycle at this latency.
  task rmw_share_latency();
    int gaps[2];
    int weights[2];
    string loads[2];
    string failures[$];
    line_idx_t next_read;
    line_idx_t next_merge;
    start();
    program_pool(16);
    bypass_rate = 0;
    ds.fixed_mode = 1;
    ds.fixed_latency = 60;
    up[PORT_IO].set_timing(0, 100);
    up[PORT_IO].w_early_rate = 0;
    next_read = fresh_lines(80000);
    next_merge = fresh_lines(40000);
    gaps = '{50, 10};
    weights = '{1, 7};
    loads = '{"", "_load_0p9"};

    foreach (gaps[load]) begin
      int latency[2][$];
      int medians[2];
      real rate[2];
      real rise;
      up[PORT_COH].set_timing(gaps[load], 100);
      fw.ime_port_share(PORT_COH, weights[load], CAP_WINDOW);
      for (int phase = 0; phase < 2; phase++) begin
        ime_req reads[$];
        longint first;
        longint lines;
        stop_background = 0;
        fork
          while (!stop_background) begin
            while (up[PORT_COH].ar_queue.size() < 4) begin
              reads.push_back(up[PORT_COH].read(addr_of(next_read), 0, pick_kid()));
              next_read++;
            end
            while (phase == 1 && up[PORT_IO].aw_queue.size() < 4) begin
              void'(merge_write(next_merge, pick_kid(), random_line(), partial_mask()));
              next_merge++;
            end
            @(posedge env.ctrl.clk);
          end
        join_none
        env.wait_cycles(2000);
        reads.delete();
        first = cycle;
        env.wait_cycles(8000);
        lines = 0;
        foreach (reads[i]) if (reads[i].hs_cycle >= 0 && reads[i].hs_cycle < cycle) lines++;
        rate[phase] = real'(lines) / real'(cycle - first);
        stop_background = 1;
        env.wait_idle();
        foreach (reads[i]) latency[phase].push_back(int'(reads[i].done_cycle - reads[i].hs_cycle));
        medians[phase] = median(latency[phase]);
      end

      rise = 100.0 * real'(medians[1] - medians[0]) / real'(medians[0]);
      $display("FIGURE rmw_share_coherent_read_lines_per_cycle%s_alone %0.3f", loads[load], rate[0]);
      $display("FIGURE rmw_share_coherent_read_lines_per_cycle%s_with_rmw %0.3f", loads[load], rate[1]);
      $display("FIGURE rmw_share_coherent_median_read_latency%s_alone %0d", loads[load], medians[0]);
      $display("FIGURE rmw_share_coherent_median_read_latency%s_with_rmw %0d", loads[load], medians[1]);
      $display("FIGURE rmw_share_coherent_median_rise_percent%s %0.1f", loads[load], rise);
      tb_info($sformatf("ARVALID gap %0d%%, weight %0d: %0d and %0d coherent reads measured", gaps[load],
                        weights[load], latency[0].size(), latency[1].size()));
      if (rate[0] < 0.45 + 0.4 * load)
        tb_fail($sformatf("bench error: the coherent port read only %0.3f lines per cycle with the I/O port idle",
                          rate[0]));
      if (medians[1] * 4 > medians[0] * 5) begin
        failures.push_back($sformatf({"at %0.2f read lines per cycle the coherent median read latency rose from %0d ",
                                      "to %0d cycles with merges running, limit 25%%"}, rate[1], medians[0],
                                     medians[1]));
        $display("CHECK FAILED: %s", failures[$]);
      end
    end
    if (failures.size() != 0)
      tb_fail($sformatf("%0d load(s) over the limit, the first: %s", failures.size(), failures[0]));
  endtask

  // With the fetches held the engine must take exactly its 16 merges, and never more afterwards.
  task rmw_occupancy();
    line_idx_t next_merge;
    longint start_count;
    longint window_start;
    real rate;
    int held;
    start();
    program_pool(16);
    bypass_rate = 0;
    ds.fixed_mode = 1;
    ds.fixed_latency = 60;
    up[PORT_IO].set_timing(0, 100);
    up[PORT_IO].w_early_rate = 0;
    next_merge = fresh_lines(20000);

    stop_background = 0;
    fork
      while (!stop_background) begin
        while (up[PORT_IO].aw_queue.size() < 8) begin
          void'(merge_write(next_merge, pick_kid(), random_line(), partial_mask()));
          next_merge++;
        end
        @(posedge env.ctrl.clk);
      end
    join_none

    ds.hold_fetches = 1;
    env.wait_cycles(1500);
    held = ds.fetches_waiting();
    $display("FIGURE rmw_occupancy_held_fetches %0d", held);
    if (held != RMW_TAGS || ds.merges_out != RMW_TAGS)
      tb_fail($sformatf("%0d merge fetches and %0d merge IDs at the controller with fetches held, %0d expected",
                        held, ds.merges_out, RMW_TAGS));
    ds.hold_fetches = 0;

    env.wait_cycles(2000);
    window_start = cycle;
    start_count = up[PORT_IO].b_count;
    env.wait_cycles(10000);
    rate = real'(up[PORT_IO].b_count - start_count) / real'(cycle - window_start);
    stop_background = 1;
    env.wait_idle();
    $display("FIGURE rmw_line_rate %0.4f", rate);
    $display("FIGURE rmw_merge_ids_peak %0d", ds.merges_out_peak);
    if (ds.merges_out_peak > RMW_TAGS)
      tb_fail($sformatf("%0d merge IDs outstanding at the controller, the engine has %0d merges", ds.merges_out_peak,
                        RMW_TAGS));
  endtask

  // RESET

  task rmw_reset();
    line_idx_t first;
    line_idx_t quiet;
    ime_req req;
    start();
    program_pool(8);
    first = page_lines(40);
    quiet = page_lines(8);
    up[PORT_IO].stray_strobe_rate = 20;

    for (int round = 0; round < 3; round++) begin
      line_data_t plain[$];
      line_data_t data;
      line_mask_t mask;
      ime_req early[$];
      ime_req merge;
      ime_req narrow;
      bit [31:0] status;
      bit [7:0] bytes[$];
      bit enables[$];
      longint last_closed;
      longint first_open;
      bypass_rate = 10;
      write_batch(quiet, 4, 0, plain);
      stop_background = 0;
      fork
        rmw_traffic(1000000, first, 32, 40);
      join_none
      env.wait_cycles($urandom_range(2500, 300));
      tb_info($sformatf("reset with %0d merge IDs at the controller", ds.merges_out));
      foreach (up[p]) up[p].set_timing(0, 100);
      stop_background = 1;
      env.reset($urandom_range(30, 2));
      while (background_running) @(posedge env.ctrl.clk);
      stop_background = 0;
      pool.delete();
      pool_mode.delete();

      // presented from the first cycle after reset, accepted when the scrub ends
      data = random_line();
      mask = partial_mask();
      merge = merge_write(quiet, 0, data, mask);
      repeat (8) bytes.push_back(8'($urandom));
      enables = '{1, 1, 0, 1, 1, 1, 0, 1};
      narrow = up[PORT_IO].write_narrow(addr_of(quiet + 1) + 13, 7, 0, 0, bytes, enables, 3);
      early = {merge, narrow};
      early.push_back(up[PORT_COH].read(addr_of(quiet + 2), 0, 0));
      early.push_back(up[PORT_IO].read(addr_of(quiet + 3) + 6, 2, 0, -1, 1));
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
      expect_data(early[2], 0, plain[2]);
      for (int b = 0; b < 3; b++) expect_data(early[3], b, plain[3]);
      read_and_wait(PORT_COH, quiet, 0, req);
      expect_data(req, 0, merged(plain[0], data, mask));
      read_and_wait(PORT_IO, quiet + 1, 0, req);
      expect_data(req, 0, applied(narrow, quiet + 1, plain[1]));
      foreach (up[p]) up[p].set_timing(20, 80);
      drain_log();
      program_pool(8);
    end
    rmw_traffic(400, first, 32, 40);
  endtask

  // ORDER AGAINST A MERGE IN FLIGHT

  task wait_event(string channel, ds_kind_e kind, line_idx_t line, longint since, output longint seen,
                  input string what);
    longint start;
    start = cycle;
    seen = ds.first_event(channel, kind, line, since);
    while (seen < 0) begin
      if (cycle - start > 5000) tb_fail($sformatf("no controller %s for %s within 5000 cycles", channel, what));
      @(posedge env.ctrl.clk);
      seen = ds.first_event(channel, kind, line, since);
    end
  endtask

  task wait_done(ime_req req, int limit, string what);
    longint start;
    start = cycle;
    while (!req.done) begin
      if (cycle - start > limit) tb_fail($sformatf("%s: %s not done after %0d cycles", what, req.describe(), limit));
      @(posedge env.ctrl.clk);
    end
  endtask

  // The controller returns a merge's fetch and holds the B of its write. A read of the line handshaken
  // after the fetch returned is admitted behind the merge, so it must reach the controller only after
  // that B, and it returns the merged line. Odd rounds present the read once the merge's write is out.
  task rmw_fetch_not_completion();
    kid_t kids[$];
    line_idx_t first;
    line_idx_t lines[$];
    start();
    program_pool(4);
    kids = {kid_t'(0), pool[0], pool[1], pool[2]};
    first = page_lines(16);
    line_set(page_lines(64), 64, lines);
    ds.log_events = 1;
    background(lines);

    for (int round = 0; round < 8; round++) begin
      line_idx_t line;
      kid_t kid;
      int port;
      line_data_t plain[$];
      line_data_t data;
      line_mask_t mask;
      ime_req merge;
      ime_req read;
      longint since;
      longint fetch_back;
      longint write_out;
      longint write_b;
      longint read_ar;
      line = first + round;
      kid = kids[round%4];
      port = (round / 2) % 2;
      write_batch(line, 1, kid, plain);
      data = random_line();
      mask = partial_mask();

      ds.hold_merge_b = 1;
      since = cycle;
      merge = merge_write(line, kid, data, mask);
      wait_event("R", DS_KIND_RMW, line, since, fetch_back, "the merge fetch");
      write_out = -1;
      if (round % 2) wait_event("AW", DS_KIND_RMW, line, since, write_out, "the merge write");
      read = up[port].read(addr_of(line), 0, kid);
      while (read.hs_cycle < 0) @(posedge env.ctrl.clk);
      env.wait_cycles(300);

      // held B: the read must not have reached the controller
      if (merge.done) tb_fail($sformatf("bench error: %s finished with its B held", merge.describe()));
      read_ar = ds.first_event("AR", DS_KIND_READ, line, read.hs_cycle);
      if (read_ar >= 0)
        tb_fail($sformatf({"%s handshaken at %0d reached the controller at %0d, while the merge of its line ",
                           "(fetch back at %0d) waited for its B"}, read.describe(), read.hs_cycle, read_ar,
                          fetch_back));
      ds.hold_merge_b = 0;
      wait_done(merge, 5000, "after the B was released");
      wait_done(read, 5000, "after the B was released");
      wait_event("B", DS_KIND_RMW, line, since, write_b, "the merge write");
      wait_event("AR", DS_KIND_READ, line, read.hs_cycle, read_ar, "the read");
      if (read_ar <= write_b)
        tb_fail($sformatf("%s reached the controller at %0d, the merge's B was at %0d", read.describe(), read_ar,
                          write_b));
      expect_resp(merge, AXI_RESP_OKAY);
      expect_data(read, 0, merged(plain[0], data, mask));
      tb_info($sformatf("round %0d: fetch back at %0d, write out at %0d, B at %0d, read handshaken at %0d, sent at %0d",
                        round, fetch_back, write_out, write_b, read.hs_cycle, read_ar));
    end
    stop_traffic();
    ds.log_events = 0;
  endtask

  // A read of line L waits at the controller and a merge of L is admitted behind it with an uncorrectable
  // W-K2 word. While the read is held, merges on other lines cycle through every RMW tag, and in the second
  // round all of them hold their B when the read returns. The failed merge writes nothing, and L keeps
  // working for reads, writes and merges afterwards.
  task rmw_k2_ue_waiting();
    kid_t good;
    line_idx_t first;
    line_idx_t others;
    start();
    program_pool(2);
    good = pool[0];
    first = page_lines(8);
    others = page_lines(2 * RMW_TAGS + 8);
    ds.log_events = 1;

    for (int round = 0; round < 2; round++) begin
      cipher_e mode;
      line_idx_t line;
      line_data_t plain[$];
      line_data_t other_plain[$];
      line_data_t other_data[$];
      line_mask_t other_masks[$];
      ime_req others_reqs[$];
      ime_req read;
      ime_req merge;
      ime_req req;
      longint since;
      longint read_ar;
      int code_word;
      int low;
      line_data_t value;
      line_mask_t mask;
      mode = (round == 0) ? CIPH_XTS256 : CIPH_XTS128;
      program_key(17, mode);
      line = first + round;
      write_batch(line, 1, 17, plain);
      write_batch(others, 2 * RMW_TAGS, good, other_plain);

      // read of L held at the controller
      ds.hold_read_lines[line] = 1;
      since = cycle;
      read = up[PORT_COH].read(addr_of(line), 0, 17);
      wait_event("AR", DS_KIND_READ, line, since, read_ar, "the held read");

      // merge of L behind it, with a double flip in kid 17's W-K2 word
      code_word = $urandom_range(BANK_WORDS - 1);
      low = $urandom_range(SECDED_CODE_W - 2);
      flip_key_bit(BANK_WK2, 17, code_word, low);
      flip_key_bit(BANK_WK2, 17, code_word, $urandom_range(SECDED_CODE_W - 1, low + 1));
      model_key_fault_bank(17, BANK_WK2);
      ds.forbidden_writes[line] = 1;
      merge = merge_write(line, 17, random_line(), partial_mask(), 7);
      while (merge.hs_cycle < 0) @(posedge env.ctrl.clk);
      env.wait_cycles(100);
      if (read.done) tb_fail($sformatf("bench error: %s finished while held", read.describe()));

      // every RMW tag used on other lines while the read is held, on IDs other than the failed merge's
      other_data.delete();
      other_masks.delete();
      if (round == 1) ds.hold_merge_b = 1;
      for (int i = 0; i < 2 * RMW_TAGS; i++) begin
        other_data.push_back(random_line());
        other_masks.push_back(partial_mask());
        others_reqs.push_back(merge_write(others + i, good, other_data[i], other_masks[i], i % 7));
        if (round == 1 && i == RMW_TAGS - 1) env.wait_cycles(400);
      end
      if (round == 0) foreach (others_reqs[i]) wait_done(others_reqs[i], 5000, "other merges with the read held");
      else env.wait_cycles(400);
      if (read.done) tb_fail($sformatf("bench error: %s finished while held", read.describe()));
      tb_info($sformatf("round %0d: %0d merge IDs at the controller, %0d other merges done, failed merge %s", round,
                        ds.merges_out, others_reqs.size() - count_open(others_reqs),
                        merge.done ? "done" : "open"));

      // release the read, then the held B
      ds.hold_read_lines.delete(line);
      if (round == 1) begin
        env.wait_cycles(50);
        ds.hold_merge_b = 0;
      end
      wait_done(read, 5000, "after the read was released");
      wait_done(merge, 5000, "after the read was released");
      foreach (others_reqs[i]) wait_done(others_reqs[i], 5000, "after the read was released");
      expect_data(read, 0, plain[0]);
      expect_resp(merge, AXI_RESP_SLVERR);
      pop_expect(addr_of(line), 17, PORT_IO, 1, ERR_KEY_UE);
      foreach (others_reqs[i]) expect_resp(others_reqs[i], AXI_RESP_OKAY);
      ds.forbidden_writes.delete(line);
      if (ds.first_event("AW", DS_KIND_RMW, line, since) >= 0 || ds.first_event("AW", DS_KIND_WRITE, line, since) >= 0)
        tb_fail($sformatf("line %h was written after the failed merge", line));
      for (int i = 0; i < 2 * RMW_TAGS; i++) begin
        read_and_wait(i % 2, others + i, good, req);
        expect_data(req, 0, merged(other_plain[i], other_data[i], other_masks[i]));
      end

      // L still works: the old line under kid 17, then reads, writes and merges under a clean key
      read_and_wait(PORT_IO, line, 17, req);
      expect_data(req, 0, plain[0]);
      value = random_line();
      req = up[PORT_COH].write_line(addr_of(line), good, value);
      wait_done(req, 5000, "later traffic on the line");
      expect_resp(req, AXI_RESP_OKAY);
      for (int step = 0; step < 6; step++) begin
        ime_req batch[$];
        line_data_t data;
        data = random_line();
        mask = partial_mask();
        batch.push_back(up[step%2].read(addr_of(line), 0, good));
        batch.push_back(merge_write(line, good, data, mask, 3));
        batch.push_back(up[(step+1)%2].read(addr_of(line), 0, good));
        foreach (batch[i]) wait_done(batch[i], 5000, "later traffic on the line");
        expect_resp(batch[1], AXI_RESP_OKAY);
        value = merged(value, data, mask);
        read_and_wait(step % 2, line, good, req);
        expect_data(req, 0, value);
        if (step % 3 == 2) begin
          value = random_line();
          req = up[PORT_IO].write_line(addr_of(line), good, value, 3);
          wait_done(req, 5000, "later traffic on the line");
          expect_resp(req, AXI_RESP_OKAY);
        end
      end
      read_and_wait(PORT_COH, line, good, req);
      expect_data(req, 0, value);
    end
    ds.log_events = 0;
  endtask
