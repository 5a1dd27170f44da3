// Read-modify-write contexts: merge buffer, fetch issue and the merged line for lane entry.
module ime_rmw_engine
  import ime_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // ADMISSION
    input logic       i_adm_valid,
    input rmw_tag_t   i_adm_tag,
    input line_idx_t  i_adm_line,
    input line_data_t i_adm_data,
    input line_mask_t i_adm_mask,
    input logic       i_adm_job,   // re-key line: whole fetched line kept, two tweak passes

    // WRITE TWEAK PIPE (write-side index, RMW tags from WR_TAGS up)
    input logic    i_wt_valid,
    input wr_tag_t i_wt_tag,
    input block_t  i_wt_t0,
    input logic    i_wt_ue,
    input logic    i_wt_pass,  // 0 fetch tweak, 1 write tweak of a re-key line

    // CAM GRANTS
    input logic [RMW_TAGS-1:0] i_go,

    // FETCH ISSUE
    output logic      o_fetch_valid,
    output rmw_tag_t  o_fetch_tag,
    output line_idx_t o_fetch_line,
    input  logic      i_fetch_take,

    // T0 AND LINE FOR THE FETCH DECRYPT AND MAC CHECK (cycle after the request)
    input  logic      i_t0_req,
    input  rmw_tag_t  i_t0_tag,
    output block_t    o_t0,            // fetch tweak
    output line_idx_t o_t0_line,

    // FETCHED LINE FROM THE READ LANES
    input logic       i_fetched_valid,
    input rmw_tag_t   i_fetched_tag,
    input logic       i_fetched_err,
    input err_cause_e i_fetched_cause,
    input line_data_t i_fetched_data,

    // MERGED LINE FOR LANE ENTRY (data the cycle after the read)
    output logic       [RMW_TAGS-1:0] o_ready,
    input  logic                      i_read_en,
    input  rmw_tag_t                  i_read_tag,
    output line_data_t                o_read_data,
    output block_t                    o_read_t0,    // write tweak

    // FAILED FETCHES
    output logic       o_fail_valid,
    output rmw_tag_t   o_fail_tag,
    output err_cause_e o_fail_cause
);

  // CONTEXTS
  line_idx_t  line_r    [RMW_TAGS];
  line_data_t data_r    [RMW_TAGS];  // new data, then the merged line
  line_mask_t mask_r    [RMW_TAGS];
  block_t     fetch_t0_r[RMW_TAGS];
  block_t     write_t0_r[RMW_TAGS];
  logic [RMW_TAGS-1:0] job_r;
  logic [RMW_TAGS-1:0] fetch_t0_ok_r;
  logic [RMW_TAGS-1:0] write_t0_ok_r;
  logic [RMW_TAGS-1:0] go_r;
  logic [RMW_TAGS-1:0] sent_r;
  logic [RMW_TAGS-1:0] merged_r;

  // TWEAK EVENT
  logic wt_rmw;
  rmw_tag_t wt_tag;
  logic wt_fetch;
  logic wt_write;

  // FETCH PICK
  logic [RMW_TAGS-1:0] fetch_req;
  logic cand_valid;
  rmw_tag_t cand_tag;

  // MERGE STAGE
  logic ret_valid_r;
  rmw_tag_t ret_tag_r;
  logic ret_err_r;
  err_cause_e ret_cause_r;
  line_data_t ret_data_r;
  logic merge;

  // FAILURES
  logic fail_valid_r;
  rmw_tag_t fail_tag_r;
  err_cause_e fail_cause_r;

  // The pass bit picks the slot, because the two passes of a re-key line can leave the tweak
  // pipe in either order. A host RMW makes one pass and uses its T0 for both.
  assign wt_rmw   = i_wt_valid && (i_wt_tag >= wr_tag_t'(WR_TAGS));
  assign wt_tag   = rmw_tag_t'(i_wt_tag - wr_tag_t'(WR_TAGS));
  assign wt_fetch = wt_rmw && !i_wt_ue && !i_wt_pass;
  assign wt_write = wt_rmw && !i_wt_ue && (i_wt_pass || !job_r[wt_tag]);

  // CONTEXT DATA
  always_ff @(posedge i_clk) begin
    if (i_adm_valid) begin
      line_r[i_adm_tag] <= i_adm_line;
      mask_r[i_adm_tag] <= i_adm_job ? '0 : i_adm_mask;
    end
    if (wt_fetch) fetch_t0_r[wt_tag] <= i_wt_t0;
    if (wt_write) write_t0_r[wt_tag] <= i_wt_t0;
  end

  // The merge works in place on each context, so the fetched line needs no read of the new data.
  for (genvar c = 0; c < RMW_TAGS; c++) begin : g_context
    always_ff @(posedge i_clk) begin
      if (i_adm_valid && (i_adm_tag == rmw_tag_t'(c))) begin
        data_r[c] <= i_adm_data;
      end else if (merge && (ret_tag_r == rmw_tag_t'(c))) begin
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (!mask_r[c][b]) data_r[c][8*b+:8] <= ret_data_r[8*b+:8];
        end
      end
    end
  end

  // CONTEXT STATE
  // A bad k2 on either pass leaves its slot empty, so the context never fetches.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_r         <= '0;
      fetch_t0_ok_r <= '0;
      write_t0_ok_r <= '0;
      go_r          <= '0;
      sent_r        <= '0;
      merged_r      <= '0;
    end else begin
      go_r <= go_r | i_go;
      if (wt_fetch) fetch_t0_ok_r[wt_tag] <= 1'b1;
      if (wt_write) write_t0_ok_r[wt_tag] <= 1'b1;
      if (cand_valid && i_fetch_take) sent_r[cand_tag] <= 1'b1;
      if (merge) merged_r[ret_tag_r] <= 1'b1;

      // Admission last, a new op starts clean
      if (i_adm_valid) begin
        job_r[i_adm_tag]         <= i_adm_job;
        fetch_t0_ok_r[i_adm_tag] <= 1'b0;
        write_t0_ok_r[i_adm_tag] <= 1'b0;

        go_r[i_adm_tag]     <= 1'b0;
        sent_r[i_adm_tag]   <= 1'b0;
        merged_r[i_adm_tag] <= 1'b0;
      end
    end
  end

  // FETCH PICK
  // The candidate is registered one cycle ahead of the AR stage, as in the lane entry scheduler.
  assign fetch_req = fetch_t0_ok_r & write_t0_ok_r & go_r & ~sent_r;

  ime_rr_candidate #(
      .N(RMW_TAGS)
  ) u_fetch_pick (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req(fetch_req),
      .i_take(i_fetch_take),
      .o_valid(cand_valid),
      .o_idx(cand_tag)
  );

  assign o_fetch_valid = cand_valid;
  assign o_fetch_tag   = cand_tag;
  assign o_fetch_line  = line_r[cand_tag];

  // FETCH TWEAK
  always_ff @(posedge i_clk) begin
    if (i_t0_req) begin
      o_t0      <= fetch_t0_r[i_t0_tag];
      o_t0_line <= line_r[i_t0_tag];
    end
  end

  // FETCHED LINE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ret_valid_r <= 1'b0;
    else ret_valid_r <= i_fetched_valid;
  end

  always_ff @(posedge i_clk) begin
    ret_tag_r   <= i_fetched_tag;
    ret_err_r   <= i_fetched_err;
    ret_cause_r <= i_fetched_cause;
    ret_data_r  <= i_fetched_data;
  end

  assign merge = ret_valid_r && !ret_err_r;

  // FAILURES
  // A fetch that failed its MAC check fails like any other fetch, with cause MAC, and its context
  // is never merged or written.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fail_valid_r <= 1'b0;
    else fail_valid_r <= ret_valid_r && ret_err_r;
  end

  always_ff @(posedge i_clk) begin
    fail_tag_r   <= ret_tag_r;
    fail_cause_r <= ret_cause_r;
  end

  assign o_fail_valid = fail_valid_r;
  assign o_fail_tag   = fail_tag_r;
  assign o_fail_cause = fail_cause_r;

  // LANE ENTRY READ
  assign o_ready = merged_r;

  always_ff @(posedge i_clk) begin
    if (i_read_en) begin
      o_read_data <= data_r[i_read_tag];
      o_read_t0   <= write_t0_r[i_read_tag];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [RMW_TAGS-1:0] live_r;
  logic [RMW_TAGS-1:0] pass0_seen_r;
  logic [RMW_TAGS-1:0] pass1_seen_r;
  logic [RMW_TAGS-1:0] k2_bad_r;
  logic                passes_done;

  // A context with a bad k2 is over once its last pass has left the pipe
  assign passes_done = i_wt_pass ? pass0_seen_r[wt_tag]
                                 : (pass1_seen_r[wt_tag] || !job_r[wt_tag]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r       <= '0;
      pass0_seen_r <= '0;
      pass1_seen_r <= '0;
      k2_bad_r     <= '0;
    end else begin
      if (fail_valid_r) live_r[fail_tag_r] <= 1'b0;
      if (i_read_en) live_r[i_read_tag] <= 1'b0;
      if (wt_rmw) begin
        if (i_wt_pass) pass1_seen_r[wt_tag] <= 1'b1;
        else pass0_seen_r[wt_tag] <= 1'b1;
        if (i_wt_ue) k2_bad_r[wt_tag] <= 1'b1;
        if ((i_wt_ue || k2_bad_r[wt_tag]) && passes_done) live_r[wt_tag] <= 1'b0;
      end
      if (i_adm_valid) begin
        live_r[i_adm_tag]       <= 1'b1;
        pass0_seen_r[i_adm_tag] <= 1'b0;
        pass1_seen_r[i_adm_tag] <= 1'b0;
        k2_bad_r[i_adm_tag]     <= 1'b0;
      end
    end
  end

  a_admit_free_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_adm_valid |-> !live_r[i_adm_tag]);

  a_pass_once_per_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wt_rmw |-> live_r[wt_tag]
                 && (i_wt_pass ? job_r[wt_tag] && !pass1_seen_r[wt_tag] : !pass0_seen_r[wt_tag]));

  a_job_mask_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      merge |-> !job_r[ret_tag_r] || (mask_r[ret_tag_r] == '0));

  a_fetch_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fetch_valid && !i_fetch_take |=> o_fetch_valid && $stable(o_fetch_tag));

  a_fetch_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fetch_valid |-> fetch_t0_ok_r[o_fetch_tag] && write_t0_ok_r[o_fetch_tag]
                        && go_r[o_fetch_tag] && !sent_r[o_fetch_tag]);

  a_fetch_after_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fetch_valid |-> !k2_bad_r[o_fetch_tag] && pass0_seen_r[o_fetch_tag]
                        && (pass1_seen_r[o_fetch_tag] || !job_r[o_fetch_tag]));

  a_fetched_was_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fetched_valid |-> sent_r[i_fetched_tag] && !merged_r[i_fetched_tag]);

  a_t0_for_sent_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_t0_req |-> sent_r[i_t0_tag] && fetch_t0_ok_r[i_t0_tag]);

  a_read_merged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_en |-> merged_r[i_read_tag]);

  a_fetch_error_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fetched_valid && i_fetched_err |-> i_fetched_cause inside {ERR_RMW_FETCH, ERR_KEY_UE, ERR_MAC});
`endif

endmodule
