// Background re-key job: job registers and states, line walker, hole list and the remap compares.
module ime_rekey
  import ime_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // REGISTERS
    input  rekey_cfg_t                       i_cfg,         // SRC, DST, BASE, LINES as last written
    /* verilator lint_off UNUSEDSIGNAL */
    input  rekey_share_t                     i_share,       // WEIGHT and CAP are the regulator's
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             i_ctrl_valid,  // REKEY_CTRL write, access phase
    input  logic          [             3:0] i_ctrl,
    input  logic          [REKEY_HOLE_W-1:0] i_hole_index,
    output rekey_status_t                    o_status,
    output rekey_ptr_t                       o_ptr,
    output line_idx_t                        o_fail_line,
    output logic                             o_hole_valid,  // i_hole_index below the hole count
    output line_idx_t                        o_hole_line,
    output logic          [            31:0] o_written,
    output logic                             o_end,         // the run reached DONE or STOPPED

    // KEY STATE
    output logic    o_held,           // state is not IDLE, SRC and DST are held
    output kid_t    o_src,            // latched at START
    output kid_t    o_dst,
    input  logic    i_key_busy,       // a key command is running
    input  kid_t    i_key_busy_kid,
    input  logic    i_src_valid,      // flags of i_cfg.src and i_cfg.dst
    input  cipher_e i_src_cipher,
    input  logic    i_src_integrity,
    input  logic    i_dst_valid,
    input  cipher_e i_dst_cipher,
    input  logic    i_dst_integrity,
    input  logic    i_epoch,
    input  logic    i_bank_stall_early,  // a switch stall starts in the next cycle

    // JOB LINES TO THE REGULATOR
    output logic     o_req_valid,  // a job line may be admitted this cycle
    output wr_line_t o_req_line,   // line PTR, DST in kid and flags, SRC in src_*
    input  logic     i_grant,
    input  rmw_tag_t i_grant_tag,

    // JOB LINE ENDS FROM THE TRACKER
    input logic     i_done_valid,  // OKAY B of the job's write
    input rmw_tag_t i_done_tag,
    input logic     i_fail_valid,  // fetch error, MAC, KEY_UE or DS_WR
    input rmw_tag_t i_fail_tag,

    // REMAP OF THE REGULATOR'S CANDIDATES (read heads 0 and 1, write heads 2 and 3)
    input  logic      [3:0] i_cand_valid,
    input  line_idx_t [3:0] i_cand_line,
    input  kid_t      [3:0] i_cand_kid,
    output logic      [3:0] o_cand_remap,     // kid is SRC or DST, line in the region, job held
    output logic      [3:0] o_cand_dst,       // served with DST, else SRC
    output logic      [3:0] o_cand_wait,      // line has a job line in flight
    output logic      [3:0] o_cand_ptr_wait,  // line PTR while the job asks
    output cipher_e         o_src_cipher,     // SRC and DST flags latched at START
    output logic            o_src_integrity,
    output cipher_e         o_dst_cipher,
    output logic            o_dst_integrity
);

  localparam int CANDS = 4;
  localparam int COUNT_W = REKEY_HOLE_W + 1;
  localparam int CTRL_START = 0;
  localparam int CTRL_STOP = 1;
  localparam int CTRL_RESUME = 2;
  localparam int CTRL_RELEASE = 3;

  typedef rekey_ptr_t ptr_t;
  typedef logic [COUNT_W-1:0] count_t;

  localparam ptr_t LINE_TOP = ptr_t'(1) << LINE_IDX_W;
  localparam count_t HOLES_ALL = count_t'(REKEY_HOLES);
  localparam count_t CONTEXTS_MAX = count_t'(RMW_TAGS);

  // COMMANDS
  logic                                            cmd_onehot;
  logic                                            key_busy;
  ptr_t                                            cfg_end_r;
  logic                                            past_top;
  rekey_code_e                                     cmd_code;
  logic                                            cmd_taken;
  logic                                            take_start;
  logic                                            take_stop;
  logic                                            take_resume;
  logic                                            take_release;

  // JOB REGISTERS
  kid_t                                            src_r;
  kid_t                                            dst_r;
  cipher_e                                         src_cipher_r;
  logic                                            src_integrity_r;
  cipher_e                                         dst_cipher_r;
  logic                                            dst_integrity_r;
  line_idx_t                                       base_r;
  ptr_t                                            region_end_r;

  // STATE
  rekey_state_e                                    state_r;
  rekey_state_e                                    state_nxt;
  logic                                            stopping_r;
  logic                                            stopping_nxt;
  logic                                            stop_seen;
  logic                                            run_failed_r;  // a line failed since START or RESUME
  logic                                            run_failed_nxt;
  logic                                            error_r;
  logic                                            refused_r;
  rekey_code_e                                     code_r;
  logic                                            end_pulse_r;
  logic                                            held;

  // LINE WALKER
  ptr_t                                            ptr_r;
  ptr_t                                            ptr_step;
  logic                                            at_end_r;
  logic                                            at_end_nxt;
  count_t                                          contexts;
  logic                                            req_valid_r;
  logic                                            req_valid_nxt;

  // JOB LINES IN FLIGHT (by RMW tag)
  logic         [   RMW_TAGS-1:0]                  flight_valid_r;
  line_idx_t    [   RMW_TAGS-1:0]                  flight_line_r;
  count_t                                          flight_count_r;
  count_t                                          flight_left;
  count_t                                          flight_count_nxt;
  logic                                            flight_empty_nxt;
  line_idx_t                                       fail_line;

  // HOLES
  logic         [REKEY_HOLES-1:0]                  hole_valid_r;
  line_idx_t    [REKEY_HOLES-1:0]                  hole_line_r;
  count_t                                          hole_count_r;
  count_t                                          hole_count_nxt;

  // RESULTS
  line_idx_t                                       fail_line_r;
  logic         [           31:0]                  written_r;

  // REMAP COMPARES
  logic         [      CANDS-1:0]                  kid_hit;
  logic         [      CANDS-1:0]                  in_region;
  logic         [      CANDS-1:0]                  below_ptr;
  logic         [      CANDS-1:0]                  at_ptr;
  logic         [      CANDS-1:0][   RMW_TAGS-1:0] flight_match;
  logic         [      CANDS-1:0][REKEY_HOLES-1:0] hole_match;

  // COMMAND CHECKS
  // END is summed a cycle ahead to keep the adder off the command path. A
  // REKEY_BASE or REKEY_LINES write reaches i_cfg at least a cycle before
  // the access phase of the next APB transfer, so the sum is always current
  // when a command is checked.
  always_ff @(posedge i_clk) begin
    cfg_end_r <= ptr_t'(i_cfg.base) + ptr_t'(i_cfg.lines);
  end

  assign cmd_onehot = (i_ctrl != '0) && ((i_ctrl & (i_ctrl - 1'b1)) == '0);
  assign key_busy = i_key_busy && ((i_key_busy_kid == i_cfg.src) || (i_key_busy_kid == i_cfg.dst));
  assign past_top = (cfg_end_r > LINE_TOP);

  always_comb begin
    cmd_code = REKEY_OK;
    if (!cmd_onehot) begin
      cmd_code = REKEY_BAD_CMD;
    end else if (i_ctrl[CTRL_START]) begin
      if (state_r != REKEY_IDLE) cmd_code = REKEY_NOT_IDLE;
      else if (i_cfg.src == i_cfg.dst) cmd_code = REKEY_SAME_KID;
      else if (key_busy) cmd_code = REKEY_KEY_BUSY;
      else if (!i_src_valid || !i_dst_valid) cmd_code = REKEY_KID_INVALID;
      else if (i_cfg.lines == '0) cmd_code = REKEY_NO_LINES;
      else if (past_top) cmd_code = REKEY_PAST_TOP;
    end else if (i_ctrl[CTRL_STOP]) begin
      if (state_r != REKEY_RUNNING) cmd_code = REKEY_BAD_STATE;
    end else if (i_ctrl[CTRL_RESUME]) begin
      if (state_r != REKEY_STOPPED) cmd_code = REKEY_BAD_STATE;
      else if (hole_count_r == HOLES_ALL) cmd_code = REKEY_HOLES_FULL;
    end else begin
      if (state_r != REKEY_DONE && state_r != REKEY_STOPPED) cmd_code = REKEY_BAD_STATE;
    end
  end

  assign cmd_taken = i_ctrl_valid && (cmd_code == REKEY_OK);
  assign take_start = cmd_taken && i_ctrl[CTRL_START];
  assign take_stop = cmd_taken && i_ctrl[CTRL_STOP];
  assign take_resume = cmd_taken && i_ctrl[CTRL_RESUME];
  assign take_release = cmd_taken && i_ctrl[CTRL_RELEASE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refused_r <= 1'b0;
      code_r    <= REKEY_OK;
    end else if (i_ctrl_valid) begin
      refused_r <= !cmd_taken;
      code_r    <= cmd_code;
    end
  end

  // JOB REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      src_r           <= '0;
      dst_r           <= '0;
      src_cipher_r    <= CIPH_BYPASS;
      src_integrity_r <= 1'b0;
      dst_cipher_r    <= CIPH_BYPASS;
      dst_integrity_r <= 1'b0;
      base_r          <= '0;
      region_end_r    <= '0;
    end else if (take_start) begin
      src_r           <= i_cfg.src;
      dst_r           <= i_cfg.dst;
      src_cipher_r    <= i_src_cipher;
      src_integrity_r <= i_src_integrity;
      dst_cipher_r    <= i_dst_cipher;
      dst_integrity_r <= i_dst_integrity;
      base_r          <= i_cfg.base;
      region_end_r    <= cfg_end_r;
    end
  end

  // LINES IN FLIGHT
  // A tag that ends in the cycle it is granted again belongs to the new line.
  assign flight_left = flight_count_r - count_t'(i_done_valid) - count_t'(i_fail_valid);
  assign flight_count_nxt = flight_left + count_t'(i_grant);
  assign flight_empty_nxt = (flight_left == '0) && !i_grant;
  assign fail_line = flight_line_r[i_fail_tag];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_valid_r <= '0;
      flight_count_r <= '0;
    end else begin
      for (int t = 0; t < RMW_TAGS; t++) begin
        if (i_grant && i_grant_tag == rmw_tag_t'(t)) begin
          flight_valid_r[t] <= 1'b1;
        end else if ((i_done_valid && i_done_tag == rmw_tag_t'(t))
                     || (i_fail_valid && i_fail_tag == rmw_tag_t'(t))) begin
          flight_valid_r[t] <= 1'b0;
        end
      end
      flight_count_r <= flight_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_grant) flight_line_r[i_grant_tag] <= ptr_r[LINE_IDX_W-1:0];
  end

  // STATE
  // A run ends once nothing is in flight, after a stop or with every line
  // admitted. It is DONE when every line was admitted and no line of this
  // run failed. A STOP taken after the last admission then leaves the end
  // as it was, and a RESUME with PTR at the end ends in DONE.
  assign stop_seen = take_stop || i_fail_valid;
  assign run_failed_nxt = !(take_start || take_resume) && (run_failed_r || i_fail_valid);

  always_comb begin
    state_nxt = state_r;
    stopping_nxt = stopping_r;
    if (take_start || take_resume) begin
      state_nxt = REKEY_RUNNING;
    end else if (take_release) begin
      state_nxt = REKEY_IDLE;
    end else if (state_r == REKEY_RUNNING) begin
      stopping_nxt = stopping_r || stop_seen;
      if (flight_empty_nxt && (stopping_nxt || at_end_r)) begin
        state_nxt = (at_end_r && !run_failed_nxt) ? REKEY_DONE : REKEY_STOPPED;
        stopping_nxt = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= REKEY_IDLE;
      stopping_r   <= 1'b0;
      run_failed_r <= 1'b0;
      end_pulse_r  <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      stopping_r   <= stopping_nxt;
      run_failed_r <= run_failed_nxt;
      end_pulse_r  <= (state_r == REKEY_RUNNING) && (state_nxt != REKEY_RUNNING);
    end
  end

  assign held = (state_r != REKEY_IDLE);

  // LINE WALKER
  // The request is a register, so the regulator sees it early and it never
  // depends on the grant of its own cycle.
  assign ptr_step = ptr_r + 1'b1;

  always_comb begin
    if (i_share.contexts == '0) contexts = count_t'(1);
    else if (count_t'(i_share.contexts) > CONTEXTS_MAX) contexts = CONTEXTS_MAX;
    else contexts = count_t'(i_share.contexts);
  end

  always_comb begin
    at_end_nxt = at_end_r;
    if (take_start) at_end_nxt = 1'b0;
    else if (i_grant) at_end_nxt = (ptr_step == region_end_r);
  end

  assign hole_count_nxt = (take_start || take_release) ? '0 : hole_count_r + count_t'(i_fail_valid);
  assign req_valid_nxt = (state_nxt == REKEY_RUNNING) && !stopping_nxt && !at_end_nxt
                      && (flight_count_nxt < contexts)
                      && ((hole_count_nxt + flight_count_nxt) < HOLES_ALL);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r       <= '0;
      at_end_r    <= 1'b0;
      req_valid_r <= 1'b0;
    end else begin
      if (take_start) ptr_r <= ptr_t'(i_cfg.base);
      else if (i_grant) ptr_r <= ptr_step;
      at_end_r    <= at_end_nxt;
      req_valid_r <= req_valid_nxt;
    end
  end

  // HOLES AND RESULTS
  // Admission keeps a free hole entry for every line in flight, so a failure
  // always finds one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hole_valid_r <= '0;
      hole_count_r <= '0;
      error_r      <= 1'b0;
      fail_line_r  <= '0;
      written_r    <= '0;
    end else begin
      hole_count_r <= hole_count_nxt;
      if (take_start || take_release) begin
        hole_valid_r <= '0;
      end else if (i_fail_valid) begin
        hole_valid_r[hole_count_r[REKEY_HOLE_W-1:0]] <= 1'b1;
      end

      if (take_start) begin
        error_r     <= 1'b0;
        fail_line_r <= '0;
      end else if (i_fail_valid) begin
        error_r <= 1'b1;
        if (!error_r) fail_line_r <= fail_line;
      end

      if (take_start) written_r <= '0;
      else if (i_done_valid) written_r <= written_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fail_valid) hole_line_r[hole_count_r[REKEY_HOLE_W-1:0]] <= fail_line;
  end

  // REMAP COMPARES
  // Every operand is a register or a registered candidate, and no sum is
  // formed here: this is on the admission path. The waits leave out the
  // region compares, because a line in flight and the line at PTR while a
  // request is up both lie in the region of a held job. The wait at PTR is
  // reported apart, and the regulator drops it when the job cannot be
  // granted there.
  always_comb begin
    for (int c = 0; c < CANDS; c++) begin
      ptr_t line;
      line = ptr_t'(i_cand_line[c]);
      kid_hit[c] = (i_cand_kid[c] == src_r) || (i_cand_kid[c] == dst_r);
      in_region[c] = (i_cand_line[c] >= base_r) && (line < region_end_r);
      below_ptr[c] = (line < ptr_r);
      at_ptr[c] = (line == ptr_r);
      for (int t = 0; t < RMW_TAGS; t++) begin
        flight_match[c][t] = flight_valid_r[t] && (flight_line_r[t] == i_cand_line[c]);
      end
      for (int h = 0; h < REKEY_HOLES; h++) begin
        hole_match[c][h] = hole_valid_r[h] && (hole_line_r[h] == i_cand_line[c]);
      end
      o_cand_remap[c] = i_cand_valid[c] && held && kid_hit[c] && in_region[c];
      o_cand_dst[c] = below_ptr[c] && (hole_match[c] == '0);
      o_cand_wait[c] = i_cand_valid[c] && kid_hit[c] && (flight_match[c] != '0);
      o_cand_ptr_wait[c] = i_cand_valid[c] && kid_hit[c] && at_ptr[c] && req_valid_r;
    end
  end

  // OUTPUTS
  assign o_status.state = state_r;
  assign o_status.stopping = stopping_r;
  assign o_status.error = error_r;
  assign o_status.refused = refused_r;
  assign o_status.code = code_r;
  assign o_status.holes = hole_count_r;
  assign o_ptr = ptr_r;
  assign o_fail_line = fail_line_r;
  assign o_hole_valid = hole_valid_r[i_hole_index];
  assign o_hole_line = o_hole_valid ? hole_line_r[i_hole_index] : '0;
  assign o_written = written_r;
  assign o_end = end_pulse_r;

  assign o_held = held;
  assign o_src = src_r;
  assign o_dst = dst_r;
  assign o_src_cipher = src_cipher_r;
  assign o_src_integrity = src_integrity_r;
  assign o_dst_cipher = dst_cipher_r;
  assign o_dst_integrity = dst_integrity_r;

  // JOB LINE
  // A job line is an RMW with nothing to merge and no B slot. It takes the
  // epoch of its admission cycle for both passes and is counted in it as an
  // RMW is. Its second W-K2 lookup falls in the cycle after the grant, so no
  // grant is offered in the cycle before a switch stall.
  assign o_req_valid = req_valid_r && !i_bank_stall_early;
  always_comb begin
    o_req_line = '0;
    o_req_line.line = ptr_r[LINE_IDX_W-1:0];
    o_req_line.kid = dst_r;
    o_req_line.cipher = dst_cipher_r;
    o_req_line.integrity = dst_integrity_r;
    o_req_line.epoch = i_epoch;
    o_req_line.err = ERR_NONE;
    o_req_line.counted = 1'b1;
    o_req_line.rmw = 1'b1;
    o_req_line.noop = 1'b0;
    o_req_line.job = 1'b1;
    o_req_line.src_kid = src_r;
    o_req_line.src_cipher = src_cipher_r;
    o_req_line.src_integrity = src_integrity_r;
    o_req_line.src_epoch = i_epoch;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_cfg_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ctrl_valid |-> $stable(i_cfg));

  a_grant_has_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> o_req_valid);

  a_grant_tag_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_grant |-> !flight_valid_r[i_grant_tag]
      || (i_done_valid && i_done_tag == i_grant_tag)
      || (i_fail_valid && i_fail_tag == i_grant_tag));

  a_done_tag_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_done_valid |-> flight_valid_r[i_done_tag]);

  a_fail_tag_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fail_valid |-> flight_valid_r[i_fail_tag]);

  a_one_end_per_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_done_valid && i_fail_valid |-> i_done_tag != i_fail_tag);

  a_flight_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(flight_count_r) == $countones(
      flight_valid_r
  ));

  a_flight_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flight_count_r <= CONTEXTS_MAX);

  a_hole_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hole_count_r <= HOLES_ALL);

  a_hole_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(hole_count_r) + int'(flight_count_r)) <= REKEY_HOLES);

  a_hole_valid_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(hole_count_r) == $countones(
      hole_valid_r
  ));

  a_fail_finds_hole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fail_valid |-> hole_count_r < HOLES_ALL);

  a_request_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_valid_r |-> (state_r == REKEY_RUNNING) && !stopping_r && !at_end_r
      && (flight_count_r < CONTEXTS_MAX));

  a_idle_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r != REKEY_RUNNING |-> flight_count_r == '0);

  a_ends_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_done_valid || i_fail_valid |-> state_r == REKEY_RUNNING);

  a_ptr_in_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    held |-> (ptr_r >= ptr_t'(base_r)) && (ptr_r <= region_end_r)
      && (at_end_r == (ptr_r == region_end_r)));

  a_done_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == REKEY_DONE |-> at_end_r && !run_failed_r);

  a_stopping_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stopping_r |-> state_r == REKEY_RUNNING);

  a_end_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_end |-> (state_r == REKEY_DONE || state_r == REKEY_STOPPED) && $past(
      state_r
  ) == REKEY_RUNNING);

  a_wait_remapped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((o_cand_wait | o_cand_ptr_wait) & ~o_cand_remap) == '0);

  a_remap_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_cand_remap & ~i_cand_valid) == '0);
`endif

endmodule
