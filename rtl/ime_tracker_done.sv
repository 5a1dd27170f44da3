// Tracker records, completions to the intakes and the re-key job, log entries, tag frees and closes.
module ime_tracker_done
  import ime_pkg::*;
#(
    parameter int NUM_DROPS = 4,
    parameter int WR_FREES = 3,
    localparam int WT_TAGS = WR_INDEXES,
    localparam int WT_W = $clog2(WT_TAGS),
    localparam int POOL_W = $clog2(WR_TAGS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // ADMISSION
    input logic                i_rd_adm_valid,
    input logic                i_rd_adm_port,
    /* verilator lint_off UNUSEDSIGNAL */
    input rd_line_t            i_rd_adm_line,  // cipher is used by the lanes only
    /* verilator lint_on UNUSEDSIGNAL */
    input rd_tag_t             i_rd_adm_tag,
    input logic                i_rd_live,
    input logic                i_wr_adm_valid,
    input logic                i_wr_adm_port,
    /* verilator lint_off UNUSEDSIGNAL */
    input wr_line_t            i_wr_adm_line,  // cipher and mask flags are used elsewhere
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                i_wr_takes_tag,
    input logic     [WT_W-1:0] i_wr_adm_wt,

    // EVENTS
    input logic                     i_rt_ue_valid,
    input rd_tag_t                  i_rt_tag,
    input logic                     i_wt_ue_valid,
    input logic     [     WT_W-1:0] i_wt_ue_wt,
    input logic                     i_wt_ue_dst,  // the bad k2 word is a re-key line's DST
    input logic     [NUM_DROPS-1:0] i_drop_valid,
    input cam_tag_t [NUM_DROPS-1:0] i_drop_tag,
    input logic                     i_b_valid,
    input logic     [     WT_W-1:0] i_b_wt,
    input logic                     i_b_err,
    input logic                     i_wk1_ue_valid,
    input logic     [     WT_W-1:0] i_wk1_ue_wt,
    input logic                     i_rmw_fail_valid,
    input logic     [     WT_W-1:0] i_rmw_fail_wt,
    input err_cause_e               i_rmw_fail_cause,

    // FORWARDED READS
    input logic    i_fwd_fail_valid,   // bad R-K2 word, completion and log entry owed
    input rd_tag_t i_fwd_fail_tag,
    input logic    i_notice_valid,     // line is in the FDB, OKAY notice next cycle
    input rd_tag_t i_notice_tag,
    input logic    i_fwd_close_valid,  // close next cycle on the third port
    input rd_tag_t i_fwd_close_tag,

    // READ LINE FOR THE AR STAGE
    input  rd_tag_t   i_line_tag,
    output line_idx_t o_line,

    // COMPLETIONS TO THE INTAKES
    output logic    [RD_TAGS-1:0] o_rd_owed,
    output logic                  o_rd_done_valid,
    output rd_tag_t               o_rd_done_tag,
    output logic                  o_rd_done_err,
    output logic    [NUM_PORTS-1:0] o_rd_fwd,
    output logic    [        1:0] o_wr_done_valid,
    output logic    [        1:0] o_wr_done_port,
    output bslot_t  [        1:0] o_wr_done_bslot,
    output logic    [        1:0] o_wr_done_err,

    // RE-KEY LINE ENDS
    output logic                  o_job_done_valid,
    output logic                  o_job_fail_valid,
    output rmw_tag_t              o_job_tag,

    // TAG FREES
    output logic     [ WR_FREES-1:0]      o_wr_free_valid,
    output logic     [ WR_FREES-1:0][POOL_W-1:0] o_wr_free_tag,
    output logic     [ WR_FREES-1:0]      o_rmw_free_valid,
    output rmw_tag_t [ WR_FREES-1:0]      o_rmw_free_tag,
    output logic     [  WT_TAGS-1:0]      o_wt_freed,
    output logic     [NUM_PORTS-1:0][1:0] o_wr_rel_cnt,
    output logic     [NUM_PORTS-1:0][1:0] o_rmw_rel_cnt,
    output logic     [          1:0]      o_job_rel_cnt,

    // CLOSES OF FAILED AND FORWARDED OPS
    output logic [2:0] o_close_valid,
    output logic [2:0] o_close_epoch,

    // ERROR LOG (0 read, 1 write)
    output logic       [1:0] o_err_valid,
    output err_entry_t [1:0] o_err
);

  localparam int CLOSE_CNT_W = CAM_TAG_W + 1;

  function automatic addr_t line_addr(line_idx_t line);
    return {line, LINE_OFS_W'(0)};
  endfunction

  function automatic logic [WT_W-1:0] drop_wt(cam_tag_t tag);
    return WT_W'(tag - cam_tag_t'(CAM_WR_BASE));
  endfunction

  function automatic logic cam_is_read(cam_tag_t tag);
    return tag < cam_tag_t'(CAM_WR_BASE);
  endfunction

  // READ RECORDS
  line_idx_t                            rd_line_r                       [ RD_TAGS];
  kid_t                                 rd_kid_r                        [ RD_TAGS];
  err_cause_e                           rd_cause_r                      [ RD_TAGS];
  logic          [    RD_TAGS-1:0]      rd_port_r;
  logic          [    RD_TAGS-1:0]      rd_epoch_r;
  logic          [    RD_TAGS-1:0]      rd_done_r;  // completion owed to the intake

  // WRITE RECORDS
  line_idx_t                            wt_line_r                       [ WT_TAGS];
  kid_t                                 wt_kid_r                        [ WT_TAGS];
  bslot_t                               wt_bslot_r                      [ WT_TAGS];
  err_cause_e                           wt_cause_r                      [ WT_TAGS];
  logic          [    WT_TAGS-1:0]      wt_port_r;
  logic          [    WT_TAGS-1:0]      wt_epoch_r;
  logic          [    WT_TAGS-1:0]      wt_counted_r;
  logic          [    WT_TAGS-1:0]      wt_done_r;  // completion owed to the intake or the job
  logic          [    WT_TAGS-1:0]      wt_log_r;  // error log entry owed
  logic          [    WT_TAGS-1:0]      wt_job_r;  // re-key line, ends go to the job
  kid_t          [   RMW_TAGS-1:0]      rmw_dst_kid_r;  // DST of a re-key line
  logic          [   RMW_TAGS-1:0]      rmw_log_dst_r;  // its log entry names DST
  logic                                 log_dst;
  kid_t                                 log_dst_kid;

  // READ COMPLETIONS
  logic                                 rd_pick_valid;
  logic          [    RD_TAGS-1:0]      rd_pick_onehot;
  rd_tag_t                              rd_pick;
  logic                                 rd_pick_take;
  logic                                 rd_done_valid_r;
  rd_tag_t                              rd_done_tag_r;
  logic                                 rd_done_err_r;
  logic          [  NUM_PORTS-1:0]      rd_fwd_r;
  logic                                 rd_err_valid_r;
  err_entry_t                           rd_err_r;

  // WRITE COMPLETIONS
  logic                                 wr_no_tag;
  logic          [    WT_TAGS-1:0]      host_done;
  logic                                 done0_valid;
  logic                                 done0_job;
  logic          [    WT_TAGS-1:0]      done0_onehot;
  logic          [       WT_W-1:0]      done0_wt;
  logic          [    WT_TAGS-1:0]      top_onehot;  // highest owed tag
  logic          [    WT_TAGS-1:0]      next_onehot;  // second highest owed tag
  logic          [    WT_TAGS-1:0]      top_sel;
  logic          [    WT_TAGS-1:0]      next_sel;
  logic                                 top_found;
  logic                                 next_found;
  logic          [       WT_W-1:0]      top_wt;
  logic          [       WT_W-1:0]      next_wt;
  logic                                 top_port;
  logic                                 next_port;
  bslot_t                               top_bslot;
  bslot_t                               next_bslot;
  logic                                 top_err;
  logic                                 next_err;
  logic                                 done0_top;  // slot 0 picked the highest owed tag
  logic                                 done1_found;
  logic          [    WT_TAGS-1:0]      done1_onehot;
  logic          [       WT_W-1:0]      done1_wt;
  logic                                 done1_valid;
  logic                                 log_valid;
  logic          [    WT_TAGS-1:0]      log_onehot;
  logic          [       WT_W-1:0]      log_wt;
  logic                                 log_take;
  logic                                 adm_log;
  logic          [   WR_FREES-1:0]      frees;
  logic          [       WT_W-1:0]      free_wt                         [WR_FREES];
  logic          [   WR_FREES-1:0]      frees_r;
  logic          [       WT_W-1:0]      free_wt_r                       [WR_FREES];
  logic          [   WR_FREES-1:0]      hold_valid_r                    [WR_TAG_HOLD];
  logic          [     POOL_W-1:0]      hold_tag_r                      [WR_TAG_HOLD][WR_FREES];
  logic          [   WR_FREES-1:0]      hold_port_r                     [WR_TAG_HOLD];
  logic          [            1:0]      wr_done_valid_r;
  logic          [            1:0]      wr_done_port_r;
  bslot_t        [            1:0]      wr_done_bslot_r;
  logic          [            1:0]      wr_done_err_r;
  logic                                 wr_err_valid_r;
  err_entry_t                           wr_err_r;
  logic          [  NUM_PORTS-1:0][1:0] wr_rel;
  logic          [  NUM_PORTS-1:0][1:0] rmw_rel;
  logic          [            1:0]      job_rel;
  logic                                 job_done_valid_r;
  logic                                 job_fail_valid_r;
  rmw_tag_t                             job_tag_r;

  // CLOSES
  logic          [CLOSE_CNT_W-1:0]      close_cnt_r                     [       2];
  logic          [CLOSE_CNT_W-1:0]      close_add                       [       2];
  logic          [CLOSE_CNT_W-1:0]      close_sub                       [       2];
  logic          [            1:0]      close_valid_nxt;
  logic          [            1:0]      close_epoch_nxt;
  logic          [            1:0]      close_valid_r;
  logic          [            1:0]      close_epoch_r;
  logic                                 fwd_close_valid_r;
  logic                                 fwd_close_epoch_r;

  assign wr_no_tag = i_wr_adm_valid && !i_wr_takes_tag;

  // ---------------------------------------------------------------------------
  // READ RECORDS
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (i_rd_adm_valid) begin
      rd_line_r[i_rd_adm_tag]  <= i_rd_adm_line.line;
      rd_kid_r[i_rd_adm_tag]   <= i_rd_adm_line.kid;
      rd_port_r[i_rd_adm_tag]  <= i_rd_adm_port;
      rd_epoch_r[i_rd_adm_tag] <= i_rd_adm_line.epoch;
      rd_cause_r[i_rd_adm_tag] <= i_rd_adm_line.err;
    end
    for (int i = 0; i < NUM_DROPS; i++) begin
      if (i_drop_valid[i] && cam_is_read(i_drop_tag[i])) begin
        rd_cause_r[i_drop_tag[i][RD_TAG_W-1:0]] <= ERR_KEY_UE;
      end
    end
    if (i_fwd_fail_valid) rd_cause_r[i_fwd_fail_tag] <= ERR_KEY_UE;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_done_r <= '0;
    end else begin
      rd_done_r <= rd_done_r & ~(rd_pick_take ? rd_pick_onehot : '0);
      if (i_rd_adm_valid) rd_done_r[i_rd_adm_tag] <= !i_rd_live;
      for (int i = 0; i < NUM_DROPS; i++) begin
        if (i_drop_valid[i] && cam_is_read(i_drop_tag[i])) begin
          rd_done_r[i_drop_tag[i][RD_TAG_W-1:0]] <= 1'b1;
        end
      end
      if (i_fwd_fail_valid) rd_done_r[i_fwd_fail_tag] <= 1'b1;
    end
  end

  assign o_line    = rd_line_r[i_line_tag];
  assign o_rd_owed = rd_done_r;

  // ---------------------------------------------------------------------------
  // WRITE RECORDS
  // ---------------------------------------------------------------------------

  // A re-key line is logged on port 0, with SRC unless the word or transfer that failed is DST's
  always_ff @(posedge i_clk) begin
    if (i_wr_takes_tag) begin
      wt_line_r[i_wr_adm_wt]    <= i_wr_adm_line.line;
      wt_kid_r[i_wr_adm_wt]     <= i_wr_adm_line.job ? i_wr_adm_line.src_kid : i_wr_adm_line.kid;
      wt_bslot_r[i_wr_adm_wt]   <= i_wr_adm_line.bslot;
      wt_port_r[i_wr_adm_wt]    <= i_wr_adm_port && !i_wr_adm_line.job;
      wt_epoch_r[i_wr_adm_wt]   <= i_wr_adm_line.epoch;
      wt_counted_r[i_wr_adm_wt] <= i_wr_adm_line.counted;
      wt_cause_r[i_wr_adm_wt]   <= ERR_NONE;
    end
    for (int i = 0; i < NUM_DROPS; i++) begin
      if (i_drop_valid[i] && !cam_is_read(i_drop_tag[i])) begin
        wt_cause_r[drop_wt(i_drop_tag[i])] <= ERR_KEY_UE;
      end
    end
    if (i_b_valid) wt_cause_r[i_b_wt] <= i_b_err ? ERR_DS_WR : ERR_NONE;
    if (i_wk1_ue_valid) wt_cause_r[i_wk1_ue_wt] <= ERR_KEY_UE;
    if (i_rmw_fail_valid) wt_cause_r[i_rmw_fail_wt] <= i_rmw_fail_cause;
  end

  // Fetch failures keep SRC. A bad DST k2 word, a bad k1 or W-MAC word and a DS_WR name DST.
  always_ff @(posedge i_clk) begin
    if (i_wr_takes_tag && (i_wr_adm_wt >= WT_W'(WR_TAGS))) begin
      rmw_dst_kid_r[rmw_tag_t'(i_wr_adm_wt - WT_W'(WR_TAGS))] <= i_wr_adm_line.kid;
      rmw_log_dst_r[rmw_tag_t'(i_wr_adm_wt - WT_W'(WR_TAGS))] <= 1'b0;
    end
    if (i_wt_ue_valid && i_wt_ue_dst) begin
      rmw_log_dst_r[rmw_tag_t'(i_wt_ue_wt - WT_W'(WR_TAGS))] <= 1'b1;
    end
    if (i_wk1_ue_valid && (i_wk1_ue_wt >= WT_W'(WR_TAGS))) begin
      rmw_log_dst_r[rmw_tag_t'(i_wk1_ue_wt - WT_W'(WR_TAGS))] <= 1'b1;
    end
    if (i_b_valid && i_b_err && (i_b_wt >= WT_W'(WR_TAGS))) begin
      rmw_log_dst_r[rmw_tag_t'(i_b_wt - WT_W'(WR_TAGS))] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wt_done_r <= '0;
      wt_log_r  <= '0;
      wt_job_r  <= '0;
    end else begin
      if (i_wr_takes_tag) wt_job_r[i_wr_adm_wt] <= i_wr_adm_line.job;

      wt_done_r <= wt_done_r & ~(done0_valid ? done0_onehot : '0) &
          ~(done1_valid ? done1_onehot : '0);
      wt_log_r <= wt_log_r & ~(log_take ? log_onehot : '0);

      if (i_wr_takes_tag) begin
        wt_done_r[i_wr_adm_wt] <= 1'b0;
        wt_log_r[i_wr_adm_wt]  <= 1'b0;
      end
      for (int i = 0; i < NUM_DROPS; i++) begin
        if (i_drop_valid[i] && !cam_is_read(i_drop_tag[i])) begin
          wt_done_r[drop_wt(i_drop_tag[i])] <= 1'b1;
          wt_log_r[drop_wt(i_drop_tag[i])]  <= 1'b1;
        end
      end
      if (i_b_valid) begin
        wt_done_r[i_b_wt] <= 1'b1;
        wt_log_r[i_b_wt]  <= i_b_err;
      end
      if (i_wk1_ue_valid) begin
        wt_done_r[i_wk1_ue_wt] <= 1'b1;
        wt_log_r[i_wk1_ue_wt]  <= 1'b1;
      end
      if (i_rmw_fail_valid) begin
        wt_done_r[i_rmw_fail_wt] <= 1'b1;
        wt_log_r[i_rmw_fail_wt]  <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // READ COMPLETIONS
  // ---------------------------------------------------------------------------

  // Every read picked here failed, so each of its completions carries a log entry. The notice of
  // a forwarded line shares the port and goes first, because it is on the read latency path, and
  // the failure then waits a cycle.
  ime_rr_pick #(
      .N(RD_TAGS)
  ) u_rd_pick (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req(rd_done_r),
      .i_take(rd_pick_take),
      .o_valid(rd_pick_valid),
      .o_onehot(rd_pick_onehot),
      .o_idx(rd_pick)
  );

  assign rd_pick_take = rd_pick_valid && !i_notice_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_done_valid_r <= 1'b0;
      rd_err_valid_r  <= 1'b0;
      rd_fwd_r        <= '0;
    end else begin
      rd_done_valid_r <= rd_pick_valid || i_notice_valid;
      rd_err_valid_r  <= rd_pick_take;
      rd_fwd_r        <= '0;
      if (i_notice_valid) rd_fwd_r[rd_port_r[i_notice_tag]] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_done_tag_r  <= i_notice_valid ? i_notice_tag : rd_pick;
    rd_done_err_r  <= !i_notice_valid;
    rd_err_r.addr  <= line_addr(rd_line_r[rd_pick]);
    rd_err_r.kid   <= rd_kid_r[rd_pick];
    rd_err_r.port  <= rd_port_r[rd_pick];
    rd_err_r.write <= 1'b0;
    rd_err_r.rekey <= 1'b0;
    rd_err_r.cause <= rd_cause_r[rd_pick];
  end

  assign o_rd_done_valid = rd_done_valid_r;
  assign o_rd_done_tag   = rd_done_tag_r;
  assign o_rd_done_err   = rd_done_err_r;
  assign o_rd_fwd        = rd_fwd_r;

  // ---------------------------------------------------------------------------
  // WRITE COMPLETIONS
  // ---------------------------------------------------------------------------

  // A line that takes no tag completes in the cycle after admission on slot 1 and, when it failed,
  // on the log port. Tag completions use slot 0 and a free slot 1, and their log entries use a
  // free log port. A tag returns to its pool once both its completion and its log entry are out.
  ime_rr_pick #(
      .N(WT_TAGS)
  ) u_done0_pick (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req(wt_done_r),
      .i_take(1'b1),
      .o_valid(done0_valid),
      .o_onehot(done0_onehot),
      .o_idx(done0_wt)
  );

  // Slot 1 takes the highest owed tag of a host line that slot 0 left. The two highest owed tags
  // and their records are found from wt_done_r in parallel with the round-robin pick, which then
  // only chooses between them. This keeps a second prefix chain and the record mux off the end of
  // the round-robin pick. Re-key lines end on slot 0 only, so the job sees one end per cycle.
  assign host_done = wt_done_r & ~wt_job_r;
  assign done0_job = |(done0_onehot & wt_job_r);

  // Highest two owed tags
  always_comb begin
    logic [WT_TAGS-1:0] seen_one;  // at least one owed tag at or above
    logic [WT_TAGS-1:0] seen_two;  // at least two owed tags at or above
    seen_one = host_done;
    seen_two = '0;
    for (int s = 1; s < WT_TAGS; s = s * 2) begin
      seen_two = seen_two | (seen_two >> s) | (seen_one & (seen_one >> s));
      seen_one = seen_one | (seen_one >> s);
    end
    top_onehot  = host_done & ~(seen_one >> 1);
    next_onehot = host_done & (seen_one >> 1) & ~(seen_two >> 1);
    top_found   = seen_one[0];
    next_found  = seen_two[0];
  end

  always_comb begin
    top_wt  = '0;
    next_wt = '0;
    for (int i = 0; i < WT_TAGS; i++) begin
      if (top_onehot[i]) top_wt = top_wt | WT_W'(i);
      if (next_onehot[i]) next_wt = next_wt | WT_W'(i);
    end
  end

  // Records of both
  // An empty pick reads record 0, as an index mux would, so slot 1 shows the same idle values.
  always_comb begin
    top_sel     = top_onehot;
    next_sel    = next_onehot;
    top_sel[0]  = top_onehot[0] || !top_found;
    next_sel[0] = next_onehot[0] || !next_found;
  end

  always_comb begin
    top_port   = 1'b0;
    top_bslot  = '0;
    top_err    = 1'b0;
    next_port  = 1'b0;
    next_bslot = '0;
    next_err   = 1'b0;
    for (int i = 0; i < WT_TAGS; i++) begin
      top_port   = top_port | (top_sel[i] & wt_port_r[i]);
      top_bslot  = top_bslot | ({BSLOT_W{top_sel[i]}} & wt_bslot_r[i]);
      top_err    = top_err | (top_sel[i] & (wt_cause_r[i] != ERR_NONE));
      next_port  = next_port | (next_sel[i] & wt_port_r[i]);
      next_bslot = next_bslot | ({BSLOT_W{next_sel[i]}} & wt_bslot_r[i]);
      next_err   = next_err | (next_sel[i] & (wt_cause_r[i] != ERR_NONE));
    end
  end

  // Slot 1 pick
  assign done0_top    = |(done0_onehot & top_onehot);
  assign done1_found  = done0_top ? next_found : top_found;
  assign done1_onehot = done0_top ? next_onehot : top_onehot;
  assign done1_wt     = done0_top ? next_wt : top_wt;

  assign done1_valid = done1_found && !wr_no_tag;
  assign adm_log = wr_no_tag && (i_wr_adm_line.err != ERR_NONE);
  assign log_take = log_valid && !adm_log;

  ime_rr_pick #(
      .N(WT_TAGS)
  ) u_log_pick (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req(wt_log_r),
      .i_take(log_take),
      .o_valid(log_valid),
      .o_onehot(log_onehot),
      .o_idx(log_wt)
  );

  // Tags freed this cycle
  always_comb begin
    frees[0] = done0_valid && (!(|(wt_log_r & done0_onehot)) ||
        (log_take && |(log_onehot & done0_onehot)));
    free_wt[0] = done0_wt;
    frees[1] = done1_valid && (!(|(wt_log_r & done1_onehot)) ||
        (log_take && |(log_onehot & done1_onehot)));
    free_wt[1] = done1_wt;
    frees[2] = log_take && !(|(wt_done_r & log_onehot));
    free_wt[2] = log_wt;
  end

  // The frees are registered ahead of their decode, the pool refill and the release counts, which
  // keeps those off the completion pick's path. The release counts are not registered again, so
  // the pool and the regulator both see a free in the cycle after the pick.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frees_r <= '0;
    end else begin
      frees_r <= frees;
    end
  end

  always_ff @(posedge i_clk) begin
    free_wt_r <= free_wt;
  end

  // WRITE TAG HOLD
  // A read looked up while the CAM takes a write's B can still be forwarded from that write, and
  // WDB-F is read at the write's tag a few cycles later. A write tag therefore waits WR_TAG_HOLD
  // cycles before its pool and the regulator see it, so that no admission rewrites WDB-F under
  // that read. RMW tags are never forwarded from and go back at once.
  if (WR_TAG_HOLD < 1) begin : g_hold_check
    $error("WR_TAG_HOLD must be at least 1");
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int d = 0; d < WR_TAG_HOLD; d++) hold_valid_r[d] <= '0;
    end else begin
      for (int k = 0; k < WR_FREES; k++) begin
        hold_valid_r[0][k] <= frees_r[k] && (free_wt_r[k] < WT_W'(WR_TAGS));
      end
      for (int d = 1; d < WR_TAG_HOLD; d++) hold_valid_r[d] <= hold_valid_r[d-1];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < WR_FREES; k++) begin
      hold_tag_r[0][k]  <= POOL_W'(free_wt_r[k]);
      hold_port_r[0][k] <= wt_port_r[free_wt_r[k]];
    end
    for (int d = 1; d < WR_TAG_HOLD; d++) begin
      hold_tag_r[d]  <= hold_tag_r[d-1];
      hold_port_r[d] <= hold_port_r[d-1];
    end
  end

  // Free decode and release counts
  always_comb begin
    o_wt_freed = '0;
    wr_rel = '0;
    rmw_rel = '0;
    job_rel = '0;
    for (int k = 0; k < WR_FREES; k++) begin
      logic is_rmw;
      logic port;
      logic [POOL_W-1:0] wr_tag;
      is_rmw = free_wt_r[k] >= WT_W'(WR_TAGS);
      port = wt_port_r[free_wt_r[k]];
      wr_tag = hold_tag_r[WR_TAG_HOLD-1][k];
      o_wr_free_valid[k] = hold_valid_r[WR_TAG_HOLD-1][k];
      o_wr_free_tag[k] = wr_tag;
      o_rmw_free_valid[k] = frees_r[k] && is_rmw;
      o_rmw_free_tag[k] = rmw_tag_t'(free_wt_r[k] - WT_W'(WR_TAGS));
      if (frees_r[k] && is_rmw) begin
        o_wt_freed[free_wt_r[k]] = 1'b1;
        if (wt_job_r[free_wt_r[k]]) job_rel = job_rel + 2'd1;
        else rmw_rel[port] = rmw_rel[port] + 2'd1;
      end
      if (hold_valid_r[WR_TAG_HOLD-1][k]) begin
        o_wt_freed[WT_W'(wr_tag)] = 1'b1;
        wr_rel[hold_port_r[WR_TAG_HOLD-1][k]] = wr_rel[hold_port_r[WR_TAG_HOLD-1][k]] + 2'd1;
      end
    end
  end

  assign log_dst = wt_job_r[log_wt] && rmw_log_dst_r[rmw_tag_t'(log_wt - WT_W'(WR_TAGS))];
  assign log_dst_kid = rmw_dst_kid_r[rmw_tag_t'(log_wt - WT_W'(WR_TAGS))];

  // A re-key line is done only on an OKAY B. Any other end, DS_WR included, makes it a hole.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_done_valid_r  <= '0;
      wr_err_valid_r   <= 1'b0;
      job_done_valid_r <= 1'b0;
      job_fail_valid_r <= 1'b0;
    end else begin
      wr_done_valid_r  <= {done1_valid || wr_no_tag, done0_valid && !done0_job};
      wr_err_valid_r   <= adm_log || log_valid;
      job_done_valid_r <= done0_valid && done0_job && (wt_cause_r[done0_wt] == ERR_NONE);
      job_fail_valid_r <= done0_valid && done0_job && (wt_cause_r[done0_wt] != ERR_NONE);
    end
  end

  always_ff @(posedge i_clk) begin
    job_tag_r      <= rmw_tag_t'(done0_wt - WT_W'(WR_TAGS));
  end

  always_ff @(posedge i_clk) begin
    wr_done_port_r[0]  <= wt_port_r[done0_wt];
    wr_done_bslot_r[0] <= wt_bslot_r[done0_wt];
    wr_done_err_r[0]   <= (wt_cause_r[done0_wt] != ERR_NONE);
    if (wr_no_tag) begin
      wr_done_port_r[1]  <= i_wr_adm_port;
      wr_done_bslot_r[1] <= i_wr_adm_line.bslot;
      wr_done_err_r[1]   <= (i_wr_adm_line.err != ERR_NONE);
    end else if (done0_top) begin
      wr_done_port_r[1]  <= next_port;
      wr_done_bslot_r[1] <= next_bslot;
      wr_done_err_r[1]   <= next_err;
    end else begin
      wr_done_port_r[1]  <= top_port;
      wr_done_bslot_r[1] <= top_bslot;
      wr_done_err_r[1]   <= top_err;
    end

    if (adm_log) begin
      wr_err_r.addr  <= line_addr(i_wr_adm_line.line);
      wr_err_r.kid   <= i_wr_adm_line.kid;
      wr_err_r.port  <= i_wr_adm_port;
      wr_err_r.rekey <= 1'b0;
      wr_err_r.cause <= i_wr_adm_line.err;
    end else begin
      wr_err_r.addr  <= line_addr(wt_line_r[log_wt]);
      wr_err_r.kid   <= log_dst ? log_dst_kid : wt_kid_r[log_wt];
      wr_err_r.port  <= wt_port_r[log_wt];
      wr_err_r.rekey <= wt_job_r[log_wt];
      wr_err_r.cause <= wt_cause_r[log_wt];
    end
    wr_err_r.write <= 1'b1;
  end

  assign o_wr_done_valid = wr_done_valid_r;
  assign o_wr_done_port  = wr_done_port_r;
  assign o_wr_done_bslot = wr_done_bslot_r;
  assign o_wr_done_err   = wr_done_err_r;
  assign o_wr_rel_cnt    = wr_rel;
  assign o_rmw_rel_cnt   = rmw_rel;
  assign o_job_rel_cnt   = job_rel;

  assign o_job_done_valid = job_done_valid_r;
  assign o_job_fail_valid = job_fail_valid_r;
  assign o_job_tag        = job_tag_r;

  assign o_err_valid     = {wr_err_valid_r, rd_err_valid_r};
  assign o_err           = {wr_err_r, rd_err_r};

  // ---------------------------------------------------------------------------
  // CLOSES
  // ---------------------------------------------------------------------------

  // A counted op that fails before its last key read closes its epoch count here. Up to four
  // closes can arise in one cycle, so they are counted per epoch and sent two per cycle.
  always_comb begin
    close_add[0] = '0;
    close_add[1] = '0;
    if (i_rt_ue_valid) begin
      close_add[rd_epoch_r[i_rt_tag]] = close_add[rd_epoch_r[i_rt_tag]] + CLOSE_CNT_W'(1);
    end
    if (i_wt_ue_valid && wt_counted_r[i_wt_ue_wt]) begin
      close_add[wt_epoch_r[i_wt_ue_wt]] = close_add[wt_epoch_r[i_wt_ue_wt]] + CLOSE_CNT_W'(1);
    end
    if (i_rmw_fail_valid && wt_counted_r[i_rmw_fail_wt]) begin
      close_add[wt_epoch_r[i_rmw_fail_wt]] = close_add[wt_epoch_r[i_rmw_fail_wt]] +
          CLOSE_CNT_W'(1);
    end
    if (wr_no_tag && i_wr_adm_line.counted) begin
      close_add[i_wr_adm_line.epoch] = close_add[i_wr_adm_line.epoch] + CLOSE_CNT_W'(1);
    end

    close_valid_nxt = '0;
    close_epoch_nxt = '0;
    close_sub[0] = '0;
    close_sub[1] = '0;
    if (close_cnt_r[0] >= CLOSE_CNT_W'(2)) begin
      close_valid_nxt = 2'b11;
      close_sub[0] = CLOSE_CNT_W'(2);
    end else if (close_cnt_r[0] == CLOSE_CNT_W'(1)) begin
      close_valid_nxt[0] = 1'b1;
      close_sub[0] = CLOSE_CNT_W'(1);
      if (close_cnt_r[1] != '0) begin
        close_valid_nxt[1] = 1'b1;
        close_epoch_nxt[1] = 1'b1;
        close_sub[1] = CLOSE_CNT_W'(1);
      end
    end else if (close_cnt_r[1] != '0) begin
      close_valid_nxt[0] = 1'b1;
      close_epoch_nxt[0] = 1'b1;
      close_sub[1] = CLOSE_CNT_W'(1);
      if (close_cnt_r[1] >= CLOSE_CNT_W'(2)) begin
        close_valid_nxt[1] = 1'b1;
        close_epoch_nxt[1] = 1'b1;
        close_sub[1] = CLOSE_CNT_W'(2);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      close_cnt_r[0] <= '0;
      close_cnt_r[1] <= '0;
      close_valid_r  <= '0;
      close_epoch_r  <= '0;
      fwd_close_valid_r <= 1'b0;
      fwd_close_epoch_r <= 1'b0;
    end else begin
      close_cnt_r[0] <= close_cnt_r[0] + close_add[0] - close_sub[0];
      close_cnt_r[1] <= close_cnt_r[1] + close_add[1] - close_sub[1];
      close_valid_r  <= close_valid_nxt;
      close_epoch_r  <= close_epoch_nxt;
      fwd_close_valid_r <= i_fwd_close_valid;
      fwd_close_epoch_r <= i_fwd_close_valid && rd_epoch_r[i_fwd_close_tag];
    end
  end

  // A forwarded read with a good k2 word closes on a port of its own, so its close never waits
  assign o_close_valid = {fwd_close_valid_r, close_valid_r};
  assign o_close_epoch = {fwd_close_epoch_r, close_epoch_r};

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    close_cnt_r[0] < CLOSE_CNT_W'(CAM_TAGS) && close_cnt_r[1] < CLOSE_CNT_W'(CAM_TAGS))
  else $error("close count overflow");

  // One ending per write-side op
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $countones({i_b_valid, i_wk1_ue_valid, i_rmw_fail_valid}) <= 1 || (
      (!i_b_valid || !i_wk1_ue_valid || i_b_wt != i_wk1_ue_wt) &&
      (!i_b_valid || !i_rmw_fail_valid || i_b_wt != i_rmw_fail_wt) &&
      (!i_wk1_ue_valid || !i_rmw_fail_valid || i_wk1_ue_wt != i_rmw_fail_wt)))
  else $error("two endings for one write-side op in a cycle");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rmw_fail_valid |-> i_rmw_fail_wt >= WT_W'(WR_TAGS) && !wt_done_r[i_rmw_fail_wt])
  else $error("RMW failure for a write tag or a completed op");

  // Re-key lines hold RMW tags, and their ends never reach an intake
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wt_job_r[WR_TAGS-1:0] == '0)
  else $error("re-key line on a write tag");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done1_valid |-> !(|(done1_onehot & wt_job_r)))
  else $error("re-key line completed on slot 1");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_adm_valid && i_wr_adm_line.job |-> i_wr_takes_tag && !i_wr_adm_port)
  else $error("re-key line admitted without a tag or on port 1");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_job_done_valid && o_job_fail_valid))
  else $error("two re-key line ends in a cycle");
`endif

endmodule
