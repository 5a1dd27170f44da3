// Line-hazard CAM with per-line in-flight counts and wait lists linked through the op tags.
module ime_hazard_cam
  import ime_pkg::*;
#(
    parameter int NUM_TAGS = CAM_TAGS,
    parameter int NUM_READ_TAGS = RD_TAGS,  // tags below this are reads, the rest writes or RMWs
    parameter int TAG_W = CAM_TAG_W,
    parameter int LINE_BITS = LINE_IDX_W,
    parameter int NUM_CPL = 3,
    parameter int NUM_FAIL = 2,
    localparam int NUM_ENTRIES = NUM_TAGS + 2,
    localparam int ENTRY_W = $clog2(NUM_ENTRIES),
    localparam int CNT_W = $clog2(NUM_READ_TAGS + 1),
    localparam int NUM_SLOTS = 2,
    localparam int NUM_GRANTS = 2 + NUM_SLOTS,
    localparam int NUM_DROPS = NUM_SLOTS + NUM_FAIL
) (
    input logic i_clk,
    input logic i_rst_n,

    // LOOKUPS (admission cycle, the write is ordered first)
    input logic                 i_wr_lk_valid,
    input logic [    TAG_W-1:0] i_wr_lk_tag,
    input logic [LINE_BITS-1:0] i_wr_lk_line,
    input logic                 i_rd_lk_valid,
    input logic [    TAG_W-1:0] i_rd_lk_tag,
    input logic [LINE_BITS-1:0] i_rd_lk_line,

    // COMPLETIONS OF GRANTED OPS
    input logic [NUM_CPL-1:0]            i_cpl_valid,
    input logic [NUM_CPL-1:0][TAG_W-1:0] i_cpl_tag,

    // FAILURES AFTER ADMISSION
    input logic [NUM_FAIL-1:0]            i_fail_valid,
    input logic [NUM_FAIL-1:0][TAG_W-1:0] i_fail_tag,

    // RESULTS
    output logic [NUM_GRANTS-1:0]            o_grant_valid,  // op may issue
    output logic [NUM_GRANTS-1:0][TAG_W-1:0] o_grant_tag,
    output logic [ NUM_DROPS-1:0]            o_drop_valid,   // failed op has left the CAM
    output logic [ NUM_DROPS-1:0][TAG_W-1:0] o_drop_tag
);

  localparam int NUM_EVENTS = NUM_CPL + NUM_FAIL;

  typedef enum logic [1:0] {
    TAG_IDLE = 2'd0,
    TAG_WAIT = 2'd1,  // on its line's wait list
    TAG_LIVE = 2'd2   // granted, counted in its entry
  } tag_state_e;

  function automatic logic is_read(logic [TAG_W-1:0] tag);
    return 32'(tag) < NUM_READ_TAGS;
  endfunction

  // ENTRIES
  logic [NUM_ENTRIES-1:0] valid_r;
  logic [NUM_ENTRIES-1:0] writing_r;
  logic [NUM_ENTRIES-1:0] listed_r;  // wait list not empty
  logic [CNT_W-1:0] reads_r[NUM_ENTRIES];
  logic [LINE_BITS-1:0] line_r[NUM_ENTRIES];
  logic [TAG_W-1:0] head_r[NUM_ENTRIES];
  logic [TAG_W-1:0] tail_r[NUM_ENTRIES];

  logic [NUM_ENTRIES-1:0] valid_nxt;
  logic [NUM_ENTRIES-1:0] writing_nxt;
  logic [NUM_ENTRIES-1:0] listed_nxt;
  logic [CNT_W-1:0] reads_nxt[NUM_ENTRIES];
  logic [LINE_BITS-1:0] line_nxt[NUM_ENTRIES];
  logic [TAG_W-1:0] head_nxt[NUM_ENTRIES];
  logic [TAG_W-1:0] tail_nxt[NUM_ENTRIES];
  logic [NUM_ENTRIES-1:0] freed;

  // TAGS
  tag_state_e tag_state_r[NUM_TAGS];
  logic [NUM_TAGS-1:0] failed_r;
  logic [ENTRY_W-1:0] entry_r[NUM_TAGS];
  logic [TAG_W-1:0] next_r[NUM_TAGS];

  // FREE ENTRIES
  logic [NUM_ENTRIES-1:0] free_r;  // free and not held as a candidate
  logic [1:0] cand_valid_r;
  logic [ENTRY_W-1:0] cand_r[2];  // 0 for the write lookup, 1 for the read lookup

  // LOOKUP REGISTER
  logic lk_wr_valid_r;
  logic [TAG_W-1:0] lk_wr_tag_r;
  logic [LINE_BITS-1:0] lk_wr_line_r;
  logic lk_rd_valid_r;
  logic [TAG_W-1:0] lk_rd_tag_r;
  logic [LINE_BITS-1:0] lk_rd_line_r;

  // COMPARE STAGE
  logic [NUM_ENTRIES-1:0] match_wr;
  logic [NUM_ENTRIES-1:0] match_rd;
  logic [ENTRY_W-1:0] match_wr_idx;
  logic [ENTRY_W-1:0] match_rd_idx;
  logic fwd_wr_wr;
  logic fwd_wr_rd;
  logic fwd_rd_wr;
  logic fwd_rd_rd;
  logic cmp_wr_hit;
  logic [ENTRY_W-1:0] cmp_wr_idx;
  logic cmp_rd_hit;
  logic [ENTRY_W-1:0] cmp_rd_idx;
  logic cmp_same;

  // UPDATE STAGE
  logic up_wr_valid_r;
  logic [TAG_W-1:0] up_wr_tag_r;
  logic [LINE_BITS-1:0] up_wr_line_r;
  logic up_wr_hit_r;
  logic [ENTRY_W-1:0] up_wr_hit_idx_r;
  logic up_rd_valid_r;
  logic [TAG_W-1:0] up_rd_tag_r;
  logic [LINE_BITS-1:0] up_rd_line_r;
  logic up_rd_hit_r;
  logic [ENTRY_W-1:0] up_rd_hit_idx_r;
  logic up_same_r;  // both lookups on one line

  logic [ENTRY_W-1:0] up_wr_idx;
  logic [ENTRY_W-1:0] up_rd_idx;
  logic up_wr_alloc;
  logic up_rd_alloc;
  logic up_shared;
  logic wr_grant;
  logic rd_grant;
  logic wr_append;
  logic rd_append;
  logic wr_link;
  logic rd_link_pair;
  logic rd_link_tail;

  // COMPLETION STAGE
  logic [NUM_EVENTS-1:0] ev_valid_r;
  logic [TAG_W-1:0] ev_tag_r[NUM_EVENTS];
  logic [ENTRY_W-1:0] ev_idx_r[NUM_EVENTS];
  logic [NUM_EVENTS-1:0] ev_done_r;  // op leaves its entry in the update stage
  logic [NUM_EVENTS-1:0] ev_mark_r;  // waiting op is marked failed
  logic [NUM_EVENTS-1:0] ev_read_r;
  logic [NUM_FAIL-1:0] fail_live;
  logic [NUM_FAIL-1:0] fail_wait;

  // WAKE SLOTS
  logic [NUM_SLOTS-1:0] slot_valid_r;
  logic [ENTRY_W-1:0] slot_entry_r[NUM_SLOTS];
  logic [TAG_W-1:0] slot_tag_r[NUM_SLOTS];  // head being popped
  logic [NUM_SLOTS-1:0] slot_failed;
  logic [NUM_SLOTS-1:0] slot_grant;
  logic [NUM_SLOTS-1:0] slot_drop;
  logic [NUM_SLOTS-1:0] slot_single;  // popped tag is the tail
  logic [NUM_SLOTS-1:0] slot_head_ok;  // list not empty after the pop
  logic [TAG_W-1:0] slot_head[NUM_SLOTS];  // head after the pop
  logic [NUM_SLOTS-1:0] slot_continue;

  logic [NUM_ENTRIES-1:0] owned;
  logic [NUM_ENTRIES-1:0] wake_ready;
  logic pick0_valid;
  logic [NUM_ENTRIES-1:0] pick0_onehot;
  logic [ENTRY_W-1:0] pick0_idx;
  logic pick1_valid;
  logic [NUM_ENTRIES-1:0] pick1_onehot;
  logic [ENTRY_W-1:0] pick1_idx;
  logic pick0_take;
  logic [NUM_ENTRIES-1:0] pick1_req;

  // FREE ENTRY PICK
  logic free_lo_valid;
  logic [NUM_ENTRIES-1:0] free_lo_onehot;
  logic [ENTRY_W-1:0] free_lo_idx;
  logic free_hi_valid;
  logic [NUM_ENTRIES-1:0] free_hi_onehot;
  logic [ENTRY_W-1:0] free_hi_idx;
  logic [1:0] cand_need;
  logic [1:0] cand_valid_nxt;
  logic [ENTRY_W-1:0] cand_nxt[2];
  logic [NUM_ENTRIES-1:0] cand_taken;

  // ---------------------------------------------------------------------------
  // LOOKUP REGISTER
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lk_wr_valid_r <= 1'b0;
      lk_rd_valid_r <= 1'b0;
    end else begin
      lk_wr_valid_r <= i_wr_lk_valid;
      lk_rd_valid_r <= i_rd_lk_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    lk_wr_tag_r  <= i_wr_lk_tag;
    lk_wr_line_r <= i_wr_lk_line;
    lk_rd_tag_r  <= i_rd_lk_tag;
    lk_rd_line_r <= i_rd_lk_line;
  end

  // ---------------------------------------------------------------------------
  // COMPARE STAGE
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      match_wr[e] = lk_wr_valid_r && valid_r[e] && (line_r[e] == lk_wr_line_r);
      match_rd[e] = lk_rd_valid_r && valid_r[e] && (line_r[e] == lk_rd_line_r);
    end
  end

  always_comb begin
    match_wr_idx = '0;
    match_rd_idx = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (match_wr[e]) match_wr_idx = match_wr_idx | ENTRY_W'(e);
      if (match_rd[e]) match_rd_idx = match_rd_idx | ENTRY_W'(e);
    end
  end

  // Forwarding
  // An entry the update stage allocates this cycle is not yet in the array, so each lookup is also
  // compared with the two ops in the update stage and takes their entry on a match.
  assign fwd_wr_wr = up_wr_valid_r && (lk_wr_line_r == up_wr_line_r);
  assign fwd_wr_rd = up_rd_valid_r && (lk_wr_line_r == up_rd_line_r);
  assign fwd_rd_wr = up_wr_valid_r && (lk_rd_line_r == up_wr_line_r);
  assign fwd_rd_rd = up_rd_valid_r && (lk_rd_line_r == up_rd_line_r);

  always_comb begin
    cmp_wr_hit = fwd_wr_wr || fwd_wr_rd || (|match_wr);
    if (fwd_wr_wr) cmp_wr_idx = up_wr_idx;
    else if (fwd_wr_rd) cmp_wr_idx = up_rd_idx;
    else cmp_wr_idx = match_wr_idx;

    cmp_rd_hit = fwd_rd_wr || fwd_rd_rd || (|match_rd);
    if (fwd_rd_wr) cmp_rd_idx = up_wr_idx;
    else if (fwd_rd_rd) cmp_rd_idx = up_rd_idx;
    else cmp_rd_idx = match_rd_idx;
  end

  assign cmp_same = lk_wr_valid_r && lk_rd_valid_r && (lk_wr_line_r == lk_rd_line_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_wr_valid_r <= 1'b0;
      up_rd_valid_r <= 1'b0;
    end else begin
      up_wr_valid_r <= lk_wr_valid_r;
      up_rd_valid_r <= lk_rd_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    up_wr_tag_r     <= lk_wr_tag_r;
    up_wr_line_r    <= lk_wr_line_r;
    up_wr_hit_r     <= cmp_wr_hit;
    up_wr_hit_idx_r <= cmp_wr_idx;
    up_rd_tag_r     <= lk_rd_tag_r;
    up_rd_line_r    <= lk_rd_line_r;
    up_rd_hit_r     <= cmp_rd_hit;
    up_rd_hit_idx_r <= cmp_rd_idx;
    up_same_r       <= cmp_same;
  end

  // ---------------------------------------------------------------------------
  // COMPLETION STAGE
  // ---------------------------------------------------------------------------

  // A failure of a granted op completes it in the update stage. A failure of a waiting op only marks
  // it, and the op keeps its place until its wake-up. The state is taken after this cycle's pops, so
  // that the update stage does not need a tag-indexed lookup before its entry counts.
  always_comb begin
    for (int j = 0; j < NUM_FAIL; j++) begin
      logic popped;
      logic popped_grant;
      popped = 1'b0;
      popped_grant = 1'b0;
      for (int k = 0; k < NUM_SLOTS; k++) begin
        if (slot_valid_r[k] && (slot_tag_r[k] == i_fail_tag[j])) begin
          popped = 1'b1;
          popped_grant = slot_grant[k];
        end
      end
      fail_live[j] = (tag_state_r[i_fail_tag[j]] == TAG_LIVE) || popped_grant;
      fail_wait[j] = (tag_state_r[i_fail_tag[j]] == TAG_WAIT) && !popped;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_valid_r <= '0;
      ev_done_r  <= '0;
      ev_mark_r  <= '0;
    end else begin
      ev_valid_r <= {i_fail_valid, i_cpl_valid};
      ev_done_r  <= {i_fail_valid & fail_live, i_cpl_valid};
      ev_mark_r  <= {i_fail_valid & fail_wait, {NUM_CPL{1'b0}}};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < NUM_CPL; j++) begin
      ev_tag_r[j]  <= i_cpl_tag[j];
      ev_idx_r[j]  <= entry_r[i_cpl_tag[j]];
      ev_read_r[j] <= is_read(i_cpl_tag[j]);
    end
    for (int j = 0; j < NUM_FAIL; j++) begin
      ev_tag_r[NUM_CPL+j]  <= i_fail_tag[j];
      ev_idx_r[NUM_CPL+j]  <= entry_r[i_fail_tag[j]];
      ev_read_r[NUM_CPL+j] <= is_read(i_fail_tag[j]);
    end
  end

  // ---------------------------------------------------------------------------
  // UPDATE STAGE
  // ---------------------------------------------------------------------------

  // Insert targets
  assign up_wr_idx = up_wr_hit_r ? up_wr_hit_idx_r : cand_r[0];
  assign up_rd_idx = up_same_r ? up_wr_idx : (up_rd_hit_r ? up_rd_hit_idx_r : cand_r[1]);
  assign up_wr_alloc = up_wr_valid_r && !up_wr_hit_r;
  assign up_rd_alloc = up_rd_valid_r && !up_rd_hit_r && !up_same_r;
  assign up_shared = up_wr_valid_r && up_rd_valid_r && (up_wr_idx == up_rd_idx);

  // Insert decisions, write first
  assign wr_grant = up_wr_valid_r && (reads_r[up_wr_idx] == '0) && !writing_r[up_wr_idx] &&
      !listed_r[up_wr_idx];
  assign rd_grant = up_rd_valid_r && !up_shared && !writing_r[up_rd_idx] && !listed_r[up_rd_idx];
  assign wr_append = up_wr_valid_r && !wr_grant;
  assign rd_append = up_rd_valid_r && !rd_grant;

  // Wake slot pops
  always_comb begin
    for (int k = 0; k < NUM_SLOTS; k++) begin
      logic fail_now;
      logic wr_here;
      logic rd_here;
      fail_now = failed_r[slot_tag_r[k]];
      for (int j = NUM_CPL; j < NUM_EVENTS; j++) begin
        if (ev_mark_r[j] && (ev_tag_r[j] == slot_tag_r[k])) fail_now = 1'b1;
      end
      slot_failed[k] = fail_now;
      slot_grant[k] = slot_valid_r[k] && !fail_now;
      slot_drop[k] = slot_valid_r[k] && fail_now;
      slot_single[k] = (tail_r[slot_entry_r[k]] == slot_tag_r[k]);

      // An op appended in this cycle to a one-op list becomes the new head
      wr_here = wr_append && (up_wr_idx == slot_entry_r[k]);
      rd_here = rd_append && (up_rd_idx == slot_entry_r[k]);
      if (!slot_single[k]) slot_head[k] = next_r[slot_tag_r[k]];
      else if (wr_here) slot_head[k] = up_wr_tag_r;
      else slot_head[k] = up_rd_tag_r;
      slot_head_ok[k] = !slot_single[k] || wr_here || rd_here;

      // Reads queued behind a woken read wake one per cycle
      slot_continue[k] = slot_valid_r[k] && is_read(slot_tag_r[k]) && slot_head_ok[k] &&
          is_read(slot_head[k]);
    end
  end

  // Entry next state
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      logic             wr_here;
      logic             rd_here;
      logic             grant_w;
      logic             grant_r;
      logic             append_w;
      logic             append_r;
      logic             alloc_w;
      logic             alloc_r;
      logic [CNT_W-1:0] dec;
      logic             clear_w;
      logic             pop;
      logic             pop_grant_r;
      logic             pop_grant_w;
      logic             pop_head_ok;
      logic [TAG_W-1:0] pop_head;
      logic [TAG_W-1:0] first;
      logic [TAG_W-1:0] last;
      logic             empty;
      logic             keep;

      wr_here = up_wr_valid_r && (up_wr_idx == ENTRY_W'(e));
      rd_here = up_rd_valid_r && (up_rd_idx == ENTRY_W'(e));
      grant_w = wr_here && wr_grant;
      grant_r = rd_here && rd_grant;
      append_w = wr_here && wr_append;
      append_r = rd_here && rd_append;
      alloc_w = up_wr_alloc && (cand_r[0] == ENTRY_W'(e));
      alloc_r = up_rd_alloc && (cand_r[1] == ENTRY_W'(e));

      // Completions
      dec = '0;
      clear_w = 1'b0;
      for (int j = 0; j < NUM_EVENTS; j++) begin
        if (ev_done_r[j] && (ev_idx_r[j] == ENTRY_W'(e))) begin
          if (ev_read_r[j]) dec = dec + CNT_W'(1);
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
        if (slot_valid_r[k] && (slot_entry_r[k] == ENTRY_W'(e))) begin
          pop = 1'b1;
          pop_grant_r = slot_grant[k] && is_read(slot_tag_r[k]);
          pop_grant_w = slot_grant[k] && !is_read(slot_tag_r[k]);
          pop_head_ok = slot_head_ok[k];
          pop_head = slot_head[k];
        end
      end

      // Counts
      reads_nxt[e] = reads_r[e] + CNT_W'(grant_r) + CNT_W'(pop_grant_r) - dec;
      writing_nxt[e] = (writing_r[e] && !clear_w) || grant_w || pop_grant_w;

      // Wait list
      first = append_w ? up_wr_tag_r : up_rd_tag_r;
      last = append_r ? up_rd_tag_r : up_wr_tag_r;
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
      // An empty entry stays while a lookup in the compare stage matches it, because that lookup
      // will insert into it next cycle.
      // Comparing the count with the decrement keeps the adder off the release path. An entry
      // granted this cycle is never empty.
      empty = (reads_r[e] == dec) && !grant_r && !pop_grant_r && !writing_nxt[e] && !listed_nxt[e];
      keep = match_wr[e] || match_rd[e];
      freed[e] = valid_r[e] && empty && !keep;
      valid_nxt[e] = (valid_r[e] || alloc_w || alloc_r) && !freed[e];
      if (alloc_w) line_nxt[e] = up_wr_line_r;
      else if (alloc_r) line_nxt[e] = up_rd_line_r;
      else line_nxt[e] = line_r[e];
    end
  end

  // Links written this cycle
  function automatic logic popped_single(logic [ENTRY_W-1:0] idx);
    logic hit;
    hit = 1'b0;
    for (int k = 0; k < NUM_SLOTS; k++) begin
      if (slot_valid_r[k] && slot_single[k] && (slot_entry_r[k] == idx)) hit = 1'b1;
    end
    return hit;
  endfunction

  assign wr_link = wr_append && listed_r[up_wr_idx] && !popped_single(up_wr_idx);
  assign rd_link_pair = rd_append && wr_append && up_shared;
  assign rd_link_tail = rd_append && !rd_link_pair && listed_r[up_rd_idx] && !popped_single(
      up_rd_idx
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= '0;
      writing_r <= '0;
      listed_r  <= '0;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        reads_r[e] <= '0;
      end
    end else begin
      valid_r   <= valid_nxt;
      writing_r <= writing_nxt;
      listed_r  <= listed_nxt;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        reads_r[e] <= reads_nxt[e];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      line_r[e] <= line_nxt[e];
      head_r[e] <= head_nxt[e];
      tail_r[e] <= tail_nxt[e];
    end
  end

  // Tag state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        tag_state_r[t] <= TAG_IDLE;
      end
      failed_r <= '0;
    end else begin
      for (int k = 0; k < NUM_SLOTS; k++) begin
        if (slot_valid_r[k]) tag_state_r[slot_tag_r[k]] <= slot_failed[k] ? TAG_IDLE : TAG_LIVE;
      end
      for (int j = 0; j < NUM_EVENTS; j++) begin
        if (ev_done_r[j]) tag_state_r[ev_tag_r[j]] <= TAG_IDLE;
        if (ev_mark_r[j]) failed_r[ev_tag_r[j]] <= 1'b1;
      end
      if (up_wr_valid_r) begin
        tag_state_r[up_wr_tag_r] <= wr_grant ? TAG_LIVE : TAG_WAIT;
        failed_r[up_wr_tag_r] <= 1'b0;
      end
      if (up_rd_valid_r) begin
        tag_state_r[up_rd_tag_r] <= rd_grant ? TAG_LIVE : TAG_WAIT;
        failed_r[up_rd_tag_r] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (up_wr_valid_r) entry_r[up_wr_tag_r] <= up_wr_idx;
    if (up_rd_valid_r) entry_r[up_rd_tag_r] <= up_rd_idx;
    if (wr_link) next_r[tail_r[up_wr_idx]] <= up_wr_tag_r;
    if (rd_link_pair) next_r[up_wr_tag_r] <= up_rd_tag_r;
    if (rd_link_tail) next_r[tail_r[up_rd_idx]] <= up_rd_tag_r;
  end

  // ---------------------------------------------------------------------------
  // FREE ENTRIES
  // ---------------------------------------------------------------------------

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

  // Candidates are taken out of the free vector a cycle ahead, so allocation needs no search.
  assign cand_need[0] = !cand_valid_r[0] || up_wr_alloc;
  assign cand_need[1] = !cand_valid_r[1] || up_rd_alloc;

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
      cand_valid_nxt[1] = free_hi_valid && (free_hi_idx != free_lo_idx);
      cand_nxt[1] = free_hi_idx;
      if (free_hi_idx != free_lo_idx) cand_taken = cand_taken | free_hi_onehot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r       <= '1;
      cand_valid_r <= '0;
      cand_r[0]    <= '0;
      cand_r[1]    <= '0;
    end else begin
      free_r       <= (free_r & ~cand_taken) | freed;
      cand_valid_r <= cand_valid_nxt;
      cand_r[0]    <= cand_nxt[0];
      cand_r[1]    <= cand_nxt[1];
    end
  end

  // ---------------------------------------------------------------------------
  // WAKE-UP
  // ---------------------------------------------------------------------------

  // An entry whose head can wake is picked from the registered state and popped in the next cycle.
  // Completions in between only make the head more eligible, and an entry in a slot is not picked
  // again until its pop is done, unless the slot continues with the next read itself.
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      owned[e] = 1'b0;
      for (int k = 0; k < NUM_SLOTS; k++) begin
        if (slot_valid_r[k] && (slot_entry_r[k] == ENTRY_W'(e))) owned[e] = 1'b1;
      end
      wake_ready[e] = valid_r[e] && listed_r[e] && !owned[e] && !writing_r[e] &&
          (is_read(head_r[e]) || (reads_r[e] == '0));
    end
  end

  // Slot 1 skips the pick of slot 0 even when slot 0 continues a chain, which keeps the chain
  // decision off the pick path.
  assign pick0_take = !slot_continue[0];
  assign pick1_req  = wake_ready & ~pick0_onehot;

  ime_rr_pick #(
      .N(NUM_ENTRIES)
  ) u_wake_rr (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req(wake_ready),
      .i_take(pick0_take),
      .o_valid(pick0_valid),
      .o_onehot(pick0_onehot),
      .o_idx(pick0_idx)
  );

  ime_pick_first #(
      .N(NUM_ENTRIES),
      .FROM_TOP(1'b1)
  ) u_wake_hi (
      .i_req(pick1_req),
      .o_valid(pick1_valid),
      .o_onehot(pick1_onehot),
      .o_idx(pick1_idx)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
    end else begin
      slot_valid_r[0] <= slot_continue[0] || pick0_valid;
      slot_valid_r[1] <= slot_continue[1] || pick1_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (slot_continue[0]) begin
      slot_tag_r[0] <= slot_head[0];
    end else begin
      slot_entry_r[0] <= pick0_idx;
      slot_tag_r[0]   <= head_r[pick0_idx];
    end
    if (slot_continue[1]) begin
      slot_tag_r[1] <= slot_head[1];
    end else begin
      slot_entry_r[1] <= pick1_idx;
      slot_tag_r[1]   <= head_r[pick1_idx];
    end
  end

  // ---------------------------------------------------------------------------
  // RESULTS
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_grant_valid <= '0;
      o_drop_valid  <= '0;
    end else begin
      o_grant_valid <= {slot_grant, rd_grant, wr_grant};
      o_drop_valid  <= {ev_done_r[NUM_EVENTS-1:NUM_CPL], slot_drop};
    end
  end

  always_ff @(posedge i_clk) begin
    o_grant_tag[0] <= up_wr_tag_r;
    o_grant_tag[1] <= up_rd_tag_r;
    for (int k = 0; k < NUM_SLOTS; k++) begin
      o_grant_tag[2+k] <= slot_tag_r[k];
      o_drop_tag[k] <= slot_tag_r[k];
    end
    for (int j = 0; j < NUM_FAIL; j++) begin
      o_drop_tag[NUM_SLOTS+j] <= ev_tag_r[NUM_CPL+j];
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS

  // Lookups and allocation
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(match_wr))
  else $error("write lookup matches two entries");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(match_rd))
  else $error("read lookup matches two entries");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) up_wr_alloc |-> cand_valid_r[0])
  else $error("no free entry for a write lookup");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) up_rd_alloc |-> cand_valid_r[1])
  else $error("no free entry for a read lookup");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_lk_valid && i_rd_lk_valid |-> i_wr_lk_tag != i_rd_lk_tag)
  else $error("one tag looked up twice");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    up_wr_valid_r |-> tag_state_r[up_wr_tag_r] == TAG_IDLE)
  else $error("write tag %0d inserted while in use", up_wr_tag_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    up_rd_valid_r |-> tag_state_r[up_rd_tag_r] == TAG_IDLE)
  else $error("read tag %0d inserted while in use", up_rd_tag_r);

  // Events name ops the CAM holds
  generate
    for (genvar j = 0; j < NUM_EVENTS; j++) begin : g_event_checks
      if (j < NUM_CPL) begin : g_cpl
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          ev_valid_r[j] |-> tag_state_r[ev_tag_r[j]] == TAG_LIVE)
        else $error("completion of tag %0d, which is not granted", ev_tag_r[j]);
      end else begin : g_fail
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          ev_valid_r[j] |-> tag_state_r[ev_tag_r[j]] != TAG_IDLE)
        else $error("failure of tag %0d, which is not in the CAM", ev_tag_r[j]);
      end
      for (genvar m = j + 1; m < NUM_EVENTS; m++) begin : g_pair
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          ev_valid_r[j] && ev_valid_r[m] |-> ev_tag_r[j] != ev_tag_r[m])
        else $error("two events for one tag in one cycle");
      end
    end
  endgenerate

  // Events for an op must wait until its insert has written the entry index
  generate
    for (genvar j = 0; j < NUM_CPL; j++) begin : g_cpl_timing
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_cpl_valid[j] |-> !(up_wr_valid_r && up_wr_tag_r == i_cpl_tag[j]) &&
            !(up_rd_valid_r && up_rd_tag_r == i_cpl_tag[j]))
      else $error("completion of tag %0d before its insert", i_cpl_tag[j]);
    end
    for (genvar j = 0; j < NUM_FAIL; j++) begin : g_fail_timing
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_fail_valid[j] |-> !(up_wr_valid_r && up_wr_tag_r == i_fail_tag[j]) &&
            !(up_rd_valid_r && up_rd_tag_r == i_fail_tag[j]))
      else $error("failure of tag %0d before its insert", i_fail_tag[j]);
    end
  endgenerate

  // Wake slots
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pick0_take && pick0_valid && pick1_valid |-> !(|(pick0_onehot & pick1_onehot)))
  else $error("both wake slots picked one entry");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    &slot_valid_r |-> slot_entry_r[0] != slot_entry_r[1])
  else $error("two wake slots on one entry");
  generate
    for (genvar k = 0; k < NUM_SLOTS; k++) begin : g_slot_checks
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        slot_valid_r[k] |-> valid_r[slot_entry_r[k]] && listed_r[slot_entry_r[k]] &&
            head_r[slot_entry_r[k]] == slot_tag_r[k])
      else $error("wake slot %0d does not hold the head of its entry", k);
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        slot_valid_r[k] |-> tag_state_r[slot_tag_r[k]] == TAG_WAIT)
      else $error("wake slot %0d pops a tag that is not waiting", k);
    end
  endgenerate
`endif

  // Grants (formal form)
  // Checks are gathered into signals so that each assertion stays one plain expression.
  logic [NUM_SLOTS-1:0] grant_ok_slot;
  logic                 grant_ok_insert;

  always_comb begin
    for (int k = 0; k < NUM_SLOTS; k++) begin
      if (is_read(slot_tag_r[k])) begin
        grant_ok_slot[k] = !slot_grant[k] || !writing_r[slot_entry_r[k]];
      end else begin
        grant_ok_slot[k] = !slot_grant[k] ||
            (reads_r[slot_entry_r[k]] == '0 && !writing_r[slot_entry_r[k]]);
      end
    end
    grant_ok_insert = (!wr_grant || (reads_r[up_wr_idx] == '0 && !writing_r[up_wr_idx] &&
                                     !listed_r[up_wr_idx])) &&
        (!rd_grant || (!writing_r[up_rd_idx] && !listed_r[up_rd_idx]));
  end

  assert property (@(posedge i_clk) !i_rst_n || &grant_ok_slot);
  assert property (@(posedge i_clk) !i_rst_n || grant_ok_insert);

  // Entry invariants (formal form)
  logic [NUM_ENTRIES-1:0] entry_ok_count;
  logic [NUM_ENTRIES-1:0] entry_ok_idle;
  logic [NUM_ENTRIES-1:0] entry_ok_list;
  logic [NUM_ENTRIES-1:0] entry_ok_free;
  logic [NUM_ENTRIES-1:0] entry_ok_cand;
  logic [NUM_ENTRIES-1:0] entry_ok_reads;
  logic [NUM_ENTRIES-1:0] entry_ok_unique;

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      entry_ok_count[e] = !writing_r[e] || reads_r[e] == '0;
      entry_ok_idle[e] = valid_r[e] || (reads_r[e] == '0 && !writing_r[e] && !listed_r[e]);
      entry_ok_list[e] = !listed_r[e] || (tag_state_r[head_r[e]] == TAG_WAIT &&
                                          tag_state_r[tail_r[e]] == TAG_WAIT);
      entry_ok_free[e] = !valid_r[e] || !free_r[e];
      entry_ok_cand[e] = 1'b1;
      for (int k = 0; k < 2; k++) begin
        if (cand_valid_r[k] && cand_r[k] == ENTRY_W'(e) && (valid_r[e] || free_r[e])) begin
          entry_ok_cand[e] = 1'b0;
        end
      end
      entry_ok_reads[e]  = reads_r[e] <= CNT_W'(NUM_READ_TAGS);
      // Unique lines, checked pairwise only at the small sizes used for proofs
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
  assert property (@(posedge i_clk) !i_rst_n || &entry_ok_list);
  assert property (@(posedge i_clk) !i_rst_n || &entry_ok_free);
  assert property (@(posedge i_clk) !i_rst_n || &entry_ok_cand);
  assert property (@(posedge i_clk) !i_rst_n || &entry_ok_reads);
  assert property (@(posedge i_clk) !i_rst_n || &entry_ok_unique);

  // Order of grants on a line
  // Admission numbers are kept for simulation only. Grants and wake-ups on one entry must follow
  // them, which covers read-read too because waiting reads wake in list order.
`ifndef SYNTHESIS
  logic [31:0] admit_seq_r;
  logic [31:0] tag_seq_r[NUM_TAGS];
  logic [31:0] entry_seq_r[NUM_ENTRIES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      admit_seq_r <= '0;
    end else begin
      for (int k = 0; k < NUM_SLOTS; k++) begin
        if (slot_valid_r[k]) begin
          assert (tag_seq_r[slot_tag_r[k]] > entry_seq_r[slot_entry_r[k]])
          else $error("tag %0d woken out of admission order", slot_tag_r[k]);
          entry_seq_r[slot_entry_r[k]] <= tag_seq_r[slot_tag_r[k]];
        end
      end
      if (up_wr_valid_r) begin
        tag_seq_r[up_wr_tag_r] <= admit_seq_r + 32'd1;
        if (up_wr_alloc) entry_seq_r[up_wr_idx] <= '0;
        if (wr_grant) entry_seq_r[up_wr_idx] <= admit_seq_r + 32'd1;
      end
      if (up_rd_valid_r) begin
        tag_seq_r[up_rd_tag_r] <= admit_seq_r + 32'd2;
        if (up_rd_alloc) entry_seq_r[up_rd_idx] <= '0;
        if (rd_grant) entry_seq_r[up_rd_idx] <= admit_seq_r + 32'd2;
      end
      admit_seq_r <= admit_seq_r + 32'd2;
    end
  end
`endif

  // Tag invariants (formal form)
  logic [NUM_TAGS-1:0] tag_ok_live;
  logic [NUM_TAGS-1:0] tag_ok_wait;
  logic [NUM_TAGS-1:0] tag_ok_link;

  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (t < NUM_READ_TAGS) begin
        tag_ok_live[t] = tag_state_r[t] != TAG_LIVE ||
            (valid_r[entry_r[t]] && reads_r[entry_r[t]] != '0);
      end else begin
        tag_ok_live[t] = tag_state_r[t] != TAG_LIVE ||
            (valid_r[entry_r[t]] && writing_r[entry_r[t]]);
      end
      tag_ok_wait[t] = tag_state_r[t] != TAG_WAIT || (valid_r[entry_r[t]] && listed_r[entry_r[t]]);
      tag_ok_link[t] = tag_state_r[t] != TAG_WAIT || TAG_W'(t) == tail_r[entry_r[t]] ||
          (tag_state_r[next_r[t]] == TAG_WAIT && entry_r[next_r[t]] == entry_r[t]);
    end
  end

  assert property (@(posedge i_clk) !i_rst_n || &tag_ok_live);
  assert property (@(posedge i_clk) !i_rst_n || &tag_ok_wait);
  assert property (@(posedge i_clk) !i_rst_n || &tag_ok_link);

endmodule
