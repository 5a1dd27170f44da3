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
    output wr_tag_t  o_wr_adm_tag,    // write-side index, WR_TAGS + RMW tag for an RMW
    output rmw_tag_t o_rmw_adm_tag,   // RMW tag an RMW takes this cycle
    output wr_tag_t  o_wr_pool_tag,   // write tag a write takes this cycle

    // FORWARDING
    input  logic                 i_fwd_enable,
    input  logic                 i_key_epoch,
    input  logic                 i_shadow_live,
    input  kid_t                 i_shadow_kid,
    input  logic                 i_switch,       // cycle S+1 of a switch of i_shadow_kid
    input  logic                 i_kg_valid,     // keys of a host write came back correctable
    input  wr_tag_t              i_kg_tag,
    output logic                 o_wdbf_req,     // read WDB-F at o_wdbf_wtag for o_wdbf_rtag
    output wr_tag_t              o_wdbf_wtag,
    output rd_tag_t              o_wdbf_rtag,
    output logic [NUM_PORTS-1:0] o_rd_fwd,       // forwarded line returned OKAY

    // TWEAK EVENTS
    input  logic                  i_rt_start,
    input  rd_tag_t               i_rt_start_tag,
    input  logic                  i_rt_valid,
    input  rd_tag_t               i_rt_tag,
    input  logic                  i_rt_ue,
    input  logic                  i_wt_valid,
    input  wr_tag_t               i_wt_tag,
    input  logic                  i_wt_ue,
    input  logic                  i_wt_pass,  // DST pass of a re-key line
    output logic    [RD_TAGS-1:0] o_rd_tweak_done,

    // WRITE LANE ENTRY
    output logic    [1:0] o_go_valid,
    output wr_tag_t [1:0] o_go_tag,
    input  logic          i_wk1_ue_valid,
    input  wr_tag_t       i_wk1_ue_tag,

    // RMW ENGINE
    output logic       [RMW_TAGS-1:0] o_rmw_go,
    input  logic                      i_fetch_valid,
    input  rmw_tag_t                  i_fetch_tag,
    input  line_idx_t                 i_fetch_line,
    output logic                      o_fetch_take,
    input  logic                      i_rmw_fail_valid,
    input  rmw_tag_t                  i_rmw_fail_tag,
    input  err_cause_e                i_rmw_fail_cause,

    // DOWNSTREAM
    output logic   o_ar_valid,
    output ds_id_t o_ar_id,
    output addr_t  o_ar_addr,
    input  logic   i_ar_ready,
    input  logic   i_r_valid,   // controller R beat, CAM completion of a read
    input  ds_id_t i_r_id,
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

    // RE-KEY LINE ENDS (one per cycle)
    output logic     o_job_done_valid,  // controller B of the line's write, OKAY
    output logic     o_job_fail_valid,  // the line failed, DS_WR included
    output rmw_tag_t o_job_tag,

    // TAG RELEASES
    input  logic    [NUM_PORTS-1:0]      i_rd_free_valid,
    input  rd_tag_t [NUM_PORTS-1:0]      i_rd_free_tag,
    output logic    [NUM_PORTS-1:0]      o_rd_rel,       // read tag back in the pool, by port
    output logic    [NUM_PORTS-1:0][1:0] o_wr_rel_cnt,
    output logic    [NUM_PORTS-1:0][1:0] o_rmw_rel_cnt,
    output logic    [          1:0]      o_job_rel_cnt,  // RMW tags of re-key lines

    // CLOSES OF FAILED AND FORWARDED OPS
    output logic [2:0] o_close_valid,
    output logic [2:0] o_close_epoch,

    // ERROR LOG (0 read, 1 write)
    output logic       [1:0] o_err_valid,
    output err_entry_t [1:0] o_err
);

  // Write-side state is indexed by write tag, then RMW tag, which is also its CAM tag minus
  // CAM_WR_BASE.
  localparam int WT_TAGS = WR_INDEXES;
  localparam int WT_W = $clog2(WT_TAGS);
  localparam int POOL_W = $clog2(WR_TAGS);  // write tag as the pool hands it out
  localparam int NUM_GRANTS = 4;
  localparam int NUM_DROPS = 4;
  localparam int NUM_CPL = 4;
  localparam int WR_FREES = 3;

  typedef struct packed {
    ds_kind_e kind;
    ds_tag_t  tag;
  } ds_id_fields_t;

  function automatic cam_tag_t wt_cam_tag(logic [WT_W-1:0] index);
    return cam_tag_t'(CAM_WR_BASE) + cam_tag_t'(index);
  endfunction

  function automatic logic [WT_W-1:0] cam_wt(cam_tag_t tag);
    return WT_W'(tag - cam_tag_t'(CAM_WR_BASE));
  endfunction

  function automatic logic cam_is_read(cam_tag_t tag);
    return tag < cam_tag_t'(CAM_WR_BASE);
  endfunction

  // TAG POOLS
  logic                            rd_head_valid;
  rd_tag_t                         rd_head;
  logic                            wr_head_valid;
  logic          [   POOL_W-1:0]   wr_head;
  logic                            rmw_head_valid;
  rmw_tag_t                        rmw_head;
  logic          [ WR_FREES-1:0]   wr_free_valid;
  logic          [ WR_FREES-1:0][POOL_W-1:0] wr_free_tag;
  logic          [ WR_FREES-1:0]   rmw_free_valid;
  rmw_tag_t      [ WR_FREES-1:0]   rmw_free_tag;
  logic          [  WT_TAGS-1:0]   freed_wt;
  logic          [NUM_PORTS:0]     rd_pool_free_valid;
  rd_tag_t       [NUM_PORTS:0]     rd_pool_free_tag;

  // ADMISSION
  logic                            rd_live;
  logic                            wr_takes_tag;
  logic                            wr_live;
  logic                            rmw_live;
  logic          [     WT_W-1:0]   adm_wt;

  // READ TAG STATE
  logic          [  RD_TAGS-1:0]   rd_busy_r;
  logic          [  RD_TAGS-1:0]   rd_started_r;
  logic          [  RD_TAGS-1:0]   rd_tweak_r;
  logic          [  RD_TAGS-1:0]   rd_failed_r;
  logic          [  RD_TAGS-1:0]   rd_granted_r;
  logic          [  RD_TAGS-1:0]   rd_sent_r;
  logic          [  RD_TAGS-1:0]   rd_in_cam_r;
  logic          [  RD_TAGS-1:0]   rd_owed;

  // FORWARDED READS
  logic                            cam_fwd_valid;
  cam_tag_t                        cam_fwd_rd_tag;
  cam_tag_t                        cam_fwd_wr_tag;
  logic                            fwd_valid;
  rd_tag_t                         fwd_rd_tag;
  logic          [  RD_TAGS-1:0]   rd_fwd;
  logic                            fwd_fail_valid;
  rd_tag_t                         fwd_fail_tag;
  logic                            notice_valid;
  rd_tag_t                         notice_tag;
  logic                            fwd_close_valid;
  rd_tag_t                         fwd_close_tag;

  // WRITE TAG STATE
  logic          [  WT_TAGS-1:0]   wt_busy_r;
  logic          [  WR_TAGS-1:0]   wt_failed_r;
  logic          [  WT_TAGS-1:0]   wt_in_cam_r;
  logic          [  WR_TAGS-1:0]   wt_go_r;  // granted, lane entry not yet sent
  logic          [ RMW_TAGS-1:0]   rmw_go_nxt;
  logic          [ RMW_TAGS-1:0]   rmw_go_r;

  // RE-KEY TWEAK PASSES
  logic          [ RMW_TAGS-1:0]   job_r;
  logic          [ RMW_TAGS-1:0]   pass_seen_r;  // one of the two passes has left the pipe
  logic          [ RMW_TAGS-1:0]   pass_ue_r;  // and its k2 word was uncorrectable
  logic                            wt_rmw;
  rmw_tag_t                        wt_rmw_tag;
  logic                            wt_job;
  logic                            wt_ue_dst;  // the failing k2 word is DST's

  // CAM
  logic          [  NUM_CPL-1:0]   cam_cpl_valid;
  cam_tag_t      [  NUM_CPL-1:0]   cam_cpl_tag;
  logic          [          1:0]   cam_fail_valid;
  cam_tag_t      [          1:0]   cam_fail_tag;
  logic          [NUM_GRANTS-1:0]  cam_grant_valid;
  cam_tag_t      [NUM_GRANTS-1:0]  cam_grant_tag;
  logic          [ NUM_DROPS-1:0]  cam_drop_valid;
  cam_tag_t      [ NUM_DROPS-1:0]  cam_drop_tag;

  // DOWNSTREAM EVENTS
  ds_id_fields_t                   r_id_fields;
  ds_id_fields_t                   b_id_fields;
  logic                            r_read;
  logic                            b_write;
  logic          [     WT_W-1:0]   b_wt;
  logic          [     WT_W-1:0]   wt_ue_wt;
  logic                            wt_fail;
  logic          [     WT_W-1:0]   wk1_ue_wt;
  logic          [     WT_W-1:0]   rmw_fail_wt;

  // AR ISSUE
  logic                            ar_load;
  rd_tag_t                         ar_pick;
  line_idx_t                       ar_pick_line;

  // LANE ENTRY
  logic          [  WR_TAGS-1:0]   go_req;
  logic                            go0_valid;
  logic          [  WR_TAGS-1:0]   go0_onehot;
  logic          [   POOL_W-1:0]   go0_tag;
  logic          [  WR_TAGS-1:0]   go_top_onehot;  // highest go request
  logic          [  WR_TAGS-1:0]   go_next_onehot;  // second highest go request
  logic                            go_top_found;
  logic                            go_next_found;
  logic          [   POOL_W-1:0]   go_top_tag;
  logic          [   POOL_W-1:0]   go_next_tag;
  logic                            go0_top;  // slot 0 picked the highest go request
  logic                            go1_valid;
  logic          [  WR_TAGS-1:0]   go1_onehot;
  logic          [   POOL_W-1:0]   go1_tag;
  logic          [          1:0]   go_valid_r;
  wr_tag_t       [          1:0]   go_tag_r;

  // ---------------------------------------------------------------------------
  // TAG POOLS
  // ---------------------------------------------------------------------------

  // Write and RMW frees reach their pools and the regulator a cycle after the completion pick.

  ime_tag_pool #(
      .N(RD_TAGS),
      .FREES(NUM_PORTS + 1)
  ) u_rd_pool (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_alloc(i_rd_adm_valid),
      .o_valid(rd_head_valid),
      .o_tag(rd_head),
      .i_free_valid(rd_pool_free_valid),
      .i_free_tag(rd_pool_free_tag)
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
  assign adm_wt = i_wr_adm_line.rmw ? WT_W'(WR_TAGS) + WT_W'(rmw_head) : WT_W'(wr_head);

  assign o_rd_adm_tag = rd_head;
  assign o_wr_adm_tag = wr_tag_t'(adm_wt);
  // Straight from the pools, so that the late rmw bit does not reach the index decoders
  assign o_rmw_adm_tag = rmw_head;
  assign o_wr_pool_tag = wr_tag_t'(wr_head);

  // ---------------------------------------------------------------------------
  // CAM
  // ---------------------------------------------------------------------------

  // An RMW is a write-type op of its line from admission to its controller B, or to its failure
  // when that comes after the grant.
  assign r_id_fields = i_r_id;
  assign b_id_fields = i_b_id;
  assign r_read = i_r_valid && (r_id_fields.kind == DS_KIND_READ);
  assign b_write = i_b_valid &&
      (b_id_fields.kind == DS_KIND_WRITE || b_id_fields.kind == DS_KIND_RMW);
  assign b_wt = (b_id_fields.kind == DS_KIND_RMW) ? WT_W'(WR_TAGS) + WT_W'(b_id_fields.tag) :
      WT_W'(b_id_fields.tag);
  assign wt_ue_wt = WT_W'(i_wt_tag);
  assign wk1_ue_wt = WT_W'(i_wk1_ue_tag);
  assign rmw_fail_wt = WT_W'(WR_TAGS) + WT_W'(i_rmw_fail_tag);

  assign cam_cpl_valid[0] = r_read;
  assign cam_cpl_tag[0] = cam_tag_t'(r_id_fields.tag);
  assign cam_cpl_valid[1] = b_write;
  assign cam_cpl_tag[1] = wt_cam_tag(b_wt);
  assign cam_cpl_valid[2] = i_wk1_ue_valid;
  assign cam_cpl_tag[2] = wt_cam_tag(wk1_ue_wt);
  assign cam_cpl_valid[3] = i_rmw_fail_valid;
  assign cam_cpl_tag[3] = wt_cam_tag(rmw_fail_wt);

  // A forwarded read has no CAM entry, so its bad k2 word is no CAM event
  assign cam_fail_valid[0] = i_rt_valid && i_rt_ue && !rd_fwd[i_rt_tag];
  assign cam_fail_tag[0] = cam_tag_t'(i_rt_tag);
  assign cam_fail_valid[1] = wt_fail;
  assign cam_fail_tag[1] = wt_cam_tag(wt_ue_wt);

  ime_hazard_cam #(
      .NUM_CPL(NUM_CPL)
  ) u_cam (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_wr_lk_valid(wr_takes_tag),
      .i_wr_lk_tag(wt_cam_tag(adm_wt)),
      .i_wr_lk_line(i_wr_adm_line.line),
      .i_rd_lk_valid(rd_live),
      .i_rd_lk_tag(cam_tag_t'(rd_head)),
      .i_rd_lk_line(i_rd_adm_line.line),
      .i_fwd_enable(i_fwd_enable),
      .i_wr_lk_host(wr_live),
      .i_wr_lk_kid(i_wr_adm_line.kid),
      .i_wr_lk_epoch(i_wr_adm_line.epoch),
      .i_rd_lk_kid(i_rd_adm_line.kid),
      .i_rd_lk_epoch(i_rd_adm_line.epoch),
      .i_key_epoch(i_key_epoch),
      .i_shadow_live(i_shadow_live),
      .i_shadow_kid(i_shadow_kid),
      .i_switch(i_switch),
      .i_kg_valid(i_kg_valid),
      .i_kg_tag(wt_cam_tag(WT_W'(i_kg_tag))),
      .i_cpl_valid(cam_cpl_valid),
      .i_cpl_tag(cam_cpl_tag),
      .i_fail_valid(cam_fail_valid),
      .i_fail_tag(cam_fail_tag),
      .o_grant_valid(cam_grant_valid),
      .o_grant_tag(cam_grant_tag),
      .o_drop_valid(cam_drop_valid),
      .o_drop_tag(cam_drop_tag),
      .o_fwd_valid(cam_fwd_valid),
      .o_fwd_rd_tag(cam_fwd_rd_tag),
      .o_fwd_wr_tag(cam_fwd_wr_tag)
  );

  // ---------------------------------------------------------------------------
  // FORWARDED READS
  // ---------------------------------------------------------------------------

  assign fwd_valid  = cam_fwd_valid;
  assign fwd_rd_tag = rd_tag_t'(cam_fwd_rd_tag);

  ime_tracker_fwd u_fwd (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_adm_valid(i_rd_adm_valid),
      .i_rd_adm_tag(rd_head),
      .i_rd_live(rd_live),
      .i_wr_live(wr_live),
      .i_wr_adm_tag(wr_head),
      .i_fwd_valid(fwd_valid),
      .i_fwd_rd_tag(fwd_rd_tag),
      .i_fwd_wr_tag(POOL_W'(cam_wt(cam_fwd_wr_tag))),
      .i_rt_start(i_rt_start),
      .i_rt_start_tag(i_rt_start_tag),
      .i_rt_valid(i_rt_valid),
      .i_rt_tag(i_rt_tag),
      .i_rt_ue(i_rt_ue),
      .o_wdbf_req(o_wdbf_req),
      .o_wdbf_wtag(o_wdbf_wtag),
      .o_wdbf_rtag(o_wdbf_rtag),
      .o_fwd(rd_fwd),
      .o_fail_valid(fwd_fail_valid),
      .o_fail_tag(fwd_fail_tag),
      .o_notice_valid(notice_valid),
      .o_notice_tag(notice_tag),
      .o_close_valid(fwd_close_valid),
      .o_close_tag(fwd_close_tag),
      .i_rd_free_valid(i_rd_free_valid),
      .i_rd_free_tag(i_rd_free_tag),
      .o_pool_free_valid(rd_pool_free_valid),
      .o_pool_free_tag(rd_pool_free_tag),
      .o_rd_rel(o_rd_rel)
  );

  // ---------------------------------------------------------------------------
  // RE-KEY TWEAK PASSES
  // ---------------------------------------------------------------------------

  // A re-key line leaves the tweak pipe twice under one tag, and either pass may come first or
  // carry a bad k2. Its failure waits for the second pass, so that the line fails and closes its
  // count once and its tag is never freed with a pass still in the pipe.
  assign wt_rmw = i_wt_valid && (i_wt_tag >= wr_tag_t'(WR_TAGS));
  assign wt_rmw_tag = rmw_tag_t'(i_wt_tag - wr_tag_t'(WR_TAGS));
  assign wt_job = wt_rmw && job_r[wt_rmw_tag];
  assign wt_fail = i_wt_valid &&
      (wt_job ? pass_seen_r[wt_rmw_tag] && (i_wt_ue || pass_ue_r[wt_rmw_tag]) : i_wt_ue);

  // The log names DST only when SRC's pass was good
  assign wt_ue_dst = wt_job && (i_wt_pass ? !pass_ue_r[wt_rmw_tag] : !i_wt_ue);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_r       <= '0;
      pass_seen_r <= '0;
      pass_ue_r   <= '0;
    end else begin
      if (wt_job) begin
        pass_seen_r[wt_rmw_tag] <= 1'b1;
        pass_ue_r[wt_rmw_tag]   <= i_wt_ue;
      end
      if (rmw_live) begin
        job_r[rmw_head]       <= i_wr_adm_line.job;
        pass_seen_r[rmw_head] <= 1'b0;
        pass_ue_r[rmw_head]   <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // READ TAG STATE
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_busy_r    <= '0;
      rd_started_r <= '0;
      rd_tweak_r   <= '0;
      rd_failed_r  <= '0;
      rd_granted_r <= '0;
      rd_sent_r    <= '0;
      rd_in_cam_r  <= '0;
    end else begin
      // Release into the pool
      for (int p = 0; p <= NUM_PORTS; p++) begin
        if (rd_pool_free_valid[p]) rd_busy_r[rd_pool_free_tag[p]] <= 1'b0;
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
      end

      // Tweaks
      if (i_rt_start) rd_started_r[i_rt_start_tag] <= 1'b1;
      if (i_rt_valid) begin
        rd_tweak_r[i_rt_tag] <= 1'b1;
        if (i_rt_ue) rd_failed_r[i_rt_tag] <= 1'b1;
      end

      // CAM results
      for (int i = 0; i < NUM_GRANTS; i++) begin
        if (cam_grant_valid[i] && cam_is_read(cam_grant_tag[i])) begin
          rd_granted_r[cam_grant_tag[i][RD_TAG_W-1:0]] <= 1'b1;
        end
      end
      for (int i = 0; i < NUM_DROPS; i++) begin
        if (cam_drop_valid[i] && cam_is_read(cam_drop_tag[i])) begin
          rd_in_cam_r[cam_drop_tag[i][RD_TAG_W-1:0]] <= 1'b0;
        end
      end
      if (r_read) rd_in_cam_r[r_id_fields.tag] <= 1'b0;
      if (fwd_valid) rd_in_cam_r[fwd_rd_tag] <= 1'b0;
      if (ar_load) rd_sent_r[ar_pick] <= 1'b1;
    end
  end

  assign o_rd_tweak_done = rd_tweak_r;

  // ---------------------------------------------------------------------------
  // AR ISSUE
  // ---------------------------------------------------------------------------

  ime_tracker_ar #(
      .NUM_GRANTS(NUM_GRANTS)
  ) u_ar (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_grant_valid(cam_grant_valid),
      .i_grant_tag(cam_grant_tag),
      .i_rt_start(i_rt_start),
      .i_rt_start_tag(i_rt_start_tag),
      .i_started(rd_started_r),
      .i_granted(rd_granted_r),
      .i_failed(rd_failed_r),
      .o_read_load(ar_load),
      .o_read_tag(ar_pick),
      .i_read_line(ar_pick_line),
      .i_fetch_valid(i_fetch_valid),
      .i_fetch_tag(i_fetch_tag),
      .i_fetch_line(i_fetch_line),
      .o_fetch_take(o_fetch_take),
      .o_ar_valid(o_ar_valid),
      .o_ar_id(o_ar_id),
      .o_ar_addr(o_ar_addr),
      .i_ar_ready(i_ar_ready)
  );

  // ---------------------------------------------------------------------------
  // WRITE TAG STATE
  // ---------------------------------------------------------------------------

  always_comb begin
    rmw_go_nxt = '0;
    for (int i = 0; i < NUM_GRANTS; i++) begin
      if (cam_grant_valid[i] && (cam_grant_tag[i] >= cam_tag_t'(CAM_RMW_BASE))) begin
        rmw_go_nxt[rmw_tag_t'(cam_grant_tag[i]-cam_tag_t'(CAM_RMW_BASE))] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wt_busy_r   <= '0;
      wt_failed_r <= '0;
      wt_in_cam_r <= '0;
      wt_go_r     <= '0;
      rmw_go_r    <= '0;
    end else begin
      // Lane entry sent, release after completion and log
      wt_busy_r <= wt_busy_r & ~freed_wt;
      wt_go_r <= wt_go_r & ~(go0_valid ? go0_onehot : '0) & ~(go1_valid ? go1_onehot : '0);
      rmw_go_r <= rmw_go_nxt;

      // Admission
      if (wr_takes_tag) begin
        wt_busy_r[adm_wt]   <= 1'b1;
        wt_in_cam_r[adm_wt] <= 1'b1;
        if (wr_live) begin
          wt_failed_r[wr_head] <= 1'b0;
          wt_go_r[wr_head]     <= 1'b0;
        end
      end

      // Tweak failure
      if (wt_fail && (wt_ue_wt < WT_W'(WR_TAGS))) begin
        wt_failed_r[POOL_W'(wt_ue_wt)] <= 1'b1;
      end

      // CAM results
      for (int i = 0; i < NUM_GRANTS; i++) begin
        if (cam_grant_valid[i] && !cam_is_read(cam_grant_tag[i]) &&
            (cam_grant_tag[i] < cam_tag_t'(CAM_RMW_BASE))) begin
          wt_go_r[POOL_W'(cam_grant_tag[i]-cam_tag_t'(CAM_WR_BASE))] <= 1'b1;
        end
      end
      for (int i = 0; i < NUM_DROPS; i++) begin
        if (cam_drop_valid[i] && !cam_is_read(cam_drop_tag[i])) begin
          wt_in_cam_r[cam_wt(cam_drop_tag[i])] <= 1'b0;
        end
      end

      // Controller B, lane key errors and failed fetches
      if (b_write) wt_in_cam_r[b_wt] <= 1'b0;
      if (i_wk1_ue_valid) wt_in_cam_r[wk1_ue_wt] <= 1'b0;
      if (i_rmw_fail_valid) wt_in_cam_r[rmw_fail_wt] <= 1'b0;
    end
  end

  assign o_rmw_go = rmw_go_r;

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

  // Slot 1 takes the highest go request that slot 0 left. The two highest requests are found in
  // parallel with the round-robin pick, which then only chooses between them, because a second
  // pick behind slot 0's result does not fit the cycle at 128 write tags.
  always_comb begin
    logic [WR_TAGS-1:0] seen_one;  // at least one request at or above
    logic [WR_TAGS-1:0] seen_two;  // at least two requests at or above
    seen_one = go_req;
    seen_two = '0;
    for (int s = 1; s < WR_TAGS; s = s * 2) begin
      seen_two = seen_two | (seen_two >> s) | (seen_one & (seen_one >> s));
      seen_one = seen_one | (seen_one >> s);
    end
    go_top_onehot  = go_req & ~(seen_one >> 1);
    go_next_onehot = go_req & (seen_one >> 1) & ~(seen_two >> 1);
    go_top_found   = seen_one[0];
    go_next_found  = seen_two[0];
  end

  always_comb begin
    go_top_tag  = '0;
    go_next_tag = '0;
    for (int i = 0; i < WR_TAGS; i++) begin
      if (go_top_onehot[i]) go_top_tag = go_top_tag | POOL_W'(i);
      if (go_next_onehot[i]) go_next_tag = go_next_tag | POOL_W'(i);
    end
  end

  assign go0_top    = |(go0_onehot & go_top_onehot);
  assign go1_valid  = go0_top ? go_next_found : go_top_found;
  assign go1_onehot = go0_top ? go_next_onehot : go_top_onehot;
  assign go1_tag    = go0_top ? go_next_tag : go_top_tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      go_valid_r <= '0;
    end else begin
      go_valid_r <= {go1_valid, go0_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    go_tag_r <= {wr_tag_t'(go1_tag), wr_tag_t'(go0_tag)};
  end

  assign o_go_valid = go_valid_r;
  assign o_go_tag   = go_tag_r;

  // ---------------------------------------------------------------------------
  // RECORDS AND COMPLETIONS
  // ---------------------------------------------------------------------------

  ime_tracker_done #(
      .NUM_DROPS(NUM_DROPS),
      .WR_FREES (WR_FREES)
  ) u_done (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_adm_valid(i_rd_adm_valid),
      .i_rd_adm_port(i_rd_adm_port),
      .i_rd_adm_line(i_rd_adm_line),
      .i_rd_adm_tag(rd_head),
      .i_rd_live(rd_live),
      .i_wr_adm_valid(i_wr_adm_valid),
      .i_wr_adm_port(i_wr_adm_port),
      .i_wr_adm_line(i_wr_adm_line),
      .i_wr_takes_tag(wr_takes_tag),
      .i_wr_adm_wt(adm_wt),
      .i_rt_ue_valid(i_rt_valid && i_rt_ue),
      .i_rt_tag(i_rt_tag),
      .i_wt_ue_valid(wt_fail),
      .i_wt_ue_wt(wt_ue_wt),
      .i_wt_ue_dst(wt_ue_dst),
      .i_drop_valid(cam_drop_valid),
      .i_drop_tag(cam_drop_tag),
      .i_b_valid(b_write),
      .i_b_wt(b_wt),
      .i_b_err(i_b_err),
      .i_wk1_ue_valid(i_wk1_ue_valid),
      .i_wk1_ue_wt(wk1_ue_wt),
      .i_rmw_fail_valid(i_rmw_fail_valid),
      .i_rmw_fail_wt(rmw_fail_wt),
      .i_rmw_fail_cause(i_rmw_fail_cause),
      .i_fwd_fail_valid(fwd_fail_valid),
      .i_fwd_fail_tag(fwd_fail_tag),
      .i_notice_valid(notice_valid),
      .i_notice_tag(notice_tag),
      .i_fwd_close_valid(fwd_close_valid),
      .i_fwd_close_tag(fwd_close_tag),
      .i_line_tag(ar_pick),
      .o_line(ar_pick_line),
      .o_rd_owed(rd_owed),
      .o_rd_done_valid(o_rd_done_valid),
      .o_rd_done_tag(o_rd_done_tag),
      .o_rd_done_err(o_rd_done_err),
      .o_rd_fwd(o_rd_fwd),
      .o_wr_done_valid(o_wr_done_valid),
      .o_wr_done_port(o_wr_done_port),
      .o_wr_done_bslot(o_wr_done_bslot),
      .o_wr_done_err(o_wr_done_err),
      .o_job_done_valid(o_job_done_valid),
      .o_job_fail_valid(o_job_fail_valid),
      .o_job_tag(o_job_tag),
      .o_wr_free_valid(wr_free_valid),
      .o_wr_free_tag(wr_free_tag),
      .o_rmw_free_valid(rmw_free_valid),
      .o_rmw_free_tag(rmw_free_tag),
      .o_wt_freed(freed_wt),
      .o_wr_rel_cnt(o_wr_rel_cnt),
      .o_rmw_rel_cnt(o_rmw_rel_cnt),
      .o_job_rel_cnt(o_job_rel_cnt),
      .o_close_valid(o_close_valid),
      .o_close_epoch(o_close_epoch),
      .o_err_valid(o_err_valid),
      .o_err(o_err)
  );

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

  // A tag goes back only after the CAM and the tracker are done with it
  generate
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_rd_free_checks
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rd_free_valid[p] |-> rd_busy_r[i_rd_free_tag[p]] && !rd_in_cam_r[i_rd_free_tag[p]] &&
            !rd_owed[i_rd_free_tag[p]])
      else $error("read tag %0d freed while in use", i_rd_free_tag[p]);
    end
  endgenerate
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (freed_wt & wt_in_cam_r) == '0)
  else $error("write-side tag freed while in the CAM");

  // Events name live ops
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_read |-> rd_in_cam_r[r_id_fields.tag] && rd_sent_r[r_id_fields.tag])
  else $error("R beat for read tag %0d with no AR", r_id_fields.tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_write |-> wt_in_cam_r[b_wt] && (b_id_fields.kind == DS_KIND_WRITE ?
        32'(b_id_fields.tag) < WR_TAGS : 32'(b_id_fields.tag) < RMW_TAGS))
  else $error("B for write-side tag %0d with no AW", b_wt);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wk1_ue_valid |-> wt_in_cam_r[wk1_ue_wt])
  else $error("lane key error for an idle write tag");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rmw_fail_valid |-> wt_in_cam_r[rmw_fail_wt])
  else $error("fetch failure for an RMW the CAM does not hold");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rt_valid |-> (rd_in_cam_r[i_rt_tag] || rd_fwd[i_rt_tag]) && !rd_tweak_r[i_rt_tag])
  else $error("read tweak for an idle tag");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wt_valid |-> wt_in_cam_r[wt_ue_wt])
  else $error("write tweak for an idle tag");

  // Re-key lines
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_adm_valid && i_wr_adm_line.job |-> rmw_live)
  else $error("re-key line admitted without an RMW tag");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fetch_take |-> !job_r[i_fetch_tag] || (pass_seen_r[i_fetch_tag] && !pass_ue_r[i_fetch_tag]))
  else $error("fetch of a re-key line before both tweak passes");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_r_valid |-> r_id_fields.kind inside {DS_KIND_READ, DS_KIND_RMW})
  else $error("R beat of a kind the tracker does not issue");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_b_valid |-> b_id_fields.kind inside {DS_KIND_WRITE, DS_KIND_RMW})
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fetch_take |-> wt_in_cam_r[WT_W'(WR_TAGS) + WT_W'(i_fetch_tag)])
  else $error("fetch for an RMW the CAM does not hold");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    go0_valid |-> wt_in_cam_r[WT_W'(go0_tag)])
  else $error("lane entry for a write the CAM does not hold");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    go1_valid |-> wt_in_cam_r[WT_W'(go1_tag)] && go1_tag != go0_tag)
  else $error("second lane entry repeats the first");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    go1_valid ? ((go_req & ~go0_onehot) >> go1_tag) == WR_TAGS'(1) &&
        go1_onehot == (WR_TAGS'(1) << go1_tag) : (go_req & ~go0_onehot) == '0)
  else $error("second lane entry is not the highest request left");

  // Forwarded reads take no CAM entry, get no grant and issue no AR
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cam_fwd_valid |-> cam_is_read(cam_fwd_rd_tag) && !cam_is_read(cam_fwd_wr_tag) &&
        cam_fwd_wr_tag < cam_tag_t'(CAM_RMW_BASE))
  else $error("forward outcome does not pair a read tag with a write tag");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fwd_valid |-> rd_in_cam_r[fwd_rd_tag] && !rd_granted_r[fwd_rd_tag] && !rd_sent_r[fwd_rd_tag])
  else $error("forward outcome for read tag %0d, which the CAM does not hold", fwd_rd_tag);
  // The CAM may have taken the write's B in the read's lookup window, but its tag is still held
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fwd_valid |-> wt_busy_r[cam_wt(cam_fwd_wr_tag)])
  else $error("read forwarded from a free write tag");
  generate
    for (genvar i = 0; i < NUM_GRANTS; i++) begin : g_fwd_grant_checks
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        cam_grant_valid[i] && cam_is_read(cam_grant_tag[i]) |->
            !rd_fwd[cam_grant_tag[i][RD_TAG_W-1:0]] &&
            !(fwd_valid && fwd_rd_tag == cam_grant_tag[i][RD_TAG_W-1:0]))
      else $error("grant for forwarded read tag %0d", cam_grant_tag[i]);
    end
    for (genvar i = 0; i < NUM_DROPS; i++) begin : g_fwd_drop_checks
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        cam_drop_valid[i] && cam_is_read(cam_drop_tag[i]) |-> !rd_fwd[cam_drop_tag[i][RD_TAG_W-1:0]])
      else $error("CAM drop for forwarded read tag %0d", cam_drop_tag[i]);
    end
  endgenerate
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_kg_valid |-> 32'(i_kg_tag) < WR_TAGS && wt_in_cam_r[WT_W'(i_kg_tag)])
  else $error("keys-good event for write tag %0d, which the CAM does not hold", i_kg_tag);
`endif

endmodule
