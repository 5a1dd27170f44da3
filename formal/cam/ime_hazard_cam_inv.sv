// Inductive invariants of the hazard CAM over its internal state and the checker's shadow state.
module ime_hazard_cam_inv #(
    parameter int NUM_TAGS = 9,
    parameter int NUM_READ_TAGS = 4,
    parameter int TAG_W = 4,
    parameter int LINE_BITS = 2,
    parameter int KID_BITS = 2,
    parameter int NUM_CPL = 4,
    parameter int NUM_FAIL = 2,
    parameter int NUM_ENTRIES = NUM_TAGS + 2,
    localparam int ENTRY_W = $clog2(NUM_ENTRIES),
    localparam int CNT_W = $clog2(NUM_READ_TAGS + 1),
    localparam int NUM_EVENTS = NUM_CPL + NUM_FAIL,
    localparam int NUM_SLOTS = 2,
    localparam int NUM_GRANTS = 4,
    localparam int NUM_DROPS = NUM_SLOTS + NUM_FAIL
) (
    input logic i_clk,
    input logic i_rst_n,

    // COMPARE AND UPDATE STAGES
    input logic                 i_lk_wr_valid,
    input logic [    TAG_W-1:0] i_lk_wr_tag,
    input logic [LINE_BITS-1:0] i_lk_wr_line,
    input logic                 i_lk_rd_valid,
    input logic [    TAG_W-1:0] i_lk_rd_tag,
    input logic [LINE_BITS-1:0] i_lk_rd_line,
    input logic                 i_up_wr_valid,
    input logic [    TAG_W-1:0] i_up_wr_tag,
    input logic [LINE_BITS-1:0] i_up_wr_line,
    input logic                 i_up_wr_hit,
    input logic [  ENTRY_W-1:0] i_up_wr_hit_idx,
    input logic                 i_up_rd_valid,
    input logic [    TAG_W-1:0] i_up_rd_tag,
    input logic [LINE_BITS-1:0] i_up_rd_line,
    input logic                 i_up_rd_hit,
    input logic [  ENTRY_W-1:0] i_up_rd_hit_idx,
    input logic                 i_up_same,

    // ENTRIES AND SPARES
    input logic [NUM_ENTRIES-1:0]                i_valid,
    input logic [NUM_ENTRIES-1:0]                i_writing,
    input logic [NUM_ENTRIES-1:0]                i_listed,
    input logic [NUM_ENTRIES-1:0][    CNT_W-1:0] i_reads,
    input logic [NUM_ENTRIES-1:0][LINE_BITS-1:0] i_line,
    input logic [NUM_ENTRIES-1:0][    TAG_W-1:0] i_head,
    input logic [NUM_ENTRIES-1:0][    TAG_W-1:0] i_tail,
    input logic [NUM_ENTRIES-1:0]                i_free,
    input logic [            1:0]                i_cand_valid,
    input logic [            1:0][  ENTRY_W-1:0] i_cand,

    // TAGS AND EVENTS
    input logic [  NUM_TAGS-1:0]              i_tag_wait,
    input logic [  NUM_TAGS-1:0]              i_tag_live,
    input logic [  NUM_TAGS-1:0]              i_tag_failed,
    input logic [  NUM_TAGS-1:0][ENTRY_W-1:0] i_tag_entry,
    input logic [  NUM_TAGS-1:0][  TAG_W-1:0] i_tag_next,
    input logic [NUM_EVENTS-1:0]              i_ev_done,
    input logic [NUM_EVENTS-1:0]              i_ev_mark,
    input logic [NUM_EVENTS-1:0][  TAG_W-1:0] i_ev_tag,
    input logic [NUM_EVENTS-1:0][ENTRY_W-1:0] i_ev_idx,
    input logic [NUM_EVENTS-1:0]              i_ev_read,

    // WAKE SLOTS
    input logic [NUM_SLOTS-1:0]                  i_slot_valid,
    input logic [NUM_SLOTS-1:0][    ENTRY_W-1:0] i_slot_entry,
    input logic [NUM_SLOTS-1:0][      TAG_W-1:0] i_slot_tag,
    input logic [NUM_SLOTS-1:0][NUM_ENTRIES-1:0] i_slot_onehot,

    // RESULTS
    input logic [NUM_GRANTS-1:0]            i_grant_valid,
    input logic [NUM_GRANTS-1:0][TAG_W-1:0] i_grant_tag,
    input logic [ NUM_DROPS-1:0]            i_drop_valid,
    input logic [ NUM_DROPS-1:0][TAG_W-1:0] i_drop_tag,
    input logic                             i_fwd_valid,
    input logic [     TAG_W-1:0]            i_fwd_rd_tag,
    input logic [     TAG_W-1:0]            i_fwd_wr_tag,

    // FORWARDING STATE
    input logic                                 i_lk_wr_host,
    input logic [   KID_BITS-1:0]               i_lk_wr_kid,
    input logic [   KID_BITS-1:0]               i_lk_rd_kid,
    input logic                                 i_cmp_wr_flag,
    input logic                                 i_cmp_rd_fwd,
    input logic [      TAG_W-1:0]               i_cmp_rd_fwd_tag,
    input logic                                 i_up_wr_host,
    input logic [   KID_BITS-1:0]               i_up_wr_kid,
    input logic                                 i_up_wr_flag,
    input logic                                 i_up_rd_fwd,
    input logic [      TAG_W-1:0]               i_up_rd_fwd_tag,
    input logic [NUM_ENTRIES-1:0]               i_yw_valid,
    input logic [NUM_ENTRIES-1:0][   TAG_W-1:0] i_yw_tag,
    input logic [NUM_ENTRIES-1:0]               i_yw_host,
    input logic [NUM_ENTRIES-1:0][KID_BITS-1:0] i_yw_kid,
    input logic [NUM_ENTRIES-1:0]               i_yw_flag,
    input logic [NUM_ENTRIES-1:0]               i_yw_gone,
    input logic [NUM_ENTRIES-1:0]               i_yw_kg_now,
    input logic [   NUM_TAGS-1:0]               i_host,
    input logic [   NUM_TAGS-1:0][KID_BITS-1:0] i_kid,
    input logic [   NUM_TAGS-1:0]               i_flag,
    input logic [   NUM_TAGS-1:0]               i_kg,
    input logic [   NUM_TAGS-1:0]               i_newest,
    input logic [   NUM_TAGS-1:0]               i_fwd_exp,
    input logic [   NUM_TAGS-1:0]               i_fwd_young,
    input logic [   NUM_TAGS-1:0]               i_fwd_key,
    input logic [   NUM_TAGS-1:0]               i_fwd_good,
    input logic [   NUM_TAGS-1:0][   TAG_W-1:0] i_fwd_src,

    // SHADOW STATE OF THE CHECKER
    input logic [NUM_TAGS-1:0]                i_live,
    input logic [NUM_TAGS-1:0]                i_granted,
    input logic [NUM_TAGS-1:0]                i_failed,
    input logic [NUM_TAGS-1:0]                i_failed_old,
    input logic [NUM_TAGS-1:0][          1:0] i_since,
    input logic [NUM_TAGS-1:0][LINE_BITS-1:0] i_tag_line,
    input logic [NUM_TAGS-1:0][ NUM_TAGS-1:0] i_older
);

  function automatic logic is_read(logic [TAG_W-1:0] tag);
    return 32'(tag) < NUM_READ_TAGS;
  endfunction

  function automatic logic in_range(logic [TAG_W-1:0] tag);
    return 32'(tag) < NUM_TAGS;
  endfunction

  // EVENTS PER TAG
  logic [NUM_TAGS-1:0] busy;
  logic [NUM_TAGS-1:0] cpl_done;
  logic [NUM_TAGS-1:0] fail_done;
  logic [NUM_TAGS-1:0] mark;
  logic [NUM_TAGS-1:0] grant_out;
  logic [NUM_TAGS-1:0] drop_out;
  logic [NUM_TAGS-1:0] in_lk;
  logic [NUM_TAGS-1:0] in_up;

  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      busy[t] = i_tag_wait[t] || i_tag_live[t];
      cpl_done[t] = 1'b0;
      fail_done[t] = 1'b0;
      mark[t] = 1'b0;
      for (int j = 0; j < NUM_EVENTS; j++) begin
        if (i_ev_tag[j] == TAG_W'(t)) begin
          if (j < NUM_CPL && i_ev_done[j]) cpl_done[t] = 1'b1;
          if (j >= NUM_CPL && i_ev_done[j]) fail_done[t] = 1'b1;
          if (i_ev_mark[j]) mark[t] = 1'b1;
        end
      end
      grant_out[t] = 1'b0;
      for (int k = 0; k < NUM_GRANTS; k++) begin
        if (i_grant_valid[k] && i_grant_tag[k] == TAG_W'(t)) grant_out[t] = 1'b1;
      end
      drop_out[t] = 1'b0;
      for (int k = 0; k < NUM_DROPS; k++) begin
        if (i_drop_valid[k] && i_drop_tag[k] == TAG_W'(t)) drop_out[t] = 1'b1;
      end
      in_lk[t] = (i_lk_wr_valid && i_lk_wr_tag == TAG_W'(t)) ||
          (i_lk_rd_valid && i_lk_rd_tag == TAG_W'(t));
      in_up[t] = (i_up_wr_valid && i_up_wr_tag == TAG_W'(t)) ||
          (i_up_rd_valid && i_up_rd_tag == TAG_W'(t));
    end
  end

  // PIPELINE
  logic pipe_ok;
  logic [NUM_TAGS-1:0] since_ok;

  always_comb begin
    pipe_ok = 1'b1;
    if (i_lk_wr_valid && !(in_range(
            i_lk_wr_tag
        ) && !is_read(
            i_lk_wr_tag
        ) && i_live[i_lk_wr_tag] && i_since[i_lk_wr_tag] == 2'd0 && i_tag_line[i_lk_wr_tag] ==
            i_lk_wr_line && !i_granted[i_lk_wr_tag] && !i_failed[i_lk_wr_tag]))
      pipe_ok = 1'b0;
    if (i_lk_rd_valid && !(is_read(
            i_lk_rd_tag
        ) && i_live[i_lk_rd_tag] && i_since[i_lk_rd_tag] == 2'd0 && i_tag_line[i_lk_rd_tag] ==
            i_lk_rd_line && !i_granted[i_lk_rd_tag] && !i_failed[i_lk_rd_tag]))
      pipe_ok = 1'b0;
    if (i_up_wr_valid && !(in_range(
            i_up_wr_tag
        ) && !is_read(
            i_up_wr_tag
        ) && i_live[i_up_wr_tag] && i_since[i_up_wr_tag] == 2'd1 && i_tag_line[i_up_wr_tag] ==
            i_up_wr_line && !i_granted[i_up_wr_tag] && !i_failed[i_up_wr_tag]))
      pipe_ok = 1'b0;
    if (i_up_rd_valid && !(is_read(
            i_up_rd_tag
        ) && i_live[i_up_rd_tag] && i_since[i_up_rd_tag] == 2'd1 && i_tag_line[i_up_rd_tag] ==
            i_up_rd_line && !i_granted[i_up_rd_tag] && !i_failed[i_up_rd_tag]))
      pipe_ok = 1'b0;

    // Hits name the valid entry of the line, and a miss means no entry holds it
    if (i_up_wr_valid && i_up_wr_hit && !(32'(i_up_wr_hit_idx) < NUM_ENTRIES &&
                                          i_valid[i_up_wr_hit_idx] &&
                                          i_line[i_up_wr_hit_idx] == i_up_wr_line))
      pipe_ok = 1'b0;
    if (i_up_rd_valid && !i_up_same && i_up_rd_hit &&
        !(32'(i_up_rd_hit_idx) < NUM_ENTRIES && i_valid[i_up_rd_hit_idx] &&
          i_line[i_up_rd_hit_idx] == i_up_rd_line))
      pipe_ok = 1'b0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (i_up_wr_valid && !i_up_wr_hit && i_valid[e] && i_line[e] == i_up_wr_line) pipe_ok = 1'b0;
      if (i_up_rd_valid && !i_up_same && !i_up_rd_hit && i_valid[e] && i_line[e] == i_up_rd_line)
        pipe_ok = 1'b0;
    end
    if (i_up_rd_valid && i_up_same != (i_up_wr_valid && i_up_wr_line == i_up_rd_line))
      pipe_ok = 1'b0;

    for (int t = 0; t < NUM_TAGS; t++) begin
      since_ok[t] = !i_live[t] || (i_since[t] == 2'd0 ? in_lk[t] :
                                   i_since[t] == 2'd1 ? in_up[t] : 1'b1);
      if ((in_lk[t] || in_up[t]) && busy[t]) since_ok[t] = 1'b0;
    end
  end

  // TAGS AGAINST THE SHADOW
  logic [NUM_TAGS-1:0][4:0] tag_ok_place;
  logic [NUM_TAGS-1:0][3:0] tag_ok_grant;
  logic [NUM_TAGS-1:0] tag_ok_fail;

  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      logic [ENTRY_W-1:0] entry;
      logic settled;
      entry = i_tag_entry[t];
      settled = i_live[t] && i_since[t] >= 2'd2;

      tag_ok_place[t][0] = !busy[t] || (32'(entry) < NUM_ENTRIES && i_valid[entry] &&
                                        (i_live[t] || cpl_done[t]));
      tag_ok_place[t][1] = !busy[t] || !i_live[t] || i_line[entry] == i_tag_line[t];
      tag_ok_place[t][2] = !settled || busy[t] || drop_out[t] ||
          (i_fwd_valid && i_fwd_rd_tag == TAG_W'(t));
      tag_ok_place[t][3] = !cpl_done[t] || (i_tag_live[t] && !i_live[t]);
      tag_ok_place[t][4] = !drop_out[t] || (!busy[t] && settled && i_failed[t]);

      tag_ok_grant[t][0] = !i_tag_wait[t] || (!i_granted[t] && !grant_out[t]);
      tag_ok_grant[t][1] = !i_tag_live[t] || !i_live[t] || i_granted[t] || grant_out[t];
      tag_ok_grant[t][2] = !grant_out[t] || (i_tag_live[t] && i_live[t] && !i_granted[t]);
      tag_ok_grant[t][3] = !(i_live[t] && i_granted[t]) || i_tag_live[t] || drop_out[t];

      tag_ok_fail[t] =
          (!(i_tag_wait[t] && i_live[t] && i_failed[t]) || i_tag_failed[t] || mark[t]) &&
          (!(i_tag_wait[t] && i_failed_old[t]) || i_tag_failed[t]) &&
          (!i_live[t] || !i_failed_old[t] || i_failed[t]) &&
          (!(i_tag_wait[t] && (i_tag_failed[t] || mark[t])) || i_failed[t]) &&
          (!mark[t] || (i_tag_wait[t] && !i_tag_failed[t])) &&
          (!fail_done[t] || (i_tag_live[t] && i_live[t] && i_failed[t])) &&
          (!(i_tag_live[t] && i_live[t] && i_failed[t]) || fail_done[t]) &&
          (!i_tag_live[t] || !i_tag_failed[t]);
    end
  end

  // EVENTS
  logic [NUM_EVENTS-1:0] event_ok;

  always_comb begin
    for (int j = 0; j < NUM_EVENTS; j++) begin
      logic [TAG_W-1:0] tag;
      tag = i_ev_tag[j];
      event_ok[j] = !(i_ev_done[j] || i_ev_mark[j]) || in_range(tag);
      if (i_ev_done[j] && !(i_tag_live[tag] && i_ev_idx[j] == i_tag_entry[tag] &&
                            i_ev_read[j] == is_read(
              tag
          ) && !i_ev_mark[j]))
        event_ok[j] = 1'b0;
      if (j < NUM_CPL && i_ev_mark[j]) event_ok[j] = 1'b0;
      for (int m = j + 1; m < NUM_EVENTS; m++) begin
        if ((i_ev_done[j] || i_ev_mark[j]) && (i_ev_done[m] || i_ev_mark[m]) && i_ev_tag[m] == tag)
          event_ok[j] = 1'b0;
      end
    end
  end

  // ENTRIES
  logic [NUM_ENTRIES-1:0] entry_ok_count;
  logic [NUM_ENTRIES-1:0] entry_ok_list;
  logic [NUM_ENTRIES-1:0] entry_ok_line;
  logic [NUM_ENTRIES-1:0] entry_ok_spare;
  logic [NUM_ENTRIES-1:0] entry_ok_leave;
  logic spare_ok;

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      logic [CNT_W-1:0] count;
      logic writer;
      logic waiter;
      logic [2:0] places;
      count = '0;
      writer = 1'b0;
      waiter = 1'b0;
      entry_ok_count[e] = 1'b1;
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (i_tag_entry[t] == ENTRY_W'(e)) begin
          if (i_tag_live[t] && t < NUM_READ_TAGS) count = count + CNT_W'(1);
          if (i_tag_live[t] && t >= NUM_READ_TAGS) begin
            if (writer) entry_ok_count[e] = 1'b0;
            writer = 1'b1;
          end
          if (i_tag_wait[t]) waiter = 1'b1;
        end
      end
      if (i_reads[e] != count || i_writing[e] != writer) entry_ok_count[e] = 1'b0;

      entry_ok_list[e] = (i_listed[e] == waiter) &&
          (!i_listed[e] || (in_range(i_head[e]) && in_range(i_tail[e]) && i_tag_wait[i_head[e]] &&
                            i_tag_wait[i_tail[e]] && i_tag_entry[i_head[e]] == ENTRY_W'(e) &&
                            i_tag_entry[i_tail[e]] == ENTRY_W'(e)));

      entry_ok_line[e] = 1'b1;
      for (int f = e + 1; f < NUM_ENTRIES; f++) begin
        if (i_valid[e] && i_valid[f] && i_line[e] == i_line[f]) entry_ok_line[e] = 1'b0;
      end

      // Every entry is in use, free or a candidate, and only one of them
      places = 3'(i_valid[e]) + 3'(i_free[e]) +
          3'(i_cand_valid[0] && i_cand[0] == ENTRY_W'(e)) +
          3'(i_cand_valid[1] && i_cand[1] == ENTRY_W'(e));
      entry_ok_spare[e] = places == 3'd1;
    end

    // Both candidates are held from the first cycle after reset on
    spare_ok = (&i_cand_valid && 32'(i_cand[0]) < NUM_ENTRIES && 32'(i_cand[1]) < NUM_ENTRIES) ||
        (i_cand_valid == '0 && i_valid == '0 && !i_lk_wr_valid && !i_lk_rd_valid &&
         !i_up_wr_valid && !i_up_rd_valid);
  end

  // Completions counted by event and by tag
  // The entry decrements by event, and the count above is by tag. Stating that both agree in one
  // cycle keeps the counting argument out of the induction step.
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      logic [CNT_W-1:0] by_event;
      logic [CNT_W-1:0] by_tag;
      logic [CNT_W-1:0] stay;
      logic clear_event;
      logic clear_tag;
      by_event = '0;
      by_tag = '0;
      stay = '0;
      clear_event = 1'b0;
      clear_tag = 1'b0;
      for (int j = 0; j < NUM_EVENTS; j++) begin
        if (i_ev_done[j] && i_ev_idx[j] == ENTRY_W'(e)) begin
          if (i_ev_read[j]) by_event = by_event + CNT_W'(1);
          else clear_event = 1'b1;
        end
      end
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (i_tag_entry[t] == ENTRY_W'(e) && (cpl_done[t] || fail_done[t])) begin
          if (t < NUM_READ_TAGS) by_tag = by_tag + CNT_W'(1);
          else clear_tag = 1'b1;
        end
        if (t < NUM_READ_TAGS && i_tag_live[t] && i_tag_entry[t] == ENTRY_W'(e) &&
            !(cpl_done[t] || fail_done[t]))
          stay = stay + CNT_W'(1);
      end
      entry_ok_leave[e] = by_event == by_tag && clear_event == clear_tag &&
          i_reads[e] == by_tag + stay;
    end
  end

  // ADMISSION ORDER AND WAIT LISTS
  logic [NUM_TAGS-1:0] order_ok;
  logic [NUM_TAGS-1:0] list_ok;

  always_comb begin
    for (int a = 0; a < NUM_TAGS; a++) begin
      order_ok[a] = !i_live[a] || !i_older[a][a];
      for (int b = 0; b < NUM_TAGS; b++) begin
        if (a != b && i_live[a] && i_live[b]) begin
          if (i_older[a][b] == i_older[b][a]) order_ok[a] = 1'b0;
          if (i_older[a][b] && i_since[a] < i_since[b]) order_ok[a] = 1'b0;
          if (!is_read(
                  TAG_W'(a)
              ) && is_read(
                  TAG_W'(b)
              ) && i_since[a] == i_since[b] && i_since[a] < 2'd2 && !i_older[a][b])
            order_ok[a] = 1'b0;
          for (int c = 0; c < NUM_TAGS; c++) begin
            if (i_live[c] && i_older[a][b] && i_older[b][c] && !i_older[a][c]) order_ok[a] = 1'b0;
          end
        end
      end
    end

    for (int t = 0; t < NUM_TAGS; t++) begin
      logic [ENTRY_W-1:0] entry;
      logic [  TAG_W-1:0] next;
      entry = i_tag_entry[t];
      next = i_tag_next[t];
      list_ok[t] = 1'b1;
      if (i_tag_wait[t]) begin
        if (TAG_W'(t) != i_head[entry] && !i_older[i_head[entry]][t]) list_ok[t] = 1'b0;
        if (TAG_W'(t) != i_tail[entry] && !i_older[t][i_tail[entry]]) list_ok[t] = 1'b0;
        if (TAG_W'(t) != i_tail[entry]) begin
          if (!(in_range(
                  next
              ) && i_tag_wait[next] && i_tag_entry[next] == entry && i_older[t][next]))
            list_ok[t] = 1'b0;
          for (int u = 0; u < NUM_TAGS; u++) begin
            if (i_tag_wait[u] && i_tag_entry[u] == entry && i_older[t][u] && i_older[u][next])
              list_ok[t] = 1'b0;
          end
        end
      end
    end
  end

  // WAKE SLOTS AND RESULTS
  logic [NUM_SLOTS-1:0] slot_ok;
  logic result_ok;

  always_comb begin
    for (int k = 0; k < NUM_SLOTS; k++) begin
      logic [ENTRY_W-1:0] entry;
      entry = i_slot_entry[k];
      slot_ok[k] = !i_slot_valid[k] || (32'(entry) < NUM_ENTRIES && i_valid[entry] &&
                                        i_listed[entry] && i_head[entry] == i_slot_tag[k] &&
                                        i_slot_onehot[k] == NUM_ENTRIES'(1) << entry &&
                                        !i_writing[entry] &&
                                        (is_read(i_slot_tag[k]) || i_reads[entry] == '0));
    end
    if (&i_slot_valid && i_slot_entry[0] == i_slot_entry[1]) slot_ok[0] = 1'b0;

    result_ok = !(i_grant_valid[0] && (is_read(i_grant_tag[0]) || !in_range(i_grant_tag[0]))) &&
        !(i_grant_valid[1] && !is_read(i_grant_tag[1]));
    for (int k = 0; k < NUM_GRANTS; k++) begin
      if (i_grant_valid[k] && !in_range(i_grant_tag[k])) result_ok = 1'b0;
      for (int m = k + 1; m < NUM_GRANTS; m++) begin
        if (i_grant_valid[k] && i_grant_valid[m] && i_grant_tag[k] == i_grant_tag[m])
          result_ok = 1'b0;
      end
    end
    for (int k = 0; k < NUM_DROPS; k++) begin
      if (i_drop_valid[k] && !in_range(i_drop_tag[k])) result_ok = 1'b0;
      for (int m = k + 1; m < NUM_DROPS; m++) begin
        if (i_drop_valid[k] && i_drop_valid[m] && i_drop_tag[k] == i_drop_tag[m]) result_ok = 1'b0;
      end
    end
  end

  // FORWARDING
  // Every stage holds the key ID, host bit and flag of its write as the shadow has them, and the
  // read's forward decision as the checker made it at the lookup. An entry's youngest op is the
  // newest write-type op of its line in the shadow, unless a newer one is still in the stages.
  logic fwd_pipe_ok;
  logic [NUM_ENTRIES-1:0] fwd_entry_ok;
  logic [NUM_TAGS-1:0] fwd_tag_ok;

  always_comb begin
    fwd_pipe_ok = 1'b1;
    if (i_lk_wr_valid && !(i_lk_wr_host == i_host[i_lk_wr_tag] &&
                           i_lk_wr_kid == i_kid[i_lk_wr_tag] &&
                           i_cmp_wr_flag == i_flag[i_lk_wr_tag] && !i_kg[i_lk_wr_tag] &&
                           i_newest[i_lk_wr_tag]))
      fwd_pipe_ok = 1'b0;
    if (i_up_wr_valid && !(i_up_wr_host == i_host[i_up_wr_tag] &&
                           i_up_wr_kid == i_kid[i_up_wr_tag] &&
                           i_up_wr_flag == i_flag[i_up_wr_tag] && !i_kg[i_up_wr_tag] &&
                           (i_newest[i_up_wr_tag] ||
                            (i_lk_wr_valid && i_lk_wr_line == i_up_wr_line))))
      fwd_pipe_ok = 1'b0;
    if (i_lk_rd_valid && !(i_lk_rd_kid == i_kid[i_lk_rd_tag] &&
                           i_cmp_rd_fwd == i_fwd_exp[i_lk_rd_tag] &&
                           (!i_cmp_rd_fwd || i_cmp_rd_fwd_tag == i_fwd_src[i_lk_rd_tag])))
      fwd_pipe_ok = 1'b0;
    if (i_up_rd_valid && !(i_up_rd_fwd == i_fwd_exp[i_up_rd_tag] &&
                           (!i_up_rd_fwd || i_up_rd_fwd_tag == i_fwd_src[i_up_rd_tag])))
      fwd_pipe_ok = 1'b0;

    for (int e = 0; e < NUM_ENTRIES; e++) begin
      logic [TAG_W-1:0] tag;
      logic newer;
      tag = i_yw_tag[e];
      newer = (i_lk_wr_valid && i_lk_wr_line == i_line[e]) ||
          (i_up_wr_valid && i_up_wr_line == i_line[e]);
      fwd_entry_ok[e] = !i_yw_valid[e] || i_yw_gone[e] ||
          (in_range(tag) && !is_read(tag) && i_live[tag] && i_since[tag] >= 2'd2 &&
           i_tag_line[tag] == i_line[e] && !i_failed[tag] && i_host[tag] == i_yw_host[e] &&
           i_kid[tag] == i_yw_kid[e] && i_flag[tag] == i_yw_flag[e] &&
           i_kg[tag] == i_yw_kg_now[e] && (newer || i_newest[tag]));
    end

    for (int a = 0; a < NUM_TAGS; a++) begin
      logic [ENTRY_W-1:0] entry;
      entry = i_tag_entry[a];
      fwd_tag_ok[a] = is_read(TAG_W'(a)) || !i_live[a] || !i_newest[a] || i_failed[a] || i_since[
          a] < 2'd2 || (i_yw_valid[entry] && i_yw_tag[entry] == TAG_W'(a) && !i_yw_gone[entry]);
      for (int b = 0; b < NUM_TAGS; b++) begin
        if (a != b && !is_read(
                TAG_W'(a)
            ) && !is_read(
                TAG_W'(b)
            ) && i_live[a] && i_live[b] && i_tag_line[a] == i_tag_line[b] && i_older[a][b] &&
                i_newest[a])
          fwd_tag_ok[a] = 1'b0;
      end
      // A read that meets the rule never enters the CAM and leaves with its outcome
      if (is_read(
              TAG_W'(a)
          ) && i_live[a] && (i_fwd_exp[a] != (i_fwd_key[a] && i_fwd_good[a]) ||
                             ((i_fwd_key[a] || i_fwd_good[a]) && !i_fwd_young[a])))
        fwd_tag_ok[a] = 1'b0;
      if (is_read(
              TAG_W'(a)
          ) && i_live[a] && i_fwd_exp[a] &&
              (busy[a] || i_since[a] == 2'd3 ||
               (i_since[a] == 2'd2 && !(i_fwd_valid && i_fwd_rd_tag == TAG_W'(a)))))
        fwd_tag_ok[a] = 1'b0;
    end
  end

  inv_fwd_pipe :
  assert property (@(posedge i_clk) !i_rst_n || fwd_pipe_ok);
  inv_fwd_entry :
  assert property (@(posedge i_clk) !i_rst_n || &fwd_entry_ok);
  inv_fwd_tag :
  assert property (@(posedge i_clk) !i_rst_n || &fwd_tag_ok);

  inv_pipe :
  assert property (@(posedge i_clk) !i_rst_n || (pipe_ok && &since_ok));
  logic [4:0] place_ok;
  logic [3:0] grant_ok;

  always_comb begin
    place_ok = '1;
    grant_ok = '1;
    for (int t = 0; t < NUM_TAGS; t++) begin
      place_ok = place_ok & tag_ok_place[t];
      grant_ok = grant_ok & tag_ok_grant[t];
    end
  end

  inv_place_busy :
  assert property (@(posedge i_clk) !i_rst_n || place_ok[0]);
  inv_place_line :
  assert property (@(posedge i_clk) !i_rst_n || place_ok[1]);
  inv_place_settled :
  assert property (@(posedge i_clk) !i_rst_n || place_ok[2]);
  inv_place_cpl :
  assert property (@(posedge i_clk) !i_rst_n || place_ok[3]);
  inv_place_drop :
  assert property (@(posedge i_clk) !i_rst_n || place_ok[4]);
  inv_grant_wait :
  assert property (@(posedge i_clk) !i_rst_n || grant_ok[0]);
  inv_grant_live :
  assert property (@(posedge i_clk) !i_rst_n || grant_ok[1]);
  inv_grant_out :
  assert property (@(posedge i_clk) !i_rst_n || grant_ok[2]);
  inv_grant_held :
  assert property (@(posedge i_clk) !i_rst_n || grant_ok[3]);
  inv_fail :
  assert property (@(posedge i_clk) !i_rst_n || &tag_ok_fail);
  inv_event :
  assert property (@(posedge i_clk) !i_rst_n || &event_ok);
  inv_count :
  assert property (@(posedge i_clk) !i_rst_n || &entry_ok_count);
  inv_leave :
  assert property (@(posedge i_clk) !i_rst_n || &entry_ok_leave);
  inv_list :
  assert property (@(posedge i_clk) !i_rst_n || &entry_ok_list);
  inv_line :
  assert property (@(posedge i_clk) !i_rst_n || &entry_ok_line);
  inv_spare :
  assert property (@(posedge i_clk) !i_rst_n || (&entry_ok_spare && spare_ok));
  inv_order :
  assert property (@(posedge i_clk) !i_rst_n || (&order_ok && &list_ok));
  inv_slot :
  assert property (@(posedge i_clk) !i_rst_n || (&slot_ok && result_ok));

endmodule
