// Wake slots of the hazard CAM, which pop the heads of ready wait lists.
module ime_hazard_cam_wake #(
    parameter int NUM_ENTRIES = 242,
    parameter int NUM_READ_TAGS = 128,
    parameter int TAG_W = 8,
    localparam int ENTRY_W = $clog2(NUM_ENTRIES),
    localparam int CNT_W = $clog2(NUM_READ_TAGS + 1),
    localparam int NUM_SLOTS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // ENTRY STATE
    input logic [NUM_ENTRIES-1:0]            i_valid,
    input logic [NUM_ENTRIES-1:0]            i_writing,
    input logic [NUM_ENTRIES-1:0]            i_listed,
    input logic [NUM_ENTRIES-1:0][CNT_W-1:0] i_reads,
    input logic [NUM_ENTRIES-1:0][TAG_W-1:0] i_head,
    input logic [NUM_ENTRIES-1:0][TAG_W-1:0] i_tail,

    // INSERTS IN THE UPDATE STAGE
    input logic               i_wr_valid,
    input logic [ENTRY_W-1:0] i_wr_idx,
    input logic [  TAG_W-1:0] i_wr_tag,
    input logic               i_rd_valid,
    input logic [ENTRY_W-1:0] i_rd_idx,
    input logic [  TAG_W-1:0] i_rd_tag,

    // TAG LOOKUPS OF THE POPPED OPS
    input logic [NUM_SLOTS-1:0]            i_slot_failed,
    input logic [NUM_SLOTS-1:0][TAG_W-1:0] i_slot_next,

    // POPS
    output logic [NUM_SLOTS-1:0]              o_slot_valid,
    output logic [NUM_SLOTS-1:0][ENTRY_W-1:0] o_slot_entry,
    output logic [NUM_SLOTS-1:0][  TAG_W-1:0] o_slot_tag,
    output logic [NUM_SLOTS-1:0]              o_slot_grant,
    output logic [NUM_SLOTS-1:0]              o_slot_drop,
    output logic [NUM_SLOTS-1:0]              o_slot_single,   // popped tag is the tail
    output logic [NUM_SLOTS-1:0]              o_slot_head_ok,  // list not empty after the pop
    output logic [NUM_SLOTS-1:0][  TAG_W-1:0] o_slot_head      // head after the pop
);

  function automatic logic is_read(logic [TAG_W-1:0] tag);
    return 32'(tag) < NUM_READ_TAGS;
  endfunction

  // Picks as trees of two-way choices
  // Prefix ORs over all entries were folded by synthesis into one long OR chain, so the picks
  // reduce to an index first and are decoded after.
  localparam int SPAN = 1 << ENTRY_W;

  function automatic logic [ENTRY_W-1:0] lowest_index(logic [NUM_ENTRIES-1:0] req);
    logic [SPAN-1:0] found;
    logic [SPAN-1:0][ENTRY_W-1:0] idx;
    found = SPAN'(req);
    idx   = '0;
    for (int level = 0; level < ENTRY_W; level++) begin
      for (int i = 0; i < (SPAN >> (level + 1)); i++) begin
        idx[i]   = found[2*i] ? idx[2*i] : (idx[2*i+1] | ENTRY_W'(1 << level));
        found[i] = found[2*i] || found[2*i+1];
      end
    end
    return idx[0];
  endfunction

  function automatic logic [ENTRY_W-1:0] highest_index(logic [NUM_ENTRIES-1:0] req);
    logic [SPAN-1:0] found;
    logic [SPAN-1:0][ENTRY_W-1:0] idx;
    found = SPAN'(req);
    idx   = '0;
    for (int level = 0; level < ENTRY_W; level++) begin
      for (int i = 0; i < (SPAN >> (level + 1)); i++) begin
        idx[i]   = found[2*i+1] ? (idx[2*i+1] | ENTRY_W'(1 << level)) : idx[2*i];
        found[i] = found[2*i] || found[2*i+1];
      end
    end
    return idx[0];
  endfunction

  function automatic logic [TAG_W-1:0] head_of(logic [NUM_ENTRIES-1:0] onehot,
                                               logic [NUM_ENTRIES-1:0][TAG_W-1:0] head);
    logic [TAG_W-1:0] tag;
    tag = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (onehot[e]) tag = tag | head[e];
    end
    return tag;
  endfunction

  // SLOTS
  logic [NUM_SLOTS-1:0] slot_valid_r;
  logic [NUM_SLOTS-1:0][ENTRY_W-1:0] slot_entry_r;
  logic [NUM_SLOTS-1:0][TAG_W-1:0] slot_tag_r;  // head being popped
  logic [NUM_SLOTS-1:0][NUM_ENTRIES-1:0] slot_onehot_r;  // slot_entry_r decoded

  logic [NUM_SLOTS-1:0] slot_single;
  logic [NUM_SLOTS-1:0] slot_head_ok;
  logic [NUM_SLOTS-1:0][TAG_W-1:0] slot_head;
  logic [NUM_SLOTS-1:0] slot_continue;

  // PICKS
  logic [NUM_ENTRIES-1:0] owned;
  logic [NUM_ENTRIES-1:0] ready;
  logic [NUM_ENTRIES-1:0] after_r;  // entries after the last round-robin pick taken
  logic [NUM_ENTRIES-1:0] upper_req;
  logic [ENTRY_W-1:0] upper_idx;
  logic [ENTRY_W-1:0] ready_idx;
  logic [ENTRY_W-1:0] rr_idx;
  logic [ENTRY_W-1:0] top_idx;
  logic use_upper;
  logic rr_valid;
  logic rr_take;
  logic [NUM_ENTRIES-1:0] rr_onehot;
  logic [NUM_ENTRIES-1:0] rr_after;
  logic top_valid;
  logic [NUM_ENTRIES-1:0] top_onehot;
  logic pick_clash;

  // ---------------------------------------------------------------------------
  // POPS
  // ---------------------------------------------------------------------------

  // An insert that lands on a slot's entry is always appended, because the entry is listed, so
  // the pop looks only at the insert index and not at its grant.
  always_comb begin
    for (int k = 0; k < NUM_SLOTS; k++) begin
      logic wr_here;
      logic rd_here;

      o_slot_grant[k] = slot_valid_r[k] && !i_slot_failed[k];
      o_slot_drop[k] = slot_valid_r[k] && i_slot_failed[k];
      slot_single[k] = (i_tail[slot_entry_r[k]] == slot_tag_r[k]);

      // An op appended in this cycle to a one-op list becomes the new head
      wr_here = i_wr_valid && (i_wr_idx == slot_entry_r[k]);
      rd_here = i_rd_valid && (i_rd_idx == slot_entry_r[k]);
      if (!slot_single[k]) slot_head[k] = i_slot_next[k];
      else if (wr_here) slot_head[k] = i_wr_tag;
      else slot_head[k] = i_rd_tag;
      slot_head_ok[k] = !slot_single[k] || wr_here || rd_here;

      // Reads queued behind a woken read wake one per cycle
      slot_continue[k] = slot_valid_r[k] && is_read(slot_tag_r[k]) && slot_head_ok[k] &&
          is_read(slot_head[k]);
    end
  end

  // ---------------------------------------------------------------------------
  // PICKS
  // ---------------------------------------------------------------------------

  // An entry whose head can wake is picked from the registered state and popped in the next cycle.
  // Completions in between only make the head more eligible, and an entry in a slot is not picked
  // again until its pop is done, unless the slot continues with the next read itself.
  // Slot entries are also kept decoded, so the owned mask needs no compare ahead of the picks.
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      owned[e] = 1'b0;
      for (int k = 0; k < NUM_SLOTS; k++) begin
        if (slot_valid_r[k] && slot_onehot_r[k][e]) owned[e] = 1'b1;
      end
      ready[e] = i_valid[e] && i_listed[e] && !owned[e] && !i_writing[e] &&
          (is_read(i_head[e]) || (i_reads[e] == '0));
    end
  end

  // Slot 0 picks round-robin
  assign upper_req = ready & after_r;
  assign upper_idx = lowest_index(upper_req);
  assign ready_idx = lowest_index(ready);
  assign use_upper = |upper_req;
  assign rr_valid = |ready;
  assign rr_idx = use_upper ? upper_idx : ready_idx;
  assign rr_take = !slot_continue[0];

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      rr_onehot[e] = rr_valid && (rr_idx == ENTRY_W'(e));
      rr_after[e]  = ENTRY_W'(e) > rr_idx;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      after_r <= '0;
    end else if (rr_take && rr_valid) begin
      after_r <= rr_after;
    end
  end

  // Slot 1 picks the highest ready entry beside slot 0 and stays empty when both land on one
  // entry, so neither pick waits for the other. It also skips the entry when slot 0 continues a
  // chain instead, which keeps the chain decision off the pick path.
  assign top_valid  = |ready;
  assign top_idx    = highest_index(ready);
  assign pick_clash = rr_valid && (rr_idx == top_idx);

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      top_onehot[e] = top_valid && (top_idx == ENTRY_W'(e));
    end
  end

  // ---------------------------------------------------------------------------
  // SLOT REGISTERS
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
    end else begin
      slot_valid_r[0] <= slot_continue[0] || rr_valid;
      slot_valid_r[1] <= slot_continue[1] || (top_valid && !pick_clash);
    end
  end

  always_ff @(posedge i_clk) begin
    if (slot_continue[0]) begin
      slot_tag_r[0] <= slot_head[0];
    end else begin
      slot_entry_r[0]  <= rr_valid ? rr_idx : '0;
      slot_onehot_r[0] <= rr_onehot;
      slot_tag_r[0]    <= head_of(rr_onehot, i_head);
    end
    if (slot_continue[1]) begin
      slot_tag_r[1] <= slot_head[1];
    end else begin
      slot_entry_r[1]  <= top_valid ? top_idx : '0;
      slot_onehot_r[1] <= top_onehot;
      slot_tag_r[1]    <= head_of(top_onehot, i_head);
    end
  end

  assign o_slot_valid   = slot_valid_r;
  assign o_slot_entry   = slot_entry_r;
  assign o_slot_tag     = slot_tag_r;
  assign o_slot_single  = slot_single;
  assign o_slot_head_ok = slot_head_ok;
  assign o_slot_head    = slot_head;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(rr_onehot))
  else $error("round-robin wake pick is not one-hot");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(top_onehot))
  else $error("top wake pick is not one-hot");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    &slot_valid_r |-> slot_entry_r[0] != slot_entry_r[1])
  else $error("two wake slots on one entry");
  generate
    for (genvar k = 0; k < NUM_SLOTS; k++) begin : g_onehot_checks
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        slot_valid_r[k] |-> slot_onehot_r[k] == (NUM_ENTRIES'(1) << slot_entry_r[k]))
      else $error("decoded entry of wake slot %0d does not match its index", k);
    end
  endgenerate
`endif

endmodule
