  // BACKGROUND RE-KEY

  task run_rekey(string name, output bit found);
    found = 1;
    case (name)
      "rekey_basic": rekey_basic();
      "rekey_live": rekey_live();
      "rekey_modes": rekey_modes();
      "rekey_fetch_fail": rekey_fetch_fail();
      "rekey_holes_log_full": rekey_holes_log_full();
      "rekey_allow": rekey_allow();
      "rekey_key_held": rekey_key_held();
      "rekey_stop_resume": rekey_stop_resume();
      "rekey_refusals": rekey_refusals();
      "rekey_reset": rekey_reset();
      "rekey_rate": rekey_rate();
      "rekey_cap": rekey_cap();
      "rekey_share_latency": rekey_share_latency();
      "rekey_fair_share": rekey_fair_share();
      "rekey_ptr_storm": rekey_ptr_storm();
      "rekey_counters": rekey_counters();
      "rekey_zeroize_random": rekey_zeroize_random();
      "rekey_strobe": rekey_strobe();
      "rekey_top_of_space": rekey_top_of_space();
      "rekey_stop_race": rekey_stop_race();
      "rekey_stop_stopping": rekey_stop_stopping();
      "rekey_ds_wr": rekey_ds_wr();
      "key_cmd_after_remap_fail": key_cmd_after_remap_fail();
      "key_cmd_after_op_failures": key_cmd_after_op_failures();
      default: found = 0;
    endcase
  endtask

  localparam bit [31:0] REKEY_SHARE_RESET = 32'h1000_0081;  // WEIGHT 1, CONTEXTS 8, CAP 4096
  localparam longint REKEY_LINE_TOP = 64'h4_0000_0000;  // 2^34 lines
  localparam real REKEY_MIN_RATE = 0.07;  // lines per cycle, host idle
  localparam int REKEY_ISOLATION_LIMIT = 4;
  localparam int LIVE_MARGIN = 320;  // lines ahead of the job that another key ID may write

  // job under test
  kid_t job_src;
  kid_t job_dst;
  line_idx_t job_base;
  int job_lines;
  bit [255:0] saved_k1[kid_t];
  bit [255:0] saved_k2[kid_t];

  // KEYS

  // The keys are kept, so that a key ID can be programmed again with them after a reset.
  task rekey_key(kid_t kid, cipher_e mode, bit integrity);
    bit [255:0] k1;
    bit [255:0] k2;
    k1 = random_key(mode);
    do k2 = random_key(mode); while (k2 == k1);
    saved_k1[kid] = k1;
    saved_k2[kid] = k2;
    mac_key(kid, mode, integrity, k1, k2);
  endtask

  task rekey_key_again(kid_t kid);
    mac_key(kid, pool_mode[kid], kid_integrity[kid], saved_k1[kid], saved_k2[kid]);
  endtask

  // A new key ID of the mode, or kid 0 for bypass
  task job_kid(cipher_e mode, bit integrity, output kid_t kid);
    if (mode == CIPH_BYPASS) begin
      kid = 0;
      return;
    end
    kid = unused_kid();
    rekey_key(kid, mode, integrity);
  endtask

  function string kid_label(kid_t kid);
    string label;
    if (kid == 0) return "bypass";
    label = "xts128";
    if (pool_mode[kid] == CIPH_XTS256) label = "xts256";
    if (kid_integrity.exists(kid) && kid_integrity[kid]) label = {label, "_mac"};
    return label;
  endfunction

  // JOB CONTROL

  function rekey_ptr_t job_end();
    return rekey_ptr_t'(job_base) + rekey_ptr_t'(job_lines);
  endfunction

  function bit job_kid_of(kid_t kid);
    return kid == job_src || kid == job_dst;
  endfunction

  function bit in_job(line_idx_t line);
    return line >= job_base && line < job_end();
  endfunction

  task start_job(kid_t src, kid_t dst, line_idx_t base, int lines);
    bit refused;
    int code;
    env.job.forget();
    fw.ime_rekey_start(src, dst, base, 32'(lines), refused, code);
    if (refused)
      tb_fail($sformatf("ime_rekey_start src %0d dst %0d base %h lines %0d refused with CODE %0d", src, dst, base,
                        lines, code));
    job_src = src;
    job_dst = dst;
    job_base = base;
    job_lines = lines;
  endtask

  task job_command(bit [3:0] command, string what);
    bit refused;
    int code;
    fw.rekey_command(32'(command), refused, code);
    if (refused) tb_fail($sformatf("%s: REKEY_CTRL %b refused with CODE %0d", what, command, code));
  endtask

  task expect_refusal(bit [31:0] command, rekey_code_e code, string what);
    bit refused;
    int seen;
    fw.rekey_command(command, refused, seen);
    if (!refused || seen != int'(code))
      tb_fail($sformatf("%s: REKEY_CTRL %h gave REFUSED %0d CODE %0d, expected CODE %0d (%s)", what, command, refused,
                        seen, code, code.name()));
  endtask

  task expect_state(rekey_state_e want, bit stopping, string what);
    bit [31:0] status;
    fw.read_ok(REG_REKEY_STATUS, status);
    if (status[1:0] != want || status[REKEY_STATUS_STOPPING] != stopping)
      tb_fail($sformatf("%s: REKEY_STATUS %h, expected STATE %s STOPPING %0d", what, status, want.name(), stopping));
  endtask

  task wait_job(rekey_state_e want, bit want_error, int want_holes, rekey_ptr_t want_ptr, string what);
    rekey_state_e state;
    bit error;
    int holes;
    rekey_ptr_t ptr;
    fw.ime_rekey_wait(state, error, holes, ptr);
    if (state != want || error != want_error || holes != want_holes || ptr != want_ptr)
      tb_fail($sformatf("%s: ime_rekey_wait gave %s ERROR %0d HOLES %0d PTR %h, expected %s %0d %0d %h", what,
                        state.name(), error, holes, ptr, want.name(), want_error, want_holes, want_ptr));
    if (env.job.in_flight != 0)
      tb_fail($sformatf("%s: REKEY_STATUS reads %s with %0d job lines in flight", what, state.name(),
                        env.job.in_flight));
  endtask

  // STOPPED with PTR at the line after the last one admitted
  task wait_stopped(bit want_error, int want_holes, string what);
    rekey_state_e state;
    bit error;
    int holes;
    rekey_ptr_t ptr;
    fw.ime_rekey_wait(state, error, holes, ptr);
    if (state != REKEY_STOPPED || error != want_error || holes != want_holes || ptr != env.job.next_line(job_base))
      tb_fail($sformatf("%s: ime_rekey_wait gave %s ERROR %0d HOLES %0d PTR %h, expected STOPPED %0d %0d %h", what,
                        state.name(), error, holes, ptr, want_error, want_holes, env.job.next_line(job_base)));
    if (env.job.in_flight != 0)
      tb_fail($sformatf("%s: REKEY_STATUS reads STOPPED with %0d job lines in flight", what, env.job.in_flight));
  endtask

  task wait_job_done(string what);
    wait_job(REKEY_DONE, 0, 0, job_end(), what);
  endtask

  task release_job(string what);
    job_command(REKEY_CMD_RELEASE, what);
    expect_state(REKEY_IDLE, 0, what);
  endtask

  task expect_written(longint lines, string what);
    bit [31:0] value;
    fw.read_ok(REG_REKEY_WRITTEN, value);
    if (value != 32'(lines)) tb_fail($sformatf("%s: REKEY_WRITTEN %0d, expected %0d", what, value, lines));
  endtask

  task expect_fail_line(bit valid, line_idx_t line, string what);
    bit [31:0] low;
    bit [31:0] high;
    line_idx_t want;
    want = valid ? line : '0;
    fw.read_ok(REG_REKEY_FAIL_LO, low);
    fw.read_ok(REG_REKEY_FAIL_HI, high);
    if ({high[1:0], low} != want || high[31:2] != 0)
      tb_fail($sformatf("%s: REKEY_FAIL %h_%h, expected %h", what, high, low, want));
  endtask

  // Every entry of the hole list over APB, and the entries past HOLES reading 0
  task check_holes(line_idx_t expected[$], string what);
    bit [31:0] status;
    bit [31:0] low;
    bit [31:0] high;
    fw.read_ok(REG_REKEY_STATUS, status);
    if (status[REKEY_STATUS_HOLES+:5] != expected.size())
      tb_fail($sformatf("%s: REKEY_STATUS %h shows %0d holes, expected %0d", what, status,
                        status[REKEY_STATUS_HOLES+:5], expected.size()));
    for (int i = 0; i < REKEY_HOLES; i++) begin
      fw.write_ok(REG_REKEY_HOLE_IDX, i);
      fw.read_ok(REG_REKEY_HOLE_LO, low);
      fw.read_ok(REG_REKEY_HOLE_HI, high);
      if (i < expected.size()) begin
        if (!high[REKEY_HOLE_VALID] || high[30:2] != 0 || {high[1:0], low} != expected[i])
          tb_fail($sformatf("%s: hole %0d reads %h_%h, expected line %h", what, i, high, low, expected[i]));
      end else if (high != 0 || low != 0) begin
        tb_fail($sformatf("%s: hole %0d of %0d reads %h_%h, expected 0", what, i, expected.size(), high, low));
      end
    end
  endtask

  // Lines of the job that ended without a write, in the order the job unit saw them
  function void failed_lines(ref line_idx_t lines[$]);
    lines.delete();
    foreach (env.job.failures[i]) lines.push_back(env.job.failures[i].line);
  endfunction

  // The re-key registers against the model at a quiet point
  task compare_rekey_registers(string what);
    for (int offset = REG_REKEY_SRC; offset <= REG_REKEY_WRITTEN; offset += 4) begin
      bit [31:0] value;
      bit [31:0] known;
      int expected;
      fw.read_ok(offset[APB_ADDR_W-1:0], value);
      known = count_expect(offset, expected);
      if ((value & known) != (32'(expected) & known))
        tb_fail($sformatf("%s: re-key register %h reads %h, the model expects %h (bits %h known)", what, offset, value,
                          expected, known));
    end
  endtask

  task expect_rekey_value(logic [APB_ADDR_W-1:0] addr, bit [31:0] expected, string what);
    bit [31:0] value;
    fw.read_ok(addr, value);
    if (value != expected)
      tb_fail($sformatf("%s: re-key register %h reads %h, expected %h", what, addr, value, expected));
  endtask

  task expect_job_irq(string what);
    bit [31:0] value;
    fw.read_ok(REG_IRQ_STATUS, value);
    if (!value[IRQ_REKEY]) tb_fail($sformatf("%s: IRQ_STATUS %h without REKEY", what, value));
    fw.write_ok(REG_IRQ_STATUS, 32'(1) << IRQ_REKEY);
    fw.read_ok(REG_IRQ_STATUS, value);
    if (value[IRQ_REKEY]) tb_fail($sformatf("%s: IRQ_STATUS %h, REKEY not cleared", what, value));
  endtask

  // One entry of a job line, with the line's address, port 0 and direction write. The key ID is the side whose
  // word or transfer failed.
  task pop_expect_job(line_idx_t line, err_cause_e cause, kid_t kid, string what);
    ime_err_record expected;
    ime_err_record seen;
    expected = new(addr_of(line), kid, 0, 1, cause, 1);
    fw.ime_err_pop(seen);
    if (!expected.agrees_with(seen))
      tb_fail($sformatf("%s: ime_err_pop expected %s seen %s", what, expected.describe(),
                        seen.valid ? seen.describe() : "an empty log"));
  endtask

  // Pops count job entries in any order, each of a different one of the lines
  task pop_job_entries(line_idx_t lines[$], err_cause_e cause, kid_t kid, int count, string what);
    bit popped[line_idx_t];
    for (int n = 0; n < count; n++) begin
      ime_err_record seen;
      bit found;
      fw.ime_err_pop(seen);
      found = 0;
      foreach (lines[i]) begin
        ime_err_record expected;
        expected = new(addr_of(lines[i]), kid, 0, 1, cause, 1);
        if (expected.agrees_with(seen) && !popped.exists(lines[i])) begin
          popped[lines[i]] = 1;
          found = 1;
          break;
        end
      end
      if (!found)
        tb_fail($sformatf("%s: entry %0d popped is %s, expected a job entry with cause %s of one of %0d lines", what,
                          n, seen.valid ? seen.describe() : "an empty log", cause.name(), lines.size()));
    end
  endtask

  task expect_log_count(int entries, int lost, string what);
    bit [31:0] value;
    fw.read_ok(REG_ERR_STATUS, value);
    if (value[4:0] != entries || value[ERR_STATUS_OVERFLOW+:8] != lost)
      tb_fail($sformatf("%s: ERR_STATUS %h, expected %0d entries and %0d lost", what, value, entries, lost));
  endtask

  // DATA CHECKS

  function bit has_line(line_idx_t lines[$], line_idx_t line);
    foreach (lines[i]) if (lines[i] == line) return 1;
    return 0;
  endfunction

  function bit has_line_data(line_data_t values[$], line_data_t value);
    foreach (values[i]) if (values[i] == value) return 1;
    return 0;
  endfunction

  // Reads under SRC on one port and under DST on the other must agree, since both are served by the key the
  // line holds.
  task check_remap_pairs(line_idx_t first, int count, ref line_data_t seen[$], input string what);
    ime_req src_reads[$];
    ime_req dst_reads[$];
    seen.delete();
    for (int i = 0; i < count; i++) begin
      src_reads.push_back(up[i%2].read(addr_of(first + i), 0, job_src));
      dst_reads.push_back(up[(i+1)%2].read(addr_of(first + i), 0, job_dst));
    end
    wait_all(src_reads);
    wait_all(dst_reads);
    foreach (src_reads[i]) begin
      expect_resp(src_reads[i], AXI_RESP_OKAY);
      expect_resp(dst_reads[i], AXI_RESP_OKAY);
      if (src_reads[i].r_data[0] != dst_reads[i].r_data[0])
        tb_fail($sformatf("%s: line %h reads %s under SRC %0d and %s under DST %0d", what, first + i,
                          line_text(src_reads[i].r_data[0]), job_src, line_text(dst_reads[i].r_data[0]), job_dst));
      seen.push_back(src_reads[i].r_data[0]);
    end
  endtask

  // Lines at or above count lines from first, read under kid, must not give the plaintext
  task expect_not_plain(line_idx_t first, line_data_t plain[$], kid_t kid, string what);
    ime_req reads[$];
    foreach (plain[i]) reads.push_back(up[i%2].read(addr_of(first + i), 0, kid));
    wait_all(reads);
    foreach (reads[i]) begin
      if (reads[i].r_resp[0] == AXI_RESP_OKAY && reads[i].r_data[0] == plain[i])
        tb_fail($sformatf("%s: %s returned the plaintext", what, reads[i].describe()));
    end
  endtask

  task wait_fetch(line_idx_t line, output ime_ds_job fetch, input string what);
    longint start;
    start = cycle;
    fetch = ds.waiting_fetch(line);
    while (fetch == null) begin
      if (cycle - start > 20000) tb_fail($sformatf("%s: the job's fetch of line %h never reached the controller", what,
                                                   line));
      @(posedge env.ctrl.clk);
      fetch = ds.waiting_fetch(line);
    end
  endtask

  task wait_in_flight(int count, string what);
    longint start;
    start = cycle;
    while (env.job.in_flight < count || ds.fetches_waiting() < count) begin
      if (cycle - start > 20000)
        tb_fail($sformatf("%s: %0d job lines in flight and %0d fetches at the controller, %0d expected", what,
                          env.job.in_flight, ds.fetches_waiting(), count));
      @(posedge env.ctrl.clk);
    end
  endtask

  // Merge fetches held at the controller, each made to fail
  function void fail_held_fetches(int count, ref line_idx_t lines[$]);
    ime_ds_job held[$];
    lines.delete();
    foreach (ds.read_jobs[i]) if (ds.is_merge(ds.read_jobs[i].id)) held.push_back(ds.read_jobs[i]);
    held.shuffle();
    for (int i = 0; i < count && i < held.size(); i++) begin
      held[i].error = 1;
      lines.push_back(line_of(held[i].addr));
    end
  endfunction

  // BASIC

  task rekey_basic();
    kid_t src;
    kid_t dst;
    kid_t third;
    line_idx_t base;
    line_idx_t no_holes[$];
    line_data_t plain[$];
    line_data_t region[$];
    line_data_t below[$];
    line_data_t above[$];
    line_data_t seen[$];
    bit [31:0] counted[6];
    bit [31:0] value;
    longint ds_writes;
    int lines;
    start();
    fw.read_ok(REG_VERSION, value);
    if (value != VERSION_1_4) tb_fail($sformatf("VERSION reads %h, expected %h", value, VERSION_1_4));
    fw.read_ok(REG_REKEY_SHARE, value);
    if (value != REKEY_SHARE_RESET) tb_fail($sformatf("REKEY_SHARE reads %h after reset, expected %h", value,
                                                      REKEY_SHARE_RESET));
    expect_state(REKEY_IDLE, 0, "after reset");
    fw.write_ok(REG_IRQ_ENABLE, 32'(1) << IRQ_REKEY);

    job_kid(CIPH_XTS128, 0, src);
    job_kid(CIPH_XTS256, chance(50), dst);
    lines = 64 + $urandom_range(32);
    base = page_lines(lines + 32) + 8;
    write_batch(base - 4, lines + 8, src, plain);
    for (int i = 0; i < lines; i++) region.push_back(plain[4+i]);
    for (int i = 0; i < 4; i++) begin
      below.push_back(plain[i]);
      above.push_back(plain[lines+4+i]);
    end
    for (int i = 1; i <= 4; i++) begin
      ds.forbidden_writes[base - i] = 1;
      ds.forbidden_writes[base + lines + i - 1] = 1;
    end
    for (int c = 0; c < 3; c++) begin
      fw.read_ok(REG_PORT0_RD_LINES + 4 * c, counted[c]);
      fw.read_ok(REG_PORT1_RD_LINES + 4 * c, counted[3+c]);
    end

    // SRC to DST, host idle
    ds_writes = sb.ds_writes;
    start_job(src, dst, base, lines);
    wait_job_done("XTS-128 to XTS-256");
    expect_written(lines, "DONE");
    expect_fail_line(0, 0, "DONE");
    check_holes(no_holes, "DONE");
    if (env.apb.vif.irq !== 1'b1) tb_fail("o_irq low with IRQ_STATUS.REKEY enabled at DONE");
    expect_job_irq("DONE");
    if (sb.ds_writes - ds_writes != lines)
      tb_fail($sformatf("%0d controller writes for a job of %0d lines", sb.ds_writes - ds_writes, lines));
    if (env.job.admissions.size() != lines || env.job.written != lines)
      tb_fail($sformatf("%0d job lines admitted and %0d written for %0d lines", env.job.admissions.size(),
                        env.job.written, lines));
    foreach (env.job.admissions[i]) begin
      if (env.job.admissions[i].line != base + i)
        tb_fail($sformatf("job line %0d admitted line %h, expected %h", i, env.job.admissions[i].line, base + i));
    end
    for (int c = 0; c < 3; c++) begin
      fw.read_ok(REG_PORT0_RD_LINES + 4 * c, value);
      if (value != counted[c]) tb_fail($sformatf("port 0 counter %0d went from %0d to %0d with the host idle", c,
                                                counted[c], value));
      fw.read_ok(REG_PORT1_RD_LINES + 4 * c, value);
      if (value != counted[3+c]) tb_fail($sformatf("port 1 counter %0d went from %0d to %0d with the host idle", c,
                                                  counted[3+c], value));
    end
    compare_rekey_registers("DONE");

    // both key IDs read the new ciphertext as the plaintext until RELEASE
    check_remap_pairs(base, lines, seen, "DONE");
    check_batch(base, region, dst);
    check_batch(base - 4, below, src);
    check_batch(base + lines, above, src);
    release_job("after DONE");
    check_batch(base, region, dst);
    expect_not_plain(base, region, src, "SRC after RELEASE");
    check_holes(no_holes, "IDLE");

    // decrypt in place, then encrypt the plaintext in place
    start_job(dst, 0, base, lines);
    wait_job_done("to bypass");
    expect_job_irq("decrypt in place");
    release_job("decrypt in place");
    foreach (region[i]) begin
      if (env.ds.dram.read(base + i) != region[i])
        tb_fail($sformatf("line %h holds %s after a job to key ID 0, expected the plaintext %s", base + i,
                          line_text(env.ds.dram.read(base + i)), line_text(region[i])));
    end
    check_batch(base, region, 0);
    job_kid(CIPH_XTS256, 1, third);
    start_job(0, third, base, lines);
    wait_job_done("from bypass");
    release_job("encrypt in place");
    foreach (region[i]) begin
      if (env.ds.dram.read(base + i) == region[i])
        tb_fail($sformatf("line %h still holds its plaintext after a job from key ID 0", base + i));
    end
    check_batch(base, region, third);
    ds.forbidden_writes.delete();
    compare_rekey_registers("the end");
  endtask

  // HOST TRAFFIC DURING A JOB

  bit live_stop;
  int live_running;
  kid_t live_others[$];  // key IDs the job does not hold
  int live_count[string];  // operations sent, by kind

  function void live_note(string kind);
    if (!live_count.exists(kind)) live_count[kind] = 0;
    live_count[kind]++;
  endfunction

  // Another key ID writes a region line only well ahead of the job, so that the job still re-encrypts it and
  // the region ends under DST.
  function bit other_may_write(line_idx_t first, int count);
    line_idx_t next;
    next = env.job.next_line(job_base);
    for (int i = 0; i < count; i++) begin
      if (in_job(first + i) && first + i < next + LIVE_MARGIN) return 0;
    end
    return 1;
  endfunction

  function line_idx_t live_line(line_idx_t low, line_idx_t high);
    line_idx_t line;
    int choice;
    choice = $urandom_range(99);
    if (choice < 25) line = env.job.next_line(job_base) + $urandom_range(12) - 6;
    else if (choice < 35) line = job_base + $urandom_range(5) - 3;
    else if (choice < 45) line = job_end() + $urandom_range(5) - 3;
    else if (choice < 80) line = job_base + $urandom_range(job_lines - 1);
    else if (chance(50)) line = job_base - 1 - $urandom_range(6);
    else line = job_end() + $urandom_range(6);
    if (line < low) line = low;
    if (line >= high) line = high - 1;
    return line;
  endfunction

  function ime_req full_burst(int port, line_idx_t first, int len, kid_t kid, bit write);
    line_data_t beats[$];
    line_mask_t masks[$];
    if (!write) return up[port].read(addr_of(first), len, kid);
    for (int b = 0; b <= len; b++) begin
      beats.push_back(random_line());
      masks.push_back('1);
    end
    return up[port].write(addr_of(first), len, kid, beats, masks);
  endfunction

  // Beats of mixed strobes over whole lines, so the lines are written, merged or left alone
  function ime_req partial_burst(line_idx_t first, int len, kid_t kid);
    line_data_t beats[$];
    line_mask_t masks[$];
    for (int b = 0; b <= len; b++) begin
      beats.push_back(random_line());
      masks.push_back(chance(70) ? partial_mask() : chance(50) ? '1 : '0);
    end
    return up[PORT_IO].write(addr_of(first), len, kid, beats, masks);
  endfunction

  // One operation of SRC, DST or another key ID, within [low, high)
  task live_op(line_idx_t low, line_idx_t high);
    int port;
    int choice;
    kid_t kid;
    line_idx_t line;
    bit other;
    port = $urandom_range(1);
    choice = $urandom_range(99);
    kid = (choice < 35) ? job_src : (choice < 70) ? job_dst : live_others[$urandom_range(live_others.size() - 1)];
    other = !job_kid_of(kid);
    line = live_line(low, high);
    wait_room(port, 8);
    if (port == PORT_COH) begin
      if (chance(50) || (other && !other_may_write(line, 1))) begin
        void'(up[PORT_COH].read(addr_of(line), 0, kid));
        live_note("coherent read");
      end else begin
        void'(up[PORT_COH].write_line(addr_of(line), kid, random_line()));
        live_note("coherent write");
      end
      return;
    end

    case ($urandom_range(4))
      0: begin
        // four lines across BASE or across the end
        line = (chance(50) ? job_base : job_end()) - 2;
        if (other && !other_may_write(line, 4)) choice = 0;
        else choice = $urandom_range(2);
        case (choice)
          0: void'(up[PORT_IO].read(addr_of(line), 3, kid));
          1: void'(full_burst(PORT_IO, line, 3, kid, 1));
          default: void'(partial_burst(line, 3, kid));
        endcase
        if (line == job_base - 2) live_note("I/O burst across BASE");
        else live_note("I/O burst across the end");
      end
      1: begin
        if (line[5:0] > 57) line = line - 8;
        if (other && !other_may_write(line, 6)) void'(up[PORT_IO].read(addr_of(line), 0, kid));
        else void'(io_mixed_request(line, 1, kid, 40));
        live_note("I/O narrow");
      end
      2: begin
        int len;
        len = $urandom_range(3);
        if (int'(line[5:0]) + len > 63) len = 63 - int'(line[5:0]);
        void'(full_burst(PORT_IO, line, len, kid, chance(50) && (!other || other_may_write(line, len + 1))));
        live_note("I/O full lines");
      end
      default: begin
        if (other && !other_may_write(line, 1)) void'(up[PORT_IO].read(addr_of(line), 0, kid));
        else void'(merge_write(line, kid, random_line(), partial_mask()));
        live_note("I/O partial write");
      end
    endcase
  endtask

  task live_traffic(line_idx_t low, line_idx_t high);
    live_running++;
    while (!live_stop) begin
      live_op(low, high);
      if (chance(30)) @(posedge env.ctrl.clk);
    end
    live_running--;
  endtask

  task stop_live();
    live_stop = 1;
    while (live_running != 0) @(posedge env.ctrl.clk);
    env.wait_idle();
    live_stop = 0;
  endtask

  task rekey_live();
    cipher_e modes[3];
    cipher_e src_mode;
    cipher_e dst_mode;
    kid_t src;
    kid_t dst;
    kid_t other;
    line_idx_t page;
    line_idx_t base;
    line_idx_t no_holes[$];
    line_data_t seen[$];
    line_data_t plain[$];
    ime_req reads[$];
    ime_req outside[$];
    int lines;
    int total;
    start();
    modes = '{CIPH_BYPASS, CIPH_XTS128, CIPH_XTS256};
    src_mode = chance(15) ? CIPH_BYPASS : modes[$urandom_range(2, 1)];
    dst_mode = (src_mode != CIPH_BYPASS && chance(15)) ? CIPH_BYPASS : modes[$urandom_range(2, 1)];
    job_kid(src_mode, 0, src);
    job_kid(dst_mode, 0, dst);
    job_kid(CIPH_XTS128, 0, other);
    live_others.push_back(other);
    job_kid(CIPH_XTS256, 0, other);
    live_others.push_back(other);
    if (src != 0 && dst != 0) live_others.push_back(0);

    // the region starts and ends inside a 4 KB page, so bursts can cross both edges
    lines = 64 * $urandom_range(7, 5) + $urandom_range(50, 2);
    page = page_lines(lines + 32);
    base = page + 5;
    write_batch(base - 8, lines + 16, src, plain);
    fw.ime_rekey_share($urandom_range(4, 1), CAP_WINDOW, $urandom_range(RMW_TAGS, 2));
    tb_info($sformatf("job %s kid %0d to %s kid %0d over %0d lines from %h", kid_label(src), src, kid_label(dst), dst,
                      lines, base));

    start_job(src, dst, base, lines);
    fork
      live_traffic(base - 8, base + lines + 8);
      live_traffic(base - 8, base + lines + 8);
    join_none
    wait_job_done("with traffic on both ports");
    stop_live();
    total = 0;
    foreach (live_count[kind]) begin
      tb_info($sformatf("%0d %s operations during the job", live_count[kind], kind));
      total += live_count[kind];
    end
    $display("FIGURE rekey_live_host_operations %0d", total);
    if (live_count.size() < 7) tb_fail($sformatf("only %0d kinds of host operation ran during the job",
                                                 live_count.size()));
    expect_written(lines, "DONE");
    check_holes(no_holes, "DONE");
    compare_rekey_registers("DONE");

    // the region under either key ID, then under DST alone once released, and the lines around it unchanged
    check_remap_pairs(base, lines, seen, "DONE");
    for (int i = 0; i < 8; i++) begin
      outside.push_back(up[i%2].read(addr_of(base - 8 + i), 0, src));
      outside.push_back(up[i%2].read(addr_of(base + lines + i), 0, src));
    end
    wait_all(outside);
    release_job("after DONE");
    for (int i = 0; i < lines; i++) reads.push_back(up[i%2].read(addr_of(base + i), 0, dst));
    foreach (outside[i]) reads.push_back(up[(i+1)%2].read(outside[i].addr, 0, src));
    wait_all(reads);
    for (int i = 0; i < lines; i++) expect_data(reads[i], 0, seen[i]);
    foreach (outside[i]) begin
      expect_resp(outside[i], AXI_RESP_OKAY);
      expect_data(reads[lines+i], 0, outside[i].r_data[0]);
    end
  endtask

  // MODE PAIRS

  bit modes_writing;
  bit modes_started;  // DST may write the region only once the START has been taken
  int modes_running;
  int modes_sent;
  kid_t modes_kids[2];  // an XTS-128 and an XTS-256 key ID outside the job
  line_idx_t modes_first;
  line_data_t modes_outside[$];
  line_data_t modes_region[$];

  // Writes of both modes outside the region, and of SRC and DST inside it, each waited for, so every
  // line's plaintext stays known. Each port keeps to its own lines.
  task modes_writes(int port);
    modes_running++;
    for (int n = 0; modes_writing; n++) begin
      ime_req req;
      int i;
      if (n % 3 == 2) begin
        i = 2 * $urandom_range(modes_region.size() / 2 - 1) + port;
        modes_region[i] = random_line();
        req = up[port].write_line(addr_of(job_base + i), (modes_started && chance(50)) ? job_dst : job_src,
                                  modes_region[i]);
      end else begin
        i = 4 * $urandom_range(modes_outside.size() / 4 - 1) + 2 * port + $urandom_range(1);
        modes_outside[i] = random_line();
        req = up[port].write_line(addr_of(modes_first + i), modes_kids[i%2], modes_outside[i]);
      end
      env.wait_req(req);
      expect_resp(req, AXI_RESP_OKAY);
      modes_sent++;
    end
    modes_running--;
  endtask

  task rekey_modes();
    cipher_e modes[3];
    ime_req reads[$];
    int jobs;
    start();
    modes = '{CIPH_BYPASS, CIPH_XTS128, CIPH_XTS256};
    job_kid(CIPH_XTS128, 0, modes_kids[0]);
    job_kid(CIPH_XTS256, 0, modes_kids[1]);
    modes_first = fresh_lines(32);
    for (int i = 0; i < 32; i++) begin
      ime_req req;
      modes_outside.push_back(random_line());
      write_and_wait(i % 2, modes_first + i, modes_kids[i%2], modes_outside[i], req);
    end
    fw.ime_rekey_share(1, CAP_WINDOW, RMW_TAGS);

    foreach (modes[s]) begin
      foreach (modes[d]) begin
        if (modes[s] == CIPH_BYPASS && modes[d] == CIPH_BYPASS) continue;
        for (int src_mac = 0; src_mac <= int'(modes[s] != CIPH_BYPASS); src_mac++) begin
          for (int dst_mac = 0; dst_mac <= int'(modes[d] != CIPH_BYPASS); dst_mac++) begin
            kid_t src;
            kid_t dst;
            line_idx_t base;
            string name;
            int lines;
            int sent;
            job_kid(modes[s], src_mac[0], src);
            job_kid(modes[d], dst_mac[0], dst);
            name = $sformatf("%s to %s", kid_label(src), kid_label(dst));
            lines = 32 + $urandom_range(16);
            base = fresh_lines(lines);
            write_batch(base, lines, src, modes_region);
            job_src = src;
            job_dst = dst;
            job_base = base;

            // the writes run from before the START to DONE
            sent = modes_sent;
            modes_started = 0;
            modes_writing = 1;
            fork
              modes_writes(0);
              modes_writes(1);
            join_none
            env.wait_cycles($urandom_range(40, 5));
            start_job(src, dst, base, lines);
            modes_started = 1;
            wait_job_done(name);
            modes_writing = 0;
            while (modes_running != 0) @(posedge env.ctrl.clk);
            check_batch(base, modes_region, src);
            check_batch(base, modes_region, dst);
            release_job(name);
            check_batch(base, modes_region, dst);
            tb_info($sformatf("%s: %0d lines, %0d host writes", name, lines, modes_sent - sent));
            jobs++;
          end
        end
      end
    end
    foreach (modes_outside[i]) reads.push_back(up[i%2].read(addr_of(modes_first + i), 0, modes_kids[i%2]));
    wait_all(reads);
    foreach (reads[i]) expect_data(reads[i], 0, modes_outside[i]);
    $display("FIGURE rekey_modes_jobs %0d", jobs);
    if (jobs != 24) tb_fail($sformatf("%0d mode and integrity pairs ran, expected 24", jobs));
  endtask

  // FAILED JOB LINES

  // The job line of hole fails by cause while reads and writes of the line on both ports wait behind it.
  task fetch_fail_case(err_cause_e cause);
    kid_t src;
    kid_t dst;
    line_idx_t base;
    line_idx_t hole;
    line_idx_t stop_ptr;
    line_idx_t holes[$];
    line_data_t plain[$];
    line_data_t write_data;
    line_data_t merge_data;
    line_mask_t merge_mask;
    line_data_t allowed[$];
    line_data_t final_value;
    ime_ds_job fetch;
    ime_req behind[$];
    ime_req reads[$];
    ime_req req;
    longint since;
    longint failed_at;
    string name;
    int lines;
    bit refused;
    int code;
    name = cause.name();
    job_kid(chance(50) ? CIPH_XTS128 : CIPH_XTS256, cause == ERR_MAC || chance(30), src);
    job_kid(chance(50) ? CIPH_XTS128 : CIPH_XTS256, chance(30), dst);
    lines = 64;
    base = fresh_lines(lines);
    hole = base + $urandom_range(20, 6);
    write_batch(base, lines, src, plain);
    fw.ime_rekey_share(1, CAP_WINDOW, cause == ERR_KEY_UE ? 1 : 8);

    // the fetch of the hole is held at the controller
    ds.hold_fetch_lines[hole] = 1;
    start_job(src, dst, base, lines);
    wait_fetch(hole, fetch, name);
    case (cause)
      ERR_RMW_FETCH: fetch.error = 1;
      ERR_MAC: ds.tamper_ids[fetch.id] = 1;
      default: double_flip(BANK_WK1, dst);
    endcase

    // host operations on the line wait at admission behind the job line
    ds.events.delete();
    ds.log_events = 1;
    since = cycle;
    write_data = random_line();
    merge_data = random_line();
    merge_mask = partial_mask();
    behind.push_back(up[PORT_COH].read(addr_of(hole), 0, src));
    behind.push_back(up[PORT_IO].read(addr_of(hole), 0, dst));
    behind.push_back(up[PORT_COH].write_line(addr_of(hole), dst, write_data));
    behind.push_back(merge_write(hole, src, merge_data, merge_mask));
    wait_handshakes(behind);
    env.wait_cycles(300);
    foreach (behind[i]) begin
      if (behind[i].done)
        tb_fail($sformatf("%s: %s ended while the job line of its line was in flight", name, behind[i].describe()));
    end
    if (ds.first_event("AR", DS_KIND_READ, hole, since) >= 0 || ds.first_event("AR", DS_KIND_RMW, hole, since) >= 0 ||
        ds.first_event("AW", DS_KIND_WRITE, hole, since) >= 0 || ds.first_event("AW", DS_KIND_RMW, hole, since) >= 0)
      tb_fail($sformatf("%s: a host operation on line %h reached the controller while the job line was in flight",
                        name, hole));
    if (!env.job.in_flight_line(hole)) tb_fail($sformatf("%s: the job line of %h is not in flight", name, hole));
    ds.hold_fetch_lines.delete(hole);
    wait_all(behind);
    foreach (behind[i]) expect_resp(behind[i], AXI_RESP_OKAY);

    // the job line ended first, without a write
    failed_lines(holes);
    if (holes.size() == 0 || holes[0] != hole)
      tb_fail($sformatf("%s: the first failed job line is %s, expected %h", name,
                        holes.size() ? $sformatf("%h", holes[0]) : "none", hole));
    failed_at = env.job.failures[0].cycle;
    foreach (ds.events[i]) begin
      if (line_of(ds.events[i].addr) == hole && ds.events[i].id != fetch.id && ds.events[i].cycle >= since &&
          ds.events[i].cycle <= failed_at)
        tb_fail($sformatf("%s: controller %s of line %h at cycle %0d, before its job line ended at %0d", name,
                          ds.events[i].channel, hole, ds.events[i].cycle, failed_at));
    end
    ds.log_events = 0;
    ds.events.delete();

    // what the host saw: the old plaintext or either write
    allowed = '{plain[hole-base], merged(plain[hole-base], merge_data, merge_mask), write_data,
                merged(write_data, merge_data, merge_mask)};
    foreach (behind[i]) begin
      if (behind[i].write) continue;
      if (!has_line_data(allowed, behind[i].r_data[0]))
        tb_fail($sformatf("%s: %s returned %s, neither the old line nor one of the writes", name,
                          behind[i].describe(), line_text(behind[i].r_data[0])));
    end

    wait_stopped(1, 1, {name, " stop"});
    stop_ptr = env.job.next_line(base);
    tb_info($sformatf("%s: job line %h failed at cycle %0d with 4 host operations behind it, STOPPED at PTR %h", name,
                      hole, failed_at, stop_ptr));
    check_holes(holes, name);
    expect_fail_line(1, hole, name);
    expect_written(env.job.written, name);
    pop_expect_job(hole, cause, cause == ERR_KEY_UE ? dst : src, name);
    expect_job_irq(name);

    // the hole stays on SRC, so both key IDs read the same line
    req = up[PORT_IO].read(addr_of(hole), 0, src);
    env.wait_req(req);
    final_value = req.r_data[0];
    if (final_value != write_data && final_value != merged(write_data, merge_data, merge_mask))
      tb_fail($sformatf("%s: line %h reads %s after both writes", name, hole, line_text(final_value)));
    read_and_wait(PORT_COH, hole, dst, req);
    expect_data(req, 0, final_value);
    plain[hole-base] = final_value;

    job_command(REKEY_CMD_RESUME, {name, " RESUME"});
    if (cause != ERR_KEY_UE) begin
      wait_job(REKEY_DONE, 1, 1, base + lines, {name, " after RESUME"});
      check_holes(holes, {name, " after RESUME"});
      expect_written(lines - 1, name);
      release_job(name);
      read_and_wait(PORT_IO, hole, src, req);
      expect_data(req, 0, final_value);
      for (int i = 0; i < lines; i++) reads.push_back(up[i%2].read(addr_of(base + i), 0, base + i == hole ? src : dst));
      wait_all(reads);
      foreach (reads[i]) expect_data(reads[i], 0, plain[i]);
      return;
    end

    // the bad word is still there, so the next line fails as well, and DST is programmed again after RELEASE
    wait_job(REKEY_STOPPED, 1, 2, stop_ptr + 1, {name, " after RESUME"});
    holes.push_back(stop_ptr);
    check_holes(holes, {name, " after RESUME"});
    pop_expect_job(stop_ptr, cause, dst, {name, " after RESUME"});
    expect_job_irq({name, " after RESUME"});
    release_job(name);
    rekey_key_again(dst);
    start_job(src, dst, stop_ptr, int'(base + lines - stop_ptr));
    wait_job_done({name, " rest of the region"});
    release_job(name);
    start_job(src, dst, hole, 1);
    wait_job_done({name, " hole"});
    release_job(name);
    check_batch(base, plain, dst);
  endtask

  // A controller error on the job's write makes a hole with KID DST in its entry and stops the job. The
  // controller keeps the old line, so the hole still holds SRC's ciphertext. With host set, both ports then
  // read and write the hole under either key ID, and it must stay on SRC.
  task write_fail_case(bit host);
    kid_t src;
    kid_t dst;
    line_idx_t base;
    line_idx_t line;
    line_idx_t holes[$];
    line_data_t plain[$];
    line_data_t data;
    ime_job_event ended;
    ime_req reqs[$];
    ime_req req;
    int lines;
    job_kid(chance(50) ? CIPH_XTS128 : CIPH_XTS256, chance(30), src);
    job_kid(chance(50) ? CIPH_XTS128 : CIPH_XTS256, chance(30), dst);
    lines = 64;
    base = fresh_lines(lines);
    line = base + $urandom_range(20, 6);
    write_batch(base, lines, src, plain);
    fw.ime_rekey_share(1, CAP_WINDOW, 8);
    ds.write_error_lines[line] = 1;
    start_job(src, dst, base, lines);
    while (ended == null) begin
      @(posedge env.ctrl.clk);
      foreach (env.job.ends[i]) if (env.job.ends[i].line == line) ended = env.job.ends[i];
    end
    ds.write_error_lines.delete(line);

    // stopped with a hole
    wait_stopped(1, 1, "DS_WR");
    tb_info($sformatf("DS_WR: job write of line %h failed at cycle %0d, STOPPED at PTR %h", line, ended.cycle,
                      env.job.next_line(base)));
    failed_lines(holes);
    if (holes.size() != 1 || holes[0] != line)
      tb_fail($sformatf("DS_WR: %0d failed job lines, expected line %h alone", holes.size(), line));
    holes = '{line};
    check_holes(holes, "DS_WR");
    expect_fail_line(1, line, "DS_WR");
    expect_written(env.job.written, "DS_WR");
    pop_expect_job(line, ERR_DS_WR, dst, "DS_WR");
    expect_job_irq("DS_WR");
    read_and_wait(PORT_IO, line, dst, req);
    expect_data(req, 0, plain[line-base]);

    // host lines on the hole go to SRC
    if (host) begin
      data = random_line();
      reqs.push_back(up[PORT_COH].write_line(addr_of(line), dst, data));
      wait_all(reqs);
      expect_resp(reqs[0], AXI_RESP_OKAY);
      plain[line-base] = data;
      read_and_wait(PORT_IO, line, src, req);
      expect_data(req, 0, data);
      read_and_wait(PORT_COH, line, dst, req);
      expect_data(req, 0, data);
    end

    // RESUME runs to DONE and keeps the hole
    job_command(REKEY_CMD_RESUME, "DS_WR RESUME");
    wait_job(REKEY_DONE, 1, 1, job_end(), "DS_WR after RESUME");
    check_holes(holes, "DS_WR after RESUME");
    expect_job_irq("DS_WR after RESUME");
    release_job("DS_WR");
    reqs.delete();
    for (int i = 0; i < lines; i++) reqs.push_back(up[i%2].read(addr_of(base + i), 0, base + i == line ? src : dst));
    wait_all(reqs);
    foreach (reqs[i]) expect_data(reqs[i], 0, plain[i]);
  endtask

  task rekey_fetch_fail();
    err_cause_e causes[$];
    start();
    causes = '{ERR_RMW_FETCH, ERR_MAC, ERR_KEY_UE, ERR_DS_WR};
    causes.shuffle();
    foreach (causes[i]) begin
      if (causes[i] == ERR_DS_WR) write_fail_case(0);
      else fetch_fail_case(causes[i]);
    end
  endtask

  // Job fetches held until the job has room for no more, then count of them failed by the controller. Returns
  // the lines failed.
  task fail_together(int in_flight, int count, ref line_idx_t failed[$], input string what);
    int admitted;
    wait_in_flight(in_flight, what);
    admitted = env.job.admissions.size();
    env.wait_cycles(200);
    if (env.job.admissions.size() != admitted || env.job.in_flight != in_flight)
      tb_fail($sformatf("%s: %0d job lines in flight, %0d admitted while %0d were held, expected %0d in flight", what,
                        env.job.in_flight, env.job.admissions.size() - admitted, in_flight, in_flight));
    fail_held_fetches(count, failed);
    ds.hold_fetches = 0;
  endtask

  task rekey_holes_log_full();
    kid_t src;
    kid_t dst;
    kid_t bad;
    line_idx_t base;
    line_idx_t failed[$];
    line_idx_t all_failed[$];
    line_idx_t holes[$];
    line_idx_t stop_ptr;
    line_data_t plain[$];
    ime_req host[$];
    ime_req reads[$];
    int rounds[3][2];
    int lost;
    int lines;
    start();
    job_kid(CIPH_XTS128, chance(50), src);
    job_kid(CIPH_XTS256, chance(50), dst);
    bad = unused_kid();
    lines = 256;
    base = fresh_lines(lines);
    write_batch(base, lines, src, plain);
    fw.ime_rekey_share(1, CAP_WINDOW, RMW_TAGS);

    // the log is left two entries short of full
    for (int i = 0; i < ERR_LOG_DEPTH - 2; i++) begin
      ime_req req;
      line_idx_t line;
      line = fresh_lines(1);
      ds.forbid_line(line);
      read_and_wait(i % 2, line, bad, req);
      expect_resp(req, AXI_RESP_SLVERR);
      host.push_back(req);
    end
    expect_log_count(ERR_LOG_DEPTH - 2, 0, "before the job");

    // five fail together with room in the log for two, then six, then the last five entries of the hole list
    rounds = '{'{16, 5}, '{11, 6}, '{5, 5}};
    lost = 0;
    ds.hold_fetches = 1;
    start_job(src, dst, base, lines);
    foreach (rounds[r]) begin
      string what;
      what = $sformatf("round %0d", r);
      fail_together(rounds[r][0], rounds[r][1], failed, what);
      foreach (failed[i]) all_failed.push_back(failed[i]);
      wait_stopped(1, all_failed.size(), what);
      stop_ptr = env.job.next_line(base);

      // holes in the order the job unit saw the failures, and the same lines the controller failed
      failed_lines(holes);
      if (holes.size() != all_failed.size()) tb_fail($sformatf("%s: %0d job lines failed, the controller failed %0d",
                                                                 what, holes.size(), all_failed.size()));
      foreach (all_failed[i]) begin
        if (!has_line(holes, all_failed[i]))
          tb_fail($sformatf("%s: the controller failed the fetch of %h, which is not among the failed lines", what,
                            all_failed[i]));
      end
      check_holes(holes, what);
      expect_fail_line(1, holes[0], what);
      expect_written(env.job.written, what);
      expect_job_irq(what);

      // the first round overflows the log
      if (r == 0) begin
        bit [31:0] value;
        lost = rounds[0][1] - 2;
        expect_log_count(ERR_LOG_DEPTH, lost, what);
        fw.read_ok(REG_IRQ_STATUS, value);
        if (!value[IRQ_ERR_OVF]) tb_fail($sformatf("%s: IRQ_STATUS %h without ERR_OVF", what, value));
        foreach (host[i]) pop_expect_request(host[i], ERR_KID_INVALID);
        pop_job_entries(failed, ERR_RMW_FETCH, src, 2, what);
      end else begin
        expect_log_count(failed.size(), lost, what);
        pop_job_entries(failed, ERR_RMW_FETCH, src, failed.size(), what);
      end
      expect_log_count(0, lost, what);
      if (r < 2) begin
        ds.hold_fetches = 1;
        job_command(REKEY_CMD_RESUME, what);
      end
    end

    // a full hole list refuses RESUME, and RELEASE empties it
    expect_refusal(32'(REKEY_CMD_RESUME), REKEY_HOLES_FULL, "16 holes");
    expect_state(REKEY_STOPPED, 0, "RESUME refused");
    check_holes(holes, "RESUME refused");
    $display("FIGURE rekey_holes %0d", holes.size());
    release_job("16 holes");
    holes.delete();
    check_holes(holes, "after RELEASE");

    // holes and the lines from PTR on kept SRC, the rest is under DST
    for (int i = 0; i < lines; i++) begin
      bit on_src;
      on_src = base + i >= stop_ptr || has_line(all_failed, base + i);
      reads.push_back(up[i%2].read(addr_of(base + i), 0, on_src ? src : dst));
    end
    wait_all(reads);
    foreach (reads[i]) expect_data(reads[i], 0, plain[i]);
    ds.forbidden.delete();
  endtask

  // ALLOW RANGES UNDER THE REMAP

  // One line operation with the outcome the served key ID gives. A failed one is logged with logged, the
  // served key ID, or the requested one when it fails at the handshake.
  task allow_case(int port, bit write, line_idx_t line, kid_t kid, bit ok, kid_t logged, ref line_data_t plain[$],
                  input string what);
    ime_req req;
    line_data_t data;
    if (!ok) ds.forbid_line(line);
    data = random_line();
    if (write) write_and_wait(port, line, kid, data, req);
    else read_and_wait(port, line, kid, req);
    if (ok) begin
      expect_resp(req, AXI_RESP_OKAY);
      if (write) plain[line-job_base] = data;
      else expect_data(req, 0, plain[line-job_base]);
      return;
    end
    expect_resp(req, AXI_RESP_SLVERR);
    if (!write && req.r_data[0] != '0) tb_fail($sformatf("%s: %s failed with data %s", what, req.describe(),
                                                         line_text(req.r_data[0])));
    pop_expect(addr_of(line), logged, port, write, ERR_KID_RANGE);
    ds.forbidden.delete(line);
  endtask

  // Port 0 takes only SRC and port 1 only DST. Lines below PTR are served by DST and the rest by SRC.
  task allow_sides(line_idx_t ptr, int distance, ref line_data_t plain[$], input string what);
    for (int write = 0; write < 2; write++) begin
      allow_case(0, write, ptr - distance, job_src, 0, job_dst, plain, {what, ", SRC on port 0 below PTR"});
      allow_case(0, write, ptr + distance, job_src, 1, 0, plain, {what, ", SRC on port 0 above PTR"});
      allow_case(1, write, ptr - distance - 1, job_dst, 1, 0, plain, {what, ", DST on port 1 below PTR"});
      allow_case(1, write, ptr + distance + 1, job_dst, 0, job_src, plain, {what, ", DST on port 1 above PTR"});
    end
  endtask

  task rekey_allow();
    kid_t src;
    kid_t dst;
    line_idx_t base;
    line_idx_t ptr;
    line_data_t plain[$];
    line_data_t beats[$];
    line_mask_t masks[$];
    ime_err_record expected[$];
    ime_req req;
    int lines;
    int checks;
    start();
    job_kid(chance(50) ? CIPH_XTS128 : CIPH_XTS256, chance(30), src);
    job_kid(chance(50) ? CIPH_XTS128 : CIPH_XTS256, chance(30), dst);
    lines = 128;
    base = page_lines(lines + 32) + 16;
    write_batch(base, lines, src, plain);
    fw.ime_rekey_share(1, CAP_WINDOW, 4);
    start_job(src, dst, base, lines);
    checks = 40 + $urandom_range(16);
    while (env.job.admissions.size() < checks) @(posedge env.ctrl.clk);
    checks = 0;
    job_command(REKEY_CMD_STOP, "STOP");
    wait_stopped(0, 0, "STOP");
    ptr = env.job.next_line(base);
    fw.ime_port_allow(0, src, src);
    fw.ime_port_allow(1, dst, dst);

    // STOPPED, so PTR stays put
    allow_sides(ptr, 1, plain, "next to PTR");
    allow_sides(ptr, 6, plain, "near PTR");
    allow_case(0, 0, ptr, src, 1, 0, plain, "SRC on port 0 at PTR");
    allow_case(1, 0, ptr, dst, 0, src, plain, "DST on port 1 at PTR");
    allow_case(0, 0, ptr - 3, dst, 0, dst, plain, "DST on port 0");
    allow_case(0, 1, ptr + 3, dst, 0, dst, plain, "DST on port 0");
    allow_case(1, 0, ptr - 4, src, 0, src, plain, "SRC on port 1");
    allow_case(1, 1, ptr + 4, src, 0, src, plain, "SRC on port 1");

    // bursts across PTR on port 1 fail line by line
    ds.forbid_line(ptr);
    ds.forbid_line(ptr + 1);
    req = up[PORT_IO].read(addr_of(ptr - 2), 3, dst);
    env.wait_req(req);
    expect_data(req, 0, plain[ptr-2-base]);
    expect_data(req, 1, plain[ptr-1-base]);
    for (int b = 2; b < 4; b++) begin
      if (req.r_resp[b] != AXI_RESP_SLVERR || req.r_data[b] != '0)
        tb_fail($sformatf("%s beat %0d: resp %0d %s, expected SLVERR with zero data", req.describe(), b, req.r_resp[b],
                          line_text(req.r_data[b])));
    end
    expected = '{line_entry(addr_of(ptr), src, 1, 0, ERR_KID_RANGE),
                 line_entry(addr_of(ptr + 1), src, 1, 0, ERR_KID_RANGE)};
    pop_expect_set(expected);
    full_masks(4, beats, masks);
    req = up[PORT_IO].write(addr_of(ptr - 2), 3, dst, beats, masks);
    env.wait_req(req);
    expect_resp(req, AXI_RESP_SLVERR);
    plain[ptr-2-base] = beats[0];
    plain[ptr-1-base] = beats[1];
    expected = '{line_entry(addr_of(ptr), src, 1, 1, ERR_KID_RANGE),
                 line_entry(addr_of(ptr + 1), src, 1, 1, ERR_KID_RANGE)};
    pop_expect_set(expected);
    ds.forbidden.delete();

    // RUNNING slowly, far enough from PTR that it cannot pass the line first
    fw.ime_rekey_share(1, 64, 2);
    job_command(REKEY_CMD_RESUME, "RESUME");
    while (env.job.next_line(base) + 48 < base + lines) begin
      bit write;
      write = chance(50);
      allow_case(0, write, env.job.next_line(base) - 24, src, 0, dst, plain, "running, SRC on port 0 below PTR");
      allow_case(0, write, env.job.next_line(base) + 24, src, 1, 0, plain, "running, SRC on port 0 above PTR");
      allow_case(1, write, env.job.next_line(base) - 25, dst, 1, 0, plain, "running, DST on port 1 below PTR");
      allow_case(1, write, env.job.next_line(base) + 25, dst, 0, src, plain, "running, DST on port 1 above PTR");
      checks++;
    end
    $display("FIGURE rekey_allow_running_rounds %0d", checks);
    if (checks < 2) tb_fail($sformatf("only %0d rounds of checks while the job ran", checks));
    fw.ime_rekey_share(1, CAP_WINDOW, 8);
    wait_job_done("ALLOW");
    fw.ime_port_allow(0, 0, NUM_KIDS - 1);
    fw.ime_port_allow(1, 0, NUM_KIDS - 1);
    release_job("ALLOW");
    check_batch(base, plain, dst);
  endtask

  // KEY COMMANDS ON HELD KEY IDS

  // PROGRAM, RANDOM and ZEROIZE of SRC and DST are taken and refused with REKEY_HELD, and the keys stay
  task held_commands(string what);
    key_op_e ops[3];
    kid_t kids[2];
    ops = '{KEY_OP_PROGRAM, KEY_OP_RANDOM, KEY_OP_ZEROIZE};
    kids = '{job_src, job_dst};
    foreach (kids[k]) begin
      if (kids[k] == 0) continue;
      foreach (ops[o]) begin
        bit [31:0] status;
        bit [31:0] value;
        bit slverr;
        bit valid;
        bit integrity;
        cipher_e mode;
        int code;
        bit error;
        mode = pool_mode[kids[k]] == CIPH_XTS128 ? CIPH_XTS256 : CIPH_XTS128;
        if (ops[o] == KEY_OP_PROGRAM) fw.write_key_data(mode, random_key(mode), random_key(mode));
        fw.write_ok(REG_IRQ_STATUS, 32'(1) << IRQ_KEY_DONE);
        fw.start_command(ops[o], kids[k], mode, slverr, !kid_integrity[kids[k]]);
        if (slverr) tb_fail($sformatf("%s: KEY_CMD %s of held kid %0d returned PSLVERR", what, ops[o].name(), kids[k]));
        fw.finish_command(kids[k], code, error);
        read_key_status(status);
        if (!error || code != KEY_ERR_REKEY_HELD || !status[2] || status[KEY_STS_KID+:KID_W] != kids[k])
          tb_fail($sformatf("%s: %s of held kid %0d ended with KEY_STS %h, expected DONE, ERROR and CODE %0d", what,
                            ops[o].name(), kids[k], status, KEY_ERR_REKEY_HELD));
        fw.read_ok(REG_IRQ_STATUS, value);
        if (!value[IRQ_KEY_DONE]) tb_fail($sformatf("%s: IRQ_STATUS %h without KEY_DONE after a refused %s", what,
                                                    value, ops[o].name()));
        fw.ime_key_info(kids[k], valid, mode, integrity);
        if (!valid || mode != pool_mode[kids[k]] || integrity != kid_integrity[kids[k]])
          tb_fail($sformatf("%s: KEY_INFO of held kid %0d changed after a refused %s", what, kids[k], ops[o].name()));
      end
    end
  endtask

  task rekey_key_held();
    kid_t src;
    kid_t dst;
    line_idx_t base;
    line_idx_t lines_5;
    line_idx_t lines_17;
    line_idx_t quiet_17;
    line_data_t plain[$];
    line_data_t quiet_plain[$];
    longint starts[$];
    longint ends[$];
    longint measure_from;
    longint admitted;
    key_op_e ops[6];
    cipher_e modes[6];
    int read_quiet;
    int read_busy;
    int write_quiet;
    int write_busy;
    int added[2];
    int code;
    start();
    program_key(5, CIPH_XTS128);
    program_key(17, CIPH_XTS128);
    job_kid(chance(50) ? CIPH_XTS128 : CIPH_XTS256, chance(50), src);
    job_kid(chance(50) ? CIPH_XTS128 : CIPH_XTS256, chance(50), dst);
    base = fresh_lines(3000);
    write_batch(base, 64, src, plain);

    // held from the START that is taken, in every state to the RELEASE
    fw.ime_rekey_share(1, 64, 2);
    start_job(src, dst, base, 64);
    held_commands("RUNNING");
    job_command(REKEY_CMD_STOP, "STOP");
    wait_stopped(0, 0, "STOP");
    held_commands("STOPPED");
    fw.ime_rekey_share(1, CAP_WINDOW, 8);
    job_command(REKEY_CMD_RESUME, "RESUME");
    wait_job_done("held");
    held_commands("DONE");
    check_batch(base, plain, src);
    check_batch(base, plain, dst);
    release_job("held");
    check_batch(base, plain, dst);

    // taken once released
    fw.ime_key_zeroize(src, code);
    if (code != 0) tb_fail($sformatf("ZEROIZE of released kid %0d returned code %0d", src, code));
    fw.ime_key_random(src, CIPH_XTS256, code);
    if (code != 0) tb_fail($sformatf("RANDOM of released kid %0d returned code %0d", src, code));
    pool_mode[src] = CIPH_XTS256;
    kid_integrity[src] = 0;
    rekey_key(dst, pool_mode[dst] == CIPH_XTS128 ? CIPH_XTS256 : CIPH_XTS128, !kid_integrity[dst]);
    begin
      bit valid;
      bit integrity;
      cipher_e mode;
      line_idx_t first;
      fw.ime_key_info(src, valid, mode, integrity);
      if (!valid || mode != CIPH_XTS256 || integrity)
        tb_fail($sformatf("KEY_INFO of kid %0d: VALID %0d MODE %s INTEGRITY %0d after RANDOM XTS-256", src, valid,
                          mode_name(mode), integrity));
      first = fresh_lines(8);
      write_batch(first, 4, src, plain);
      check_batch(first, plain, src);
      write_batch(first + 4, 4, dst, plain);
      check_batch(first + 4, plain, dst);
    end

    // commands on other key IDs while a job runs, as in key_isolation
    ds.fixed_mode = 1;
    ds.fixed_latency = 60;
    foreach (up[p]) begin
      up[p].set_timing(10, 100);
      up[p].w_early_rate = 0;
    end
    fw.ime_rekey_share(1, 300, 8);
    start_job(src, dst, base, 3000);
    lines_5 = fresh_lines(40000);
    lines_17 = page_lines(16);
    quiet_17 = page_lines(16);
    write_batch(quiet_17, 16, 17, quiet_plain);
    fork
      stall_monitor();
      isolation_traffic(lines_5, lines_17, quiet_17);
    join_none
    env.wait_cycles(1000);
    measure_from = cycle;
    stall_measuring = 1;
    ops = '{KEY_OP_PROGRAM, KEY_OP_ZEROIZE, KEY_OP_RANDOM, KEY_OP_PROGRAM, KEY_OP_ZEROIZE, KEY_OP_PROGRAM};
    modes = '{CIPH_XTS256, CIPH_BYPASS, CIPH_XTS128, CIPH_XTS256, CIPH_BYPASS, CIPH_XTS128};
    admitted = env.job.admissions.size();
    foreach (ops[i]) begin
      env.wait_cycles($urandom_range(1200, 600));
      isolation_command(ops[i], modes[i], starts, ends);
      if (ops[i] != KEY_OP_ZEROIZE) paused.delete(17);
    end
    env.wait_cycles(1000);
    stall_measuring = 0;
    admitted = env.job.admissions.size() - admitted;
    expect_state(REKEY_RUNNING, 0, "after the key commands");
    job_command(REKEY_CMD_STOP, "STOP");
    wait_stopped(0, 0, "STOP after the key commands");
    stop_kid_traffic();

    worst_latency(kid5_log, 0, starts, ends, measure_from, read_quiet, read_busy);
    worst_latency(kid5_log, 1, starts, ends, measure_from, write_quiet, write_busy);
    added = '{read_busy - read_quiet, write_busy - write_quiet};
    $display("FIGURE rekey_key_isolation_stall_cycles %0d", stall_worst[1]);
    $display("FIGURE rekey_key_isolation_baseline_stall_cycles %0d", stall_worst[0]);
    $display("FIGURE rekey_key_isolation_read_latency_added %0d", added[0]);
    $display("FIGURE rekey_key_isolation_write_latency_added %0d", added[1]);
    $display("FIGURE rekey_key_isolation_job_lines %0d", admitted);
    tb_info($sformatf("kid 5 worst latency without and with a command: read %0d/%0d, write %0d/%0d", read_quiet,
                      read_busy, write_quiet, write_busy));
    if (read_busy == 0 || write_busy == 0)
      tb_fail("bench error: no kid 5 request of some kind overlapped a key command");
    if (admitted == 0) tb_fail("the job admitted no line while the key commands ran");
    if (stall_worst[1] > REKEY_ISOLATION_LIMIT)
      tb_fail($sformatf("a key command held VALID without READY for %0d cycles during a job, limit %0d",
                        stall_worst[1], REKEY_ISOLATION_LIMIT));
    foreach (added[i]) begin
      if (added[i] > REKEY_ISOLATION_LIMIT)
        tb_fail($sformatf("a key command added %0d cycles to kid 5 latency during a job, limit %0d", added[i],
                          REKEY_ISOLATION_LIMIT));
    end
    release_job("after the key commands");
  endtask

  // STOP AND RESUME

  // STOP, STOPPED once the lines in flight end, nothing admitted while stopped, RESUME from PTR
  task stop_round(string what, bit hold);
    longint admitted;
    rekey_ptr_t ptr;
    if (hold) begin
      ds.hold_fetches = 1;
      wait_in_flight(1, what);
    end
    job_command(REKEY_CMD_STOP, what);
    if (hold) begin
      expect_state(REKEY_RUNNING, 1, {what, ", lines held"});
      job_command(REKEY_CMD_STOP, {what, ", STOP while STOPPING"});
      expect_refusal(32'(REKEY_CMD_RESUME), REKEY_BAD_STATE, {what, ", RESUME while STOPPING"});
      ds.hold_fetches = 0;
    end
    ptr = env.job.next_line(job_base);
    wait_job(REKEY_STOPPED, 0, 0, ptr, what);
    admitted = env.job.admissions.size();
    expect_written(env.job.written, what);
    expect_job_irq(what);
    env.wait_cycles($urandom_range(600, 100));
    expect_state(REKEY_STOPPED, 0, what);
    if (env.job.admissions.size() != admitted)
      tb_fail($sformatf("%s: %0d job lines admitted while STOPPED", what, env.job.admissions.size() - admitted));
    expect_refusal(32'(REKEY_CMD_STOP), REKEY_BAD_STATE, {what, ", STOP while STOPPED"});
    job_command(REKEY_CMD_RESUME, what);
    expect_refusal(32'(REKEY_CMD_RESUME), REKEY_BAD_STATE, {what, ", RESUME while RUNNING"});
    while (env.job.admissions.size() == admitted && env.job.next_line(job_base) != job_end())
      @(posedge env.ctrl.clk);
    if (env.job.admissions.size() > admitted && env.job.admissions[admitted].line != ptr)
      tb_fail($sformatf("%s: RESUME admitted line %h first, PTR was %h", what, env.job.admissions[admitted].line, ptr));
  endtask

  // STOP near the end of a run. It is taken while RUNNING, and it may find the job already ended.
  task late_stop(string what);
    bit refused;
    int code;
    bit [31:0] status;
    fw.rekey_command(32'(REKEY_CMD_STOP), refused, code);
    if (!refused) return;
    fw.read_ok(REG_REKEY_STATUS, status);
    if (code != int'(REKEY_BAD_STATE) || status[1:0] == REKEY_RUNNING)
      tb_fail($sformatf("%s: STOP refused with CODE %0d, REKEY_STATUS %h", what, code, status));
  endtask

  task rekey_stop_resume();
    kid_t src;
    kid_t dst;
    line_idx_t base;
    line_idx_t lines[$];
    line_data_t plain[$];
    line_data_t seen[$];
    line_idx_t last;
    int count;
    bit refused;
    int code;
    start();
    fw.write_ok(REG_IRQ_ENABLE, 32'(1) << IRQ_REKEY);
    job_kid(chance(50) ? CIPH_XTS128 : CIPH_XTS256, chance(50), src);
    job_kid(chance(50) ? CIPH_XTS128 : CIPH_XTS256, chance(50), dst);
    count = 600;
    base = fresh_lines(count);
    write_batch(base, count, src, plain);
    fw.ime_rekey_share(1, 300, 8);

    // host traffic of SRC and DST on the region throughout
    pool = {src, dst};
    bypass_rate = 0;
    line_set(base, count, lines);
    start_job(src, dst, base, count);
    background(lines);
    for (int round = 0; round < 5; round++) begin
      env.wait_cycles($urandom_range(1500, 300));
      stop_round($sformatf("round %0d", round), round % 2 == 0);
    end

    // STOP with nothing in flight is STOPPED at once
    stop_background = 1;
    while (background_running || !up[0].idle() || !up[1].idle()) @(posedge env.ctrl.clk);
    fw.ime_rekey_share(1, 0, 8);
    while (env.job.in_flight != 0) @(posedge env.ctrl.clk);
    env.wait_cycles(20);
    job_command(REKEY_CMD_STOP, "STOP with nothing in flight");
    expect_state(REKEY_STOPPED, 0, "STOP with nothing in flight");
    expect_job_irq("STOP with nothing in flight");
    fw.ime_rekey_share(1, CAP_WINDOW, 8);
    job_command(REKEY_CMD_RESUME, "RESUME");
    stop_background = 0;
    background(lines);

    // a STOP once the last line is admitted no longer changes the end state
    last = base + count - 1;
    while (!env.job.admitted_line(last)) @(posedge env.ctrl.clk);
    late_stop("STOP after the last admission");
    wait_job_done("STOP after the last admission");
    expect_job_irq("DONE");
    expect_written(count, "DONE");
    stop_traffic();
    check_remap_pairs(base, count, seen, "DONE");
    release_job("DONE");
    check_batch(base, seen, dst);
    pool.delete();
  endtask

  // STOP WHILE STOPPING

  localparam int STOPPING_LINES = 40;
  localparam int STOPPING_CONTEXTS = 8;

  // Job of 40 lines with CONTEXTS 8 over lines written under SRC, every fetch held at the controller until
  // eight job lines are in flight
  task stopping_job(string what, output line_idx_t base, output line_data_t plain[$]);
    kid_t src;
    kid_t dst;
    job_kid(chance(50) ? CIPH_XTS128 : CIPH_XTS256, chance(30), src);
    job_kid(chance(50) ? CIPH_XTS128 : CIPH_XTS256, chance(30), dst);
    base = fresh_lines(STOPPING_LINES);
    write_batch(base, STOPPING_LINES, src, plain);
    fw.ime_rekey_share(1, CAP_WINDOW, STOPPING_CONTEXTS);
    for (int i = 0; i < STOPPING_LINES; i++) ds.hold_fetch_lines[base + i] = 1;
    start_job(src, dst, base, STOPPING_LINES);
    wait_in_flight(STOPPING_CONTEXTS, what);
  endtask

  task expect_stop_taken(string what);
    bit refused;
    int code;
    fw.ime_rekey_stop(refused, code);
    if (refused || code != 0)
      tb_fail($sformatf("%s: STOP while RUNNING gave REFUSED %0d CODE %0d, expected it taken", what, refused, code));
  endtask

  // The run goes on to DONE after RESUME, and every line reads back under DST but the holes, which stay on SRC.
  task stopping_finish(line_idx_t base, line_data_t plain[$], line_idx_t holes[$], string what);
    ime_req reads[$];
    job_command(REKEY_CMD_RESUME, {what, " RESUME"});
    wait_job(REKEY_DONE, holes.size() != 0, holes.size(), job_end(), {what, " after RESUME"});
    expect_job_irq({what, " DONE"});
    release_job(what);
    for (int i = 0; i < STOPPING_LINES; i++)
      reads.push_back(up[i%2].read(addr_of(base + i), 0, has_line(holes, base + i) ? job_src : job_dst));
    wait_all(reads);
    foreach (reads[i]) expect_data(reads[i], 0, plain[i]);
  endtask

  // The first job line's fetch fails while the other seven take 600 cycles, and STOP is written while
  // REKEY_STATUS shows RUNNING, STOPPING and ERROR.
  task stop_after_failure();
    line_idx_t base;
    line_idx_t holes[$];
    line_data_t plain[$];
    ime_ds_job fetch;
    longint held_at;
    longint start;
    string what;
    what = "STOP after a failed line";
    stopping_job(what, base, plain);
    held_at = cycle;
    wait_fetch(base, fetch, what);
    fetch.error = 1;
    ds.hold_fetch_lines.delete(base);
    start = cycle;
    while (env.job.failures.size() == 0) begin
      if (cycle - start > 2000) tb_fail($sformatf("%s: the job line of %h never failed", what, base));
      @(posedge env.ctrl.clk);
    end
    expect_rekey_value(REG_REKEY_STATUS, 32'h0001_000D, {what, ", before the STOP"});

    expect_stop_taken(what);
    expect_rekey_value(REG_REKEY_STATUS, 32'h0001_000D, {what, ", after the STOP"});

    // RUNNING until the seven held lines end
    env.wait_cycles(int'(held_at + 600 - cycle));
    if (env.job.in_flight != STOPPING_CONTEXTS - 1)
      tb_fail($sformatf("%s: %0d job lines in flight before the held fetches were answered, expected %0d", what,
                        env.job.in_flight, STOPPING_CONTEXTS - 1));
    expect_state(REKEY_RUNNING, 1, {what, ", lines held"});
    ds.hold_fetch_lines.delete();
    wait_stopped(1, 1, what);
    tb_info($sformatf("%s: line %h failed at %0d, STOP taken, STOPPED by %0d with PTR %h", what, base,
                      env.job.failures[0].cycle, cycle, env.job.next_line(base)));
    if (env.job.next_line(base) != base + STOPPING_CONTEXTS)
      tb_fail($sformatf("%s: STOPPED at PTR %h, expected %h", what, env.job.next_line(base), base + STOPPING_CONTEXTS));
    failed_lines(holes);
    if (holes.size() != 1 || holes[0] != base)
      tb_fail($sformatf("%s: failed job lines %p, expected the first line %h alone", what, holes, base));
    check_holes(holes, what);
    expect_fail_line(1, base, what);
    expect_written(STOPPING_CONTEXTS - 1, what);
    pop_expect_job(base, ERR_RMW_FETCH, job_src, what);
    expect_job_irq(what);
    stopping_finish(base, plain, holes, what);
  endtask

  // A STOP taken with eight job lines in flight, then a second STOP
  task second_stop();
    line_idx_t base;
    line_idx_t holes[$];
    line_data_t plain[$];
    longint admitted;
    string what;
    what = "second STOP";
    stopping_job(what, base, plain);
    expect_stop_taken({what, ", the first"});
    expect_rekey_value(REG_REKEY_STATUS, 32'h0000_0005, {what, ", after the first STOP"});
    admitted = env.job.admissions.size();
    expect_stop_taken(what);
    expect_rekey_value(REG_REKEY_STATUS, 32'h0000_0005, {what, ", after the second STOP"});

    // RUNNING until the held lines end, with nothing admitted
    env.wait_cycles(600);
    expect_state(REKEY_RUNNING, 1, {what, ", lines held"});
    ds.hold_fetch_lines.delete();
    wait_stopped(0, 0, what);
    tb_info($sformatf("%s: both STOPs taken, STOPPED by %0d with PTR %h", what, cycle, env.job.next_line(base)));
    if (env.job.admissions.size() != admitted || env.job.next_line(base) != base + STOPPING_CONTEXTS)
      tb_fail($sformatf("%s: STOPPED at PTR %h after %0d admissions since the STOPs, expected PTR %h", what,
                        env.job.next_line(base), env.job.admissions.size() - admitted, base + STOPPING_CONTEXTS));
    expect_written(STOPPING_CONTEXTS, what);
    expect_job_irq(what);
    expect_refusal(32'(REKEY_CMD_STOP), REKEY_BAD_STATE, {what, ", STOP while STOPPED"});
    stopping_finish(base, plain, holes, what);
  endtask

  // Seeds alternate the order of the two cases.
  task rekey_stop_stopping();
    start();
    if (test_seed % 2) begin
      stop_after_failure();
      second_stop();
    end else begin
      second_stop();
      stop_after_failure();
    end
  endtask

  // REFUSALS

  // START with the given registers, refused with code, and nothing else changed
  task expect_start_refused(kid_t src, kid_t dst, line_idx_t base, bit [31:0] lines, rekey_code_e code, string what);
    bit refused;
    int seen;
    int admitted;
    admitted = env.job.admissions.size();
    fw.ime_rekey_start(src, dst, base, lines, refused, seen);
    if (!refused || seen != int'(code))
      tb_fail($sformatf("%s: START src %0d dst %0d base %h lines %0d gave REFUSED %0d CODE %0d, expected %0d (%s)",
                        what, src, dst, base, lines, refused, seen, code, code.name()));
    expect_state(REKEY_IDLE, 0, what);
    env.wait_cycles(8);
    if (env.job.admissions.size() != admitted) tb_fail($sformatf("%s: a refused START admitted a line", what));
  endtask

  // Config writes outside IDLE return PSLVERR and keep the value
  task expect_config_locked(string what);
    logic [APB_ADDR_W-1:0] registers[5];
    registers = '{REG_REKEY_SRC, REG_REKEY_DST, REG_REKEY_BASE_LO, REG_REKEY_BASE_HI, REG_REKEY_LINES};
    foreach (registers[i]) begin
      bit [31:0] kept;
      bit [31:0] seen;
      bit slverr;
      fw.read_ok(registers[i], kept);
      fw.apb.write(registers[i], ~kept, slverr);
      if (!slverr) tb_fail($sformatf("%s: write of re-key register %h outside IDLE returned no PSLVERR", what,
                                     registers[i]));
      fw.read_ok(registers[i], seen);
      if (seen != kept)
        tb_fail($sformatf("%s: re-key register %h went from %h to %h outside IDLE", what, registers[i], kept, seen));
    end
  endtask

  task rekey_refusals();
    kid_t src;
    kid_t dst;
    kid_t invalid;
    kid_t zeroized;
    line_idx_t base;
    line_idx_t top;
    line_idx_t failed[$];
    bit [31:0] bad_commands[$];
    bit [31:0] value;
    bit slverr;
    int code;
    bit error;
    start();
    job_kid(CIPH_XTS128, 0, src);
    job_kid(CIPH_XTS256, 0, dst);
    job_kid(CIPH_XTS128, 0, zeroized);
    fw.ime_key_zeroize(zeroized, code);
    invalid = unused_kid();
    pool_mode[invalid] = CIPH_XTS128;
    base = fresh_lines(64);
    top = line_idx_t'(REKEY_LINE_TOP - 64);
    bad_commands = '{32'h0, 32'h3, 32'h5, 32'h6, 32'h9, 32'hc, 32'hf, 32'h10, 32'hffff_fff0, 32'hffff_ffff};

    // IDLE: malformed commands, and commands of other states
    foreach (bad_commands[i]) expect_refusal(bad_commands[i], REKEY_BAD_CMD, "IDLE");
    expect_refusal(32'(REKEY_CMD_STOP), REKEY_BAD_STATE, "STOP in IDLE");
    expect_refusal(32'(REKEY_CMD_RESUME), REKEY_BAD_STATE, "RESUME in IDLE");
    expect_refusal(32'(REKEY_CMD_RELEASE), REKEY_BAD_STATE, "RELEASE in IDLE");
    fw.read_ok(REG_REKEY_CTRL, value);
    if (value != 0) tb_fail($sformatf("REKEY_CTRL reads %h", value));

    // START checks in their order
    expect_start_refused(src, src, base, 0, REKEY_SAME_KID, "SRC equal to DST, no lines");
    expect_start_refused(0, 0, base, 8, REKEY_SAME_KID, "key ID 0 both sides");
    expect_start_refused(invalid, dst, base, 0, REKEY_KID_INVALID, "SRC never programmed, no lines");
    expect_start_refused(src, invalid, base, 8, REKEY_KID_INVALID, "DST never programmed");
    expect_start_refused(src, zeroized, base, 8, REKEY_KID_INVALID, "DST zeroized");
    expect_start_refused(zeroized, 0, base, 8, REKEY_KID_INVALID, "SRC zeroized");
    expect_start_refused(src, dst, base, 0, REKEY_NO_LINES, "no lines");
    expect_start_refused(src, dst, top, 0, REKEY_NO_LINES, "no lines at the top");
    expect_start_refused(src, dst, top, 65, REKEY_PAST_TOP, "one line past the top");
    expect_start_refused(src, dst, line_idx_t'(REKEY_LINE_TOP - 1), 32'hffff_ffff, REKEY_PAST_TOP, "far past the top");

    // KEY_BUSY while a RANDOM of SRC or DST waits for entropy, checked ahead of KID_INVALID
    env.ent.stopped = 1;
    fw.start_command(KEY_OP_RANDOM, dst, CIPH_XTS256, slverr);
    if (slverr) tb_fail("PSLVERR on KEY_CMD RANDOM");
    env.wait_cycles(20);
    expect_start_refused(src, dst, base, 8, REKEY_KEY_BUSY, "RANDOM of DST running");
    expect_start_refused(dst, 0, base, 8, REKEY_KEY_BUSY, "RANDOM of SRC running");
    expect_start_refused(dst, dst, base, 8, REKEY_SAME_KID, "RANDOM running, SRC equal to DST");
    env.ent.stopped = 0;
    fw.finish_command(dst, code, error);
    if (error) tb_fail($sformatf("RANDOM of kid %0d ended with CODE %0d", dst, code));
    env.ent.stopped = 1;
    fw.start_command(KEY_OP_RANDOM, invalid, CIPH_XTS128, slverr);
    if (slverr) tb_fail("PSLVERR on KEY_CMD RANDOM");
    env.wait_cycles(20);
    expect_start_refused(invalid, dst, base, 0, REKEY_KEY_BUSY, "RANDOM of an invalid SRC running");
    env.ent.stopped = 0;
    fw.finish_command(invalid, code, error);
    if (error) tb_fail($sformatf("RANDOM of kid %0d ended with CODE %0d", invalid, code));

    // the region may end exactly at the top
    fw.ime_rekey_share(1, CAP_WINDOW, 1);
    start_job(src, dst, top, 64);
    job_command(REKEY_CMD_STOP, "STOP at the top");
    wait_stopped(0, 0, "STOP at the top");
    release_job("STOP at the top");

    // RUNNING and STOPPING, with the fetches held
    fw.ime_rekey_share(1, CAP_WINDOW, 4);
    ds.hold_fetches = 1;
    start_job(src, dst, base, 64);
    wait_in_flight(4, "RUNNING");
    expect_refusal(32'(REKEY_CMD_START), REKEY_NOT_IDLE, "START while RUNNING");
    expect_refusal(32'h3, REKEY_BAD_CMD, "two commands while RUNNING");
    expect_refusal(32'(REKEY_CMD_RESUME), REKEY_BAD_STATE, "RESUME while RUNNING");
    expect_refusal(32'(REKEY_CMD_RELEASE), REKEY_BAD_STATE, "RELEASE while RUNNING");
    expect_config_locked("RUNNING");
    job_command(REKEY_CMD_STOP, "STOP");
    expect_state(REKEY_RUNNING, 1, "STOPPING");
    job_command(REKEY_CMD_STOP, "STOP while STOPPING");
    expect_state(REKEY_RUNNING, 1, "STOP while STOPPING");
    expect_refusal(32'(REKEY_CMD_START), REKEY_NOT_IDLE, "START while STOPPING");
    expect_refusal(32'(REKEY_CMD_RELEASE), REKEY_BAD_STATE, "RELEASE while STOPPING");
    ds.hold_fetches = 0;
    wait_job(REKEY_STOPPED, 0, 0, base + 4, "STOP");

    // STOPPED
    expect_refusal(32'(REKEY_CMD_STOP), REKEY_BAD_STATE, "STOP while STOPPED");
    expect_refusal(32'(REKEY_CMD_START), REKEY_NOT_IDLE, "START while STOPPED");
    expect_config_locked("STOPPED");
    job_command(REKEY_CMD_RESUME, "RESUME");
    wait_job_done("RESUME");

    // DONE
    expect_refusal(32'(REKEY_CMD_STOP), REKEY_BAD_STATE, "STOP while DONE");
    expect_refusal(32'(REKEY_CMD_RESUME), REKEY_BAD_STATE, "RESUME while DONE");
    expect_refusal(32'(REKEY_CMD_START), REKEY_NOT_IDLE, "START while DONE");
    expect_refusal(32'hf, REKEY_BAD_CMD, "every command while DONE");
    expect_config_locked("DONE");
    release_job("DONE");

    // HOLES_FULL: sixteen fetches failed together
    drain_log();
    fw.ime_rekey_share(1, CAP_WINDOW, RMW_TAGS);
    ds.hold_fetches = 1;
    start_job(dst, src, base, 64);
    fail_together(REKEY_HOLES, REKEY_HOLES, failed, "HOLES_FULL");
    wait_job(REKEY_STOPPED, 1, REKEY_HOLES, base + REKEY_HOLES, "sixteen holes");
    expect_refusal(32'(REKEY_CMD_RESUME), REKEY_HOLES_FULL, "RESUME with sixteen holes");
    expect_state(REKEY_STOPPED, 0, "RESUME refused");
    pop_job_entries(failed, ERR_RMW_FETCH, job_src, REKEY_HOLES, "sixteen holes");
    release_job("sixteen holes");
    expect_start_refused(src, src, base, 8, REKEY_SAME_KID, "after RELEASE");
    compare_rekey_registers("the end");
  endtask

  // RESET

  // Reset, released with a REKEY_STATUS read and host requests presented in the first cycle after it
  task reset_with_access(int cycles, output ime_apb_txn txn, ref ime_req early[$], input line_idx_t lines[$]);
    @(posedge env.ctrl.clk);
    env.ctrl.rst_n <= 0;
    repeat (cycles) @(posedge env.ctrl.clk);
    env.ctrl.rst_n <= 1;
    @(negedge env.ctrl.clk);
    txn = new();
    txn.write = 0;
    txn.addr = REG_REKEY_STATUS;
    fw.apb.queue.push_back(txn);
    early.delete();
    early.push_back(up[0].read(addr_of(lines[0]), 0, 0));
    early.push_back(up[1].write_line(addr_of(lines[1]), 0, random_line()));
    early.push_back(up[1].read(addr_of(lines[2]), 0, 0));
    early.push_back(up[0].write_line(addr_of(lines[3]), 0, random_line()));
  endtask

  task rekey_reset();
    kid_t src;
    kid_t dst;
    kid_t other;
    line_idx_t base;
    line_idx_t other_lines[$];
    line_data_t plain[$];
    int lines;
    start();
    for (int round = 0; round < 2; round++) begin
      ime_apb_txn txn;
      ime_req early[$];
      ime_req src_reads[$];
      ime_req dst_reads[$];
      bit on_dst[$];
      longint reset_cycle;
      string what;
      what = "reset at DONE";
      if (round == 0) what = "reset while RUNNING";
      job_kid(chance(50) ? CIPH_XTS128 : CIPH_XTS256, chance(50), src);
      job_kid(chance(50) ? CIPH_XTS128 : CIPH_XTS256, chance(50), dst);
      job_kid(CIPH_XTS128, 0, other);
      lines = 160;
      base = fresh_lines(lines);
      write_batch(base, lines, src, plain);
      line_set(fresh_lines(64), 64, other_lines);
      pool = {other};
      fw.ime_rekey_share(1, CAP_WINDOW, $urandom_range(RMW_TAGS, 2));
      start_job(src, dst, base, lines);
      background(other_lines);
      if (round == 0) begin
        int target;
        target = $urandom_range(lines - 40, 20);
        while (env.job.admissions.size() < target) @(posedge env.ctrl.clk);
        env.wait_cycles($urandom_range(60));
      end else begin
        wait_job_done(what);
      end

      // the first cycle after the reset
      stop_background = 1;
      reset_cycle = cycle;
      reset_with_access($urandom_range(20, 2), txn, early, other_lines);
      while (background_running) @(posedge env.ctrl.clk);
      stop_background = 0;
      while (!txn.done) @(posedge env.ctrl.clk);
      if (txn.aborted || txn.slverr || txn.rdata != 0)
        tb_fail($sformatf("%s: REKEY_STATUS read in the first cycle after the reset gave %h PSLVERR %0d%s", what,
                          txn.rdata, txn.slverr, txn.aborted ? ", aborted" : ""));
      fw.wait_scrub();
      foreach (early[i]) begin
        env.wait_req(early[i]);
        expect_resp(early[i], AXI_RESP_OKAY);
      end
      expect_state(REKEY_IDLE, 0, what);
      expect_rekey_value(REG_REKEY_SHARE, REKEY_SHARE_RESET, what);
      expect_rekey_value(REG_REKEY_PTR_LO, 0, what);
      expect_rekey_value(REG_REKEY_WRITTEN, 0, what);
      compare_rekey_registers(what);

      // keys are gone until programmed again, and each line holds SRC's or DST's ciphertext
      pool.delete();
      rekey_key_again(src);
      rekey_key_again(dst);
      for (int i = 0; i < lines; i++) begin
        src_reads.push_back(up[i%2].read(addr_of(base + i), 0, src));
        dst_reads.push_back(up[(i+1)%2].read(addr_of(base + i), 0, dst));
      end
      wait_all(src_reads);
      wait_all(dst_reads);
      for (int i = 0; i < lines; i++) begin
        bit src_plain;
        bit dst_plain;
        bit written;
        src_plain = src_reads[i].r_resp[0] == AXI_RESP_OKAY && src_reads[i].r_data[0] == plain[i];
        dst_plain = dst_reads[i].r_resp[0] == AXI_RESP_OKAY && dst_reads[i].r_data[0] == plain[i];
        if (src_plain == dst_plain)
          tb_fail($sformatf("%s: line %h reads the plaintext under %s", what, base + i,
                            src_plain ? "both SRC and DST" : "neither SRC nor DST"));
        written = 0;
        foreach (env.job.ends[e]) begin
          if (env.job.ends[e].line == base + i && env.job.ends[e].cycle < reset_cycle) written = 1;
        end
        if (written && !dst_plain)
          tb_fail($sformatf("%s: line %h was written by the job but is not under DST", what, base + i));
        if (!env.job.admitted_line(base + i) && !src_plain)
          tb_fail($sformatf("%s: line %h was never admitted but is not under SRC", what, base + i));
        on_dst.push_back(dst_plain);
      end
      drain_log();

      // the lines still under SRC are re-keyed by new jobs, one per run of lines
      fw.ime_rekey_share(1, CAP_WINDOW, 8);
      for (int i = 0; i < lines; i++) begin
        int first;
        if (on_dst[i]) continue;
        first = i;
        while (i + 1 < lines && !on_dst[i+1]) i++;
        start_job(src, dst, base + first, i - first + 1);
        wait_job_done($sformatf("%s, lines %0d to %0d", what, first, i));
        release_job(what);
      end
      check_batch(base, plain, dst);
      tb_info($sformatf("%s: %0d lines were under DST after the reset", what, on_dst.sum() with (int'(item))));
    end
  endtask

  // TARGETS

  // Lines per cycle from the first admission of the job to the end of its last line
  function real job_rate();
    longint first;
    longint last;
    if (env.job.admissions.size() == 0 || env.job.ends.size() == 0) return 0;
    first = env.job.admissions[0].cycle;
    last = env.job.ends[$].cycle;
    return real'(env.job.ends.size()) / real'(last - first + 1);
  endfunction

  task rekey_rate();
    cipher_e modes[3];
    string failures[$];
    real worst;
    int lines;
    start();
    modes = '{CIPH_BYPASS, CIPH_XTS128, CIPH_XTS256};
    ds.fixed_mode = 1;
    ds.fixed_latency = 60;
    foreach (up[p]) up[p].set_timing(0, 100);
    fw.ime_rekey_share(1, CAP_WINDOW, RMW_TAGS);
    lines = 512;
    worst = 1.0;
    foreach (modes[s]) begin
      foreach (modes[d]) begin
        if (modes[s] == CIPH_BYPASS && modes[d] == CIPH_BYPASS) continue;
        for (int src_mac = 0; src_mac <= int'(modes[s] != CIPH_BYPASS); src_mac++) begin
          for (int dst_mac = 0; dst_mac <= int'(modes[d] != CIPH_BYPASS); dst_mac++) begin
            kid_t src;
            kid_t dst;
            line_idx_t base;
            line_data_t plain[$];
            string name;
            real rate;
            job_kid(modes[s], src_mac[0], src);
            job_kid(modes[d], dst_mac[0], dst);
            name = $sformatf("%s_to_%s", kid_label(src), kid_label(dst));
            base = fresh_lines(lines);
            write_batch(base, lines, src, plain);
            env.wait_idle();
            start_job(src, dst, base, lines);
            wait_job_done(name);
            rate = job_rate();
            $display("FIGURE rekey_rate_%s %0.4f", name, rate);
            if (rate < worst) worst = rate;
            if (rate < REKEY_MIN_RATE) begin
              failures.push_back($sformatf("%s re-keyed %0.4f lines per cycle, target %0.2f", name, rate,
                                           REKEY_MIN_RATE));
              $display("CHECK FAILED: %s", failures[$]);
            end
            release_job(name);
            check_batch(base, plain, dst);
          end
        end
      end
    end
    $display("FIGURE rekey_rate_worst %0.4f", worst);
    if (failures.size() != 0)
      tb_fail($sformatf("%0d mode pair(s) under the re-key rate, the first: %s", failures.size(), failures[0]));
  endtask

  // Job admissions in every window of CAP_WINDOW cycles that starts in [first, last - CAP_WINDOW]
  function void admission_windows(longint first, longint last, output int fewest, output int most,
                                  output longint fewest_at, output longint most_at);
    int per_cycle[];
    int total;
    per_cycle = new[last - first];
    foreach (env.job.admissions[i]) begin
      if (env.job.admissions[i].cycle >= first && env.job.admissions[i].cycle < last)
        per_cycle[env.job.admissions[i].cycle - first]++;
    end
    total = 0;
    for (int c = 0; c < CAP_WINDOW; c++) total += per_cycle[c];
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

  // REKEY_SHARE written with the job running; returns the cycle it takes effect
  task rekey_share_now(int weight, int cap, int contexts, output longint effect);
    ime_apb_txn txn;
    txn = new();
    txn.write = 1;
    txn.addr = REG_REKEY_SHARE;
    txn.wdata = (32'(cap) << REKEY_SHARE_CAP) | (32'(contexts) << REKEY_SHARE_CONTEXTS) | 32'(weight);
    fw.apb.run(txn);
    if (txn.slverr) tb_fail($sformatf("PSLVERR on a write of %h to REKEY_SHARE", txn.wdata));
    effect = txn.cycle + SHARE_DELAY;
  endtask

  // Windows from effect over span cycles: never above CAP, at least min(CAP, rate alone) - CAP_SLACK
  function void cap_windows(string name, int cap, real rate, longint effect, longint span, ref string failures[$]);
    int fewest;
    int most;
    longint fewest_at;
    longint most_at;
    int floor;
    admission_windows(effect, effect + span, fewest, most, fewest_at, most_at);
    floor = int'(rate * CAP_WINDOW);
    if (cap < floor) floor = cap;
    floor -= CAP_SLACK;
    $display("FIGURE rekey_cap_%s_most_lines_per_window %0d", name, most);
    $display("FIGURE rekey_cap_%s_fewest_lines_per_window %0d", name, fewest);
    tb_info($sformatf("CAP %0d (%s) from cycle %0d: %0d (at %0d) to %0d (at %0d) job lines per window, floor %0d", cap,
                      name, effect, fewest, fewest_at, most, most_at, floor));
    if (cap < CAP_WINDOW && most > cap)
      failures.push_back($sformatf("CAP %0d (%s): %0d job lines admitted in the window from cycle %0d", cap, name, most,
                                   most_at));
    if (fewest < floor)
      failures.push_back($sformatf("CAP %0d (%s): %0d job lines admitted in the window from cycle %0d, floor %0d", cap,
                                   name, fewest, fewest_at, floor));
  endfunction

  task rekey_cap();
    kid_t src;
    kid_t dst;
    line_idx_t base;
    longint first;
    longint effect;
    longint span;
    string failures[$];
    int caps[4];
    real rate;
    bit refused;
    int code;
    start();
    env.max_cycles = 600000;
    ds.fixed_mode = 1;
    ds.fixed_latency = 60;
    job_kid(CIPH_XTS128, 0, src);
    job_kid(CIPH_XTS256, 0, dst);
    base = fresh_lines(1000000);
    span = 2 * CAP_WINDOW + 1024;

    // the job's rate alone, uncapped
    fw.ime_rekey_share(1, CAP_WINDOW, RMW_TAGS);
    start_job(src, dst, base, 1000000);
    env.wait_cycles(1024);
    first = cycle;
    env.wait_cycles(3 * CAP_WINDOW);
    rate = 0;
    foreach (env.job.admissions[i]) if (env.job.admissions[i].cycle >= first) rate += 1.0;
    rate = rate / real'(cycle - first);
    $display("FIGURE rekey_cap_rate_alone %0.4f", rate);
    cap_windows("none_at_start", CAP_WINDOW, rate, first, cycle - first, failures);

    // new caps written while the job runs, each checked from the cycle it takes effect
    caps = '{64, 300, CAP_WINDOW, 64};
    foreach (caps[i]) begin
      rekey_share_now(1, caps[i], RMW_TAGS, effect);
      while (cycle < effect + span) @(posedge env.ctrl.clk);
      cap_windows($sformatf("%0d_written_mid_job_%0d", caps[i], i), caps[i], rate, effect, span, failures);
    end
    job_command(REKEY_CMD_STOP, "STOP");
    wait_stopped(0, 0, "STOP");
    release_job("capped");

    // a job started under CAP 300
    fw.ime_rekey_share(1, 300, RMW_TAGS);
    base = fresh_lines(100000);
    env.job.forget();
    fw.ime_rekey_start(src, dst, base, 100000, refused, code);
    if (refused) tb_fail($sformatf("START refused with CODE %0d", code));
    job_src = src;
    job_dst = dst;
    job_base = base;
    job_lines = 100000;
    first = cycle;
    while (cycle < first + span) @(posedge env.ctrl.clk);
    cap_windows("300_at_start", 300, rate, first, span, failures);
    job_command(REKEY_CMD_STOP, "STOP");
    wait_stopped(0, 0, "STOP");
    release_job("capped from the start");
    if (failures.size() != 0)
      tb_fail($sformatf("%0d job cap check(s) failed, the first: %s", failures.size(), failures[0]));
  endtask

  // A job at the defaults over a region that it will not finish, on key IDs that the host does not use
  task background_job(string what);
    kid_t src;
    kid_t dst;
    job_kid(CIPH_XTS128, 0, src);
    job_kid(CIPH_XTS256, 0, dst);
    fw.write_ok(REG_REKEY_SHARE, REKEY_SHARE_RESET);
    start_job(src, dst, fresh_lines(1000000), 1000000);
    tb_info($sformatf("%s: job from kid %0d to kid %0d", what, src, dst));
  endtask

  task end_background_job(string what);
    job_command(REKEY_CMD_STOP, what);
    wait_stopped(0, 0, what);
    release_job(what);
  endtask

  // Coherent reads at about 0.5 and 0.9 line per cycle, each without a job and then with one at the defaults.
  // Latency is from the AR handshake to the last R beat. As in rmw_share_latency, the coherent port gets
  // weight 7 at 0.9 so that its read-tag quota allows the rate.
  task rekey_share_latency();
    int gaps[2];
    int weights[2];
    string loads[2];
    string failures[$];
    line_idx_t next_read;
    start();
    env.max_cycles = 600000;
    program_pool(16);
    bypass_rate = 0;
    ds.fixed_mode = 1;
    ds.fixed_latency = 60;
    next_read = fresh_lines(100000);
    gaps = '{50, 10};
    weights = '{1, 7};
    loads = '{"_load_0p5", "_load_0p9"};

    foreach (gaps[load]) begin
      int latency[2][$];
      int medians[2];
      real rate[2];
      real rise;
      longint admitted;
      up[PORT_COH].set_timing(gaps[load], 100);
      fw.ime_port_share(PORT_COH, weights[load], CAP_WINDOW);
      for (int phase = 0; phase < 2; phase++) begin
        ime_req reads[$];
        longint first;
        longint lines;
        if (phase == 1) background_job(loads[load]);
        stop_background = 0;
        fork
          while (!stop_background) begin
            while (up[PORT_COH].ar_queue.size() < 4) begin
              reads.push_back(up[PORT_COH].read(addr_of(next_read), 0, pick_kid()));
              next_read++;
            end
            @(posedge env.ctrl.clk);
          end
        join_none
        env.wait_cycles(2000);
        reads.delete();
        first = cycle;
        admitted = env.job.admissions.size();
        env.wait_cycles(8000);
        admitted = env.job.admissions.size() - admitted;
        lines = 0;
        foreach (reads[i]) if (reads[i].hs_cycle >= 0 && reads[i].hs_cycle < cycle) lines++;
        rate[phase] = real'(lines) / real'(cycle - first);
        stop_background = 1;
        while (!up[PORT_COH].idle()) @(posedge env.ctrl.clk);
        foreach (reads[i]) latency[phase].push_back(int'(reads[i].done_cycle - reads[i].hs_cycle));
        medians[phase] = median(latency[phase]);
        if (phase == 1) begin
          $display("FIGURE rekey_share_job_lines_per_cycle%s %0.4f", loads[load], real'(admitted) / 8000.0);
          if (admitted == 0) tb_fail($sformatf("the job admitted no line at %s", loads[load]));
          end_background_job(loads[load]);
        end
        env.wait_idle();
      end

      rise = 100.0 * real'(medians[1] - medians[0]) / real'(medians[0]);
      $display("FIGURE rekey_share_coherent_read_lines_per_cycle%s_alone %0.3f", loads[load], rate[0]);
      $display("FIGURE rekey_share_coherent_read_lines_per_cycle%s_with_job %0.3f", loads[load], rate[1]);
      $display("FIGURE rekey_share_coherent_median_read_latency%s_alone %0d", loads[load], medians[0]);
      $display("FIGURE rekey_share_coherent_median_read_latency%s_with_job %0d", loads[load], medians[1]);
      $display("FIGURE rekey_share_coherent_median_rise_percent%s %0.1f", loads[load], rise);
      if (rate[0] < 0.45 + 0.4 * load)
        tb_fail($sformatf("bench error: the coherent port read only %0.3f lines per cycle without a job", rate[0]));
      if (medians[1] * 4 > medians[0] * 5) begin
        failures.push_back($sformatf({"at %0.2f read lines per cycle the coherent median read latency rose from %0d ",
                                      "to %0d cycles with a job running, limit 25%%"}, rate[1], medians[0],
                                     medians[1]));
        $display("CHECK FAILED: %s", failures[$]);
      end
    end
    if (failures.size() != 0)
      tb_fail($sformatf("%0d load(s) over the limit, the first: %s", failures.size(), failures[0]));
  endtask

  // FAIR SHARE WITH A JOB

  bit share_feeding;
  ime_req share_log[$];

  // Both ports, both channels, one fresh line per request
  task share_feed(line_idx_t next[NUM_PORTS]);
    while (share_feeding) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        while (up[p].ar_queue.size() < 8) begin
          share_log.push_back(up[p].read(addr_of(next[p]), 0, pick_kid()));
          next[p]++;
        end
        while (up[p].aw_queue.size() < 8) begin
          share_log.push_back(up[p].write_line(addr_of(next[p]), pick_kid(), random_line()));
          next[p]++;
        end
      end
      @(posedge env.ctrl.clk);
    end
  endtask

  task rekey_fair_share();
    int weights[2][NUM_PORTS];
    line_idx_t next[NUM_PORTS];
    string failures[$];
    start();
    env.max_cycles = 600000;
    program_pool(16);
    bypass_rate = 0;
    ds.fixed_mode = 1;
    ds.fixed_latency = 60;
    foreach (up[p]) begin
      up[p].set_timing(0, 100);
      up[p].w_early_rate = 0;
    end
    weights = '{'{3, 1}, '{1, 1}};
    foreach (weights[phase]) begin
      longint first;
      longint last;
      int per_cycle[NUM_PORTS][];
      int job_per_cycle[];
      real share[NUM_PORTS];
      real worst;
      real rate;
      int job_fewest;
      longint total_lines;
      string name;
      name = $sformatf("%0dto%0d", weights[phase][0], weights[phase][1]);
      fw.ime_port_share(0, weights[phase][0], CAP_WINDOW);
      fw.ime_port_share(1, weights[phase][1], CAP_WINDOW);
      background_job(name);
      next[0] = fresh_lines(80000);
      next[1] = fresh_lines(80000);
      share_log.delete();
      share_feeding = 1;
      fork
        share_feed(next);
      join_none
      env.wait_cycles(1500);
      first = cycle;
      env.wait_cycles(4 * CAP_WINDOW);
      last = cycle;
      share_feeding = 0;
      end_background_job(name);
      env.wait_idle();

      // each port's part of the ports' lines, and the job's lines, in windows every 256 cycles
      foreach (per_cycle[p]) per_cycle[p] = new[last - first];
      job_per_cycle = new[last - first];
      total_lines = 0;
      foreach (share_log[i]) begin
        if (share_log[i].hs_cycle >= first && share_log[i].hs_cycle < last) begin
          per_cycle[share_log[i].port][share_log[i].hs_cycle - first] += share_log[i].beats();
          total_lines += share_log[i].beats();
        end
      end
      foreach (env.job.admissions[i]) begin
        if (env.job.admissions[i].cycle >= first && env.job.admissions[i].cycle < last)
          job_per_cycle[env.job.admissions[i].cycle - first]++;
      end
      for (int p = 0; p < NUM_PORTS; p++)
        share[p] = real'(weights[phase][p]) / real'(weights[phase][0] + weights[phase][1]);
      worst = 0;
      job_fewest = -1;
      for (longint s = 0; s + CAP_WINDOW <= last - first; s += 256) begin
        longint lines[NUM_PORTS];
        int job_lines_seen;
        lines = '{0, 0};
        job_lines_seen = 0;
        for (longint c = s; c < s + CAP_WINDOW; c++) begin
          lines[0] += per_cycle[0][c];
          lines[1] += per_cycle[1][c];
          job_lines_seen += job_per_cycle[c];
        end
        for (int p = 0; p < NUM_PORTS; p++) begin
          real deviation;
          deviation = (real'(lines[p]) / real'(lines[0] + lines[1]) - share[p]) / share[p];
          if (deviation < 0) deviation = -deviation;
          if (deviation > worst) worst = deviation;
        end
        if (job_fewest < 0 || job_lines_seen < job_fewest) job_fewest = job_lines_seen;
      end
      rate = real'(total_lines) / real'(last - first);
      $display("FIGURE rekey_fair_share_%s_worst_deviation_percent %0.2f", name, 100.0 * worst);
      $display("FIGURE rekey_fair_share_%s_port_lines_per_cycle %0.4f", name, rate);
      $display("FIGURE rekey_fair_share_%s_job_fewest_lines_per_window %0d", name, job_fewest);
      if (worst > 0.05) begin
        failures.push_back($sformatf("weights %0d:%0d with a job: a port was %0.2f%% off its share in a window",
                                     weights[phase][0], weights[phase][1], 100.0 * worst));
        $display("CHECK FAILED: %s", failures[$]);
      end
      if (job_fewest <= 0) begin
        failures.push_back($sformatf("weights %0d:%0d: the job admitted no line in a window", weights[phase][0],
                                     weights[phase][1]));
        $display("CHECK FAILED: %s", failures[$]);
      end
    end
    if (failures.size() != 0)
      tb_fail($sformatf("%0d fair share check(s) failed, the first: %s", failures.size(), failures[0]));
  endtask

  // HOST LINES AT PTR

  localparam int STORM_LIMIT = 20000;  // cycles for one round of host lines to complete

  task wait_bounded(ime_req reqs[$], string what);
    longint start;
    start = cycle;
    foreach (reqs[i]) begin
      while (!reqs[i].done) begin
        if (cycle - start > STORM_LIMIT)
          tb_fail($sformatf("%s: %s still open after %0d cycles", what, reqs[i].describe(), STORM_LIMIT));
        @(posedge env.ctrl.clk);
      end
      expect_resp(reqs[i], AXI_RESP_OKAY);
    end
  endtask

  // Reads, writes and merges of SRC and DST on lines PTR to PTR + 3 from both ports. Merges are left out
  // while fetches are held at the controller.
  task storm_round(int count, bit merges, string what);
    ime_req reqs[$];
    for (int i = 0; i < count; i++) begin
      rekey_ptr_t line;
      kid_t kid;
      int port;
      line = env.job.next_line(job_base) + $urandom_range(3);
      if (line >= job_end()) line = job_end() - 1;
      kid = chance(50) ? job_src : job_dst;
      port = $urandom_range(1);
      case ($urandom_range(merges ? 2 : 1))
        0: reqs.push_back(up[port].read(addr_of(line_idx_t'(line)), 0, kid));
        1: reqs.push_back(up[port].write_line(addr_of(line_idx_t'(line)), kid, random_line()));
        default: reqs.push_back(merge_write(line_idx_t'(line), kid, random_line(), partial_mask()));
      endcase
      if (chance(30)) @(posedge env.ctrl.clk);
    end
    wait_bounded(reqs, what);
  endtask

  task rekey_ptr_storm();
    kid_t src;
    kid_t dst;
    line_idx_t base;
    line_data_t plain[$];
    line_data_t seen[$];
    int lines;
    int admitted;
    int rounds;
    start();
    job_kid(chance(50) ? CIPH_XTS128 : CIPH_XTS256, chance(30), src);
    job_kid(chance(50) ? CIPH_XTS128 : CIPH_XTS256, chance(30), dst);
    lines = 200;
    base = fresh_lines(lines);
    write_batch(base, lines, src, plain);

    // CAP 0
    fw.ime_rekey_share(1, 0, 8);
    start_job(src, dst, base, lines);
    for (int r = 0; r < 3; r++) storm_round(24, 1, $sformatf("CAP 0, round %0d", r));
    if (env.job.admissions.size() != 0)
      tb_fail($sformatf("CAP 0: %0d job lines admitted", env.job.admissions.size()));

    // CONTEXTS 1, with PTR moving under the storm
    fw.ime_rekey_share(1, 64, 1);
    for (int r = 0; r < 6; r++) storm_round(24, 1, $sformatf("CONTEXTS 1, round %0d", r));
    admitted = env.job.admissions.size();
    if (admitted == 0) tb_fail("CONTEXTS 1: the job admitted no line during the storm");
    if (env.job.next_line(base) == job_end()) tb_fail("CONTEXTS 1: the job reached the end before the STOP");

    // a pending STOP, with the job's fetches held at the controller
    fw.ime_rekey_share(1, CAP_WINDOW, 4);
    ds.hold_fetches = 1;
    wait_in_flight(1, "pending STOP");
    job_command(REKEY_CMD_STOP, "pending STOP");
    expect_state(REKEY_RUNNING, 1, "pending STOP");
    for (int r = 0; r < 2; r++) storm_round(24, 0, $sformatf("pending STOP, round %0d", r));
    if (env.job.in_flight == 0) tb_fail("pending STOP: the held job lines ended during the storm");
    ds.hold_fetches = 0;
    wait_stopped(0, 0, "pending STOP");
    expect_job_irq("pending STOP");

    // CAP raised until DONE
    job_command(REKEY_CMD_RESUME, "RESUME");
    rounds = 0;
    while (env.job.next_line(base) != job_end()) begin
      storm_round(16, 1, $sformatf("to DONE, round %0d", rounds));
      rounds++;
    end
    wait_job_done("storm");
    expect_job_irq("storm DONE");
    tb_info($sformatf("%0d job lines admitted with CONTEXTS 1, %0d rounds to DONE", admitted, rounds));
    check_remap_pairs(base, lines, seen, "storm DONE");
    release_job("storm");
    check_batch(base, seen, dst);
  endtask

  // COUNTERS

  task read_port_counters(output bit [31:0] values[8]);
    for (int c = 0; c < 4; c++) begin
      fw.read_ok(REG_PORT0_RD_LINES + 4 * c, values[c]);
      fw.read_ok(REG_PORT1_RD_LINES + 4 * c, values[4+c]);
    end
  endtask

  task expect_port_counters(bit [31:0] kept[8], string what);
    bit [31:0] now[8];
    read_port_counters(now);
    foreach (now[c]) begin
      if (now[c] != kept[c])
        tb_fail($sformatf("%s: port %0d counter %0d went from %0d to %0d with only the job running", what, c / 4,
                          c % 4, kept[c], now[c]));
    end
  endtask

  // STOPPED after the newest hole, which is logged with kid and cause
  task counted_stop(line_idx_t holes[$], err_cause_e cause, kid_t kid, bit [31:0] kept[8], string what);
    line_idx_t seen[$];
    wait_stopped(1, holes.size(), what);
    failed_lines(seen);
    if (seen.size() != holes.size() || seen[$] != holes[$])
      tb_fail($sformatf("%s: %0d failed job lines, the newest %h, expected %0d ending with %h", what, seen.size(),
                        seen.size() ? seen[$] : '0, holes.size(), holes[$]));
    check_holes(holes, what);
    expect_fail_line(1, holes[0], what);
    pop_expect_job(holes[$], cause, kid, what);
    expect_job_irq(what);
    expect_port_counters(kept, what);
  endtask

  task rekey_counters();
    kid_t src;
    kid_t dst;
    line_idx_t base;
    line_idx_t mac_line;
    line_idx_t fetch_line;
    line_idx_t write_line;
    line_idx_t holes[$];
    line_data_t plain[$];
    bit [31:0] kept[8];
    ime_ds_job fetch;
    ime_req reqs[$];
    int lines;
    start();
    job_kid(chance(50) ? CIPH_XTS128 : CIPH_XTS256, 1, src);
    job_kid(chance(50) ? CIPH_XTS128 : CIPH_XTS256, chance(50), dst);
    lines = 100;
    base = fresh_lines(lines);
    write_batch(base, lines, src, plain);
    check_batch(base, plain, src);
    mac_line = base + $urandom_range(12, 4);
    fetch_line = base + $urandom_range(50, 40);
    write_line = base + $urandom_range(85, 75);
    ds.read_error_lines[fetch_line] = 1;
    ds.write_error_lines[write_line] = 1;
    ds.hold_fetch_lines[mac_line] = 1;
    read_port_counters(kept);
    fw.ime_rekey_share(1, CAP_WINDOW, 8);

    // a fetch that fails its MAC under SRC
    start_job(src, dst, base, lines);
    wait_fetch(mac_line, fetch, "MAC");
    ds.tamper_ids[fetch.id] = 1;
    ds.hold_fetch_lines.delete(mac_line);
    holes.push_back(mac_line);
    counted_stop(holes, ERR_MAC, src, kept, "MAC");

    // a fetch the controller fails, then a job write it fails
    job_command(REKEY_CMD_RESUME, "RESUME after MAC");
    holes.push_back(fetch_line);
    counted_stop(holes, ERR_RMW_FETCH, src, kept, "fetch error");
    job_command(REKEY_CMD_RESUME, "RESUME after the fetch error");
    holes.push_back(write_line);
    counted_stop(holes, ERR_DS_WR, dst, kept, "DS_WR");
    job_command(REKEY_CMD_RESUME, "RESUME after DS_WR");
    wait_job(REKEY_DONE, 1, holes.size(), job_end(), "DONE with three holes");
    expect_port_counters(kept, "DONE");
    expect_written(env.job.written, "DONE");
    ds.read_error_lines.delete(fetch_line);
    ds.write_error_lines.delete(write_line);
    release_job("counters");
    for (int i = 0; i < lines; i++) reqs.push_back(up[i%2].read(addr_of(base + i), 0, has_line(holes, base + i) ? src
                                                                                                                 : dst));
    wait_all(reqs);
    foreach (reqs[i]) expect_data(reqs[i], 0, plain[i]);
  endtask

  // HELD ZEROIZE DURING A RANDOM

  task rekey_zeroize_random();
    kid_t src;
    kid_t dst;
    kid_t other;
    kid_t held[2];
    key_op_e ops[3];
    line_idx_t base;
    line_idx_t first;
    line_data_t plain[$];
    line_data_t other_plain[$];
    bit [31:0] status;
    bit slverr;
    bit error;
    bit valid;
    bit integrity;
    cipher_e mode;
    int code;
    start();
    job_kid(chance(50) ? CIPH_XTS128 : CIPH_XTS256, chance(30), src);
    job_kid(chance(50) ? CIPH_XTS128 : CIPH_XTS256, chance(30), dst);
    base = fresh_lines(64);
    write_batch(base, 64, src, plain);
    fw.ime_rekey_share(1, 64, 2);
    start_job(src, dst, base, 64);

    // a RANDOM of another key ID waits for entropy
    other = unused_kid();
    env.ent.stopped = 1;
    fw.start_command(KEY_OP_RANDOM, other, CIPH_XTS256, slverr);
    if (slverr) tb_fail($sformatf("PSLVERR on KEY_CMD RANDOM of kid %0d", other));
    env.wait_cycles(50);
    held = '{src, dst};
    ops = '{KEY_OP_ZEROIZE, KEY_OP_PROGRAM, KEY_OP_RANDOM};
    foreach (held[k]) begin
      foreach (ops[o]) begin
        fw.start_command(ops[o], held[k], CIPH_XTS128, slverr);
        if (!slverr)
          tb_fail($sformatf("%s of held kid %0d was taken while a RANDOM waits for entropy, PSLVERR expected",
                            ops[o].name(), held[k]));
        read_key_status(status);
        if (!status[KEY_STS_BUSY] || status[KEY_STS_KID+:KID_W] != other)
          tb_fail($sformatf("KEY_STS %h after a %s of held kid %0d, expected BUSY with the RANDOM of kid %0d", status,
                            ops[o].name(), held[k], other));
      end
    end

    // the RANDOM goes on once entropy comes
    env.ent.stopped = 0;
    fw.finish_command(other, code, error);
    if (error || code != 0)
      tb_fail($sformatf("RANDOM of kid %0d after a refused ZEROIZE: ERROR %0d CODE %0d", other, error, code));
    pool_mode[other] = CIPH_XTS256;
    fw.ime_key_info(other, valid, mode, integrity);
    if (!valid || mode != CIPH_XTS256) tb_fail($sformatf("KEY_INFO of kid %0d: VALID %0d MODE %s after its RANDOM",
                                                         other, valid, mode_name(mode)));
    foreach (held[k]) begin
      fw.ime_key_info(held[k], valid, mode, integrity);
      if (!valid || mode != pool_mode[held[k]] || integrity != kid_integrity[held[k]])
        tb_fail($sformatf("KEY_INFO of held kid %0d changed after a ZEROIZE that got PSLVERR", held[k]));
    end
    first = fresh_lines(4);
    write_batch(first, 4, other, other_plain);
    check_batch(first, other_plain, other);

    // the job is unaffected
    fw.ime_rekey_share(1, CAP_WINDOW, 8);
    wait_job_done("after the held ZEROIZE");
    release_job("after the held ZEROIZE");
    check_batch(base, plain, dst);
  endtask

  // PARTIAL STROBES

  // Every re-key register written with partial strobes returns PSLVERR and keeps every register as it was
  task strobe_round(bit [3:0] command, string what);
    bit [31:0] kept[16];
    bit [31:0] value;
    bit [3:0] strobes[$];
    for (int r = 0; r < 16; r++) fw.read_ok(REG_REKEY_SRC + 4 * r, kept[r]);
    for (int r = 0; r < 16; r++) begin
      logic [APB_ADDR_W-1:0] addr;
      addr = REG_REKEY_SRC + 4 * r;
      strobes = '{4'h0, 4'h1, 4'h7, 4'(2 * $urandom_range(6, 1) + 1), 4'(2 * $urandom_range(7, 1))};
      foreach (strobes[s]) begin
        bit [31:0] data;
        bit slverr;
        data = addr == REG_REKEY_CTRL ? 32'(command) : $urandom;
        fw.apb.write(addr, data, slverr, strobes[s]);
        if (!slverr)
          tb_fail($sformatf("%s: write of %h to re-key register %h with PSTRB %h returned no PSLVERR", what, data,
                            addr, strobes[s]));
      end
    end
    for (int r = 0; r < 16; r++) begin
      fw.read_ok(REG_REKEY_SRC + 4 * r, value);
      if (value != kept[r])
        tb_fail($sformatf("%s: re-key register %h went from %h to %h after partial-strobe writes", what,
                          REG_REKEY_SRC + 4 * r, kept[r], value));
    end
  endtask

  task rekey_strobe();
    kid_t src;
    kid_t dst;
    line_idx_t base;
    line_data_t plain[$];
    start();
    job_kid(chance(50) ? CIPH_XTS128 : CIPH_XTS256, chance(30), src);
    job_kid(chance(50) ? CIPH_XTS128 : CIPH_XTS256, chance(30), dst);
    base = fresh_lines(32);
    write_batch(base, 32, src, plain);

    // IDLE, with job registers that a START would take
    fw.write_ok(REG_REKEY_SRC, 32'(src));
    fw.write_ok(REG_REKEY_DST, 32'(dst));
    fw.write_ok(REG_REKEY_BASE_LO, base[31:0]);
    fw.write_ok(REG_REKEY_BASE_HI, 32'(base[LINE_IDX_W-1:32]));
    fw.write_ok(REG_REKEY_LINES, 32);
    strobe_round(REKEY_CMD_START, "IDLE");
    expect_state(REKEY_IDLE, 0, "IDLE");

    // RUNNING with CAP 0, so that nothing moves
    fw.ime_rekey_share(1, 0, 8);
    start_job(src, dst, base, 32);
    strobe_round(REKEY_CMD_STOP, "RUNNING");
    expect_state(REKEY_RUNNING, 0, "RUNNING");
    if (env.job.admissions.size() != 0) tb_fail("CAP 0: job lines admitted");

    // DONE
    fw.ime_rekey_share(1, CAP_WINDOW, 8);
    wait_job_done("strobes");
    strobe_round(REKEY_CMD_RELEASE, "DONE");
    expect_state(REKEY_DONE, 0, "DONE");
    release_job("strobes");
    check_batch(base, plain, dst);
    compare_rekey_registers("the end");
  endtask

  // TOP OF THE SPACE

  task rekey_top_of_space();
    kid_t src;
    kid_t dst;
    line_idx_t base;
    line_data_t plain[$];
    line_data_t seen[$];
    int lines;
    start();
    job_kid(chance(50) ? CIPH_XTS128 : CIPH_XTS256, chance(30), src);
    job_kid(chance(50) ? CIPH_XTS128 : CIPH_XTS256, chance(30), dst);
    lines = 32 + $urandom_range(32);
    base = line_idx_t'(REKEY_LINE_TOP - lines);
    write_batch(base, lines, src, plain);
    expect_start_refused(src, dst, base, 32'(lines + 1), REKEY_PAST_TOP, "one line past the top");
    fw.ime_rekey_share(1, CAP_WINDOW, 8);
    start_job(src, dst, base, lines);
    wait_job_done("region ending at the top");
    expect_rekey_value(REG_REKEY_PTR_LO, 0, "PTR at the top");
    expect_rekey_value(REG_REKEY_PTR_HI, 4, "PTR at the top");
    expect_written(lines, "top");
    compare_rekey_registers("DONE at the top");
    expect_job_irq("DONE at the top");
    check_remap_pairs(base, lines, seen, "DONE at the top");
    release_job("top");
    check_batch(base, seen, dst);
  endtask

  // STOP AGAINST THE LAST LINE

  // The end state follows PTR and the lines failed since the last START or RESUME, whatever cycle the STOP
  // met. The last line's fetch fails in kind 1, its write in kind 2.
  task check_end_state(line_idx_t base, longint run_start, string what, output rekey_state_e state);
    bit error;
    int holes;
    rekey_ptr_t ptr;
    line_idx_t failed[$];
    bit run_failed;
    rekey_state_e want;
    fw.ime_rekey_wait(state, error, holes, ptr);
    failed_lines(failed);
    run_failed = 0;
    foreach (env.job.failures[i]) if (env.job.failures[i].cycle >= run_start) run_failed = 1;
    want = ptr == job_end() && !run_failed ? REKEY_DONE : REKEY_STOPPED;
    if (ptr != env.job.next_line(base) || state != want || error != (failed.size() != 0) || holes != failed.size())
      tb_fail($sformatf("%s: ime_rekey_wait gave %s ERROR %0d HOLES %0d PTR %h, expected %s %0d %0d %h", what,
                        state.name(), error, holes, ptr, want.name(), failed.size() != 0, failed.size(),
                        env.job.next_line(base)));
    if (env.job.in_flight != 0)
      tb_fail($sformatf("%s: REKEY_STATUS reads %s with %0d job lines in flight", what, state.name(),
                        env.job.in_flight));
    tb_info($sformatf("%s: %s with PTR %h, %0d holes", what, state.name(), ptr, failed.size()));
  endtask

  task stop_race_round(kid_t src, kid_t dst, int kind, string what);
    line_idx_t base;
    line_idx_t last;
    line_idx_t failed[$];
    line_data_t plain[$];
    ime_req reqs[$];
    rekey_state_e state;
    longint run_start;
    bit popped;
    int lines;
    int runs;
    int lead;
    lines = 24 + $urandom_range(16);
    base = fresh_lines(lines);
    last = base + lines - 1;
    write_batch(base, lines, src, plain);
    fw.ime_rekey_share(1, CAP_WINDOW, $urandom_range(16, 1));
    if (kind == 1) ds.read_error_lines[last] = 1;
    if (kind == 2) ds.write_error_lines[last] = 1;
    run_start = cycle;
    start_job(src, dst, base, lines);

    // STOP around the admission of the last line
    lead = $urandom_range(3);
    while (!env.job.admitted_line(last - lead)) @(posedge env.ctrl.clk);
    env.wait_cycles($urandom_range(12));
    late_stop(what);

    // RESUME until DONE, a RESUME with PTR at the end included
    popped = 0;
    runs = 0;
    forever begin
      check_end_state(base, run_start, $sformatf("%s run %0d", what, runs), state);
      expect_job_irq(what);
      failed_lines(failed);
      if (failed.size() != 0 && !popped) begin
        if (failed.size() != 1 || failed[0] != last)
          tb_fail($sformatf("%s: failed job lines %p, expected the last line %h alone", what, failed, last));
        pop_expect_job(last, kind == 1 ? ERR_RMW_FETCH : ERR_DS_WR, kind == 1 ? src : dst, what);
        check_holes(failed, what);
        popped = 1;
      end
      if (state == REKEY_DONE) break;
      if (++runs > 3) tb_fail($sformatf("%s: still STOPPED after %0d RESUMEs", what, runs));
      run_start = cycle;
      job_command(REKEY_CMD_RESUME, {what, " RESUME"});
    end
    if (kind != 0 && !popped) tb_fail($sformatf("%s: the last line %h did not fail", what, last));
    ds.read_error_lines.delete(last);
    ds.write_error_lines.delete(last);
    release_job(what);
    for (int i = 0; i < lines; i++)
      reqs.push_back(up[i%2].read(addr_of(base + i), 0, base + i == last && popped ? src : dst));
    wait_all(reqs);
    foreach (reqs[i]) expect_data(reqs[i], 0, plain[i]);
  endtask

  task rekey_stop_race();
    kid_t src;
    kid_t dst;
    start();
    job_kid(chance(50) ? CIPH_XTS128 : CIPH_XTS256, chance(30), src);
    job_kid(chance(50) ? CIPH_XTS128 : CIPH_XTS256, chance(30), dst);
    for (int round = 0; round < 9; round++) stop_race_round(src, dst, round % 3, $sformatf("round %0d", round));
  endtask

  // FAILED JOB WRITES

  task rekey_ds_wr();
    start();
    write_fail_case(0);
    write_fail_case(1);
  endtask

  // KEY COMMANDS AFTER FAILED LINES

  localparam int LINE_READ = 0;
  localparam int LINE_WRITE = 1;
  localparam int LINE_MERGE = 2;
  localparam int LINE_EMPTY = 3;
  localparam int REMAP_LINES = 8;
  localparam int END_LATENCY = 60;  // controller latency L of the bound on a key command's end

  kid_t spare_kid;  // unrelated key ID of the commands that follow each failure
  kid_t quiet_kid;  // no integrity
  kid_t mac_kid;  // integrity on
  kid_t remap_src;
  kid_t remap_dst;

  typedef struct {
    int port;
    int op;
    int pair;  // 0 between two key IDs, 1 to key ID 0, 2 from key ID 0
    bit below;  // SRC below PTR served with DST, else DST at or above PTR served with SRC
  } remap_fail_t;

  typedef struct {
    err_cause_e cause;
    int port;
    int op;
    int route;  // 0 no job, 1 SRC below PTR, 2 DST at or above PTR
    int bank;  // bank of a KEY_UE
    bit forwarded;
    bit job;  // the line that fails is a job line
    bit on_dst;  // the bad word of a failed job line is DST's
  } op_fail_t;

  function string line_op_name(int port, int op);
    string name;
    case (op)
      LINE_READ: name = "read";
      LINE_WRITE: name = "full-line write";
      LINE_MERGE: name = "read-modify-write";
      default: name = "empty-mask write";
    endcase
    return $sformatf("port %0d %s", port, name);
  endfunction

  function string bank_name(int bank);
    case (bank)
      BANK_RK2: return "R-K2";
      BANK_RK1D: return "R-K1D";
      BANK_WK2: return "W-K2";
      BANK_WK1: return "W-K1";
      BANK_RMAC: return "R-MAC";
      default: return "W-MAC";
    endcase
  endfunction

  // Only the case of +CASE=<number> runs when it is given, so that one case can be run alone.
  function bit case_wanted(int number);
    int only;
    if (!$value$plusargs("CASE=%d", only)) return 1;
    return number == only;
  endfunction

  // ZEROIZE of the unrelated key ID, then a PROGRAM of it as the next command. The engine is idle by now, so
  // both must end within the bound.
  task spare_commands(string what);
    cipher_e mode;
    bit [255:0] k1;
    bit [255:0] k2;
    expect_key_command(KEY_OP_ZEROIZE, spare_kid, CIPH_BYPASS, {what, ", ZEROIZE of an unrelated key ID"});
    mode = chance(50) ? CIPH_XTS128 : CIPH_XTS256;
    k1 = random_key(mode);
    do k2 = random_key(mode); while (k2 == k1);
    fw.write_key_data(mode, k1, k2);
    expect_key_command(KEY_OP_PROGRAM, spare_kid, mode, {what, ", the next KEY_CMD"});
    pool_mode[spare_kid] = mode;
  endtask

  task end_check_setup();
    start();
    ds.fixed_mode = 1;
    ds.fixed_latency = END_LATENCY;
    spare_kid = unused_kid();
    program_key(spare_kid, chance(50) ? CIPH_XTS128 : CIPH_XTS256);
  endtask

  // A fresh region of SRC lines and a job that is DONE, or STOPPED with PTR inside the region. Returns a
  // line of the region, the job's key ID that an operation on it requests and the one that serves it.
  task remap_region(kid_t src, kid_t dst, bit below, ref line_data_t plain[$], output line_idx_t line,
                    output kid_t requested, output kid_t served, input string what);
    line_idx_t base;
    int contexts;
    base = fresh_lines(REMAP_LINES);
    write_batch(base, REMAP_LINES, src, plain);
    if (below) begin
      fw.ime_rekey_share(1, CAP_WINDOW, 8);
      start_job(src, dst, base, REMAP_LINES);
      wait_job_done(what);
      line = base + $urandom_range(REMAP_LINES - 1);
      requested = src;
      served = dst;
      return;
    end

    // The fetches are held until the STOP is taken, so PTR stops CONTEXTS lines past BASE.
    contexts = $urandom_range(REMAP_LINES / 2, 1);
    fw.ime_rekey_share(1, CAP_WINDOW, contexts);
    ds.hold_fetches = 1;
    start_job(src, dst, base, REMAP_LINES);
    wait_in_flight(contexts, what);
    job_command(REKEY_CMD_STOP, what);
    ds.hold_fetches = 0;
    wait_stopped(0, 0, what);
    line = base + contexts + $urandom_range(REMAP_LINES - contexts - 1);
    requested = dst;
    served = src;
  endtask

  task issue_line_op(int port, int op, line_idx_t line, kid_t kid, output ime_req req);
    line_data_t data;
    data = random_line();
    case (op)
      LINE_READ: req = up[port].read(addr_of(line), 0, kid);
      LINE_WRITE: req = up[port].write_line(addr_of(line), kid, data);
      LINE_MERGE: req = merge_write(line, kid, data, partial_mask());
      default: req = merge_write(line, kid, data, '0);
    endcase
    env.wait_req(req);
  endtask

  // SLVERR with zero data, and the line's one log entry
  task expect_line_failure(ime_req req, kid_t logged, err_cause_e cause, string what);
    expect_resp(req, AXI_RESP_SLVERR);
    if (!req.write && req.r_data[0] != '0)
      tb_fail($sformatf("%s: %s failed with data %s", what, req.describe(), line_text(req.r_data[0])));
    pop_expect(addr_of(line_of(req.addr)), logged, req.port, req.write, cause);
    expect_log_empty(what);
  endtask

  task check_line(line_idx_t line, kid_t kid, line_data_t data);
    ime_req req;
    read_and_wait($urandom_range(1), line, kid, req);
    expect_data(req, 0, data);
  endtask

  // AFTER A REMAPPED LINE FAILED KID_RANGE

  task remap_fail_case(remap_fail_t c, kid_t src, kid_t dst, string what);
    line_data_t plain[$];
    line_idx_t line;
    kid_t requested;
    kid_t served;
    ime_req req;
    bit release_first;
    remap_region(src, dst, c.below, plain, line, requested, served, what);
    fw.ime_port_allow(0, requested, requested);
    fw.ime_port_allow(1, requested, requested);
    ds.forbid_line(line);
    issue_line_op(c.port, c.op, line, requested, req);
    expect_line_failure(req, served, ERR_KID_RANGE, what);
    ds.forbidden.delete(line);
    fw.ime_port_allow(0, 0, NUM_KIDS - 1);
    fw.ime_port_allow(1, 0, NUM_KIDS - 1);

    release_first = chance(50);
    if (release_first) release_job(what);
    spare_commands(what);
    if (!release_first) release_job(what);
    check_line(line, served, plain[line-job_base]);
  endtask

  task key_cmd_after_remap_fail();
    string pair_names[3];
    kid_t srcs[3];
    kid_t dsts[3];
    remap_fail_t cases[$];
    string labels[$];
    int order[$];
    int count;
    end_check_setup();
    pair_names = '{"between two key IDs", "to key ID 0", "from key ID 0"};
    job_kid(chance(50) ? CIPH_XTS128 : CIPH_XTS256, chance(30), srcs[0]);
    job_kid(chance(50) ? CIPH_XTS128 : CIPH_XTS256, chance(30), dsts[0]);
    job_kid(chance(50) ? CIPH_XTS128 : CIPH_XTS256, chance(30), srcs[1]);
    dsts[1] = 0;
    srcs[2] = 0;
    job_kid(chance(50) ? CIPH_XTS128 : CIPH_XTS256, chance(30), dsts[2]);

    // every pair, direction, port and line kind the port takes
    count = 0;
    for (int pair = 0; pair < 3; pair++) begin
      for (int below = 1; below >= 0; below--) begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          for (int op = LINE_READ; op <= LINE_EMPTY; op++) begin
            remap_fail_t c;
            if (port == PORT_COH && op >= LINE_MERGE) continue;
            c.port = port;
            c.op = op;
            c.pair = pair;
            c.below = below[0];
            if (case_wanted(count)) begin
              string direction;
              if (below) direction = "SRC below PTR";
              else direction = "DST at or above PTR";
              cases.push_back(c);
              labels.push_back($sformatf("case %0d, %s, %s, job %s (%0d to %0d)", count, line_op_name(port, op),
                                         direction, pair_names[pair], srcs[pair], dsts[pair]));
            end
            count++;
          end
        end
      end
    end
    if (cases.size() == 0) tb_fail("+CASE names no case");

    // in an order of the seed's
    foreach (cases[i]) order.push_back(i);
    order.shuffle();
    foreach (order[n]) begin
      remap_fail_t c;
      c = cases[order[n]];
      tb_info(labels[order[n]]);
      remap_fail_case(c, srcs[c.pair], dsts[c.pair], labels[order[n]]);
    end
    $display("FIGURE key_cmd_after_remap_fail_cases %0d", cases.size());
  endtask

  // AFTER OTHER FAILED LINES

  function op_fail_t failure(err_cause_e cause, int port, int op, int route = 0, int bank = 0);
    op_fail_t c;
    c.cause = cause;
    c.port = port;
    c.op = op;
    c.route = route;
    c.bank = bank;
    c.forwarded = 0;
    c.job = 0;
    c.on_dst = 0;
    return c;
  endfunction

  function op_fail_t job_failure(err_cause_e cause, int bank = 0, bit on_dst = 0);
    op_fail_t c;
    c = failure(cause, 0, LINE_MERGE, 0, bank);
    c.job = 1;
    c.on_dst = on_dst;
    return c;
  endfunction

  function string cause_name(err_cause_e cause);
    string name;
    name = cause.name();
    return name.substr(4, name.len() - 1);
  endfunction

  function string failure_name(op_fail_t c);
    string name;
    if (c.job) begin
      name = $sformatf("job line %s", cause_name(c.cause));
      if (c.cause == ERR_KEY_UE) name = $sformatf("%s on %s's %s word", name, c.on_dst ? "DST" : "SRC",
                                                  bank_name(c.bank));
      return name;
    end
    name = $sformatf("%s %s", line_op_name(c.port, c.op), cause_name(c.cause));
    if (c.cause == ERR_KEY_UE) name = $sformatf("%s on %s", name, bank_name(c.bank));
    if (c.forwarded && c.op == LINE_READ) name = {name, ", forwarded read"};
    if (c.forwarded && c.op != LINE_READ) name = {name, ", after a read forwarded from it"};
    if (c.route == 1) name = {name, ", SRC below PTR"};
    if (c.route == 2) name = {name, ", DST at or above PTR"};
    return name;
  endfunction

  // A controller error or a MAC mismatch on a line of one key ID, or of a job's key ID under the remap
  task host_failure_case(op_fail_t c, string what);
    line_data_t plain[$];
    line_data_t old_data;
    line_idx_t line;
    kid_t requested;
    kid_t served;
    ime_req req;
    int flipped;
    bit release_first;
    if (c.route == 0) begin
      requested = (c.cause == ERR_MAC || chance(50)) ? mac_kid : quiet_kid;
      served = requested;
      line = fresh_lines(1);
      old_data = random_line();
      write_and_wait($urandom_range(1), line, requested, old_data, req);
      expect_resp(req, AXI_RESP_OKAY);
    end else begin
      remap_region(remap_src, remap_dst, c.route == 1, plain, line, requested, served, what);
      old_data = plain[line-job_base];
    end

    case (c.cause)
      ERR_DS_RD, ERR_RMW_FETCH: ds.read_error_lines[line] = 1;
      ERR_DS_WR: ds.write_error_lines[line] = 1;
      default: begin
        flipped = $urandom_range(LINE_W - 1);
        ds.flip_data_bit(line, flipped);
      end
    endcase
    if (c.op == LINE_MERGE && c.cause != ERR_DS_WR) ds.forbidden_writes[line] = 1;
    issue_line_op(c.port, c.op, line, requested, req);
    expect_line_failure(req, served, c.cause, what);
    ds.read_error_lines.delete(line);
    ds.write_error_lines.delete(line);
    ds.forbidden_writes.delete(line);
    if (c.cause == ERR_MAC) ds.flip_data_bit(line, flipped);

    // The controller drops a write that it answers with an error, so every case leaves the old line.
    release_first = chance(50);
    if (c.route != 0 && release_first) release_job(what);
    spare_commands(what);
    if (c.route != 0 && !release_first) release_job(what);
    check_line(line, served, old_data);
  endtask

  // An uncorrectable word of the bank in a key ID of its own
  task key_word_failure_case(op_fail_t c, string what);
    kid_t kid;
    line_idx_t line;
    line_data_t old_data;
    ime_req req;
    kid = unused_kid();
    mac_key(kid, chance(50) ? CIPH_XTS128 : CIPH_XTS256, c.bank == BANK_RMAC || c.bank == BANK_WMAC || chance(30));
    line = fresh_lines(1);
    old_data = random_line();
    write_and_wait($urandom_range(1), line, kid, old_data, req);
    expect_resp(req, AXI_RESP_OKAY);
    double_flip(c.bank, kid);
    if (c.op == LINE_READ && c.bank == BANK_RK2) ds.forbid_line(line);
    if (c.op != LINE_READ) ds.forbidden_writes[line] = 1;
    issue_line_op(c.port, c.op, line, kid, req);
    expect_line_failure(req, kid, ERR_KEY_UE, what);
    ds.forbidden.delete(line);
    ds.forbidden_writes.delete(line);
    spare_commands(what);

    // a bad word on the write side leaves reads of the line working
    if (c.bank == BANK_WK2 || c.bank == BANK_WK1 || c.bank == BANK_WMAC) check_line(line, kid, old_data);
  endtask

  // A full-line write whose B the controller holds, and a read of its line from the other port once it has
  // been issued. Either the read fails on its R-K2 word, or the write fails with DS_WR after the read has
  // taken its data.
  task forwarded_failure_case(op_fail_t c, string what);
    kid_t kid;
    line_idx_t line;
    line_data_t old_data;
    line_data_t data;
    ime_req write_req;
    ime_req read_req;
    int write_port;
    int read_port;
    int reads_before;
    longint start;
    kid = unused_kid();
    mac_key(kid, chance(50) ? CIPH_XTS128 : CIPH_XTS256, chance(30));
    line = fresh_lines(1);
    old_data = random_line();
    write_and_wait($urandom_range(1), line, kid, old_data, write_req);
    expect_resp(write_req, AXI_RESP_OKAY);
    write_port = c.op == LINE_READ ? 1 - c.port : c.port;
    read_port = 1 - write_port;
    if (c.cause == ERR_KEY_UE) double_flip(BANK_RK2, kid);
    else ds.write_error_lines[line] = 1;

    ds.hold_write_b_lines[line] = 1;
    data = random_line();
    write_req = up[write_port].write_line(addr_of(line), kid, data);
    raw_wait_issued(line, write_req);
    reads_before = ds.reads_of(line);
    read_req = up[read_port].read(addr_of(line), 0, kid, raw_free_read_id(read_port));
    start = cycle;
    while (!read_req.done && cycle - start < 80) @(posedge env.ctrl.clk);
    ds.hold_write_b_lines.delete(line);
    env.wait_req(write_req);
    env.wait_req(read_req);
    ds.write_error_lines.delete(line);
    if (ds.reads_of(line) != reads_before)
      tb_fail($sformatf("%s: %s behind a write in the engine sent an AR", what, read_req.describe()));

    if (c.cause == ERR_KEY_UE) begin
      expect_resp(write_req, AXI_RESP_OKAY);
      expect_line_failure(read_req, kid, ERR_KEY_UE, what);
      spare_commands(what);
      return;
    end
    expect_data(read_req, 0, data);
    expect_line_failure(write_req, kid, ERR_DS_WR, what);
    spare_commands(what);
    check_line(line, kid, old_data);
  endtask

  // Requests that fail at their handshake, each still one admitted line op
  task handshake_failure_case(op_fail_t c, string what);
    line_idx_t line;
    line_data_t beats[$];
    line_mask_t masks[$];
    kid_t kid;
    int len;
    int burst;
    ime_req req;
    line = fresh_lines(2);
    ds.forbid_line(line);
    ds.forbid_line(line + 1);
    kid = c.cause == ERR_KID_INVALID ? unused_kid() : quiet_kid;
    if (c.cause == ERR_KID_RANGE) fw.ime_port_allow(c.port, 0, 0);

    // unsupported as a two-beat coherent read, a partial coherent write and FIXED bursts on the I/O port
    len = 0;
    burst = AXI_BURST_INCR;
    if (c.cause == ERR_UNSUPPORTED && c.port == PORT_COH && c.op == LINE_READ) len = 1;
    if (c.cause == ERR_UNSUPPORTED && c.port == PORT_IO) burst = AXI_BURST_FIXED;
    if (c.op == LINE_READ) begin
      req = up[c.port].read(addr_of(line), len, kid, -1, AXI_SIZE_LINE, burst);
    end else begin
      beats.push_back(random_line());
      masks.push_back(c.cause == ERR_UNSUPPORTED && c.port == PORT_COH ? partial_mask() : '1);
      req = up[c.port].write(addr_of(line), 0, kid, beats, masks, -1, AXI_SIZE_LINE, burst);
    end
    env.wait_req(req);
    expect_resp(req, AXI_RESP_SLVERR);
    if (!req.write && req.r_beats != req.beats())
      tb_fail($sformatf("%s: %s returned %0d beats", what, req.describe(), req.r_beats));
    pop_expect_request(req, c.cause);
    expect_log_empty(what);
    if (c.cause == ERR_KID_RANGE) fw.ime_port_allow(c.port, 0, NUM_KIDS - 1);
    ds.forbidden.delete(line);
    ds.forbidden.delete(line + 1);
    spare_commands(what);
  endtask

  // One job line fails and the job stops with it as its one hole. A bad key word would fail every line in
  // flight, so the job holds one line at a time for it.
  task job_failure_case(op_fail_t c, string what);
    kid_t src;
    kid_t dst;
    kid_t logged;
    line_idx_t base;
    line_idx_t hole;
    line_idx_t holes[$];
    line_data_t plain[$];
    ime_req reqs[$];
    rekey_ptr_t ptr;
    int flipped;
    bit release_first;
    job_kid(chance(50) ? CIPH_XTS128 : CIPH_XTS256,
            c.cause == ERR_MAC || (!c.on_dst && c.bank == BANK_RMAC) || chance(30), src);
    job_kid(chance(50) ? CIPH_XTS128 : CIPH_XTS256, (c.on_dst && c.bank == BANK_WMAC) || chance(30), dst);
    base = fresh_lines(REMAP_LINES);
    write_batch(base, REMAP_LINES, src, plain);
    if (c.cause == ERR_KEY_UE) begin
      hole = base;
      fw.ime_rekey_share(1, CAP_WINDOW, 1);
      double_flip(c.bank, c.on_dst ? dst : src);
    end else begin
      hole = base + $urandom_range(REMAP_LINES - 1);
      fw.ime_rekey_share(1, CAP_WINDOW, $urandom_range(REMAP_LINES, 1));
    end
    case (c.cause)
      ERR_RMW_FETCH: ds.read_error_lines[hole] = 1;
      ERR_DS_WR: ds.write_error_lines[hole] = 1;
      ERR_MAC: begin
        flipped = $urandom_range(LINE_W - 1);
        ds.flip_data_bit(hole, flipped);
      end
      default: ;
    endcase

    start_job(src, dst, base, REMAP_LINES);
    wait_stopped(1, 1, what);
    failed_lines(holes);
    if (holes.size() != 1 || holes[0] != hole)
      tb_fail($sformatf("%s: %0d failed job lines, expected line %h alone", what, holes.size(), hole));
    logged = (c.cause == ERR_DS_WR || (c.cause == ERR_KEY_UE && c.on_dst)) ? dst : src;
    pop_expect_job(hole, c.cause, logged, what);
    expect_log_empty(what);
    ds.read_error_lines.delete(hole);
    ds.write_error_lines.delete(hole);
    if (c.cause == ERR_MAC) ds.flip_data_bit(hole, flipped);
    ptr = env.job.next_line(base);

    release_first = chance(50);
    if (release_first) release_job(what);
    spare_commands(what);
    if (!release_first) release_job(what);

    // The hole and the lines from PTR on kept SRC and the rest went to DST. A bad read word of SRC leaves
    // them unreadable.
    if (c.cause == ERR_KEY_UE && !c.on_dst && c.bank != BANK_WK2) return;
    for (int i = 0; i < REMAP_LINES; i++)
      reqs.push_back(up[i%2].read(addr_of(base + i), 0, (base + i == hole || base + i >= ptr) ? src : dst));
    wait_all(reqs);
    foreach (reqs[i]) expect_data(reqs[i], 0, plain[i]);
  endtask

  task key_cmd_after_op_failures();
    int read_banks[3];
    int write_banks[3];
    int merge_banks[5];
    op_fail_t all[$];
    op_fail_t cases[$];
    string labels[$];
    int order[$];
    end_check_setup();
    read_banks = '{BANK_RK2, BANK_RK1D, BANK_RMAC};
    write_banks = '{BANK_WK2, BANK_WK1, BANK_WMAC};
    merge_banks = '{BANK_WK2, BANK_RK1D, BANK_WK1, BANK_RMAC, BANK_WMAC};
    quiet_kid = unused_kid();
    mac_key(quiet_kid, chance(50) ? CIPH_XTS128 : CIPH_XTS256, 0);
    mac_kid = unused_kid();
    mac_key(mac_kid, chance(50) ? CIPH_XTS128 : CIPH_XTS256, 1);
    job_kid(chance(50) ? CIPH_XTS128 : CIPH_XTS256, 1, remap_src);
    job_kid(chance(50) ? CIPH_XTS128 : CIPH_XTS256, 1, remap_dst);

    // controller errors and MAC mismatches, without a job and remapped both ways
    for (int route = 0; route < 3; route++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        all.push_back(failure(ERR_DS_RD, port, LINE_READ, route));
        all.push_back(failure(ERR_DS_WR, port, LINE_WRITE, route));
        all.push_back(failure(ERR_MAC, port, LINE_READ, route));
      end
      all.push_back(failure(ERR_RMW_FETCH, PORT_IO, LINE_MERGE, route));
      all.push_back(failure(ERR_DS_WR, PORT_IO, LINE_MERGE, route));
      all.push_back(failure(ERR_MAC, PORT_IO, LINE_MERGE, route));
    end

    // uncorrectable key words of every bank each line kind reads
    for (int port = 0; port < NUM_PORTS; port++) begin
      foreach (read_banks[b]) all.push_back(failure(ERR_KEY_UE, port, LINE_READ, 0, read_banks[b]));
      foreach (write_banks[b]) all.push_back(failure(ERR_KEY_UE, port, LINE_WRITE, 0, write_banks[b]));
    end
    foreach (merge_banks[b]) all.push_back(failure(ERR_KEY_UE, PORT_IO, LINE_MERGE, 0, merge_banks[b]));

    // forwarding
    for (int port = 0; port < NUM_PORTS; port++) begin
      op_fail_t c;
      c = failure(ERR_KEY_UE, port, LINE_READ, 0, BANK_RK2);
      c.forwarded = 1;
      all.push_back(c);
      c = failure(ERR_DS_WR, port, LINE_WRITE);
      c.forwarded = 1;
      all.push_back(c);
    end

    // handshake failures
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int op = LINE_READ; op <= LINE_WRITE; op++) begin
        all.push_back(failure(ERR_KID_INVALID, port, op));
        all.push_back(failure(ERR_KID_RANGE, port, op));
        all.push_back(failure(ERR_UNSUPPORTED, port, op));
      end
    end

    // job lines
    all.push_back(job_failure(ERR_RMW_FETCH));
    all.push_back(job_failure(ERR_MAC));
    all.push_back(job_failure(ERR_DS_WR));
    foreach (read_banks[b]) begin
      if (read_banks[b] != BANK_RK2) all.push_back(job_failure(ERR_KEY_UE, read_banks[b], 0));
    end
    all.push_back(job_failure(ERR_KEY_UE, BANK_WK2, 0));
    foreach (write_banks[b]) all.push_back(job_failure(ERR_KEY_UE, write_banks[b], 1));

    foreach (all[i]) begin
      if (!case_wanted(i)) continue;
      cases.push_back(all[i]);
      labels.push_back($sformatf("case %0d, %s", i, failure_name(all[i])));
    end
    if (cases.size() == 0) tb_fail("+CASE names no case");

    // in an order of the seed's
    foreach (cases[i]) order.push_back(i);
    order.shuffle();
    foreach (order[n]) begin
      op_fail_t c;
      string what;
      c = cases[order[n]];
      what = labels[order[n]];
      tb_info(what);
      if (c.job) job_failure_case(c, what);
      else if (c.forwarded) forwarded_failure_case(c, what);
      else if (c.cause == ERR_KEY_UE) key_word_failure_case(c, what);
      else if (c.cause inside {ERR_KID_INVALID, ERR_KID_RANGE, ERR_UNSUPPORTED}) handshake_failure_case(c, what);
      else host_failure_case(c, what);
    end
    $display("FIGURE key_cmd_after_op_failures_cases %0d", cases.size());
  endtask
