// Proof harness of the hazard CAM at reduced sizes, with the tracker's protocol as assumptions.
module ime_hazard_cam_proof #(
    parameter int NUM_READ_TAGS = 4,
    parameter int NUM_WRITE_TAGS = 3,
    parameter int NUM_RMW_TAGS = 2,
    parameter int LINE_BITS = 2,
    parameter int KID_BITS = 2,
    parameter int NUM_CPL = 4,
    parameter int NUM_FAIL = 2,
    localparam int NUM_TAGS = NUM_READ_TAGS + NUM_WRITE_TAGS + NUM_RMW_TAGS,
    localparam int TAG_W = $clog2(NUM_TAGS),
    localparam int NUM_ENTRIES = NUM_TAGS + 2,
    localparam int NUM_GRANTS = 4,
    localparam int NUM_DROPS = 2 + NUM_FAIL
) (
    input logic i_clk,

    // FREE INPUTS
    input logic                            i_wr_lk_valid,
    input logic [    TAG_W-1:0]            i_wr_lk_tag,
    input logic [LINE_BITS-1:0]            i_wr_lk_line,
    input logic                            i_rd_lk_valid,
    input logic [    TAG_W-1:0]            i_rd_lk_tag,
    input logic [LINE_BITS-1:0]            i_rd_lk_line,
    input logic [  NUM_CPL-1:0]            i_cpl_valid,
    input logic [  NUM_CPL-1:0][TAG_W-1:0] i_cpl_tag,
    input logic [ NUM_FAIL-1:0]            i_fail_valid,
    input logic [ NUM_FAIL-1:0][TAG_W-1:0] i_fail_tag,
    input logic                            i_fwd_enable,
    input logic                            i_wr_lk_host,
    input logic [ KID_BITS-1:0]            i_wr_lk_kid,
    input logic                            i_wr_lk_epoch,
    input logic [ KID_BITS-1:0]            i_rd_lk_kid,
    input logic                            i_rd_lk_epoch,
    input logic                            i_key_epoch,
    input logic                            i_shadow_live,
    input logic [ KID_BITS-1:0]            i_shadow_kid,
    input logic                            i_switch,
    input logic                            i_kg_valid,
    input logic [    TAG_W-1:0]            i_kg_tag
);

  logic first_r = 1'b1;
  logic rst_n;

  logic [NUM_GRANTS-1:0] grant_valid;
  logic [NUM_GRANTS-1:0][TAG_W-1:0] grant_tag;
  logic [NUM_DROPS-1:0] drop_valid;
  logic [NUM_DROPS-1:0][TAG_W-1:0] drop_tag;
  logic fwd_valid;
  logic [TAG_W-1:0] fwd_rd_tag;
  logic [TAG_W-1:0] fwd_wr_tag;

  logic [NUM_TAGS-1:0] live;
  logic [NUM_TAGS-1:0] granted;
  logic [NUM_TAGS-1:0] failed;
  logic [NUM_TAGS-1:0] settled;
  logic [NUM_TAGS-1:0] due;

  // RESET IN THE FIRST CYCLE ONLY
  always_ff @(posedge i_clk) first_r <= 1'b0;
  assign rst_n = !first_r;

  ime_hazard_cam #(
      .NUM_TAGS(NUM_TAGS),
      .NUM_READ_TAGS(NUM_READ_TAGS),
      .TAG_W(TAG_W),
      .LINE_BITS(LINE_BITS),
      .KID_BITS(KID_BITS),
      .NUM_CPL(NUM_CPL),
      .NUM_FAIL(NUM_FAIL)
  ) u_cam (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_wr_lk_valid(i_wr_lk_valid),
      .i_wr_lk_tag(i_wr_lk_tag),
      .i_wr_lk_line(i_wr_lk_line),
      .i_rd_lk_valid(i_rd_lk_valid),
      .i_rd_lk_tag(i_rd_lk_tag),
      .i_rd_lk_line(i_rd_lk_line),
      .i_fwd_enable(i_fwd_enable),
      .i_wr_lk_host(i_wr_lk_host),
      .i_wr_lk_kid(i_wr_lk_kid),
      .i_wr_lk_epoch(i_wr_lk_epoch),
      .i_rd_lk_kid(i_rd_lk_kid),
      .i_rd_lk_epoch(i_rd_lk_epoch),
      .i_key_epoch(i_key_epoch),
      .i_shadow_live(i_shadow_live),
      .i_shadow_kid(i_shadow_kid),
      .i_switch(i_switch),
      .i_kg_valid(i_kg_valid),
      .i_kg_tag(i_kg_tag),
      .i_cpl_valid(i_cpl_valid),
      .i_cpl_tag(i_cpl_tag),
      .i_fail_valid(i_fail_valid),
      .i_fail_tag(i_fail_tag),
      .o_grant_valid(grant_valid),
      .o_grant_tag(grant_tag),
      .o_drop_valid(drop_valid),
      .o_drop_tag(drop_tag),
      .o_fwd_valid(fwd_valid),
      .o_fwd_rd_tag(fwd_rd_tag),
      .o_fwd_wr_tag(fwd_wr_tag)
  );

  // The line-order checker is bound into the CAM, as in the testbench
  assign live = u_cam.u_check.o_live;
  assign granted = u_cam.u_check.o_granted;
  assign failed = u_cam.u_check.o_failed;
  assign settled = u_cam.u_check.o_settled;
  assign due = u_cam.u_check.o_due;

  ime_hazard_cam_inv #(
      .NUM_TAGS(NUM_TAGS),
      .NUM_READ_TAGS(NUM_READ_TAGS),
      .TAG_W(TAG_W),
      .LINE_BITS(LINE_BITS),
      .NUM_CPL(NUM_CPL),
      .NUM_FAIL(NUM_FAIL),
      .KID_BITS(KID_BITS),
      .NUM_ENTRIES(NUM_ENTRIES)
  ) u_inv (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_lk_wr_valid(u_cam.lk_wr_valid_r),
      .i_lk_wr_tag(u_cam.lk_wr_tag_r),
      .i_lk_wr_line(u_cam.lk_wr_line_r),
      .i_lk_rd_valid(u_cam.lk_rd_valid_r),
      .i_lk_rd_tag(u_cam.lk_rd_tag_r),
      .i_lk_rd_line(u_cam.lk_rd_line_r),
      .i_up_wr_valid(u_cam.up_wr_valid_r),
      .i_up_wr_tag(u_cam.up_wr_tag_r),
      .i_up_wr_line(u_cam.up_wr_line_r),
      .i_up_wr_hit(u_cam.up_wr_hit_r),
      .i_up_wr_hit_idx(u_cam.up_wr_hit_idx_r),
      .i_up_rd_valid(u_cam.up_rd_valid_r),
      .i_up_rd_tag(u_cam.up_rd_tag_r),
      .i_up_rd_line(u_cam.up_rd_line_r),
      .i_up_rd_hit(u_cam.up_rd_hit_r),
      .i_up_rd_hit_idx(u_cam.up_rd_hit_idx_r),
      .i_up_same(u_cam.up_same_r),
      .i_valid(u_cam.valid),
      .i_writing(u_cam.writing),
      .i_listed(u_cam.listed),
      .i_reads(u_cam.reads),
      .i_line(u_cam.u_array.line_r),
      .i_head(u_cam.head),
      .i_tail(u_cam.tail),
      .i_free(u_cam.free),
      .i_cand_valid(u_cam.cand_valid),
      .i_cand(u_cam.cand),
      .i_tag_wait(u_cam.tag_wait),
      .i_tag_live(u_cam.tag_live),
      .i_tag_failed(u_cam.u_tags.failed_r),
      .i_tag_entry(u_cam.tag_entry),
      .i_tag_next(u_cam.tag_next),
      .i_ev_done(u_cam.ev_done),
      .i_ev_mark(u_cam.u_tags.ev_mark_r),
      .i_ev_tag(u_cam.ev_tag),
      .i_ev_idx(u_cam.ev_idx),
      .i_ev_read(u_cam.ev_read),
      .i_slot_valid(u_cam.slot_valid),
      .i_slot_entry(u_cam.slot_entry),
      .i_slot_tag(u_cam.slot_tag),
      .i_slot_onehot(u_cam.u_wake.slot_onehot_r),
      .i_grant_valid(grant_valid),
      .i_grant_tag(grant_tag),
      .i_drop_valid(drop_valid),
      .i_drop_tag(drop_tag),
      .i_fwd_valid(fwd_valid),
      .i_fwd_rd_tag(fwd_rd_tag),
      .i_fwd_wr_tag(fwd_wr_tag),
      .i_lk_wr_host(u_cam.lk_wr_host_r),
      .i_lk_wr_kid(u_cam.lk_wr_kid_r),
      .i_lk_rd_kid(u_cam.lk_rd_kid_r),
      .i_cmp_wr_flag(u_cam.cmp_wr_flag),
      .i_cmp_rd_fwd(u_cam.cmp_rd_fwd),
      .i_cmp_rd_fwd_tag(u_cam.entry_fwd_tag),
      .i_up_wr_host(u_cam.up_wr_host_r),
      .i_up_wr_kid(u_cam.up_wr_kid_r),
      .i_up_wr_flag(u_cam.up_wr_flag_r),
      .i_up_rd_fwd(u_cam.up_rd_fwd_r),
      .i_up_rd_fwd_tag(u_cam.up_rd_fwd_tag_r),
      .i_yw_valid(u_cam.yw_valid),
      .i_yw_tag(u_cam.yw_tag),
      .i_yw_host(u_cam.yw_host),
      .i_yw_kid(u_cam.yw_kid),
      .i_yw_flag(u_cam.yw_flag),
      .i_yw_gone(u_cam.u_fwd.gone),
      .i_yw_kg_now(u_cam.u_fwd.kg_now),
      .i_host(u_cam.u_check.host_r),
      .i_kid(u_cam.u_check.kid_r),
      .i_flag(u_cam.u_check.flag_r),
      .i_kg(u_cam.u_check.kg_r),
      .i_newest(u_cam.u_check.newest_r),
      .i_fwd_exp(u_cam.u_check.fwd_exp_r),
      .i_fwd_src(u_cam.u_check.fwd_src_r),
      .i_fwd_young(u_cam.u_check.fwd_young_r),
      .i_fwd_key(u_cam.u_check.fwd_key_r),
      .i_fwd_good(u_cam.u_check.fwd_good_r),
      .i_live(live),
      .i_granted(granted),
      .i_failed(failed),
      .i_failed_old(u_cam.u_check.failed_old_r),
      .i_since(u_cam.u_check.since_r),
      .i_tag_line(u_cam.u_check.line_r),
      .i_older(u_cam.u_check.older_r)
  );

  // ---------------------------------------------------------------------------
  // PROTOCOL
  // ---------------------------------------------------------------------------

  // Lookups take a free tag of their kind (RMW tags use the write lookup)
  logic lookup_ok;
  assign lookup_ok =
      (!i_wr_lk_valid || (32'(i_wr_lk_tag) >= NUM_READ_TAGS && 32'(i_wr_lk_tag) < NUM_TAGS &&
                          !live[i_wr_lk_tag])) &&
      (!i_rd_lk_valid || (32'(i_rd_lk_tag) < NUM_READ_TAGS && !live[i_rd_lk_tag]));

  // Completions name granted ops, failures inserted ops, each tag once per cycle
  logic [ NUM_CPL-1:0] cpl_ok;
  logic [NUM_FAIL-1:0] fail_ok;
  logic [NUM_TAGS-1:0] due_ok;

  always_comb begin
    for (int j = 0; j < NUM_CPL; j++) begin
      cpl_ok[j] = !i_cpl_valid[j] || (32'(i_cpl_tag[j]) < NUM_TAGS && live[i_cpl_tag[j]] &&
                                      granted[i_cpl_tag[j]] && !failed[i_cpl_tag[j]]);
      for (int m = j + 1; m < NUM_CPL; m++) begin
        if (i_cpl_valid[j] && i_cpl_valid[m] && i_cpl_tag[j] == i_cpl_tag[m]) cpl_ok[j] = 1'b0;
      end
      for (int m = 0; m < NUM_FAIL; m++) begin
        if (i_cpl_valid[j] && i_fail_valid[m] && i_cpl_tag[j] == i_fail_tag[m]) cpl_ok[j] = 1'b0;
      end
    end
    for (int j = 0; j < NUM_FAIL; j++) begin
      fail_ok[j] = !i_fail_valid[j] || (32'(i_fail_tag[j]) < NUM_TAGS &&
                                        settled[i_fail_tag[j]] && !failed[i_fail_tag[j]] &&
                                        !(fwd_valid && fwd_rd_tag == i_fail_tag[j]));
      for (int m = j + 1; m < NUM_FAIL; m++) begin
        if (i_fail_valid[j] && i_fail_valid[m] && i_fail_tag[j] == i_fail_tag[m]) fail_ok[j] = 1'b0;
      end
    end

    // A granted op completes within COMPLETE_WITHIN cycles, or fails
    for (int t = 0; t < NUM_TAGS; t++) begin
      due_ok[t] = !due[t];
      for (int j = 0; j < NUM_CPL; j++) begin
        if (i_cpl_valid[j] && i_cpl_tag[j] == TAG_W'(t)) due_ok[t] = 1'b1;
      end
      for (int j = 0; j < NUM_FAIL; j++) begin
        if (i_fail_valid[j] && i_fail_tag[j] == TAG_W'(t)) due_ok[t] = 1'b1;
      end
    end
  end

  // Forwarding inputs
  // Only write tags are full-line host writes, and a keys-good event names a granted host write
  // that has not failed. The key store changes its state only in the switch cycles, which stall
  // lookups, so the key state holds from a lookup's cycle into the next.
  logic looked_up_r;
  logic key_epoch_r;
  logic shadow_live_r;
  logic [KID_BITS-1:0] shadow_kid_r;
  logic fwd_input_ok;
  logic key_ok;

  always_ff @(posedge i_clk) begin
    looked_up_r   <= i_wr_lk_valid || i_rd_lk_valid;
    key_epoch_r   <= i_key_epoch;
    shadow_live_r <= i_shadow_live;
    shadow_kid_r  <= i_shadow_kid;
  end

  assign fwd_input_ok =
      (!i_wr_lk_valid || i_wr_lk_host == (32'(i_wr_lk_tag) < NUM_READ_TAGS + NUM_WRITE_TAGS)) &&
      (!i_kg_valid || (32'(i_kg_tag) >= NUM_READ_TAGS && 32'(i_kg_tag) < NUM_TAGS &&
                       live[i_kg_tag] && granted[i_kg_tag] && !failed[i_kg_tag] &&
                       u_cam.u_check.host_r[i_kg_tag]));
  assign key_ok = !(looked_up_r || i_wr_lk_valid || i_rd_lk_valid) ||
      (!i_switch && i_key_epoch == key_epoch_r && i_shadow_live == shadow_live_r &&
       i_shadow_kid == shadow_kid_r);

  assume property (@(posedge i_clk) first_r || lookup_ok);
  assume property (@(posedge i_clk) first_r || fwd_input_ok);
  assume property (@(posedge i_clk) first_r || key_ok);
  assume property (@(posedge i_clk) first_r || &cpl_ok);
  assume property (@(posedge i_clk) first_r || &fail_ok);
`ifdef CHECK_BOUND
  assume property (@(posedge i_clk) first_r || &due_ok);
`endif

endmodule
