// Youngest write-type op of every hazard CAM entry and the per-entry test for forwarding a read.
module ime_hazard_cam_fwd
  import ime_pkg::*;
#(
    parameter int NUM_ENTRIES = 242,
    parameter int TAG_W = 8,
    parameter int KID_BITS = 9,
    parameter int NUM_EVENTS = 5,
    localparam int ENTRY_W = $clog2(NUM_ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // COMPARE STAGE
    input  logic [NUM_ENTRIES-1:0] i_cmp_match,  // read lookup line matches
    input  logic [   KID_BITS-1:0] i_cmp_kid,
    output logic                   o_cmp_ok,     // matched entry may forward to the read
    output logic [      TAG_W-1:0] o_cmp_tag,

    // WRITE-TYPE INSERT FROM THE UPDATE STAGE
    input logic                i_wr_valid,
    input logic [ ENTRY_W-1:0] i_wr_idx,
    input logic [   TAG_W-1:0] i_wr_tag,
    input logic                i_wr_host,
    input logic [KID_BITS-1:0] i_wr_kid,
    input logic                i_wr_flag,

    // ENTRY RELEASE AND READ ALLOCATION
    input logic [NUM_ENTRIES-1:0] i_freed,
    input logic                   i_rd_alloc,
    input logic [    ENTRY_W-1:0] i_rd_idx,

    // EVENT STAGE
    input logic [NUM_EVENTS-1:0]              i_ev_valid,  // completion, failure or failure mark
    input logic [NUM_EVENTS-1:0][  TAG_W-1:0] i_ev_tag,
    input logic [NUM_EVENTS-1:0][ENTRY_W-1:0] i_ev_idx,
    input logic                               i_kg_valid,
    input logic [     TAG_W-1:0]              i_kg_tag,
    input logic [   ENTRY_W-1:0]              i_kg_idx,

    // KEY SWITCH
    input logic                i_switch,
    input logic [KID_BITS-1:0] i_shadow_kid,

    // STATE
    output logic [NUM_ENTRIES-1:0]               o_yw_valid,
    output logic [NUM_ENTRIES-1:0][   TAG_W-1:0] o_yw_tag,
    output logic [NUM_ENTRIES-1:0]               o_yw_host,
    output logic [NUM_ENTRIES-1:0][KID_BITS-1:0] o_yw_kid,
    output logic [NUM_ENTRIES-1:0]               o_yw_flag,
    output logic [NUM_ENTRIES-1:0]               o_yw_kg
);

  // ENTRIES
  logic [NUM_ENTRIES-1:0] yw_valid_r;
  logic [NUM_ENTRIES-1:0][TAG_W-1:0] yw_tag_r;
  logic [NUM_ENTRIES-1:0] yw_host_r;
  logic [NUM_ENTRIES-1:0][KID_BITS-1:0] yw_kid_r;
  logic [NUM_ENTRIES-1:0] yw_flag_r;  // served with the key now current for its key ID
  logic [NUM_ENTRIES-1:0] yw_kg_r;  // last key reads came back correctable

  // EVENTS ON EACH ENTRY
  logic [NUM_ENTRIES-1:0] gone;
  logic [NUM_ENTRIES-1:0] kg_now;
  logic [NUM_ENTRIES-1:0] flag_now;
  logic [NUM_ENTRIES-1:0] ok;
  logic wr_flag;

  // ---------------------------------------------------------------------------
  // EVENTS
  // ---------------------------------------------------------------------------

  // The events of this cycle are already applied for the compare, so a lookup sees a completion
  // or a keys-good event that came in with it.
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      gone[e] = 1'b0;
      for (int j = 0; j < NUM_EVENTS; j++) begin
        if (i_ev_valid[j] && (i_ev_idx[j] == ENTRY_W'(e)) && (i_ev_tag[j] == yw_tag_r[e])) begin
          gone[e] = 1'b1;
        end
      end
      kg_now[e] = yw_kg_r[e] ||
          (i_kg_valid && (i_kg_idx == ENTRY_W'(e)) && (i_kg_tag == yw_tag_r[e]));
      flag_now[e] = yw_flag_r[e] && keeps_flag(yw_kid_r[e], i_switch, i_shadow_kid);
    end
  end

  // ---------------------------------------------------------------------------
  // COMPARE STAGE
  // ---------------------------------------------------------------------------

  always_comb begin
    o_cmp_tag = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      ok[e] = i_cmp_match[e] && yw_valid_r[e] && !gone[e] && yw_host_r[e] && flag_now[e] &&
          kg_now[e] && (yw_kid_r[e] == i_cmp_kid);
      if (i_cmp_match[e]) o_cmp_tag = o_cmp_tag | yw_tag_r[e];
    end
  end

  assign o_cmp_ok = |ok;

  // ---------------------------------------------------------------------------
  // NEXT STATE
  // ---------------------------------------------------------------------------

  assign wr_flag  = i_wr_flag && keeps_flag(i_wr_kid, i_switch, i_shadow_kid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      yw_valid_r <= '0;
      yw_flag_r  <= '0;
      yw_kg_r    <= '0;
    end else begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (i_wr_valid && (i_wr_idx == ENTRY_W'(e))) begin
          yw_valid_r[e] <= 1'b1;
          yw_flag_r[e]  <= wr_flag;
          yw_kg_r[e]    <= 1'b0;
        end else if (i_freed[e] || (i_rd_alloc && (i_rd_idx == ENTRY_W'(e)))) begin
          yw_valid_r[e] <= 1'b0;
        end else begin
          yw_valid_r[e] <= yw_valid_r[e] && !gone[e];
          yw_flag_r[e]  <= flag_now[e];
          yw_kg_r[e]    <= kg_now[e];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (i_wr_valid && (i_wr_idx == ENTRY_W'(e))) begin
        yw_tag_r[e]  <= i_wr_tag;
        yw_host_r[e] <= i_wr_host;
        yw_kid_r[e]  <= i_wr_kid;
      end
    end
  end

  assign o_yw_valid = yw_valid_r;
  assign o_yw_tag   = yw_tag_r;
  assign o_yw_host  = yw_host_r;
  assign o_yw_kid   = yw_kid_r;
  assign o_yw_flag  = yw_flag_r;
  assign o_yw_kg    = yw_kg_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_cmp_match))
  else $error("read lookup matches two entries");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_valid && i_rd_alloc |-> i_wr_idx != i_rd_idx)
  else $error("write insert and read allocation on one entry");
`endif

endmodule
