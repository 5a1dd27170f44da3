// Formal harness of the share regulator with a short cap window.
module regulator_formal
  import ime_pkg::*;
#(
    parameter int WINDOW    = 16,
    parameter int TOKEN_MAX = 4
) (
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    input logic     [  NUM_PORTS-1:0][CAP_W-1:0] i_cap,
    input logic     [      CAP_W-1:0]            i_job_cap,
    input logic                                  i_bank_stall,
    input logic     [  NUM_PORTS-1:0]            i_rd_valid,
    input rd_line_t [  NUM_PORTS-1:0]            i_rd_line,
    input logic     [  NUM_PORTS-1:0]            i_wr_valid,
    input wr_line_t [  NUM_PORTS-1:0]            i_wr_line,
    input logic                                  i_job_valid,
    input wr_line_t                              i_job_line,
    input logic     [2*NUM_PORTS-1:0]            i_remap,
    input logic     [2*NUM_PORTS-1:0]            i_remap_dst,
    input logic     [2*NUM_PORTS-1:0]            i_remap_wait,
    input logic     [2*NUM_PORTS-1:0]            i_remap_ptr_wait,
    input kid_t                                  i_rekey_src,
    input kid_t                                  i_rekey_dst,
    input logic     [  NUM_PORTS-1:0]            i_rd_rel,
    input logic     [  NUM_PORTS-1:0][      1:0] i_wr_rel_cnt,
    input logic     [  NUM_PORTS-1:0][      1:0] i_rmw_rel_cnt,
    input logic     [            1:0]            i_job_rel_cnt
);

  // No reset on these, so each holds any fixed value
  logic [NUM_PORTS-1:0][WEIGHT_W-1:0] weight_cfg_r;
  logic [NUM_PORTS-1:0][KID_W-1:0] kid_lo_r;
  logic [NUM_PORTS-1:0][KID_W-1:0] kid_hi_r;
  logic [WEIGHT_W-1:0] job_weight_r;
  logic [REKEY_CTX_W-1:0] job_contexts_r;

  port_cfg_t [NUM_PORTS-1:0] cfg;
  rekey_share_t job_share;
  logic started_r = 1'b0;
  logic [NUM_PORTS-1:0] rd_grant;
  logic [NUM_PORTS-1:0] wr_grant;
  logic job_grant;
  logic rd_adm_valid;
  logic rd_adm_port;
  rd_line_t rd_adm_line;
  logic wr_adm_valid;
  logic wr_adm_port;
  logic wr_adm_job;
  wr_line_t wr_adm_line;
  line_data_t wr_adm_data;
  line_mask_t wr_adm_mask;

  // ENVIRONMENT
  // Reset in the first cycle only, weights and ALLOW ranges fixed, CAP free up to no cap.
  // The remap flags, the waits and SRC and DST are free in every cycle.
  always_ff @(posedge i_clk) started_r <= 1'b1;
  always_ff @(posedge i_clk) begin
    weight_cfg_r   <= weight_cfg_r;
    kid_lo_r       <= kid_lo_r;
    kid_hi_r       <= kid_hi_r;
    job_weight_r   <= job_weight_r;
    job_contexts_r <= job_contexts_r;
  end

  always_comb begin
    if (!started_r)
      assume (!i_rst_n);
      else assume (i_rst_n);
    for (int p = 0; p < NUM_PORTS; p++) assume (i_cap[p] <= CAP_W'(WINDOW));
    assume (i_job_cap <= CAP_W'(WINDOW));
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_cfg
    assign cfg[p].kid_lo = kid_lo_r[p];
    assign cfg[p].kid_hi = kid_hi_r[p];
    assign cfg[p].weight = weight_cfg_r[p];
    assign cfg[p].cap = i_cap[p];
  end
  assign job_share.weight = job_weight_r;
  assign job_share.cap = i_job_cap;
  assign job_share.contexts = job_contexts_r;

  ime_regulator #(
      .WINDOW   (WINDOW),
      .TOKEN_MAX(TOKEN_MAX)
  ) u_regulator (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (cfg),
      .i_bank_stall   (i_bank_stall),
      .i_rd_valid     (i_rd_valid),
      .i_rd_line      (i_rd_line),
      .o_rd_grant     (rd_grant),
      .o_rd_adm_valid (rd_adm_valid),
      .o_rd_adm_port  (rd_adm_port),
      .o_rd_adm_line  (rd_adm_line),
      .i_wr_valid     (i_wr_valid),
      .i_wr_line      (i_wr_line),
      .i_wr_data      ('0),
      .i_wr_mask      ('0),
      .o_wr_grant     (wr_grant),
      .o_wr_adm_valid (wr_adm_valid),
      .o_wr_adm_port  (wr_adm_port),
      .o_wr_adm_job   (wr_adm_job),
      .o_wr_adm_line  (wr_adm_line),
      .o_wr_adm_data  (wr_adm_data),
      .o_wr_adm_mask  (wr_adm_mask),
      .i_job_valid    (i_job_valid),
      .i_job_line     (i_job_line),
      .i_job_share    (job_share),
      .o_job_grant    (job_grant),
      .i_remap        (i_remap),
      .i_remap_dst    (i_remap_dst),
      .i_remap_wait   (i_remap_wait),
      .i_remap_ptr_wait(i_remap_ptr_wait),
      .i_rekey_src    (i_rekey_src),
      .i_rekey_dst    (i_rekey_dst),
      .i_src_cipher   (CIPH_XTS128),
      .i_src_integrity(1'b0),
      .i_dst_cipher   (CIPH_XTS256),
      .i_dst_integrity(1'b1),
      .i_rd_rel       (i_rd_rel),
      .i_wr_rel_cnt   (i_wr_rel_cnt),
      .i_rmw_rel_cnt  (i_rmw_rel_cnt),
      .i_job_rel_cnt  (i_job_rel_cnt)
  );

endmodule
