class ime_up_master;
  virtual ime_up_if vif;
  ime_scoreboard sb;
  int port;

  // timing knobs, in percent of cycles
  int aw_gap = 20;
  int ar_gap = 20;
  int w_gap = 20;
  int bready_rate = 80;
  int rready_rate = 80;
  int w_early_rate = 10;
  int stray_strobe_rate;  // beats that also strobe lanes outside their own
  bit track_rvalid;  // note the first cycle each read's R is presented, RREADY aside
  bit hold_w;  // no W beat is presented while set, a beat already presented stays

  ime_req aw_queue[$];
  ime_req w_queue[$];
  ime_req ar_queue[$];
  ime_req writes_out[$];  // AW handshaken, waiting for B
  ime_req reads_out[$];  // AR handshaken, waiting for the last R
  ime_req aw_current;
  ime_req ar_current;
  ime_req w_current;
  bit aw_valid;
  bit ar_valid;
  bit w_valid;
  bit b_ready;
  bit r_ready;

  // counters for the tests
  longint r_beats;
  longint b_count;
  longint last_progress;
  longint first_hs_cycle = -1;  // first AR or AW handshake since the last reset

  function new(virtual ime_up_if vif, ime_scoreboard sb, int port);
    this.vif = vif;
    this.sb = sb;
    this.port = port;
  endfunction

  function void set_timing(int valid_gap, int ready_rate);
    aw_gap = valid_gap;
    ar_gap = valid_gap;
    w_gap = valid_gap;
    bready_rate = ready_rate;
    rready_rate = ready_rate;
  endfunction

  // REQUESTS

  function ime_req read(addr_t addr, int len, kid_t kid, int id = -1, int size = 6,
                        int burst = AXI_BURST_INCR);
    ime_req req;
    req = new();
    req.port = port;
    req.write = 0;
    req.addr = addr;
    req.len = len[AXI_LEN_W-1:0];
    req.size = size[AXI_SIZE_W-1:0];
    req.burst = burst[AXI_BURST_W-1:0];
    req.kid = kid;
    req.id = (id < 0) ? up_id_t'($urandom_range(7)) : up_id_t'(id);
    ar_queue.push_back(req);
    return req;
  endfunction

  function ime_req write(addr_t addr, int len, kid_t kid, line_data_t data[$], line_mask_t strb[$],
                         int id = -1, int size = 6, int burst = AXI_BURST_INCR);
    ime_req req;
    req = new();
    req.port = port;
    req.write = 1;
    req.addr = addr;
    req.len = len[AXI_LEN_W-1:0];
    req.size = size[AXI_SIZE_W-1:0];
    req.burst = burst[AXI_BURST_W-1:0];
    req.kid = kid;
    req.id = (id < 0) ? up_id_t'($urandom_range(7)) : up_id_t'(id);
    req.data = data;
    req.strb = strb;
    req.w_early = chance(w_early_rate);
    if (req.data.size() != req.beats() || req.strb.size() != req.beats())
      tb_fail($sformatf("bench error: %s built with %0d beats", req.describe(), req.data.size()));
    aw_queue.push_back(req);
    w_queue.push_back(req);
    return req;
  endfunction

  function ime_req write_line(addr_t addr, kid_t kid, line_data_t data, int id = -1);
    line_data_t beats[$];
    line_mask_t masks[$];
    beats.push_back(data);
    masks.push_back('1);
    return write(addr, 0, kid, beats, masks, id);
  endfunction

  // NARROW BURSTS

  // Shape of a burst for its geometry only, never queued
  function ime_req shape(addr_t addr, int len, int size);
    ime_req req;
    req = new();
    req.addr = addr;
    req.len = len[AXI_LEN_W-1:0];
    req.size = size[AXI_SIZE_W-1:0];
    return req;
  endfunction

  // Bytes from the start address to the end of the last beat's container
  function int span(addr_t addr, int len, int size);
    ime_req req;
    req = shape(addr, len, size);
    return int'(req.end_addr() - addr);
  endfunction

  // Byte i of bytes and enables belongs to address addr + i. Every beat carries its bytes on the lanes of
  // their addresses, and the other lanes carry noise.
  function ime_req write_narrow(addr_t addr, int len, int size, kid_t kid, bit [7:0] bytes[$], bit enables[$],
                                int id = -1);
    ime_req req;
    line_data_t beats[$];
    line_mask_t masks[$];
    req = shape(addr, len, size);
    if (bytes.size() != int'(req.end_addr() - addr) || enables.size() != bytes.size())
      tb_fail($sformatf("bench error: narrow burst at %h needs %0d bytes, given %0d", addr, req.end_addr() - addr,
                        bytes.size()));
    for (int beat = 0; beat <= len; beat++) begin
      line_data_t data;
      line_mask_t strb;
      line_mask_t lanes;
      data = random_line();
      lanes = req.beat_lanes(beat);
      strb = chance(stray_strobe_rate) ? line_mask_t'({$urandom, $urandom}) & ~lanes : '0;
      for (int i = int'(req.beat_addr(beat) - addr); i < int'(req.beat_end(beat) - addr); i++) begin
        int lane;
        lane = (int'(addr[5:0]) + i) % MASK_W;
        data[8*lane+:8] = bytes[i];
        strb[lane] = enables[i];
      end
      beats.push_back(data);
      masks.push_back(strb);
    end
    return write(addr, len, kid, beats, masks, id, size);
  endfunction

  function int outstanding();
    return aw_queue.size() + ar_queue.size() + writes_out.size() + reads_out.size() +
        (aw_current != null) + (ar_current != null);
  endfunction

  function bit idle();
    return outstanding() == 0 && w_queue.size() == 0 && w_current == null;
  endfunction

  // CYCLE STEP

  function void step();
    if (!vif.rst_n) begin
      drop_all();
      drive();
      return;
    end
    observe();
    plan();
    drive();
  endfunction

  function void drop_all();
    ime_req all[$];
    all = {aw_queue, ar_queue, writes_out, reads_out};
    if (aw_current != null) all.push_back(aw_current);
    if (ar_current != null) all.push_back(ar_current);
    foreach (all[i]) begin
      all[i].dropped = 1;
      all[i].done = 1;
    end
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    writes_out.delete();
    reads_out.delete();
    aw_current = null;
    ar_current = null;
    w_current = null;
    aw_valid = 0;
    ar_valid = 0;
    w_valid = 0;
    b_ready = 0;
    r_ready = 0;
    first_hs_cycle = -1;
  endfunction

  function void observe();
    if (aw_valid && vif.awready) begin
      aw_current.hs_cycle = cycle;
      if (first_hs_cycle < 0) first_hs_cycle = cycle;
      sb.request_handshake(aw_current);
      writes_out.push_back(aw_current);
      aw_current = null;
      aw_valid = 0;
    end
    if (w_valid && vif.wready) begin
      sb.w_beat(port, w_current.data[w_current.w_sent], w_current.strb[w_current.w_sent],
                w_current.w_sent == int'(w_current.len));
      w_current.w_sent++;
      w_current.last_w_cycle = cycle;
      if (w_current.w_sent == w_current.beats()) w_current = null;
      w_valid = 0;
    end
    if (ar_valid && vif.arready) begin
      ar_current.hs_cycle = cycle;
      if (first_hs_cycle < 0) first_hs_cycle = cycle;
      sb.request_handshake(ar_current);
      reads_out.push_back(ar_current);
      ar_current = null;
      ar_valid = 0;
    end
    if (vif.bvalid && b_ready) take_b(vif.bid, vif.bresp);
    if (vif.rvalid && track_rvalid) note_rvalid(vif.rid);
    if (vif.rvalid && r_ready) take_r(vif.rid, vif.rdata, vif.rresp, vif.rlast);
  endfunction

  function void note_rvalid(up_id_t id);
    foreach (reads_out[i]) begin
      if (reads_out[i].id == id) begin
        if (reads_out[i].first_rvalid_cycle < 0) reads_out[i].first_rvalid_cycle = cycle;
        return;
      end
    end
  endfunction

  function void take_b(up_id_t id, bit [AXI_RESP_W-1:0] resp);
    ime_req req;
    int index;
    index = -1;
    foreach (writes_out[i]) begin
      if (writes_out[i].id == id) begin
        index = i;
        break;
      end
    end
    if (index < 0) tb_fail($sformatf("port %0d: B with ID %h, no write of that ID is outstanding", port, id));
    req = writes_out[index];
    if (req.w_sent != req.beats() || req.last_w_cycle >= cycle)
      tb_fail($sformatf("port %0d: B for %s before its last W beat", port, req.describe()));
    writes_out.delete(index);
    req.b_resp = resp;
    req.done = 1;
    req.done_cycle = cycle;
    b_count++;
    last_progress = cycle;
    sb.write_response(req, resp);
  endfunction

  function void take_r(up_id_t id, line_data_t data, bit [AXI_RESP_W-1:0] resp, bit last);
    ime_req req;
    int index;
    int beat;
    index = -1;
    foreach (reads_out[i]) begin
      if (reads_out[i].id == id) begin
        index = i;
        break;
      end
    end
    if (index < 0) tb_fail($sformatf("port %0d: R with ID %h, no read of that ID is outstanding", port, id));
    req = reads_out[index];
    if (req.hs_cycle >= cycle) tb_fail($sformatf("port %0d: R in the cycle of its AR, %s", port, req.describe()));
    beat = req.r_beats;
    if (last != (beat == int'(req.len)))
      tb_fail($sformatf("port %0d: %s beat %0d has RLAST %0d", port, req.describe(), beat, last));
    if (req.first_r_cycle < 0) req.first_r_cycle = cycle;
    req.r_data.push_back(data);
    req.r_resp.push_back(resp);
    req.r_beats++;
    r_beats++;
    last_progress = cycle;
    sb.read_beat(req, beat, data, resp, last);
    if (last) begin
      reads_out.delete(index);
      req.done = 1;
      req.done_cycle = cycle;
    end
  endfunction

  function void plan();
    if (!aw_valid && aw_queue.size() != 0 && !chance(aw_gap)) begin
      aw_current = aw_queue.pop_front();
      aw_current.presented = 1;
      aw_valid = 1;
    end
    if (!ar_valid && ar_queue.size() != 0 && !chance(ar_gap)) begin
      ar_current = ar_queue.pop_front();
      ar_current.presented = 1;
      ar_valid = 1;
    end
    if (w_current == null && w_queue.size() != 0 && (w_queue[0].presented || w_queue[0].w_early))
      w_current = w_queue.pop_front();
    if (!w_valid && w_current != null && !hold_w && !chance(w_gap)) w_valid = 1;
    b_ready = chance(bready_rate);
    r_ready = chance(rready_rate);
  endfunction

  function void drive();
    vif.awvalid <= aw_valid;
    if (aw_valid) begin
      vif.awid <= aw_current.id;
      vif.awaddr <= aw_current.addr;
      vif.awlen <= aw_current.len;
      vif.awsize <= aw_current.size;
      vif.awburst <= aw_current.burst;
      vif.awuser <= aw_current.kid;
    end else begin
      vif.awaddr <= {$urandom, $urandom};
      vif.awuser <= UP_USER_W'($urandom);
    end
    vif.wvalid <= w_valid;
    if (w_valid) begin
      vif.wdata <= w_current.data[w_current.w_sent];
      vif.wstrb <= w_current.strb[w_current.w_sent];
      vif.wlast <= (w_current.w_sent == int'(w_current.len));
    end
    vif.arvalid <= ar_valid;
    if (ar_valid) begin
      vif.arid <= ar_current.id;
      vif.araddr <= ar_current.addr;
      vif.arlen <= ar_current.len;
      vif.arsize <= ar_current.size;
      vif.arburst <= ar_current.burst;
      vif.aruser <= ar_current.kid;
    end else begin
      vif.araddr <= {$urandom, $urandom};
      vif.aruser <= UP_USER_W'($urandom);
    end
    vif.bready <= b_ready;
    vif.rready <= r_ready;
  endfunction

  // Known values before the first clock edge.
  function void drive_initial();
    vif.awvalid = 0;
    vif.awid = 0;
    vif.awaddr = 0;
    vif.awlen = 0;
    vif.awsize = AXI_SIZE_LINE;
    vif.awburst = AXI_BURST_INCR;
    vif.awuser = 0;
    vif.wvalid = 0;
    vif.wdata = 0;
    vif.wstrb = 0;
    vif.wlast = 0;
    vif.bready = 0;
    vif.arvalid = 0;
    vif.arid = 0;
    vif.araddr = 0;
    vif.arlen = 0;
    vif.arsize = AXI_SIZE_LINE;
    vif.arburst = AXI_BURST_INCR;
    vif.aruser = 0;
    vif.rready = 0;
  endfunction
endclass
