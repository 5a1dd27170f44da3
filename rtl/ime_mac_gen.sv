// Write-side MAC unit: per-index table of H and Km, binding block and the line MAC pipe.
module ime_mac_gen
  import ime_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // CLOCK GATING
    input logic i_cg_enable,  // CG_CTRL.ENABLE, registered here
    input logic i_test_en,

    // MAC KEYS FROM THE W-MAC LOOKUP AT LANE ENTRY
    input logic    i_key_we,
    input wr_tag_t i_key_tag,
    input key_t    i_key,      // mac_key_t, unused when the word is uncorrectable

    // INTEGRITY LINES FROM THE LANE EXIT
    input logic       i_read_valid,  // i_valid follows in the next cycle
    input wr_tag_t    i_read_tag,
    input logic       i_valid,
    input line_data_t i_text,
    input kid_t       i_kid,
    input line_idx_t  i_line,
    input wob_slot_t  i_slot,

    // MAC BACK TO THE OUTPUT BUFFER, MAC_LATENCY cycles after i_valid
    output logic                  o_valid,
    output wob_slot_t             o_slot,
    output logic      [MAC_W-1:0] o_mac
);

  logic     cg_enable_r;
  logic     gate_open;
  mac_key_t key;
  block_t   binding;

  // CLOCK GATING
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cg_enable_r <= 1'b0;
    else cg_enable_r <= i_cg_enable;
  end

  assign gate_open = !i_rst_n || !cg_enable_r;

  // KEY TABLE
  // The enables are gated with reset, because the RAM must see no access before the first reset
  // edge.
  ime_ram_1r1w #(
      .DEPTH(WR_INDEXES),
      .WIDTH(KEY_W)
  ) u_key_table (
      .i_clk(i_clk),
      .i_wr_en(i_key_we && i_rst_n),
      .i_wr_addr(i_key_tag),
      .i_wr_data(i_key),
      .i_rd_en(i_read_valid && i_rst_n),
      .i_rd_addr(i_read_tag),
      .o_rd_data(key)
  );

  // BINDING BLOCK
  // The 128-bit little-endian value line index + kid x 2^112
  assign binding = {7'b0, i_kid, 78'b0, i_line};

  // MAC PIPE
  ime_mac_core #(
      .SIDE_W(WOB_SLOT_W)
  ) u_core (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_gate_open(gate_open),
      .i_test_en  (i_test_en),
      .i_valid    (i_valid),
      .i_check    (1'b1),
      .i_line     (i_text),
      .i_h        (key.h),
      .i_km       (key.km),
      .i_bind     (binding),
      .i_side     (i_slot),
      .o_valid    (o_valid),
      .o_mac      (o_mac),
      .o_side     (o_slot)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  logic read_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) read_valid_r <= 1'b0;
    else read_valid_r <= i_read_valid;
  end

  a_read_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid == read_valid_r);

  a_tag_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_key_we || (int'(i_key_tag) < WR_INDEXES)) && (!i_read_valid || (int'(i_read_tag) < WR_INDEXES)));
`endif

endmodule
