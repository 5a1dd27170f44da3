// Property checker bound into the share regulator, shared by the bench and the formal harness.
module regulator_checker
  import ime_pkg::*;
#(
    parameter int WINDOW    = CAP_WINDOW,
    parameter int TOKEN_MAX = 8,
    parameter int TOKEN_W   = $clog2(TOKEN_MAX + 1),
    parameter int HELD_W    = $clog2(RD_TAGS + 1),
    parameter int PROD_W    = HELD_W + WEIGHT_W + 1,
    parameter int FRAC_W    = $clog2(WINDOW),
    parameter int BUCKETS   = NUM_PORTS + 1
) (
    input logic                                         i_clk,
    input logic                                         i_rst_n,
    input port_cfg_t    [  NUM_PORTS-1:0]               i_cfg,
    input rekey_share_t                                 i_job_share,
    input logic                                         i_bank_stall,
    input logic         [  NUM_PORTS-1:0]               i_rd_valid,
    input logic         [  NUM_PORTS-1:0]               i_wr_valid,
    input wr_line_t     [  NUM_PORTS-1:0]               i_wr_line,
    input logic                                         i_job_valid,
    input logic         [2*NUM_PORTS-1:0]               i_remap_wait,
    input logic         [  NUM_PORTS-1:0]               i_rd_grant,
    input logic         [  NUM_PORTS-1:0]               i_wr_grant,
    input logic                                         i_job_grant,
    input wr_line_t                                     i_wr_adm_line,
    input logic         [  NUM_PORTS-1:0]               i_rd_rel,
    input logic         [  NUM_PORTS-1:0][         1:0] i_wr_rel_cnt,
    input logic         [  NUM_PORTS-1:0][         1:0] i_rmw_rel_cnt,
    input logic         [            1:0]               i_job_rel_cnt,
    input logic         [    BUCKETS-1:0]               i_no_cap,
    input logic         [    BUCKETS-1:0]               i_cap_change,
    input logic         [    BUCKETS-1:0][ TOKEN_W-1:0] i_tokens,
    input logic         [    BUCKETS-1:0][ TOKEN_W-1:0] i_depth,
    input logic         [  NUM_PORTS-1:0]               i_rd_eligible,
    input logic         [  NUM_PORTS-1:0]               i_wr_eligible,
    input logic         [  NUM_PORTS-1:0][WEIGHT_W-1:0] i_weight,
    input logic                                         i_rd_turn,
    input logic         [   WEIGHT_W-1:0]               i_rd_credit,
    input logic                                         i_wr_turn,
    input logic         [   WEIGHT_W-1:0]               i_wr_credit,

    // tag state, for the induction step
    input logic [NUM_PORTS-1:0][2:0][HELD_W-1:0] i_held,
    input logic [NUM_PORTS-1:0][2:0][PROD_W-1:0] i_prod,
    input logic [   HELD_W-1:0]                  i_job_held,
    input logic [NUM_PORTS-1:0]                  i_wr_refund,
    input logic [NUM_PORTS-1:0]                  i_rmw_refund,
    input logic [NUM_PORTS-1:0]                  i_rd_tag_ok,
    input logic [NUM_PORTS-1:0]                  i_rd_quota_ok,
    input logic                                  i_wr_tag_ok,
    input logic                                  i_rmw_tag_ok,
    input logic [NUM_PORTS-1:0]                  i_wr_quota_ok,
    input logic [NUM_PORTS-1:0]                  i_rmw_quota_ok,

    // bucket state, for the induction step
    input logic [BUCKETS-1:0][FRAC_W-1:0] i_frac,
    input logic [BUCKETS-1:0][FRAC_W-1:0] i_rate,
    input logic [BUCKETS-1:0]             i_full,
    input logic [BUCKETS-1:0]             i_token_ge1,
    input logic [BUCKETS-1:0]             i_token_ge2
);

  localparam int COUNT_W = 9;
  localparam int MODEL_PROD_W = COUNT_W + WEIGHT_W + 2;
  localparam int SUM_W = $clog2(2 * WINDOW + 1);
  localparam int WAIT_MAX = 15;  // largest credit of the other port
  localparam int JOB_WAIT_MAX = 1;  // a job alone is passed over only in the slot after its grant
  localparam int STEP_W = $clog2(TOKEN_MAX);
  localparam int SLICE_MAX = 64;  // longest window that gets the per-slice helpers
  localparam int RD_POOL = 0;
  localparam int WR_POOL = 1;
  localparam int RMW_POOL = 2;
  localparam int POOLS = 3;
  localparam int POOL_SIZE[POOLS] = '{RD_TAGS, WR_TAGS, RMW_TAGS};
  localparam int JOB = NUM_PORTS;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [COUNT_W+1:0] total_t;  // sum of three held counts
  typedef logic [MODEL_PROD_W-1:0] prod_t;

  // HELD TAGS BY PORT AND POOL
  // The tracker takes a tag by the line as admitted, after the remap. The
  // regulator counts one by the head before it and gives it back a cycle
  // later, which is the pending count.
  count_t [NUM_PORTS-1:0][   POOLS-1:0]      held_r;
  count_t [NUM_PORTS-1:0][   POOLS-1:0]      counted_held;
  count_t                                    job_held_r;
  logic   [NUM_PORTS-1:0][   POOLS-1:0]      take;
  logic   [NUM_PORTS-1:0][   POOLS-1:0]      counted;
  logic   [NUM_PORTS-1:0][   POOLS-1:0]      pending_r;
  logic   [NUM_PORTS-1:0][   POOLS-1:0][1:0] release_cnt;
  logic   [NUM_PORTS-1:0]                    quota_valid_r;
  logic   [NUM_PORTS-1:0][WEIGHT_W-1:0]      weight_last_r;
  logic                                      weight_dropped_r;
  logic                                      weight_drop;
  logic   [   WEIGHT_W:0]                    weight_sum;

  // SLIDING WINDOW (index port, then the job)
  // A window is checked when it starts at least one cycle after the CAP was first seen
  logic   [  BUCKETS-1:0][   CAP_W-1:0]      cap;
  logic   [  BUCKETS-1:0][         1:0]      lines;
  logic   [  BUCKETS-1:0][  WINDOW-1:0][1:0] window_r;
  logic   [  BUCKETS-1:0][   SUM_W-1:0]      window_sum_r;
  logic   [  BUCKETS-1:0][   SUM_W-1:0]      window_sum_nxt;
  logic   [  BUCKETS-1:0][   CAP_W-1:0]      cap_last_r;
  logic   [  BUCKETS-1:0][   SUM_W-1:0]      cap_age_r;
  logic                                      started_r;

  // ARBITRATION WAITS
  logic   [NUM_PORTS-1:0][         3:0]      rd_wait_r;
  logic   [NUM_PORTS-1:0][         3:0]      wr_wait_r;
  logic                                      rd_wait_new;
  logic                                      wr_wait_new;
  logic                                      job_ready;
  logic                                      job_alone;
  logic                                      job_wait_r;
  logic                                      job_grant_r;

  assign weight_sum = (WEIGHT_W + 1)'(i_weight[0]) + (WEIGHT_W + 1)'(i_weight[1]);

  // Lines of the last n cycles
  function automatic logic [SUM_W-1:0] slice_sum(input logic [WINDOW-1:0][1:0] slots, input int n);
    logic [SUM_W-1:0] sum;
    sum = '0;
    for (int i = 0; i < WINDOW; i++) if (i < n) sum += SUM_W'(slots[i]);
    return sum;
  endfunction

  // A credit may exceed the weight of its port once that weight has gone down
  always_comb begin
    weight_drop = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (weight_last_r[p] != '0 && i_weight[p] < weight_last_r[p]) weight_drop = 1'b1;
    end
  end

  // TAG MODEL
  // Errored and empty writes take no tag, RMW lines and job lines take from the RMW pool.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic head_needs;
      logic line_needs;
      head_needs = (i_wr_line[p].err == ERR_NONE) && !i_wr_line[p].noop;
      line_needs = (i_wr_adm_line.err == ERR_NONE) && !i_wr_adm_line.noop;
      take[p][RD_POOL] = i_rd_grant[p];
      take[p][WR_POOL] = i_wr_grant[p] && line_needs && !i_wr_adm_line.rmw;
      take[p][RMW_POOL] = i_wr_grant[p] && line_needs && i_wr_adm_line.rmw;
      counted[p][RD_POOL] = i_rd_grant[p];
      counted[p][WR_POOL] = i_wr_grant[p] && head_needs && !i_wr_line[p].rmw;
      counted[p][RMW_POOL] = i_wr_grant[p] && head_needs && i_wr_line[p].rmw;
      release_cnt[p][RD_POOL] = {1'b0, i_rd_rel[p]};
      release_cnt[p][WR_POOL] = i_wr_rel_cnt[p];
      release_cnt[p][RMW_POOL] = i_rmw_rel_cnt[p];
      for (int k = 0; k < POOLS; k++) counted_held[p][k] = held_r[p][k] + count_t'(pending_r[p][k]);
    end
  end

  // A port is held to its read quota once it is inside it under the current weights
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
      job_held_r <= '0;
      pending_r <= '0;
      quota_valid_r <= '1;
      weight_last_r <= '0;
      weight_dropped_r <= 1'b0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int k = 0; k < POOLS; k++) begin
          held_r[p][k] <= held_r[p][k] + count_t'(take[p][k]) - count_t'(release_cnt[p][k]);
        end
        if (i_weight != weight_last_r) quota_valid_r[p] <= 1'b0;
        else if (prod_t'(held_r[p][RD_POOL]) * prod_t'(weight_sum)
                 < prod_t'(RD_TAGS) * prod_t'(i_weight[p]) + prod_t'(weight_sum))
          quota_valid_r[p] <= 1'b1;
      end
      job_held_r <= job_held_r + count_t'(i_job_grant) - count_t'(i_job_rel_cnt);
      pending_r <= counted & ~take;
      weight_last_r <= i_weight;
      if (weight_drop) weight_dropped_r <= 1'b1;
    end
  end

  // WINDOW MONITOR
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      cap[p]   = i_cfg[p].cap;
      lines[p] = 2'(i_rd_grant[p]) + 2'(i_wr_grant[p]);
    end
    cap[JOB]   = i_job_share.cap;
    lines[JOB] = 2'(i_job_grant);
    for (int b = 0; b < BUCKETS; b++) begin
      window_sum_nxt[b] = window_sum_r[b] + SUM_W'(lines[b]) - SUM_W'(window_r[b][WINDOW-1]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r <= '0;
      window_sum_r <= '0;
      cap_last_r <= '0;
      cap_age_r <= {BUCKETS{SUM_W'(WINDOW)}};
      started_r <= 1'b0;
    end else begin
      started_r <= 1'b1;
      for (int b = 0; b < BUCKETS; b++) begin
        window_r[b] <= {window_r[b][WINDOW-2:0], lines[b]};
        window_sum_r[b] <= window_sum_nxt[b];
        cap_last_r[b] <= cap[b];
        if (started_r && cap[b] != cap_last_r[b]) cap_age_r[b] <= '0;
        else if (cap_age_r[b] < SUM_W'(WINDOW)) cap_age_r[b] <= cap_age_r[b] + 1'b1;
      end
    end
  end

  // WAIT COUNTERS
  // The port bound holds while the job is idle. A cycle in which an eligible
  // head is first seen waiting for the remap may lose its slot, and is not
  // counted. With the ports idle, a job that is ready is passed over only in
  // the slot after its own grant.
  assign rd_wait_new = (i_rd_eligible & i_remap_wait[NUM_PORTS-1:0]) != '0;
  assign wr_wait_new = (i_wr_eligible & i_remap_wait[2*NUM_PORTS-1:NUM_PORTS]) != '0;
  assign job_ready = i_job_valid && i_rmw_tag_ok && (i_no_cap[JOB] || i_token_ge1[JOB]) && !i_bank_stall;
  assign job_alone = job_ready && (i_wr_valid == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_wait_r   <= '0;
      wr_wait_r   <= '0;
      job_wait_r  <= 1'b0;
      job_grant_r <= 1'b0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!i_rd_eligible[p] || i_rd_grant[p]) rd_wait_r[p] <= '0;
        else if (!rd_wait_new) rd_wait_r[p] <= rd_wait_r[p] + 1'b1;
        if (!i_wr_eligible[p] || i_wr_grant[p] || i_job_valid) wr_wait_r[p] <= '0;
        else if (!wr_wait_new) wr_wait_r[p] <= wr_wait_r[p] + 1'b1;
      end
      job_wait_r  <= job_alone && !i_job_grant;
      job_grant_r <= i_job_grant;
    end
  end

  // ENVIRONMENT
  // Released tags were held. The formal harness assumes it and the bench checks its own model.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_environment
    for (genvar k = 0; k < POOLS; k++) begin : gen_pool
`ifdef FORMAL
      m_release_held :
      assume property (@(posedge i_clk) disable iff (!i_rst_n)
          held_r[p][k] + count_t'(take[p][k]) >= count_t'(release_cnt[p][k]));
`else
      e_release_held :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          held_r[p][k] + count_t'(take[p][k]) >= count_t'(release_cnt[p][k]));
`endif
    end
  end

`ifdef FORMAL
  m_rekey_release_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      job_held_r + count_t'(i_job_grant) >= count_t'(i_job_rel_cnt));
`else
  e_rekey_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_held_r + count_t'(i_job_grant) >= count_t'(i_job_rel_cnt));
`endif

  // PROPERTIES
  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_port
    localparam int Q = 1 - p;

    p_grant_token :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_no_cap[p] || (TOKEN_W + 1)'(i_rd_grant[p]) + (TOKEN_W + 1)'(i_wr_grant[p])
          <= (TOKEN_W + 1)'(i_tokens[p]));

    p_bucket_depth :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_no_cap[p] || i_cap_change[p] || i_tokens[p] <= i_depth[p]);

    p_window_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        started_r && i_cfg[p].cap != cap_last_r[p] || cap_age_r[p] < SUM_W'(WINDOW - 1)
          || i_cfg[p].cap >= CAP_W'(WINDOW)
          || window_sum_nxt[p] <= SUM_W'(i_cfg[p].cap));

    p_read_quota :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !quota_valid_r[p] || i_weight != weight_last_r
          || prod_t'(held_r[p][RD_POOL]) * prod_t'(weight_sum)
             < prod_t'(RD_TAGS) * prod_t'(i_weight[p]) + prod_t'(weight_sum));

    p_read_reserve :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        held_r[p][RD_POOL] + ((held_r[Q][RD_POOL] < RD_RESERVE) ? count_t'(RD_RESERVE)
          : held_r[Q][RD_POOL]) <= count_t'(RD_TAGS));

    p_write_quota :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(i_wr_grant[p] && i_wr_valid[Q]) || i_weight != weight_last_r
          || (!take[p][WR_POOL] || prod_t'(held_r[p][WR_POOL]) * prod_t'(weight_sum)
                < prod_t'(WR_TAGS) * prod_t'(i_weight[p]))
          && (!take[p][RMW_POOL] || prod_t'(held_r[p][RMW_POOL]) * prod_t'(weight_sum)
                < prod_t'(RMW_TAGS) * prod_t'(i_weight[p])));

    p_read_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_rd_eligible[p] || i_rd_grant[p] || rd_wait_new || rd_wait_r[p] < 4'(WAIT_MAX));

    p_write_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_wr_eligible[p] || i_wr_grant[p] || wr_wait_new || wr_wait_r[p] < 4'(WAIT_MAX));
  end

  // JOB PROPERTIES
  p_rekey_token :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_no_cap[JOB] || (TOKEN_W + 1)'(i_job_grant) <= (TOKEN_W + 1)'(i_tokens[JOB]));

  p_rekey_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      started_r && cap[JOB] != cap_last_r[JOB] || cap_age_r[JOB] < SUM_W'(WINDOW - 1)
        || cap[JOB] >= CAP_W'(WINDOW)
        || window_sum_nxt[JOB] <= SUM_W'(cap[JOB]));

  p_rekey_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !job_grant_r || i_wr_grant == '0 && !i_job_grant);

  p_rekey_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_job_grant || total_t'(held_r[0][RMW_POOL]) + total_t'(held_r[1][RMW_POOL]) + total_t'(job_held_r)
        < total_t'(RMW_TAGS));

  p_rekey_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !job_alone || i_job_grant || job_wait_r < 1'(JOB_WAIT_MAX));

  // TAG STATE
  // Held counts, quota products and pool flags of the design agree with the
  // model. These make the quota properties inductive.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_state
    localparam int Q = 1 - p;

    for (genvar k = 0; k < POOLS; k++) begin : gen_pool
      h_held_match :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          count_t'(i_held[p][k]) == counted_held[p][k]);

      h_prod_match :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_weight != weight_last_r
            || prod_t'(i_prod[p][k]) == prod_t'(counted_held[p][k]) * prod_t'(weight_sum));
    end

    h_rd_flags :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rd_tag_ok[p] == (held_r[p][RD_POOL] + ((held_r[Q][RD_POOL] < RD_RESERVE) ? count_t'(RD_RESERVE)
          : held_r[Q][RD_POOL]) < count_t'(RD_TAGS))
        && (i_weight != weight_last_r
          || i_rd_quota_ok[p] == (prod_t'(i_prod[p][RD_POOL]) < prod_t'(RD_TAGS) * prod_t'(i_weight[p]))));

    h_wr_flags :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_weight != weight_last_r
          || i_wr_quota_ok[p] == (prod_t'(i_prod[p][WR_POOL]) < prod_t'(WR_TAGS) * prod_t'(i_weight[p]))
          && i_rmw_quota_ok[p] == (prod_t'(i_prod[p][RMW_POOL]) < prod_t'(RMW_TAGS) * prod_t'(i_weight[p])));
  end

  h_rekey_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_t'(i_job_held) == job_held_r);

  // One write is admitted per cycle, so at most one tag is given back
  h_refund :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (pending_r & (pending_r - 1'b1)) == '0 && !pending_r[0][RD_POOL] && !pending_r[1][RD_POOL]
        && i_wr_refund == {pending_r[1][WR_POOL], pending_r[0][WR_POOL]}
        && i_rmw_refund == {pending_r[1][RMW_POOL], pending_r[0][RMW_POOL]});

  for (genvar k = 0; k < POOLS; k++) begin : gen_counted
    h_counted_pool :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        total_t'(counted_held[0][k]) + total_t'(counted_held[1][k])
          + ((k == RMW_POOL) ? total_t'(job_held_r) : '0) <= total_t'(POOL_SIZE[k]));
  end

  h_pool_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_tag_ok == (counted_held[0][WR_POOL] + counted_held[1][WR_POOL] < count_t'(WR_TAGS))
      && i_rmw_tag_ok == (total_t'(counted_held[0][RMW_POOL]) + total_t'(counted_held[1][RMW_POOL])
                          + total_t'(job_held_r) < total_t'(RMW_TAGS)));

  // BUCKET STATE
  // A full bucket holds its fraction below the refill, and every slice of
  // the window plus the bucket and the carries still to come stays within
  // CAP. The slice helpers are built for a short window only.
  for (genvar b = 0; b < BUCKETS; b++) begin : gen_bucket
    logic settled;
    logic [FRAC_W-1:0] rate;
    assign settled = !i_no_cap[b] && !i_cap_change[b];
    assign rate = cap[b][FRAC_W-1:0] - FRAC_W'(cap[b][FRAC_W-1-:STEP_W]);

    b_bucket_flags :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_token_ge1[b] == (i_tokens[b] >= TOKEN_W'(1)) && i_token_ge2[b] == (i_tokens[b] >= TOKEN_W'(2))
          && (!settled || i_full[b] == (i_tokens[b] == i_depth[b]) && i_rate[b] == rate));

    b_full_fraction :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !settled || i_tokens[b] != i_depth[b] || i_depth[b] == '0 || i_frac[b] < i_rate[b]);

    if (WINDOW <= SLICE_MAX) begin : gen_slice
      b_window_sum :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          window_sum_nxt[b] == SUM_W'(lines[b]) + slice_sum(
          window_r[b], WINDOW - 1
      ));

      for (genvar j = 0; j < WINDOW; j++) begin : gen_length
        b_slice :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            !settled || !started_r || cap_age_r[b] < SUM_W'(j)
              || (2 * SUM_W)'(slice_sum(
            window_r[b], j
        )) + (2 * SUM_W)'(i_tokens[b]) +
            (((2 * SUM_W)'(i_frac[b]) + (2 * SUM_W)'(WINDOW - 1 - j) * (2 * SUM_W)'(i_rate[b])) >>
             FRAC_W) <= (2 * SUM_W)'(cap[b]));
      end
    end
  end

  // The job's bucket depth, kept as a property for the ports
  b_rekey_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_no_cap[JOB] || i_cap_change[JOB] || i_tokens[JOB] <= i_depth[JOB]);

  for (genvar k = 0; k < POOLS; k++) begin : gen_pool
    p_pool_size :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        total_t'(held_r[0][k]) + total_t'(held_r[1][k]) + ((k == RMW_POOL) ? total_t'(job_held_r) : '0)
          <= total_t'(POOL_SIZE[k]));
  end

  p_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_credit != '0 && i_wr_credit != '0 && (weight_dropped_r || weight_drop
        || i_rd_credit <= i_weight[i_rd_turn] && i_wr_credit <= i_weight[i_wr_turn]));

endmodule
