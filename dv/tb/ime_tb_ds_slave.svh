class ime_ds_job;
  ds_id_t id;
  addr_t addr;
  longint due;
  bit error;
endclass

class ime_ds_event;
  longint cycle;
  string channel;  // AR, AW, R or B
  ds_id_t id;
  addr_t addr;
endclass

class ime_ds_slave;
  virtual ime_ds_if vif;
  ime_scoreboard sb;
  ime_dram dram;

  // timing knobs
  bit fixed_mode;  // constant latency, in order, no backpressure
  int fixed_latency = 60;
  int latency_min = 8;
  int latency_max = 80;
  int ar_ready_rate = 80;
  int aw_ready_rate = 80;
  int w_ready_rate = 80;
  int r_gap = 10;
  int b_gap = 10;

  // error injection and address checks
  bit read_error_lines[line_idx_t];
  bit write_error_lines[line_idx_t];
  int read_error_rate;
  int write_error_rate;
  bit forbidden[line_idx_t];
  bit forbidden_writes[line_idx_t];
  bit hazard_check = 1;
  bit hold_fetches;  // merge fetches get no R until cleared
  bit hold_merge_b;  // merge writes get no B until cleared
  bit hold_read_lines[line_idx_t];  // plain reads of these lines get no R until cleared
  bit hold_fetch_lines[line_idx_t];  // merge fetches of these lines get no R until cleared
  bit hold_all_reads;  // reads and merge fetches get no R unless their ID is released
  bit hold_write_b_lines[line_idx_t];  // plain writes of these lines get no B until cleared
  bit hold_all_write_b;  // plain writes get no B until cleared
  int pass_write_b[line_idx_t];  // held B of these lines that may go all the same, oldest first
  bit release_ids[ds_id_t];
  bit tamper_ids[ds_id_t];  // the R of these IDs carries one flipped ciphertext bit, the stored line is kept

  // WUSER seen on controller writes
  longint wuser_nonzero;
  longint wuser_zero;

  // handshakes at the controller, kept while log_events is set
  bit log_events;
  ime_ds_event events[$];

  // plain reads taken per line, so a test sees which reads were forwarded
  int reads_taken[line_idx_t];
  longint reads_taken_total;
  longint w_taken[line_idx_t];  // last cycle a plain write's W was taken

  // merge IDs at the controller
  int merges_out;
  int merges_out_peak;

  ime_ds_job read_jobs[$];
  ime_ds_job b_jobs[$];
  ime_ds_job aw_waiting[$];  // AW taken, W not yet
  line_data_t w_early_data[$];  // W taken ahead of its AW
  bit [MAC_W-1:0] w_early_user[$];
  int reads_in_flight[line_idx_t];
  int writes_in_flight[line_idx_t];
  bit ids_out[ds_id_t];
  ime_ds_job r_current;
  ime_ds_job b_current;
  line_data_t r_data;
  bit [MAC_W-1:0] r_user;
  bit r_tampered;
  bit ar_ready;
  bit aw_ready;
  bit w_ready;
  bit r_valid;
  bit b_valid;

  // timing seen by the latency test
  longint last_r_cycle = -1;
  longint w_valid_since = -1;
  longint last_w_valid_first = -1;

  function new(virtual ime_ds_if vif, ime_scoreboard sb, ime_dram dram);
    this.vif = vif;
    this.sb = sb;
    this.dram = dram;
  endfunction

  function void set_backpressure(int ready_rate, int gap);
    ar_ready_rate = ready_rate;
    aw_ready_rate = ready_rate;
    w_ready_rate = ready_rate;
    r_gap = gap;
    b_gap = gap;
  endfunction

  function bit idle_writes();
    return b_jobs.size() == 0 && aw_waiting.size() == 0 && w_early_data.size() == 0 && !b_valid;
  endfunction

  function bit idle();
    return read_jobs.size() == 0 && !r_valid && idle_writes();
  endfunction

  function void forbid_line(line_idx_t line);
    forbidden[line] = 1;
  endfunction

  // TAMPERING

  // The stored line and its MAC change as if DRAM were attacked. The reference model is told, so
  // that it still checks every R beat against what the controller holds. A line must be idle here.
  function void store(line_idx_t line, line_data_t data, bit [MAC_W-1:0] user);
    if ((reads_in_flight.exists(line) && reads_in_flight[line] != 0) ||
        (writes_in_flight.exists(line) && writes_in_flight[line] != 0))
      tb_fail($sformatf("bench error: line %h tampered with while the controller serves it", line));
    dram.write(line, data, user);
    model_ds_store({line, 6'd0}, data, int'(user));
  endfunction

  function void flip_data_bit(line_idx_t line, int bit_index);
    line_data_t data;
    data = dram.read(line);
    data[bit_index] = ~data[bit_index];
    store(line, data, dram.read_mac(line));
  endfunction

  function void flip_mac_bit(line_idx_t line, int bit_index);
    bit [MAC_W-1:0] user;
    user = dram.read_mac(line);
    user[bit_index] = ~user[bit_index];
    store(line, dram.read(line), user);
  endfunction

  function void swap_lines(line_idx_t first, line_idx_t second);
    line_data_t data;
    bit [MAC_W-1:0] user;
    data = dram.read(first);
    user = dram.read_mac(first);
    store(first, dram.read(second), dram.read_mac(second));
    store(second, data, user);
  endfunction

  // Puts back the version written age writes before the current one, with its MAC
  function void replay(line_idx_t line, int age = 1);
    int count;
    count = dram.versions(line);
    if (age < 1 || age > count)
      tb_fail($sformatf("bench error: line %h has %0d older versions, %0d asked for", line, count, age));
    store(line, dram.old_data[line][count-age], dram.old_mac[line][count-age]);
  endfunction

  // CYCLE STEP

  function void step();
    if (!vif.rst_n) begin
      read_jobs.delete();
      b_jobs.delete();
      merges_out = 0;
      aw_waiting.delete();
      w_early_data.delete();
      w_early_user.delete();
      reads_in_flight.delete();
      writes_in_flight.delete();
      ids_out.delete();
      r_current = null;
      b_current = null;
      ar_ready = 0;
      aw_ready = 0;
      w_ready = 0;
      r_valid = 0;
      r_tampered = 0;
      b_valid = 0;
      w_valid_since = -1;
      drive();
      return;
    end
    observe();
    plan();
    drive();
  endfunction

  function void check_request(string channel, ds_id_t id, addr_t addr, bit [AXI_LEN_W-1:0] len,
                              bit [AXI_SIZE_W-1:0] size, bit [AXI_BURST_W-1:0] burst);
    if (len != 0 || size != AXI_SIZE_LINE || burst != AXI_BURST_INCR || addr[5:0] != 0)
      tb_fail($sformatf("controller %s ID %h addr %h len %0d size %0d burst %0d is not one aligned line",
                        channel, id, addr, len, size, burst));
    if (forbidden.exists(line_of(addr)))
      tb_fail($sformatf("controller %s ID %h reached forbidden line %h", channel, id, line_of(addr)));
    if (ids_out.exists(id)) tb_fail($sformatf("controller %s ID %h while that ID is outstanding", channel, id));
    ids_out[id] = 1;
    if (is_merge(id)) begin
      merges_out++;
      if (merges_out > merges_out_peak) merges_out_peak = merges_out;
    end
  endfunction

  function void observe();
    if (vif.wvalid && w_valid_since < 0) w_valid_since = cycle;

    if (ar_ready && vif.arvalid) begin
      ime_ds_job job;
      line_idx_t line;
      check_request("AR", vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst);
      line = line_of(vif.araddr);
      if (hazard_check && writes_in_flight.exists(line) && writes_in_flight[line] != 0)
        tb_fail($sformatf("controller AR ID %h for line %h while a write of that line is in flight", vif.arid, line));
      reads_in_flight[line] = reads_in_flight.exists(line) ? reads_in_flight[line] + 1 : 1;
      if (!is_merge(vif.arid)) begin
        reads_taken[line] = reads_taken.exists(line) ? reads_taken[line] + 1 : 1;
        reads_taken_total++;
      end
      job = new();
      job.id = vif.arid;
      job.addr = vif.araddr;
      job.due = cycle + pick_latency() - 1;
      job.error = read_error_lines.exists(line) || chance(read_error_rate);
      read_jobs.push_back(job);
      note("AR", vif.arid, vif.araddr);
    end

    if (aw_ready && vif.awvalid) begin
      ime_ds_job job;
      line_idx_t line;
      check_request("AW", vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst);
      line = line_of(vif.awaddr);
      if (forbidden_writes.exists(line)) tb_fail($sformatf("controller AW ID %h wrote line %h, which must keep its data",
                                                           vif.awid, line));
      if (hazard_check && ((reads_in_flight.exists(line) && reads_in_flight[line] != 0) ||
                           (writes_in_flight.exists(line) && writes_in_flight[line] != 0)))
        tb_fail($sformatf("controller AW ID %h for line %h while an older operation of that line is in flight",
                          vif.awid, line));
      writes_in_flight[line] = writes_in_flight.exists(line) ? writes_in_flight[line] + 1 : 1;
      job = new();
      job.id = vif.awid;
      job.addr = vif.awaddr;
      job.error = write_error_lines.exists(line) || chance(write_error_rate);
      aw_waiting.push_back(job);
      note("AW", vif.awid, vif.awaddr);
    end

    if (w_ready && vif.wvalid) begin
      if (vif.wstrb != '1 || !vif.wlast)
        tb_fail($sformatf("controller W with WSTRB %h WLAST %0d", vif.wstrb, vif.wlast));
      if (aw_waiting.size() == 0 && !vif.awvalid) tb_fail("controller W before its AW");
      w_early_data.push_back(vif.wdata);
      w_early_user.push_back(vif.wuser);
      last_w_valid_first = w_valid_since;
      w_valid_since = -1;
    end

    // Pair W beats with their AWs in order.
    while (aw_waiting.size() != 0 && w_early_data.size() != 0) begin
      ime_ds_job job;
      line_data_t data;
      bit [MAC_W-1:0] user;
      job = aw_waiting.pop_front();
      data = w_early_data.pop_front();
      user = w_early_user.pop_front();
      if (user != 0) wuser_nonzero++;
      else wuser_zero++;
      sb.ds_write(job.id, job.addr, data, user, job.error);
      if (!is_merge(job.id)) w_taken[line_of(job.addr)] = cycle;
      if (!job.error) dram.write(line_of(job.addr), data, user);
      job.due = cycle + pick_latency() - 1;
      b_jobs.push_back(job);
    end

    if (r_valid && vif.rready) begin
      line_idx_t line;
      line = line_of(r_current.addr);
      sb.ds_read_response(r_current.id, r_current.addr, r_data, r_user,
                          r_current.error ? AXI_RESP_SLVERR : AXI_RESP_OKAY);
      note("R", r_current.id, r_current.addr);
      if (r_tampered) model_ds_store(r_current.addr, dram.read(line), int'(dram.read_mac(line)));
      r_tampered = 0;
      reads_in_flight[line]--;
      ids_out.delete(r_current.id);
      if (is_merge(r_current.id)) merges_out--;
      r_valid = 0;
      r_current = null;
      last_r_cycle = cycle;
    end

    if (b_valid && vif.bready) begin
      line_idx_t line;
      line = line_of(b_current.addr);
      sb.ds_write_response(b_current.id);
      note("B", b_current.id, b_current.addr);
      writes_in_flight[line]--;
      ids_out.delete(b_current.id);
      if (is_merge(b_current.id)) merges_out--;
      b_valid = 0;
      b_current = null;
    end
  endfunction

  function void note(string channel, ds_id_t id, addr_t addr);
    ime_ds_event event_seen;
    if (!log_events) return;
    event_seen = new();
    event_seen.cycle = cycle;
    event_seen.channel = channel;
    event_seen.id = id;
    event_seen.addr = addr;
    events.push_back(event_seen);
  endfunction

  // First logged handshake of a channel and ID kind on a line at or after a cycle, -1 if none
  function longint first_event(string channel, ds_kind_e kind, line_idx_t line, longint since);
    foreach (events[i]) begin
      if (events[i].cycle >= since && events[i].channel == channel && events[i].id[DS_ID_W-1-:DS_KIND_W] == kind &&
          line_of(events[i].addr) == line)
        return events[i].cycle;
    end
    return -1;
  endfunction

  function int reads_of(line_idx_t line);
    return reads_taken.exists(line) ? reads_taken[line] : 0;
  endfunction

  // A write of the line, plain or merge, has its W at the controller and waits for its B
  function bit write_waiting(line_idx_t line, bit merge = 0);
    foreach (b_jobs[i]) if (line_of(b_jobs[i].addr) == line && is_merge(b_jobs[i].id) == merge) return 1;
    return b_valid && line_of(b_current.addr) == line && is_merge(b_current.id) == merge;
  endfunction

  // The write's AW has been taken, with or without its W
  function bit write_issued(line_idx_t line, bit merge = 0);
    foreach (aw_waiting[i]) if (line_of(aw_waiting[i].addr) == line && is_merge(aw_waiting[i].id) == merge) return 1;
    return write_waiting(line, merge);
  endfunction

  function int writes_waiting();
    return b_jobs.size() + b_valid;
  endfunction

  function int reads_waiting();
    return read_jobs.size() + r_valid;
  endfunction

  function bit is_merge(ds_id_t id);
    return id[DS_ID_W-1-:DS_KIND_W] == DS_KIND_RMW;
  endfunction

  function int fetches_waiting();
    int count;
    count = 0;
    foreach (read_jobs[i]) if (is_merge(read_jobs[i].id)) count++;
    return count;
  endfunction

  // Merge fetch of the line taken by the controller and not yet answered, null if none
  function ime_ds_job waiting_fetch(line_idx_t line);
    foreach (read_jobs[i]) if (is_merge(read_jobs[i].id) && line_of(read_jobs[i].addr) == line) return read_jobs[i];
    return null;
  endfunction

  function int pick_latency();
    return fixed_mode ? fixed_latency : $urandom_range(latency_max, latency_min);
  endfunction

  // Pick a due job, at random unless in fixed mode. The IDs are unique, so any due job may go.
  function ime_ds_job pick(ref ime_ds_job jobs[$], input bit reads = 0);
    int due[$];
    int choice;
    ime_ds_job job;
    foreach (jobs[i]) begin
      if (reads && hold_fetches && is_merge(jobs[i].id)) continue;
      if (reads && !is_merge(jobs[i].id) && hold_read_lines.exists(line_of(jobs[i].addr))) continue;
      if (reads && is_merge(jobs[i].id) && hold_fetch_lines.exists(line_of(jobs[i].addr))) continue;
      if (reads && hold_all_reads && !release_ids.exists(jobs[i].id)) continue;
      if (!reads && hold_merge_b && is_merge(jobs[i].id)) continue;
      if (!reads && !is_merge(jobs[i].id) && (hold_all_write_b || hold_write_b_lines.exists(line_of(jobs[i].addr))) &&
          !(pass_write_b.exists(line_of(jobs[i].addr)) && pass_write_b[line_of(jobs[i].addr)] > 0))
        continue;
      if (jobs[i].due <= cycle) due.push_back(i);
    end
    if (due.size() == 0) return null;
    choice = fixed_mode ? due[0] : due[$urandom_range(due.size() - 1)];
    job = jobs[choice];
    jobs.delete(choice);
    if (!reads && pass_write_b.exists(line_of(job.addr)) && pass_write_b[line_of(job.addr)] > 0)
      pass_write_b[line_of(job.addr)]--;
    return job;
  endfunction

  function void plan();
    ar_ready = fixed_mode || chance(ar_ready_rate);
    aw_ready = fixed_mode || chance(aw_ready_rate);
    w_ready = fixed_mode || chance(w_ready_rate);
    if (!r_valid && (fixed_mode || !chance(r_gap))) begin
      r_current = pick(read_jobs, 1);
      if (r_current != null) begin
        r_valid = 1;
        r_data = r_current.error ? random_line() : dram.read(line_of(r_current.addr));
        r_user = r_current.error ? MAC_W'($urandom) : dram.read_mac(line_of(r_current.addr));

        // The model sees the tampered line as stored until the R handshake, then the real one again.
        if (!r_current.error && tamper_ids.exists(r_current.id)) begin
          r_data[$urandom_range(LINE_W-1)] ^= 1'b1;
          r_tampered = 1;
          tamper_ids.delete(r_current.id);
          model_ds_store(r_current.addr, r_data, int'(r_user));
        end
      end
    end
    if (!b_valid && (fixed_mode || !chance(b_gap))) begin
      b_current = pick(b_jobs);
      if (b_current != null) b_valid = 1;
    end
  endfunction

  function void drive();
    vif.arready <= ar_ready;
    vif.awready <= aw_ready;
    vif.wready <= w_ready;
    vif.rvalid <= r_valid;
    if (r_valid) begin
      vif.rid <= r_current.id;
      vif.rdata <= r_data;
      vif.rresp <= r_current.error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      vif.rlast <= 1;
      vif.ruser <= r_user;
    end
    vif.bvalid <= b_valid;
    if (b_valid) begin
      vif.bid <= b_current.id;
      vif.bresp <= b_current.error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end
  endfunction

  function void drive_initial();
    vif.arready = 0;
    vif.awready = 0;
    vif.wready = 0;
    vif.rvalid = 0;
    vif.rid = 0;
    vif.rdata = 0;
    vif.rresp = 0;
    vif.rlast = 0;
    vif.ruser = 0;
    vif.bvalid = 0;
    vif.bid = 0;
    vif.bresp = 0;
  endfunction
endclass
