// Line-order checker bound into every hazard CAM, by the unit testbench and the proof harness.
bind ime_hazard_cam ime_hazard_cam_check #(
    .NUM_TAGS(NUM_TAGS),
    .NUM_READ_TAGS(NUM_READ_TAGS),
    .TAG_W(TAG_W),
    .LINE_BITS(LINE_BITS),
    .NUM_CPL(NUM_CPL),
    .NUM_FAIL(NUM_FAIL),
    .NUM_ENTRIES(NUM_ENTRIES),
`ifdef FORMAL
    // The proof runs at a few tags with short completion and wait bounds
    .COMPLETE_WITHIN(2),
    .WAIT_BASE(4),
    .WAIT_PER_OP(4),
`else
    .COMPLETE_WITHIN(8),
    .WAIT_BASE(8),
    .WAIT_PER_OP(8),
`endif
    .FAIL_DROP(2)
) u_check (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_wr_lk_valid(i_wr_lk_valid),
    .i_wr_lk_tag(i_wr_lk_tag),
    .i_wr_lk_line(i_wr_lk_line),
    .i_rd_lk_valid(i_rd_lk_valid),
    .i_rd_lk_tag(i_rd_lk_tag),
    .i_rd_lk_line(i_rd_lk_line),
    .i_cpl_valid(i_cpl_valid),
    .i_cpl_tag(i_cpl_tag),
    .i_fail_valid(i_fail_valid),
    .i_fail_tag(i_fail_tag),
    .i_grant_valid(o_grant_valid),
    .i_grant_tag(o_grant_tag),
    .i_drop_valid(o_drop_valid),
    .i_drop_tag(o_drop_tag),
    .i_tag_wait(tag_wait),
    .i_tag_live(tag_live),
    .i_tag_entry(tag_entry),
    .i_valid(valid),
    .i_writing(writing),
    .i_reads(reads),
    .o_live(),
    .o_granted(),
    .o_failed(),
    .o_settled(),
    .o_due()
);
