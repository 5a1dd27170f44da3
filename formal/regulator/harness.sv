// Formal harness of the share regulator with a short cap window.
module regulator_formal
  import ime_pkg::*;
#(
    parameter int WINDOW    = 16,
    parameter int TOKEN_MAX = 4
) (
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic     [NUM_PORTS-1:0][CAP_W-1:0] i_cap,
    input logic                                i_bank_stall,
    input logic     [NUM_PORTS-1:0]            i_rd_valid,
    input rd_line_t [NUM_PORTS-1:0]            i_rd_line,
    input logic     [NUM_PORTS-1:0]            i_wr_valid,
    input wr_line_t [NUM_PORTS-1:0]            i_wr_line,
    input logic     [NUM_PORTS-1:0]            i_rd_rel,
    input logic     [NUM_PORTS-1:0][      1:0] i_wr_rel_cnt,
    input logic     [NUM_PORTS-1:0][      1:0] i_rmw_rel_cnt
);

  logic [NUM_PORTS-1:0][WEIGHT_W-1:0] weight_cfg_r;  // no reset, so any fixed value
  port_cfg_t [NUM_PORTS-1:0] cfg;
  logic started_r = 1'b0;
  logic [NUM_PORTS-1:0] rd_grant;
  logic [NUM_PORTS-1:0] wr_grant;
  logic rd_adm_valid;
  logic rd_adm_port;
  rd_line_t rd_adm_line;
  logic wr_adm_valid;
  logic wr_adm_port;
  wr_line_t wr_adm_line;
  line_data_t wr_adm_data;
  line_mask_t wr_adm_mask;

  // ENVIRONMENT
  // Reset in the first cycle only, weights fixed, CAP free up to no cap
  always_ff @(posedge i_clk) started_r <= 1'b1;
  always_ff @(posedge i_clk) weight_cfg_r <= weight_cfg_r;

  always_comb begin
    if (!started_r)
      assume (!i_rst_n);
      else assume (i_rst_n);
    for (int p = 0; p < NUM_PORTS; p++) assume (i_cap[p] <= CAP_W'(WINDOW));
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_cfg
    assign cfg[p].kid_lo = '0;
    assign cfg[p].kid_hi = '1;
    assign cfg[p].weight = weight_cfg_r[p];
    assign cfg[p].cap = i_cap[p];
  end

  ime_regulator #(
      .WINDOW   (WINDOW),
      .TOKEN_MAX(TOKEN_MAX)
  ) u_regulator (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (cfg),
      .i_bank_stall  (i_bank_stall),
      .i_rd_valid    (i_rd_valid),
      .i_rd_line     (i_rd_line),
      .o_rd_grant    (rd_grant),
      .o_rd_adm_valid(rd_adm_valid),
      .o_rd_adm_port (rd_adm_port),
      .o_rd_adm_line (rd_adm_line),
      .i_wr_valid    (i_wr_valid),
      .i_wr_line     (i_wr_line),
      .i_wr_data     ('0),
      .i_wr_mask     ('0),
      .o_wr_grant    (wr_grant),
      .o_wr_adm_valid(wr_adm_valid),
      .o_wr_adm_port (wr_adm_port),
      .o_wr_adm_line (wr_adm_line),
      .o_wr_adm_data (wr_adm_data),
      .o_wr_adm_mask (wr_adm_mask),
      .i_rd_rel      (i_rd_rel),
      .i_wr_rel_cnt  (i_wr_rel_cnt),
      .i_rmw_rel_cnt (i_rmw_rel_cnt)
  );

endmodule
