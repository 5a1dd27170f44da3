// Admission arbiter: weighted deficit round-robin, token buckets and tracker quotas.
module ime_regulator
  import ime_pkg::*;
#(
    parameter int WINDOW    = CAP_WINDOW,  // cap window in cycles, a power of two
    parameter int TOKEN_MAX = 8            // deepest bucket in lines, a power of two
) (
    input logic i_clk,
    input logic i_rst_n,

    // CONFIGURATION
    input port_cfg_t [NUM_PORTS-1:0] i_cfg,
    input logic                      i_bank_stall, // key switch: admit nothing

    // READ REQUESTS
    input  logic     [NUM_PORTS-1:0] i_rd_valid,
    input  rd_line_t [NUM_PORTS-1:0] i_rd_line,
    output logic     [NUM_PORTS-1:0] o_rd_grant,
    output logic                     o_rd_adm_valid,
    output logic                     o_rd_adm_port,
    output rd_line_t                 o_rd_adm_line,

    // WRITE REQUESTS
    input  logic       [NUM_PORTS-1:0] i_wr_valid,
    input  wr_line_t   [NUM_PORTS-1:0] i_wr_line,
    input  line_data_t [NUM_PORTS-1:0] i_wr_data,
    input  line_mask_t [NUM_PORTS-1:0] i_wr_mask,
    output logic       [NUM_PORTS-1:0] o_wr_grant,
    output logic                       o_wr_adm_valid,
    output logic                       o_wr_adm_port,
    output wr_line_t                   o_wr_adm_line,
    output line_data_t                 o_wr_adm_data,
    output line_mask_t                 o_wr_adm_mask,

    // TAG RELEASES PER PORT
    input logic [NUM_PORTS-1:0]      i_rd_rel,      // one read tag of the port freed
    input logic [NUM_PORTS-1:0][1:0] i_wr_rel_cnt,  // write tags freed
    input logic [NUM_PORTS-1:0][1:0] i_rmw_rel_cnt  // RMW tags freed
);

  localparam int POOL_MAX = (RD_TAGS > WR_TAGS) ? RD_TAGS : WR_TAGS;
  localparam int HELD_W = $clog2(POOL_MAX + 1);
  localparam int SUM_W = WEIGHT_W + 1;
  localparam int PROD_W = HELD_W + SUM_W;
  localparam int FRAC_W = $clog2(WINDOW);
  localparam int TOKEN_W = $clog2(TOKEN_MAX + 1);
  localparam int STEP_W = $clog2(TOKEN_MAX);
  localparam int RD_POOL = 0;
  localparam int WR_POOL = 1;
  localparam int RMW_POOL = 2;
  localparam int POOLS = 3;

  typedef logic [HELD_W-1:0] held_t;
  typedef logic [PROD_W-1:0] prod_t;
  typedef logic [WEIGHT_W-1:0] weight_t;
  typedef logic [SUM_W-1:0] sum_t;

  // WEIGHTS
  weight_t [NUM_PORTS-1:0]                   weight;
  weight_t [NUM_PORTS-1:0]                   weight_r;
  sum_t                                      weight_sum;
  logic                                      weight_change;
  logic    [NUM_PORTS-1:0]                   no_cap;

  // ELIGIBILITY
  logic    [NUM_PORTS-1:0]                   rd_eligible;
  logic    [NUM_PORTS-1:0]                   wr_eligible;
  logic    [NUM_PORTS-1:0]                   wr_needs_tag;
  logic    [NUM_PORTS-1:0]                   rmw_needs_tag;
  logic    [NUM_PORTS-1:0]                   rd_tag_ok_r;
  logic    [NUM_PORTS-1:0]                   rd_quota_ok_r;
  logic                                      wr_tag_ok_r;
  logic                                      rmw_tag_ok_r;
  logic    [NUM_PORTS-1:0]                   wr_quota_ok_r;
  logic    [NUM_PORTS-1:0]                   rmw_quota_ok_r;
  logic    [NUM_PORTS-1:0]                   token_ge1_r;
  logic    [NUM_PORTS-1:0]                   token_ge2_r;

  // ROUND-ROBIN STATE
  logic                                      rd_turn_r;
  weight_t                                   rd_credit_r;
  logic                                      wr_turn_r;
  weight_t                                   wr_credit_r;

  // HELD TAGS AND QUOTA PRODUCTS (index port, pool)
  held_t   [NUM_PORTS-1:0][  POOLS-1:0]      held_r;
  held_t   [NUM_PORTS-1:0][  POOLS-1:0]      held_nxt;
  prod_t   [NUM_PORTS-1:0][  POOLS-1:0]      prod_r;
  prod_t   [NUM_PORTS-1:0][  POOLS-1:0]      prod_nxt;
  logic    [NUM_PORTS-1:0][  POOLS-1:0]      take;
  logic    [NUM_PORTS-1:0][  POOLS-1:0][1:0] release_cnt;

  // TOKEN BUCKETS
  logic    [NUM_PORTS-1:0][  CAP_W-1:0]      cap_r;
  logic    [NUM_PORTS-1:0]                   cap_change;
  logic    [NUM_PORTS-1:0][TOKEN_W-1:0]      depth;
  logic    [NUM_PORTS-1:0][ FRAC_W-1:0]      rate_r;
  logic    [NUM_PORTS-1:0][ FRAC_W-1:0]      frac_r;
  logic    [NUM_PORTS-1:0][TOKEN_W-1:0]      tokens_r;
  logic    [NUM_PORTS-1:0]                   full_r;

  // WEIGHTS
  // A weight of zero counts as one, so that a port is never locked out.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      weight[p] = (i_cfg[p].weight == '0) ? weight_t'(1) : i_cfg[p].weight;
      no_cap[p] = (i_cfg[p].cap >= CAP_W'(WINDOW));
    end
  end
  assign weight_sum = sum_t'(weight[0]) + sum_t'(weight[1]);
  assign weight_change = (weight != weight_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) weight_r <= '0;
    else weight_r <= weight;
  end

  // READ ELIGIBILITY
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      rd_eligible[p] = i_rd_valid[p] && rd_tag_ok_r[p] && rd_quota_ok_r[p]
                    && (no_cap[p] || token_ge1_r[p]) && !i_bank_stall;
    end
  end

  // WRITE ELIGIBILITY
  // Write and RMW quotas hold only while the other port has a write waiting.
  // The last token goes to the read side when both sides of a port want it.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic other_waits;
      logic tag_ok;
      other_waits = i_wr_valid[1-p];
      wr_needs_tag[p] = (i_wr_line[p].err == ERR_NONE) && !i_wr_line[p].noop && !i_wr_line[p].rmw;
      rmw_needs_tag[p] = (i_wr_line[p].err == ERR_NONE) && !i_wr_line[p].noop && i_wr_line[p].rmw;
      tag_ok = 1'b1;
      if (wr_needs_tag[p]) tag_ok = wr_tag_ok_r && (wr_quota_ok_r[p] || !other_waits);
      if (rmw_needs_tag[p]) tag_ok = rmw_tag_ok_r && (rmw_quota_ok_r[p] || !other_waits);
      wr_eligible[p] = i_wr_valid[p] && tag_ok && !i_bank_stall
                    && (no_cap[p] || token_ge2_r[p] || (token_ge1_r[p] && !i_rd_valid[p]));
    end
  end

  // DEFICIT ROUND-ROBIN
  // The port whose turn it is keeps the grant until its credit runs out. A
  // port that is not eligible loses its turn and whatever credit is left.
  function automatic logic [NUM_PORTS-1:0] drr_grant(input logic [NUM_PORTS-1:0] eligible,
                                                     input logic turn);
    logic [NUM_PORTS-1:0] grant;
    grant = '0;
    if (eligible[turn]) grant[turn] = 1'b1;
    else if (eligible[!turn]) grant[!turn] = 1'b1;
    return grant;
  endfunction

  assign o_rd_grant = drr_grant(rd_eligible, rd_turn_r);
  assign o_wr_grant = drr_grant(wr_eligible, wr_turn_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_turn_r   <= 1'b0;
      rd_credit_r <= weight_t'(1);
      wr_turn_r   <= 1'b0;
      wr_credit_r <= weight_t'(1);
    end else begin
      if (!i_bank_stall) begin
        if (rd_eligible[rd_turn_r] && rd_credit_r > weight_t'(1)) begin
          rd_credit_r <= rd_credit_r - 1'b1;
        end else if (!rd_eligible[rd_turn_r] && rd_eligible[!rd_turn_r]
                     && weight[!rd_turn_r] > weight_t'(1)) begin
          rd_turn_r   <= !rd_turn_r;
          rd_credit_r <= weight[!rd_turn_r] - 1'b1;
        end else if (rd_eligible[rd_turn_r] || !rd_eligible[!rd_turn_r]) begin
          rd_turn_r   <= !rd_turn_r;
          rd_credit_r <= weight[!rd_turn_r];
        end else begin
          rd_credit_r <= weight[rd_turn_r];
        end

        if (wr_eligible[wr_turn_r] && wr_credit_r > weight_t'(1)) begin
          wr_credit_r <= wr_credit_r - 1'b1;
        end else if (!wr_eligible[wr_turn_r] && wr_eligible[!wr_turn_r]
                     && weight[!wr_turn_r] > weight_t'(1)) begin
          wr_turn_r   <= !wr_turn_r;
          wr_credit_r <= weight[!wr_turn_r] - 1'b1;
        end else if (wr_eligible[wr_turn_r] || !wr_eligible[!wr_turn_r]) begin
          wr_turn_r   <= !wr_turn_r;
          wr_credit_r <= weight[!wr_turn_r];
        end else begin
          wr_credit_r <= weight[wr_turn_r];
        end
      end
    end
  end

  // ADMISSION MUX
  assign o_rd_adm_valid = |o_rd_grant;
  assign o_rd_adm_port  = o_rd_grant[1];
  assign o_rd_adm_line  = o_rd_grant[1] ? i_rd_line[1] : i_rd_line[0];

  assign o_wr_adm_valid = |o_wr_grant;
  assign o_wr_adm_port  = o_wr_grant[1];
  assign o_wr_adm_line  = o_wr_grant[1] ? i_wr_line[1] : i_wr_line[0];
  assign o_wr_adm_data  = o_wr_grant[1] ? i_wr_data[1] : i_wr_data[0];
  assign o_wr_adm_mask  = o_wr_grant[1] ? i_wr_mask[1] : i_wr_mask[0];

  // HELD TAGS
  // Quota products held x (w0 + w1) are stepped by the weight sum, and
  // rebuilt from the held counts in the cycle after a weight change, which
  // keeps the multiply off the grant path.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      take[p][RD_POOL] = o_rd_grant[p];
      take[p][WR_POOL] = o_wr_grant[p] && wr_needs_tag[p];
      take[p][RMW_POOL] = o_wr_grant[p] && rmw_needs_tag[p];
      release_cnt[p][RD_POOL] = {1'b0, i_rd_rel[p]};
      release_cnt[p][WR_POOL] = i_wr_rel_cnt[p];
      release_cnt[p][RMW_POOL] = i_rmw_rel_cnt[p];
      for (int k = 0; k < POOLS; k++) begin
        prod_t base;
        held_nxt[p][k] = held_r[p][k] + held_t'(take[p][k]) - held_t'(release_cnt[p][k]);
        base = weight_change ? prod_t'(held_r[p][k] * weight_sum) : prod_r[p][k];
        prod_nxt[p][k] = base + (take[p][k] ? prod_t'(weight_sum) : '0)
                       - prod_t'(release_cnt[p][k] * weight_sum);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
      prod_r <= '0;
    end else begin
      held_r <= held_nxt;
      prod_r <= prod_nxt;
    end
  end

  // POOL AND QUOTA FLAGS FOR THE NEXT CYCLE
  // Read tags leave RD_RESERVE free for a port below its reserve.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_tag_ok_r    <= '1;
      rd_quota_ok_r  <= '1;
      wr_tag_ok_r    <= 1'b1;
      rmw_tag_ok_r   <= 1'b1;
      wr_quota_ok_r  <= '1;
      rmw_quota_ok_r <= '1;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        held_t other_reserve;
        other_reserve = (held_nxt[1-p][RD_POOL] < held_t'(RD_RESERVE))
                      ? held_t'(RD_RESERVE) - held_nxt[1-p][RD_POOL] : '0;
        rd_tag_ok_r[p] <= (PROD_W'(held_nxt[0][RD_POOL]) + PROD_W'(held_nxt[1][RD_POOL])
                          + PROD_W'(other_reserve)) < PROD_W'(RD_TAGS);
        rd_quota_ok_r[p] <= prod_nxt[p][RD_POOL] < PROD_W'(weight[p] * RD_TAGS);
        wr_quota_ok_r[p] <= prod_nxt[p][WR_POOL] < PROD_W'(weight[p] * WR_TAGS);
        rmw_quota_ok_r[p] <= prod_nxt[p][RMW_POOL] < PROD_W'(weight[p] * RMW_TAGS);
      end
      wr_tag_ok_r <= (PROD_W'(held_nxt[0][WR_POOL]) + PROD_W'(held_nxt[1][WR_POOL]))
                     < PROD_W'(WR_TAGS);
      rmw_tag_ok_r <= (PROD_W'(held_nxt[0][RMW_POOL]) + PROD_W'(held_nxt[1][RMW_POOL]))
                      < PROD_W'(RMW_TAGS);
    end
  end

  // TOKEN BUCKETS
  // A bucket of depth D refills CAP - D + 1 lines per window and stops its
  // fraction while it is full. A window then never sees more than CAP lines,
  // because a full bucket restarts just after a carry. A CAP change clears
  // the fraction and cuts the bucket to the new depth for the same reason.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      cap_change[p] = (i_cfg[p].cap != cap_r[p]);
      if (no_cap[p]) depth[p] = TOKEN_W'(TOKEN_MAX);
      else if (i_cfg[p].cap == '0) depth[p] = '0;
      else depth[p] = TOKEN_W'(i_cfg[p].cap[FRAC_W-1-:STEP_W]) + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_r       <= '0;
      rate_r      <= '0;
      frac_r      <= '0;
      tokens_r    <= '0;
      full_r      <= '1;
      token_ge1_r <= '0;
      token_ge2_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        logic [FRAC_W:0] frac_sum;
        logic [TOKEN_W-1:0] tokens_left;
        logic [TOKEN_W-1:0] tokens_nxt;
        logic [FRAC_W-1:0] frac_nxt;
        frac_sum = {1'b0, frac_r[p]} + {1'b0, rate_r[p]};
        tokens_left = tokens_r[p] - TOKEN_W'(o_rd_grant[p]) - TOKEN_W'(o_wr_grant[p]);
        if (no_cap[p]) begin
          tokens_nxt = TOKEN_W'(TOKEN_MAX);
          frac_nxt   = '0;
        end else if (cap_change[p]) begin
          tokens_nxt = (tokens_left > depth[p]) ? depth[p] : tokens_left;
          frac_nxt   = '0;
        end else if (full_r[p] && !o_rd_grant[p] && !o_wr_grant[p]) begin
          tokens_nxt = tokens_r[p];
          frac_nxt   = frac_r[p];
        end else begin
          tokens_nxt = tokens_left + TOKEN_W'(frac_sum[FRAC_W]);
          frac_nxt   = frac_sum[FRAC_W-1:0];
        end
        cap_r[p] <= i_cfg[p].cap;
        rate_r[p] <= i_cfg[p].cap[FRAC_W-1:0] - FRAC_W'(i_cfg[p].cap[FRAC_W-1-:STEP_W]);
        frac_r[p] <= frac_nxt;
        tokens_r[p] <= tokens_nxt;
        full_r[p] <= (tokens_nxt == depth[p]);
        token_ge1_r[p] <= (tokens_nxt >= TOKEN_W'(1));
        token_ge2_r[p] <= (tokens_nxt >= TOKEN_W'(2));
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rd_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_rd_grant));

  a_wr_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_wr_grant));

  a_rd_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_rd_grant & ~i_rd_valid) == '0);

  a_wr_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_wr_grant & ~i_wr_valid) == '0);

  a_no_grant_in_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bank_stall |-> (o_rd_grant == '0) && (o_wr_grant == '0));

  a_rd_tag_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_adm_valid |-> (int'(held_r[0][RD_POOL]) + int'(held_r[1][RD_POOL])) < RD_TAGS);

  a_wr_tag_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (take[0][WR_POOL] || take[1][WR_POOL])
      |-> (int'(held_r[0][WR_POOL]) + int'(held_r[1][WR_POOL])) < WR_TAGS);

  a_rmw_tag_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (take[0][RMW_POOL] || take[1][RMW_POOL])
      |-> (int'(held_r[0][RMW_POOL]) + int'(held_r[1][RMW_POOL])) < RMW_TAGS);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_port_check
    for (genvar k = 0; k < POOLS; k++) begin : gen_pool_check
      a_no_release_underflow :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (int'(held_r[p][k]) + int'(take[p][k])) >= int'(release_cnt[p][k]))
      else $error("ime_regulator: port %0d pool %0d released more tags than held", p, k);
    end

    a_reserve_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_grant[p] |-> (int'(held_r[0][RD_POOL]) + int'(held_r[1][RD_POOL])
        + ((int'(held_r[1-p][RD_POOL]) < RD_RESERVE) ? RD_RESERVE - int'(held_r[1-p][RD_POOL]) : 0))
        < RD_TAGS);

    a_rd_quota_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_grant[p] && !$changed(
        weight
    ) |-> int'(held_r[p][RD_POOL]) * int'(weight_sum) < RD_TAGS * int'(weight[p]));

    a_wr_quota_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take[p][WR_POOL] && i_wr_valid[1-p] && !$changed(
        weight
    ) |-> int'(held_r[p][WR_POOL]) * int'(weight_sum) < WR_TAGS * int'(weight[p]));

    a_grant_has_token :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !no_cap[p] |-> int'(o_rd_grant[p]) + int'(o_wr_grant[p]) <= int'(tokens_r[p]));

    a_bucket_depth :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !no_cap[p] && !cap_change[p] |-> tokens_r[p] <= depth[p]);

    a_credit_nonzero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_credit_r != '0 && wr_credit_r != '0);
  end
`endif

endmodule
