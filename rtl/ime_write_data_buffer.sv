// Write data buffer and its forwarding copy, both written at admission.
module ime_write_data_buffer
  import ime_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // ADMISSION
    input logic       i_wr_en,
    input wr_tag_t    i_wr_tag,
    input line_data_t i_wr_data,

    // LANE ENTRY READ (data the cycle after)
    input  logic       i_rd_en,
    input  wr_tag_t    i_rd_tag,
    output line_data_t o_rd_data,

    // FORWARD READ (line WDBF_LATENCY cycles after the request)
    input  logic       i_fwd_req,
    input  wr_tag_t    i_fwd_wtag,
    input  rd_tag_t    i_fwd_rtag,
    output logic       o_fwd_valid,
    output rd_tag_t    o_fwd_tag,
    output line_data_t o_fwd_data
);

  localparam int WRITE_W = $clog2(WR_TAGS);

  typedef logic [WRITE_W-1:0] write_index_t;

  if (WDBF_LATENCY != 2) begin : g_latency_check
    $error("the forward read is one request register and one RAM read");
  end

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic write_index_t write_index(input wr_tag_t tag);
    return write_index_t'(tag);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic         req_r;
  write_index_t req_wtag_r;
  rd_tag_t      req_rtag_r;
  logic         out_valid_r;
  rd_tag_t      out_tag_r;

  // LANE ENTRY COPY
  ime_ram_1r1w #(
      .DEPTH(WR_TAGS),
      .WIDTH(LINE_W)
  ) u_wdb (
      .i_clk(i_clk),
      .i_wr_en(i_wr_en),
      .i_wr_addr(write_index(i_wr_tag)),
      .i_wr_data(i_wr_data),
      .i_rd_en(i_rd_en),
      .i_rd_addr(write_index(i_rd_tag)),
      .o_rd_data(o_rd_data)
  );

  // FORWARDING COPY
  // The request is registered so that the RAM address leaves from flops. A write to the
  // requested tag in the request cycle would land before the read, which the tracker rules out.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r       <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      req_r       <= i_fwd_req;
      out_valid_r <= req_r;
    end
  end

  always_ff @(posedge i_clk) begin
    req_wtag_r <= write_index(i_fwd_wtag);
    req_rtag_r <= i_fwd_rtag;
    out_tag_r  <= req_rtag_r;
  end

  ime_ram_1r1w #(
      .DEPTH(WR_TAGS),
      .WIDTH(LINE_W)
  ) u_wdbf (
      .i_clk(i_clk),
      .i_wr_en(i_wr_en),
      .i_wr_addr(write_index(i_wr_tag)),
      .i_wr_data(i_wr_data),
      .i_rd_en(req_r && i_rst_n),
      .i_rd_addr(req_wtag_r),
      .o_rd_data(o_fwd_data)
  );

  assign o_fwd_valid = out_valid_r;
  assign o_fwd_tag   = out_tag_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_forward_from_write_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fwd_req |-> i_fwd_wtag < wr_tag_t'(WR_TAGS));

  a_write_tags_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_en |-> i_wr_tag < wr_tag_t'(WR_TAGS));

  a_forward_not_overwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fwd_req && i_wr_en |-> i_wr_tag != i_fwd_wtag);

  a_forward_not_overwritten_at_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_r && i_wr_en |-> write_index(i_wr_tag) != req_wtag_r);
`endif

endmodule
