// Write response slots and per-ID B order of one upstream port.
module ime_intake_bresp
  import ime_pkg::*;
#(
    parameter bit PORT = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // SLOT TAKEN AT THE AW HANDSHAKE
    output logic                     o_slot_avail,
    output bslot_t                   o_slot,
    input  logic                     i_take,
    input  up_id_t                   i_take_id,
    input  logic   [BURST_CNT_W-1:0] i_take_lines,  // line ops the burst will send
    input  logic                     i_take_err,    // failed at its handshake

    // WRITE COMPLETIONS
    input logic   [1:0] i_wr_done_valid,
    input logic   [1:0] i_wr_done_port,
    input bslot_t [1:0] i_wr_done_bslot,
    input logic   [1:0] i_wr_done_err,

    // B CHANNEL
    output up_id_t                  o_bid,
    output logic   [AXI_RESP_W-1:0] o_bresp,
    output logic                    o_bvalid,
    input  logic                    i_bready
);

  localparam int FREE_CNT_W = BSLOT_W + 1;
  localparam logic [FREE_CNT_W-1:0] ALL_SLOTS = FREE_CNT_W'(BSLOTS);
  localparam logic [BURST_CNT_W-1:0] ONE_LINE = BURST_CNT_W'(1);
  localparam logic [BURST_CNT_W-1:0] TWO_LINES = BURST_CNT_W'(2);
  localparam logic [BURST_CNT_W-1:0] MAX_LINES = BURST_CNT_W'(MAX_BURST_LINES);

  // FREE SLOTS
  bslot_t [BSLOTS-1:0] free_r;
  bslot_t free_rd_r;
  bslot_t free_wr_r;
  logic [FREE_CNT_W-1:0] free_count_r;

  // SLOT STATE
  logic take_valid_r;
  bslot_t take_slot_r;
  up_id_t take_id_r;
  logic [BURST_CNT_W-1:0] take_lines_r;
  logic take_err_r;
  logic [BSLOTS-1:0][BURST_CNT_W-1:0] left_r;
  logic [BSLOTS-1:0][BURST_CNT_W-1:0] left_nxt;
  logic [BSLOTS-1:0] failed_r;
  logic [BSLOTS-1:0] failed_nxt;

  // COMPLETION
  logic [1:0] hit;
  logic same_slot;
  logic [1:0] slot_done;

  // ORDER AND OUTPUT
  logic ready_valid;
  bslot_t ready_slot;
  logic load;
  logic [BSLOTS-1:0] slot_head;
  up_id_t [BSLOTS-1:0] slot_id;
  logic bvalid_r;
  up_id_t bid_r;
  logic [AXI_RESP_W-1:0] bresp_r;

  assign o_slot_avail = (free_count_r != '0);
  assign o_slot = free_r[free_rd_r];

  // LINE COMPLETIONS
  always_comb begin
    for (int k = 0; k < 2; k++) hit[k] = i_wr_done_valid[k] && (i_wr_done_port[k] == PORT);
  end

  // Two lines of one burst can complete in the same cycle, which then counts as one slot event.
  assign same_slot = hit[0] && hit[1] && (i_wr_done_bslot[0] == i_wr_done_bslot[1]);
  assign slot_done[0] = hit[0]
      && (left_r[i_wr_done_bslot[0]] == (same_slot ? TWO_LINES : ONE_LINE));
  assign slot_done[1] = hit[1] && !same_slot && (left_r[i_wr_done_bslot[1]] == ONE_LINE);

  always_comb begin
    left_nxt   = left_r;
    failed_nxt = failed_r;
    for (int k = 0; k < 2; k++) begin
      if (hit[k]) begin
        left_nxt[i_wr_done_bslot[k]] = left_nxt[i_wr_done_bslot[k]] - 1'b1;
        if (i_wr_done_err[k]) failed_nxt[i_wr_done_bslot[k]] = 1'b1;
      end
    end
    if (take_valid_r) begin
      left_nxt[take_slot_r]   = take_lines_r;
      failed_nxt[take_slot_r] = take_err_r;
    end
  end

  ime_resp_order #(
      .ENTRIES(BSLOTS),
      .IDX_W  (BSLOT_W),
      .ID_W   (UP_ID_W),
      .DONES  (2)
  ) u_order (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_alloc_valid(take_valid_r),
      .i_alloc_idx(take_slot_r),
      .i_alloc_id(take_id_r),
      .i_done_valid(slot_done),
      .i_done_idx(i_wr_done_bslot),
      .o_ready_valid(ready_valid),
      .o_ready_idx(ready_slot),
      .i_pop(load),
      .i_bypass_valid(1'b0),
      .i_bypass_idx('0),
      .o_head(slot_head),
      .o_id(slot_id)
  );

  // B OUTPUT
  assign load = ready_valid && (!bvalid_r || i_bready);

  assign o_bvalid = bvalid_r;
  assign o_bid = bid_r;
  assign o_bresp = bresp_r;

  // CONTROL REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < BSLOTS; s++) free_r[s] <= bslot_t'(s);
      free_rd_r <= '0;
      free_wr_r <= '0;
      free_count_r <= ALL_SLOTS;
      take_valid_r <= 1'b0;
      bvalid_r <= 1'b0;
    end else begin
      if (i_take) free_rd_r <= free_rd_r + 1'b1;
      if (load) begin
        free_r[free_wr_r] <= ready_slot;
        free_wr_r <= free_wr_r + 1'b1;
      end
      free_count_r <= free_count_r - FREE_CNT_W'(i_take) + FREE_CNT_W'(load);

      take_valid_r <= i_take;

      if (load) bvalid_r <= 1'b1;
      else if (i_bready) bvalid_r <= 1'b0;
    end
  end

  // DATA REGISTERS
  always_ff @(posedge i_clk) begin
    if (i_take) begin
      take_slot_r  <= o_slot;
      take_id_r    <= i_take_id;
      take_lines_r <= i_take_lines;
      take_err_r   <= i_take_err;
    end

    left_r   <= left_nxt;
    failed_r <= failed_nxt;

    if (load) begin
      bid_r   <= slot_id[ready_slot];
      bresp_r <= failed_r[ready_slot] ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_bvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_bvalid && !i_bready) |=> o_bvalid && $stable(
      o_bid
  ) && $stable(
      o_bresp
  ));

  // A B leaves only as the oldest of its ID
  a_b_in_id_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> slot_head[ready_slot]);

  a_take_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_slot_avail);

  a_take_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take |-> (i_take_lines != '0) && (i_take_lines <= MAX_LINES));

  a_free_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load |-> (free_count_r < ALL_SLOTS) || i_take);

  for (genvar k = 0; k < 2; k++) begin : g_done_checks
    a_line_outstanding :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        hit[k] |-> (left_r[i_wr_done_bslot[k]] != '0)
        && !(take_valid_r && (take_slot_r == i_wr_done_bslot[k])));
  end
`endif

endmodule
