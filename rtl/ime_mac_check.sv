// Read-side integrity check of every line the controller returns, with its outcome held until the lane exit.
module ime_mac_check
  import ime_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // CLOCK GATING
    input logic i_cg_enable,  // CG_CTRL.ENABLE, registered here
    input logic i_test_en,

    // CAPTURED R BEAT
    input logic                   i_beat_valid,
    input logic                   i_beat_fetch,      // RMW fetch, the tag is the RMW tag
    input rd_tag_t                i_beat_tag,
    input logic                   i_beat_err,        // controller response not OKAY
    input logic                   i_beat_integrity,
    input kid_t                   i_beat_kid,
    input line_idx_t              i_beat_line,
    input line_data_t             i_beat_data,       // ciphertext as received
    input logic       [MAC_W-1:0] i_beat_mac,

    // KEY LOOKUPS OF THE BEAT (next cycle)
    input logic     i_rk1d_valid,
    input logic     i_rk1d_ue,
    input logic     i_rmac_valid,
    input mac_key_t i_rmac_key,
    input logic     i_rmac_ue,

    // OUTCOME OF THE LINE THAT LEAVES THE LANES IN THE NEXT CYCLE
    input  logic       i_query_valid,
    input  logic       i_query_fetch,
    input  rd_tag_t    i_query_tag,
    output err_cause_e o_cause         // in the exit cycle, ERR_NONE for a good line
);

  localparam int POSITIONS = RD_TAGS + RMW_TAGS;
  localparam int POS_W = $clog2(POSITIONS);

  typedef enum logic [1:0] {
    CODE_PASS = 2'd0,
    CODE_DS   = 2'd1,
    CODE_UE   = 2'd2,
    CODE_MAC  = 2'd3
  } code_e;

  typedef struct packed {
    logic             fetch;
    rd_tag_t          tag;
    code_e            code;
    logic             check;
    logic [MAC_W-1:0] user;
  } side_t;

  localparam int SIDE_W = $bits(side_t);

  if (MAC_LATENCY + 2 > 2 * NR_XTS128) begin : g_latency_check
    $error("the MAC outcome would reach its store after the line leaves the lanes");
  end

  logic                   cg_enable_r;
  logic                   gate_open;

  logic                   c3_valid_r;
  logic                   c3_fetch_r;
  rd_tag_t                c3_tag_r;
  logic                   c3_err_r;
  logic                   c3_integrity_r;
  kid_t                   c3_kid_r;
  line_idx_t              c3_line_r;
  logic       [MAC_W-1:0] c3_user_r;
  line_data_t             c3_data_r;
  logic                   c3_ue;
  side_t                  c3_side;
  block_t                 c3_bind;

  logic                   out_valid;
  logic       [MAC_W-1:0] out_mac;
  side_t                  out_side;
  code_e                  out_code;
  logic       [POS_W-1:0] out_pos;

  code_e                  code_r         [POSITIONS];
  logic       [POS_W-1:0] query_pos;
  code_e                  query_code;
  err_cause_e             cause_r;

  function automatic logic [POS_W-1:0] position(input logic fetch, input rd_tag_t tag);
    return fetch ? POS_W'(RD_TAGS) + POS_W'(rmw_tag_t'(tag)) : POS_W'(tag);
  endfunction

  // CLOCK GATING
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cg_enable_r <= 1'b0;
    else cg_enable_r <= i_cg_enable;
  end

  assign gate_open = !i_rst_n || !cg_enable_r;

  // CAPTURE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) c3_valid_r <= 1'b0;
    else c3_valid_r <= i_beat_valid;
  end

  always_ff @(posedge i_clk) begin
    c3_fetch_r     <= i_beat_fetch;
    c3_tag_r       <= i_beat_tag;
    c3_err_r       <= i_beat_err;
    c3_integrity_r <= i_beat_integrity;
    c3_kid_r       <= i_beat_kid;
    c3_line_r      <= i_beat_line;
    c3_user_r      <= i_beat_mac;
  end

  // Lines without integrity leave the data register as it is, so the MAC pipe does not toggle.
  always_ff @(posedge i_clk) begin
    if (i_beat_valid && i_beat_integrity) c3_data_r <= i_beat_data;
  end

  // ERRORS AHEAD OF THE MAC
  assign c3_ue = (i_rk1d_valid && i_rk1d_ue) || (i_rmac_valid && i_rmac_ue);

  always_comb begin
    c3_side.fetch = c3_fetch_r;
    c3_side.tag   = c3_tag_r;
    c3_side.check = c3_integrity_r;
    c3_side.user  = c3_user_r;
    if (c3_err_r) c3_side.code = CODE_DS;
    else if (c3_ue) c3_side.code = CODE_UE;
    else c3_side.code = CODE_PASS;
  end

  assign c3_bind = {7'b0, c3_kid_r, 78'b0, c3_line_r};

  // MAC PIPE
  ime_mac_core #(
      .SIDE_W(SIDE_W)
  ) u_core (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_gate_open(gate_open),
      .i_test_en  (i_test_en),
      .i_valid    (c3_valid_r),
      .i_check    (c3_integrity_r),
      .i_line     (c3_data_r),
      .i_h        (i_rmac_key.h),
      .i_km       (i_rmac_key.km),
      .i_bind     (c3_bind),
      .i_side     (c3_side),
      .o_valid    (out_valid),
      .o_mac      (out_mac),
      .o_side     (out_side)
  );

  // COMPARE
  always_comb begin
    out_code = out_side.code;
    if (out_side.code == CODE_PASS && out_side.check && out_mac != out_side.user) begin
      out_code = CODE_MAC;
    end
  end

  assign out_pos = position(out_side.fetch, out_side.tag);

  // OUTCOME STORE
  // A read and an RMW fetch with the same tag number can be in the lanes together, so the
  // store has a position per read tag and per RMW tag.
  always_ff @(posedge i_clk) begin
    if (out_valid) code_r[out_pos] <= out_code;
  end

  assign query_pos  = position(i_query_fetch, i_query_tag);
  assign query_code = code_r[query_pos];

  always_ff @(posedge i_clk) begin
    if (i_query_valid) begin
      unique case (query_code)
        CODE_DS:   cause_r <= i_query_fetch ? ERR_RMW_FETCH : ERR_DS_RD;
        CODE_UE:   cause_r <= ERR_KEY_UE;
        CODE_MAC:  cause_r <= ERR_MAC;
        CODE_PASS: cause_r <= ERR_NONE;
      endcase
    end
  end

  assign o_cause = cause_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [POSITIONS-1:0] stored_r;
  logic [POSITIONS-1:0] entered_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stored_r  <= '0;
      entered_r <= '0;
    end else begin
      if (c3_valid_r) entered_r[position(c3_fetch_r, c3_tag_r)] <= 1'b1;
      if (out_valid) begin
        entered_r[out_pos] <= 1'b0;
        stored_r[out_pos]  <= 1'b1;
      end
      if (i_query_valid) stored_r[query_pos] <= 1'b0;
    end
  end

  a_rk1d_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rk1d_valid == c3_valid_r);

  a_rmac_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rmac_valid == (c3_valid_r && c3_integrity_r));

  a_fetch_tag_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_beat_valid && i_beat_fetch |-> i_beat_tag < rd_tag_t'(RMW_TAGS));

  a_position_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c3_valid_r |-> !entered_r[position(
      c3_fetch_r, c3_tag_r
  )] && !stored_r[position(
      c3_fetch_r, c3_tag_r
  )]);

  a_outcome_before_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_query_valid |-> stored_r[query_pos]);
`endif

endmodule
