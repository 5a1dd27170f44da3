// Line-order checker of the hazard CAM, kept as shadow state of the admitted ops per tag.
module ime_hazard_cam_check #(
    parameter int NUM_TAGS = 240,
    parameter int NUM_READ_TAGS = 128,
    parameter int TAG_W = 8,
    parameter int LINE_BITS = 34,
    parameter int KID_BITS = 9,
    parameter int NUM_CPL = 3,
    parameter int NUM_FAIL = 2,
    parameter int NUM_ENTRIES = NUM_TAGS + 2,
    parameter int COMPLETE_WITHIN = 8,  // cycles from a grant to its completion, for the bound
    parameter int WAIT_BASE = 8,
    parameter int WAIT_PER_OP = 8,
    parameter int FAIL_DROP = 2,
    localparam int ENTRY_W = $clog2(NUM_ENTRIES),
    localparam int CNT_W = $clog2(NUM_READ_TAGS + 1),
    localparam int NUM_GRANTS = 4,
    localparam int NUM_DROPS = 2 + NUM_FAIL,
    localparam int AHEAD_W = $clog2(NUM_TAGS),
    localparam int WAIT_MAX = WAIT_BASE + NUM_TAGS * (COMPLETE_WITHIN + WAIT_PER_OP),
    localparam int WAIT_W = $clog2(WAIT_MAX + 2),
    localparam int AGE_W = $clog2(COMPLETE_WITHIN + FAIL_DROP + 2)
) (
    input logic i_clk,
    input logic i_rst_n,

    // CAM PORTS
    input logic                             i_wr_lk_valid,
    input logic [     TAG_W-1:0]            i_wr_lk_tag,
    input logic [ LINE_BITS-1:0]            i_wr_lk_line,
    input logic                             i_rd_lk_valid,
    input logic [     TAG_W-1:0]            i_rd_lk_tag,
    input logic [ LINE_BITS-1:0]            i_rd_lk_line,
    input logic [   NUM_CPL-1:0]            i_cpl_valid,
    input logic [   NUM_CPL-1:0][TAG_W-1:0] i_cpl_tag,
    input logic [  NUM_FAIL-1:0]            i_fail_valid,
    input logic [  NUM_FAIL-1:0][TAG_W-1:0] i_fail_tag,
    input logic [NUM_GRANTS-1:0]            i_grant_valid,
    input logic [NUM_GRANTS-1:0][TAG_W-1:0] i_grant_tag,
    input logic [ NUM_DROPS-1:0]            i_drop_valid,
    input logic [ NUM_DROPS-1:0][TAG_W-1:0] i_drop_tag,
    input logic                             i_fwd_enable,
    input logic                             i_wr_lk_host,
    input logic [  KID_BITS-1:0]            i_wr_lk_kid,
    input logic                             i_wr_lk_epoch,
    input logic [  KID_BITS-1:0]            i_rd_lk_kid,
    input logic                             i_rd_lk_epoch,
    input logic                             i_key_epoch,
    input logic                             i_shadow_live,
    input logic [  KID_BITS-1:0]            i_shadow_kid,
    input logic                             i_switch,
    input logic                             i_kg_valid,
    input logic [     TAG_W-1:0]            i_kg_tag,
    input logic                             i_fwd_valid,
    input logic [     TAG_W-1:0]            i_fwd_rd_tag,
    input logic [     TAG_W-1:0]            i_fwd_wr_tag,

    // CAM STATE
    input logic [   NUM_TAGS-1:0]              i_tag_wait,
    input logic [   NUM_TAGS-1:0]              i_tag_live,
    input logic [   NUM_TAGS-1:0][ENTRY_W-1:0] i_tag_entry,
    input logic [NUM_ENTRIES-1:0]              i_valid,
    input logic [NUM_ENTRIES-1:0]              i_writing,
    input logic [NUM_ENTRIES-1:0][  CNT_W-1:0] i_reads,

    // SHADOW STATE FOR A DRIVER
    output logic [NUM_TAGS-1:0] o_live,     // admitted and not yet left
    output logic [NUM_TAGS-1:0] o_granted,
    output logic [NUM_TAGS-1:0] o_failed,
    output logic [NUM_TAGS-1:0] o_settled,  // inserted, so a failure may name it
    output logic [NUM_TAGS-1:0] o_due,      // granted op that must complete in this cycle
    output logic [NUM_TAGS-1:0] o_kg        // write whose keys-good event was taken
);

  function automatic logic is_read(logic [TAG_W-1:0] tag);
    return 32'(tag) < NUM_READ_TAGS;
  endfunction

  function automatic logic [WAIT_W-1:0] bound(logic [AHEAD_W-1:0] ahead);
    return WAIT_W'(WAIT_BASE) + WAIT_W'(ahead) * WAIT_W'(COMPLETE_WITHIN + WAIT_PER_OP);
  endfunction

  // SHADOW
  logic [NUM_TAGS-1:0] live_r;
  logic [NUM_TAGS-1:0] granted_r;
  logic [NUM_TAGS-1:0] failed_r;
  logic [NUM_TAGS-1:0] failed_old_r;  // failed before the previous cycle
  logic [NUM_TAGS-1:0][1:0] since_r;  // cycles since admission, up to 3
  logic [NUM_TAGS-1:0][LINE_BITS-1:0] line_r;
  logic [NUM_TAGS-1:0][NUM_TAGS-1:0] older_r;  // [a][b]: a was admitted before b
  logic [NUM_TAGS-1:0][AHEAD_W-1:0] ahead_r;  // older ops on the line at admission
  logic [NUM_TAGS-1:0][WAIT_W-1:0] wait_r;  // cycles from admission to grant or drop
  logic [NUM_TAGS-1:0][AGE_W-1:0] age_r;  // cycles since the grant, or since the failure
  logic late_r;  // some granted op was not completed in time

  // FORWARDING SHADOW
  logic [NUM_TAGS-1:0] host_r;
  logic [NUM_TAGS-1:0][KID_BITS-1:0] kid_r;
  logic [NUM_TAGS-1:0] flag_r;  // write served with the key now current for its key ID
  logic [NUM_TAGS-1:0] kg_r;
  logic [NUM_TAGS-1:0] newest_r;  // last write-type op admitted on its line
  logic [NUM_TAGS-1:0] fwd_exp_r;  // read that must be forwarded
  logic [NUM_TAGS-1:0][TAG_W-1:0] fwd_src_r;

  // EVENTS OF THIS CYCLE
  logic [NUM_TAGS-1:0] admit_wr;
  logic [NUM_TAGS-1:0] admit_rd;
  logic [NUM_TAGS-1:0] complete;
  logic [NUM_TAGS-1:0] fail;
  logic [NUM_TAGS-1:0] grant;
  logic [NUM_TAGS-1:0] drop;
  logic [AHEAD_W-1:0] ahead_wr;
  logic [AHEAD_W-1:0] ahead_rd;
  logic [NUM_TAGS-1:0] kg;
  logic [NUM_TAGS-1:0] fwd;
  logic wr_shadow;
  logic rd_shadow;
  logic rd_fwd_exp;
  logic [TAG_W-1:0] rd_fwd_src;

  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      admit_wr[t] = i_wr_lk_valid && (i_wr_lk_tag == TAG_W'(t));
      admit_rd[t] = i_rd_lk_valid && (i_rd_lk_tag == TAG_W'(t));
      complete[t] = 1'b0;
      for (int j = 0; j < NUM_CPL; j++) begin
        if (i_cpl_valid[j] && (i_cpl_tag[j] == TAG_W'(t))) complete[t] = 1'b1;
      end
      fail[t] = 1'b0;
      for (int j = 0; j < NUM_FAIL; j++) begin
        if (i_fail_valid[j] && (i_fail_tag[j] == TAG_W'(t))) fail[t] = 1'b1;
      end
      grant[t] = 1'b0;
      for (int k = 0; k < NUM_GRANTS; k++) begin
        if (i_grant_valid[k] && (i_grant_tag[k] == TAG_W'(t))) grant[t] = 1'b1;
      end
      drop[t] = 1'b0;
      for (int k = 0; k < NUM_DROPS; k++) begin
        if (i_drop_valid[k] && (i_drop_tag[k] == TAG_W'(t))) drop[t] = 1'b1;
      end
      kg[t]  = i_kg_valid && (i_kg_tag == TAG_W'(t));
      fwd[t] = i_fwd_valid && (i_fwd_rd_tag == TAG_W'(t));
    end
  end

  // Forward rule for the read looked up in this cycle
  // It sees the completions, failures and keys-good events of its own cycle, and a write of its
  // line in the same cycle is younger than any held write and has no keys-good event yet.
  assign wr_shadow = i_shadow_live && i_wr_lk_kid == i_shadow_kid && i_wr_lk_epoch != i_key_epoch;
  assign rd_shadow = i_shadow_live && i_rd_lk_kid == i_shadow_kid && i_rd_lk_epoch != i_key_epoch;

  always_comb begin
    rd_fwd_exp = 1'b0;
    rd_fwd_src = '0;
    for (int a = 0; a < NUM_TAGS; a++) begin
      if (live_r[a] && newest_r[a] && line_r[a] == i_rd_lk_line && !complete[a] && !drop[a]) begin
        rd_fwd_src = TAG_W'(a);
        rd_fwd_exp = !failed_r[a] && !fail[a] && host_r[a] && (kg_r[a] || kg[a]) &&
            flag_r[a] && !(i_switch && kid_r[a] == i_shadow_kid) && kid_r[a] == i_rd_lk_kid;
      end
    end
    if (!i_rd_lk_valid || !i_fwd_enable || rd_shadow ||
        (i_wr_lk_valid && i_wr_lk_line == i_rd_lk_line)) begin
      rd_fwd_exp = 1'b0;
    end
  end

  // Ops ahead of a new one, the write of the same cycle included for the read
  always_comb begin
    ahead_wr = '0;
    ahead_rd = '0;
    for (int a = 0; a < NUM_TAGS; a++) begin
      if (live_r[a] && line_r[a] == i_wr_lk_line) ahead_wr = ahead_wr + AHEAD_W'(1);
      if (live_r[a] && line_r[a] == i_rd_lk_line) ahead_rd = ahead_rd + AHEAD_W'(1);
    end
    if (i_wr_lk_valid && i_wr_lk_line == i_rd_lk_line) ahead_rd = ahead_rd + AHEAD_W'(1);
  end

  // ---------------------------------------------------------------------------
  // SHADOW UPDATE
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
      granted_r <= '0;
      failed_r <= '0;
      failed_old_r <= '0;
      late_r <= 1'b0;
    end else begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (admit_wr[t] || admit_rd[t]) begin
          live_r[t] <= 1'b1;
          granted_r[t] <= 1'b0;
          failed_r[t] <= 1'b0;
          failed_old_r[t] <= 1'b0;
        end else begin
          if (complete[t] || drop[t] || fwd[t]) live_r[t] <= 1'b0;
          if (grant[t]) granted_r[t] <= 1'b1;
          if (fail[t]) failed_r[t] <= 1'b1;
          failed_old_r[t] <= failed_r[t];
        end
      end
      if (|(o_due & ~complete & ~fail)) late_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      newest_r <= '0;
      kg_r <= '0;
      flag_r <= '0;
      fwd_exp_r <= '0;
    end else begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (admit_wr[t]) begin
          newest_r[t] <= 1'b1;
          kg_r[t] <= 1'b0;
          flag_r[t] <= !wr_shadow;
          fwd_exp_r[t] <= 1'b0;
        end else if (admit_rd[t]) begin
          newest_r[t] <= 1'b0;
          kg_r[t] <= 1'b0;
          flag_r[t] <= 1'b0;
          fwd_exp_r[t] <= rd_fwd_exp;
        end else begin
          if (i_wr_lk_valid && line_r[t] == i_wr_lk_line) newest_r[t] <= 1'b0;
          if (kg[t]) kg_r[t] <= 1'b1;
          if (i_switch && kid_r[t] == i_shadow_kid) flag_r[t] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (admit_wr[t]) begin
        host_r[t] <= i_wr_lk_host;
        kid_r[t]  <= i_wr_lk_kid;
      end else if (admit_rd[t]) begin
        host_r[t] <= 1'b0;
        kid_r[t] <= i_rd_lk_kid;
        fwd_src_r[t] <= rd_fwd_src;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (admit_wr[t] || admit_rd[t]) begin
        since_r[t] <= '0;
        line_r[t]  <= admit_wr[t] ? i_wr_lk_line : i_rd_lk_line;
        ahead_r[t] <= admit_wr[t] ? ahead_wr : ahead_rd;
        wait_r[t]  <= '0;
        for (int a = 0; a < NUM_TAGS; a++) begin
          older_r[a][t] <= live_r[a] || (admit_rd[t] && admit_wr[a]);
          older_r[t][a] <= admit_wr[t] && admit_rd[a];
        end
      end else begin
        if (since_r[t] != 2'd3) since_r[t] <= since_r[t] + 2'd1;
        if (!granted_r[t] && !grant[t] && !drop[t] && wait_r[t] != '1) begin
          wait_r[t] <= wait_r[t] + WAIT_W'(1);
        end
      end
      if (grant[t] || fail[t]) age_r[t] <= '0;
      else if (age_r[t] != '1) age_r[t] <= age_r[t] + AGE_W'(1);
    end
  end

  assign o_live = live_r;
  assign o_granted = granted_r;
  assign o_failed = failed_r;
  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      o_settled[t] = live_r[t] && since_r[t] >= 2'd2;
      o_due[t] = live_r[t] && granted_r[t] && !failed_r[t] &&
          (32'(age_r[t]) >= COMPLETE_WITHIN - 1);
    end
  end
  assign o_kg = kg_r;

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------

  // Ops on one line that must go first
  function automatic logic blocked(logic [TAG_W-1:0] tag);
    logic hit;
    hit = 1'b0;
    for (int a = 0; a < NUM_TAGS; a++) begin
      if (live_r[a] && older_r[a][tag] && line_r[a] == line_r[tag] && !(is_read(
              tag
          ) && is_read(
              TAG_W'(a)
          ))) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  logic [NUM_GRANTS-1:0] grant_ok;
  logic [ NUM_DROPS-1:0] drop_ok;
  logic [NUM_GRANTS-1:0] order_grant_ok;
  logic [ NUM_DROPS-1:0] order_drop_ok;
  logic [  NUM_TAGS-1:0] held_ok;
  logic [  NUM_TAGS-1:0] bound_ok;
  logic [  NUM_TAGS-1:0] fail_drop_ok;
  logic                  fwd_source_ok;
  logic [  NUM_TAGS-1:0] fwd_taken_ok;

  always_comb begin
    for (int k = 0; k < NUM_GRANTS; k++) begin
      logic [TAG_W-1:0] tag;
      tag = i_grant_tag[k];
      grant_ok[k] = !i_grant_valid[k] || (32'(tag) < NUM_TAGS && live_r[tag] &&
                                          !granted_r[tag] && !failed_old_r[tag]);
      for (int m = k + 1; m < NUM_GRANTS; m++) begin
        if (i_grant_valid[k] && i_grant_valid[m] && i_grant_tag[m] == tag) grant_ok[k] = 1'b0;
      end
      order_grant_ok[k] = !i_grant_valid[k] || 32'(tag) >= NUM_TAGS || !blocked(tag);
    end

    for (int k = 0; k < NUM_DROPS; k++) begin
      logic [TAG_W-1:0] tag;
      tag = i_drop_tag[k];
      drop_ok[k] = !i_drop_valid[k] || (32'(tag) < NUM_TAGS && live_r[tag] && failed_r[tag]);
      for (int m = k + 1; m < NUM_DROPS; m++) begin
        if (i_drop_valid[k] && i_drop_valid[m] && i_drop_tag[m] == tag) drop_ok[k] = 1'b0;
      end
      order_drop_ok[k] = !i_drop_valid[k] || 32'(tag) >= NUM_TAGS || granted_r[tag] ||
          grant[tag] || !blocked(tag);
    end

    // An op the shadow holds is held by the CAM on a busy entry until it leaves
    for (int t = 0; t < NUM_TAGS; t++) begin
      logic [ENTRY_W-1:0] entry;
      entry = i_tag_entry[t];
      held_ok[t] = !o_settled[t] || drop[t] || fwd[t] ||
          ((i_tag_wait[t] || i_tag_live[t]) && i_valid[entry] &&
           (!granted_r[t] || failed_r[t] || i_tag_live[t]) &&
           (!granted_r[t] || failed_r[t] || (is_read(TAG_W'(t)) ? i_reads[entry] != '0 :
          i_writing[entry])));
      bound_ok[t] = !live_r[t] || granted_r[t] || late_r || (wait_r[t] <= bound(ahead_r[t]));
      fail_drop_ok[t] = !live_r[t] || !failed_r[t] || !(granted_r[t] || grant[t]) ||
          (32'(age_r[t]) <= FAIL_DROP);

      // A read that meets the rule leaves at its update stage and nowhere else
      fwd_taken_ok[t] = !live_r[t] || !is_read(TAG_W'(t)) || !fwd_exp_r[t] ||
          (!grant[t] && (since_r[t] != 2'd2 || fwd[t]));
    end

    // A forward names a read that meets the rule, the write the rule names, and no CAM place
    fwd_source_ok = !i_fwd_valid ||
        (is_read(i_fwd_rd_tag) && live_r[i_fwd_rd_tag] && !granted_r[i_fwd_rd_tag] &&
         since_r[i_fwd_rd_tag] == 2'd2 && fwd_exp_r[i_fwd_rd_tag] && fwd_src_r[i_fwd_rd_tag] ==
         i_fwd_wr_tag && !i_tag_wait[i_fwd_rd_tag] && !i_tag_live[i_fwd_rd_tag]);
  end

  // Formal form, one expression each, selected by the proof task
`ifdef FORMAL
`ifdef CHECK_GRANT
  grant_admitted :
  assert property (@(posedge i_clk) !i_rst_n || &grant_ok);
`endif
`ifdef CHECK_DROP
  drop_failed :
  assert property (@(posedge i_clk) !i_rst_n || &drop_ok);
`endif
`ifdef CHECK_ORDER
  line_order :
  assert property (@(posedge i_clk) !i_rst_n || (&order_grant_ok && &order_drop_ok));
`endif
`ifdef CHECK_HELD
  place_held :
  assert property (@(posedge i_clk) !i_rst_n || &held_ok);
`endif
`ifdef CHECK_FWD
  fwd_source :
  assert property (@(posedge i_clk) !i_rst_n || fwd_source_ok);
  fwd_taken :
  assert property (@(posedge i_clk) !i_rst_n || &fwd_taken_ok);
`endif
`ifdef CHECK_BOUND
  wait_bound :
  assert property (@(posedge i_clk) !i_rst_n || (&bound_ok && &fail_drop_ok));
`endif
`else

  // Cycles in which the wait bound was armed, reported so that a run shows whether it checked it
  int bound_cycles = 0;
  int bound_grants = 0;
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !late_r) begin
      bound_cycles <= bound_cycles + 1;
      bound_grants <= bound_grants + $countones(i_grant_valid);
    end
  end
  final
    $display(
        "hazard CAM check: wait bound armed for %0d cycles and %0d grants",
        bound_cycles,
        bound_grants
    );

  // Concurrent twins
  generate
    for (genvar k = 0; k < NUM_GRANTS; k++) begin : g_grant
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_grant_valid[k] |-> 32'(i_grant_tag[k]) < NUM_TAGS && live_r[i_grant_tag[k]] &&
            !granted_r[i_grant_tag[k]] && !failed_old_r[i_grant_tag[k]])
      else $error("grant of tag %0d, which is not waiting", i_grant_tag[k]);
      for (genvar m = k + 1; m < NUM_GRANTS; m++) begin : g_pair
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_grant_valid[k] && i_grant_valid[m] |-> i_grant_tag[k] != i_grant_tag[m])
        else $error("two grants of tag %0d", i_grant_tag[k]);
      end
      assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant_valid[k] |-> !blocked(
          i_grant_tag[k]
      ))
      else $error("tag %0d granted past an older op of its line", i_grant_tag[k]);
    end

    for (genvar k = 0; k < NUM_DROPS; k++) begin : g_drop
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_drop_valid[k] |-> 32'(i_drop_tag[k]) < NUM_TAGS && live_r[i_drop_tag[k]] &&
            failed_r[i_drop_tag[k]])
      else $error("drop of tag %0d, which has not failed", i_drop_tag[k]);
      for (genvar m = k + 1; m < NUM_DROPS; m++) begin : g_pair
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_drop_valid[k] && i_drop_valid[m] |-> i_drop_tag[k] != i_drop_tag[m])
        else $error("two drops of tag %0d", i_drop_tag[k]);
      end
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_drop_valid[k] && !granted_r[i_drop_tag[k]] && !grant[i_drop_tag[k]] |->
            !blocked(
          i_drop_tag[k]
      ))
      else $error("failed tag %0d dropped past an older op of its line", i_drop_tag[k]);
    end

    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fwd_valid |-> is_read(
        i_fwd_rd_tag
    ) && live_r[i_fwd_rd_tag] && !granted_r[i_fwd_rd_tag] && since_r[i_fwd_rd_tag] == 2'd2 &&
        fwd_exp_r[i_fwd_rd_tag])
    else $error("read %0d forwarded against the rule", i_fwd_rd_tag);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fwd_valid |-> fwd_src_r[i_fwd_rd_tag] == i_fwd_wr_tag)
    else
      $error(
          "read %0d forwarded from tag %0d, not from tag %0d",
          i_fwd_rd_tag,
          i_fwd_wr_tag,
          fwd_src_r[i_fwd_rd_tag]
      );
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fwd_valid |-> !i_tag_wait[i_fwd_rd_tag] && !i_tag_live[i_fwd_rd_tag])
    else $error("forwarded read %0d holds a place in the CAM", i_fwd_rd_tag);

    for (genvar t = 0; t < NUM_TAGS; t++) begin : g_tag
      if (t < NUM_READ_TAGS) begin : g_read
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          live_r[t] && fwd_exp_r[t] |-> !grant[t] && (since_r[t] != 2'd2 || fwd[t]))
        else $error("read %0d meets the forward rule and was not forwarded", t);
      end
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_settled[t] && !drop[t] && !fwd[t] |-> (i_tag_wait[t] || i_tag_live[t]) &&
            i_valid[i_tag_entry[t]])
      else $error("tag %0d lost its place in the CAM", t);
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_settled[t] && granted_r[t] && !failed_r[t] |-> i_tag_live[t] &&
            (is_read(
          TAG_W'(t)
      ) ? i_reads[i_tag_entry[t]] != '0 : i_writing[i_tag_entry[t]]))
      else $error("granted tag %0d no longer counted on its entry", t);
      assert property (@(posedge i_clk) disable iff (!i_rst_n || late_r)
        live_r[t] && !granted_r[t] |-> wait_r[t] <= bound(
          ahead_r[t]
      ))
      else $error("tag %0d behind %0d ops waited %0d cycles", t, ahead_r[t], wait_r[t]);
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        live_r[t] && failed_r[t] && (granted_r[t] || grant[t]) |-> 32'(age_r[t]) <= FAIL_DROP)
      else $error("failed granted tag %0d not dropped", t);
    end
  endgenerate
`endif

endmodule
