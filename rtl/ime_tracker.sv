// Tag pools, per-tag state and issue control around the line-hazard CAM.
module ime_tracker
  import ime_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // ADMISSION
    input  logic     i_rd_adm_valid,
    input  logic     i_rd_adm_port,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_line_t i_rd_adm_line,   // cipher is used by the lanes only
    /* verilator lint_on UNUSEDSIGNAL */
    output rd_tag_t  o_rd_adm_tag,    // tag the line takes this cycle
    input  logic     i_wr_adm_valid,
    input  logic     i_wr_adm_port,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wr_line_t i_wr_adm_line,   // cipher is used by the lanes only
    /* verilator lint_on UNUSEDSIGNAL */
    output wr_tag_t  o_wr_adm_tag,    // write tag, or RMW tag when the line is an RMW

    // TWEAK EVENTS
    input  logic                  i_rt_start,
    input  rd_tag_t               i_rt_start_tag,
    input  logic                  i_rt_valid,
    input  rd_tag_t               i_rt_tag,
    input  logic                  i_rt_ue,
    input  logic                  i_wt_valid,
    input  wr_tag_t               i_wt_tag,
    input  logic                  i_wt_ue,
    output logic    [RD_TAGS-1:0] o_rd_tweak_done,

    // WRITE LANE ENTRY
    output logic    [1:0] o_go_valid,
    output wr_tag_t [1:0] o_go_tag,
    input  logic          i_wk1_ue_valid,
    input  wr_tag_t       i_wk1_ue_tag,

    // DOWNSTREAM
    output logic   o_ar_valid,
    output ds_id_t o_ar_id,
    output addr_t  o_ar_addr,
    input  logic   i_ar_ready,
    input  logic   i_r_valid,   // controller R beat, CAM completion of a read
    input  ds_id_t i_r_id,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic   i_r_err,     // read errors are completed and logged by the read lanes
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic   i_b_valid,
    input  ds_id_t i_b_id,
    input  logic   i_b_err,

    // COMPLETIONS TO THE INTAKES
    output logic          o_rd_done_valid,
    output rd_tag_t       o_rd_done_tag,
    output logic          o_rd_done_err,
    output logic    [1:0] o_wr_done_valid,
    output logic    [1:0] o_wr_done_port,
    output bslot_t  [1:0] o_wr_done_bslot,
    output logic    [1:0] o_wr_done_err,

    // TAG RELEASES
    input  logic    [NUM_PORTS-1:0]      i_rd_free_valid,
    input  rd_tag_t [NUM_PORTS-1:0]      i_rd_free_tag,
    output logic    [NUM_PORTS-1:0][1:0] o_wr_rel_cnt,
    output logic    [NUM_PORTS-1:0][1:0] o_rmw_rel_cnt,

    // CLOSES OF FAILED OPS
    output logic [1:0] o_close_valid,
    output logic [1:0] o_close_epoch,

    // ERROR LOG (0 read, 1 write)
    output logic       [1:0] o_err_valid,
    output err_entry_t [1:0] o_err
);

  // Write-side state is indexed by write tag, then RMW tag, which is also its CAM tag minus
  // CAM_WR_BASE.
  localparam int WT_TAGS = WR_TAGS + RMW_TAGS;
  localparam int WT_W = $clog2(WT_TAGS);
  localparam int NUM_GRANTS = 4;
  localparam int NUM_DROPS = 4;
  localparam int WR_FREES = 3;
  localparam int CLOSE_CNT_W = CAM_TAG_W + 1;

  typedef struct packed {
    ds_kind_e kind;
    ds_tag_t  tag;
  } ds_id_fields_t;

  function automatic addr_t line_addr(line_idx_t line);
    return {line, LINE_OFS_W'(0)};
  endfunction

  function automatic cam_tag_t wt_cam_tag(logic [WT_W-1:0] index);
    return cam_tag_t'(CAM_WR_BASE) + cam_tag_t'(index);
  endfunction

  // TAG POOLS
  logic                                 rd_head_valid;
  rd_tag_t                              rd_head;
  logic                                 wr_head_valid;
  wr_tag_t                              wr_head;
  logic                                 rmw_head_valid;
  rmw_tag_t                             rmw_head;
  logic          [   WR_FREES-1:0]      wr_free_valid;
  wr_tag_t       [   WR_FREES-1:0]      wr_free_tag;
  logic          [   WR_FREES-1:0]      rmw_free_valid;
  rmw_tag_t      [   WR_FREES-1:0]      rmw_free_tag;

  // ADMISSION
  logic                                 rd_live;
  logic                                 wr_takes_tag;
  logic                                 wr_live;
  logic                                 rmw_live;
  logic                                 wr_no_tag;
  logic          [       WT_W-1:0]      adm_wt;

  // READ TAG STATE
  line_idx_t                            rd_line_r                                    [ RD_TAGS];
  kid_t                                 rd_kid_r                                     [ RD_TAGS];
  err_cause_e                           rd_cause_r                                   [ RD_TAGS];
  logic          [    RD_TAGS-1:0]      rd_port_r;
  logic          [    RD_TAGS-1:0]      rd_epoch_r;
  logic          [    RD_TAGS-1:0]      rd_busy_r;
  logic          [    RD_TAGS-1:0]      rd_started_r;
  logic          [    RD_TAGS-1:0]      rd_tweak_r;
  logic          [    RD_TAGS-1:0]      rd_failed_r;
  logic          [    RD_TAGS-1:0]      rd_granted_r;
  logic          [    RD_TAGS-1:0]      rd_sent_r;
  logic          [    RD_TAGS-1:0]      rd_in_cam_r;
  logic          [    RD_TAGS-1:0]      rd_done_r;  // completion owed to the intake

  // WRITE TAG STATE
  line_idx_t                            wt_line_r                                    [ WT_TAGS];
  kid_t                                 wt_kid_r                                     [ WT_TAGS];
  bslot_t                               wt_bslot_r                                   [ WT_TAGS];
  err_cause_e                           wt_cause_r                                   [ WT_TAGS];
  logic          [    WT_TAGS-1:0]      wt_port_r;
  logic          [    WT_TAGS-1:0]      wt_epoch_r;
  logic          [    WT_TAGS-1:0]      wt_counted_r;
  logic          [    WT_TAGS-1:0]      wt_busy_r;
  logic          [    WR_TAGS-1:0]      wt_failed_r;
  logic          [    WT_TAGS-1:0]      wt_in_cam_r;
  logic          [    WR_TAGS-1:0]      wt_go_r;  // granted, lane entry not yet sent
  logic          [    WT_TAGS-1:0]      wt_done_r;  // completion owed to the intake
  logic          [    WT_TAGS-1:0]      wt_log_r;  // error log entry owed

  // CAM
  logic                                 cam_wr_lk_valid;
  logic                                 cam_rd_lk_valid;
  logic          [            2:0]      cam_cpl_valid;
  cam_tag_t      [            2:0]      cam_cpl_tag;
  logic          [            1:0]      cam_fail_valid;
  cam_tag_t      [            1:0]      cam_fail_tag;
  logic          [ NUM_GRANTS-1:0]      cam_grant_valid;
  cam_tag_t      [ NUM_GRANTS-1:0]      cam_grant_tag;
  logic          [  NUM_DROPS-1:0]      cam_drop_valid;
  cam_tag_t      [  NUM_DROPS-1:0]      cam_drop_tag;

  // DOWNSTREAM EVENTS
  ds_id_fields_t                        r_id_fields;
  ds_id_fields_t                        b_id_fields;
  logic                                 r_read;
  logic                                 b_write;
  logic          [       WT_W-1:0]      b_wt;
  logic          [       WT_W-1:0]      wt_ue_wt;
  logic          [       WT_W-1:0]      wk1_ue_wt;

  // AR ISSUE
  logic          [   NUM_GRANTS:0]      ar_push_valid;
  rd_tag_t       [   NUM_GRANTS:0]      ar_push_tag;
  logic                                 ar_pick_valid;
  rd_tag_t                              ar_pick;
  logic                                 ar_load;
  logic                                 ar_valid_r;
  rd_tag_t                              ar_tag_r;
  addr_t                                ar_addr_r;

  // LANE ENTRY
  logic          [    WR_TAGS-1:0]      go_req;
  logic                                 go0_valid;
  logic          [    WR_TAGS-1:0]      go0_onehot;
  wr_tag_t                              go0_tag;
  logic                                 go1_valid;
  logic          [    WR_TAGS-1:0]      go1_onehot;
  wr_tag_t                              go1_tag;
  logic          [            1:0]      go_valid_r;
  wr_tag_t       [            1:0]      go_tag_r;

  // READ COMPLETIONS
  logic                                 rd_done_pick_valid;
  logic          [    RD_TAGS-1:0]      rd_done_pick_onehot;
  rd_tag_t                              rd_done_pick;
  logic                                 rd_done_valid_r;
  rd_tag_t                              rd_done_tag_r;
  logic                                 rd_err_valid_r;
  err_entry_t                           rd_err_r;

  // WRITE COMPLETIONS
  logic                                 done0_valid;
  logic          [    WT_TAGS-1:0]      done0_onehot;
  logic          [       WT_W-1:0]      done0_wt;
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
  logic          [       WT_W-1:0]      free_wt                                      [WR_FREES];
  logic          [    WT_TAGS-1:0]      freed_wt;
  logic          [            1:0]      wr_done_valid_r;
  logic          [            1:0]      wr_done_port_r;
  bslot_t        [            1:0]      wr_done_bslot_r;
  logic          [            1:0]      wr_done_err_r;
  logic                                 wr_err_valid_r;
  err_entry_t                           wr_err_r;
  logic          [  NUM_PORTS-1:0][1:0] wr_rel_nxt;
  logic          [  NUM_PORTS-1:0][1:0] rmw_rel_nxt;
  logic          [  NUM_PORTS-1:0][1:0] wr_rel_r;
  logic          [  NUM_PORTS-1:0][1:0] rmw_rel_r;

  // CLOSES
  logic          [CLOSE_CNT_W-1:0]      close_cnt_r                                  [       2];
  logic          [CLOSE_CNT_W-1:0]      close_add                                    [       2];
  logic          [CLOSE_CNT_W-1:0]      close_sub                                    [       2];
  logic          [            1:0]      close_valid_nxt;
  logic          [            1:0]      close_epoch_nxt;
  logic          [            1:0]      close_valid_r;
  logic          [            1:0]      close_epoch_r;

  // ---------------------------------------------------------------------------
  // TAG POOLS
  // ---------------------------------------------------------------------------

  ime_tag_pool #(
      .N(RD_TAGS),
      .FREES(NUM_PORTS)
  ) u_rd_pool (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_alloc(i_rd_adm_valid),
      .o_valid(rd_head_valid),
      .o_tag(rd_head),
      .i_free_valid(i_rd_free_valid),
      .i_free_tag(i_rd_free_tag)
  );

  ime_tag_pool #(
      .N(WR_TAGS),
      .FREES(WR_FREES)
  ) u_wr_pool (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_alloc(wr_live),
      .o_valid(wr_head_valid),
      .o_tag(wr_head),
      .i_free_valid(wr_free_valid),
      .i_free_tag(wr_free_tag)
  );

  // No RMW engine exists yet, so a live RMW line takes its tag and is failed as unsupported.
  ime_tag_pool #(
      .N(RMW_TAGS),
      .FREES(WR_FREES)
  ) u_rmw_pool (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_alloc(rmw_live),
      .o_valid(rmw_head_valid),
      .o_tag(rmw_head),
      .i_free_valid(rmw_free_valid),
      .i_free_tag(rmw_free_tag)
  );

  // ---------------------------------------------------------------------------
  // ADMISSION
  // ---------------------------------------------------------------------------

  assign rd_live = i_rd_adm_valid && (i_rd_adm_line.err == ERR_NONE);
  assign wr_takes_tag = i_wr_adm_valid && (i_wr_adm_line.err == ERR_NONE) && !i_wr_adm_line.noop;
  assign wr_live = wr_takes_tag && !i_wr_adm_line.rmw;
  assign rmw_live = wr_takes_tag && i_wr_adm_line.rmw;
  assign wr_no_tag = i_wr_adm_valid && !wr_takes_tag;
  assign adm_wt = i_wr_adm_line.rmw ? WT_W'(WR_TAGS) + WT_W'(rmw_head) : WT_W'(wr_head);

  assign o_rd_adm_tag = rd_head;
  assign o_wr_adm_tag = i_wr_adm_line.rmw ? wr_tag_t'(rmw_head) : wr_head;

  // ---------------------------------------------------------------------------
  // CAM
  // ---------------------------------------------------------------------------

  assign r_id_fields = i_r_id;
  assign b_id_fields = i_b_id;
  assign r_read = i_r_valid && (r_id_fields.kind == DS_KIND_READ);
  assign b_write = i_b_valid && (b_id_fields.kind == DS_KIND_WRITE);
  assign b_wt = WT_W'(b_id_fields.tag);
  assign wt_ue_wt = WT_W'(i_wt_tag);
  assign wk1_ue_wt = WT_W'(i_wk1_ue_tag);

  assign cam_wr_lk_valid = wr_live;
  assign cam_rd_lk_valid = rd_live;

  assign cam_cpl_valid[0] = r_read;
  assign cam_cpl_tag[0] = cam_tag_t'(r_id_fields.tag);
  assign cam_cpl_valid[1] = b_write;
  assign cam_cpl_tag[1] = wt_cam_tag(b_wt);
  assign cam_cpl_valid[2] = i_wk1_ue_valid;
  assign cam_cpl_tag[2] = wt_cam_tag(wk1_ue_wt);

  assign cam_fail_valid[0] = i_rt_valid && i_rt_ue;
  assign cam_fail_tag[0] = cam_tag_t'(i_rt_tag);
  assign cam_fail_valid[1] = i_wt_valid && i_wt_ue;
  assign cam_fail_tag[1] = wt_cam_tag(wt_ue_wt);

  ime_hazard_cam u_cam (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_wr_lk_valid(cam_wr_lk_valid),
      .i_wr_lk_tag(wt_cam_tag(adm_wt)),
      .i_wr_lk_line(i_wr_adm_line.line),
      .i_rd_lk_valid(cam_rd_lk_valid),
      .i_rd_lk_tag(cam_tag_t'(rd_head)),
      .i_rd_lk_line(i_rd_adm_line.line),
      .i_cpl_valid(cam_cpl_valid),
      .i_cpl_tag(cam_cpl_tag),
      .i_fail_valid(cam_fail_valid),
      .i_fail_tag(cam_fail_tag),
      .o_grant_valid(cam_grant_valid),
      .o_grant_tag(cam_grant_tag),
      .o_drop_valid(cam_drop_valid),
      .o_drop_tag(cam_drop_tag)
  );

  // ---------------------------------------------------------------------------
  // READ TAG STATE
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (i_rd_adm_valid) begin
      rd_line_r[rd_head]  <= i_rd_adm_line.line;
      rd_kid_r[rd_head]   <= i_rd_adm_line.kid;
      rd_port_r[rd_head]  <= i_rd_adm_port;
      rd_epoch_r[rd_head] <= i_rd_adm_line.epoch;
      rd_cause_r[rd_head] <= i_rd_adm_line.err;
    end
    for (int i = 0; i < NUM_DROPS; i++) begin
      if (cam_drop_valid[i] && !cam_drop_tag[i][CAM_TAG_W-1]) begin
        rd_cause_r[cam_drop_tag[i][RD_TAG_W-1:0]] <= ERR_KEY_UE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_busy_r    <= '0;
      rd_started_r <= '0;
      rd_tweak_r   <= '0;
      rd_failed_r  <= '0;
      rd_granted_r <= '0;
      rd_sent_r    <= '0;
      rd_in_cam_r  <= '0;
      rd_done_r    <= '0;
    end else begin
      // Completion
      rd_done_r <= rd_done_r & ~(rd_done_pick_valid ? rd_done_pick_onehot : '0);

      // Release by the intake
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (i_rd_free_valid[p]) rd_busy_r[i_rd_free_tag[p]] <= 1'b0;
      end

      // Admission
      if (i_rd_adm_valid) begin
        rd_busy_r[rd_head]    <= 1'b1;
        rd_started_r[rd_head] <= 1'b0;
        rd_tweak_r[rd_head]   <= 1'b0;
        rd_failed_r[rd_head]  <= 1'b0;
        rd_granted_r[rd_head] <= 1'b0;
        rd_sent_r[rd_head]    <= 1'b0;
        rd_in_cam_r[rd_head]  <= rd_live;
        rd_done_r[rd_head]    <= !rd_live;
      end

      // Tweaks
      if (i_rt_start) rd_started_r[i_rt_start_tag] <= 1'b1;
      if (i_rt_valid) begin
        rd_tweak_r[i_rt_tag] <= 1'b1;
        if (i_rt_ue) rd_failed_r[i_rt_tag] <= 1'b1;
      end

      // CAM results
      for (int i = 0; i < NUM_GRANTS; i++) begin
        if (cam_grant_valid[i] && !cam_grant_tag[i][CAM_TAG_W-1]) begin
          rd_granted_r[cam_grant_tag[i][RD_TAG_W-1:0]] <= 1'b1;
        end
      end
      for (int i = 0; i < NUM_DROPS; i++) begin
        if (cam_drop_valid[i] && !cam_drop_tag[i][CAM_TAG_W-1]) begin
          rd_in_cam_r[cam_drop_tag[i][RD_TAG_W-1:0]] <= 1'b0;
          rd_done_r[cam_drop_tag[i][RD_TAG_W-1:0]]   <= 1'b1;
        end
      end
      if (r_read) rd_in_cam_r[r_id_fields.tag] <= 1'b0;
      if (ar_load) rd_sent_r[ar_pick] <= 1'b1;
    end
  end

  assign o_rd_tweak_done = rd_tweak_r;

  // ---------------------------------------------------------------------------
  // AR ISSUE
  // ---------------------------------------------------------------------------

  // A read goes out once the CAM has granted it and its tweak has entered the pipe. Ready reads are
  // queued so that reads of one line leave in admission order. Within a cycle at most one read of a
  // line can become ready, because grants of a line follow admission order and so do tweak starts.
  always_comb begin
    for (int i = 0; i < NUM_GRANTS; i++) begin
      rd_tag_t tag;
      tag = cam_grant_tag[i][RD_TAG_W-1:0];
      ar_push_tag[i] = tag;
      ar_push_valid[i] = cam_grant_valid[i] && !cam_grant_tag[i][CAM_TAG_W-1] &&
          !rd_failed_r[tag] && (rd_started_r[tag] || (i_rt_start && i_rt_start_tag == tag));
    end
    ar_push_tag[NUM_GRANTS] = i_rt_start_tag;
    ar_push_valid[NUM_GRANTS] = i_rt_start && rd_granted_r[i_rt_start_tag] &&
        !rd_failed_r[i_rt_start_tag];
  end

  assign ar_load = ar_pick_valid && (!ar_valid_r || i_ar_ready);

  ime_tag_queue #(
      .N(RD_TAGS),
      .W(RD_TAG_W),
      .PUSHES(NUM_GRANTS + 1)
  ) u_ar_queue (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(ar_push_valid),
      .i_push_tag(ar_push_tag),
      .i_pop(ar_load),
      .o_valid(ar_pick_valid),
      .o_tag(ar_pick)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (ar_load) begin
      ar_valid_r <= 1'b1;
    end else if (i_ar_ready) begin
      ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_load) begin
      ar_tag_r  <= ar_pick;
      ar_addr_r <= line_addr(rd_line_r[ar_pick]);
    end
  end

  assign o_ar_valid = ar_valid_r;
  assign o_ar_id    = {DS_KIND_READ, ds_tag_t'(ar_tag_r)};
  assign o_ar_addr  = ar_addr_r;

  // ---------------------------------------------------------------------------
  // WRITE TAG STATE
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (wr_takes_tag) begin
      wt_line_r[adm_wt]    <= i_wr_adm_line.line;
      wt_kid_r[adm_wt]     <= i_wr_adm_line.kid;
      wt_bslot_r[adm_wt]   <= i_wr_adm_line.bslot;
      wt_port_r[adm_wt]    <= i_wr_adm_port;
      wt_epoch_r[adm_wt]   <= i_wr_adm_line.epoch;
      wt_counted_r[adm_wt] <= i_wr_adm_line.counted;
      wt_cause_r[adm_wt]   <= rmw_live ? ERR_UNSUPPORTED : ERR_NONE;
    end
    for (int i = 0; i < NUM_DROPS; i++) begin
      if (cam_drop_valid[i] && cam_drop_tag[i][CAM_TAG_W-1]) begin
        wt_cause_r[WT_W'(cam_drop_tag[i]-cam_tag_t'(CAM_WR_BASE))] <= ERR_KEY_UE;
      end
    end
    if (b_write) wt_cause_r[b_wt] <= i_b_err ? ERR_DS_WR : ERR_NONE;
    if (i_wk1_ue_valid) wt_cause_r[wk1_ue_wt] <= ERR_KEY_UE;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wt_busy_r   <= '0;
      wt_failed_r <= '0;
      wt_in_cam_r <= '0;
      wt_go_r     <= '0;
      wt_done_r   <= '0;
      wt_log_r    <= '0;
    end else begin
      // Lane entry, completions and log entries sent, release after both
      wt_busy_r <= wt_busy_r & ~freed_wt;
      wt_go_r <= wt_go_r & ~(go0_valid ? go0_onehot : '0) & ~(go1_valid ? go1_onehot : '0);
      wt_done_r <= wt_done_r & ~(done0_valid ? done0_onehot : '0) &
          ~(done1_valid ? done1_onehot : '0);
      wt_log_r <= wt_log_r & ~(log_take ? log_onehot : '0);

      // Admission
      if (wr_takes_tag) begin
        wt_busy_r[adm_wt] <= 1'b1;
        if (wr_live) begin
          wt_failed_r[wr_head] <= 1'b0;
          wt_go_r[wr_head]     <= 1'b0;
        end
        wt_in_cam_r[adm_wt] <= wr_live;
        wt_done_r[adm_wt]   <= rmw_live;
        wt_log_r[adm_wt]    <= rmw_live;
      end

      // Tweak failure
      if (i_wt_valid && i_wt_ue) wt_failed_r[i_wt_tag] <= 1'b1;

      // CAM results
      for (int i = 0; i < NUM_GRANTS; i++) begin
        if (cam_grant_valid[i] && cam_grant_tag[i][CAM_TAG_W-1] &&
            (cam_grant_tag[i] < cam_tag_t'(CAM_RMW_BASE))) begin
          wt_go_r[WR_TAG_W'(cam_grant_tag[i]-cam_tag_t'(CAM_WR_BASE))] <= 1'b1;
        end
      end
      for (int i = 0; i < NUM_DROPS; i++) begin
        if (cam_drop_valid[i] && cam_drop_tag[i][CAM_TAG_W-1]) begin
          wt_in_cam_r[WT_W'(cam_drop_tag[i]-cam_tag_t'(CAM_WR_BASE))] <= 1'b0;
          wt_done_r[WT_W'(cam_drop_tag[i]-cam_tag_t'(CAM_WR_BASE))]   <= 1'b1;
          wt_log_r[WT_W'(cam_drop_tag[i]-cam_tag_t'(CAM_WR_BASE))]    <= 1'b1;
        end
      end

      // Controller B and lane key errors
      if (b_write) begin
        wt_in_cam_r[b_wt] <= 1'b0;
        wt_done_r[b_wt]   <= 1'b1;
        wt_log_r[b_wt]    <= i_b_err;
      end
      if (i_wk1_ue_valid) begin
        wt_in_cam_r[wk1_ue_wt] <= 1'b0;
        wt_done_r[wk1_ue_wt]   <= 1'b1;
        wt_log_r[wk1_ue_wt]    <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // LANE ENTRY
  // ---------------------------------------------------------------------------

  assign go_req = wt_go_r & ~wt_failed_r;

  ime_rr_pick #(
      .N(WR_TAGS)
  ) u_go0_pick (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req(go_req),
      .i_take(1'b1),
      .o_valid(go0_valid),
      .o_onehot(go0_onehot),
      .o_idx(go0_tag)
  );

  ime_pick_first #(
      .N(WR_TAGS),
      .FROM_TOP(1'b1)
  ) u_go1_pick (
      .i_req(go_req & ~go0_onehot),
      .o_valid(go1_valid),
      .o_onehot(go1_onehot),
      .o_idx(go1_tag)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      go_valid_r <= '0;
    end else begin
      go_valid_r <= {go1_valid, go0_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    go_tag_r <= {go1_tag, go0_tag};
  end

  assign o_go_valid = go_valid_r;
  assign o_go_tag   = go_tag_r;

  // ---------------------------------------------------------------------------
  // READ COMPLETIONS
  // ---------------------------------------------------------------------------

  // Every read the tracker completes failed, so each completion carries its log entry.
  ime_rr_pick #(
      .N(RD_TAGS)
  ) u_rd_done_pick (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req(rd_done_r),
      .i_take(1'b1),
      .o_valid(rd_done_pick_valid),
      .o_onehot(rd_done_pick_onehot),
      .o_idx(rd_done_pick)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_done_valid_r <= 1'b0;
      rd_err_valid_r  <= 1'b0;
    end else begin
      rd_done_valid_r <= rd_done_pick_valid;
      rd_err_valid_r  <= rd_done_pick_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_done_tag_r  <= rd_done_pick;
    rd_err_r.addr  <= line_addr(rd_line_r[rd_done_pick]);
    rd_err_r.kid   <= rd_kid_r[rd_done_pick];
    rd_err_r.port  <= rd_port_r[rd_done_pick];
    rd_err_r.write <= 1'b0;
    rd_err_r.cause <= rd_cause_r[rd_done_pick];
  end

  assign o_rd_done_valid = rd_done_valid_r;
  assign o_rd_done_tag   = rd_done_tag_r;
  assign o_rd_done_err   = 1'b1;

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

  ime_pick_first #(
      .N(WT_TAGS),
      .FROM_TOP(1'b1)
  ) u_done1_pick (
      .i_req(wt_done_r & ~done0_onehot),
      .o_valid(done1_found),
      .o_onehot(done1_onehot),
      .o_idx(done1_wt)
  );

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
    frees[0] = done0_valid && (!wt_log_r[done0_wt] || (log_take && log_wt == done0_wt));
    free_wt[0] = done0_wt;
    frees[1] = done1_valid && (!wt_log_r[done1_wt] || (log_take && log_wt == done1_wt));
    free_wt[1] = done1_wt;
    frees[2] = log_take && !wt_done_r[log_wt];
    free_wt[2] = log_wt;

    freed_wt = '0;
    wr_rel_nxt = '0;
    rmw_rel_nxt = '0;
    for (int k = 0; k < WR_FREES; k++) begin
      logic is_rmw;
      logic port;
      is_rmw = free_wt[k] >= WT_W'(WR_TAGS);
      port = wt_port_r[free_wt[k]];
      wr_free_valid[k] = frees[k] && !is_rmw;
      wr_free_tag[k] = wr_tag_t'(free_wt[k]);
      rmw_free_valid[k] = frees[k] && is_rmw;
      rmw_free_tag[k] = rmw_tag_t'(free_wt[k] - WT_W'(WR_TAGS));
      if (frees[k]) begin
        freed_wt[free_wt[k]] = 1'b1;
        if (is_rmw) rmw_rel_nxt[port] = rmw_rel_nxt[port] + 2'd1;
        else wr_rel_nxt[port] = wr_rel_nxt[port] + 2'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_done_valid_r <= '0;
      wr_err_valid_r  <= 1'b0;
      wr_rel_r        <= '0;
      rmw_rel_r       <= '0;
    end else begin
      wr_done_valid_r <= {done1_valid || wr_no_tag, done0_valid};
      wr_err_valid_r  <= adm_log || log_valid;
      wr_rel_r        <= wr_rel_nxt;
      rmw_rel_r       <= rmw_rel_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_done_port_r[0]  <= wt_port_r[done0_wt];
    wr_done_bslot_r[0] <= wt_bslot_r[done0_wt];
    wr_done_err_r[0]   <= (wt_cause_r[done0_wt] != ERR_NONE);
    if (wr_no_tag) begin
      wr_done_port_r[1]  <= i_wr_adm_port;
      wr_done_bslot_r[1] <= i_wr_adm_line.bslot;
      wr_done_err_r[1]   <= (i_wr_adm_line.err != ERR_NONE);
    end else begin
      wr_done_port_r[1]  <= wt_port_r[done1_wt];
      wr_done_bslot_r[1] <= wt_bslot_r[done1_wt];
      wr_done_err_r[1]   <= (wt_cause_r[done1_wt] != ERR_NONE);
    end

    if (adm_log) begin
      wr_err_r.addr  <= line_addr(i_wr_adm_line.line);
      wr_err_r.kid   <= i_wr_adm_line.kid;
      wr_err_r.port  <= i_wr_adm_port;
      wr_err_r.cause <= i_wr_adm_line.err;
    end else begin
      wr_err_r.addr  <= line_addr(wt_line_r[log_wt]);
      wr_err_r.kid   <= wt_kid_r[log_wt];
      wr_err_r.port  <= wt_port_r[log_wt];
      wr_err_r.cause <= wt_cause_r[log_wt];
    end
    wr_err_r.write <= 1'b1;
  end

  assign o_wr_done_valid = wr_done_valid_r;
  assign o_wr_done_port  = wr_done_port_r;
  assign o_wr_done_bslot = wr_done_bslot_r;
  assign o_wr_done_err   = wr_done_err_r;
  assign o_wr_rel_cnt    = wr_rel_r;
  assign o_rmw_rel_cnt   = rmw_rel_r;

  assign o_err_valid     = {wr_err_valid_r, rd_err_valid_r};
  assign o_err           = {wr_err_r, rd_err_r};

  // ---------------------------------------------------------------------------
  // CLOSES
  // ---------------------------------------------------------------------------

  // A counted op that fails before its last key read closes its epoch count here. Up to three
  // closes can arise in one cycle against two ports, so they are counted per epoch and sent two
  // per cycle.
  always_comb begin
    close_add[0] = '0;
    close_add[1] = '0;
    if (i_rt_valid && i_rt_ue) begin
      close_add[rd_epoch_r[i_rt_tag]] = close_add[rd_epoch_r[i_rt_tag]] + CLOSE_CNT_W'(1);
    end
    if (i_wt_valid && i_wt_ue && wt_counted_r[wt_ue_wt]) begin
      close_add[wt_epoch_r[wt_ue_wt]] = close_add[wt_epoch_r[wt_ue_wt]] + CLOSE_CNT_W'(1);
    end
    if ((wr_no_tag || rmw_live) && i_wr_adm_line.counted) begin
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
    end else begin
      close_cnt_r[0] <= close_cnt_r[0] + close_add[0] - close_sub[0];
      close_cnt_r[1] <= close_cnt_r[1] + close_add[1] - close_sub[1];
      close_valid_r  <= close_valid_nxt;
      close_epoch_r  <= close_epoch_nxt;
    end
  end

  assign o_close_valid = close_valid_r;
  assign o_close_epoch = close_epoch_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Tags
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_adm_valid |-> rd_head_valid)
  else $error("read admitted with no free read tag");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_live |-> wr_head_valid)
  else $error("write admitted with no free write tag");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rmw_live |-> rmw_head_valid)
  else $error("RMW admitted with no free RMW tag");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_adm_valid |-> !rd_busy_r[rd_head])
  else $error("read tag %0d allocated twice", rd_head);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_takes_tag |-> !wt_busy_r[adm_wt])
  else $error("write tag allocated twice");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      rd_busy_r
  ) + $countones(
      u_rd_pool.free_r
  ) + 32'(u_rd_pool.head_valid_r) == RD_TAGS)
  else $error("read tag lost");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      wt_busy_r[WR_TAGS-1:0]
  ) + $countones(
      u_wr_pool.free_r
  ) + 32'(u_wr_pool.head_valid_r) == WR_TAGS)
  else $error("write tag lost");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      wt_busy_r[WT_TAGS-1:WR_TAGS]
  ) + $countones(
      u_rmw_pool.free_r
  ) + 32'(u_rmw_pool.head_valid_r) == RMW_TAGS)
  else $error("RMW tag lost");

  // A read tag goes back only after the CAM and the tracker are done with it
  generate
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_rd_free_checks
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rd_free_valid[p] |-> rd_busy_r[i_rd_free_tag[p]] && !rd_in_cam_r[i_rd_free_tag[p]] &&
            !rd_done_r[i_rd_free_tag[p]])
      else $error("read tag %0d freed while in use", i_rd_free_tag[p]);
    end
  endgenerate

  // Events name live ops
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_read |-> rd_in_cam_r[r_id_fields.tag] && rd_sent_r[r_id_fields.tag])
  else $error("R beat for read tag %0d with no AR", r_id_fields.tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_write |-> wt_in_cam_r[b_wt] && b_id_fields.tag < DS_TAG_W'(WR_TAGS))
  else $error("B for write tag %0d with no AW", b_wt);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wk1_ue_valid |-> wt_in_cam_r[wk1_ue_wt])
  else $error("lane key error for an idle write tag");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rt_valid |-> rd_in_cam_r[i_rt_tag] && !rd_tweak_r[i_rt_tag])
  else $error("read tweak for an idle tag");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wt_valid |-> wt_in_cam_r[wt_ue_wt])
  else $error("write tweak for an idle tag");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_r_valid |-> r_id_fields.kind == DS_KIND_READ)
  else $error("R beat of a kind the tracker does not issue");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_b_valid |-> b_id_fields.kind == DS_KIND_WRITE)
  else $error("B of a kind the tracker does not issue");

  // The read lanes own the completion of a read whose AR left, so its tweak must not fail after that
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rt_valid && i_rt_ue |-> !rd_sent_r[i_rt_tag] && !(ar_load && ar_pick == i_rt_tag))
  else $error("read tag %0d failed after its AR was issued", i_rt_tag);

  // Issue order comes from the CAM; each op is issued once
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_load |-> rd_in_cam_r[ar_pick] && rd_granted_r[ar_pick] && rd_started_r[ar_pick] &&
        !rd_sent_r[ar_pick] && !rd_failed_r[ar_pick])
  else $error("AR for a read that is not ready");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) go0_valid |-> wt_in_cam_r[go0_tag])
  else $error("lane entry for a write the CAM does not hold");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    go1_valid |-> wt_in_cam_r[go1_tag] && go1_tag != go0_tag)
  else $error("second lane entry repeats the first");

  // AR output holds until accepted
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ar_valid && !i_ar_ready |=> o_ar_valid && $stable(
      o_ar_id
  ) && $stable(
      o_ar_addr
  ))
  else $error("AR changed before it was accepted");

  // Close counts cannot wrap
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    close_cnt_r[0] < CLOSE_CNT_W'(CAM_TAGS) && close_cnt_r[1] < CLOSE_CNT_W'(CAM_TAGS))
  else $error("close count overflow");

  // Completions per tag
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_done_pick_valid |-> rd_busy_r[rd_done_pick] && !rd_in_cam_r[rd_done_pick])
  else $error("read completion for a tag still in the CAM");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done0_valid |-> wt_busy_r[done0_wt] && !wt_in_cam_r[done0_wt])
  else $error("write completion for a tag still in the CAM");
`endif

endmodule
