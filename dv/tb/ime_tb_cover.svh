// FUNCTIONAL COVERAGE

// One line of an outstanding request, as the bench sees it from the ports
class ime_cover_touch;
  ime_req req;
  int kind;
  ime_req ahead[$];  // earlier requests to the line, in flight at the handshake
  int ahead_kind[$];
endclass

class ime_tb_cover;
  // op kinds, per request and per line
  localparam int KIND_READ = 0;
  localparam int KIND_WRITE = 1;
  localparam int KIND_RMW = 2;
  localparam int KIND_NARROW_READ = 3;
  localparam int KIND_NARROW_WRITE = 4;
  localparam int KIND_NONE = 7;

  localparam int CIPHER_NONE = 7;  // key ID with no command seen yet
  localparam int OUTCOME_OKAY = 0;
  localparam int WINDOW = 4096;
  localparam int NO_CAP = 4096;
  localparam int READ_ENTRIES = 128;
  localparam int READ_RESERVE = 8;
  localparam int LOG_DEPTH = 16;

  virtual ime_up_if vif[NUM_PORTS];

  // sample values
  int op_kind;
  int op_cipher;
  int op_port;
  int op_outcome;
  int hazard_first;
  int hazard_second;
  int hazard_ports;
  int key_op;
  int key_in_flight;
  int shape_size;
  int shape_aligned;
  int shape_partial;
  int log_state;
  int regulator_state;
  int mac_case;
  int mac_tamper;

  // bench state
  int kid_cipher[int];  // last cipher of a key ID, kept after a zeroize
  bit kid_valid[int];
  bit kid_integrity[int];
  int pending_op[int];
  int pending_cipher[int];
  bit pending_integrity[int];
  int allow_low[NUM_PORTS];
  int allow_high[NUM_PORTS];
  ime_cover_touch open_lines[line_idx_t][$];
  ime_req recent[NUM_PORTS][$];
  int rmw_fetched[line_idx_t];
  int read_lines_out[NUM_PORTS];
  int weight[NUM_PORTS];
  int cap[NUM_PORTS];
  longint admitted[NUM_PORTS][$];  // handshake cycle of every line, last window only

  covergroup cg_op;
    cp_kind: coverpoint op_kind {
      bins read = {KIND_READ};
      bins write = {KIND_WRITE};
      bins rmw = {KIND_RMW};
      bins narrow_read = {KIND_NARROW_READ};
      bins narrow_write = {KIND_NARROW_WRITE};
    }
    cp_cipher: coverpoint op_cipher {
      bins bypass = {CIPH_BYPASS};
      bins xts128 = {CIPH_XTS128};
      bins xts256 = {CIPH_XTS256};
    }
    cp_port: coverpoint op_port {
      bins coherent = {0};
      bins io = {1};
    }
    cp_outcome: coverpoint op_outcome {
      bins okay = {OUTCOME_OKAY};
      bins kid_invalid = {ERR_KID_INVALID};
      bins kid_range = {ERR_KID_RANGE};
      bins key_ue = {ERR_KEY_UE};
      bins ds_rd = {ERR_DS_RD};
      bins ds_wr = {ERR_DS_WR};
      bins rmw_fetch = {ERR_RMW_FETCH};
      bins unsupported = {ERR_UNSUPPORTED};
    }
    x_op: cross cp_kind, cp_cipher, cp_port, cp_outcome;
  endgroup

  covergroup cg_hazard;
    cp_first: coverpoint hazard_first {
      bins read = {KIND_READ};
      bins write = {KIND_WRITE};
      bins rmw = {KIND_RMW};
    }
    cp_second: coverpoint hazard_second {
      bins read = {KIND_READ};
      bins write = {KIND_WRITE};
      bins rmw = {KIND_RMW};
    }
    cp_ports: coverpoint hazard_ports {
      bins same_port = {0};
      bins across = {1};
    }
    x_hazard: cross cp_second, cp_first, cp_ports;
  endgroup

  covergroup cg_key;
    cp_op: coverpoint key_op {
      bins program_key = {KEY_OP_PROGRAM};
      bins random_key = {KEY_OP_RANDOM};
      bins zeroize = {KEY_OP_ZEROIZE};
    }
    cp_in_flight: coverpoint key_in_flight {
      bins read = {KIND_READ};
      bins write = {KIND_WRITE};
      bins rmw_fetched = {KIND_RMW};
      bins none = {KIND_NONE};
    }
    x_key: cross cp_op, cp_in_flight;
  endgroup

  covergroup cg_shape;
    cp_size: coverpoint shape_size {
      bins size[] = {[0 : 6]};
    }
    cp_aligned: coverpoint shape_aligned {
      bins unaligned = {0};
      bins aligned = {1};
    }
    cp_partial: coverpoint shape_partial {
      bins whole = {0};
      bins head = {1};
      bins tail = {2};
      bins both = {3};
    }
    x_shape: cross cp_size, cp_aligned, cp_partial;
  endgroup

  covergroup cg_log;
    cp_state: coverpoint log_state {
      bins empty = {0};
      bins partly_full = {1};
      bins full = {2};
      bins overflowed = {3};
    }
  endgroup

  // MAC results of lines with integrity: what was checked or formed, and how it ended
  localparam int MAC_READ = 0;
  localparam int MAC_FETCH = 1;
  localparam int MAC_WRITE = 2;
  localparam int MAC_PASS = 0;
  localparam int MAC_FAIL = 1;
  localparam int MAC_DS_ERROR = 2;
  localparam int MAC_KEY_UE = 3;

  // One value per kind, result and port (kind * 8 + result * 2 + port), listing only the cases
  // that can happen, because the simulator ignores binsof.
  covergroup cg_mac;
    cp_case: coverpoint mac_case {
      bins read_pass[] = {0, 1};
      bins read_mac_fail[] = {2, 3};
      bins read_ds_error[] = {4, 5};
      bins read_key_ue[] = {6, 7};
      bins fetch_pass = {9};
      bins fetch_mac_fail = {11};
      bins fetch_ds_error = {13};
      bins fetch_key_ue = {15};
      bins write_pass[] = {16, 17};
      bins write_key_ue[] = {22, 23};
    }
  endgroup

  // Controller-side changes that a MAC must catch, or (replay) cannot
  localparam int TAMPER_DATA = 0;
  localparam int TAMPER_MAC = 1;
  localparam int TAMPER_SWAP = 2;
  localparam int TAMPER_REPLAY = 3;
  localparam int TAMPER_NEVER_WRITTEN = 4;
  localparam int TAMPER_OTHER_KID = 5;
  localparam int TAMPER_OLD_KEY = 6;

  covergroup cg_tamper;
    cp_tamper: coverpoint mac_tamper {
      bins data_bit = {TAMPER_DATA};
      bins mac_bit = {TAMPER_MAC};
      bins swap = {TAMPER_SWAP};
      bins replay = {TAMPER_REPLAY};
      bins never_written = {TAMPER_NEVER_WRITTEN};
      bins other_kid = {TAMPER_OTHER_KID};
      bins old_key = {TAMPER_OLD_KEY};
    }
  endgroup

  covergroup cg_regulator;
    cp_state: coverpoint regulator_state {
      bins both_saturated = {0};
      bins capped_coherent = {1};
      bins capped_io = {2};
      bins quota_coherent = {3};
      bins quota_io = {4};
      bins reserve_coherent = {5};
      bins reserve_io = {6};
    }
  endgroup

  function new();
    cg_op = new();
    cg_hazard = new();
    cg_key = new();
    cg_shape = new();
    cg_log = new();
    cg_regulator = new();
    cg_mac = new();
    cg_tamper = new();
    reset();
  endfunction

  function void attach(virtual ime_up_if up0, virtual ime_up_if up1);
    vif[0] = up0;
    vif[1] = up1;
  endfunction

  // Key state and the port shares survive nothing but a reset, as in the design.
  function void reset();
    kid_cipher.delete();
    kid_valid.delete();
    kid_integrity.delete();
    pending_op.delete();
    pending_cipher.delete();
    pending_integrity.delete();
    kid_cipher[0] = CIPH_BYPASS;
    kid_valid[0] = 1;
    open_lines.delete();
    rmw_fetched.delete();
    foreach (recent[p]) recent[p].delete();
    foreach (read_lines_out[p]) begin
      read_lines_out[p] = 0;
      allow_low[p] = 0;
      allow_high[p] = (1 << KID_W) - 1;
      weight[p] = 1;
      cap[p] = NO_CAP;
      admitted[p].delete();
    end
  endfunction

  // LINES OF A REQUEST

  // Kind of every line a request touches; a write line with an empty byte mask is left out.
  function void line_kinds(ime_req req, ref int kinds[line_idx_t]);
    line_mask_t mask[line_idx_t];
    kinds.delete();
    for (int beat = 0; beat < req.beats(); beat++) begin
      line_idx_t line;
      line = line_of(req.beat_addr(beat));
      if (!mask.exists(line)) mask[line] = '0;
      if (req.write && beat < req.strb.size()) mask[line] |= req.strb[beat] & req.beat_lanes(beat);
      else if (!req.write) mask[line] |= req.beat_lanes(beat);
    end
    foreach (mask[line]) begin
      if (!req.write) kinds[line] = KIND_READ;
      else if (mask[line] == '1) kinds[line] = KIND_WRITE;
      else if (mask[line] != '0) kinds[line] = KIND_RMW;
    end
  endfunction

  function int request_kind(ime_req req);
    int kinds[line_idx_t];
    if (!req.write) return (req.size < AXI_SIZE_LINE) ? KIND_NARROW_READ : KIND_READ;
    if (req.size < AXI_SIZE_LINE) return KIND_NARROW_WRITE;
    line_kinds(req, kinds);
    foreach (kinds[line]) if (kinds[line] != KIND_WRITE) return KIND_RMW;
    return KIND_WRITE;
  endfunction

  function int line_count(ime_req req);
    return int'(line_of(req.end_addr() - 1) - line_of(req.addr)) + 1;
  endfunction

  // Requests the bench knows to fail at their handshake never reach the hazard CAM.
  function bit fails_at_handshake(ime_req req);
    if (!kid_valid.exists(int'(req.kid))) return 1;
    if (int'(req.kid) < allow_low[req.port] || int'(req.kid) > allow_high[req.port]) return 1;
    if (req.burst != AXI_BURST_INCR) return 1;
    if (req.port == 1) return 0;
    if (req.len != 0 || req.size != AXI_SIZE_LINE || req.addr[LINE_OFS_W-1:0] != 0) return 1;
    return req.write && request_kind(req) != KIND_WRITE;
  endfunction

  function bit failed(ime_req req);
    if (!req.done || req.dropped) return 0;
    if (req.write) return req.b_resp != AXI_RESP_OKAY;
    return req.r_resp.sum() with (int'(item != AXI_RESP_OKAY)) != 0;
  endfunction

  function int cipher_of(kid_t kid);
    return kid_cipher.exists(int'(kid)) ? kid_cipher[int'(kid)] : CIPHER_NONE;
  endfunction

  // REQUESTS

  // A pair is noted when a request handshakes while an earlier one to the same line still waits
  // for its response, and counted when the later one ends without error and the earlier did not
  // fail. On one port the handshake order is the admission order. Across ports the regulator may
  // admit them either way, so an across pair says only that both were in flight together.
  function void handshake(ime_req req);
    int kinds[line_idx_t];
    ime_cover_touch touch;
    line_kinds(req, kinds);
    if (fails_at_handshake(req)) kinds.delete();
    foreach (kinds[line]) begin
      touch = new();
      touch.req = req;
      touch.kind = kinds[line];
      if (open_lines.exists(line)) begin
        foreach (open_lines[line][i]) begin
          touch.ahead.push_back(open_lines[line][i].req);
          touch.ahead_kind.push_back(open_lines[line][i].kind);
        end
      end
      open_lines[line].push_back(touch);
    end

    shape_size = int'(req.size);
    shape_aligned = int'((req.addr & addr_t'(req.beat_bytes() - 1)) == 0);
    shape_partial = int'(req.addr[LINE_OFS_W-1:0] != 0) + 2 * int'(req.end_addr() % (1 << LINE_OFS_W) != 0);
    cg_shape.sample();

    recent[req.port].push_back(req);
    if (recent[req.port].size() > 256) void'(recent[req.port].pop_front());
    if (!req.write) read_lines_out[req.port] += line_count(req);
    repeat (line_count(req)) admitted[req.port].push_back(cycle);
  endfunction

  function void complete(ime_req req, bit error);
    int kinds[line_idx_t];
    line_kinds(req, kinds);
    foreach (kinds[line]) begin
      if (open_lines.exists(line)) begin
        foreach (open_lines[line][i]) begin
          if (open_lines[line][i].req == req) begin
            if (!error) sample_hazards(open_lines[line][i]);
            open_lines[line].delete(i);
            break;
          end
        end
        if (open_lines[line].size() == 0) open_lines.delete(line);
      end
    end
    if (!req.write) read_lines_out[req.port] -= line_count(req);

    // failed requests are counted when their log entry is read
    if (!error) sample_op(req, OUTCOME_OKAY);
    if (!error && has_integrity(req.kid)) begin
      int kind;
      kind = request_kind(req);
      if (kind == KIND_READ || kind == KIND_NARROW_READ) sample_mac(MAC_READ, MAC_PASS, req.port);
      else if (kind == KIND_RMW) sample_mac(MAC_FETCH, MAC_PASS, req.port);
      else if (kind == KIND_WRITE) sample_mac(MAC_WRITE, MAC_PASS, req.port);
    end
  endfunction

  function bit has_integrity(kid_t kid);
    return kid_integrity.exists(int'(kid)) && kid_integrity[int'(kid)];
  endfunction

  function void sample_mac(int kind, int result, int port);
    mac_case = kind * 8 + result * 2 + port;
    cg_mac.sample();
  endfunction

  function void sample_tamper(int kind);
    mac_tamper = kind;
    cg_tamper.sample();
  endfunction

  function void sample_hazards(ime_cover_touch touch);
    foreach (touch.ahead[i]) begin
      if (failed(touch.ahead[i])) continue;
      hazard_first = touch.ahead_kind[i];
      hazard_second = touch.kind;
      hazard_ports = int'(touch.ahead[i].port != touch.req.port);
      cg_hazard.sample();
    end
  endfunction

  function void sample_op(ime_req req, int outcome);
    op_kind = request_kind(req);
    op_cipher = cipher_of(req.kid);
    op_port = req.port;
    op_outcome = outcome;
    cg_op.sample();
  endfunction

  // The log entry names the port, direction, key ID and line, which finds the request it came from.
  function void err_entry(ime_err_record entry);
    if (entry.cause == ERR_STRAY) return;
    for (int i = recent[entry.port].size() - 1; i >= 0; i--) begin
      ime_req req;
      req = recent[entry.port][i];
      if (req.write == entry.write && req.kid == entry.kid && line_of(entry.addr) >= line_of(req.addr) &&
          line_of(entry.addr) <= line_of(req.end_addr() - 1)) begin
        sample_op(req, int'(entry.cause));
        if (has_integrity(req.kid) && (entry.cause == ERR_MAC || entry.cause == ERR_DS_RD ||
                                       entry.cause == ERR_RMW_FETCH || entry.cause == ERR_KEY_UE)) begin
          int result;
          case (entry.cause)
            ERR_MAC: result = MAC_FAIL;
            ERR_KEY_UE: result = MAC_KEY_UE;
            default: result = MAC_DS_ERROR;
          endcase
          sample_mac(entry.write ? ((entry.cause == ERR_KEY_UE && request_kind(req) == KIND_WRITE) ? MAC_WRITE :
                                    MAC_FETCH) : MAC_READ, result, req.port);
        end
        return;
      end
    end
  endfunction

  // CONTROLLER

  function void ds_read(ds_id_t id, addr_t addr);
    if (id[DS_ID_W-1-:DS_KIND_W] == DS_KIND_RMW) rmw_fetched[line_of(addr)]++;
  endfunction

  function void ds_write(ds_id_t id, addr_t addr);
    if (id[DS_ID_W-1-:DS_KIND_W] == DS_KIND_RMW && rmw_fetched.exists(line_of(addr))) begin
      rmw_fetched[line_of(addr)]--;
      if (rmw_fetched[line_of(addr)] <= 0) rmw_fetched.delete(line_of(addr));
    end
  endfunction

  // REGISTERS

  function void csr_write(logic [APB_ADDR_W-1:0] addr, bit [31:0] data);
    if (addr == REG_KEY_CMD) key_command(data);
    if (addr == REG_PORT0_ALLOW || addr == REG_PORT1_ALLOW) begin
      allow_low[int'(addr == REG_PORT1_ALLOW)] = int'(data[KID_W-1:0]);
      allow_high[int'(addr == REG_PORT1_ALLOW)] = int'(data[ALLOW_HI+:KID_W]);
    end
    if (addr == REG_PORT0_SHARE || addr == REG_PORT1_SHARE) begin
      int port;
      port = int'(addr == REG_PORT1_SHARE);
      weight[port] = (data[3:0] == 0) ? 1 : int'(data[3:0]);
      cap[port] = (int'(data[28:16]) > NO_CAP) ? NO_CAP : int'(data[28:16]);
    end
  endfunction

  function void csr_read(logic [APB_ADDR_W-1:0] addr, bit [31:0] data);
    if (addr == REG_ERR_STATUS) begin
      if (data[15:8] != 0) log_state = 3;
      else if (data[4:0] == LOG_DEPTH) log_state = 2;
      else if (data[4:0] != 0) log_state = 1;
      else log_state = 0;
      cg_log.sample();
    end

    // the key ID takes the new cipher when software sees its command end without error
    if (addr == REG_KEY_STS && data[2] && !data[KEY_STS_ERROR] && !data[KEY_STS_BUSY]) begin
      int kid;
      kid = int'(data[KEY_CMD_KID+:KID_W]);
      if (pending_op.exists(kid) && pending_op[kid] == KEY_OP_ZEROIZE) begin
        kid_valid.delete(kid);
        kid_integrity.delete(kid);
      end else if (pending_op.exists(kid)) begin
        kid_cipher[kid] = pending_cipher[kid];
        kid_valid[kid] = 1;
        kid_integrity[kid] = pending_integrity[kid];
      end
      pending_op.delete(kid);
    end
  endfunction

  // What is in flight on the command's key ID when software writes KEY_CMD
  function void key_command(bit [31:0] data);
    int kid;
    bit seen[int];
    kid = int'(data[KEY_CMD_KID+:KID_W]);
    key_op = int'(data[1:0]);
    pending_op[kid] = key_op;
    pending_cipher[kid] = data[KEY_CMD_MODE] ? CIPH_XTS256 : CIPH_XTS128;
    pending_integrity[kid] = data[KEY_CMD_INTEGRITY];

    foreach (open_lines[line]) begin
      foreach (open_lines[line][i]) begin
        if (int'(open_lines[line][i].req.kid) != kid) continue;
        if (open_lines[line][i].kind == KIND_RMW && !rmw_fetched.exists(line)) continue;
        seen[open_lines[line][i].kind] = 1;
      end
    end
    if (seen.size() == 0) seen[KIND_NONE] = 1;
    foreach (seen[kind]) begin
      key_in_flight = kind;
      cg_key.sample();
    end
  endfunction

  // REGULATOR, CYCLE BY CYCLE

  // The states are read from the ports. A port is saturated when a valid AR or AW waits
  // unaccepted. It counts as capped when it also took at least CAP - 16 lines in the last
  // 4,096 cycles, as quota-bound when its outstanding read lines reach its weighted share,
  // and it uses its read reserve when the other port holds more than 128 - 8 read lines.
  function void step();
    bit waiting[NUM_PORTS];
    int share;
    if (vif[0] == null) return;
    foreach (vif[p]) begin
      waiting[p] = vif[p].rst_n && ((vif[p].arvalid && !vif[p].arready) || (vif[p].awvalid && !vif[p].awready));
      while (admitted[p].size() != 0 && admitted[p][0] <= cycle - WINDOW) void'(admitted[p].pop_front());
    end
    if (waiting[0] && waiting[1]) sample_regulator(0);
    foreach (vif[p]) begin
      share = READ_ENTRIES * weight[p] / (weight[0] + weight[1]);
      if (waiting[p] && cap[p] < NO_CAP && admitted[p].size() >= cap[p] - 16) sample_regulator(1 + p);
      if (vif[p].rst_n && vif[p].arvalid && !vif[p].arready && read_lines_out[p] >= share) sample_regulator(3 + p);
      if (read_lines_out[p] > 0 && read_lines_out[1-p] > READ_ENTRIES - READ_RESERVE) sample_regulator(5 + p);
    end
  endfunction

  function void sample_regulator(int state);
    regulator_state = state;
    cg_regulator.sample();
  endfunction
endclass
