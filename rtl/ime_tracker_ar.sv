// Downstream AR issue of granted reads and RMW fetches.
module ime_tracker_ar
  import ime_pkg::*;
#(
    parameter int NUM_GRANTS = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // READ READINESS
    input logic     [NUM_GRANTS-1:0] i_grant_valid,
    input cam_tag_t [NUM_GRANTS-1:0] i_grant_tag,
    input logic                      i_rt_start,
    input rd_tag_t                   i_rt_start_tag,
    input logic     [   RD_TAGS-1:0] i_started,
    input logic     [   RD_TAGS-1:0] i_granted,
    input logic     [   RD_TAGS-1:0] i_failed,

    // READ PICK AND ITS LINE
    output logic      o_read_load,
    output rd_tag_t   o_read_tag,
    input  line_idx_t i_read_line,

    // RMW FETCH
    input  logic      i_fetch_valid,
    input  rmw_tag_t  i_fetch_tag,
    input  line_idx_t i_fetch_line,
    output logic      o_fetch_take,

    // AR OUT
    output logic   o_ar_valid,
    output ds_id_t o_ar_id,
    output addr_t  o_ar_addr,
    input  logic   i_ar_ready
);

  logic    [NUM_GRANTS:0] push_valid;
  rd_tag_t [NUM_GRANTS:0] push_tag;
  logic                   pick_valid;
  rd_tag_t                pick;
  logic                   free;
  logic                   fetch_first;
  logic                   read_load;
  logic                   fetch_load;
  logic                   fetch_turn_r;  // the fetch wins the next tie
  logic                   valid_r;
  ds_id_t                 id_r;
  addr_t                  addr_r;

  // READY READS
  // A read goes out once the CAM has granted it and its tweak has entered the pipe. Ready reads are
  // queued so that reads of one line leave in admission order. Within a cycle at most one read of a
  // line can become ready, because grants of a line follow admission order and so do tweak starts.
  always_comb begin
    for (int i = 0; i < NUM_GRANTS; i++) begin
      rd_tag_t tag;
      tag = i_grant_tag[i][RD_TAG_W-1:0];
      push_tag[i] = tag;
      push_valid[i] = i_grant_valid[i] && (i_grant_tag[i] < cam_tag_t'(CAM_WR_BASE)) && !i_failed[tag] &&
          (i_started[tag] || (i_rt_start && i_rt_start_tag == tag));
    end
    push_tag[NUM_GRANTS] = i_rt_start_tag;
    push_valid[NUM_GRANTS] = i_rt_start && i_granted[i_rt_start_tag] && !i_failed[i_rt_start_tag];
  end

  ime_tag_queue #(
      .N(RD_TAGS),
      .W(RD_TAG_W),
      .PUSHES(NUM_GRANTS + 1)
  ) u_queue (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(push_valid),
      .i_push_tag(push_tag),
      .i_pop(read_load),
      .o_valid(pick_valid),
      .o_tag(pick)
  );

  // READ AND FETCH ARBITRATION
  // Priority alternates when a read and a fetch both wait, so neither can hold the channel.
  assign free        = !valid_r || i_ar_ready;
  assign fetch_first = i_fetch_valid && (!pick_valid || fetch_turn_r);
  assign read_load   = free && pick_valid && !fetch_first;
  assign fetch_load  = free && fetch_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r      <= 1'b0;
      fetch_turn_r <= 1'b0;
    end else begin
      if (read_load || fetch_load) valid_r <= 1'b1;
      else if (i_ar_ready) valid_r <= 1'b0;
      if (read_load) fetch_turn_r <= 1'b1;
      else if (fetch_load) fetch_turn_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_load) begin
      id_r   <= {DS_KIND_READ, ds_tag_t'(pick)};
      addr_r <= {i_read_line, LINE_OFS_W'(0)};
    end else if (fetch_load) begin
      id_r   <= {DS_KIND_RMW, ds_tag_t'(i_fetch_tag)};
      addr_r <= {i_fetch_line, LINE_OFS_W'(0)};
    end
  end

  assign o_read_load  = read_load;
  assign o_read_tag   = pick;
  assign o_fetch_take = fetch_load;
  assign o_ar_valid   = valid_r;
  assign o_ar_id      = id_r;
  assign o_ar_addr    = addr_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ar_valid && !i_ar_ready |=> o_ar_valid && $stable(
      o_ar_id
  ) && $stable(
      o_ar_addr
  ))
  else $error("AR changed before it was accepted");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(read_load && fetch_load))
  else $error("read and fetch loaded together");

  // A waiting fetch gets the channel within two loads
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_load && i_fetch_valid |=> !read_load || !i_fetch_valid)
  else $error("fetch passed over twice");
`endif

endmodule
