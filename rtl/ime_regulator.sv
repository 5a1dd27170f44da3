// Admission arbiter: weighted deficit round-robin, token buckets, tracker quotas and the re-key remap select.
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
    output logic                       o_wr_adm_job,
    output wr_line_t                   o_wr_adm_line,
    output line_data_t                 o_wr_adm_data,
    output line_mask_t                 o_wr_adm_mask,

    // RE-KEY JOB LINES
    input  logic         i_job_valid,
    input  wr_line_t     i_job_line,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rekey_share_t i_job_share,  // CONTEXTS is kept by the re-key unit
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         o_job_grant,

    // REMAP OF THE HEAD CANDIDATES (read heads 0 and 1, write heads 2 and 3)
    input logic    [2*NUM_PORTS-1:0] i_remap,
    input logic    [2*NUM_PORTS-1:0] i_remap_dst,      // served with DST, else SRC
    input logic    [2*NUM_PORTS-1:0] i_remap_wait,     // line has a job line in flight
    input logic    [2*NUM_PORTS-1:0] i_remap_ptr_wait, // line PTR while the job asks
    input kid_t                      i_rekey_src,
    input kid_t                      i_rekey_dst,
    input cipher_e                   i_src_cipher,
    input logic                      i_src_integrity,
    input cipher_e                   i_dst_cipher,
    input logic                      i_dst_integrity,

    // TAG RELEASES
    input logic [NUM_PORTS-1:0]      i_rd_rel,       // one read tag of the port freed
    input logic [NUM_PORTS-1:0][1:0] i_wr_rel_cnt,   // write tags freed
    input logic [NUM_PORTS-1:0][1:0] i_rmw_rel_cnt,  // RMW tags freed
    input logic [          1:0]      i_job_rel_cnt   // RMW tags of job lines freed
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
  localparam int REL_W = 3;  // two-bit release count plus a refund
  localparam int JOB = NUM_PORTS;  // bucket of the job
  localparam int BUCKETS = NUM_PORTS + 1;
  localparam int RD_CAND = 0;  // candidate of a port's read head, and of its write head
  localparam int WR_CAND = NUM_PORTS;
  localparam int UNIT_W = WEIGHT_W + 1;

  typedef logic [HELD_W-1:0] held_t;
  typedef logic [PROD_W-1:0] prod_t;
  typedef logic [WEIGHT_W-1:0] weight_t;
  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [UNIT_W-1:0] unit_t;

  // WEIGHTS
  weight_t [NUM_PORTS-1:0] weight;
  weight_t [NUM_PORTS-1:0] weight_r;
  sum_t weight_sum;
  logic weight_change;
  weight_t job_weight;

  // ELIGIBILITY
  logic [NUM_PORTS-1:0] rd_ready;  // eligible but for a remap wait
  logic job_room;  // the job could be granted, but for its request
  logic [2*NUM_PORTS-1:0] remap_wait;
  logic [2*NUM_PORTS-1:0] wait_r;  // remap waits of the last cycle
  logic [NUM_PORTS-1:0] rd_eligible;
  logic [NUM_PORTS-1:0] wr_ready;
  logic [NUM_PORTS-1:0] wr_eligible;
  logic job_eligible;
  logic [NUM_PORTS-1:0] wr_needs_tag;
  logic [NUM_PORTS-1:0] rmw_needs_tag;
  logic [NUM_PORTS-1:0] rd_tag_ok_r;
  logic [NUM_PORTS-1:0] rd_quota_ok_r;
  logic wr_tag_ok_r;
  logic rmw_tag_ok_r;
  logic [NUM_PORTS-1:0] wr_quota_ok_r;
  logic [NUM_PORTS-1:0] rmw_quota_ok_r;
  logic [BUCKETS-1:0] token_ge1_r;
  logic [BUCKETS-1:0] token_ge2_r;

  // ROUND-ROBIN STATE
  logic rd_turn_r;
  weight_t rd_credit_r;
  logic rd_hold;
  logic rd_lost;
  logic [NUM_PORTS-1:0] rd_pick;
  logic wr_turn_r;
  weight_t wr_credit_r;
  logic wr_hold;
  logic wr_lost;
  logic wr_advance;
  logic wr_wraps;  // the turn passes from port 1 to port 0
  logic job_pick;
  logic [NUM_PORTS-1:0] wr_pick;
  logic wr_port1;  // port 1 picked unless the job is
  logic job_turn_r;
  unit_t job_credit_r;
  logic job_unit_r;  // unit kept from the job's last turn
  unit_t job_units;
  logic job_afford;
  logic job_block_r;  // write slot taken by the last job grant
  logic free_job_r;  // the last free slot went to the job

  // HELD TAGS AND QUOTA PRODUCTS (index port, pool)
  held_t [NUM_PORTS-1:0][POOLS-1:0] held_r;
  held_t [NUM_PORTS-1:0][POOLS-1:0] held_nxt;
  prod_t [NUM_PORTS-1:0][POOLS-1:0] prod_r;
  prod_t [NUM_PORTS-1:0][POOLS-1:0] prod_nxt;
  logic [NUM_PORTS-1:0][POOLS-1:0] take;
  logic [NUM_PORTS-1:0][POOLS-1:0][REL_W-1:0] release_cnt;
  logic [NUM_PORTS-1:0] wr_refund_r;  // write tag counted for a line that failed KID_RANGE
  logic [NUM_PORTS-1:0] rmw_refund_r;
  held_t job_held_r;
  held_t job_held_nxt;

  // TOKEN BUCKETS
  logic [BUCKETS-1:0][CAP_W-1:0] bucket_cap;
  logic [BUCKETS-1:0] no_cap;
  logic [BUCKETS-1:0][1:0] draw;
  logic [BUCKETS-1:0][CAP_W-1:0] cap_r;
  logic [BUCKETS-1:0] cap_change;
  logic [BUCKETS-1:0][TOKEN_W-1:0] depth;
  logic [BUCKETS-1:0][FRAC_W-1:0] rate_r;
  logic [BUCKETS-1:0][FRAC_W-1:0] frac_r;
  logic [BUCKETS-1:0][TOKEN_W-1:0] tokens_r;
  logic [BUCKETS-1:0] full_r;

  // REMAP
  logic [NUM_PORTS-1:0] src_allowed;
  logic [NUM_PORTS-1:0] dst_allowed;
  logic [NUM_PORTS-1:0] wr_range_fail;
  rd_line_t [NUM_PORTS-1:0] rd_served;
  wr_line_t [NUM_PORTS-1:0] wr_served;

  // WEIGHTS
  // A weight of zero counts as one, so that a port is never locked out.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      weight[p] = (i_cfg[p].weight == '0) ? weight_t'(1) : i_cfg[p].weight;
      bucket_cap[p] = i_cfg[p].cap;
    end
    job_weight = (i_job_share.weight == '0) ? weight_t'(1) : i_job_share.weight;
    bucket_cap[JOB] = i_job_share.cap;
    for (int b = 0; b < BUCKETS; b++) no_cap[b] = (bucket_cap[b] >= CAP_W'(WINDOW));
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
      rd_ready[p] = i_rd_valid[p] && rd_tag_ok_r[p] && rd_quota_ok_r[p]
                    && (no_cap[p] || token_ge1_r[p]) && !i_bank_stall;
    end
  end
  assign rd_eligible = rd_ready & ~wait_r[RD_CAND+:NUM_PORTS];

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
      wr_ready[p] = i_wr_valid[p] && tag_ok && !i_bank_stall && !job_block_r
                    && (no_cap[p] || token_ge2_r[p] || (token_ge1_r[p] && !i_rd_valid[p]));
    end
  end
  assign wr_eligible = wr_ready & ~wait_r[WR_CAND+:NUM_PORTS];

  // The job needs a token and a free RMW tag. Its CONTEXTS bound is kept by
  // the re-key unit, which drops i_job_valid at the bound.
  assign job_room = rmw_tag_ok_r && (no_cap[JOB] || token_ge1_r[JOB]) && !job_block_r;
  assign job_eligible = i_job_valid && job_room && !i_bank_stall;
  assign job_units = unit_t'(job_weight) + unit_t'(job_unit_r);
  assign job_afford = (job_units >= unit_t'(2));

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

  // REMAP WAITS
  // A head on line PTR waits only for a job line that could be granted in
  // this cycle, because a job held back by its cap, the RMW pool or the slot
  // after its last grant would leave the head waiting with no bound. The
  // term is taken from flags registered in the last cycle, which keeps the
  // grant logic out of it. A head that goes ahead is served with SRC.
  assign remap_wait = i_remap_wait | (i_remap_ptr_wait & {2 * NUM_PORTS{job_room}});

  // The waits leave the remap compare late in the cycle, so the picks use
  // the waits of the last cycle and a wait of this cycle only drops the
  // grant. The first cycle of a wait then loses its slot, and the cycle after
  // a wait still leaves the head out. A head that waits with its port's turn
  // keeps the turn and its credit, and the slot goes to the others without
  // charge.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wait_r <= '0;
    else wait_r <= remap_wait;
  end

  // READ PICK
  assign rd_pick = drr_grant(rd_eligible, rd_turn_r);
  assign o_rd_grant = rd_pick & ~remap_wait[RD_CAND+:NUM_PORTS];
  assign rd_hold = rd_ready[rd_turn_r] && wait_r[RD_CAND+rd_turn_r];
  assign rd_lost = (rd_pick & remap_wait[RD_CAND+:NUM_PORTS]) != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_turn_r   <= 1'b0;
      rd_credit_r <= weight_t'(1);
    end else begin
      if (!i_bank_stall && !rd_hold && !rd_lost) begin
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
      end
    end
  end

  // WRITE PICK
  // The job takes its turn when the turn passes from port 1 to port 0, with
  // its own weight in units and two units to a line. A unit it cannot spend
  // is kept for its next turn, so a weight of 1 gives one job line every
  // second round. Outside its turn the job goes only when no port is
  // eligible, on a single unit if need be, so that its pick stays off the
  // ports' eligibility and an idle write side never holds it back.
  // While a port's head waits with the turn, the job and the other port take
  // the free slots in turn. The job must not be shut out there, because the
  // head may be waiting for the job's line at PTR.
  assign wr_hold = !job_turn_r && wr_ready[wr_turn_r] && wait_r[WR_CAND+wr_turn_r];

  always_comb begin
    if (job_turn_r) job_pick = job_eligible;
    else if (wr_hold) job_pick = job_eligible && !(free_job_r && wr_eligible[!wr_turn_r]);
    else job_pick = job_eligible && (wr_eligible == '0);
  end
  assign wr_pick = drr_grant(wr_eligible, wr_turn_r);
  assign wr_port1 = wr_pick[1];
  assign o_job_grant = job_pick;
  assign o_wr_grant = job_pick ? '0 : wr_pick & ~remap_wait[WR_CAND+:NUM_PORTS];
  assign wr_lost = !job_pick && (wr_pick & remap_wait[WR_CAND+:NUM_PORTS]) != '0;
  assign wr_advance = !i_bank_stall && !job_block_r && !wr_hold && !wr_lost;

  // The ports keep their place through the job's turn, and a job line
  // outside it leaves port 0 to follow with a fresh credit. Without a job
  // line the ports step exactly as with no job.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_turn_r   <= 1'b0;
      wr_credit_r <= weight_t'(1);
    end else begin
      if (wr_advance) begin
        if (o_job_grant) begin
          if (!job_turn_r) begin
            wr_turn_r   <= 1'b0;
            wr_credit_r <= weight[0];
          end
        end else if (wr_eligible[wr_turn_r] && wr_credit_r > weight_t'(1)) begin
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

  // Port 1 ends its turn, or port 0 is passed over for port 1's last unit
  assign wr_wraps = wr_turn_r ? !(wr_eligible[1] && wr_credit_r > weight_t'(1))
                              : !wr_eligible[0] && wr_eligible[1] && weight[1] == weight_t'(1);

  // JOB TURN
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_turn_r   <= 1'b0;
      job_credit_r <= '0;
      job_unit_r   <= 1'b0;
      job_block_r  <= 1'b0;
      free_job_r   <= 1'b0;
    end else begin
      job_block_r <= o_job_grant;
      if (wr_hold && (o_job_grant || o_wr_grant != '0)) free_job_r <= o_job_grant;
      if (wr_advance) begin
        if (job_turn_r && o_job_grant) begin
          job_turn_r   <= (job_credit_r >= unit_t'(4));
          job_credit_r <= job_credit_r - unit_t'(2);
          job_unit_r   <= (job_credit_r == unit_t'(3));
        end else if (o_job_grant) begin
          job_turn_r   <= (job_units >= unit_t'(4));
          job_credit_r <= job_units - unit_t'(2);
          job_unit_r   <= (job_units == unit_t'(3));
        end else if (wr_wraps && job_eligible) begin
          job_turn_r   <= job_afford;
          job_credit_r <= job_units;
          job_unit_r   <= !job_afford;
        end else begin
          job_turn_r <= 1'b0;
          if (job_turn_r) job_unit_r <= 1'b0;
        end
      end
    end
  end

  // REMAP SELECT
  // The ALLOW checks of SRC and DST use settled inputs only, so the served
  // line is a select by the remap flags at the end of the admission path.
  // The epoch is never remapped. A host line was counted by its intake in
  // the epoch of its handshake, and the count is closed in that epoch.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      src_allowed[p] = (i_rekey_src >= i_cfg[p].kid_lo) && (i_rekey_src <= i_cfg[p].kid_hi);
      dst_allowed[p] = (i_rekey_dst >= i_cfg[p].kid_lo) && (i_rekey_dst <= i_cfg[p].kid_hi);
    end
  end

  // Key of a remapped head as served. A head that carries no error takes SRC
  // or DST with its flags, and fails KID_RANGE where its port's ALLOW range
  // does not hold that key ID.
  typedef struct packed {
    kid_t       kid;
    cipher_e    cipher;
    logic       integrity;
    err_cause_e err;
  } line_key_t;

  function automatic line_key_t served_key(input line_key_t key, input logic dst, input logic port);
    line_key_t served;
    served = key;
    if (key.err == ERR_NONE) begin
      served.kid = dst ? i_rekey_dst : i_rekey_src;
      served.cipher = dst ? i_dst_cipher : i_src_cipher;
      served.integrity = dst ? i_dst_integrity : i_src_integrity;
      if (!(dst ? dst_allowed[port] : src_allowed[port])) served.err = ERR_KID_RANGE;
    end
    return served;
  endfunction

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      rd_line_t rd;
      wr_line_t wr;

      rd = i_rd_line[p];
      if (i_remap[RD_CAND+p]) begin
        {rd.kid, rd.cipher, rd.integrity, rd.err} =
            served_key({rd.kid, rd.cipher, rd.integrity, rd.err}, i_remap_dst[RD_CAND+p], 1'(p));
      end
      rd_served[p] = rd;

      wr = i_wr_line[p];
      if (i_remap[WR_CAND+p]) begin
        {wr.kid, wr.cipher, wr.integrity, wr.err} =
            served_key({wr.kid, wr.cipher, wr.integrity, wr.err}, i_remap_dst[WR_CAND+p], 1'(p));
      end
      wr_range_fail[p] = (i_wr_line[p].err == ERR_NONE) && (wr.err == ERR_KID_RANGE);

      // A host line fetches and writes under the same key
      wr.job = 1'b0;
      wr.src_kid = wr.kid;
      wr.src_cipher = wr.cipher;
      wr.src_integrity = wr.integrity;
      wr.src_epoch = wr.epoch;
      wr_served[p] = wr;
    end
  end

  // ADMISSION MUX
  assign o_rd_adm_valid = |o_rd_grant;
  assign o_rd_adm_port  = rd_pick[1];
  assign o_rd_adm_line  = rd_pick[1] ? rd_served[1] : rd_served[0];

  // The port select leaves out the job and the waits, so that the wide
  // muxes wait on neither. A job line merges nothing, so its mask is empty.
  always_comb begin
    o_wr_adm_line = wr_port1 ? wr_served[1] : wr_served[0];
    if (o_job_grant) begin
      o_wr_adm_line = i_job_line;
      o_wr_adm_line.job = 1'b1;
    end
  end
  assign o_wr_adm_valid = (|o_wr_grant) || o_job_grant;
  assign o_wr_adm_port  = o_wr_grant[1];
  assign o_wr_adm_job   = o_job_grant;
  assign o_wr_adm_data  = wr_port1 ? i_wr_data[1] : i_wr_data[0];
  assign o_wr_adm_mask  = o_job_grant ? '0 : wr_port1 ? i_wr_mask[1] : i_wr_mask[0];

  // HELD TAGS
  // Quota products held x (w0 + w1) are stepped by the weight sum, and
  // rebuilt from the held counts in the cycle after a weight change, which
  // keeps the multiply off the grant path.
  // A write head that fails KID_RANGE at the remap takes no tag in the
  // tracker. Its tag is counted here as usual and given back in the next
  // cycle, which keeps the remap compare off the pool flags.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      take[p][RD_POOL] = o_rd_grant[p];
      take[p][WR_POOL] = o_wr_grant[p] && wr_needs_tag[p];
      take[p][RMW_POOL] = o_wr_grant[p] && rmw_needs_tag[p];
      release_cnt[p][RD_POOL] = REL_W'(i_rd_rel[p]);
      release_cnt[p][WR_POOL] = REL_W'(i_wr_rel_cnt[p]) + REL_W'(wr_refund_r[p]);
      release_cnt[p][RMW_POOL] = REL_W'(i_rmw_rel_cnt[p]) + REL_W'(rmw_refund_r[p]);
      for (int k = 0; k < POOLS; k++) begin
        prod_t base;
        held_nxt[p][k] = held_r[p][k] + held_t'(take[p][k]) - held_t'(release_cnt[p][k]);
        base = weight_change ? prod_t'(held_r[p][k] * weight_sum) : prod_r[p][k];
        prod_nxt[p][k] = base + (take[p][k] ? prod_t'(weight_sum) : '0)
                       - prod_t'(release_cnt[p][k] * weight_sum);
      end
    end
  end
  assign job_held_nxt = job_held_r + held_t'(o_job_grant) - held_t'(i_job_rel_cnt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r       <= '0;
      prod_r       <= '0;
      job_held_r   <= '0;
      wr_refund_r  <= '0;
      rmw_refund_r <= '0;
    end else begin
      held_r     <= held_nxt;
      prod_r     <= prod_nxt;
      job_held_r <= job_held_nxt;
      for (int p = 0; p < NUM_PORTS; p++) begin
        wr_refund_r[p]  <= take[p][WR_POOL] && wr_range_fail[p];
        rmw_refund_r[p] <= take[p][RMW_POOL] && wr_range_fail[p];
      end
    end
  end

  // POOL AND QUOTA FLAGS FOR THE NEXT CYCLE
  // Read tags leave RD_RESERVE free for a port below its reserve. Job lines
  // draw on the RMW pool beside the ports.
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
      rmw_tag_ok_r <= (PROD_W'(held_nxt[0][RMW_POOL]) + PROD_W'(held_nxt[1][RMW_POOL])
                       + PROD_W'(job_held_nxt)) < PROD_W'(RMW_TAGS);
    end
  end

  // TOKEN BUCKETS
  // A bucket of depth D refills CAP - D + 1 lines per window and stops its
  // fraction while it is full. A window then never sees more than CAP lines,
  // because a full bucket restarts just after a carry. A CAP change clears
  // the fraction and cuts the bucket to the new depth for the same reason.
  // The job has a bucket of its own under the same rules.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) draw[p] = 2'(o_rd_grant[p]) + 2'(o_wr_grant[p]);
    draw[JOB] = 2'(o_job_grant);
    for (int b = 0; b < BUCKETS; b++) begin
      cap_change[b] = (bucket_cap[b] != cap_r[b]);
      if (no_cap[b]) depth[b] = TOKEN_W'(TOKEN_MAX);
      else if (bucket_cap[b] == '0) depth[b] = '0;
      else depth[b] = TOKEN_W'(bucket_cap[b][FRAC_W-1-:STEP_W]) + 1'b1;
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
      for (int b = 0; b < BUCKETS; b++) begin
        logic [   FRAC_W:0] frac_sum;
        logic [TOKEN_W-1:0] tokens_left;
        logic [TOKEN_W-1:0] tokens_nxt;
        logic [ FRAC_W-1:0] frac_nxt;
        frac_sum = {1'b0, frac_r[b]} + {1'b0, rate_r[b]};
        tokens_left = tokens_r[b] - TOKEN_W'(draw[b]);
        if (no_cap[b]) begin
          tokens_nxt = TOKEN_W'(TOKEN_MAX);
          frac_nxt   = '0;
        end else if (cap_change[b]) begin
          tokens_nxt = (tokens_left > depth[b]) ? depth[b] : tokens_left;
          frac_nxt   = '0;
        end else if (full_r[b] && draw[b] == '0) begin
          tokens_nxt = tokens_r[b];
          frac_nxt   = frac_r[b];
        end else begin
          tokens_nxt = tokens_left + TOKEN_W'(frac_sum[FRAC_W]);
          frac_nxt   = frac_sum[FRAC_W-1:0];
        end
        cap_r[b] <= bucket_cap[b];
        rate_r[b] <= bucket_cap[b][FRAC_W-1:0] - FRAC_W'(bucket_cap[b][FRAC_W-1-:STEP_W]);
        frac_r[b] <= frac_nxt;
        tokens_r[b] <= tokens_nxt;
        full_r[b] <= (tokens_nxt == depth[b]);
        token_ge1_r[b] <= (tokens_nxt >= TOKEN_W'(1));
        token_ge2_r[b] <= (tokens_nxt >= TOKEN_W'(2));
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rd_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_rd_grant));

  a_wr_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({o_job_grant, o_wr_grant}));

  a_rd_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_rd_grant & ~i_rd_valid) == '0);

  a_wr_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_wr_grant & ~i_wr_valid) == '0);

  a_job_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_grant |-> i_job_valid);

  a_no_grant_in_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bank_stall |-> (o_rd_grant == '0) && (o_wr_grant == '0) && !o_job_grant);

  a_no_grant_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ({o_wr_grant, o_rd_grant} & remap_wait) == '0);

  a_no_grant_beside_job_at_ptr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_job_grant |-> ({o_wr_grant, o_rd_grant} & i_remap_ptr_wait) == '0);

  a_job_slot_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    job_block_r |-> (o_wr_grant == '0) && !o_job_grant);

  a_job_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    job_turn_r |-> job_credit_r >= unit_t'(2));

  a_rd_tag_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_adm_valid |-> (int'(held_r[0][RD_POOL]) + int'(held_r[1][RD_POOL])) < RD_TAGS);

  a_wr_tag_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (take[0][WR_POOL] || take[1][WR_POOL])
      |-> (int'(held_r[0][WR_POOL]) + int'(held_r[1][WR_POOL])) < WR_TAGS);

  a_rmw_tag_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (take[0][RMW_POOL] || take[1][RMW_POOL] || o_job_grant)
      |-> (int'(held_r[0][RMW_POOL]) + int'(held_r[1][RMW_POOL]) + int'(job_held_r)) < RMW_TAGS);

  a_no_job_release_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(job_held_r) + int'(o_job_grant) >= int'(i_job_rel_cnt))
  else $error("ime_regulator: more job RMW tags released than held");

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

    a_credit_nonzero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_credit_r != '0 && wr_credit_r != '0);
  end

  for (genvar b = 0; b < BUCKETS; b++) begin : gen_bucket_check
    a_grant_has_token :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !no_cap[b] |-> int'(draw[b]) <= int'(tokens_r[b]));

    a_bucket_depth :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !no_cap[b] && !cap_change[b] |-> tokens_r[b] <= depth[b]);
  end
`endif

endmodule
