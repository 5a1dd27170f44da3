// Read response sequencer of one upstream port.
module ime_intake_rresp
  import ime_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // TAG TAKEN AT ADMISSION
    input logic i_grant,
    input rd_tag_t i_grant_tag,
    input up_id_t i_grant_id,
    input logic i_grant_last,  // last line of the burst
    input logic [AXI_LEN_W-1:0] i_grant_beats,  // R beats of the line minus one

    // COMPLETIONS (0 read lanes, 1 tracker: failed reads and forwarded lines in the FDB)
    input logic       [1:0] i_done_valid,
    input rd_tag_t    [1:0] i_done_tag,
    input logic       [1:0] i_done_err,
    input line_data_t       i_done_data,

    // READ DATA BUFFER
    output logic       o_rdb_req,
    output rd_tag_t    o_rdb_tag,
    input  logic       i_rdb_gnt,
    input  line_data_t i_rdb_data,

    // R CHANNEL
    output up_id_t                      o_rid,
    output line_data_t                  o_rdata,
    output logic       [AXI_RESP_W-1:0] o_rresp,
    output logic                        o_rlast,
    output logic                        o_rvalid,
    input  logic                        i_rready,

    // TAG RELEASE
    output logic    o_free_valid,
    output rd_tag_t o_free_tag
);

  localparam int OUT_DEPTH = 3;
  localparam int OUT_PTR_W = 2;
  localparam int OUT_CNT_W = 2;
  localparam logic [OUT_PTR_W-1:0] OUT_LAST = OUT_PTR_W'(OUT_DEPTH - 1);
  localparam logic [OUT_CNT_W:0] OUT_SLOTS = (OUT_CNT_W + 1)'(OUT_DEPTH);

  typedef struct packed {
    up_id_t                id;
    logic [AXI_RESP_W-1:0] resp;
    logic                  last;
    rd_tag_t               tag;
    logic                  tag_end;  // final beat of the tag
  } beat_t;

  function automatic logic [OUT_PTR_W-1:0] out_ptr_inc(logic [OUT_PTR_W-1:0] ptr);
    return (ptr == OUT_LAST) ? '0 : ptr + 1'b1;
  endfunction

  // TAG STATE
  logic [RD_TAGS-1:0] owned_r;
  logic [RD_TAGS-1:0] failed_r;
  logic [RD_TAGS-1:0] last_r;
  logic [RD_TAGS-1:0][AXI_LEN_W-1:0] beats_r;

  // ORDER
  logic [1:0] done_mine;
  logic [1:0] order_done_valid;
  logic ready_valid;
  rd_tag_t ready_tag;
  logic order_pop;
  logic [RD_TAGS-1:0] head;
  up_id_t [RD_TAGS-1:0] tag_id;

  // BYPASS
  rd_tag_t lane_tag;
  logic bypass;
  beat_t bypass_beat;

  // FETCH
  logic head_failed;
  logic head_final;
  logic credit;
  logic issue;
  logic [AXI_LEN_W-1:0] beat_cnt_r;
  logic fetch_valid_r;
  logic fetch_rdb_r;
  beat_t fetch_beat_r;
  beat_t fetch_beat_nxt;

  // OUTPUT QUEUE
  beat_t [OUT_DEPTH-1:0] out_beat_r;
  line_data_t [OUT_DEPTH-1:0] out_data_r;
  logic [OUT_PTR_W-1:0] out_rd_r;
  logic [OUT_PTR_W-1:0] out_wr_r;
  logic [OUT_CNT_W-1:0] out_count_r;
  logic out_push;
  logic out_pop;
  beat_t push_beat;
  line_data_t push_data;
  beat_t out_head;

  // RELEASE
  logic free_valid_r;
  rd_tag_t free_tag_r;

  // COMPLETIONS OF OWN TAGS
  assign lane_tag = i_done_tag[0];

  always_comb begin
    for (int k = 0; k < 2; k++) done_mine[k] = i_done_valid[k] && owned_r[i_done_tag[k]];
  end

  // A lane result whose tag is next for its ID goes straight into the empty R output, because
  // the read data buffer round trip would miss the idle read latency budget. A line with several
  // narrow beats always takes the buffer, which holds the line until its last beat has left.
  assign bypass = done_mine[0] && head[lane_tag] && (beats_r[lane_tag] == '0) && !ready_valid
      && (out_count_r == '0) && !fetch_valid_r;

  assign bypass_beat = '{
          id: tag_id[lane_tag],
          resp: i_done_err[0] ? AXI_RESP_SLVERR : AXI_RESP_OKAY,
          last: last_r[lane_tag],
          tag: lane_tag,
          tag_end: 1'b1
      };

  assign order_done_valid = {done_mine[1], done_mine[0] && !bypass};

  ime_resp_order #(
      .ENTRIES(RD_TAGS),
      .IDX_W  (RD_TAG_W),
      .ID_W   (UP_ID_W),
      .DONES  (2)
  ) u_order (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_alloc_valid(i_grant),
      .i_alloc_idx(i_grant_tag),
      .i_alloc_id(i_grant_id),
      .i_done_valid(order_done_valid),
      .i_done_idx(i_done_tag),
      .o_ready_valid(ready_valid),
      .o_ready_idx(ready_tag),
      .i_pop(order_pop),
      .i_bypass_valid(bypass),
      .i_bypass_idx(lane_tag),
      .o_head(head),
      .o_id(tag_id)
  );

  // BEAT ISSUE
  assign head_failed = failed_r[ready_tag];
  assign head_final = (beat_cnt_r == beats_r[ready_tag]);
  assign credit = ({1'b0, out_count_r} + {{OUT_CNT_W{1'b0}}, fetch_valid_r}) < OUT_SLOTS;

  assign o_rdb_req = ready_valid && credit && !head_failed;
  assign o_rdb_tag = ready_tag;
  assign issue = ready_valid && credit && (head_failed || i_rdb_gnt);
  assign order_pop = issue && head_final;

  assign fetch_beat_nxt = '{
          id: tag_id[ready_tag],
          resp: head_failed ? AXI_RESP_SLVERR : AXI_RESP_OKAY,
          last: last_r[ready_tag] && head_final,
          tag: ready_tag,
          tag_end: head_final
      };

  // OUTPUT QUEUE
  assign out_push = fetch_valid_r || bypass;
  assign push_beat = fetch_valid_r ? fetch_beat_r : bypass_beat;

  always_comb begin
    push_data = '0;
    if (fetch_valid_r) begin
      if (fetch_rdb_r) push_data = i_rdb_data;
    end else if (!i_done_err[0]) begin
      push_data = i_done_data;
    end
  end

  assign out_head = out_beat_r[out_rd_r];
  assign out_pop = o_rvalid && i_rready;

  assign o_rvalid = (out_count_r != '0);
  assign o_rid = out_head.id;
  assign o_rresp = out_head.resp;
  assign o_rlast = out_head.last;
  assign o_rdata = out_data_r[out_rd_r];

  assign o_free_valid = free_valid_r;
  assign o_free_tag = free_tag_r;

  // CONTROL REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r <= '0;
      beat_cnt_r <= '0;
      fetch_valid_r <= 1'b0;
      out_rd_r <= '0;
      out_wr_r <= '0;
      out_count_r <= '0;
      free_valid_r <= 1'b0;
    end else begin
      if (order_pop) owned_r[ready_tag] <= 1'b0;
      if (bypass) owned_r[lane_tag] <= 1'b0;
      if (i_grant) owned_r[i_grant_tag] <= 1'b1;

      if (issue) beat_cnt_r <= head_final ? '0 : beat_cnt_r + 1'b1;
      fetch_valid_r <= issue;

      if (out_push) out_wr_r <= out_ptr_inc(out_wr_r);
      if (out_pop) out_rd_r <= out_ptr_inc(out_rd_r);
      out_count_r  <= out_count_r + OUT_CNT_W'(out_push) - OUT_CNT_W'(out_pop);

      free_valid_r <= out_pop && out_head.tag_end;
    end
  end

  // DATA REGISTERS
  always_ff @(posedge i_clk) begin
    if (i_grant) begin
      failed_r[i_grant_tag] <= 1'b0;
      last_r[i_grant_tag]   <= i_grant_last;
      beats_r[i_grant_tag]  <= i_grant_beats;
    end
    if (done_mine[0] && i_done_err[0]) failed_r[lane_tag] <= 1'b1;
    if (done_mine[1] && i_done_err[1]) failed_r[i_done_tag[1]] <= 1'b1;

    if (issue) begin
      fetch_beat_r <= fetch_beat_nxt;
      fetch_rdb_r  <= !head_failed;
    end

    if (out_push) begin
      out_beat_r[out_wr_r] <= push_beat;
      out_data_r[out_wr_r] <= push_data;
    end

    if (out_pop) free_tag_r <= out_head.tag;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rvalid && !i_rready) |=> o_rvalid && $stable(
      o_rid
  ) && $stable(
      o_rresp
  ) && $stable(
      o_rlast
  ) && $stable(
      o_rdata
  ));

  // A tag sends beats only while it is the oldest of its ID
  a_r_in_id_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (issue |-> head[ready_tag]) and (bypass |-> head[lane_tag]));

  a_one_r_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fetch_valid_r && bypass));

  a_out_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_push |-> ({1'b0, out_count_r} < OUT_SLOTS) || out_pop);

  a_grant_free_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> !owned_r[i_grant_tag]);

  a_gnt_needs_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rdb_gnt |-> o_rdb_req);
`endif

endmodule
