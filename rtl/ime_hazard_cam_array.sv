// Entry array of the hazard CAM with its line compare, counts, wait lists and release.
module ime_hazard_cam_array #(
    parameter int NUM_ENTRIES = 242,
    parameter int NUM_READ_TAGS = 128,
    parameter int TAG_W = 8,
    parameter int LINE_BITS = 34,
    parameter int NUM_EVENTS = 5,
    parameter int NUM_SLOTS = 2,
    localparam int ENTRY_W = $clog2(NUM_ENTRIES),
    localparam int CNT_W = $clog2(NUM_READ_TAGS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // COMPARE STAGE
    input  logic                   i_cmp_wr_valid,
    input  logic [  LINE_BITS-1:0] i_cmp_wr_line,
    input  logic                   i_cmp_rd_valid,
    input  logic [  LINE_BITS-1:0] i_cmp_rd_line,
    output logic                   o_cmp_wr_hit,
    output logic [    ENTRY_W-1:0] o_cmp_wr_idx,
    output logic                   o_cmp_rd_hit,
    output logic [    ENTRY_W-1:0] o_cmp_rd_idx,
    output logic [NUM_ENTRIES-1:0] o_cmp_rd_match,

    // INSERTS FROM THE UPDATE STAGE
    input logic                 i_wr_valid,
    input logic [  ENTRY_W-1:0] i_wr_idx,
    input logic                 i_wr_alloc,
    input logic                 i_wr_grant,
    input logic [    TAG_W-1:0] i_wr_tag,
    input logic [LINE_BITS-1:0] i_wr_line,
    input logic                 i_rd_valid,
    input logic [  ENTRY_W-1:0] i_rd_idx,
    input logic                 i_rd_alloc,
    input logic                 i_rd_grant,
    input logic [    TAG_W-1:0] i_rd_tag,
    input logic [LINE_BITS-1:0] i_rd_line,

    // COMPLETIONS
    input logic [NUM_EVENTS-1:0]              i_ev_done,
    input logic [NUM_EVENTS-1:0][ENTRY_W-1:0] i_ev_idx,
    input logic [NUM_EVENTS-1:0]              i_ev_read,

    // WAKE SLOT POPS
    input logic [NUM_SLOTS-1:0]              i_pop_valid,
    input logic [NUM_SLOTS-1:0][ENTRY_W-1:0] i_pop_entry,
    input logic [NUM_SLOTS-1:0]              i_pop_grant,
    input logic [NUM_SLOTS-1:0]              i_pop_read,
    input logic [NUM_SLOTS-1:0]              i_pop_head_ok,  // list not empty after the pop
    input logic [NUM_SLOTS-1:0][  TAG_W-1:0] i_pop_head,

    // STATE
    output logic [NUM_ENTRIES-1:0]            o_valid,
    output logic [NUM_ENTRIES-1:0]            o_writing,
    output logic [NUM_ENTRIES-1:0]            o_listed,
    output logic [NUM_ENTRIES-1:0][CNT_W-1:0] o_reads,
    output logic [NUM_ENTRIES-1:0][TAG_W-1:0] o_head,
    output logic [NUM_ENTRIES-1:0][TAG_W-1:0] o_tail,
    output logic [NUM_ENTRIES-1:0]            o_wr_open,  // a write inserted here is granted
    output logic [NUM_ENTRIES-1:0]            o_rd_open,  // a read inserted here is granted
    output logic [NUM_ENTRIES-1:0]            o_freed
);

  // ENTRIES
  logic [NUM_ENTRIES-1:0] valid_r;
  logic [NUM_ENTRIES-1:0] writing_r;
  logic [NUM_ENTRIES-1:0] listed_r;  // wait list not empty
  logic [NUM_ENTRIES-1:0][CNT_W-1:0] reads_r;
  logic [NUM_ENTRIES-1:0][LINE_BITS-1:0] line_r;
  logic [NUM_ENTRIES-1:0][TAG_W-1:0] head_r;
  logic [NUM_ENTRIES-1:0][TAG_W-1:0] tail_r;

  logic [NUM_ENTRIES-1:0] valid_nxt;
  logic [NUM_ENTRIES-1:0] writing_nxt;
  logic [NUM_ENTRIES-1:0] listed_nxt;
  logic [NUM_ENTRIES-1:0][CNT_W-1:0] reads_nxt;
  logic [NUM_ENTRIES-1:0][TAG_W-1:0] head_nxt;
  logic [NUM_ENTRIES-1:0][TAG_W-1:0] tail_nxt;
  logic [NUM_ENTRIES-1:0] alloc_wr;
  logic [NUM_ENTRIES-1:0] alloc_rd;
  logic [NUM_ENTRIES-1:0] freed;

  // COMPARE
  logic [NUM_ENTRIES-1:0] match_wr;
  logic [NUM_ENTRIES-1:0] match_rd;

  // ---------------------------------------------------------------------------
  // COMPARE STAGE
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      match_wr[e] = i_cmp_wr_valid && valid_r[e] && (line_r[e] == i_cmp_wr_line);
      match_rd[e] = i_cmp_rd_valid && valid_r[e] && (line_r[e] == i_cmp_rd_line);
    end
  end

  always_comb begin
    o_cmp_wr_idx = '0;
    o_cmp_rd_idx = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (match_wr[e]) o_cmp_wr_idx = o_cmp_wr_idx | ENTRY_W'(e);
      if (match_rd[e]) o_cmp_rd_idx = o_cmp_rd_idx | ENTRY_W'(e);
    end
  end

  assign o_cmp_wr_hit   = |match_wr;
  assign o_cmp_rd_hit   = |match_rd;
  assign o_cmp_rd_match = match_rd;

  // ---------------------------------------------------------------------------
  // NEXT STATE
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      logic             wr_here;
      logic             rd_here;
      logic             grant_w;
      logic             grant_r;
      logic             append_w;
      logic             append_r;
      logic [CNT_W-1:0] dec;
      logic             clear_w;
      logic             pop;
      logic             pop_grant_r;
      logic             pop_grant_w;
      logic             pop_head_ok;
      logic [TAG_W-1:0] pop_head;
      logic [TAG_W-1:0] first;
      logic [TAG_W-1:0] last;
      logic             held;
      logic             empty;
      logic             keep;

      wr_here = i_wr_valid && (i_wr_idx == ENTRY_W'(e));
      rd_here = i_rd_valid && (i_rd_idx == ENTRY_W'(e));
      grant_w = wr_here && i_wr_grant;
      grant_r = rd_here && i_rd_grant;
      append_w = wr_here && !i_wr_grant;
      append_r = rd_here && !i_rd_grant;
      alloc_wr[e] = wr_here && i_wr_alloc;
      alloc_rd[e] = rd_here && i_rd_alloc;

      // Completions
      dec = '0;
      clear_w = 1'b0;
      for (int j = 0; j < NUM_EVENTS; j++) begin
        if (i_ev_done[j] && (i_ev_idx[j] == ENTRY_W'(e))) begin
          if (i_ev_read[j]) dec = dec + CNT_W'(1);
          else clear_w = 1'b1;
        end
      end

      // Wake-up
      pop = 1'b0;
      pop_grant_r = 1'b0;
      pop_grant_w = 1'b0;
      pop_head_ok = 1'b0;
      pop_head = '0;
      for (int k = 0; k < NUM_SLOTS; k++) begin
        if (i_pop_valid[k] && (i_pop_entry[k] == ENTRY_W'(e))) begin
          pop = 1'b1;
          pop_grant_r = i_pop_grant[k] && i_pop_read[k];
          pop_grant_w = i_pop_grant[k] && !i_pop_read[k];
          pop_head_ok = i_pop_head_ok[k];
          pop_head = i_pop_head[k];
        end
      end

      // Counts
      reads_nxt[e] = reads_r[e] + CNT_W'(grant_r) + CNT_W'(pop_grant_r) - dec;
      writing_nxt[e] = (writing_r[e] && !clear_w) || grant_w || pop_grant_w;

      // Wait list
      first = append_w ? i_wr_tag : i_rd_tag;
      last = append_r ? i_rd_tag : i_wr_tag;
      head_nxt[e] = head_r[e];
      tail_nxt[e] = tail_r[e];
      listed_nxt[e] = listed_r[e];
      if (pop) begin
        head_nxt[e]   = pop_head;
        listed_nxt[e] = pop_head_ok;
      end else if ((append_w || append_r) && !listed_r[e]) begin
        head_nxt[e]   = first;
        listed_nxt[e] = 1'b1;
      end
      if (append_w || append_r) tail_nxt[e] = last;

      // Release
      // An insert always leaves its entry busy, so the release test skips the insert outcome and
      // stays off the grant path. The count is compared with the decrement to keep the adder off
      // it as well.
      held = (writing_r[e] && !clear_w) || pop_grant_w || pop_grant_r ||
          (pop ? pop_head_ok : listed_r[e]);
      empty = !wr_here && !rd_here && (reads_r[e] == dec) && !held;

      // An empty entry stays while a lookup in the compare stage matches it, because that lookup
      // inserts into it in the next cycle.
      keep = match_wr[e] || match_rd[e];
      freed[e] = valid_r[e] && empty && !keep;
      valid_nxt[e] = (valid_r[e] || alloc_wr[e] || alloc_rd[e]) && !freed[e];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= '0;
      writing_r <= '0;
      listed_r  <= '0;
      reads_r   <= '0;
    end else begin
      valid_r   <= valid_nxt;
      writing_r <= writing_nxt;
      listed_r  <= listed_nxt;
      reads_r   <= reads_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    head_r <= head_nxt;
    tail_r <= tail_nxt;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (alloc_wr[e]) line_r[e] <= i_wr_line;
      else if (alloc_rd[e]) line_r[e] <= i_rd_line;
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      o_wr_open[e] = (reads_r[e] == '0) && !writing_r[e] && !listed_r[e];
      o_rd_open[e] = !writing_r[e] && !listed_r[e];
    end
  end

  assign o_valid   = valid_r;
  assign o_writing = writing_r;
  assign o_listed  = listed_r;
  assign o_reads   = reads_r;
  assign o_head    = head_r;
  assign o_tail    = tail_r;
  assign o_freed   = freed;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(match_wr))
  else $error("write lookup matches two entries");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(match_rd))
  else $error("read lookup matches two entries");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_alloc |-> i_wr_valid && !valid_r[i_wr_idx])
  else $error("write allocates entry %0d, which is in use", i_wr_idx);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_alloc |-> i_rd_valid && !valid_r[i_rd_idx])
  else $error("read allocates entry %0d, which is in use", i_rd_idx);
`endif

  // Entry invariants (formal form)
  logic [NUM_ENTRIES-1:0] entry_ok_count;
  logic [NUM_ENTRIES-1:0] entry_ok_idle;
  logic [NUM_ENTRIES-1:0] entry_ok_reads;
  logic [NUM_ENTRIES-1:0] entry_ok_unique;

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      entry_ok_count[e]  = !writing_r[e] || reads_r[e] == '0;
      entry_ok_idle[e]   = valid_r[e] || (reads_r[e] == '0 && !writing_r[e] && !listed_r[e]);
      entry_ok_reads[e]  = reads_r[e] <= CNT_W'(NUM_READ_TAGS);
      // Lines are compared pairwise only at the small sizes used for proofs
      entry_ok_unique[e] = 1'b1;
      if (NUM_ENTRIES <= 8) begin
        for (int f = 0; f < NUM_ENTRIES; f++) begin
          if (f != e && valid_r[e] && valid_r[f] && line_r[e] == line_r[f])
            entry_ok_unique[e] = 1'b0;
        end
      end
    end
  end

  assert property (@(posedge i_clk) !i_rst_n || &entry_ok_count);
  assert property (@(posedge i_clk) !i_rst_n || &entry_ok_idle);
  assert property (@(posedge i_clk) !i_rst_n || &entry_ok_reads);
  assert property (@(posedge i_clk) !i_rst_n || &entry_ok_unique);

endmodule
