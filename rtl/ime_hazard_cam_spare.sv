// Free-entry vector of the hazard CAM and the two entries held ready for allocation.
module ime_hazard_cam_spare #(
    parameter int NUM_ENTRIES = 242,
    localparam int ENTRY_W = $clog2(NUM_ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [NUM_ENTRIES-1:0] i_freed,
    input logic [1:0] i_alloc,  // 0 for the write lookup, 1 for the read lookup
    output logic [1:0] o_cand_valid,
    output logic [1:0][ENTRY_W-1:0] o_cand,
    output logic [NUM_ENTRIES-1:0] o_free
);

  logic [NUM_ENTRIES-1:0] free_r;  // free and not held as a candidate
  logic [1:0] cand_valid_r;
  logic [1:0][ENTRY_W-1:0] cand_r;

  logic free_lo_valid;
  logic [NUM_ENTRIES-1:0] free_lo_onehot;
  logic [ENTRY_W-1:0] free_lo_idx;
  logic free_hi_valid;
  logic [NUM_ENTRIES-1:0] free_hi_onehot;
  logic [ENTRY_W-1:0] free_hi_idx;
  logic two_free;
  logic [1:0] cand_need;
  logic [1:0] cand_valid_nxt;
  logic [1:0][ENTRY_W-1:0] cand_nxt;
  logic [NUM_ENTRIES-1:0] cand_taken;

  // PICKS FROM BOTH ENDS
  ime_pick_first #(
      .N(NUM_ENTRIES)
  ) u_free_lo (
      .i_req(free_r),
      .o_valid(free_lo_valid),
      .o_onehot(free_lo_onehot),
      .o_idx(free_lo_idx)
  );

  ime_pick_first #(
      .N(NUM_ENTRIES),
      .FROM_TOP(1'b1)
  ) u_free_hi (
      .i_req(free_r),
      .o_valid(free_hi_valid),
      .o_onehot(free_hi_onehot),
      .o_idx(free_hi_idx)
  );

  // Two entries are free when the picks from both ends differ
  assign two_free = free_hi_valid && !(|(free_lo_onehot & free_hi_onehot));

  // CANDIDATES
  // Candidates leave the free vector a cycle ahead, so allocation needs no search.
  assign cand_need[0] = !cand_valid_r[0] || i_alloc[0];
  assign cand_need[1] = !cand_valid_r[1] || i_alloc[1];

  always_comb begin
    cand_valid_nxt = cand_valid_r;
    cand_nxt = cand_r;
    cand_taken = '0;
    if (cand_need[0]) begin
      cand_valid_nxt[0] = free_lo_valid;
      cand_nxt[0] = free_lo_idx;
      cand_taken = free_lo_onehot;
    end
    if (cand_need[1] && !cand_need[0]) begin
      cand_valid_nxt[1] = free_lo_valid;
      cand_nxt[1] = free_lo_idx;
      cand_taken = free_lo_onehot;
    end else if (cand_need[1]) begin
      cand_valid_nxt[1] = two_free;
      cand_nxt[1] = free_hi_idx;
      if (two_free) cand_taken = cand_taken | free_hi_onehot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r       <= '1;
      cand_valid_r <= '0;
      cand_r       <= '0;
    end else begin
      free_r       <= (free_r & ~cand_taken) | i_freed;
      cand_valid_r <= cand_valid_nxt;
      cand_r       <= cand_nxt;
    end
  end

  assign o_cand_valid = cand_valid_r;
  assign o_cand = cand_r;
  assign o_free = free_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &cand_valid_r |-> cand_r[0] != cand_r[1])
  else $error("both candidates hold entry %0d", cand_r[0]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|(free_r & i_freed)))
  else $error("entry freed twice");
`endif

endmodule
