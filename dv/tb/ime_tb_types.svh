// ERROR LOG ENTRY

class ime_err_record;
  bit valid;
  addr_t addr;
  kid_t kid;
  bit port;
  bit write;
  bit rekey;  // a line of the re-key job
  err_cause_e cause;

  function new(addr_t addr = 0, kid_t kid = 0, int port = 0, bit write = 0, err_cause_e cause = ERR_NONE,
               bit rekey = 0);
    this.valid = 1;
    this.addr = addr;
    this.kid = kid;
    this.port = port[0];
    this.write = write;
    this.cause = cause;
    this.rekey = rekey;
  endfunction

  function string describe();
    return $sformatf("{addr %h kid %0d port %0d %s%s cause %s}", addr, kid, port, direction_name(write),
                     rekey ? " rekey" : "", cause.name());
  endfunction

  function bit agrees_with(ime_err_record seen);
    return seen.valid && addr == seen.addr && kid == seen.kid && port == seen.port && write == seen.write &&
        rekey == seen.rekey && cause == seen.cause;
  endfunction
endclass

// UPSTREAM REQUEST

class ime_req;
  static int next_serial;
  int serial;
  int model_number;
  int port;
  bit write;
  up_id_t id;
  addr_t addr;
  bit [AXI_LEN_W-1:0] len;
  bit [AXI_SIZE_W-1:0] size;
  bit [AXI_BURST_W-1:0] burst;
  kid_t kid;
  line_data_t data[$];
  line_mask_t strb[$];

  bit presented;
  bit w_early;  // W beats may lead the AW
  int w_sent;
  longint hs_cycle = -1;
  longint last_w_cycle = -1;
  longint first_r_cycle = -1;
  longint first_rvalid_cycle = -1;  // kept only while the master's track_rvalid is set
  longint done_cycle = -1;
  int r_beats;
  line_data_t r_data[$];
  bit [AXI_RESP_W-1:0] r_resp[$];
  bit [AXI_RESP_W-1:0] b_resp;
  bit done;
  bit dropped;  // lost to a reset

  function new();
    serial = next_serial++;
  endfunction

  function int beats();
    return int'(len) + 1;
  endfunction

  // BEAT GEOMETRY

  function int beat_bytes();
    return 1 << size;
  endfunction

  function addr_t beat_addr(int beat);
    addr_t aligned;
    aligned = addr & ~addr_t'(beat_bytes() - 1);
    return (beat == 0) ? addr : aligned + addr_t'(beat * beat_bytes());
  endfunction

  // One past the last byte of the beat's container
  function addr_t beat_end(int beat);
    return (beat_addr(beat) & ~addr_t'(beat_bytes() - 1)) + addr_t'(beat_bytes());
  endfunction

  function line_mask_t beat_lanes(int beat);
    line_mask_t lanes;
    lanes = '0;
    for (addr_t a = beat_addr(beat); a < beat_end(beat); a++) lanes[a[5:0]] = 1'b1;
    return lanes;
  endfunction

  function addr_t end_addr();
    return beat_end(int'(len));
  endfunction

  function string describe();
    return $sformatf("%s #%0d (model %0d) port %0d id %0h addr %h len %0d size %0d kid %0d", direction_name(write),
                     serial, model_number, port, id, addr, len, size, kid);
  endfunction
endclass

// CONTROLLER STORAGE

// Each line is stored with the WUSER it was written with. Every earlier version of a line is kept,
// so a test can put an older line and its MAC back.
class ime_dram;
  line_data_t mem[line_idx_t];
  bit [MAC_W-1:0] mac[line_idx_t];
  line_data_t old_data[line_idx_t][$];
  bit [MAC_W-1:0] old_mac[line_idx_t][$];

  function line_data_t read(line_idx_t line);
    bit [511:0] value;
    if (mem.exists(line)) return mem[line];
    model_initial_line({line, 6'd0}, value);
    return value;
  endfunction

  function bit [MAC_W-1:0] read_mac(line_idx_t line);
    if (mac.exists(line)) return mac[line];
    return MAC_W'(model_initial_mac({line, 6'd0}));
  endfunction

  function void write(line_idx_t line, line_data_t value, bit [MAC_W-1:0] user = '0);
    if (mem.exists(line)) begin
      old_data[line].push_back(mem[line]);
      old_mac[line].push_back(mac[line]);
    end
    mem[line] = value;
    mac[line] = user;
  endfunction

  function int versions(line_idx_t line);
    return old_data.exists(line) ? old_data[line].size() : 0;
  endfunction
endclass
