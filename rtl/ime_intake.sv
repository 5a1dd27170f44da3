// Upstream AXI4 slave port: request checks, line split, W join and per-ID responses.
module ime_intake
  import ime_pkg::*;
#(
    parameter bit IO_PORT = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4 SLAVE
    input  up_id_t                       i_awid,
    input  addr_t                        i_awaddr,
    input  logic       [  AXI_LEN_W-1:0] i_awlen,
    input  logic       [ AXI_SIZE_W-1:0] i_awsize,
    input  logic       [AXI_BURST_W-1:0] i_awburst,
    input  logic       [  UP_USER_W-1:0] i_awuser,
    input  logic                         i_awvalid,
    output logic                         o_awready,
    input  line_data_t                   i_wdata,
    input  line_mask_t                   i_wstrb,
    input  logic                         i_wlast,
    input  logic                         i_wvalid,
    output logic                         o_wready,
    output up_id_t                       o_bid,
    output logic       [ AXI_RESP_W-1:0] o_bresp,
    output logic                         o_bvalid,
    input  logic                         i_bready,
    input  up_id_t                       i_arid,
    input  addr_t                        i_araddr,
    input  logic       [  AXI_LEN_W-1:0] i_arlen,
    input  logic       [ AXI_SIZE_W-1:0] i_arsize,
    input  logic       [AXI_BURST_W-1:0] i_arburst,
    input  logic       [  UP_USER_W-1:0] i_aruser,
    input  logic                         i_arvalid,
    output logic                         o_arready,
    output up_id_t                       o_rid,
    output line_data_t                   o_rdata,
    output logic       [ AXI_RESP_W-1:0] o_rresp,
    output logic                         o_rlast,
    output logic                         o_rvalid,
    input  logic                         i_rready,

    // ACCEPT CONTROL
    input logic i_scrub_done,  // low: every ready low
    input logic i_hs_block,    // key switch: AWREADY and ARREADY low
    input kid_t i_kid_lo,
    input kid_t i_kid_hi,

    // KEY FLAGS AT HANDSHAKE
    output kid_t                   o_ar_kid,
    input  logic                   i_ar_kid_valid,
    input  logic                   i_ar_kid_xts256,
    input  logic                   i_ar_kid_integrity,
    output kid_t                   o_aw_kid,
    input  logic                   i_aw_kid_valid,
    input  logic                   i_aw_kid_xts256,
    input  logic                   i_aw_kid_integrity,

    // EPOCH COUNTS AND KEY SWITCH
    input  logic i_epoch,
    output logic o_rd_open,        // read line counted, a cycle after its grant
    output logic o_rd_open_epoch,
    output logic o_wr_open,        // write line counted, a cycle after its grant
    output logic o_wr_open_epoch,
    input  logic i_switch,         // key switch cycle S+1
    input  kid_t i_switch_kid,
    output logic o_old_pending,    // a waiting request is marked old

    // READ LINES TO ADMISSION
    output logic     o_rd_valid,
    output rd_line_t o_rd_line,
    input  logic     i_rd_grant,
    input  rd_tag_t  i_rd_tag,    // tag taken by the granted line

    // WRITE LINES TO ADMISSION
    output logic       o_wr_valid,
    output wr_line_t   o_wr_line,
    output line_data_t o_wr_data,
    output line_mask_t o_wr_mask,
    input  logic       i_wr_grant,

    // READ COMPLETIONS (0 read lanes, 1 tracker)
    input logic [1:0] i_rd_done_valid,
    input rd_tag_t [1:0] i_rd_done_tag,
    input logic [1:0] i_rd_done_err,
    input line_data_t i_rd_done_data,  // lane result beside completion 0, for the idle bypass

    // READ DATA BUFFER
    output logic       o_rdb_req,
    output rd_tag_t    o_rdb_tag,
    input  logic       i_rdb_gnt,
    input  line_data_t i_rdb_data, // cycle after the grant

    // READ TAG RELEASE
    output logic    o_rd_free_valid,
    output rd_tag_t o_rd_free_tag,

    // WRITE COMPLETIONS
    input logic   [1:0] i_wr_done_valid,
    input logic   [1:0] i_wr_done_port,
    input bslot_t [1:0] i_wr_done_bslot,
    input logic   [1:0] i_wr_done_err
);

  localparam int PAGE_OFS_W = 12;  // bursts stay inside one 4 KB page
  localparam int PAGE_LINE_W = PAGE_OFS_W - LINE_OFS_W;
  localparam int SPAN_W = 16;  // page offset plus the largest AxLEN << AxSIZE
  localparam int AR_Q_DEPTH = 2;
  localparam int AW_Q_DEPTH = 4;
  localparam int W_Q_DEPTH = 2;
  localparam int AR_PTR_W = $clog2(AR_Q_DEPTH);
  localparam int AW_PTR_W = $clog2(AW_Q_DEPTH);
  localparam int W_PTR_W = $clog2(W_Q_DEPTH);
  localparam logic [AR_PTR_W:0] AR_Q_FULL = (AR_PTR_W + 1)'(AR_Q_DEPTH);
  localparam logic [AW_PTR_W:0] AW_Q_FULL = (AW_PTR_W + 1)'(AW_Q_DEPTH);
  localparam logic [W_PTR_W:0] W_Q_FULL = (W_PTR_W + 1)'(W_Q_DEPTH);
  localparam logic [AXI_LEN_W-1:0] MAX_LEN_FULL = '1;  // beat limit of a 1-byte beat, minus one

  typedef logic [LINE_OFS_W-1:0] line_ofs_t;
  typedef logic [AXI_LEN_W-1:0] beat_cnt_t;  // beats minus one

  typedef struct packed {
    up_id_t                 id;
    line_idx_t              line;
    line_ofs_t              ofs;        // start address within its line
    logic [AXI_SIZE_W-1:0]  size;
    beat_cnt_t              len;
    logic [BURST_CNT_W-1:0] lines;
    kid_t                   kid;
    cipher_e                cipher;
    logic                   integrity;
    err_cause_e             err;
  } req_t;

  typedef struct packed {
    req_t   req;
    bslot_t bslot;
  } aw_req_t;

  typedef struct packed {
    wr_line_t   op;
    line_data_t data;
    line_mask_t mask;
  } w_op_t;

  typedef struct packed {
    logic                   ok;
    logic [BURST_CNT_W-1:0] lines;
  } span_t;

  typedef struct packed {
    beat_cnt_t beats;
    beat_cnt_t rest;   // beats of the burst after this line
  } line_beats_t;

  // REQUEST CHECKS
  function automatic line_ofs_t size_mask(logic [AXI_SIZE_W-1:0] size);
    return ~({LINE_OFS_W{1'b1}} << size);
  endfunction

  // Beats that fit from the one at ofs to the end of its line, minus one.
  function automatic beat_cnt_t line_room(line_ofs_t ofs, logic [AXI_SIZE_W-1:0] size);
    line_ofs_t room;
    room = ~ofs >> size;
    return beat_cnt_t'(room);
  endfunction

  // The last byte of a burst is the start with its beat offset bits set, plus AxLEN beats.
  function automatic span_t burst_span(logic [PAGE_OFS_W-1:0] addr, beat_cnt_t len,
                                       logic [AXI_SIZE_W-1:0] size, logic [AXI_BURST_W-1:0] burst);
    span_t span;
    line_ofs_t low;
    logic unaligned;
    logic [AXI_LEN_W:0] max_len;
    logic [SPAN_W-LINE_OFS_W-1:0] last_line;
    low = size_mask(size);
    unaligned = |(addr[LINE_OFS_W-1:0] & low);
    max_len = {1'b0, MAX_LEN_FULL >> size} + (AXI_LEN_W + 1)'(unaligned);
    last_line = (SPAN_W - LINE_OFS_W)'((SPAN_W'(addr | PAGE_OFS_W'(low)) + (SPAN_W'(len) << size))
        >> LINE_OFS_W);
    span.lines = BURST_CNT_W'(last_line[PAGE_LINE_W-1:0] - addr[PAGE_OFS_W-1:LINE_OFS_W]) + 1'b1;
    if (!IO_PORT) begin
      span.ok = (len == '0) && (size == AXI_SIZE_LINE) && (addr[LINE_OFS_W-1:0] == '0);
    end else begin
      span.ok = (burst == AXI_BURST_INCR) && (size <= AXI_SIZE_LINE) && ({1'b0, len} <= max_len)
          && (last_line[SPAN_W-LINE_OFS_W-1:PAGE_LINE_W] == '0);
    end
    return span;
  endfunction

  function automatic err_cause_e request_error(logic ok, kid_t kid, logic kid_valid, kid_t lo,
                                               kid_t hi);
    if (!ok) return ERR_UNSUPPORTED;
    if ((kid < lo) || (kid > hi)) return ERR_KID_RANGE;
    if ((kid != '0) && !kid_valid) return ERR_KID_INVALID;
    return ERR_NONE;
  endfunction

  function automatic cipher_e cipher_of(kid_t kid, logic xts256);
    if (kid == '0) return CIPH_BYPASS;
    return xts256 ? CIPH_XTS256 : CIPH_XTS128;
  endfunction

  // A failed request carries no integrity flag, which also covers a key ID without a valid key
  function automatic logic integrity_of(kid_t kid, logic integrity, err_cause_e err);
    return (kid != '0) && integrity && (err == ERR_NONE);
  endfunction

  // A counted request of the switched key ID that waits at the switch keeps the old key
  function automatic logic switch_hit(logic switch_now, kid_t switch_kid, kid_t kid, logic counted);
    return switch_now && counted && (kid == switch_kid);
  endfunction

  // Takes the beats of one line from what is left of a burst, at most room + 1.
  function automatic line_beats_t take_beats(beat_cnt_t left, beat_cnt_t room);
    line_beats_t split;
    if (left <= room) begin
      split.beats = left;
      split.rest  = '0;
    end else begin
      split.beats = room;
      split.rest  = left - room;
    end
    return split;
  endfunction

  // AR HANDSHAKE
  logic ar_hs;
  span_t ar_span;
  err_cause_e ar_err;
  req_t ar_req;
  logic ar_space_r;

  // AR QUEUE AND LINE SPLIT
  req_t [AR_Q_DEPTH-1:0] arq_r;
  logic [AR_PTR_W-1:0] arq_rd_r;
  logic [AR_PTR_W-1:0] arq_wr_r;
  logic [AR_PTR_W:0] arq_count_r;
  logic [AR_PTR_W:0] arq_count_nxt;
  logic arq_push;
  logic load_queued;
  logic load_direct;
  logic cur_take;
  logic cur_valid_r;
  logic cur_valid_nxt;
  req_t cur_r;
  req_t cur_nxt;
  line_beats_t cur_beats_r;
  line_beats_t cur_beats_nxt;
  logic cur_last;

  // AW HANDSHAKE
  logic aw_hs;
  span_t aw_span;
  err_cause_e aw_err;
  aw_req_t aw_req;
  logic aw_space_r;
  logic slot_avail;
  bslot_t slot;

  // AW QUEUE AND W JOIN
  aw_req_t [AW_Q_DEPTH-1:0] awq_r;
  logic [AW_PTR_W-1:0] awq_rd_r;
  logic [AW_PTR_W-1:0] awq_wr_r;
  logic [AW_PTR_W:0] awq_count_r;
  logic [AW_PTR_W:0] awq_count_nxt;
  aw_req_t w_head;
  logic w_hs;
  logic w_ok;
  logic w_final;
  beat_cnt_t wbeat_r;
  logic w_ready_r;
  line_ofs_t beat_ofs_r;  // next beat's address within its line, after the first beat
  line_ofs_t beat_ofs;
  line_ofs_t beat_end;
  logic line_end;
  line_mask_t beat_lanes;
  logic [BURST_CNT_W-1:0] wline_r;
  line_mask_t join_mask_r;
  line_data_t join_data_r;
  line_mask_t join_mask;
  line_data_t join_data;
  w_op_t w_op;

  // WRITE LINE QUEUE
  w_op_t [W_Q_DEPTH-1:0] wq_r;
  logic [W_PTR_W-1:0] wq_rd_r;
  logic [W_PTR_W-1:0] wq_wr_r;
  logic [W_PTR_W:0] wq_count_r;
  logic [W_PTR_W:0] wq_count_nxt;
  logic wq_push;

  // OLD MARKS
  logic [AR_Q_DEPTH-1:0] arq_live;
  logic [AR_Q_DEPTH-1:0] arq_old_r;
  logic [AR_Q_DEPTH-1:0] arq_old_nxt;
  logic arq_head_old;
  logic cur_old_r;
  logic cur_old_nxt;
  logic [AW_Q_DEPTH-1:0] awq_live;
  logic [AW_Q_DEPTH-1:0] awq_old_r;
  logic [AW_Q_DEPTH-1:0] awq_old_nxt;
  logic w_old;  // mark of the line op being joined
  logic [W_Q_DEPTH-1:0] wq_live;
  logic [W_Q_DEPTH-1:0] wq_old_r;
  logic [W_Q_DEPTH-1:0] wq_old_nxt;
  logic wq_head_old;

  // OPENS
  logic rd_open_r;
  logic rd_open_epoch_r;
  logic wr_open_r;
  logic wr_open_epoch_r;

  // AR HANDSHAKE CHECKS
  assign o_ar_kid = i_aruser[KID_W-1:0];
  assign o_arready = ar_space_r && i_scrub_done && !i_hs_block;
  assign ar_hs = i_arvalid && o_arready;
  assign ar_span = burst_span(i_araddr[PAGE_OFS_W-1:0], i_arlen, i_arsize, i_arburst);
  assign ar_err = request_error(ar_span.ok, o_ar_kid, i_ar_kid_valid, i_kid_lo, i_kid_hi);
  assign ar_req = '{
          id: i_arid,
          line: i_araddr[ADDR_W-1:LINE_OFS_W],
          ofs: i_araddr[LINE_OFS_W-1:0],
          size: i_arsize,
          len: i_arlen,
          lines: (ar_err == ERR_NONE) ? ar_span.lines : BURST_CNT_W'(1),
          kid: o_ar_kid,
          cipher: cipher_of(o_ar_kid, i_ar_kid_xts256),
          integrity: integrity_of(o_ar_kid, i_ar_kid_integrity, ar_err),
          err: ar_err
      };

  // LINE SPLIT
  assign cur_last = (cur_beats_r.rest == '0);
  assign cur_take = !cur_valid_r || (i_rd_grant && cur_last);
  assign load_queued = cur_take && (arq_count_r != '0);
  assign load_direct = cur_take && (arq_count_r == '0) && ar_hs;
  assign arq_push = ar_hs && !load_direct;
  assign arq_count_nxt = arq_count_r + (AR_PTR_W + 1)'(arq_push) - (AR_PTR_W + 1)'(load_queued);

  // A failed request sends all its beats on one line op. Its error selects the split last,
  // because it comes through the burst checks from the AR handshake.
  always_comb begin
    cur_valid_nxt = cur_valid_r;
    cur_nxt = cur_r;
    cur_beats_nxt = cur_beats_r;
    if (cur_take) begin
      cur_valid_nxt = load_queued || load_direct;
      cur_nxt = load_queued ? arq_r[arq_rd_r] : ar_req;
      cur_beats_nxt = take_beats(cur_nxt.len, line_room(cur_nxt.ofs, cur_nxt.size));
      if (cur_nxt.err != ERR_NONE) cur_beats_nxt = '{beats: cur_nxt.len, rest: '0};
    end else if (i_rd_grant) begin
      cur_nxt.line  = cur_r.line + 1'b1;
      cur_beats_nxt = take_beats(cur_beats_r.rest - 1'b1, line_room('0, cur_r.size));
    end
  end

  assign o_rd_valid = cur_valid_r;
  assign o_rd_line = '{
          line: cur_r.line,
          kid: cur_r.kid,
          cipher: cur_r.cipher,
          integrity: cur_r.integrity,
          epoch: cur_old_r ? !i_epoch : i_epoch,
          err: cur_r.err
      };

  // AW HANDSHAKE CHECKS
  assign o_aw_kid = i_awuser[KID_W-1:0];
  assign o_awready = aw_space_r && slot_avail && i_scrub_done && !i_hs_block;
  assign aw_hs = i_awvalid && o_awready;
  assign aw_span = burst_span(i_awaddr[PAGE_OFS_W-1:0], i_awlen, i_awsize, i_awburst);
  assign aw_err = request_error(aw_span.ok, o_aw_kid, i_aw_kid_valid, i_kid_lo, i_kid_hi);
  assign aw_req = '{
          req: '{
              id: i_awid,
              line: i_awaddr[ADDR_W-1:LINE_OFS_W],
              ofs: i_awaddr[LINE_OFS_W-1:0],
              size: i_awsize,
              len: i_awlen,
              lines: (aw_err == ERR_NONE) ? aw_span.lines : BURST_CNT_W'(1),
              kid: o_aw_kid,
              cipher: cipher_of(o_aw_kid, i_aw_kid_xts256),
              integrity: integrity_of(o_aw_kid, i_aw_kid_integrity, aw_err),
              err: aw_err
          },
          bslot: slot
      };

  // BEAT LANES
  assign w_head = awq_r[awq_rd_r];
  assign w_ok = (w_head.req.err == ERR_NONE);
  assign w_final = (wbeat_r == w_head.req.len);
  assign beat_ofs = (wbeat_r == '0) ? w_head.req.ofs : beat_ofs_r;
  assign beat_end = beat_ofs | size_mask(w_head.req.size);
  assign line_end = (beat_end == '1);

  always_comb begin
    for (int b = 0; b < LINE_BYTES; b++) begin
      beat_lanes[b] = (line_ofs_t'(b) >= beat_ofs) && (line_ofs_t'(b) <= beat_end);
    end
  end

  // W JOIN
  assign o_wready = w_ready_r && i_scrub_done;
  assign w_hs = i_wvalid && o_wready;
  assign join_mask = join_mask_r | (i_wstrb & beat_lanes);

  always_comb begin
    for (int b = 0; b < LINE_BYTES; b++) begin
      join_data[8*b+:8] = beat_lanes[b] ? i_wdata[8*b+:8] : join_data_r[8*b+:8];
    end
  end

  // A request that failed at its handshake sends one line op with its last W beat, so its B
  // can never leave before the data phase has ended.
  assign wq_push = w_hs && (w_final || (w_ok && line_end));
  assign awq_count_nxt = awq_count_r + (AW_PTR_W + 1)'(aw_hs) - (AW_PTR_W + 1)'(w_hs && w_final);
  assign wq_count_nxt = wq_count_r + (W_PTR_W + 1)'(wq_push) - (W_PTR_W + 1)'(i_wr_grant);

  always_comb begin
    w_op.op.line = w_head.req.line + line_idx_t'(wline_r);
    w_op.op.kid = w_head.req.kid;
    w_op.op.cipher = w_head.req.cipher;
    w_op.op.integrity = w_head.req.integrity;
    w_op.op.epoch = 1'b0;  // set from the mark when the line leaves
    w_op.op.err = w_head.req.err;
    w_op.op.counted = w_ok;
    w_op.op.rmw = 1'b0;
    w_op.op.noop = 1'b0;
    w_op.op.bslot = w_head.bslot;
    w_op.data = join_data;
    w_op.mask = join_mask;
    if (w_ok) begin
      if (!IO_PORT) begin
        if (join_mask != '1) begin
          w_op.op.err = ERR_UNSUPPORTED;
          w_op.op.integrity = 1'b0;
        end
      end else if (join_mask == '0) begin
        w_op.op.noop = 1'b1;
      end else if (join_mask != '1) begin
        w_op.op.rmw = 1'b1;
      end
    end
    w_op.op.job = 1'b0;
    w_op.op.src_kid = '0;
    w_op.op.src_cipher = CIPH_BYPASS;
    w_op.op.src_integrity = 1'b0;
    w_op.op.src_epoch = 1'b0;
  end

  assign o_wr_valid = (wq_count_r != '0);

  // A host line fetches and writes under one key, so the queue holds no second set
  always_comb begin
    o_wr_line = wq_r[wq_rd_r].op;
    o_wr_line.epoch = wq_head_old ? !i_epoch : i_epoch;
    o_wr_line.src_kid = o_wr_line.kid;
    o_wr_line.src_cipher = o_wr_line.cipher;
    o_wr_line.src_integrity = o_wr_line.integrity;
    o_wr_line.src_epoch = o_wr_line.epoch;
  end

  assign o_wr_data = wq_r[wq_rd_r].data;
  assign o_wr_mask = wq_r[wq_rd_r].mask;

  // OLD MARKS
  // The key store writes the new words in S+1, and the marks are set at the end of that cycle,
  // when the epoch flips. No request is handshaken or granted in S or S+1, so a marked line
  // leaves with the epoch that is retiring from then on.
  always_comb begin
    for (int i = 0; i < AR_Q_DEPTH; i++) begin
      arq_live[i] = ({1'b0, AR_PTR_W'(i) - arq_rd_r} < arq_count_r);
    end
    for (int i = 0; i < AW_Q_DEPTH; i++) begin
      awq_live[i] = ({1'b0, AW_PTR_W'(i) - awq_rd_r} < awq_count_r);
    end
    for (int i = 0; i < W_Q_DEPTH; i++) begin
      wq_live[i] = ({1'b0, W_PTR_W'(i) - wq_rd_r} < wq_count_r);
    end
  end

  assign arq_head_old = arq_old_r[arq_rd_r]
      || switch_hit(i_switch, i_switch_kid, arq_r[arq_rd_r].kid, arq_r[arq_rd_r].err == ERR_NONE);
  assign w_old = awq_old_r[awq_rd_r] || switch_hit(i_switch, i_switch_kid, w_head.req.kid, w_ok);
  assign wq_head_old = wq_old_r[wq_rd_r];

  always_comb begin
    arq_old_nxt = arq_old_r;
    for (int i = 0; i < AR_Q_DEPTH; i++) begin
      if (arq_live[i] && switch_hit(i_switch, i_switch_kid, arq_r[i].kid, arq_r[i].err == ERR_NONE))
        arq_old_nxt[i] = 1'b1;
    end
    if (load_queued) arq_old_nxt[arq_rd_r] = 1'b0;
    if (arq_push) arq_old_nxt[arq_wr_r] = 1'b0;

    cur_old_nxt = cur_old_r
        || (cur_valid_r && switch_hit(i_switch, i_switch_kid, cur_r.kid, cur_r.err == ERR_NONE));
    if (cur_take) cur_old_nxt = load_queued && arq_head_old;

    awq_old_nxt = awq_old_r;
    for (int i = 0; i < AW_Q_DEPTH; i++) begin
      if (awq_live[i] && switch_hit(i_switch, i_switch_kid, awq_r[i].req.kid,
                                    awq_r[i].req.err == ERR_NONE))
        awq_old_nxt[i] = 1'b1;
    end
    if (w_hs && w_final) awq_old_nxt[awq_rd_r] = 1'b0;
    if (aw_hs) awq_old_nxt[awq_wr_r] = 1'b0;

    wq_old_nxt = wq_old_r;
    for (int i = 0; i < W_Q_DEPTH; i++) begin
      if (wq_live[i] && switch_hit(i_switch, i_switch_kid, wq_r[i].op.kid, wq_r[i].op.counted))
        wq_old_nxt[i] = 1'b1;
    end
    if (i_wr_grant) wq_old_nxt[wq_rd_r] = 1'b0;
    if (wq_push) wq_old_nxt[wq_wr_r] = w_old;
  end

  assign o_old_pending = (arq_old_r != '0) || cur_old_r || (awq_old_r != '0) || (wq_old_r != '0);

  // OPENS
  // Registered, which keeps the key store's count adders off the grant path
  assign o_rd_open = rd_open_r;
  assign o_rd_open_epoch = rd_open_epoch_r;
  assign o_wr_open = wr_open_r;
  assign o_wr_open_epoch = wr_open_epoch_r;

  // RESPONSES
  ime_intake_rresp u_rresp (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_grant(i_rd_grant),
      .i_grant_tag(i_rd_tag),
      .i_grant_id(cur_r.id),
      .i_grant_last(cur_last),
      .i_grant_beats(cur_beats_r.beats),
      .i_done_valid(i_rd_done_valid),
      .i_done_tag(i_rd_done_tag),
      .i_done_err(i_rd_done_err),
      .i_done_data(i_rd_done_data),
      .o_rdb_req(o_rdb_req),
      .o_rdb_tag(o_rdb_tag),
      .i_rdb_gnt(i_rdb_gnt),
      .i_rdb_data(i_rdb_data),
      .o_rid(o_rid),
      .o_rdata(o_rdata),
      .o_rresp(o_rresp),
      .o_rlast(o_rlast),
      .o_rvalid(o_rvalid),
      .i_rready(i_rready),
      .o_free_valid(o_rd_free_valid),
      .o_free_tag(o_rd_free_tag)
  );

  ime_intake_bresp #(
      .PORT(IO_PORT)
  ) u_bresp (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_slot_avail(slot_avail),
      .o_slot(slot),
      .i_take(aw_hs),
      .i_take_id(i_awid),
      .i_take_lines(aw_req.req.lines),
      .i_take_err(aw_err != ERR_NONE),
      .i_wr_done_valid(i_wr_done_valid),
      .i_wr_done_port(i_wr_done_port),
      .i_wr_done_bslot(i_wr_done_bslot),
      .i_wr_done_err(i_wr_done_err),
      .o_bid(o_bid),
      .o_bresp(o_bresp),
      .o_bvalid(o_bvalid),
      .i_bready(i_bready)
  );

  // CONTROL REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_space_r <= 1'b0;
      arq_rd_r <= '0;
      arq_wr_r <= '0;
      arq_count_r <= '0;
      cur_valid_r <= 1'b0;
      aw_space_r <= 1'b0;
      awq_rd_r <= '0;
      awq_wr_r <= '0;
      awq_count_r <= '0;
      wbeat_r <= '0;
      wline_r <= '0;
      join_mask_r <= '0;
      w_ready_r <= 1'b0;
      wq_rd_r <= '0;
      wq_wr_r <= '0;
      wq_count_r <= '0;
      arq_old_r <= '0;
      cur_old_r <= 1'b0;
      awq_old_r <= '0;
      wq_old_r <= '0;
      rd_open_r <= 1'b0;
      rd_open_epoch_r <= 1'b0;
      wr_open_r <= 1'b0;
      wr_open_epoch_r <= 1'b0;
    end else begin
      ar_space_r <= (arq_count_nxt != AR_Q_FULL);
      if (arq_push) arq_wr_r <= arq_wr_r + 1'b1;
      if (load_queued) arq_rd_r <= arq_rd_r + 1'b1;
      arq_count_r <= arq_count_nxt;
      cur_valid_r <= cur_valid_nxt;

      aw_space_r  <= (awq_count_nxt != AW_Q_FULL);
      if (aw_hs) awq_wr_r <= awq_wr_r + 1'b1;
      if (w_hs && w_final) awq_rd_r <= awq_rd_r + 1'b1;
      awq_count_r <= awq_count_nxt;
      if (w_hs) wbeat_r <= w_final ? '0 : wbeat_r + 1'b1;
      if (wq_push) wline_r <= w_final ? '0 : wline_r + 1'b1;
      if (wq_push) join_mask_r <= '0;
      else if (w_hs && w_ok) join_mask_r <= join_mask;

      w_ready_r <= (awq_count_nxt != '0) && (wq_count_nxt != W_Q_FULL);
      if (wq_push) wq_wr_r <= wq_wr_r + 1'b1;
      if (i_wr_grant) wq_rd_r <= wq_rd_r + 1'b1;
      wq_count_r <= wq_count_nxt;

      arq_old_r <= arq_old_nxt;
      cur_old_r <= cur_old_nxt;
      awq_old_r <= awq_old_nxt;
      wq_old_r <= wq_old_nxt;

      rd_open_r <= i_rd_grant && (cur_r.err == ERR_NONE);
      rd_open_epoch_r <= o_rd_line.epoch;
      wr_open_r <= i_wr_grant && o_wr_line.counted;
      wr_open_epoch_r <= o_wr_line.epoch;
    end
  end

  // DATA REGISTERS
  always_ff @(posedge i_clk) begin
    if (arq_push) arq_r[arq_wr_r] <= ar_req;
    cur_r <= cur_nxt;
    cur_beats_r <= cur_beats_nxt;
    if (aw_hs) awq_r[awq_wr_r] <= aw_req;
    if (w_hs) begin
      beat_ofs_r  <= beat_end + 1'b1;
      join_data_r <= join_data;
    end
    if (wq_push) wq_r[wq_wr_r] <= w_op;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_arvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_arvalid && !o_arready) |=> i_arvalid && $stable(
      i_arid
  ) && $stable(
      i_araddr
  ) && $stable(
      i_arlen
  ) && $stable(
      i_arsize
  ) && $stable(
      i_arburst
  ) && $stable(
      i_aruser
  ));

  a_awvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_awvalid && !o_awready) |=> i_awvalid && $stable(
      i_awid
  ) && $stable(
      i_awaddr
  ) && $stable(
      i_awlen
  ) && $stable(
      i_awsize
  ) && $stable(
      i_awburst
  ) && $stable(
      i_awuser
  ));

  a_wvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_wvalid && !o_wready) |=> i_wvalid && $stable(
      i_wdata
  ) && $stable(
      i_wstrb
  ) && $stable(
      i_wlast
  ));

  a_wlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_hs |-> (i_wlast == w_final));

  // A waiting line takes the new epoch at a switch unless it is marked old
  rd_line_t rd_line_fixed;
  wr_line_t wr_line_fixed;

  always_comb begin
    rd_line_fixed = o_rd_line;
    rd_line_fixed.epoch = 1'b0;
    wr_line_fixed = o_wr_line;
    wr_line_fixed.epoch = 1'b0;
    wr_line_fixed.src_epoch = 1'b0;
  end

  a_rd_op_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rd_valid && !i_rd_grant) |=> o_rd_valid && $stable(rd_line_fixed)
      && ($stable(o_rd_line.epoch) || $past(i_switch)));

  a_wr_op_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_wr_valid && !i_wr_grant) |=> o_wr_valid && $stable(wr_line_fixed)
      && ($stable(o_wr_line.epoch) || $past(i_switch)) && $stable(o_wr_data) && $stable(o_wr_mask));

  a_rd_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_grant |-> o_rd_valid);

  a_wr_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_grant |-> o_wr_valid);

  a_arq_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arq_push |-> (arq_count_r != AR_Q_FULL));

  a_awq_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_hs |-> (awq_count_r != AW_Q_FULL));

  a_wq_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wq_push |-> (wq_count_r != W_Q_FULL));

  a_w_needs_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_hs |-> (awq_count_r != '0));

  // The line split and the W join must agree with the line count taken at the handshake.
  logic [BURST_CNT_W-1:0] rd_lines_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rd_lines_r <= '0;
    else if (i_rd_grant) rd_lines_r <= cur_last ? '0 : rd_lines_r + 1'b1;
  end

  a_rd_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rd_grant && cur_last && (cur_r.err == ERR_NONE)) |-> (rd_lines_r + 1'b1 == cur_r.lines));

  a_wr_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (wq_push && w_final && w_ok) |-> (wline_r + 1'b1 == w_head.req.lines));

  // Old marks are set only in S+1, when the intake is still, and only after the last drain ended
  a_switch_still :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_switch |-> !ar_hs && !aw_hs && !i_rd_grant && !i_wr_grant && !o_old_pending);

  a_old_from_switch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(o_old_pending) |-> $past(i_switch));

  a_old_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((arq_old_r & ~arq_live) == '0) && ((awq_old_r & ~awq_live) == '0)
      && ((wq_old_r & ~wq_live) == '0) && (!cur_old_r || cur_valid_r));

  a_old_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rd_valid && cur_old_r |-> cur_r.err == ERR_NONE)
      and (o_wr_valid && wq_head_old |-> o_wr_line.counted));

  a_rd_integrity_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_valid && o_rd_line.integrity |-> o_rd_line.err == ERR_NONE && o_rd_line.kid != '0);

  a_wr_integrity_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid && o_wr_line.integrity |-> o_wr_line.err == ERR_NONE && o_wr_line.kid != '0);

  a_no_handshake_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_hs_block || !i_scrub_done) |-> !o_arready && !o_awready);
`endif

endmodule
