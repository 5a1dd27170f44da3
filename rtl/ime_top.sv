// Top level of the inline memory encryption engine.
module ime_top
  import ime_pkg::*;
(
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  logic                   i_test_en,  // scan shift, opens every clock gate

  // UPSTREAM PORT 0 (coherent)
  input  up_id_t                 i_s0_awid,
  input  addr_t                  i_s0_awaddr,
  input  logic [AXI_LEN_W-1:0]   i_s0_awlen,
  input  logic [AXI_SIZE_W-1:0]  i_s0_awsize,
  input  logic [AXI_BURST_W-1:0] i_s0_awburst,
  input  logic [UP_USER_W-1:0]   i_s0_awuser,
  input  logic                   i_s0_awvalid,
  output logic                   o_s0_awready,
  input  line_data_t             i_s0_wdata,
  input  line_mask_t             i_s0_wstrb,
  input  logic                   i_s0_wlast,
  input  logic                   i_s0_wvalid,
  output logic                   o_s0_wready,
  output up_id_t                 o_s0_bid,
  output logic [AXI_RESP_W-1:0]  o_s0_bresp,
  output logic                   o_s0_bvalid,
  input  logic                   i_s0_bready,
  input  up_id_t                 i_s0_arid,
  input  addr_t                  i_s0_araddr,
  input  logic [AXI_LEN_W-1:0]   i_s0_arlen,
  input  logic [AXI_SIZE_W-1:0]  i_s0_arsize,
  input  logic [AXI_BURST_W-1:0] i_s0_arburst,
  input  logic [UP_USER_W-1:0]   i_s0_aruser,
  input  logic                   i_s0_arvalid,
  output logic                   o_s0_arready,
  output up_id_t                 o_s0_rid,
  output line_data_t             o_s0_rdata,
  output logic [AXI_RESP_W-1:0]  o_s0_rresp,
  output logic                   o_s0_rlast,
  output logic                   o_s0_rvalid,
  input  logic                   i_s0_rready,

  // UPSTREAM PORT 1 (I/O)
  input  up_id_t                 i_s1_awid,
  input  addr_t                  i_s1_awaddr,
  input  logic [AXI_LEN_W-1:0]   i_s1_awlen,
  input  logic [AXI_SIZE_W-1:0]  i_s1_awsize,
  input  logic [AXI_BURST_W-1:0] i_s1_awburst,
  input  logic [UP_USER_W-1:0]   i_s1_awuser,
  input  logic                   i_s1_awvalid,
  output logic                   o_s1_awready,
  input  line_data_t             i_s1_wdata,
  input  line_mask_t             i_s1_wstrb,
  input  logic                   i_s1_wlast,
  input  logic                   i_s1_wvalid,
  output logic                   o_s1_wready,
  output up_id_t                 o_s1_bid,
  output logic [AXI_RESP_W-1:0]  o_s1_bresp,
  output logic                   o_s1_bvalid,
  input  logic                   i_s1_bready,
  input  up_id_t                 i_s1_arid,
  input  addr_t                  i_s1_araddr,
  input  logic [AXI_LEN_W-1:0]   i_s1_arlen,
  input  logic [AXI_SIZE_W-1:0]  i_s1_arsize,
  input  logic [AXI_BURST_W-1:0] i_s1_arburst,
  input  logic [UP_USER_W-1:0]   i_s1_aruser,
  input  logic                   i_s1_arvalid,
  output logic                   o_s1_arready,
  output up_id_t                 o_s1_rid,
  output line_data_t             o_s1_rdata,
  output logic [AXI_RESP_W-1:0]  o_s1_rresp,
  output logic                   o_s1_rlast,
  output logic                   o_s1_rvalid,
  input  logic                   i_s1_rready,

  // DOWNSTREAM MASTER
  output ds_id_t                 o_m_awid,
  output addr_t                  o_m_awaddr,
  output logic [AXI_LEN_W-1:0]   o_m_awlen,
  output logic [AXI_SIZE_W-1:0]  o_m_awsize,
  output logic [AXI_BURST_W-1:0] o_m_awburst,
  output logic                   o_m_awvalid,
  input  logic                   i_m_awready,
  output line_data_t             o_m_wdata,
  output line_mask_t             o_m_wstrb,
  output logic                   o_m_wlast,
  output logic [MAC_W-1:0]       o_m_wuser,
  output logic                   o_m_wvalid,
  input  logic                   i_m_wready,
  input  ds_id_t                 i_m_bid,
  input  logic [AXI_RESP_W-1:0]  i_m_bresp,
  input  logic                   i_m_bvalid,
  output logic                   o_m_bready,
  output ds_id_t                 o_m_arid,
  output addr_t                  o_m_araddr,
  output logic [AXI_LEN_W-1:0]   o_m_arlen,
  output logic [AXI_SIZE_W-1:0]  o_m_arsize,
  output logic [AXI_BURST_W-1:0] o_m_arburst,
  output logic                   o_m_arvalid,
  input  logic                   i_m_arready,
  input  ds_id_t                 i_m_rid,
  input  line_data_t             i_m_rdata,
  input  logic [MAC_W-1:0]       i_m_ruser,
  input  logic [AXI_RESP_W-1:0]  i_m_rresp,
  input  logic                   i_m_rlast,
  input  logic                   i_m_rvalid,
  output logic                   o_m_rready,

  // APB4 REGISTERS
  input  logic                   i_psel,
  input  logic                   i_penable,
  input  logic                   i_pwrite,
  input  logic [APB_ADDR_W-1:0]  i_paddr,
  input  logic [APB_DATA_W-1:0]  i_pwdata,
  input  logic [APB_DATA_W/8-1:0] i_pstrb,
  output logic [APB_DATA_W-1:0]  o_prdata,
  output logic                   o_pready,
  output logic                   o_pslverr,

  // ENTROPY AND INTERRUPT
  input  logic                   i_ent_valid,
  input  logic [ENT_W-1:0]       i_ent_data,
  output logic                   o_ent_ready,
  output logic                   o_irq
);

  localparam int FLAGS = 4 + 2;  // the four handshakes, then SRC and DST of the re-key job
  localparam int FLAG_SRC = 4;
  localparam int FLAG_DST = 5;

  function automatic cipher_e cipher_of(kid_t kid, logic xts256);
    if (kid == '0) return CIPH_BYPASS;
    return xts256 ? CIPH_XTS256 : CIPH_XTS128;
  endfunction

  // CLOCK GATING
  logic                              cg_enable;

  // KEY STORE AND FLAGS
  logic                              scrub_done;
  logic                              bank_stall;
  logic                              bank_stall_early;
  logic                              epoch;
  kid_t [FLAGS-1:0]                  flag_kid;
  logic [FLAGS-1:0]                  flag_valid;
  logic [FLAGS-1:0]                  flag_xts256;
  logic [FLAGS-1:0]                  flag_integrity;
  logic [3:0]                        open;
  logic [3:0]                        open_epoch;
  logic [NUM_PORTS-1:0]              intake_rd_open;
  logic [NUM_PORTS-1:0]              rd_remap_fail_r;
  logic [NUM_PORTS-1:0]              old_pending;
  logic                              job_open_r;
  logic [NUM_BANKS-1:0]              lk_req;
  kid_t [NUM_BANKS-1:0]              lk_kid;
  logic [NUM_BANKS-1:0]              lk_epoch;
  logic [NUM_BANKS-1:0]              lk_close;
  logic [NUM_BANKS-1:0]              lk_valid;
  key_t [NUM_BANKS-1:0]              lk_key;
  logic [NUM_BANKS-1:0]              lk_ue;
  logic [2:0]                        close_valid;
  logic [2:0]                        close_epoch;
  logic                              shadow_live;
  kid_t                              shadow_kid;
  kid_t                              cam_shadow_kid;
  logic [NUM_BANKS-1:0]              ecc_ce;
  logic [NUM_BANKS-1:0]              ecc_ue;

  // KEY COMMANDS
  logic                              kd_we;
  logic [3:0]                        kd_idx;
  logic [31:0]                       kd_wdata;
  logic                              kd_allowed;
  logic                              cmd_we;
  key_op_e                           cmd_op;
  logic                              cmd_xts256;
  logic                              cmd_integrity;
  kid_t                              cmd_kid;
  logic                              cmd_allowed;
  key_sts_t                          key_sts;
  logic                              key_done;
  logic                              sw_req;
  kid_t                              sw_kid;
  logic                              sw_valid;
  logic                              sw_xts256;
  logic                              sw_integrity;
  key_t                              sw_k1;
  key_t                              sw_k2;
  key_t                              sw_k1d;
  mac_key_t                          sw_mac;
  kid_t                              info_kid;
  logic                              info_valid;
  logic                              info_xts256;
  logic                              info_integrity;
  logic [NUM_PORTS-1:0]              mac_fail;
  logic                              sw_ack;
  logic                              drain_done;
  port_cfg_t [NUM_PORTS-1:0]         port_cfg;

  // ADMISSION
  logic [NUM_PORTS-1:0]              rd_req_valid;
  rd_line_t [NUM_PORTS-1:0]          rd_req_line;
  logic [NUM_PORTS-1:0]              rd_grant;
  logic                              rd_adm_valid;
  logic                              rd_adm_port;
  rd_line_t                          rd_adm_line;
  rd_tag_t                           rd_adm_tag;
  logic [NUM_PORTS-1:0]              wr_req_valid;
  wr_line_t [NUM_PORTS-1:0]          wr_req_line;
  line_data_t [NUM_PORTS-1:0]        wr_req_data;
  line_mask_t [NUM_PORTS-1:0]        wr_req_mask;
  logic [NUM_PORTS-1:0]              wr_grant;
  logic                              wr_adm_valid;
  logic                              wr_adm_port;
  logic                              wr_adm_job;
  wr_line_t                          wr_adm_line;
  line_data_t                        wr_adm_data;
  line_mask_t                        wr_adm_mask;
  wr_tag_t                           wr_adm_tag;
  logic                              rd_adm_live;
  logic                              wr_adm_live;
  logic                              rmw_adm_live;
  rmw_tag_t                          rmw_adm_tag;
  wr_tag_t                           wr_pool_tag;

  // TWEAKS
  logic                              rt_start;
  rd_tag_t                           rt_start_tag;
  logic                              rt_valid;
  rd_tag_t                           rt_tag;
  block_t                            rt_t0;
  logic                              rt_ue;
  logic                              wt_soon;
  wr_tag_t                           wt_soon_tag;
  logic                              wt_valid;
  wr_tag_t                           wt_tag;
  line_data_t                        wt_tweak;
  logic                              wt_ue;
  logic                              wt_pass;
  logic [RD_TAGS-1:0]                rd_tweak_done;

  // LANES AND DOWNSTREAM
  logic [1:0]                        go_valid;
  wr_tag_t [1:0]                     go_tag;
  logic                              wk1_ue_valid;
  wr_tag_t                           wk1_ue_tag;
  logic                              wout_valid;
  wr_tag_t                           wout_tag;
  line_idx_t                         wout_line;
  line_data_t                        wout_data;
  logic [MAC_W-1:0]                  wout_mac;
  logic                              mkey_we;
  wr_tag_t                           mkey_tag;
  logic                              mac_read_valid;
  wr_tag_t                           mac_read_tag;
  logic                              mac_in_valid;
  line_data_t                        mac_in_text;
  kid_t                              mac_in_kid;
  line_idx_t                         mac_in_line;
  wob_slot_t                         mac_in_slot;
  logic                              mac_out_valid;
  wob_slot_t                         mac_out_slot;
  logic [MAC_W-1:0]                  mac_out;
  logic                              wout_ready;
  logic                              ar_valid;
  ds_id_t                            ar_id;
  addr_t                             ar_addr;
  logic                              ar_ready;
  logic                              ds_r_valid;
  ds_id_t                            ds_r_id;
  line_data_t                        ds_r_data;
  logic [MAC_W-1:0]                  ds_r_mac;
  logic                              ds_r_err;
  logic                              ds_b_valid;
  ds_id_t                            ds_b_id;
  logic                              ds_b_err;
  ds_kind_e                          ds_r_kind;
  logic                              rk1d_close;
  line_idx_t                         fetch_t0_line;
  logic                              beat_valid;
  logic                              beat_fetch;
  rd_tag_t                           beat_tag;
  logic                              beat_err;
  logic                              beat_integrity;
  kid_t                              beat_kid;
  line_idx_t                         beat_line;
  line_data_t                        beat_data;
  logic [MAC_W-1:0]                  beat_user;
  logic                              check_query_valid;
  logic                              check_query_fetch;
  rd_tag_t                           check_query_tag;
  err_cause_e                        check_cause;

  // READ-MODIFY-WRITE
  logic [RMW_TAGS-1:0]               rmw_go;
  logic                              fetch_valid;
  rmw_tag_t                          fetch_tag;
  line_idx_t                         fetch_line;
  logic                              fetch_take;
  logic                              fetch_t0_req;
  rmw_tag_t                          fetch_t0_tag;
  block_t                            fetch_t0;
  logic                              fetched_valid;
  rmw_tag_t                          fetched_tag;
  logic                              fetched_err;
  err_cause_e                        fetched_cause;
  line_data_t                        fetched_data;
  logic [RMW_TAGS-1:0]               merged_ready;
  logic                              merged_read_en;
  rmw_tag_t                          merged_read_tag;
  line_data_t                        merged_data;
  block_t                            merged_t0;
  logic                              rmw_fail_valid;
  rmw_tag_t                          rmw_fail_tag;
  err_cause_e                        rmw_fail_cause;

  // COMPLETIONS AND RELEASES
  logic                              lane_done_valid;
  rd_tag_t                           lane_done_tag;
  logic                              lane_done_err;
  line_data_t                        lane_done_data;
  logic                              trk_rd_done_valid;
  rd_tag_t                           trk_rd_done_tag;
  logic                              trk_rd_done_err;
  logic [1:0]                        rd_done_valid;
  rd_tag_t [1:0]                     rd_done_tag;
  logic [1:0]                        rd_done_err;
  logic [NUM_PORTS-1:0]              rdb_req;
  rd_tag_t [NUM_PORTS-1:0]           rdb_tag;
  logic [NUM_PORTS-1:0]              rdb_gnt;
  line_data_t                        rdb_data;
  logic [NUM_PORTS-1:0]              rd_free_valid;
  rd_tag_t [NUM_PORTS-1:0]           rd_free_tag;
  logic [NUM_PORTS-1:0]              rd_rel;
  logic [1:0]                        wr_done_valid;
  logic [1:0]                        wr_done_port;
  bslot_t [1:0]                      wr_done_bslot;
  logic [1:0]                        wr_done_err;
  logic [NUM_PORTS-1:0][1:0]         wr_rel_cnt;
  logic [NUM_PORTS-1:0][1:0]         rmw_rel_cnt;
  logic [1:0]                        job_rel_cnt;

  // READ-AFTER-WRITE FORWARDING
  logic                              fwd_enable;
  logic [NUM_PORTS-1:0]              rd_fwd;
  logic                              wdbf_req;
  wr_tag_t                           wdbf_wtag;
  rd_tag_t                           wdbf_rtag;
  logic                              fwd_line_valid;
  rd_tag_t                           fwd_line_tag;
  line_data_t                        fwd_line_data;
  logic                              kg_valid;
  wr_tag_t                           kg_tag;

  // RE-KEY JOB
  rekey_cfg_t                        rekey_cfg;
  rekey_share_t                      rekey_share;
  logic                              rekey_ctrl_valid;
  logic [3:0]                        rekey_ctrl;
  logic [REKEY_HOLE_W-1:0]           rekey_hole_index;
  rekey_status_t                     rekey_status;
  rekey_ptr_t                        rekey_ptr;
  line_idx_t                         rekey_fail_line;
  logic                              rekey_hole_valid;
  line_idx_t                         rekey_hole_line;
  logic [31:0]                       rekey_written;
  logic                              rekey_end;
  logic                              rekey_held;
  kid_t                              rekey_src;
  kid_t                              rekey_dst;
  cipher_e                           rekey_src_cipher;
  logic                              rekey_src_integrity;
  cipher_e                           rekey_dst_cipher;
  logic                              rekey_dst_integrity;
  logic                              job_valid;
  wr_line_t                          job_line;
  logic                              job_grant;
  logic                              job_done_valid;
  logic                              job_fail_valid;
  rmw_tag_t                          job_tag;
  logic [2*NUM_PORTS-1:0]            cand_valid;
  line_idx_t [2*NUM_PORTS-1:0]       cand_line;
  kid_t [2*NUM_PORTS-1:0]            cand_kid;
  logic [2*NUM_PORTS-1:0]            cand_remap;
  logic [2*NUM_PORTS-1:0]            cand_dst;
  logic [2*NUM_PORTS-1:0]            cand_wait;
  logic [2*NUM_PORTS-1:0]            cand_ptr_wait;

  // ERROR LOG SOURCES
  logic [ERR_SRCS-1:0]               err_valid;
  err_entry_t [ERR_SRCS-1:0]         err;
  logic [1:0]                        trk_err_valid;
  err_entry_t [1:0]                  trk_err;

  // GLUE
  assign rd_adm_live = rd_adm_valid && (rd_adm_line.err == ERR_NONE);
  assign wr_adm_live = wr_adm_valid && (wr_adm_line.err == ERR_NONE) && !wr_adm_line.noop;
  assign rmw_adm_live = wr_adm_live && wr_adm_line.rmw;
  assign ds_r_kind = ds_kind_e'(ds_r_id[DS_ID_W-1-:DS_KIND_W]);

  assign rd_done_valid = {trk_rd_done_valid, lane_done_valid};
  assign rd_done_tag = {trk_rd_done_tag, lane_done_tag};
  assign rd_done_err = {trk_rd_done_err, lane_done_err};

  assign err_valid[ERR_SRC_TRK_RD] = trk_err_valid[0];
  assign err[ERR_SRC_TRK_RD] = trk_err[0];
  assign err_valid[ERR_SRC_TRK_WR] = trk_err_valid[1];
  assign err[ERR_SRC_TRK_WR] = trk_err[1];

  // RE-KEY GLUE
  // The count is opened a cycle after the grant, which keeps the count adders off the grant
  // path. The epoch cannot flip in between, because no job grant is made from S-1 to S+1.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) job_open_r <= 1'b0;
    else job_open_r <= wr_adm_valid && wr_adm_job;
  end

  // A read counted by its intake that the remap then fails with KID_RANGE makes no key read,
  // so its open is dropped. Both arrive a cycle after the grant.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_remap_fail_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        rd_remap_fail_r[p] <= rd_grant[p] && (rd_req_line[p].err == ERR_NONE)
            && (rd_adm_line.err != ERR_NONE);
      end
    end
  end

  assign open[0] = intake_rd_open[0] && !rd_remap_fail_r[0];
  assign open[2] = intake_rd_open[1] && !rd_remap_fail_r[1];

  assign flag_kid[FLAG_SRC] = rekey_cfg.src;
  assign flag_kid[FLAG_DST] = rekey_cfg.dst;

  // Heads that failed at their handshake are never remapped
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      cand_valid[p] = rd_req_valid[p] && (rd_req_line[p].err == ERR_NONE);
      cand_line[p] = rd_req_line[p].line;
      cand_kid[p] = rd_req_line[p].kid;
      cand_valid[NUM_PORTS+p] = wr_req_valid[p] && (wr_req_line[p].err == ERR_NONE);
      cand_line[NUM_PORTS+p] = wr_req_line[p].line;
      cand_kid[NUM_PORTS+p] = wr_req_line[p].kid;
    end
  end

  ime_intake #(
    .IO_PORT(1'b0)
  ) u_intake0 (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_awid(i_s0_awid),
    .i_awaddr(i_s0_awaddr),
    .i_awlen(i_s0_awlen),
    .i_awsize(i_s0_awsize),
    .i_awburst(i_s0_awburst),
    .i_awuser(i_s0_awuser),
    .i_awvalid(i_s0_awvalid),
    .o_awready(o_s0_awready),
    .i_wdata(i_s0_wdata),
    .i_wstrb(i_s0_wstrb),
    .i_wlast(i_s0_wlast),
    .i_wvalid(i_s0_wvalid),
    .o_wready(o_s0_wready),
    .o_bid(o_s0_bid),
    .o_bresp(o_s0_bresp),
    .o_bvalid(o_s0_bvalid),
    .i_bready(i_s0_bready),
    .i_arid(i_s0_arid),
    .i_araddr(i_s0_araddr),
    .i_arlen(i_s0_arlen),
    .i_arsize(i_s0_arsize),
    .i_arburst(i_s0_arburst),
    .i_aruser(i_s0_aruser),
    .i_arvalid(i_s0_arvalid),
    .o_arready(o_s0_arready),
    .o_rid(o_s0_rid),
    .o_rdata(o_s0_rdata),
    .o_rresp(o_s0_rresp),
    .o_rlast(o_s0_rlast),
    .o_rvalid(o_s0_rvalid),
    .i_rready(i_s0_rready),
    .i_scrub_done(scrub_done),
    .i_hs_block(bank_stall),
    .i_kid_lo(port_cfg[0].kid_lo),
    .i_kid_hi(port_cfg[0].kid_hi),
    .o_ar_kid(flag_kid[0]),
    .i_ar_kid_valid(flag_valid[0]),
    .i_ar_kid_xts256(flag_xts256[0]),
    .i_ar_kid_integrity(flag_integrity[0]),
    .o_aw_kid(flag_kid[1]),
    .i_aw_kid_valid(flag_valid[1]),
    .i_aw_kid_xts256(flag_xts256[1]),
    .i_aw_kid_integrity(flag_integrity[1]),
    .i_epoch(epoch),
    .o_rd_open(intake_rd_open[0]),
    .o_rd_open_epoch(open_epoch[0]),
    .o_wr_open(open[1]),
    .o_wr_open_epoch(open_epoch[1]),
    .i_switch(sw_ack),
    .i_switch_kid(sw_kid),
    .o_old_pending(old_pending[0]),
    .o_rd_valid(rd_req_valid[0]),
    .o_rd_line(rd_req_line[0]),
    .i_rd_grant(rd_grant[0]),
    .i_rd_tag(rd_adm_tag),
    .o_wr_valid(wr_req_valid[0]),
    .o_wr_line(wr_req_line[0]),
    .o_wr_data(wr_req_data[0]),
    .o_wr_mask(wr_req_mask[0]),
    .i_wr_grant(wr_grant[0]),
    .i_rd_done_valid(rd_done_valid),
    .i_rd_done_tag(rd_done_tag),
    .i_rd_done_err(rd_done_err),
    .i_rd_done_data(lane_done_data),
    .o_rdb_req(rdb_req[0]),
    .o_rdb_tag(rdb_tag[0]),
    .i_rdb_gnt(rdb_gnt[0]),
    .i_rdb_data(rdb_data),
    .o_rd_free_valid(rd_free_valid[0]),
    .o_rd_free_tag(rd_free_tag[0]),
    .i_wr_done_valid(wr_done_valid),
    .i_wr_done_port(wr_done_port),
    .i_wr_done_bslot(wr_done_bslot),
    .i_wr_done_err(wr_done_err)
  );

  ime_intake #(
    .IO_PORT(1'b1)
  ) u_intake1 (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_awid(i_s1_awid),
    .i_awaddr(i_s1_awaddr),
    .i_awlen(i_s1_awlen),
    .i_awsize(i_s1_awsize),
    .i_awburst(i_s1_awburst),
    .i_awuser(i_s1_awuser),
    .i_awvalid(i_s1_awvalid),
    .o_awready(o_s1_awready),
    .i_wdata(i_s1_wdata),
    .i_wstrb(i_s1_wstrb),
    .i_wlast(i_s1_wlast),
    .i_wvalid(i_s1_wvalid),
    .o_wready(o_s1_wready),
    .o_bid(o_s1_bid),
    .o_bresp(o_s1_bresp),
    .o_bvalid(o_s1_bvalid),
    .i_bready(i_s1_bready),
    .i_arid(i_s1_arid),
    .i_araddr(i_s1_araddr),
    .i_arlen(i_s1_arlen),
    .i_arsize(i_s1_arsize),
    .i_arburst(i_s1_arburst),
    .i_aruser(i_s1_aruser),
    .i_arvalid(i_s1_arvalid),
    .o_arready(o_s1_arready),
    .o_rid(o_s1_rid),
    .o_rdata(o_s1_rdata),
    .o_rresp(o_s1_rresp),
    .o_rlast(o_s1_rlast),
    .o_rvalid(o_s1_rvalid),
    .i_rready(i_s1_rready),
    .i_scrub_done(scrub_done),
    .i_hs_block(bank_stall),
    .i_kid_lo(port_cfg[1].kid_lo),
    .i_kid_hi(port_cfg[1].kid_hi),
    .o_ar_kid(flag_kid[2]),
    .i_ar_kid_valid(flag_valid[2]),
    .i_ar_kid_xts256(flag_xts256[2]),
    .i_ar_kid_integrity(flag_integrity[2]),
    .o_aw_kid(flag_kid[3]),
    .i_aw_kid_valid(flag_valid[3]),
    .i_aw_kid_xts256(flag_xts256[3]),
    .i_aw_kid_integrity(flag_integrity[3]),
    .i_epoch(epoch),
    .o_rd_open(intake_rd_open[1]),
    .o_rd_open_epoch(open_epoch[2]),
    .o_wr_open(open[3]),
    .o_wr_open_epoch(open_epoch[3]),
    .i_switch(sw_ack),
    .i_switch_kid(sw_kid),
    .o_old_pending(old_pending[1]),
    .o_rd_valid(rd_req_valid[1]),
    .o_rd_line(rd_req_line[1]),
    .i_rd_grant(rd_grant[1]),
    .i_rd_tag(rd_adm_tag),
    .o_wr_valid(wr_req_valid[1]),
    .o_wr_line(wr_req_line[1]),
    .o_wr_data(wr_req_data[1]),
    .o_wr_mask(wr_req_mask[1]),
    .i_wr_grant(wr_grant[1]),
    .i_rd_done_valid(rd_done_valid),
    .i_rd_done_tag(rd_done_tag),
    .i_rd_done_err(rd_done_err),
    .i_rd_done_data(lane_done_data),
    .o_rdb_req(rdb_req[1]),
    .o_rdb_tag(rdb_tag[1]),
    .i_rdb_gnt(rdb_gnt[1]),
    .i_rdb_data(rdb_data),
    .o_rd_free_valid(rd_free_valid[1]),
    .o_rd_free_tag(rd_free_tag[1]),
    .i_wr_done_valid(wr_done_valid),
    .i_wr_done_port(wr_done_port),
    .i_wr_done_bslot(wr_done_bslot),
    .i_wr_done_err(wr_done_err)
  );

  ime_regulator u_regulator (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cfg(port_cfg),
    .i_bank_stall(bank_stall),
    .i_rd_valid(rd_req_valid),
    .i_rd_line(rd_req_line),
    .o_rd_grant(rd_grant),
    .o_rd_adm_valid(rd_adm_valid),
    .o_rd_adm_port(rd_adm_port),
    .o_rd_adm_line(rd_adm_line),
    .i_wr_valid(wr_req_valid),
    .i_wr_line(wr_req_line),
    .i_wr_data(wr_req_data),
    .i_wr_mask(wr_req_mask),
    .o_wr_grant(wr_grant),
    .o_wr_adm_valid(wr_adm_valid),
    .o_wr_adm_port(wr_adm_port),
    .o_wr_adm_job(wr_adm_job),
    .o_wr_adm_line(wr_adm_line),
    .o_wr_adm_data(wr_adm_data),
    .o_wr_adm_mask(wr_adm_mask),
    .i_job_valid(job_valid),
    .i_job_line(job_line),
    .i_job_share(rekey_share),
    .o_job_grant(job_grant),
    .i_remap(cand_remap),
    .i_remap_dst(cand_dst),
    .i_remap_wait(cand_wait),
    .i_remap_ptr_wait(cand_ptr_wait),
    .i_rekey_src(rekey_src),
    .i_rekey_dst(rekey_dst),
    .i_src_cipher(rekey_src_cipher),
    .i_src_integrity(rekey_src_integrity),
    .i_dst_cipher(rekey_dst_cipher),
    .i_dst_integrity(rekey_dst_integrity),
    .i_rd_rel(rd_rel),
    .i_wr_rel_cnt(wr_rel_cnt),
    .i_rmw_rel_cnt(rmw_rel_cnt),
    .i_job_rel_cnt(job_rel_cnt)
  );

  ime_rekey u_rekey (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cfg(rekey_cfg),
    .i_share(rekey_share),
    .i_ctrl_valid(rekey_ctrl_valid),
    .i_ctrl(rekey_ctrl),
    .i_hole_index(rekey_hole_index),
    .o_status(rekey_status),
    .o_ptr(rekey_ptr),
    .o_fail_line(rekey_fail_line),
    .o_hole_valid(rekey_hole_valid),
    .o_hole_line(rekey_hole_line),
    .o_written(rekey_written),
    .o_end(rekey_end),
    .o_held(rekey_held),
    .o_src(rekey_src),
    .o_dst(rekey_dst),
    .i_key_busy(key_sts.busy),
    .i_key_busy_kid(key_sts.kid),
    .i_src_valid(flag_valid[FLAG_SRC]),
    .i_src_cipher(cipher_of(rekey_cfg.src, flag_xts256[FLAG_SRC])),
    .i_src_integrity(flag_integrity[FLAG_SRC]),
    .i_dst_valid(flag_valid[FLAG_DST]),
    .i_dst_cipher(cipher_of(rekey_cfg.dst, flag_xts256[FLAG_DST])),
    .i_dst_integrity(flag_integrity[FLAG_DST]),
    .i_epoch(epoch),
    .i_bank_stall_early(bank_stall_early),
    .o_req_valid(job_valid),
    .o_req_line(job_line),
    .i_grant(job_grant),
    .i_grant_tag(rmw_adm_tag),
    .i_done_valid(job_done_valid),
    .i_done_tag(job_tag),
    .i_fail_valid(job_fail_valid),
    .i_fail_tag(job_tag),
    .i_cand_valid(cand_valid),
    .i_cand_line(cand_line),
    .i_cand_kid(cand_kid),
    .o_cand_remap(cand_remap),
    .o_cand_dst(cand_dst),
    .o_cand_wait(cand_wait),
    .o_cand_ptr_wait(cand_ptr_wait),
    .o_src_cipher(rekey_src_cipher),
    .o_src_integrity(rekey_src_integrity),
    .o_dst_cipher(rekey_dst_cipher),
    .o_dst_integrity(rekey_dst_integrity)
  );

  // The key store loads the shadow key ID only at the end of S+1, so the CAM's flag clear in S+1 takes
  // the switched key ID from the key unit, which holds it through the switch
  assign cam_shadow_kid = sw_ack ? sw_kid : shadow_kid;

  ime_tracker u_tracker (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_rd_adm_valid(rd_adm_valid),
    .i_rd_adm_port(rd_adm_port),
    .i_rd_adm_line(rd_adm_line),
    .o_rd_adm_tag(rd_adm_tag),
    .i_wr_adm_valid(wr_adm_valid),
    .i_wr_adm_port(wr_adm_port),
    .i_wr_adm_line(wr_adm_line),
    .o_wr_adm_tag(wr_adm_tag),
    .o_rmw_adm_tag(rmw_adm_tag),
    .o_wr_pool_tag(wr_pool_tag),
    .i_fwd_enable(fwd_enable),
    .i_key_epoch(epoch),
    .i_shadow_live(shadow_live),
    .i_shadow_kid(cam_shadow_kid),
    .i_switch(sw_ack),
    .i_kg_valid(kg_valid),
    .i_kg_tag(kg_tag),
    .o_wdbf_req(wdbf_req),
    .o_wdbf_wtag(wdbf_wtag),
    .o_wdbf_rtag(wdbf_rtag),
    .o_rd_fwd(rd_fwd),
    .i_rt_start(rt_start),
    .i_rt_start_tag(rt_start_tag),
    .i_rt_valid(rt_valid),
    .i_rt_tag(rt_tag),
    .i_rt_ue(rt_ue),
    .i_wt_valid(wt_valid),
    .i_wt_tag(wt_tag),
    .i_wt_ue(wt_ue),
    .i_wt_pass(wt_pass),
    .o_rd_tweak_done(rd_tweak_done),
    .o_go_valid(go_valid),
    .o_go_tag(go_tag),
    .i_wk1_ue_valid(wk1_ue_valid),
    .i_wk1_ue_tag(wk1_ue_tag),
    .o_rmw_go(rmw_go),
    .i_fetch_valid(fetch_valid),
    .i_fetch_tag(fetch_tag),
    .i_fetch_line(fetch_line),
    .o_fetch_take(fetch_take),
    .i_rmw_fail_valid(rmw_fail_valid),
    .i_rmw_fail_tag(rmw_fail_tag),
    .i_rmw_fail_cause(rmw_fail_cause),
    .o_ar_valid(ar_valid),
    .o_ar_id(ar_id),
    .o_ar_addr(ar_addr),
    .i_ar_ready(ar_ready),
    .i_r_valid(ds_r_valid),
    .i_r_id(ds_r_id),
    .i_b_valid(ds_b_valid),
    .i_b_id(ds_b_id),
    .i_b_err(ds_b_err),
    .o_rd_done_valid(trk_rd_done_valid),
    .o_rd_done_tag(trk_rd_done_tag),
    .o_rd_done_err(trk_rd_done_err),
    .o_wr_done_valid(wr_done_valid),
    .o_wr_done_port(wr_done_port),
    .o_wr_done_bslot(wr_done_bslot),
    .o_wr_done_err(wr_done_err),
    .o_job_done_valid(job_done_valid),
    .o_job_fail_valid(job_fail_valid),
    .o_job_tag(job_tag),
    .i_rd_free_valid(rd_free_valid),
    .i_rd_free_tag(rd_free_tag),
    .o_rd_rel(rd_rel),
    .o_wr_rel_cnt(wr_rel_cnt),
    .o_rmw_rel_cnt(rmw_rel_cnt),
    .o_job_rel_cnt(job_rel_cnt),
    .o_close_valid(close_valid),
    .o_close_epoch(close_epoch),
    .o_err_valid(trk_err_valid),
    .o_err(trk_err)
  );

  ime_tweak_engine u_tweak_engine (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cg_enable(cg_enable),
    .i_test_en(i_test_en),
    .i_rd_valid(rd_adm_live),
    .i_rd_tag(rd_adm_tag),
    .i_rd_kid(rd_adm_line.kid),
    .i_rd_epoch(rd_adm_line.epoch),
    .i_rd_cipher(rd_adm_line.cipher),
    .i_rd_line(rd_adm_line.line),
    .i_wr_valid(wr_adm_live),
    .i_wr_tag(wr_adm_tag),
    .i_wr_kid(wr_adm_line.src_kid),
    .i_wr_epoch(wr_adm_line.src_epoch),
    .i_wr_cipher(wr_adm_line.src_cipher),
    .i_wr_line(wr_adm_line.line),
    .i_wr_job(wr_adm_line.job),
    .i_wr_dst_kid(wr_adm_line.kid),
    .i_wr_dst_epoch(wr_adm_line.epoch),
    .i_wr_dst_cipher(wr_adm_line.cipher),
    .o_rk2_req(lk_req[BANK_RK2]),
    .o_rk2_kid(lk_kid[BANK_RK2]),
    .o_rk2_epoch(lk_epoch[BANK_RK2]),
    .i_rk2_valid(lk_valid[BANK_RK2]),
    .i_rk2_key(lk_key[BANK_RK2]),
    .i_rk2_ue(lk_ue[BANK_RK2]),
    .o_wk2_req(lk_req[BANK_WK2]),
    .o_wk2_kid(lk_kid[BANK_WK2]),
    .o_wk2_epoch(lk_epoch[BANK_WK2]),
    .i_wk2_valid(lk_valid[BANK_WK2]),
    .i_wk2_key(lk_key[BANK_WK2]),
    .i_wk2_ue(lk_ue[BANK_WK2]),
    .o_rt_start(rt_start),
    .o_rt_start_tag(rt_start_tag),
    .o_rt_valid(rt_valid),
    .o_rt_tag(rt_tag),
    .o_rt_t0(rt_t0),
    .o_rt_ue(rt_ue),
    .o_wt_soon(wt_soon),
    .o_wt_soon_tag(wt_soon_tag),
    .o_wt_valid(wt_valid),
    .o_wt_tag(wt_tag),
    .o_wt_tweak(wt_tweak),
    .o_wt_ue(wt_ue),
    .o_wt_pass(wt_pass)
  );
  assign lk_close[BANK_RK2] = 1'b0;
  assign lk_close[BANK_WK2] = 1'b0;

  ime_write_lanes u_write_lanes (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cg_enable(cg_enable),
    .i_test_en(i_test_en),
    .i_adm_valid(wr_adm_live),
    .i_adm_rmw(wr_adm_line.rmw),
    .i_adm_tag(wr_adm_tag),
    .i_adm_wr_tag(wr_pool_tag),
    .i_adm_rmw_tag(rmw_adm_tag),
    .i_adm_kid(wr_adm_line.kid),
    .i_adm_epoch(wr_adm_line.epoch),
    .i_adm_cipher(wr_adm_line.cipher),
    .i_adm_integrity(wr_adm_line.integrity),
    .i_adm_line(wr_adm_line.line),
    .i_adm_data(wr_adm_data),
    .i_wdbf_req(wdbf_req),
    .i_wdbf_wtag(wdbf_wtag),
    .i_wdbf_rtag(wdbf_rtag),
    .o_fwd_valid(fwd_line_valid),
    .o_fwd_tag(fwd_line_tag),
    .o_fwd_data(fwd_line_data),
    .i_wt_soon(wt_soon),
    .i_wt_soon_tag(wt_soon_tag),
    .i_wt_valid(wt_valid),
    .i_wt_tag(wt_tag),
    .i_wt_tweak(wt_tweak),
    .i_wt_ue(wt_ue),
    .i_go_valid(go_valid),
    .i_go_tag(go_tag),
    .i_rmw_ready(merged_ready),
    .o_rmw_read_en(merged_read_en),
    .o_rmw_read_tag(merged_read_tag),
    .i_rmw_data(merged_data),
    .i_rmw_t0(merged_t0),
    .i_bank_stall_early(bank_stall_early),
    .o_wk1_req(lk_req[BANK_WK1]),
    .o_wk1_kid(lk_kid[BANK_WK1]),
    .o_wk1_epoch(lk_epoch[BANK_WK1]),
    .i_wk1_valid(lk_valid[BANK_WK1]),
    .i_wk1_key(lk_key[BANK_WK1]),
    .i_wk1_ue(lk_ue[BANK_WK1]),
    .o_ue_valid(wk1_ue_valid),
    .o_ue_tag(wk1_ue_tag),
    .o_kg_valid(kg_valid),
    .o_kg_tag(kg_tag),
    .o_wmac_req(lk_req[BANK_WMAC]),
    .i_wmac_valid(lk_valid[BANK_WMAC]),
    .i_wmac_ue(lk_ue[BANK_WMAC]),
    .o_mkey_we(mkey_we),
    .o_mkey_tag(mkey_tag),
    .o_mac_read_valid(mac_read_valid),
    .o_mac_read_tag(mac_read_tag),
    .o_mac_valid(mac_in_valid),
    .o_mac_text(mac_in_text),
    .o_mac_kid(mac_in_kid),
    .o_mac_line(mac_in_line),
    .o_mac_slot(mac_in_slot),
    .i_mac_valid(mac_out_valid),
    .i_mac_slot(mac_out_slot),
    .i_mac(mac_out),
    .o_out_valid(wout_valid),
    .o_out_tag(wout_tag),
    .o_out_line(wout_line),
    .o_out_data(wout_data),
    .o_out_mac(wout_mac),
    .i_out_ready(wout_ready)
  );
  assign lk_close[BANK_WK1] = 1'b1;

  // W-MAC goes out with W-K1 and does not close the epoch count.
  assign lk_kid[BANK_WMAC] = lk_kid[BANK_WK1];
  assign lk_epoch[BANK_WMAC] = lk_epoch[BANK_WK1];
  assign lk_close[BANK_WMAC] = 1'b0;

  ime_mac_gen u_mac_gen (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cg_enable(cg_enable),
    .i_test_en(i_test_en),
    .i_key_we(mkey_we),
    .i_key_tag(mkey_tag),
    .i_key(lk_key[BANK_WMAC]),
    .i_read_valid(mac_read_valid),
    .i_read_tag(mac_read_tag),
    .i_valid(mac_in_valid),
    .i_text(mac_in_text),
    .i_kid(mac_in_kid),
    .i_line(mac_in_line),
    .i_slot(mac_in_slot),
    .o_valid(mac_out_valid),
    .o_slot(mac_out_slot),
    .o_mac(mac_out)
  );

  ime_read_lanes u_read_lanes (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cg_enable(cg_enable),
    .i_test_en(i_test_en),
    .i_adm_valid(rd_adm_valid),
    .i_adm_tag(rd_adm_tag),
    .i_adm_port(rd_adm_port),
    .i_adm_kid(rd_adm_line.kid),
    .i_adm_epoch(rd_adm_line.epoch),
    .i_adm_cipher(rd_adm_line.cipher),
    .i_adm_integrity(rd_adm_line.integrity),
    .i_adm_line(rd_adm_line.line),
    .i_rt_valid(rt_valid),
    .i_rt_tag(rt_tag),
    .i_rt_t0(rt_t0),
    .i_fwd_valid(fwd_line_valid),
    .i_fwd_tag(fwd_line_tag),
    .i_fwd_data(fwd_line_data),
    .i_rmw_adm_valid(rmw_adm_live),
    .i_rmw_adm_tag(rmw_adm_tag),
    .i_rmw_adm_job(wr_adm_line.job),
    .i_rmw_adm_kid(wr_adm_line.src_kid),
    .i_rmw_adm_epoch(wr_adm_line.src_epoch),
    .i_rmw_adm_cipher(wr_adm_line.src_cipher),
    .i_rmw_adm_integrity(wr_adm_line.src_integrity),
    .i_r_valid(ds_r_valid && (ds_r_kind inside {DS_KIND_READ, DS_KIND_RMW})),
    .i_r_fetch(ds_r_kind == DS_KIND_RMW),
    .i_r_tag(ds_r_id[RD_TAG_W-1:0]),
    .i_r_data(ds_r_data),
    .i_r_mac(ds_r_mac),
    .i_r_err(ds_r_err),
    .o_rk1d_req(lk_req[BANK_RK1D]),
    .o_rk1d_kid(lk_kid[BANK_RK1D]),
    .o_rk1d_epoch(lk_epoch[BANK_RK1D]),
    .o_rk1d_close(rk1d_close),
    .i_rk1d_valid(lk_valid[BANK_RK1D]),
    .i_rk1d_key(lk_key[BANK_RK1D]),
    .i_rk1d_ue(lk_ue[BANK_RK1D]),
    .o_rmac_req(lk_req[BANK_RMAC]),
    .o_rmac_kid(lk_kid[BANK_RMAC]),
    .o_rmac_epoch(lk_epoch[BANK_RMAC]),
    .i_rmac_valid(lk_valid[BANK_RMAC]),
    .i_rmac_ue(lk_ue[BANK_RMAC]),
    .o_t0_req(fetch_t0_req),
    .o_t0_tag(fetch_t0_tag),
    .i_fetch_t0(fetch_t0),
    .i_fetch_line(fetch_t0_line),
    .o_beat_valid(beat_valid),
    .o_beat_fetch(beat_fetch),
    .o_beat_tag(beat_tag),
    .o_beat_err(beat_err),
    .o_beat_integrity(beat_integrity),
    .o_beat_kid(beat_kid),
    .o_beat_line(beat_line),
    .o_beat_data(beat_data),
    .o_beat_mac(beat_user),
    .o_query_valid(check_query_valid),
    .o_query_fetch(check_query_fetch),
    .o_query_tag(check_query_tag),
    .i_cause(check_cause),
    .o_fetch_valid(fetched_valid),
    .o_fetch_tag(fetched_tag),
    .o_fetch_err(fetched_err),
    .o_fetch_cause(fetched_cause),
    .o_fetch_data(fetched_data),
    .o_done_valid(lane_done_valid),
    .o_done_tag(lane_done_tag),
    .o_done_err(lane_done_err),
    .o_done_data(lane_done_data),
    .i_rdb_req(rdb_req),
    .i_rdb_tag(rdb_tag),
    .o_rdb_gnt(rdb_gnt),
    .o_rdb_data(rdb_data),
    .o_err_valid(err_valid[ERR_SRC_RD_LANES]),
    .o_err(err[ERR_SRC_RD_LANES]),
    .o_mac_fail(mac_fail)
  );
  assign lk_close[BANK_RK1D] = rk1d_close;

  ime_mac_check u_mac_check (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cg_enable(cg_enable),
    .i_test_en(i_test_en),
    .i_beat_valid(beat_valid),
    .i_beat_fetch(beat_fetch),
    .i_beat_tag(beat_tag),
    .i_beat_err(beat_err),
    .i_beat_integrity(beat_integrity),
    .i_beat_kid(beat_kid),
    .i_beat_line(beat_line),
    .i_beat_data(beat_data),
    .i_beat_mac(beat_user),
    .i_rk1d_valid(lk_valid[BANK_RK1D]),
    .i_rk1d_ue(lk_ue[BANK_RK1D]),
    .i_rmac_valid(lk_valid[BANK_RMAC]),
    .i_rmac_key(mac_key_t'(lk_key[BANK_RMAC])),
    .i_rmac_ue(lk_ue[BANK_RMAC]),
    .i_query_valid(check_query_valid),
    .i_query_fetch(check_query_fetch),
    .i_query_tag(check_query_tag),
    .o_cause(check_cause)
  );

  assign lk_close[BANK_RMAC]  = 1'b0;

  ime_rmw_engine u_rmw_engine (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_adm_valid(rmw_adm_live),
    .i_adm_tag(rmw_adm_tag),
    .i_adm_line(wr_adm_line.line),
    .i_adm_data(wr_adm_data),
    .i_adm_mask(wr_adm_mask),
    .i_adm_job(wr_adm_line.job),
    .i_wt_valid(wt_valid),
    .i_wt_tag(wt_tag),
    .i_wt_t0(wt_tweak[BLOCK_W-1:0]),
    .i_wt_ue(wt_ue),
    .i_wt_pass(wt_pass),
    .i_go(rmw_go),
    .o_fetch_valid(fetch_valid),
    .o_fetch_tag(fetch_tag),
    .o_fetch_line(fetch_line),
    .i_fetch_take(fetch_take),
    .i_t0_req(fetch_t0_req),
    .i_t0_tag(fetch_t0_tag),
    .o_t0(fetch_t0),
    .o_t0_line(fetch_t0_line),
    .i_fetched_valid(fetched_valid),
    .i_fetched_tag(fetched_tag),
    .i_fetched_err(fetched_err),
    .i_fetched_cause(fetched_cause),
    .i_fetched_data(fetched_data),
    .o_ready(merged_ready),
    .i_read_en(merged_read_en),
    .i_read_tag(merged_read_tag),
    .o_read_data(merged_data),
    .o_read_t0(merged_t0),
    .o_fail_valid(rmw_fail_valid),
    .o_fail_tag(rmw_fail_tag),
    .o_fail_cause(rmw_fail_cause)
  );

  ime_ds_port u_ds_port (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_ar_valid(ar_valid),
    .i_ar_id(ar_id),
    .i_ar_addr(ar_addr),
    .o_ar_ready(ar_ready),
    .i_w_valid(wout_valid),
    .i_w_tag(wout_tag),
    .i_w_line(wout_line),
    .i_w_data(wout_data),
    .i_w_mac(wout_mac),
    .o_w_ready(wout_ready),
    .o_m_awid(o_m_awid),
    .o_m_awaddr(o_m_awaddr),
    .o_m_awlen(o_m_awlen),
    .o_m_awsize(o_m_awsize),
    .o_m_awburst(o_m_awburst),
    .o_m_awvalid(o_m_awvalid),
    .i_m_awready(i_m_awready),
    .o_m_wdata(o_m_wdata),
    .o_m_wstrb(o_m_wstrb),
    .o_m_wlast(o_m_wlast),
    .o_m_wuser(o_m_wuser),
    .o_m_wvalid(o_m_wvalid),
    .i_m_wready(i_m_wready),
    .i_m_bid(i_m_bid),
    .i_m_bresp(i_m_bresp),
    .i_m_bvalid(i_m_bvalid),
    .o_m_bready(o_m_bready),
    .o_m_arid(o_m_arid),
    .o_m_araddr(o_m_araddr),
    .o_m_arlen(o_m_arlen),
    .o_m_arsize(o_m_arsize),
    .o_m_arburst(o_m_arburst),
    .o_m_arvalid(o_m_arvalid),
    .i_m_arready(i_m_arready),
    .i_m_rid(i_m_rid),
    .i_m_rdata(i_m_rdata),
    .i_m_ruser(i_m_ruser),
    .i_m_rresp(i_m_rresp),
    .i_m_rlast(i_m_rlast),
    .i_m_rvalid(i_m_rvalid),
    .o_m_rready(o_m_rready),
    .i_rd_tweak_done(rd_tweak_done),
    .i_bank_stall_early(bank_stall_early),
    .o_r_valid(ds_r_valid),
    .o_r_id(ds_r_id),
    .o_r_data(ds_r_data),
    .o_r_mac(ds_r_mac),
    .o_r_err(ds_r_err),
    .o_b_valid(ds_b_valid),
    .o_b_id(ds_b_id),
    .o_b_err(ds_b_err),
    .o_err_valid(err_valid[ERR_SRC_DS]),
    .o_err(err[ERR_SRC_DS])
  );

  ime_key_store #(
    .FLAGS(FLAGS)
  ) u_key_store (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .o_scrub_done(scrub_done),
    .i_flag_kid(flag_kid),
    .o_flag_valid(flag_valid),
    .o_flag_xts256(flag_xts256),
    .o_flag_integrity(flag_integrity),
    .o_epoch(epoch),
    .i_info_kid(info_kid),
    .o_info_valid(info_valid),
    .o_info_xts256(info_xts256),
    .o_info_integrity(info_integrity),
    .i_open(open),
    .i_open_epoch(open_epoch),
    .i_job_open(job_open_r),
    .i_old_pending(old_pending != '0),
    .i_lk_req(lk_req),
    .i_lk_kid(lk_kid),
    .i_lk_epoch(lk_epoch),
    .i_lk_close(lk_close),
    .o_lk_valid(lk_valid),
    .o_lk_key(lk_key),
    .o_lk_ue(lk_ue),
    .i_close_valid(close_valid),
    .i_close_epoch(close_epoch),
    .o_bank_stall(bank_stall),
    .o_bank_stall_early(bank_stall_early),
    .i_sw_req(sw_req),
    .i_sw_kid(sw_kid),
    .i_sw_valid(sw_valid),
    .i_sw_xts256(sw_xts256),
    .i_sw_integrity(sw_integrity),
    .i_sw_k1(sw_k1),
    .i_sw_k2(sw_k2),
    .i_sw_k1d(sw_k1d),
    .i_sw_mac(sw_mac),
    .o_sw_ack(sw_ack),
    .o_shadow_live(shadow_live),
    .o_shadow_kid(shadow_kid),
    .o_drain_done(drain_done),
    .o_ecc_ce(ecc_ce),
    .o_ecc_ue(ecc_ue)
  );

  ime_key_unit u_key_unit (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cg_enable(cg_enable),
    .i_test_en(i_test_en),
    .i_kd_we(kd_we),
    .i_kd_idx(kd_idx),
    .i_kd_wdata(kd_wdata),
    .o_kd_allowed(kd_allowed),
    .i_cmd_we(cmd_we),
    .i_cmd_op(cmd_op),
    .i_cmd_xts256(cmd_xts256),
    .i_cmd_integrity(cmd_integrity),
    .i_cmd_kid(cmd_kid),
    .o_cmd_allowed(cmd_allowed),
    .o_sts(key_sts),
    .o_done_pulse(key_done),
    .i_rekey_held(rekey_held),
    .i_rekey_src(rekey_src),
    .i_rekey_dst(rekey_dst),
    .i_ent_valid(i_ent_valid),
    .i_ent_data(i_ent_data),
    .o_ent_ready(o_ent_ready),
    .i_scrub_done(scrub_done),
    .o_sw_req(sw_req),
    .o_sw_kid(sw_kid),
    .o_sw_valid(sw_valid),
    .o_sw_xts256(sw_xts256),
    .o_sw_integrity(sw_integrity),
    .o_sw_k1(sw_k1),
    .o_sw_k2(sw_k2),
    .o_sw_k1d(sw_k1d),
    .o_sw_mac(sw_mac),
    .i_sw_ack(sw_ack),
    .i_drain_done(drain_done)
  );

  ime_csr u_csr (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_psel(i_psel),
    .i_penable(i_penable),
    .i_pwrite(i_pwrite),
    .i_paddr(i_paddr),
    .i_pwdata(i_pwdata),
    .i_pstrb(i_pstrb),
    .o_prdata(o_prdata),
    .o_pready(o_pready),
    .o_pslverr(o_pslverr),
    .o_irq(o_irq),
    .o_kd_we(kd_we),
    .o_kd_idx(kd_idx),
    .o_kd_wdata(kd_wdata),
    .i_kd_allowed(kd_allowed),
    .o_cmd_we(cmd_we),
    .o_cmd_op(cmd_op),
    .o_cmd_xts256(cmd_xts256),
    .o_cmd_integrity(cmd_integrity),
    .o_cmd_kid(cmd_kid),
    .i_cmd_allowed(cmd_allowed),
    .i_key_sts(key_sts),
    .i_key_done(key_done),
    .o_info_kid(info_kid),
    .i_info_valid(info_valid),
    .i_info_xts256(info_xts256),
    .i_info_integrity(info_integrity),
    .o_port_cfg(port_cfg),
    .i_scrub_done(scrub_done),
    .i_err_valid(err_valid),
    .i_err(err),
    .i_ecc_ce(ecc_ce),
    .i_ecc_ue(ecc_ue),
    .i_rd_line(rd_grant),
    .i_wr_line(wr_grant),
    .i_mac_fail(mac_fail),
    .o_fwd_enable(fwd_enable),
    .o_cg_enable(cg_enable),
    .i_rd_fwd(rd_fwd),
    .o_rekey_cfg(rekey_cfg),
    .o_rekey_share(rekey_share),
    .o_rekey_ctrl_valid(rekey_ctrl_valid),
    .o_rekey_ctrl(rekey_ctrl),
    .o_rekey_hole_index(rekey_hole_index),
    .i_rekey_status(rekey_status),
    .i_rekey_ptr(rekey_ptr),
    .i_rekey_fail_line(rekey_fail_line),
    .i_rekey_hole_valid(rekey_hole_valid),
    .i_rekey_hole_line(rekey_hole_line),
    .i_rekey_written(rekey_written),
    .i_rekey_end(rekey_end),
    .i_rekey_held(rekey_held)
  );

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // UPSTREAM CHANNELS AS ARRAYS
  logic   [NUM_PORTS-1:0]                  up_arvalid;
  logic   [NUM_PORTS-1:0]                  up_arready;
  up_id_t [NUM_PORTS-1:0]                  up_arid;
  logic   [NUM_PORTS-1:0][  AXI_LEN_W-1:0] up_arlen;
  logic   [NUM_PORTS-1:0]                  up_awvalid;
  logic   [NUM_PORTS-1:0]                  up_awready;
  up_id_t [NUM_PORTS-1:0]                  up_awid;
  logic   [NUM_PORTS-1:0]                  up_wvalid;
  logic   [NUM_PORTS-1:0]                  up_wready;
  logic   [NUM_PORTS-1:0]                  up_wlast;
  logic   [NUM_PORTS-1:0]                  up_rvalid;
  logic   [NUM_PORTS-1:0]                  up_rready;
  up_id_t [NUM_PORTS-1:0]                  up_rid;
  logic   [NUM_PORTS-1:0]                  up_rlast;
  logic   [NUM_PORTS-1:0][ AXI_RESP_W-1:0] up_rresp;
  logic   [NUM_PORTS-1:0]                  up_bvalid;
  logic   [NUM_PORTS-1:0]                  up_bready;
  up_id_t [NUM_PORTS-1:0]                  up_bid;
  logic   [NUM_PORTS-1:0][ AXI_RESP_W-1:0] up_bresp;

  assign up_arvalid = {i_s1_arvalid, i_s0_arvalid};
  assign up_arready = {o_s1_arready, o_s0_arready};
  assign up_arid    = {i_s1_arid, i_s0_arid};
  assign up_arlen   = {i_s1_arlen, i_s0_arlen};
  assign up_awvalid = {i_s1_awvalid, i_s0_awvalid};
  assign up_awready = {o_s1_awready, o_s0_awready};
  assign up_awid    = {i_s1_awid, i_s0_awid};
  assign up_wvalid  = {i_s1_wvalid, i_s0_wvalid};
  assign up_wready  = {o_s1_wready, o_s0_wready};
  assign up_wlast   = {i_s1_wlast, i_s0_wlast};
  assign up_rvalid  = {o_s1_rvalid, o_s0_rvalid};
  assign up_rready  = {i_s1_rready, i_s0_rready};
  assign up_rid     = {o_s1_rid, o_s0_rid};
  assign up_rlast   = {o_s1_rlast, o_s0_rlast};
  assign up_rresp   = {o_s1_rresp, o_s0_rresp};
  assign up_bvalid  = {o_s1_bvalid, o_s0_bvalid};
  assign up_bready  = {i_s1_bready, i_s0_bready};
  assign up_bid     = {o_s1_bid, o_s0_bid};
  assign up_bresp   = {o_s1_bresp, o_s0_bresp};

  // Outstanding bursts per port and ID, kept as queues of burst lengths in simulation only.
  // The bookkeeping uses blocking updates because a queue and its counters change in one step.
  /* verilator lint_off BLKSEQ */
  int unsigned rd_len_q [NUM_PORTS][2**UP_ID_W][$];
  int unsigned rd_beat  [NUM_PORTS][2**UP_ID_W];
  int unsigned wr_open  [NUM_PORTS][2**UP_ID_W];
  int unsigned w_bursts [NUM_PORTS];  // bursts whose last W beat was taken and whose B is not sent

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int id = 0; id < 2 ** UP_ID_W; id++) begin
          rd_len_q[p][id].delete();
          rd_beat[p][id] = 0;
          wr_open[p][id] = 0;
        end
        w_bursts[p] = 0;
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (up_rvalid[p] && up_rready[p]) begin
          a_r_outstanding :
          assert (rd_len_q[p][up_rid[p]].size() != 0)
          else $error("port %0d R beat for ID %0d with no read outstanding", p, up_rid[p]);
          if (rd_len_q[p][up_rid[p]].size() != 0) begin
            a_rlast :
            assert (up_rlast[p] == (rd_beat[p][up_rid[p]] == rd_len_q[p][up_rid[p]][0]))
            else
              $error(
                  "port %0d ID %0d beat %0d of %0d: RLAST %0d",
                  p,
                  up_rid[p],
                  rd_beat[p][up_rid[p]],
                  rd_len_q[p][up_rid[p]][0] + 1,
                  up_rlast[p]
              );
            if (up_rlast[p]) begin
              void'(rd_len_q[p][up_rid[p]].pop_front());
              rd_beat[p][up_rid[p]] = 0;
            end else begin
              rd_beat[p][up_rid[p]] += 1;
            end
          end
        end
        if (up_arvalid[p] && up_arready[p]) rd_len_q[p][up_arid[p]].push_back(int'(up_arlen[p]));

        if (up_bvalid[p] && up_bready[p]) begin
          a_b_outstanding :
          assert (wr_open[p][up_bid[p]] != 0 && w_bursts[p] != 0)
          else $error("port %0d B for ID %0d with no write outstanding or before its last W beat", p, up_bid[p]);
          if (wr_open[p][up_bid[p]] != 0) wr_open[p][up_bid[p]] -= 1;
          if (w_bursts[p] != 0) w_bursts[p] -= 1;
        end
        if (up_awvalid[p] && up_awready[p]) wr_open[p][up_awid[p]] += 1;
        if (up_wvalid[p] && up_wready[p] && up_wlast[p]) w_bursts[p] += 1;
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_up_assert
    a_r_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      up_rvalid[p] && !up_rready[p] |=> up_rvalid[p] && $stable(up_rid[p]) && $stable(up_rlast[p])
          && $stable(up_rresp[p]))
    else $error("port %0d R changed before RREADY", p);
    a_b_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      up_bvalid[p] && !up_bready[p] |=> up_bvalid[p] && $stable(up_bid[p]) && $stable(up_bresp[p]))
    else $error("port %0d B changed before BREADY", p);
    a_rresp_code :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      up_rvalid[p] |-> up_rresp[p] inside {AXI_RESP_OKAY, AXI_RESP_SLVERR})
    else $error("port %0d RRESP other than OKAY or SLVERR", p);
    a_bresp_code :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      up_bvalid[p] |-> up_bresp[p] inside {AXI_RESP_OKAY, AXI_RESP_SLVERR})
    else $error("port %0d BRESP other than OKAY or SLVERR", p);
  end

  a_s0_rdata_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s0_rvalid && !i_s0_rready |=> $stable(o_s0_rdata))
  else $error("port 0 RDATA changed before RREADY");
  a_s1_rdata_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s1_rvalid && !i_s1_rready |=> $stable(o_s1_rdata))
  else $error("port 1 RDATA changed before RREADY");

  // DOWNSTREAM MASTER
  a_m_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_arvalid && !i_m_arready |=> o_m_arvalid && $stable(o_m_arid) && $stable(o_m_araddr)
        && $stable(o_m_arlen) && $stable(o_m_arsize) && $stable(o_m_arburst))
  else $error("AR changed before ARREADY");
  a_m_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_awvalid && !i_m_awready |=> o_m_awvalid && $stable(o_m_awid) && $stable(o_m_awaddr)
        && $stable(o_m_awlen) && $stable(o_m_awsize) && $stable(o_m_awburst))
  else $error("AW changed before AWREADY");
  a_m_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_wvalid && !i_m_wready |=> o_m_wvalid && $stable(o_m_wdata) && $stable(o_m_wstrb)
        && $stable(o_m_wlast))
  else $error("W changed before WREADY");
  a_m_ar_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_arvalid |-> o_m_arlen == '0 && o_m_arsize == AXI_SIZE_W'(6) && o_m_araddr[5:0] == '0)
  else $error("downstream AR is not one whole line");
  a_m_aw_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_awvalid |-> o_m_awlen == '0 && o_m_awsize == AXI_SIZE_W'(6) && o_m_awaddr[5:0] == '0)
  else $error("downstream AW is not one whole line");
  a_m_w_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_wvalid |-> o_m_wlast && o_m_wstrb == '1)
  else $error("downstream W is not one whole line");

  int m_aw_count;  // AW handshakes minus W handshakes

  always @(posedge i_clk) begin
    if (!i_rst_n) m_aw_count = 0;
    else begin
      if (o_m_wvalid && i_m_wready) begin
        a_m_w_after_aw :
        assert (m_aw_count + (o_m_awvalid ? 1 : 0) > 0)
        else $error("downstream W beat before its AW was presented");
      end
      m_aw_count = m_aw_count + ((o_m_awvalid && i_m_awready) ? 1 : 0) - ((o_m_wvalid && i_m_wready) ? 1 : 0);
    end
  end

  /* verilator lint_on BLKSEQ */

  // APB4 SLAVE
  a_apb_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready)
  else $error("PREADY low");
  a_apb_slverr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> i_psel && i_penable)
  else $error("PSLVERR outside an access phase");
  a_apb_rdata :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_psel && i_penable && !i_pwrite) |-> o_prdata == '0)
  else $error("PRDATA driven outside a read access");
  a_apb_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && !i_penable |=> i_psel && i_penable && $stable(i_paddr) && $stable(i_pwrite)
        && $stable(i_pwdata))
  else $error("APB access phase does not follow its setup phase");

  // RE-KEY JOB LINES
  a_job_grant_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    job_grant |-> !bank_stall_early && !bank_stall)
  else $error("job line granted next to a switch stall");
  a_job_open_epoch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_open_r |-> epoch == $past(wr_adm_line.epoch))
  else $error("job line counted in another epoch than it carries");
  a_job_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_adm_valid && wr_adm_job |-> wr_adm_line.job && wr_adm_line.rmw && !wr_adm_line.noop
        && (wr_adm_line.err == ERR_NONE) && wr_adm_line.counted)
  else $error("job line admitted without its RMW fields");
  a_host_line_one_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_adm_valid && !wr_adm_job |-> !wr_adm_line.job && (wr_adm_line.src_kid == wr_adm_line.kid)
        && (wr_adm_line.src_cipher == wr_adm_line.cipher)
        && (wr_adm_line.src_integrity == wr_adm_line.integrity)
        && (wr_adm_line.src_epoch == wr_adm_line.epoch))
  else $error("host line with a fetch key of its own");
  a_switch_without_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sw_ack |-> !shadow_live && (old_pending == '0))
  else $error("key switch while the shadow is still live");

  // A line leaves its intake in the retiring epoch only while the shadow holds its key ID
  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_old_line
    a_old_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_grant[p] && (rd_req_line[p].epoch != epoch) |-> shadow_live && (rd_req_line[p].kid == shadow_kid))
    else $error("port %0d read line left in the retiring epoch outside its drain", p);
    a_old_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_grant[p] && (wr_req_line[p].epoch != epoch) |-> shadow_live && (wr_req_line[p].kid == shadow_kid))
    else $error("port %0d write line left in the retiring epoch outside its drain", p);
    a_remap_error :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_grant[p] && (rd_req_line[p].err != rd_adm_line.err) |->
          (rd_req_line[p].err == ERR_NONE) && (rd_adm_line.err == ERR_KID_RANGE))
    else $error("port %0d read took another error than KID_RANGE at the remap", p);
    a_remap_fail_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_remap_fail_r[p] |-> intake_rd_open[p])
    else $error("port %0d remap failure drops a read open that its intake did not make", p);
  end
`endif

endmodule
