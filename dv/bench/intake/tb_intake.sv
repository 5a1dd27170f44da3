// Unit testbench of both upstream port intakes against a stand-in for admission, lanes and tracker.
module tb_intake;
  import ime_pkg::*;

  localparam int PORTS = 2;
  localparam int NUM_IDS = 1 << UP_ID_W;
  localparam int SCRUB_CYCLES = 20;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int STALL_CYCLES = 5000;

  // EXPECTATION RECORDS
  typedef struct {
    logic [AXI_RESP_W-1:0] resp;
    logic                  last;
    line_data_t            data;
  } r_exp_t;

  typedef struct {
    rd_line_t op;
    bit       old;  // waited at a switch of its key ID, so it keeps the retiring epoch
  } rd_exp_t;

  typedef struct {
    wr_line_t   op;
    line_data_t data;
    line_mask_t mask;
    bit         check_payload;
    int         burst;
    bit         old;
  } w_exp_t;

  typedef struct {
    int   lines;
    int   completed;
    int   bslot;
    logic resp_err;
  } burst_t;

  typedef struct {
    up_id_t                 id;
    addr_t                  addr;
    logic [AXI_LEN_W-1:0]   len;
    logic [AXI_SIZE_W-1:0]  size;
    logic [AXI_BURST_W-1:0] burst;
    kid_t                   kid;
  } req_t;

  typedef struct {
    line_data_t data;
    line_mask_t strb;
    logic       last;
  } w_beat_t;

  typedef struct {
    line_idx_t  line;
    int         beats;
    line_mask_t mask;   // union of the in-lane strobes
    line_data_t data;
  } line_exp_t;

  typedef struct {
    int         due;
    rd_tag_t    tag;
    logic       err;
    line_data_t data;
  } rd_done_t;

  typedef struct {
    int     due;
    logic   port;
    bslot_t bslot;
    logic   err;
  } wr_done_t;

  // TEST KNOBS
  string test_name;
  int seed;
  int n_reqs;
  int num_ids;
  int bad_pct;
  bit ds_errors;
  int ready_pct;
  int grant_pct;
  int issue_pct;
  int done_min;
  int done_max;
  int fwd_pct;  // good reads completed by the tracker, as forwarded lines
  int fwd_reads;
  int switch_permille;
  bit idle;
  bit throughput;
  bit narrow;
  int limit_pct;
  int coverage_goal;
  logic [PORTS-1:0] port_mask;
  kid_t [PORTS-1:0] kid_lo;
  kid_t [PORTS-1:0] kid_hi;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n;
  int cycle;

  always #5 clk = ~clk;

  // DUT SIGNALS
  up_id_t awid[PORTS];
  addr_t awaddr[PORTS];
  logic [AXI_LEN_W-1:0] awlen[PORTS];
  logic [AXI_SIZE_W-1:0] awsize[PORTS];
  logic [AXI_BURST_W-1:0] awburst[PORTS];
  logic [UP_USER_W-1:0] awuser[PORTS];
  logic awvalid[PORTS];
  logic awready[PORTS];
  line_data_t wdata[PORTS];
  line_mask_t wstrb[PORTS];
  logic wlast[PORTS];
  logic wvalid[PORTS];
  logic wready[PORTS];
  up_id_t bid[PORTS];
  logic [AXI_RESP_W-1:0] bresp[PORTS];
  logic bvalid[PORTS];
  logic bready[PORTS];
  up_id_t arid[PORTS];
  addr_t araddr[PORTS];
  logic [AXI_LEN_W-1:0] arlen[PORTS];
  logic [AXI_SIZE_W-1:0] arsize[PORTS];
  logic [AXI_BURST_W-1:0] arburst[PORTS];
  logic [UP_USER_W-1:0] aruser[PORTS];
  logic arvalid[PORTS];
  logic arready[PORTS];
  up_id_t rid[PORTS];
  line_data_t rdata[PORTS];
  logic [AXI_RESP_W-1:0] rresp[PORTS];
  logic rlast[PORTS];
  logic rvalid[PORTS];
  logic rready[PORTS];

  logic scrub_done;
  logic hs_block;
  logic epoch;
  kid_t ar_kid[PORTS];
  kid_t aw_kid[PORTS];
  logic ar_kid_valid[PORTS];
  logic ar_kid_xts256[PORTS];
  logic ar_kid_integrity[PORTS];
  logic aw_kid_valid[PORTS];
  logic aw_kid_xts256[PORTS];
  logic aw_kid_integrity[PORTS];
  logic switch_now;
  kid_t switch_kid;
  logic rd_open[PORTS];
  logic rd_open_epoch[PORTS];
  logic wr_open[PORTS];
  logic wr_open_epoch[PORTS];
  logic old_pending[PORTS];

  logic rd_valid[PORTS];
  rd_line_t rd_line[PORTS];
  logic rd_grant[PORTS];
  rd_tag_t rd_tag;
  logic wr_valid[PORTS];
  wr_line_t wr_line[PORTS];
  line_data_t wr_data[PORTS];
  line_mask_t wr_mask[PORTS];
  logic wr_grant[PORTS];

  logic [1:0] rd_done_valid;
  rd_tag_t [1:0] rd_done_tag;
  logic [1:0] rd_done_err;
  line_data_t rd_done_data;
  logic rdb_req[PORTS];
  rd_tag_t rdb_tag[PORTS];
  logic rdb_gnt[PORTS];
  line_data_t rdb_data;
  logic rd_free_valid[PORTS];
  rd_tag_t rd_free_tag[PORTS];
  logic [1:0] wr_done_valid;
  logic [1:0] wr_done_port;
  bslot_t [1:0] wr_done_bslot;
  logic [1:0] wr_done_err;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    ime_intake #(
        .IO_PORT(p == PORT_IO)
    ) u_dut (
        .i_clk(clk),
        .i_rst_n(rst_n),
        .i_awid(awid[p]),
        .i_awaddr(awaddr[p]),
        .i_awlen(awlen[p]),
        .i_awsize(awsize[p]),
        .i_awburst(awburst[p]),
        .i_awuser(awuser[p]),
        .i_awvalid(awvalid[p]),
        .o_awready(awready[p]),
        .i_wdata(wdata[p]),
        .i_wstrb(wstrb[p]),
        .i_wlast(wlast[p]),
        .i_wvalid(wvalid[p]),
        .o_wready(wready[p]),
        .o_bid(bid[p]),
        .o_bresp(bresp[p]),
        .o_bvalid(bvalid[p]),
        .i_bready(bready[p]),
        .i_arid(arid[p]),
        .i_araddr(araddr[p]),
        .i_arlen(arlen[p]),
        .i_arsize(arsize[p]),
        .i_arburst(arburst[p]),
        .i_aruser(aruser[p]),
        .i_arvalid(arvalid[p]),
        .o_arready(arready[p]),
        .o_rid(rid[p]),
        .o_rdata(rdata[p]),
        .o_rresp(rresp[p]),
        .o_rlast(rlast[p]),
        .o_rvalid(rvalid[p]),
        .i_rready(rready[p]),
        .i_scrub_done(scrub_done),
        .i_hs_block(hs_block),
        .i_kid_lo(kid_lo[p]),
        .i_kid_hi(kid_hi[p]),
        .o_ar_kid(ar_kid[p]),
        .i_ar_kid_valid(ar_kid_valid[p]),
        .i_ar_kid_xts256(ar_kid_xts256[p]),
        .i_ar_kid_integrity(ar_kid_integrity[p]),
        .o_aw_kid(aw_kid[p]),
        .i_aw_kid_valid(aw_kid_valid[p]),
        .i_aw_kid_xts256(aw_kid_xts256[p]),
        .i_aw_kid_integrity(aw_kid_integrity[p]),
        .i_epoch(epoch),
        .o_rd_open(rd_open[p]),
        .o_rd_open_epoch(rd_open_epoch[p]),
        .o_wr_open(wr_open[p]),
        .o_wr_open_epoch(wr_open_epoch[p]),
        .i_switch(switch_now),
        .i_switch_kid(switch_kid),
        .o_old_pending(old_pending[p]),
        .o_rd_valid(rd_valid[p]),
        .o_rd_line(rd_line[p]),
        .i_rd_grant(rd_grant[p]),
        .i_rd_tag(rd_tag),
        .o_wr_valid(wr_valid[p]),
        .o_wr_line(wr_line[p]),
        .o_wr_data(wr_data[p]),
        .o_wr_mask(wr_mask[p]),
        .i_wr_grant(wr_grant[p]),
        .i_rd_done_valid(rd_done_valid),
        .i_rd_done_tag(rd_done_tag),
        .i_rd_done_err(rd_done_err),
        .i_rd_done_data(rd_done_data),
        .o_rdb_req(rdb_req[p]),
        .o_rdb_tag(rdb_tag[p]),
        .i_rdb_gnt(rdb_gnt[p]),
        .i_rdb_data(rdb_data),
        .o_rd_free_valid(rd_free_valid[p]),
        .o_rd_free_tag(rd_free_tag[p]),
        .i_wr_done_valid(wr_done_valid),
        .i_wr_done_port(wr_done_port),
        .i_wr_done_bslot(wr_done_bslot),
        .i_wr_done_err(wr_done_err)
    );
  end

  // REFERENCE RULES
  function automatic bit key_valid(kid_t kid);
    return (kid == '0) || ((kid % 5) != 2);
  endfunction

  function automatic bit key_xts256(kid_t kid);
    return kid[0];
  endfunction

  function automatic cipher_e exp_cipher(kid_t kid);
    if (kid == '0) return CIPH_BYPASS;
    return key_xts256(kid) ? CIPH_XTS256 : CIPH_XTS128;
  endfunction

  // The flag is also raised for key ID 0 and for key IDs without a valid key, which the intake
  // must not pass on
  function automatic bit key_integrity(kid_t kid);
    return kid[1] ^ kid[3];
  endfunction

  function automatic bit exp_integrity(kid_t kid, err_cause_e err);
    return (kid != '0) && (err == ERR_NONE) && key_integrity(kid);
  endfunction

  // AXI4 BURST RULES
  function automatic longint beat_bytes(req_t r);
    return longint'(1) << r.size;
  endfunction

  function automatic longint aligned_start(req_t r);
    return (longint'(r.addr) / beat_bytes(r)) * beat_bytes(r);
  endfunction

  function automatic int beat_limit(req_t r);
    return 256 / int'(beat_bytes(r)) + ((aligned_start(r) != longint'(r.addr)) ? 1 : 0);
  endfunction

  function automatic bit crosses_page(req_t r);
    longint last;
    last = aligned_start(r) + (longint'(r.len) + 1) * beat_bytes(r) - 1;
    return (last / 4096) != (longint'(r.addr) / 4096);
  endfunction

  // Address of beat n, counting from 0
  function automatic longint beat_addr(req_t r, int n);
    if (n == 0) return longint'(r.addr);
    return aligned_start(r) + longint'(n) * beat_bytes(r);
  endfunction

  function automatic line_mask_t beat_lanes(req_t r, int n);
    longint addr;
    longint lower;
    longint upper;
    line_mask_t lanes;
    addr  = beat_addr(r, n);
    lower = addr - (addr / LINE_BYTES) * LINE_BYTES;
    if (n == 0) begin
      upper = aligned_start(r) + beat_bytes(r) - 1 - (longint'(r.addr) / LINE_BYTES) * LINE_BYTES;
    end else begin
      upper = lower + beat_bytes(r) - 1;
    end
    lanes = '0;
    for (longint b = lower; b <= upper; b++) lanes[b] = 1'b1;
    return lanes;
  endfunction

  function automatic err_cause_e exp_error(int p, req_t r);
    bit ok;
    if (p == PORT_COH) begin
      ok = (r.len == '0) && (r.size == 3'd6) && (r.addr[5:0] == 6'd0);
    end else begin
      ok = (r.burst == 2'd1) && (r.size <= 3'd6) && (int'(r.len) + 1 <= beat_limit(r)) &&
          !crosses_page(r);
    end
    if (!ok) return ERR_UNSUPPORTED;
    if ((r.kid < kid_lo[p]) || (r.kid > kid_hi[p])) return ERR_KID_RANGE;
    if (!key_valid(r.kid)) return ERR_KID_INVALID;
    return ERR_NONE;
  endfunction

  // Lines of a legal burst in address order, with the W beats joined when they are given.
  function automatic void burst_lines(req_t r, ref w_beat_t beats[$], ref line_exp_t lines[$]);
    line_exp_t  cur;
    line_idx_t  line;
    line_mask_t lanes;
    lines.delete();
    for (int n = 0; n <= int'(r.len); n++) begin
      line  = line_idx_t'(beat_addr(r, n) / LINE_BYTES);
      lanes = beat_lanes(r, n);
      if ((n != 0) && (line != cur.line)) lines.push_back(cur);
      if ((n == 0) || (line != cur.line)) begin
        cur.line  = line;
        cur.beats = 0;
        cur.mask  = '0;
        cur.data  = '0;
      end
      cur.beats++;
      if (beats.size() > n) begin
        cur.mask = cur.mask | (beats[n].strb & lanes);
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (lanes[b]) cur.data[8*b+:8] = beats[n].data[8*b+:8];
        end
      end
    end
    lines.push_back(cur);
  endfunction

  function automatic line_data_t pattern(line_idx_t line, kid_t kid);
    line_data_t d;
    for (int i = 0; i < 8; i++) d[64*i+:64] = {line[29:0], kid, 3'(i), 22'h2A5C3};
    return d;
  endfunction

  function automatic bit rd_fault(line_idx_t line, kid_t kid);
    return ds_errors && (((line[15:0] * 7 + kid) % 11) == 3);
  endfunction

  function automatic bit wr_fault(line_idx_t line, kid_t kid);
    return ds_errors && (((line[15:0] * 5 + kid) % 13) == 4);
  endfunction

  // BENCH STATE
  req_t ar_gen[PORTS][$];
  req_t aw_gen[PORTS][$];
  w_beat_t w_gen[PORTS][$];
  w_beat_t aw_beats[PORTS][$];
  r_exp_t r_exp[PORTS][NUM_IDS][$];
  rd_exp_t rd_op_exp[PORTS][$];
  w_exp_t w_op_exp[PORTS][$];
  int b_exp[PORTS][NUM_IDS][$];
  burst_t bursts[PORTS][$];
  int slot_burst[PORTS][BSLOTS];
  int ar_to_gen[PORTS];
  int aw_to_gen[PORTS];
  int r_exp_count[PORTS];

  int tag_free[$];
  int tag_port[RD_TAGS];
  rd_line_t tag_op[RD_TAGS];
  line_data_t rdb[RD_TAGS];
  rd_done_t lane_pending[$];
  rd_done_t trk_pending[$];
  wr_done_t wr_pending[$];

  logic tags_avail;
  logic [PORTS-1:0] rd_willing;
  logic [PORTS-1:0] wr_willing;
  logic rd_rr;
  logic wr_rr;
  logic rdb_rr;
  int switch_left;
  bit rd_open_exp[PORTS];  // opens due this cycle for last cycle's grants
  bit rd_open_epoch_exp[PORTS];
  bit wr_open_exp[PORTS];
  bit wr_open_epoch_exp[PORTS];
  int old_lines;  // lines admitted with the retiring epoch
  int lane_seen[PORTS];
  longint grants_rd[PORTS];
  longint grants_wr[PORTS];
  longint r_beats[PORTS];
  int measure_start;
  int last_progress;
  int scrub_at;
  int reset_cycle;
  int ar_count;
  int aw_count;
  int b_count;
  int r_count;
  bit r_open[PORTS];
  up_id_t r_open_id[PORTS];

  // NARROW COVERAGE (I/O port, kept across a reset)
  int cov_ok[2][7][2];  // direction, AxSIZE, unaligned start
  int cov_max[7];  // largest legal burst
  int cov_over[7];  // one beat too many
  int cov_cross[7];  // legal length across 4 KB
  int cov_union[2][3];  // beat size below 64 or 64, union full, empty or partial
  int cov_interleave;

  // Drops every request in flight, as a reset of the engine and its masters does.
  task automatic clear_bench();
    scrub_at = cycle + SCRUB_CYCLES;
    last_progress = cycle;
    ar_count = 0;
    aw_count = 0;
    b_count = 0;
    r_count = 0;
    scrub_done = 1'b0;
    hs_block = 1'b0;
    epoch = 1'b0;
    switch_left = 0;
    switch_now = 1'b0;
    switch_kid = '0;
    tags_avail = 1'b0;
    rd_tag = '0;
    rd_rr = 1'b0;
    wr_rr = 1'b0;
    rdb_rr = 1'b0;
    rd_done_valid = '0;
    wr_done_valid = '0;
    lane_pending.delete();
    trk_pending.delete();
    wr_pending.delete();
    tag_free.delete();
    for (int t = 0; t < RD_TAGS; t++) begin
      tag_free.insert($urandom_range(t, 0), t);
      tag_port[t] = -1;
    end
    for (int p = 0; p < PORTS; p++) begin
      arvalid[p] = 1'b0;
      awvalid[p] = 1'b0;
      wvalid[p] = 1'b0;
      rready[p] = 1'b0;
      bready[p] = 1'b0;
      rd_willing[p] = 1'b0;
      wr_willing[p] = 1'b0;
      ar_gen[p].delete();
      aw_gen[p].delete();
      w_gen[p].delete();
      aw_beats[p].delete();
      rd_op_exp[p].delete();
      w_op_exp[p].delete();
      bursts[p].delete();
      for (int i = 0; i < NUM_IDS; i++) begin
        r_exp[p][i].delete();
        b_exp[p][i].delete();
      end
      ar_to_gen[p] = port_mask[p] ? n_reqs : 0;
      aw_to_gen[p] = port_mask[p] ? n_reqs : 0;
      r_exp_count[p] = 0;
      r_open[p] = 1'b0;
      rd_open_exp[p] = 1'b0;
      wr_open_exp[p] = 1'b0;
      lane_seen[p] = 0;
      grants_rd[p] = 0;
      grants_wr[p] = 0;
      r_beats[p] = 0;
      for (int s = 0; s < BSLOTS; s++) slot_burst[p][s] = -1;
    end
  endtask

  task automatic fail(string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, "TEST FAILED");
  endtask

  // KEY FLAGS
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      ar_kid_valid[p]  = key_valid(ar_kid[p]) && (ar_kid[p] != '0);
      ar_kid_xts256[p] = key_xts256(ar_kid[p]);
      ar_kid_integrity[p] = key_integrity(ar_kid[p]);
      aw_kid_valid[p]  = key_valid(aw_kid[p]) && (aw_kid[p] != '0);
      aw_kid_xts256[p] = key_xts256(aw_kid[p]);
      aw_kid_integrity[p] = key_integrity(aw_kid[p]);
    end
  end

  // ADMISSION STAND-IN
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      rd_grant[p] = 1'b0;
      wr_grant[p] = 1'b0;
    end
    if (!hs_block && tags_avail) begin
      if (rd_valid[rd_rr] && rd_willing[rd_rr]) rd_grant[rd_rr] = 1'b1;
      else if (rd_valid[!rd_rr] && rd_willing[!rd_rr]) rd_grant[!rd_rr] = 1'b1;
    end
    if (!hs_block) begin
      if (wr_valid[wr_rr] && wr_willing[wr_rr]) wr_grant[wr_rr] = 1'b1;
      else if (wr_valid[!wr_rr] && wr_willing[!wr_rr]) wr_grant[!wr_rr] = 1'b1;
    end
  end

  // READ DATA BUFFER ARBITER
  always_comb begin
    for (int p = 0; p < PORTS; p++) rdb_gnt[p] = 1'b0;
    if (rdb_req[rdb_rr]) rdb_gnt[rdb_rr] = 1'b1;
    else if (rdb_req[!rdb_rr]) rdb_gnt[!rdb_rr] = 1'b1;
  end

  // REQUEST GENERATION
  function automatic kid_t pick_kid(int p, bit bad);
    kid_t kid;
    if (bad && ($urandom_range(1, 0) == 0)) begin
      return kid_t'($urandom_range(NUM_KIDS - 1, 0));
    end
    do begin
      kid = kid_t'($urandom_range(int'(kid_hi[p]), int'(kid_lo[p])));
      if ($urandom_range(9, 0) == 0) kid = kid_lo[p];
    end while (!key_valid(
        kid
    ));
    return kid;
  endfunction

  // Places a burst of the given beats in its page, ending exactly at the page end now and then,
  // or crossing into the next page when asked.
  function automatic void place_in_page(ref req_t r, input int beats, input bit cross_page);
    int size_bytes;
    int skew;
    int span;
    int base;
    size_bytes = 1 << r.size;
    skew = int'(r.addr[11:0]) % size_bytes;
    span = beats * size_bytes;
    if (cross_page) begin
      base = 4096 - span + size_bytes * int'($urandom_range((span / size_bytes) - 1, 1));
    end else if ($urandom_range(4, 0) == 0) begin
      base = 4096 - span;
    end else begin
      base = size_bytes * int'($urandom_range((4096 - span) / size_bytes, 0));
    end
    r.addr[11:0] = 12'(base + skew);
  endfunction

  function automatic req_t gen_narrow(int p, bit bad);
    req_t r;
    int   beats;
    int   limit;
    int   bad_kind;
    bit   cross_page;
    r.size  = 3'($urandom_range(6, 0));
    r.burst = 2'd1;
    r.addr  = addr_t'({$urandom(), $urandom()});
    if ($urandom_range(1, 0) == 0) r.addr[5:0] = 6'(r.addr[5:0] & (6'h3F << r.size));
    limit = beat_limit(r);
    if ($urandom_range(99, 0) < limit_pct) beats = limit;
    else if ($urandom_range(1, 0) == 0) beats = int'($urandom_range((limit < 4) ? limit : 4, 1));
    else beats = int'($urandom_range(limit, 1));
    cross_page = 1'b0;
    if (bad) begin
      bad_kind = int'($urandom_range(4, 0));
      case (bad_kind)
        0: if (limit < 256) beats = limit + 1;
        1: r.burst = ($urandom_range(1, 0) == 0) ? 2'd0 : 2'd2;
        2: r.size = 3'd7;
        default: begin
          if (beats < 2) beats = 2;
          cross_page = 1'b1;
        end
      endcase
    end
    r.len = AXI_LEN_W'(beats - 1);
    if (r.size != 3'd7) place_in_page(r, beats, cross_page);
    return r;
  endfunction

  function automatic req_t gen_req(int p);
    req_t r;
    bit   bad;
    int   beats;
    int   offset;
    int   bad_kind;
    bad   = ($urandom_range(99, 0) < bad_pct);
    r.id  = up_id_t'($urandom_range(num_ids - 1, 0));
    r.kid = pick_kid(p, bad);
    if (narrow && (p == PORT_IO)) begin
      req_t n;
      n = gen_narrow(p, bad && ($urandom_range(1, 0) == 0));
      n.id = r.id;
      n.kid = r.kid;
      return n;
    end
    r.size = 3'd6;
    r.burst = 2'd1;
    r.addr = addr_t'({$urandom(), $urandom()});
    r.addr[5:0] = 6'd0;
    r.len = '0;
    if ((p == PORT_IO) && !idle) begin
      offset = ($urandom_range(1, 0) == 0) ? 0 : int'($urandom_range(63, 1));
      beats = int'($urandom_range((offset != 0) ? 5 : 4, 1));
      r.addr[5:0] = 6'(offset);
      r.len = AXI_LEN_W'(beats - 1);
      if (int'(r.addr[11:6]) + beats > 64) r.addr[11:6] = 6'(64 - beats);
    end
    if (bad && ($urandom_range(2, 0) == 0)) begin
      bad_kind = int'($urandom_range(4, 0));
      case (bad_kind)
        0: r.size = 3'($urandom_range(5, 0));
        1: r.len = AXI_LEN_W'($urandom_range(15, 1));
        2: begin
          r.burst = ($urandom_range(1, 0) == 0) ? 2'd0 : 2'd2;
          if (p == PORT_COH) r.addr[5:0] = 6'h20;
        end
        3: r.addr[11:0] = {6'h3F, 6'h10} - 12'(p);
        default: r.len = AXI_LEN_W'($urandom_range(9, 5));
      endcase
    end
    return r;
  endfunction

  // Narrow strobes are drawn per burst, because a line of many narrow beats is joined to a
  // full union only when every beat strobes all of its lanes.
  task automatic gen_write(int p);
    req_t r;
    w_beat_t b;
    int kind;
    int style;
    r = gen_req(p);
    style = int'($urandom_range(99, 0));
    for (int i = 0; i <= int'(r.len); i++) begin
      for (int w = 0; w < LINE_W / 32; w++) b.data[32*w+:32] = $urandom();
      b.strb = '1;
      kind   = int'($urandom_range(99, 0));
      if (narrow && (p == PORT_IO)) begin
        if ((style < 40) || ((style >= 70) && (kind < 40))) begin
          if (kind < 50 && (r.size <= 3'd6)) b.strb = beat_lanes(r, i);
        end else if ((style < 55) || ((style >= 70) && (kind < 55))) begin
          b.strb = '0;
          if ((kind < 50) && (r.size <= 3'd6))
            b.strb = {$urandom(), $urandom()} & ~beat_lanes(r, i);
        end else begin
          b.strb = {$urandom(), $urandom()};
        end
      end else if (p == PORT_IO) begin
        if (kind < 8) b.strb = {$urandom(), $urandom()};
        else if (kind < 16) b.strb = '0;
      end else if (kind < 3) begin
        b.strb = {$urandom(), $urandom()};
      end else if (kind < 5) begin
        b.strb = '0;
      end
      b.last = (i == int'(r.len));
      w_gen[p].push_back(b);
      aw_beats[p].push_back(b);
    end
    aw_gen[p].push_back(r);
  endtask

  // EXPECTATIONS AT HANDSHAKES
  task automatic cover_request(int p, bit write, req_t r, err_cause_e err);
    bit unaligned;
    if ((p != PORT_IO) || !narrow) return;
    unaligned = (aligned_start(r) != longint'(r.addr));
    if (err == ERR_NONE) begin
      cov_ok[write][r.size][unaligned]++;
      if (int'(r.len) + 1 == beat_limit(r)) cov_max[r.size]++;
    end else if ((r.burst == 2'd1) && (r.size <= 3'd6)) begin
      if (!crosses_page(r) && (int'(r.len) == beat_limit(r))) cov_over[r.size]++;
      if (crosses_page(r) && (int'(r.len) < beat_limit(r))) cov_cross[r.size]++;
    end
  endtask

  task automatic expect_read(int p, req_t r);
    err_cause_e err;
    rd_line_t op;
    r_exp_t beat;
    line_exp_t lines[$];
    w_beat_t no_beats[$];
    err = exp_error(p, r);
    cover_request(p, 1'b0, r, err);
    if (err == ERR_NONE) burst_lines(r, no_beats, lines);
    op.kid = r.kid;
    op.cipher = exp_cipher(r.kid);
    op.integrity = exp_integrity(r.kid, err);
    op.epoch = 1'b0;
    op.err = err;
    if (err != ERR_NONE) begin
      op.line = r.addr[ADDR_W-1:LINE_OFS_W];
      rd_op_exp[p].push_back('{op: op, old: 1'b0});
      for (int i = 0; i <= int'(r.len); i++) begin
        beat.resp = AXI_RESP_SLVERR;
        beat.last = (i == int'(r.len));
        beat.data = '0;
        r_exp[p][r.id].push_back(beat);
        r_exp_count[p]++;
      end
    end else begin
      foreach (lines[l]) begin
        op.line = lines[l].line;
        rd_op_exp[p].push_back('{op: op, old: 1'b0});
        for (int i = 0; i < lines[l].beats; i++) begin
          beat.last = (l == lines.size() - 1) && (i == lines[l].beats - 1);
          if (rd_fault(op.line, r.kid)) begin
            beat.resp = AXI_RESP_SLVERR;
            beat.data = '0;
          end else begin
            beat.resp = AXI_RESP_OKAY;
            beat.data = pattern(op.line, r.kid);
          end
          r_exp[p][r.id].push_back(beat);
          r_exp_count[p]++;
        end
      end
    end
  endtask

  task automatic expect_write(int p, req_t r);
    err_cause_e err;
    w_exp_t e;
    burst_t b;
    bit full;
    bit empty;
    int union_kind;
    w_beat_t beats[$];
    line_exp_t lines[$];
    for (int i = 0; i <= int'(r.len); i++) beats.push_back(aw_beats[p].pop_front());
    err = exp_error(p, r);
    cover_request(p, 1'b1, r, err);
    if (err == ERR_NONE) burst_lines(r, beats, lines);
    b.completed = 0;
    b.bslot = -1;
    b.resp_err = (err != ERR_NONE);
    e.op = '0;
    e.op.kid = r.kid;
    e.op.cipher = exp_cipher(r.kid);
    e.burst = bursts[p].size();
    e.old = 1'b0;
    if (err != ERR_NONE) begin
      b.lines = 1;
      e.op.line = r.addr[ADDR_W-1:LINE_OFS_W];
      e.op.err = err;
      e.op.integrity = 1'b0;
      e.check_payload = 1'b0;
      w_op_exp[p].push_back(e);
    end else begin
      b.lines = lines.size();
      foreach (lines[l]) begin
        full = (lines[l].mask == '1);
        empty = (lines[l].mask == '0);
        e.op.line = lines[l].line;
        e.op.counted = 1'b1;
        e.op.noop = (p == PORT_IO) && empty;
        e.op.rmw = (p == PORT_IO) && !full && !empty;
        e.op.err = ((p == PORT_COH) && !full) ? ERR_UNSUPPORTED : ERR_NONE;
        e.op.integrity = exp_integrity(r.kid, e.op.err);
        e.data = lines[l].data;
        e.mask = lines[l].mask;
        e.check_payload = (e.op.err == ERR_NONE);
        if (e.op.err != ERR_NONE) b.resp_err = 1'b1;
        if ((e.op.err == ERR_NONE) && !e.op.noop && wr_fault(e.op.line, r.kid)) b.resp_err = 1'b1;
        if (narrow && (p == PORT_IO)) begin
          union_kind = full ? 0 : (empty ? 1 : 2);
          cov_union[r.size==3'd6][union_kind]++;
        end
        w_op_exp[p].push_back(e);
      end
    end
    b_exp[p][r.id].push_back(bursts[p].size());
    bursts[p].push_back(b);
  endtask

  // CHECKS AT ADMISSION
  task automatic admit_read(int p);
    rd_exp_t x;
    rd_line_t e;
    if (rd_op_exp[p].size() == 0) fail($sformatf("port %0d read line op with no request", p));
    x = rd_op_exp[p].pop_front();
    e = x.op;
    e.epoch = x.old ? !epoch : epoch;
    if (x.old) old_lines++;
    rd_open_exp[p] = (e.err == ERR_NONE);
    rd_open_epoch_exp[p] = e.epoch;
    if (rd_line[p] !== e) begin
      fail($sformatf(
           "port %0d read op line %h kid %0d cipher %0d epoch %0b err %0d, expected %h %0d %0d %0b %0d",
           p,
           rd_line[p].line,
           rd_line[p].kid,
           rd_line[p].cipher,
           rd_line[p].epoch,
           int'(rd_line[p].err),
           e.line,
           e.kid,
           e.cipher,
           e.epoch,
           int'(e.err)
           ));
    end
    if (tag_free.size() == 0 || int'(rd_tag) != tag_free[0]) fail("tag pool mismatch");
    void'(tag_free.pop_front());
    tag_port[rd_tag] = p;
    tag_op[rd_tag]   = rd_line[p];
  endtask

  task automatic admit_write(int p);
    w_exp_t   e;
    wr_line_t got;
    if (w_op_exp[p].size() == 0) fail($sformatf("port %0d write line op with no request", p));
    e   = w_op_exp[p].pop_front();
    got = wr_line[p];
    e.op.epoch = e.old ? !epoch : epoch;
    if (e.old) old_lines++;
    wr_open_exp[p] = e.op.counted;
    wr_open_epoch_exp[p] = e.op.epoch;
    if ((got.line !== e.op.line) || (got.kid !== e.op.kid) || (got.cipher !== e.op.cipher)
        || (got.epoch !== e.op.epoch) || (got.err !== e.op.err) || (got.counted !== e.op.counted)
        || (got.rmw !== e.op.rmw) || (got.noop !== e.op.noop)
        || (got.integrity !== e.op.integrity)) begin
      fail($sformatf(
           {
             "port %0d write op line %h kid %0d epoch %0b err %0d counted %0b rmw %0b noop %0b integrity %0b,",
             " expected %h %0d %0b %0d %0b %0b %0b %0b"
           },
           p,
           got.line,
           got.kid,
           got.epoch,
           int'(got.err),
           got.counted,
           got.rmw,
           got.noop,
           got.integrity,
           e.op.line,
           e.op.kid,
           e.op.epoch,
           int'(e.op.err),
           e.op.counted,
           e.op.rmw,
           e.op.noop,
           e.op.integrity
           ));
    end
    if ((got.job !== 1'b0) || (got.src_kid !== got.kid) || (got.src_cipher !== got.cipher)
        || (got.src_integrity !== got.integrity) || (got.src_epoch !== got.epoch)) begin
      fail($sformatf("port %0d write op line %h is a re-key line or has a fetch key of its own", p,
                     got.line));
    end
    // Bytes outside the mask are never written, so only the strobed bytes are compared.
    if (e.check_payload) begin
      if (wr_mask[p] !== e.mask)
        fail($sformatf("port %0d write mask differs on line %h", p, got.line));
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (e.mask[b] && (wr_data[p][8*b+:8] !== e.data[8*b+:8])) begin
          fail($sformatf("port %0d write data byte %0d differs on line %h", p, b, got.line));
        end
      end
    end
    if (bursts[p][e.burst].bslot < 0) begin
      if (slot_burst[p][got.bslot] >= 0)
        fail($sformatf("port %0d B slot %0d in use", p, got.bslot));
      bursts[p][e.burst].bslot = int'(got.bslot);
      slot_burst[p][got.bslot] = e.burst;
    end else if (bursts[p][e.burst].bslot != int'(got.bslot)) begin
      fail($sformatf("port %0d burst changed B slot", p));
    end
  endtask

  // RESPONSE CHECKS
  task automatic check_r(int p);
    r_exp_t e;
    if (r_exp[p][rid[p]].size() == 0) fail($sformatf("port %0d R beat for idle ID %0d", p, rid[p]));
    e = r_exp[p][rid[p]].pop_front();
    r_exp_count[p]--;
    if ((rresp[p] !== e.resp) || (rlast[p] !== e.last) || (rdata[p] !== e.data)) begin
      fail($sformatf(
           "port %0d ID %0d R beat resp %0d last %0b, expected resp %0d last %0b%s",
           p,
           rid[p],
           rresp[p],
           rlast[p],
           e.resp,
           e.last,
           (rdata[p] !== e.data) ? ", data differs" : ""
           ));
    end
    if (r_open[p] && (rid[p] != r_open_id[p])) cov_interleave++;
    r_open[p] = !rlast[p];
    r_open_id[p] = rid[p];
    r_beats[p]++;
    r_count++;
  endtask

  task automatic check_coverage();
    string missing;
    missing = "";
    if (coverage_goal == 0) return;
    for (int z = 0; z <= 6; z++) begin
      if (cov_max[z] == 0) missing = {missing, $sformatf(" max size %0d,", z)};
      if (coverage_goal == 1) begin
        for (int w = 0; w < 2; w++) begin
          for (int u = 0; u < ((z == 0) ? 1 : 2); u++) begin
            if (cov_ok[w][z][u] == 0) begin
              missing = {missing, $sformatf(" direction %0d size %0d unaligned %0d,", w, z, u)};
            end
          end
        end
      end else begin
        if ((z != 0) && (cov_over[z] == 0)) missing = {missing, $sformatf(" over size %0d,", z)};
        if (cov_cross[z] == 0) missing = {missing, $sformatf(" cross size %0d,", z)};
      end
    end
    if (coverage_goal == 1) begin
      for (int n = 0; n < 2; n++) begin
        for (int k = 0; k < 3; k++) begin
          if (cov_union[n][k] == 0) missing = {missing, $sformatf(" union %0d of wide %0d,", k, n)};
        end
      end
      if (cov_interleave == 0) missing = {missing, " R interleave,"};
    end
    $display("coverage: %0d max, %0d over, %0d cross, unions %0d %0d %0d narrow, %0d interleaved R",
             cov_max.sum(), cov_over.sum(), cov_cross.sum(), cov_union[0][0], cov_union[0][1],
             cov_union[0][2], cov_interleave);
    if (missing != "") fail({"not covered:", missing});
  endtask

  task automatic check_b(int p);
    int n;
    if (b_exp[p][bid[p]].size() == 0) fail($sformatf("port %0d B for idle ID %0d", p, bid[p]));
    n = b_exp[p][bid[p]].pop_front();
    if (bursts[p][n].completed != bursts[p][n].lines) begin
      fail($sformatf("port %0d B before its lines completed", p));
    end
    if (bresp[p] !== (bursts[p][n].resp_err ? AXI_RESP_SLVERR : AXI_RESP_OKAY)) begin
      fail($sformatf("port %0d ID %0d BRESP %0d", p, bid[p], bresp[p]));
    end
    b_count++;
  endtask

  function automatic bit all_drained();
    if (lane_pending.size() != 0 || trk_pending.size() != 0 || wr_pending.size() != 0) return 0;
    for (int p = 0; p < PORTS; p++) begin
      if (ar_to_gen[p] != 0 || aw_to_gen[p] != 0 || ar_gen[p].size() != 0 || aw_gen[p].size() != 0)
        return 0;
      if (w_gen[p].size() != 0 || rd_op_exp[p].size() != 0 || w_op_exp[p].size() != 0) return 0;
      if (arvalid[p] || awvalid[p] || wvalid[p] || rvalid[p] || bvalid[p]) return 0;
      for (int i = 0; i < num_ids; i++) begin
        if (r_exp[p][i].size() != 0 || b_exp[p][i].size() != 0) return 0;
      end
    end
    return tag_free.size() == RD_TAGS;
  endfunction

  // KEY SWITCH STAND-IN
  function automatic bit any_old();
    for (int p = 0; p < PORTS; p++) begin
      foreach (rd_op_exp[p][i]) if (rd_op_exp[p][i].old) return 1'b1;
      foreach (w_op_exp[p][i]) if (w_op_exp[p][i].old) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Half of the switches take the key ID of a waiting line, so that marks are set
  function automatic kid_t pick_switch_kid();
    kid_t kids[$];
    for (int p = 0; p < PORTS; p++) begin
      foreach (rd_op_exp[p][i]) if (rd_op_exp[p][i].op.kid != '0) kids.push_back(rd_op_exp[p][i].op.kid);
      foreach (w_op_exp[p][i]) if (w_op_exp[p][i].op.kid != '0) kids.push_back(w_op_exp[p][i].op.kid);
    end
    if (kids.size() != 0 && $urandom_range(1, 0) == 0) return kids[$urandom_range(kids.size() - 1, 0)];
    return kid_t'($urandom_range(NUM_KIDS - 1, 1));
  endfunction

  // STAND-IN AND MASTERS
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (!scrub_done && (arready[0] || arready[1] || awready[0] || awready[1] || wready[0]
                          || wready[1])) begin
        fail("ready during scrub");
      end
      if (hs_block && (arready[0] || arready[1] || awready[0] || awready[1])) begin
        fail("address ready during key switch");
      end

      if (rd_grant[0] || rd_grant[1] || wr_grant[0] || wr_grant[1] || (rvalid[0] && rready[0])
          || (rvalid[1] && rready[1]) || (bvalid[0] && bready[0]) || (bvalid[1] && bready[1])) begin
        last_progress = cycle;
      end

      // Opens of the last cycle's grants, and the old marks
      for (int p = 0; p < PORTS; p++) begin
        bit pending;
        if ((rd_open[p] !== rd_open_exp[p]) || (rd_open_exp[p] && (rd_open_epoch[p] !== rd_open_epoch_exp[p]))) begin
          fail($sformatf("port %0d read open %b epoch %b, expected %b %b", p, rd_open[p], rd_open_epoch[p],
                         rd_open_exp[p], rd_open_epoch_exp[p]));
        end
        if ((wr_open[p] !== wr_open_exp[p]) || (wr_open_exp[p] && (wr_open_epoch[p] !== wr_open_epoch_exp[p]))) begin
          fail($sformatf("port %0d write open %b epoch %b, expected %b %b", p, wr_open[p], wr_open_epoch[p],
                         wr_open_exp[p], wr_open_epoch_exp[p]));
        end
        rd_open_exp[p] = 1'b0;
        wr_open_exp[p] = 1'b0;
        pending = 1'b0;
        foreach (rd_op_exp[p][i]) pending |= rd_op_exp[p][i].old;
        foreach (w_op_exp[p][i]) pending |= w_op_exp[p][i].old;
        if (old_pending[p] !== pending) fail($sformatf("port %0d old pending %b, expected %b", p, old_pending[p], pending));
      end

      // Admission of this cycle
      for (int p = 0; p < PORTS; p++) begin
        if (rd_grant[p]) begin
          admit_read(p);
          grants_rd[p]++;
          if (rd_line[p].err != ERR_NONE) begin
            trk_pending.push_back('{due: cycle + $urandom_range(done_max, 1), tag: rd_tag,
                                  err: 1'b1, data: '0});
          end else if (fwd_pct > 0 && $urandom_range(99, 0) < fwd_pct) begin
            trk_pending.push_back('{due: cycle + $urandom_range(done_max, 1), tag: rd_tag,
                                  err: rd_fault(rd_line[p].line, rd_line[p].kid), data: '0});
            fwd_reads++;
          end else begin
            lane_pending.push_back('{due: cycle + $urandom_range(done_max, done_min), tag: rd_tag,
                                   err: rd_fault(rd_line[p].line, rd_line[p].kid), data: '0});
          end
        end
        if (wr_grant[p]) begin
          admit_write(p);
          grants_wr[p]++;
          wr_pending.push_back('{due: cycle + $urandom_range(done_max, 1), port: 1'(p),
                               bslot: wr_line[p].bslot,
                               err:
                               (
                               wr_line[p].err != ERR_NONE
                               ) || (
                               !wr_line[p].noop && wr_fault(wr_line[p].line, wr_line[p].kid)
                               )
                               });
        end
      end

      // Completions of this cycle
      for (int k = 0; k < 2; k++) begin
        if (wr_done_valid[k]) begin
          int n;
          n = slot_burst[wr_done_port[k]][wr_done_bslot[k]];
          if (n < 0) fail("write completion for a slot with no burst");
          bursts[wr_done_port[k]][n].completed++;
          if (bursts[wr_done_port[k]][n].completed == bursts[wr_done_port[k]][n].lines) begin
            slot_burst[wr_done_port[k]][wr_done_bslot[k]] = -1;
          end
        end
      end
      if (rd_done_valid[0]) lane_seen[tag_port[rd_done_tag[0]]] = cycle;
      for (int p = 0; p < PORTS; p++) begin
        if (idle && (lane_seen[p] == cycle - 1) && !rvalid[p]) begin
          fail($sformatf("port %0d idle read missed the one-cycle bypass", p));
        end
      end

      // RDB read
      for (int p = 0; p < PORTS; p++) begin
        if (rdb_gnt[p]) begin
          if (tag_port[rdb_tag[p]] != p) fail("RDB read of a tag of the other port");
          rdb_data <= rdb[rdb_tag[p]];
          rdb_rr   <= !1'(p);
        end
      end

      // Tag release
      for (int p = 0; p < PORTS; p++) begin
        if (rd_free_valid[p]) begin
          if (tag_port[rd_free_tag[p]] != p) fail("tag freed by the wrong port");
          tag_port[rd_free_tag[p]] = -1;
          tag_free.insert($urandom_range(tag_free.size(), 0), int'(rd_free_tag[p]));
        end
      end

      // Upstream handshakes
      for (int p = 0; p < PORTS; p++) begin
        if (arvalid[p] && arready[p]) begin
          expect_read(p, ar_gen[p].pop_front());
          ar_count++;
        end
        if (awvalid[p] && awready[p]) begin
          expect_write(p, aw_gen[p].pop_front());
          aw_count++;
        end
        if (wvalid[p] && wready[p]) void'(w_gen[p].pop_front());
        if (rvalid[p] && rready[p]) check_r(p);
        if (bvalid[p] && bready[p]) check_b(p);
      end

      // Next cycle: completions
      begin
        int pick;
        rd_done_valid <= '0;
        pick = -1;
        foreach (lane_pending[i]) begin
          if (lane_pending[i].due <= cycle) begin
            pick = i;
            break;
          end
        end
        if (pick >= 0) begin
          rd_done_t d;
          d = lane_pending[pick];
          lane_pending.delete(pick);
          d.data = d.err ? '0 : pattern(tag_op[d.tag].line, tag_op[d.tag].kid);
          rdb[d.tag] = d.data;
          rd_done_valid[0] <= 1'b1;
          rd_done_tag[0] <= d.tag;
          rd_done_err[0] <= d.err;
          rd_done_data <= d.data;
        end else begin
          rd_done_data <= {16{$urandom()}};
        end
        pick = -1;
        foreach (trk_pending[i]) begin
          if (trk_pending[i].due <= cycle) begin
            pick = i;
            break;
          end
        end
        // A forwarded line is in the read data buffer by the time of its notice
        if (pick >= 0) begin
          rd_tag_t tag;
          tag = trk_pending[pick].tag;
          if (!trk_pending[pick].err) rdb[tag] = pattern(tag_op[tag].line, tag_op[tag].kid);
          rd_done_valid[1] <= 1'b1;
          rd_done_tag[1]   <= tag;
          rd_done_err[1]   <= trk_pending[pick].err;
          trk_pending.delete(pick);
        end
        wr_done_valid <= '0;
        for (int k = 0; k < 2; k++) begin
          pick = -1;
          foreach (wr_pending[i]) begin
            if (wr_pending[i].due <= cycle) begin
              pick = i;
              break;
            end
          end
          if (pick >= 0) begin
            wr_done_valid[k] <= 1'b1;
            wr_done_port[k]  <= wr_pending[pick].port;
            wr_done_bslot[k] <= wr_pending[pick].bslot;
            wr_done_err[k]   <= wr_pending[pick].err;
            wr_pending.delete(pick);
          end
        end
      end

      // Next cycle: admission and key switch
      tags_avail <= (tag_free.size() != 0);
      rd_tag <= rd_tag_t'(tag_free.size() != 0 ? tag_free[0] : 0);
      for (int p = 0; p < PORTS; p++) begin
        rd_willing[p] <= ($urandom_range(99, 0) < grant_pct);
        wr_willing[p] <= ($urandom_range(99, 0) < grant_pct);
      end
      if (rd_grant[0] || rd_grant[1]) rd_rr <= !rd_rr;
      if (wr_grant[0] || wr_grant[1]) wr_rr <= !wr_rr;
      // A switch blocks handshakes and grants in S and S+1, pulses in S+1 and flips the epoch at
      // its end. Requests of its key ID that wait then keep the retiring epoch. The next switch
      // waits until they have left, as the key store's drain does.
      if (switch_left == 2) begin
        switch_left <= 1;
        switch_now <= 1'b1;
        switch_kid <= pick_switch_kid();
      end else if (switch_left == 1) begin
        switch_left <= 0;
        switch_now <= 1'b0;
        hs_block <= 1'b0;
        epoch <= !epoch;
        for (int p = 0; p < PORTS; p++) begin
          foreach (rd_op_exp[p][i]) begin
            if (rd_op_exp[p][i].op.kid == switch_kid && rd_op_exp[p][i].op.err == ERR_NONE)
              rd_op_exp[p][i].old = 1'b1;
          end
          foreach (w_op_exp[p][i]) begin
            if (w_op_exp[p][i].op.kid == switch_kid && w_op_exp[p][i].op.counted) w_op_exp[p][i].old = 1'b1;
          end
        end
      end else if (scrub_done && !any_old() && ($urandom_range(999, 0) < switch_permille)) begin
        hs_block <= 1'b1;
        switch_left <= 2;
      end
      if (cycle == scrub_at) scrub_done <= 1'b1;

      // Next cycle: masters
      for (int p = 0; p < PORTS; p++) begin
        req_t r;
        if (!arvalid[p] || arready[p]) begin
          arvalid[p] <= 1'b0;
          if ((ar_gen[p].size() == 0) && (ar_to_gen[p] > 0) && ($urandom_range(
                  99, 0
              ) < issue_pct) && (!idle || ((r_exp_count[p] == 0) && !arvalid[p]))) begin
            ar_gen[p].push_back(gen_req(p));
            ar_to_gen[p]--;
          end
          if (ar_gen[p].size() != 0) begin
            r = ar_gen[p][0];
            arvalid[p] <= 1'b1;
            arid[p] <= r.id;
            araddr[p] <= r.addr;
            arlen[p] <= r.len;
            arsize[p] <= r.size;
            arburst[p] <= r.burst;
            aruser[p] <= UP_USER_W'(r.kid);
          end
        end
        if (!awvalid[p] || awready[p]) begin
          awvalid[p] <= 1'b0;
          if ((aw_gen[p].size() == 0) && (aw_to_gen[p] > 0) && ($urandom_range(
                  99, 0
              ) < issue_pct)) begin
            gen_write(p);
            aw_to_gen[p]--;
          end
          if (aw_gen[p].size() != 0) begin
            r = aw_gen[p][0];
            awvalid[p] <= 1'b1;
            awid[p] <= r.id;
            awaddr[p] <= r.addr;
            awlen[p] <= r.len;
            awsize[p] <= r.size;
            awburst[p] <= r.burst;
            awuser[p] <= UP_USER_W'(r.kid);
          end
        end
        if (!wvalid[p] || wready[p]) begin
          wvalid[p] <= 1'b0;
          if ((w_gen[p].size() != 0) && ($urandom_range(99, 0) < issue_pct)) begin
            wvalid[p] <= 1'b1;
            wdata[p]  <= w_gen[p][0].data;
            wstrb[p]  <= w_gen[p][0].strb;
            wlast[p]  <= w_gen[p][0].last;
          end
        end
        rready[p] <= ($urandom_range(99, 0) < ready_pct);
        bready[p] <= ($urandom_range(99, 0) < ready_pct);
      end
    end
  end

  // TEST SEQUENCE
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "intake_smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

    n_reqs = 200;
    num_ids = 8;
    bad_pct = 10;
    ds_errors = 1'b0;
    ready_pct = 100;
    grant_pct = 100;
    issue_pct = 100;
    done_min = 1;
    done_max = 40;
    switch_permille = 0;
    idle = 1'b0;
    throughput = 1'b0;
    narrow = 1'b0;
    limit_pct = 10;
    coverage_goal = 0;
    fwd_pct = 0;
    fwd_reads = 0;
    port_mask = '1;
    reset_cycle = 0;
    old_lines = 0;
    kid_lo = {kid_t'(5), kid_t'(0)};
    kid_hi = {kid_t'(511), kid_t'(400)};

    case (test_name)
      "intake_smoke": begin
        n_reqs  = 60;
        bad_pct = 0;
      end
      "intake_random", "intake_forwarded": begin
        n_reqs = 1500;
        bad_pct = 15;
        ds_errors = 1'b1;
        ready_pct = 70;
        grant_pct = 70;
        issue_pct = 70;
        if (test_name == "intake_random") switch_permille = 10;
        else fwd_pct = 40;
      end
      "intake_same_id": begin
        n_reqs = 1500;
        num_ids = 2;
        bad_pct = 10;
        ds_errors = 1'b1;
        ready_pct = 60;
        grant_pct = 80;
        done_max = 80;
      end
      "intake_errors": begin
        n_reqs = 800;
        bad_pct = 60;
        ds_errors = 1'b1;
        ready_pct = 80;
        switch_permille = 20;
      end
      "intake_reset": begin
        n_reqs = 600;
        bad_pct = 15;
        ds_errors = 1'b1;
        ready_pct = 50;
        grant_pct = 70;
        switch_permille = 10;
        reset_cycle = 300 + int'($urandom_range(400, 0));
      end
      "intake_idle_latency": begin
        n_reqs = 100;
        bad_pct = 0;
        done_min = 20;
        done_max = 30;
        idle = 1'b1;
      end
      "intake_throughput_coh", "intake_throughput_io": begin
        n_reqs = 3000;
        bad_pct = 0;
        done_min = 20;
        done_max = 40;
        num_ids = 16;
        throughput = 1'b1;
        port_mask = (test_name == "intake_throughput_coh") ? 2'b01 : 2'b10;
      end
      "intake_narrow": begin
        n_reqs = 1500;
        num_ids = 4;
        bad_pct = 10;
        ds_errors = 1'b1;
        ready_pct = 70;
        grant_pct = 70;
        issue_pct = 80;
        switch_permille = 10;
        narrow = 1'b1;
        limit_pct = 15;
        coverage_goal = 1;
      end
      "intake_narrow_limits": begin
        n_reqs = 1000;
        bad_pct = 60;
        narrow = 1'b1;
        limit_pct = 50;
        coverage_goal = 2;
      end
      "intake_narrow_reset": begin
        n_reqs = 600;
        num_ids = 4;
        bad_pct = 15;
        ds_errors = 1'b1;
        ready_pct = 50;
        grant_pct = 70;
        switch_permille = 10;
        narrow = 1'b1;
        reset_cycle = 300 + int'($urandom_range(400, 0));
      end
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $fatal(1, "TEST FAILED");
      end
    endcase

    // Reset
    cycle = 0;
    rst_n = 1'b0;
    clear_bench();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Reset in the middle of traffic
    if (reset_cycle > 0) begin
      repeat (reset_cycle) @(posedge clk);
      if (tag_free.size() == RD_TAGS && wr_pending.size() == 0) fail("nothing in flight at reset");
      rst_n <= 1'b0;
      @(posedge clk);
      clear_bench();
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
    end

    // Throughput window
    if (throughput) begin
      repeat (SCRUB_CYCLES + 200) @(posedge clk);
      for (int p = 0; p < PORTS; p++) begin
        grants_rd[p] = 0;
        grants_wr[p] = 0;
        r_beats[p]   = 0;
      end
      measure_start = cycle;
      repeat (2000) @(posedge clk);
      for (int p = 0; p < PORTS; p++) begin
        real window;
        if (!port_mask[p]) continue;
        window = real'(cycle - measure_start);
        $display("port %0d: read lines %0.3f, write lines %0.3f, R beats %0.3f per cycle", p,
                 real'(grants_rd[p]) / window, real'(grants_wr[p]) / window,
                 real'(r_beats[p]) / window);
        if (real'(grants_rd[p]) / window < 0.95) fail($sformatf("port %0d read line rate", p));
        if (real'(grants_wr[p]) / window < 0.95) fail($sformatf("port %0d write line rate", p));
        if (real'(r_beats[p]) / window < 0.95) fail($sformatf("port %0d R beat rate", p));
      end
    end

    // Drain
    while (!all_drained()) begin
      @(posedge clk);
      if (cycle > WATCHDOG_CYCLES) fail("watchdog: traffic did not drain");
      if (cycle - last_progress > STALL_CYCLES) fail("watchdog: no progress");
    end
    repeat (20) @(posedge clk);
    if (!all_drained()) fail("activity after drain");
    if ((ar_count != n_reqs * $countones(
            port_mask
        )) || (aw_count != ar_count) || (b_count != aw_count) || (r_count < ar_count)) begin
      fail($sformatf(
           "only %0d AR, %0d AW, %0d R and %0d B seen", ar_count, aw_count, r_count, b_count));
    end
    check_coverage();
    $display("%0d cycles, %0d AR, %0d AW, %0d R beats, %0d B checked, %0d lines left in the retiring epoch",
             cycle, ar_count, aw_count, r_count, b_count, old_lines);
    if (switch_permille > 0 && old_lines == 0) fail("no line was marked old at a switch");
    if (test_name == "intake_forwarded" && fwd_reads == 0) fail("no read was completed as forwarded");
    $display("TEST PASSED");
    $finish;
  end

endmodule
