// Downstream AXI4 master: AR and AW/W issue, R and B return by ID, stray responses.
module ime_ds_port
  import ime_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // READ ISSUE
    input  logic   i_ar_valid,
    input  ds_id_t i_ar_id,
    input  addr_t  i_ar_addr,
    output logic   o_ar_ready,

    // WRITE ISSUE (write-side index, RMW tags from WR_TAGS up)
    input  logic                   i_w_valid,
    input  wr_tag_t                i_w_tag,
    input  line_idx_t              i_w_line,
    input  line_data_t             i_w_data,
    input  logic       [MAC_W-1:0] i_w_mac,
    output logic                   o_w_ready,

    // AXI4 MASTER
    output ds_id_t                       o_m_awid,
    output addr_t                        o_m_awaddr,
    output logic       [  AXI_LEN_W-1:0] o_m_awlen,
    output logic       [ AXI_SIZE_W-1:0] o_m_awsize,
    output logic       [AXI_BURST_W-1:0] o_m_awburst,
    output logic                         o_m_awvalid,
    input  logic                         i_m_awready,
    output line_data_t                   o_m_wdata,
    output line_mask_t                   o_m_wstrb,
    output logic                         o_m_wlast,
    output logic       [      MAC_W-1:0] o_m_wuser,
    output logic                         o_m_wvalid,
    input  logic                         i_m_wready,
    input  ds_id_t                       i_m_bid,
    input  logic       [ AXI_RESP_W-1:0] i_m_bresp,
    input  logic                         i_m_bvalid,
    output logic                         o_m_bready,
    output ds_id_t                       o_m_arid,
    output addr_t                        o_m_araddr,
    output logic       [  AXI_LEN_W-1:0] o_m_arlen,
    output logic       [ AXI_SIZE_W-1:0] o_m_arsize,
    output logic       [AXI_BURST_W-1:0] o_m_arburst,
    output logic                         o_m_arvalid,
    input  logic                         i_m_arready,
    input  ds_id_t                       i_m_rid,
    input  line_data_t                   i_m_rdata,
    input  logic       [      MAC_W-1:0] i_m_ruser,
    input  logic       [ AXI_RESP_W-1:0] i_m_rresp,
    input  logic                         i_m_rlast,
    input  logic                         i_m_rvalid,
    output logic                         o_m_rready,

    // R AND B RETURN
    input  logic       [RD_TAGS-1:0] i_rd_tweak_done,
    input  logic                     i_bank_stall_early,
    output logic                     o_r_valid,
    output ds_id_t                   o_r_id,
    output line_data_t               o_r_data,
    output logic       [  MAC_W-1:0] o_r_mac,             // RUSER of the beat
    output logic                     o_r_err,
    output logic                     o_b_valid,
    output ds_id_t                   o_b_id,
    output logic                     o_b_err,

    // STRAY RESPONSES
    output logic       o_err_valid,
    output err_entry_t o_err
);

  typedef struct packed {
    ds_id_t           id;
    logic             err;
    logic             stray;
    logic [MAC_W-1:0] mac;
    line_data_t       data;
  } r_beat_t;

  typedef struct packed {
    logic [MAC_W-1:0] mac;
    line_data_t data;
  } w_beat_t;

  typedef struct packed {
    ds_kind_e kind;
    ds_tag_t  tag;
  } ds_id_fields_t;

  ds_id_fields_t                rid_fields;
  ds_id_fields_t                bid_fields;
  ds_id_fields_t                arid_fields;
  ds_id_fields_t                awid_fields;
  ds_id_fields_t                head_id_fields;

  // AR
  logic                         arvalid_r;
  ds_id_t                       arid_r;
  addr_t                        araddr_r;
  logic                         ar_handshake;

  // OUTSTANDING REQUESTS
  logic          [ RD_TAGS-1:0] read_out_r;
  logic          [RMW_TAGS-1:0] fetch_out_r;
  logic          [ WR_TAGS-1:0] write_out_r;
  logic          [RMW_TAGS-1:0] rmw_write_out_r;

  // R CAPTURE
  logic                         r_handshake;
  r_beat_t                      r_in;
  logic                         r_in_known;
  r_beat_t                      r_head_r;
  r_beat_t                      r_tail_r;
  logic          [         1:0] r_count_r;
  logic                         r_full_r;
  logic                         stall_late_r;  // bank stall, one cycle behind the early copy
  logic                         r_head_ready;
  logic                         r_pop_fwd;
  logic                         r_pop_stray;
  logic                         r_pop;
  logic          [         1:0] r_count_nxt;

  // AW AND W
  logic                         awvalid_r;
  ds_id_t                       awid_r;
  addr_t                        awaddr_r;
  logic                         aw_handshake;
  logic                         aw_free;
  w_beat_t                      w_in;
  w_beat_t                      w_head_r;
  w_beat_t                      w_tail_r;
  logic          [         1:0] w_count_r;
  logic                         w_handshake;
  logic                         w_free;
  logic                         w_accept;
  ds_id_t                       w_id;

  // B
  logic                         b_valid_r;
  logic                         b_ready_r;
  ds_id_t                       b_id_r;
  logic                         b_err_r;
  logic                         b_stray_r;
  logic                         b_known;

  assign rid_fields     = i_m_rid;
  assign bid_fields     = i_m_bid;
  assign arid_fields    = arid_r;
  assign awid_fields    = awid_r;
  assign head_id_fields = r_head_r.id;

  // ---------------------------------------------------------------------------
  // AR CHANNEL
  // ---------------------------------------------------------------------------

  assign o_ar_ready     = !arvalid_r || i_m_arready;
  assign ar_handshake   = arvalid_r && i_m_arready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arvalid_r <= 1'b0;
    end else if (o_ar_ready) begin
      arvalid_r <= i_ar_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ar_valid && o_ar_ready) begin
      arid_r   <= i_ar_id;
      araddr_r <= i_ar_addr;
    end
  end

  assign o_m_arvalid  = arvalid_r;
  assign o_m_arid     = arid_r;
  assign o_m_araddr   = araddr_r;
  assign o_m_arlen    = '0;
  assign o_m_arsize   = AXI_SIZE_LINE;
  assign o_m_arburst  = AXI_BURST_INCR;

  // ---------------------------------------------------------------------------
  // AW AND W CHANNELS
  // ---------------------------------------------------------------------------

  // A line is taken only when both its AW and its W have room, and both are loaded in the same
  // cycle. The W queue therefore never holds a beat whose AW has not been presented.
  assign aw_handshake = awvalid_r && i_m_awready;
  assign w_handshake  = (w_count_r != 2'd0) && i_m_wready;
  assign aw_free      = !awvalid_r || i_m_awready;
  assign w_free       = (w_count_r != 2'd2) || i_m_wready;
  assign o_w_ready    = aw_free && w_free;
  assign w_accept     = i_w_valid && o_w_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awvalid_r <= 1'b0;
    end else if (aw_free) begin
      awvalid_r <= w_accept;
    end
  end

  always_comb begin
    w_id = {DS_KIND_WRITE, ds_tag_t'(i_w_tag)};
    if (i_w_tag >= wr_tag_t'(WR_TAGS)) begin
      w_id = {DS_KIND_RMW, ds_tag_t'(i_w_tag - wr_tag_t'(WR_TAGS))};
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_accept) begin
      awid_r   <= w_id;
      awaddr_r <= {i_w_line, LINE_OFS_W'(0)};
    end
  end

  // W queue, two beats, head drives the bus
  assign w_in.mac  = i_w_mac;
  assign w_in.data = i_w_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_count_r <= '0;
    end else begin
      w_count_r <= w_count_r + 2'(w_accept) - 2'(w_handshake);
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_handshake) begin
      w_head_r <= (w_count_r == 2'd2) ? w_tail_r : w_in;
    end else if (w_accept && w_count_r == 2'd0) begin
      w_head_r <= w_in;
    end
    if (w_accept && (w_count_r - 2'(w_handshake)) == 2'd1) begin
      w_tail_r <= w_in;
    end
  end

  assign o_m_awvalid = awvalid_r;
  assign o_m_awid    = awid_r;
  assign o_m_awaddr  = awaddr_r;
  assign o_m_awlen   = '0;
  assign o_m_awsize  = AXI_SIZE_LINE;
  assign o_m_awburst = AXI_BURST_INCR;
  assign o_m_wvalid  = (w_count_r != 2'd0);
  assign o_m_wdata   = w_head_r.data;
  assign o_m_wuser   = w_head_r.mac;
  assign o_m_wstrb   = '1;
  assign o_m_wlast   = 1'b1;

  // ---------------------------------------------------------------------------
  // OUTSTANDING REQUESTS
  // ---------------------------------------------------------------------------

  always_comb begin
    r_in_known = 1'b0;
    if (rid_fields.kind == DS_KIND_READ) r_in_known = read_out_r[rid_fields.tag];
    else if (rid_fields.kind == DS_KIND_RMW && rid_fields.tag < DS_TAG_W'(RMW_TAGS)) begin
      r_in_known = fetch_out_r[rid_fields.tag[RMW_TAG_W-1:0]];
    end

    b_known = 1'b0;
    if (bid_fields.kind == DS_KIND_WRITE && 32'(bid_fields.tag) < WR_TAGS) begin
      b_known = write_out_r[bid_fields.tag];
    end else if (bid_fields.kind == DS_KIND_RMW && bid_fields.tag < DS_TAG_W'(RMW_TAGS)) begin
      b_known = rmw_write_out_r[bid_fields.tag[RMW_TAG_W-1:0]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_out_r      <= '0;
      fetch_out_r     <= '0;
      write_out_r     <= '0;
      rmw_write_out_r <= '0;
    end else begin
      if (r_handshake && r_in_known) begin
        if (rid_fields.kind == DS_KIND_READ) read_out_r[rid_fields.tag] <= 1'b0;
        else fetch_out_r[rid_fields.tag[RMW_TAG_W-1:0]] <= 1'b0;
      end
      if (ar_handshake) begin
        if (arid_fields.kind == DS_KIND_READ) read_out_r[arid_fields.tag] <= 1'b1;
        else fetch_out_r[arid_fields.tag[RMW_TAG_W-1:0]] <= 1'b1;
      end
      if (i_m_bvalid && b_ready_r && b_known) begin
        if (bid_fields.kind == DS_KIND_WRITE) write_out_r[bid_fields.tag] <= 1'b0;
        else rmw_write_out_r[bid_fields.tag[RMW_TAG_W-1:0]] <= 1'b0;
      end
      if (aw_handshake) begin
        if (awid_fields.kind == DS_KIND_WRITE) write_out_r[awid_fields.tag] <= 1'b1;
        else rmw_write_out_r[awid_fields.tag[RMW_TAG_W-1:0]] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // R CAPTURE
  // ---------------------------------------------------------------------------

  // Beats are taken into a two-entry queue. The head goes to the tracker and the read lanes once its
  // tweak is done, and never in the two bank stall cycles, because the R-K1D lookup happens in the
  // cycle of o_r_valid. No beat is taken while the early stall is high.
  assign o_m_rready = !r_full_r && !i_bank_stall_early;
  assign r_handshake = i_m_rvalid && o_m_rready;

  assign r_in.id = i_m_rid;
  assign r_in.err = (i_m_rresp != AXI_RESP_OKAY);
  assign r_in.stray = !r_in_known;
  assign r_in.mac = i_m_ruser;
  assign r_in.data = i_m_rdata;

  always_comb begin
    r_head_ready = 1'b1;
    if (head_id_fields.kind == DS_KIND_READ) r_head_ready = i_rd_tweak_done[head_id_fields.tag];
  end

  assign r_pop_fwd = (r_count_r != 2'd0) && !r_head_r.stray && r_head_ready && !stall_late_r;
  assign r_pop_stray = (r_count_r != 2'd0) && r_head_r.stray && !(b_valid_r && b_stray_r);
  assign r_pop = r_pop_fwd || r_pop_stray;
  assign r_count_nxt = r_count_r + 2'(r_handshake) - 2'(r_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_count_r    <= '0;
      r_full_r     <= 1'b1;  // holds RREADY low in reset
      stall_late_r <= 1'b0;
    end else begin
      r_count_r    <= r_count_nxt;
      r_full_r     <= (r_count_nxt == 2'd2);
      stall_late_r <= i_bank_stall_early;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_pop) begin
      r_head_r <= (r_count_r == 2'd2) ? r_tail_r : r_in;
    end else if (r_handshake && r_count_r == 2'd0) begin
      r_head_r <= r_in;
    end
    if (r_handshake && (r_count_r - 2'(r_pop)) == 2'd1) begin
      r_tail_r <= r_in;
    end
  end

  assign o_r_valid = r_pop_fwd;
  assign o_r_id    = r_head_r.id;
  assign o_r_data  = r_head_r.data;
  assign o_r_mac   = r_head_r.mac;
  assign o_r_err   = r_head_r.err;

  // ---------------------------------------------------------------------------
  // B CAPTURE
  // ---------------------------------------------------------------------------

  assign o_m_bready = b_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_ready_r <= 1'b0;
      b_valid_r <= 1'b0;
    end else begin
      b_ready_r <= 1'b1;
      b_valid_r <= i_m_bvalid && b_ready_r;
    end
  end

  always_ff @(posedge i_clk) begin
    b_id_r    <= i_m_bid;
    b_err_r   <= (i_m_bresp != AXI_RESP_OKAY);
    b_stray_r <= !b_known;
  end

  assign o_b_valid = b_valid_r && !b_stray_r;
  assign o_b_id    = b_id_r;
  assign o_b_err   = b_err_r;

  // ---------------------------------------------------------------------------
  // STRAY LOG
  // ---------------------------------------------------------------------------

  // A stray B takes the log port first because B cannot be held. A stray R waits in the queue.
  assign o_err_valid = (b_valid_r && b_stray_r) || r_pop_stray;

  always_comb begin
    o_err       = '0;
    o_err.write = b_valid_r && b_stray_r;
    o_err.cause = ERR_STRAY;
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Channels hold until accepted
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_arvalid && !i_m_arready |=> o_m_arvalid && $stable(
      o_m_arid
  ) && $stable(
      o_m_araddr
  ))
  else $error("AR changed before it was accepted");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_awvalid && !i_m_awready |=> o_m_awvalid && $stable(
      o_m_awid
  ) && $stable(
      o_m_awaddr
  ))
  else $error("AW changed before it was accepted");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_wvalid && !i_m_wready |=> o_m_wvalid && $stable(
      o_m_wdata
  ) && $stable(
      o_m_wuser
  ))
  else $error("W changed before it was accepted");

  // Queues
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_count_r <= 2'd2)
  else $error("R queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_count_r <= 2'd2)
  else $error("W queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_handshake |-> r_count_r != 2'd2)
  else $error("R beat taken into a full queue");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(r_handshake && i_bank_stall_early))
  else $error("R handshake during the early bank stall");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_r_valid && stall_late_r))
  else $error("R beat forwarded during the bank stall");

  // Requests and responses per ID
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_handshake && arid_fields.kind == DS_KIND_READ |-> !read_out_r[arid_fields.tag])
  else $error("read ID %0d issued twice", arid_fields.tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_handshake |-> arid_fields.kind == DS_KIND_READ || (arid_fields.kind == DS_KIND_RMW &&
        arid_fields.tag < DS_TAG_W'(RMW_TAGS) && !fetch_out_r[arid_fields.tag[RMW_TAG_W-1:0]]))
  else $error("bad AR ID");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_handshake |-> (awid_fields.kind == DS_KIND_WRITE && 32'(awid_fields.tag) < WR_TAGS &&
        !write_out_r[awid_fields.tag]) || (awid_fields.kind == DS_KIND_RMW &&
        awid_fields.tag < DS_TAG_W'(RMW_TAGS) && !rmw_write_out_r[awid_fields.tag[RMW_TAG_W-1:0]]))
  else $error("write ID %0d issued twice", awid_fields.tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_w_valid |-> i_w_tag < wr_tag_t'(WR_INDEXES))
  else $error("write tag out of range");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_handshake |-> i_m_rlast)
  else $error("single-beat read returned without RLAST");
`endif

endmodule
