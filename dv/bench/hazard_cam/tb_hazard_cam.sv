// Unit testbench of the line-hazard CAM against a per-line ordering model.
module tb_hazard_cam;
  import ime_pkg::*;

  localparam int NUM_TAGS = CAM_TAGS;
  localparam int NUM_READ_TAGS = RD_TAGS;
  localparam int TAG_W = CAM_TAG_W;
  localparam int NUM_CPL = 3;
  localparam int NUM_FAIL = 2;
  localparam int NUM_GRANTS = 4;
  localparam int NUM_DROPS = 4;
  localparam int MAX_LINES = 512;
  localparam int LOOKUP_TO_GRANT = 3;  // lookup register, compare, update
  localparam int FAIL_AFTER = 3;  // earliest failure after the lookup cycle
  localparam int RMW_BASE = RD_TAGS + WR_TAGS;  // write-side tags from here are RMW or job lines
  localparam int NUM_KIDS_USED = 4;

  typedef enum int {
    OP_FREE,
    OP_WAIT,
    OP_GRANTED,
    OP_FWD,  // read that meets the forward rule, outcome due
    OP_FINISHED
  } op_state_e;

  // DUT
  logic                                  clk;
  logic                                  rst_n;
  logic                                  wr_lk_valid;
  logic      [     TAG_W-1:0]            wr_lk_tag;
  line_idx_t                             wr_lk_line;
  logic                                  rd_lk_valid;
  logic      [     TAG_W-1:0]            rd_lk_tag;
  line_idx_t                             rd_lk_line;
  logic      [   NUM_CPL-1:0]            cpl_valid;
  logic      [   NUM_CPL-1:0][TAG_W-1:0] cpl_tag;
  logic      [  NUM_FAIL-1:0]            fail_valid;
  logic      [  NUM_FAIL-1:0][TAG_W-1:0] fail_tag;
  logic      [NUM_GRANTS-1:0]            grant_valid;
  logic      [NUM_GRANTS-1:0][TAG_W-1:0] grant_tag;
  logic      [ NUM_DROPS-1:0]            drop_valid;
  logic      [ NUM_DROPS-1:0][TAG_W-1:0] drop_tag;
  logic                                  fwd_enable;
  logic                                  wr_lk_host;
  kid_t                                  wr_lk_kid;
  logic                                  wr_lk_epoch;
  kid_t                                  rd_lk_kid;
  logic                                  rd_lk_epoch;
  logic                                  key_epoch;
  logic                                  shadow_live;
  kid_t                                  shadow_kid;
  logic                                  switch_valid;
  logic                                  kg_valid;
  logic      [     TAG_W-1:0]            kg_tag;
  logic                                  fwd_valid;
  logic      [     TAG_W-1:0]            fwd_rd_tag;
  logic      [     TAG_W-1:0]            fwd_wr_tag;

  ime_hazard_cam u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_wr_lk_valid(wr_lk_valid),
      .i_wr_lk_tag(wr_lk_tag),
      .i_wr_lk_line(wr_lk_line),
      .i_rd_lk_valid(rd_lk_valid),
      .i_rd_lk_tag(rd_lk_tag),
      .i_rd_lk_line(rd_lk_line),
      .i_fwd_enable(fwd_enable),
      .i_wr_lk_host(wr_lk_host),
      .i_wr_lk_kid(wr_lk_kid),
      .i_wr_lk_epoch(wr_lk_epoch),
      .i_rd_lk_kid(rd_lk_kid),
      .i_rd_lk_epoch(rd_lk_epoch),
      .i_key_epoch(key_epoch),
      .i_shadow_live(shadow_live),
      .i_shadow_kid(shadow_kid),
      .i_switch(switch_valid),
      .i_kg_valid(kg_valid),
      .i_kg_tag(kg_tag),
      .i_cpl_valid(cpl_valid),
      .i_cpl_tag(cpl_tag),
      .i_fail_valid(fail_valid),
      .i_fail_tag(fail_tag),
      .o_grant_valid(grant_valid),
      .o_grant_tag(grant_tag),
      .o_drop_valid(drop_valid),
      .o_drop_tag(drop_tag),
      .o_fwd_valid(fwd_valid),
      .o_fwd_rd_tag(fwd_rd_tag),
      .o_fwd_wr_tag(fwd_wr_tag)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // TEST SETTINGS
  string test_name;
  int seed;
  int num_lines;
  int num_ops;
  int pct_read;
  int pct_write;
  int pct_fail;
  int max_delay;
  int long_pct;
  int max_cycles;
  int cycle;
  bit trace;
  bit is_random;
  int load;
  int loads[3] = '{5, 30, 100};
  line_idx_t line_value[MAX_LINES];

  // MODEL
  // Ops are kept per tag. Each line has a queue of its unfinished ops in admission order, and the
  // rules are checked against it: a write is granted only with nothing ahead of it, a read only with
  // no write ahead of it.
  op_state_e op_state[NUM_TAGS];
  int op_line[NUM_TAGS];
  int op_admit[NUM_TAGS];
  bit op_direct[NUM_TAGS];  // nothing to wait for at lookup, so granted without a wake-up
  bit op_failed[NUM_TAGS];
  int op_fail_at[NUM_TAGS];
  int op_grant_at[NUM_TAGS];
  int op_done_at[NUM_TAGS];  // completion planned for this cycle
  int op_free_at[NUM_TAGS];
  int op_ready_at[NUM_TAGS];  // first cycle the op was eligible, -1 while blocked
  int op_deadline[NUM_TAGS];
  bit op_dropped[NUM_TAGS];
  int line_queue[MAX_LINES][$];
  int last_lookup[MAX_LINES];
  int last_empty[MAX_LINES];
  int last_wake[MAX_LINES];

  // FORWARD MODEL
  // Every line remembers its youngest write-type op until that op completes or fails. A read is
  // forwarded at its lookup when that op is a host write of the read's key ID whose keys are good
  // and whose flag is set, the read does not use the retiring-key shadow and forwarding is on.
  // The lookup sees the completions, failures and keys-good events of its own cycle and the write
  // looked up beside it.
  int line_youngest[MAX_LINES];
  int last_fwd[MAX_LINES];
  int op_kid[NUM_TAGS];
  bit op_epoch[NUM_TAGS];
  bit op_host[NUM_TAGS];
  bit op_flag[NUM_TAGS];
  bit op_kg[NUM_TAGS];
  int op_kg_at[NUM_TAGS];  // keys-good event planned for this cycle
  int op_fwd_src[NUM_TAGS];
  bit model_epoch;
  bit model_shadow_live;
  int model_shadow_kid;
  bit model_enable;
  int forwarded;
  int fwd_pending;  // reads the model forwards whose outcome is not yet seen
  int cov_fwd;
  int cov_fwd_meet_empty;
  int cov_fwd_kg_same;
  int cov_no_fwd_kid;
  int cov_no_fwd_kg;
  int cov_no_fwd_flag;
  int cov_no_fwd_shadow;
  int cov_no_fwd_rmw;

  // Lookup settings planned for the current cycle
  int plan_wr_kind;  // 0 any write-side tag, 1 host write, 2 RMW or job line
  int plan_wr_kid;
  int plan_wr_old;  // handshaken before the last switch
  int plan_rd_kid;
  int plan_rd_old;
  int plan_kg;
  bit plan_switch;
  int plan_switch_kid;
  bit plan_shadow_clear;
  bit fwd_mix;  // random traffic drives key IDs, keys-good events and switches
  // The key store changes its state only in the switch cycles, which stall lookups, so the bench
  // keeps lookups out of the cycle of a change and the cycle before it.
  bit looked_up;
  int key_phase;  // countdown to the next key state change in random traffic

  int admitted;
  int granted;
  int dropped;
  int completed;

  // Coverage of the cases the forwarding and wake-up logic must handle
  int cov_same_cycle;
  int cov_back_to_back;
  int cov_gap_two;
  int cov_meet_empty;
  int cov_wait_drop;
  int cov_live_drop;
  int cov_wake;
  int cov_chain;
  int cov_max_reads;
  int cov_full;

  // Inputs planned for the current cycle
  bit plan_wr;
  int plan_wr_line;
  bit plan_rd;
  int plan_rd_line;
  int plan_cpl[NUM_CPL];
  int plan_fail[NUM_FAIL];

  function automatic bit is_read(int tag);
    return tag < NUM_READ_TAGS;
  endfunction

  function automatic void fail_test(string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, "TEST FAILED: %s", reason);
  endfunction

  // ORDER RULES
  function automatic bit may_proceed(int tag);
    int line;
    line = op_line[tag];
    foreach (line_queue[line][i]) begin
      int other;
      other = line_queue[line][i];
      if (other == tag) return 1'b1;
      if (!is_read(tag) || !is_read(other)) return 1'b0;
    end
    return 1'b0;
  endfunction

  function automatic void leave_line(int tag);
    int line;
    line = op_line[tag];
    if (line_youngest[line] == tag) line_youngest[line] = -1;
    foreach (line_queue[line][i]) begin
      if (line_queue[line][i] == tag) begin
        line_queue[line].delete(i);
        break;
      end
    end
    if (line_queue[line].size() == 0) begin
      if (last_fwd[line] == cycle - 1) cov_fwd_meet_empty++;
      last_empty[line] = cycle;
      if (last_lookup[line] >= cycle - 1) cov_meet_empty++;
    end
  endfunction

  function automatic int waiting_ops();
    int count;
    count = 0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (op_state[t] == OP_WAIT) count++;
    end
    return count;
  endfunction

  // OUTPUT CHECKS
  function automatic void see_grant(int tag);
    if (tag >= NUM_TAGS || op_state[tag] != OP_WAIT) begin
      fail_test($sformatf("grant of tag %0d, which is not waiting", tag));
    end
    if (op_failed[tag] && op_fail_at[tag] < cycle - 1) begin
      fail_test($sformatf("grant of tag %0d after its failure", tag));
    end
    if (!may_proceed(tag)) begin
      fail_test($sformatf("tag %0d on line %0d granted past an older op", tag, op_line[tag]));
    end
    if (op_direct[tag] && cycle != op_admit[tag] + LOOKUP_TO_GRANT) begin
      fail_test($sformatf(
                "tag %0d with nothing ahead granted after %0d cycles, not %0d",
                tag,
                cycle - op_admit[tag],
                LOOKUP_TO_GRANT
                ));
    end
    if (trace) $display("%0d grant %0d line %0d", cycle, tag, op_line[tag]);
    op_state[tag] = OP_GRANTED;
    op_grant_at[tag] = cycle;
    granted++;
    if (!op_direct[tag]) begin
      cov_wake++;
      if (is_read(tag) && last_wake[op_line[tag]] == cycle - 1) cov_chain++;
      last_wake[op_line[tag]] = cycle;
    end
    if (!op_failed[tag]) op_done_at[tag] = cycle + delay();
    // A host write waits for its B long after its keys-good event
    if (!is_read(tag) && op_host[tag] && fwd_mix) begin
      op_kg_at[tag] = ($urandom % 10 == 0) ? -1 : cycle + ($urandom % 4);
      if (!op_failed[tag]) op_done_at[tag] = cycle + 4 + ($urandom % 40);
    end
  endfunction

  function automatic void see_fwd(int rd_tag, int wr_tag);
    if (rd_tag >= NUM_TAGS || op_state[rd_tag] != OP_FWD) begin
      fail_test($sformatf("read %0d forwarded, which the model does not forward", rd_tag));
    end
    if (cycle != op_admit[rd_tag] + LOOKUP_TO_GRANT) begin
      fail_test($sformatf(
                "read %0d forwarded %0d cycles after its lookup", rd_tag, cycle - op_admit[rd_tag]
                ));
    end
    if (wr_tag != op_fwd_src[rd_tag]) begin
      fail_test($sformatf(
                "read %0d forwarded from tag %0d, not %0d", rd_tag, wr_tag, op_fwd_src[rd_tag]));
    end
    if (trace) $display("%0d forward %0d from %0d", cycle, rd_tag, wr_tag);
    op_state[rd_tag]   = OP_FINISHED;
    op_free_at[rd_tag] = cycle + 1 + ($urandom % 3);
    forwarded++;
    fwd_pending--;
  endfunction

  function automatic void see_drop(int tag);
    if (tag >= NUM_TAGS || !op_failed[tag] || op_fail_at[tag] >= cycle) begin
      fail_test($sformatf("drop of tag %0d, which has not failed", tag));
    end
    if (op_state[tag] == OP_WAIT) begin
      if (!may_proceed(tag)) begin
        fail_test($sformatf("failed tag %0d dropped past an older op", tag));
      end
      cov_wait_drop++;
      if (last_wake[op_line[tag]] == cycle - 1) cov_chain++;
      last_wake[op_line[tag]] = cycle;
    end else if (op_state[tag] == OP_GRANTED) begin
      cov_live_drop++;
    end else begin
      fail_test($sformatf("drop of tag %0d, which is not in the CAM", tag));
    end
    if (trace) $display("%0d drop %0d line %0d", cycle, tag, op_line[tag]);
    op_state[tag]   = OP_FINISHED;
    op_dropped[tag] = 1'b1;
    op_free_at[tag] = cycle + 1 + ($urandom % 3);
    dropped++;
    leave_line(tag);
  endfunction

  function automatic void observe();
    for (int i = 0; i < NUM_GRANTS; i++) begin
      if (grant_valid[i]) see_grant(int'(grant_tag[i]));
    end
    for (int i = 0; i < NUM_DROPS; i++) begin
      if (drop_valid[i]) see_drop(int'(drop_tag[i]));
    end
    if (fwd_valid) see_fwd(int'(fwd_rd_tag), int'(fwd_wr_tag));
    for (int t = 0; t < NUM_READ_TAGS; t++) begin
      if (op_state[t] == OP_FWD && cycle >= op_admit[t] + LOOKUP_TO_GRANT) begin
        fail_test($sformatf("read %0d meets the forward rule and was not forwarded", t));
      end
    end
  endfunction

  // Every op must be granted or dropped within a bound once nothing older blocks it. The bound
  // counts the ops waiting at that moment, because two wake slots serve chains one op per cycle.
  function automatic void check_progress();
    int waiting;
    waiting = waiting_ops();
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (op_state[t] == OP_WAIT) begin
        if (!may_proceed(t)) begin
          op_ready_at[t] = -1;
        end else if (op_ready_at[t] < 0) begin
          op_ready_at[t] = cycle;
          op_deadline[t] = cycle + 12 + 2 * waiting;
        end else if (cycle > op_deadline[t]) begin
          fail_test($sformatf("tag %0d eligible since cycle %0d and never woken", t, op_ready_at[t]
                    ));
        end
      end else if (op_state[t] == OP_GRANTED && op_failed[t]) begin
        if (cycle - op_fail_at[t] > 8)
          fail_test($sformatf("failed granted tag %0d not dropped", t));
      end
    end
  endfunction

  function automatic int delay();
    if (long_pct > 0 && ($urandom % 100) < long_pct) return 20 + ($urandom % 200);
    return $urandom % (max_delay + 1);
  endfunction

  // TAGS
  function automatic int free_tag(bit read, int kind = 0);
    int pool[$];
    int lo;
    int hi;
    lo = read ? 0 : NUM_READ_TAGS;
    hi = read ? NUM_READ_TAGS : NUM_TAGS;
    if (!read && kind == 1) hi = RMW_BASE;
    if (!read && kind == 2) lo = RMW_BASE;
    for (int t = lo; t < hi; t++) begin
      if (op_state[t] == OP_FREE) pool.push_back(t);
    end
    if (pool.size() == 0) return -1;
    return pool[$urandom%pool.size()];
  endfunction

  function automatic void release_tags();
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (op_state[t] == OP_FINISHED && cycle >= op_free_at[t]) op_state[t] = OP_FREE;
    end
  endfunction

  // INPUTS
  function automatic void admit(int tag, int line);
    bit direct;
    if (last_lookup[line] == cycle) cov_same_cycle++;
    else if (last_lookup[line] == cycle - 1) cov_back_to_back++;
    else if (last_lookup[line] == cycle - 2) cov_gap_two++;
    if (last_empty[line] >= cycle - 1 && last_empty[line] <= cycle) cov_meet_empty++;
    last_lookup[line] = cycle;

    direct = 1'b1;
    foreach (line_queue[line][i]) begin
      int other;
      other = line_queue[line][i];
      if (!is_read(tag) || !is_read(other) || op_state[other] != OP_GRANTED) direct = 1'b0;
    end
    op_state[tag] = OP_WAIT;
    op_line[tag] = line;
    op_admit[tag] = cycle;
    op_direct[tag] = direct;
    op_failed[tag] = 1'b0;
    op_ready_at[tag] = -1;
    op_dropped[tag] = 1'b0;
    op_grant_at[tag] = -1;
    op_kg[tag] = 1'b0;
    op_kg_at[tag] = -1;
    op_fwd_src[tag] = -1;
    if (!is_read(tag)) begin
      op_host[tag] = tag < RMW_BASE;
      op_flag[tag] = !uses_shadow(tag);
      line_youngest[line] = tag;
    end else if (forward_rule(tag)) begin
      op_state[tag]   = OP_FWD;
      op_fwd_src[tag] = line_youngest[line];
      fwd_pending++;
      cov_fwd++;
      last_fwd[line] = cycle;
    end
    if (op_state[tag] == OP_WAIT) line_queue[line].push_back(tag);
    if (trace) begin
      $display("%0d admit %0d line %0d direct %0d kid %0d epoch %0d fwd %0d", cycle, tag, line,
               direct, op_kid[tag], op_epoch[tag], op_state[tag] == OP_FWD);
    end
    admitted++;
  endfunction

  function automatic bit uses_shadow(int tag);
    return model_shadow_live && op_kid[tag] == model_shadow_kid && op_epoch[tag] != model_epoch;
  endfunction

  function automatic bit forward_rule(int tag);
    int line;
    int src;
    line = op_line[tag];
    src  = line_youngest[line];
    if (!model_enable || src < 0) return 1'b0;
    if (!op_host[src]) begin
      cov_no_fwd_rmw++;
      return 1'b0;
    end
    if (op_failed[src]) return 1'b0;
    if (!op_kg[src]) begin
      cov_no_fwd_kg++;
      return 1'b0;
    end
    if (op_kid[src] != op_kid[tag]) begin
      cov_no_fwd_kid++;
      return 1'b0;
    end
    if (!op_flag[src]) begin
      cov_no_fwd_flag++;
      return 1'b0;
    end
    if (uses_shadow(tag)) begin
      cov_no_fwd_shadow++;
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void set_op_key(int tag, int kid, int old);
    op_kid[tag]   = kid;
    op_epoch[tag] = old > 0 ? !model_epoch : model_epoch;
  endfunction

  function automatic void drive();
    int tag;
    wr_lk_valid = 1'b0;
    rd_lk_valid = 1'b0;
    cpl_valid   = '0;
    fail_valid  = '0;

    // Completions and failures come first in the model, as in the CAM
    for (int k = 0; k < NUM_CPL; k++) begin
      if (plan_cpl[k] >= 0) begin
        tag = plan_cpl[k];
        if (op_state[tag] != OP_GRANTED || op_failed[tag]) begin
          fail_test($sformatf("bench completes tag %0d, which is not granted", tag));
        end
        if (trace) $display("%0d complete %0d line %0d", cycle, tag, op_line[tag]);
        cpl_valid[k] = 1'b1;
        cpl_tag[k] = TAG_W'(tag);
        op_state[tag] = OP_FINISHED;
        op_free_at[tag] = cycle + 1 + ($urandom % 3);
        completed++;
        leave_line(tag);
      end
    end
    for (int k = 0; k < NUM_FAIL; k++) begin
      if (plan_fail[k] >= 0) begin
        tag = plan_fail[k];
        if (trace) $display("%0d fail %0d line %0d", cycle, tag, op_line[tag]);
        fail_valid[k] = 1'b1;
        fail_tag[k] = TAG_W'(tag);
        op_failed[tag] = 1'b1;
        op_fail_at[tag] = cycle;
        if (line_youngest[op_line[tag]] == tag) line_youngest[op_line[tag]] = -1;
      end
    end

    // Keys-good event, then the key state of this cycle
    kg_valid = 1'b0;
    if (plan_kg >= 0) begin
      tag = plan_kg;
      if (op_state[tag] != OP_GRANTED || is_read(tag) || !op_host[tag]) begin
        fail_test($sformatf("bench sends keys-good for tag %0d, which is not a granted write", tag
                  ));
      end
      if (trace) $display("%0d keys good %0d", cycle, tag);
      kg_valid = 1'b1;
      kg_tag = TAG_W'(tag);
      op_kg[tag] = 1'b1;
      if (plan_rd && plan_rd_line == op_line[tag]) cov_fwd_kg_same++;
    end
    switch_valid = 1'b0;
    if (plan_shadow_clear) model_shadow_live = 1'b0;
    if (plan_switch) begin
      if (trace) $display("%0d switch of key ID %0d", cycle, plan_switch_kid);
      switch_valid = 1'b1;
      model_shadow_live = 1'b1;
      model_shadow_kid = plan_switch_kid;
      model_epoch = !model_epoch;
      for (int t = NUM_READ_TAGS; t < NUM_TAGS; t++) begin
        if ((op_state[t] == OP_WAIT || op_state[t] == OP_GRANTED) && op_kid[t] == plan_switch_kid)
          op_flag[t] = 1'b0;
      end
    end
    key_epoch   = model_epoch;
    shadow_live = model_shadow_live;
    shadow_kid  = kid_t'(model_shadow_kid);
    fwd_enable  = model_enable;

    // Lookups, the write first
    if ((plan_switch || plan_shadow_clear) && (plan_wr || plan_rd || looked_up)) begin
      fail_test("bench looks up beside a key state change");
    end
    looked_up = plan_wr || plan_rd;
    if (plan_wr) begin
      tag = free_tag(1'b0, plan_wr_kind);
      if (tag >= 0) begin
        wr_lk_valid = 1'b1;
        wr_lk_tag   = TAG_W'(tag);
        wr_lk_line  = line_value[plan_wr_line];
        set_op_key(tag, plan_wr_kid, plan_wr_old);
        wr_lk_host  = tag < RMW_BASE;
        wr_lk_kid   = kid_t'(op_kid[tag]);
        wr_lk_epoch = op_epoch[tag];
        admit(tag, plan_wr_line);
      end
    end
    if (plan_rd) begin
      tag = free_tag(1'b1);
      if (tag >= 0) begin
        rd_lk_valid = 1'b1;
        rd_lk_tag   = TAG_W'(tag);
        rd_lk_line  = line_value[plan_rd_line];
        set_op_key(tag, plan_rd_kid, plan_rd_old);
        rd_lk_kid   = kid_t'(op_kid[tag]);
        rd_lk_epoch = op_epoch[tag];
        admit(tag, plan_rd_line);
      end
    end

    plan_wr = 1'b0;
    plan_rd = 1'b0;
    plan_wr_kind = 0;
    plan_wr_kid = 0;
    plan_wr_old = 0;
    plan_rd_kid = 0;
    plan_rd_old = 0;
    plan_kg = -1;
    plan_switch = 1'b0;
    plan_shadow_clear = 1'b0;
    foreach (plan_cpl[k]) plan_cpl[k] = -1;
    foreach (plan_fail[k]) plan_fail[k] = -1;
  endfunction

  // One cycle: outputs of the cycle are checked, then the planned inputs are driven. Test sequences
  // plan the inputs and wait for the cycle to be done.
  bit   running;
  event cycle_done;

  always @(negedge clk) begin
    if (running) begin
      int reads;
      cycle++;
      if (cycle > max_cycles) fail_test("watchdog");
      release_tags();
      observe();
      drive();
      check_progress();
      for (int l = 0; l < num_lines; l++) begin
        reads = 0;
        foreach (line_queue[l][i]) begin
          if (is_read(line_queue[l][i]) && op_state[line_queue[l][i]] == OP_GRANTED) reads++;
        end
        if (reads > cov_max_reads) cov_max_reads = reads;
      end
      if (free_tag(1'b1) < 0 || free_tag(1'b0) < 0) cov_full++;
      ->cycle_done;
    end
  end

  task automatic tick();
    @(cycle_done);
  endtask

  // RANDOM TRAFFIC
  function automatic void plan_random(bit admit_more);
    int used_cpl[NUM_CPL];
    int pick;
    // Load changes every 256 cycles so that lines both fill up and drain empty
    if (cycle % 256 == 0) load = loads[$urandom%3];
    if (admit_more) begin
      plan_wr = ($urandom % 10000) < pct_write * load;
      plan_wr_line = $urandom % num_lines;
      plan_rd = ($urandom % 10000) < pct_read * load;
      plan_rd_line = $urandom % num_lines;
    end

    // Completions that are due, one per port
    foreach (used_cpl[k]) used_cpl[k] = 0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (op_state[t] == OP_GRANTED && !op_failed[t] && cycle >= op_done_at[t]) begin
        if (is_read(t)) begin
          if (!used_cpl[0]) begin
            plan_cpl[0] = t;
            used_cpl[0] = 1;
          end
        end else begin
          pick = 1 + ($urandom % 2);
          if (used_cpl[pick]) pick = 3 - pick;
          if (!used_cpl[pick]) begin
            plan_cpl[pick] = t;
            used_cpl[pick] = 1;
          end
        end
      end
    end

    if (fwd_mix) plan_key_traffic();

    // Failures of ops that have not completed
    if (pct_fail > 0 && ($urandom % 1000) < 10 * pct_fail) begin
      pick = $urandom % NUM_TAGS;
      if ((op_state[pick] == OP_WAIT || op_state[pick] == OP_GRANTED) && !op_failed[pick] &&
          cycle >= op_admit[pick] + FAIL_AFTER && !(plan_cpl[0] == pick) &&
          !(plan_cpl[1] == pick) && !(plan_cpl[2] == pick)) begin
        plan_fail[is_read(pick)?0 : 1] = pick;
      end
    end
  endfunction

  // Key IDs, epochs, keys-good events, switches and shadow clears of random traffic
  function automatic void plan_key_traffic();
    // Mostly one key ID per line, so that reads meet writes of their own key ID
    plan_wr_kid = ($urandom % 5 == 0) ? $urandom % NUM_KIDS_USED : plan_wr_line % NUM_KIDS_USED;
    plan_rd_kid = ($urandom % 5 == 0) ? $urandom % NUM_KIDS_USED : plan_rd_line % NUM_KIDS_USED;
    plan_wr_old = model_shadow_live && ($urandom % 3 == 0);
    plan_rd_old = model_shadow_live && ($urandom % 3 == 0);
    for (int t = NUM_READ_TAGS; t < RMW_BASE; t++) begin
      if (op_state[t] == OP_GRANTED && !op_failed[t] && !op_kg[t] && op_kg_at[t] >= 0 &&
          cycle >= op_kg_at[t] && plan_cpl[1] != t && plan_cpl[2] != t) begin
        plan_kg = t;
        break;
      end
    end
    if (cycle % 256 == 128) model_enable = ($urandom % 5) != 0;
    key_phase--;
    if (key_phase <= 1) begin
      plan_wr = 1'b0;
      plan_rd = 1'b0;
    end
    if (key_phase == 0) begin
      if (model_shadow_live && ($urandom % 2 == 0)) begin
        plan_shadow_clear = 1'b1;
      end else begin
        plan_switch = 1'b1;
        plan_switch_kid = $urandom % NUM_KIDS_USED;
      end
      key_phase = 40 + ($urandom % 200);
    end
  endfunction

  task automatic run_random();
    while (admitted < num_ops) begin
      plan_random(1'b1);
      tick();
    end
  endtask

  task automatic drain();
    bit busy;
    busy = 1'b1;
    while (busy) begin
      plan_random(1'b0);
      tick();
      busy = 1'b0;
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (op_state[t] == OP_WAIT || op_state[t] == OP_GRANTED || op_state[t] == OP_FWD)
          busy = 1'b1;
      end
    end
    idle(10);
    if (u_dut.valid != '0) fail_test("a CAM entry is still valid with every line drained");
    for (int l = 0; l < MAX_LINES; l++) begin
      if (line_queue[l].size() != 0) fail_test($sformatf("line %0d not drained", l));
    end
    if (granted + cov_wait_drop + forwarded != admitted)
      fail_test("granted, dropped and forwarded ops do not add up");
    if (completed + dropped + forwarded != admitted)
      fail_test("completed, dropped and forwarded ops do not add up");
    if (fwd_pending != 0) fail_test("forward outcomes missing");
  endtask

  // DIRECTED HELPERS
  function automatic int last_admitted(bit read);
    int best;
    best = -1;
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (op_state[t] != OP_FREE && is_read(t) == read && op_admit[t] == cycle && (best < 0))
        best = t;
    end
    return best;
  endfunction

  task automatic lookup(bit write, bit read, int line, output int wr_tag, output int rd_tag);
    plan_wr = write;
    plan_wr_line = line;
    plan_rd = read;
    plan_rd_line = line;
    tick();
    wr_tag = write ? last_admitted(1'b0) : -1;
    rd_tag = read ? last_admitted(1'b1) : -1;
  endtask

  task automatic lookup_write(int line, output int tag);
    int unused;
    lookup(1'b1, 1'b0, line, tag, unused);
  endtask

  task automatic lookup_read(int line, output int tag);
    int unused;
    lookup(1'b0, 1'b1, line, unused, tag);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) tick();
  endtask

  task automatic complete(int tag);
    while (op_state[tag] != OP_GRANTED) tick();
    plan_cpl[is_read(tag)?0 : 1+($urandom%2)] = tag;
    tick();
  endtask

  task automatic fail(int tag);
    plan_fail[is_read(tag)?0 : 1] = tag;
    tick();
  endtask

  function automatic void expect_state(int tag, op_state_e state, string what);
    if (op_state[tag] != state) begin
      fail_test($sformatf("%s: tag %0d in state %s", what, tag, op_state[tag].name()));
    end
  endfunction

  function automatic void expect_dropped(int tag, string what);
    if (!op_dropped[tag] || (op_state[tag] != OP_FINISHED && op_state[tag] != OP_FREE)) begin
      fail_test($sformatf("%s: tag %0d not dropped", what, tag));
    end
  endfunction

  // DIRECTED CASES
  // Failed waiting read keeps its list place and leaves without a grant once the write drains.
  task automatic test_fail_waiting_read();
    int w;
    int r;
    int r2;
    lookup(1'b1, 1'b1, 0, w, r);
    idle(4);
    expect_state(w, OP_GRANTED, "write ordered first");
    expect_state(r, OP_WAIT, "read behind the write");
    fail(r);
    idle(6);
    expect_state(r, OP_WAIT, "failed read keeps its place");
    complete(w);
    idle(8);
    expect_dropped(r, "failed read dropped at wake-up");
    lookup_read(0, r2);
    idle(4);
    expect_state(r2, OP_GRANTED, "line free again");
    complete(r2);
  endtask

  // A read must not pass a waiting write even while reads are in flight.
  task automatic test_read_behind_waiting_write();
    int r1;
    int w;
    int r2;
    lookup_read(1, r1);
    lookup_write(1, w);
    lookup_read(1, r2);
    idle(6);
    expect_state(r1, OP_GRANTED, "first read");
    expect_state(w, OP_WAIT, "write behind a read");
    expect_state(r2, OP_WAIT, "read behind a waiting write");
    complete(r1);
    idle(6);
    expect_state(w, OP_GRANTED, "write after the read");
    expect_state(r2, OP_WAIT, "read still behind the write");
    complete(w);
    idle(6);
    expect_state(r2, OP_GRANTED, "read after the write");
    complete(r2);
  endtask

  // A waiting write wakes only when every read in flight has completed.
  task automatic test_write_waits_for_all_reads();
    int r1;
    int r2;
    int w;
    lookup_read(2, r1);
    lookup_read(2, r2);
    lookup_write(2, w);
    idle(5);
    expect_state(r1, OP_GRANTED, "read one");
    expect_state(r2, OP_GRANTED, "read two in flight beside read one");
    complete(r1);
    idle(8);
    expect_state(w, OP_WAIT, "write with a read in flight");
    complete(r2);
    idle(6);
    expect_state(w, OP_GRANTED, "write after both reads");
    complete(w);
  endtask

  // A write behind a write is woken when the first completes.
  task automatic test_write_wakes_write();
    int w1;
    int w2;
    lookup_write(3, w1);
    lookup_write(3, w2);
    idle(5);
    expect_state(w2, OP_WAIT, "second write");
    complete(w1);
    idle(6);
    expect_state(w2, OP_GRANTED, "second write after the first");
    complete(w2);
  endtask

  // Same-cycle and back-to-back lookups of a fresh line meet the update stage.
  task automatic test_forwarding();
    int w;
    int r;
    int w2;
    int r2;
    int unused;
    lookup(1'b1, 1'b1, 4, w, r);
    lookup(1'b1, 1'b0, 4, w2, unused);
    lookup(1'b0, 1'b1, 4, unused, r2);
    idle(5);
    expect_state(w, OP_GRANTED, "write of the pair");
    expect_state(r, OP_WAIT, "read of the pair");
    complete(w);
    complete(r);
    complete(w2);
    complete(r2);
    idle(6);

    // Two cycles apart, on a fresh line, both reads
    lookup_read(5, r);
    idle(1);
    lookup_read(5, r2);
    idle(4);
    expect_state(r, OP_GRANTED, "read one");
    expect_state(r2, OP_GRANTED, "read two beside read one");
    complete(r);
    complete(r2);
  endtask

  // A lookup arriving around the completion that empties its line.
  task automatic test_lookup_meets_completion();
    for (int offset = -2; offset <= 3; offset++) begin
      int w;
      int r;
      lookup_write(6, w);
      while (op_state[w] != OP_GRANTED) tick();
      idle(2);
      if (offset < 0) begin
        lookup_read(6, r);
        if (offset == -2) tick();
        plan_cpl[1] = w;
        tick();
      end else begin
        plan_cpl[2] = w;
        if (offset == 0) begin
          plan_rd = 1'b1;
          plan_rd_line = 6;
        end
        tick();
        if (offset > 0) begin
          idle(offset - 1);
          lookup_read(6, r);
        end else begin
          r = last_admitted(1'b1);
        end
      end
      idle(8);
      expect_state(r, OP_GRANTED, $sformatf("read at offset %0d", offset));
      complete(r);
      idle(3);
    end
  endtask

  // Reads queued behind a write wake on consecutive cycles.
  task automatic test_read_chain();
    int w;
    int r[6];
    int first;
    lookup_write(7, w);
    foreach (r[i]) lookup_read(7, r[i]);
    idle(4);
    complete(w);
    idle(12);
    first = op_grant_at[r[0]];
    foreach (r[i]) begin
      expect_state(r[i], OP_GRANTED, "chained read");
      if (op_grant_at[r[i]] != first + i) begin
        fail_test($sformatf(
                  "chained read %0d woken at %0d, not %0d", i, op_grant_at[r[i]], first + i));
      end
    end
    foreach (r[i]) complete(r[i]);
  endtask

  // Failed ops inside a chain leave in order without grants.
  task automatic test_failed_in_chain();
    int w1;
    int r1;
    int r2;
    int w2;
    int r3;
    lookup_write(8, w1);
    lookup_read(8, r1);
    lookup_read(8, r2);
    lookup_write(8, w2);
    lookup_read(8, r3);
    idle(3);
    fail(r1);
    fail(w2);
    idle(3);
    complete(w1);
    idle(8);
    expect_dropped(r1, "failed read dropped");
    expect_state(r2, OP_GRANTED, "read behind a failed read");
    expect_state(r3, OP_WAIT, "read behind a failed write");
    complete(r2);
    idle(8);
    expect_dropped(w2, "failed write dropped");
    expect_state(r3, OP_GRANTED, "read behind a dropped write");
    complete(r3);
  endtask

  // A failure landing before, at or after the wake-up of its op, and a failure of a granted op.
  task automatic test_fail_at_wake();
    for (int offset = 0; offset <= 4; offset++) begin
      int w;
      int r;
      lookup_write(9, w);
      lookup_read(9, r);
      idle(3);
      complete(w);
      idle(offset);
      fail(r);
      idle(10);
      expect_dropped(r, $sformatf("read failed %0d cycles after the write", offset));
      idle(2);
    end
    begin
      int w;
      lookup_write(10, w);
      idle(4);
      expect_state(w, OP_GRANTED, "write");
      fail(w);
      idle(4);
      expect_dropped(w, "granted write failed");
    end
  endtask

  // One read and one write lookup every cycle on fresh lines are all granted at once.
  task automatic test_line_rate();
    int next_line;
    next_line = 0;
    for (int i = 0; i < 2000; i++) begin
      plan_wr = 1'b1;
      plan_wr_line = next_line;
      plan_rd = 1'b1;
      plan_rd_line = next_line + 1;
      next_line = (next_line + 2) % num_lines;
      plan_random(1'b0);
      tick();
      if (!wr_lk_valid || !rd_lk_valid) fail_test("tags ran out at line rate");
    end
  endtask

  // Reset in mid-traffic, with lookups from the first cycle after it
  task automatic test_reset();
    for (int round = 0; round < 3; round++) begin
      num_ops = 2000 + round * 500;
      run_random();
      @(cycle_done);
      running = 1'b0;
      wr_lk_valid = 1'b0;
      rd_lk_valid = 1'b0;
      cpl_valid = '0;
      fail_valid = '0;
      rst_n = 1'b0;
      repeat (3) @(posedge clk);
      for (int t = 0; t < NUM_TAGS; t++) op_state[t] = OP_FREE;
      for (int l = 0; l < MAX_LINES; l++) begin
        line_queue[l].delete();
        line_youngest[l] = -1;
      end
      forwarded = 0;
      fwd_pending = 0;
      granted = 0;
      dropped = 0;
      completed = 0;
      cov_wait_drop = 0;
      admitted = 0;
      plan_wr = 1'b0;
      plan_rd = 1'b0;
      foreach (plan_cpl[k]) plan_cpl[k] = -1;
      foreach (plan_fail[k]) plan_fail[k] = -1;
      @(negedge clk);
      rst_n   = 1'b1;
      running = 1'b1;
    end
    num_ops = 2000;
    run_random();
  endtask

  // FULL TABLE
  function automatic int busy_lines();
    int count;
    count = 0;
    for (int l = 0; l < MAX_LINES; l++) begin
      if (line_queue[l].size() != 0) count++;
    end
    return count;
  endfunction

  function automatic int fresh_line(ref int next_line);
    for (int i = 0; i < MAX_LINES; i++) begin
      int line;
      line = next_line;
      next_line = (next_line + 1) % MAX_LINES;
      if (line_queue[line].size() == 0 && last_empty[line] < cycle - 8 &&
          last_lookup[line] < cycle - 8)
        return line;
    end
    fail_test("no fresh line");
    return -1;
  endfunction

  function automatic int granted_tag(bit read);
    int pool[$];
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (op_state[t] == OP_GRANTED && is_read(t) == read) pool.push_back(t);
    end
    if (pool.size() == 0) fail_test("no granted op to complete");
    return pool[$urandom%pool.size()];
  endfunction

  // Every tag is live on its own line, so only the two spare entries are left. A read and a write
  // then complete and their tags return together on fresh lines, which takes both spares in one
  // cycle with the two emptied entries as the only free ones. Fewer cannot be free here, because
  // an entry is freed the cycle after its last completion and a reused tag allocates two cycles
  // after its lookup.
  task automatic test_spare_full();
    int next_line;
    int w;
    int r;
    int old_w;
    int old_r;
    next_line = 0;

    // Fill every tag
    for (int i = 0; i < NUM_READ_TAGS || i < NUM_TAGS - NUM_READ_TAGS; i++) begin
      plan_wr = i < NUM_TAGS - NUM_READ_TAGS;
      plan_wr_line = fresh_line(next_line);
      plan_rd = i < NUM_READ_TAGS;
      plan_rd_line = fresh_line(next_line);
      tick();
    end
    idle(LOOKUP_TO_GRANT + 1);
    for (int t = 0; t < NUM_TAGS; t++) expect_state(t, OP_GRANTED, "op on a fresh line");
    if (busy_lines() != NUM_TAGS) fail_test("tags do not sit on separate lines");

    // Both spares taken together
    for (int round = 0; round < 300; round++) begin
      old_r = granted_tag(1'b1);
      old_w = granted_tag(1'b0);
      plan_cpl[0] = old_r;
      plan_cpl[1+($urandom%2)] = old_w;
      tick();

      // Look up in the cycle both tags return, or one later
      while (cycle < op_free_at[old_r] - 1 || cycle < op_free_at[old_w] - 1) tick();
      if (round % 3 == 1) idle(1);
      plan_wr = 1'b1;
      plan_wr_line = fresh_line(next_line);
      plan_rd = 1'b1;
      plan_rd_line = fresh_line(next_line);
      tick();
      if (!wr_lk_valid || !rd_lk_valid) fail_test("freed tags not looked up together");
      w = last_admitted(1'b0);
      r = last_admitted(1'b1);
      if (w != old_w || r != old_r) fail_test("lookups did not reuse the freed tags");
      idle(LOOKUP_TO_GRANT);
      expect_state(w, OP_GRANTED, "write on a fresh line with the table full");
      expect_state(r, OP_GRANTED, "read on a fresh line with the table full");
      if (busy_lines() != NUM_TAGS) fail_test("table not full after the round");
    end

    // One spare at a time
    for (int round = 0; round < 100; round++) begin
      bit read;
      int old_tag;
      read = round[0];
      old_tag = granted_tag(read);
      plan_cpl[read?0 : 1] = old_tag;
      tick();
      while (cycle < op_free_at[old_tag] - 1) tick();
      lookup(!read, read, fresh_line(next_line), w, r);
      idle(LOOKUP_TO_GRANT);
      expect_state(read ? r : w, OP_GRANTED, "op on a fresh line with the table full");
    end

    // Writes behind reads that took a spare
    for (int round = 0; round < 50; round++) begin
      int old_tag;
      int reader;
      reader = granted_tag(1'b1);
      old_tag = granted_tag(1'b0);
      plan_cpl[1] = old_tag;
      tick();
      while (cycle < op_free_at[old_tag] - 1) tick();
      lookup_write(op_line[reader], w);
      idle(LOOKUP_TO_GRANT + 2);
      expect_state(w, OP_WAIT, "write behind a read on a full table");
      complete(reader);
      idle(10);
      expect_state(w, OP_GRANTED, "write after its read");
    end
  endtask


  // FORWARDING HELPERS
  task automatic lookup_key_write(int kind, int kid, int old, int line, output int tag);
    plan_wr = 1'b1;
    plan_wr_kind = kind;
    plan_wr_kid = kid;
    plan_wr_old = old;
    plan_wr_line = line;
    tick();
    tag = last_admitted(1'b0);
    if (tag < 0) fail_test("no write-side tag for a directed lookup");
  endtask

  task automatic lookup_key_read(int kid, int old, int line, output int tag);
    plan_rd = 1'b1;
    plan_rd_kid = kid;
    plan_rd_old = old;
    plan_rd_line = line;
    tick();
    tag = last_admitted(1'b1);
    if (tag < 0) fail_test("no read tag for a directed lookup");
  endtask

  task automatic host_write_good(int kid, int line, output int tag);
    lookup_key_write(1, kid, 0, line, tag);
    keys_good(tag);
  endtask

  task automatic keys_good(int tag);
    while (op_state[tag] != OP_GRANTED) tick();
    plan_kg = tag;
    tick();
  endtask

  task automatic switch_key(int kid);
    idle(1);
    plan_switch = 1'b1;
    plan_switch_kid = kid;
    tick();
  endtask

  task automatic clear_shadow();
    idle(1);
    plan_shadow_clear = 1'b1;
    tick();
  endtask

  function automatic void expect_fwd(int tag, int src, string what);
    if (op_state[tag] != OP_FWD || op_fwd_src[tag] != src) begin
      fail_test($sformatf("%s: read %0d not forwarded from tag %0d in the model", what, tag, src));
    end
  endfunction

  function automatic void expect_no_fwd(int tag, string what);
    if (op_state[tag] == OP_FWD || op_fwd_src[tag] >= 0) begin
      fail_test($sformatf("%s: read %0d forwarded in the model", what, tag));
    end
  endfunction

  // Completes every op still in the CAM, reads and writes in any order the CAM allows
  task automatic settle();
    plan_random(1'b0);
    tick();
    for (int i = 0; i < 200; i++) begin
      bit busy;
      busy = 1'b0;
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (op_state[t] == OP_WAIT || op_state[t] == OP_GRANTED || op_state[t] == OP_FWD)
          busy = 1'b1;
      end
      if (!busy) break;
      plan_random(1'b0);
      tick();
    end
    idle(4);
  endtask

  // FORWARD CASES
  // A held host write with good keys serves every read of its key ID until its completion.
  task automatic test_fwd_plain();
    int w;
    int r1;
    int r2;
    int r3;
    host_write_good(5, 20, w);
    lookup_key_read(5, 0, 20, r1);
    expect_fwd(r1, w, "first read");
    lookup_key_read(5, 0, 20, r2);
    expect_fwd(r2, w, "second read");
    idle(4);
    complete(w);
    idle(2);
    lookup_key_read(5, 0, 20, r3);
    expect_no_fwd(r3, "read after the completion");
    idle(4);
    expect_state(r3, OP_GRANTED, "read after the completion");
    complete(r3);
  endtask

  // A read looked up before the keys-good event waits for the write's completion.
  task automatic test_fwd_before_kg();
    int w;
    int r1;
    int r2;
    lookup_key_write(1, 5, 0, 21, w);
    while (op_state[w] != OP_GRANTED) tick();
    lookup_key_read(5, 0, 21, r1);
    expect_no_fwd(r1, "read before keys-good");
    keys_good(w);
    lookup_key_read(5, 0, 21, r2);
    expect_fwd(r2, w, "read after keys-good");
    idle(4);
    expect_state(r1, OP_WAIT, "read before keys-good waits");
    complete(w);
    idle(6);
    expect_state(r1, OP_GRANTED, "read before keys-good after the write");
    complete(r1);
  endtask

  // An RMW or a job line behind the write stops forwarding, and so does a host write that is
  // still waiting behind an RMW.
  task automatic test_fwd_rmw_youngest();
    int w;
    int m;
    int r;
    host_write_good(5, 22, w);
    lookup_key_write(2, 5, 0, 22, m);
    lookup_key_read(5, 0, 22, r);
    expect_no_fwd(r, "read behind an RMW");
    settle();

    // Job line of DST key ID 6
    host_write_good(6, 23, w);
    lookup_key_write(2, 6, 0, 23, m);
    lookup_key_read(6, 0, 23, r);
    expect_no_fwd(r, "read behind a job line");
    settle();

    // Host write behind an RMW forwards once granted with good keys
    lookup_key_write(2, 5, 0, 24, m);
    lookup_key_write(1, 5, 0, 24, w);
    lookup_key_read(5, 0, 24, r);
    expect_no_fwd(r, "read behind a waiting host write");
    idle(3);
    complete(m);
    keys_good(w);
    lookup_key_read(5, 0, 24, r);
    expect_fwd(r, w, "read behind a granted host write");
    settle();
  endtask

  // A read of another key ID waits.
  task automatic test_fwd_other_kid();
    int w;
    int r;
    host_write_good(5, 25, w);
    lookup_key_read(6, 0, 25, r);
    expect_no_fwd(r, "read of another key ID");
    lookup_key_read(5, 0, 25, r);
    expect_fwd(r, w, "read of the write's key ID beside a waiting read");
    settle();
  endtask

  // Shadow use by the read and by the write
  task automatic test_fwd_shadow();
    int w;
    int r;
    switch_key(5);
    host_write_good(5, 26, w);
    lookup_key_read(5, 1, 26, r);
    expect_no_fwd(r, "read that uses the shadow");
    settle();
    host_write_good(5, 26, w);
    lookup_key_read(5, 0, 26, r);
    expect_fwd(r, w, "read with the new key");
    lookup_key_read(5, 0, 26, r);
    expect_fwd(r, w, "second read with the new key");
    settle();

    // Write that uses the shadow
    lookup_key_write(1, 5, 1, 27, w);
    keys_good(w);
    lookup_key_read(5, 0, 27, r);
    expect_no_fwd(r, "read of a write that used the shadow");
    settle();

    // Old epoch of another key ID does not use the shadow
    host_write_good(6, 28, w);
    lookup_key_read(6, 1, 28, r);
    expect_fwd(r, w, "old read of another key ID");
    settle();
    clear_shadow();
  endtask

  // A switch clears the flag of the writes of its key ID, in the entries and in the update stage
  task automatic test_fwd_switch();
    int w;
    int r;
    host_write_good(5, 29, w);
    switch_key(7);
    lookup_key_read(5, 0, 29, r);
    expect_fwd(r, w, "read after a switch of another key ID");
    switch_key(5);
    lookup_key_read(5, 0, 29, r);
    expect_no_fwd(r, "read after a switch of the write's key ID");
    settle();
    clear_shadow();

    for (int gap = 1; gap <= 3; gap++) begin
      lookup_key_write(1, 5, 0, 30, w);
      idle(gap);
      plan_switch = 1'b1;
      plan_switch_kid = 5;
      tick();
      keys_good(w);
      lookup_key_read(5, 0, 30, r);
      expect_no_fwd(r, $sformatf("switch %0d cycles after the write's lookup", gap + 1));
      settle();
      clear_shadow();
    end
  endtask

  // A write and a read of one line in one cycle: the read sees that write
  task automatic test_fwd_same_cycle();
    int w;
    int w2;
    int r;
    host_write_good(5, 31, w);
    plan_wr = 1'b1;
    plan_wr_kind = 1;
    plan_wr_kid = 5;
    plan_wr_line = 31;
    plan_rd = 1'b1;
    plan_rd_kid = 5;
    plan_rd_line = 31;
    tick();
    w2 = last_admitted(1'b0);
    r  = last_admitted(1'b1);
    expect_no_fwd(r, "read beside a write of its line");
    if (op_fwd_src[r] >= 0 || line_youngest[31] != w2) fail_test("same-cycle write not youngest");
    settle();
  endtask

  // A write one or two cycles ahead of the read is the youngest and has no keys-good event yet
  task automatic test_fwd_write_ahead();
    int w;
    int w2;
    int r;
    for (int gap = 0; gap <= 1; gap++) begin
      host_write_good(5, 32, w);
      lookup_key_write(1, 5, 0, 32, w2);
      idle(gap);
      lookup_key_read(5, 0, 32, r);
      expect_no_fwd(r, $sformatf("read %0d cycles behind a write", gap + 1));
      settle();
    end
  endtask

  // Keys-good events and completions in the lookup's cycle and in the cycles around it
  task automatic test_fwd_event_in_lookup();
    int w;
    int r;
    for (int offset = -1; offset <= 1; offset++) begin
      lookup_key_write(1, 5, 0, 33, w);
      while (op_state[w] != OP_GRANTED) tick();
      if (offset < 0) begin
        plan_kg = w;
        tick();
      end
      if (offset == 0) plan_kg = w;
      lookup_key_read(5, 0, 33, r);
      if (offset > 0) keys_good(w);
      if (offset <= 0) expect_fwd(r, w, $sformatf("keys-good at offset %0d", offset));
      else expect_no_fwd(r, "keys-good after the lookup");
      settle();
    end
    for (int offset = -1; offset <= 2; offset++) begin
      host_write_good(5, 34, w);
      idle(2);
      if (offset < 0) begin
        plan_cpl[1] = w;
        tick();
      end
      if (offset == 0) plan_cpl[2] = w;
      lookup_key_read(5, 0, 34, r);
      if (offset > 0) begin
        idle(offset - 1);
        plan_cpl[1] = w;
        tick();
      end
      if (offset <= 0) expect_no_fwd(r, $sformatf("completion at offset %0d", offset));
      else expect_fwd(r, w, $sformatf("completion at offset %0d", offset));
      settle();
    end
  endtask

  // The write's completion empties its entry while a forwarded lookup meets it, many times over
  // on fresh lines, so an entry kept without an op would use up the spares.
  task automatic test_fwd_meets_empty();
    int w;
    int r;
    int r2;
    int next_line;
    next_line = 40;
    for (int round = 0; round < NUM_TAGS + 40; round++) begin
      int line;
      line = fresh_line(next_line);
      host_write_good(round % NUM_KIDS_USED, line, w);
      idle(2);
      lookup_key_read(round % NUM_KIDS_USED, 0, line, r);
      expect_fwd(r, w, "read meeting the emptying entry");
      // A second read in the completion's cycle sees the line empty and inserts
      plan_cpl[1+round%2] = w;
      plan_rd = round % 3 == 2;
      plan_rd_line = line;
      plan_rd_kid = round % NUM_KIDS_USED;
      tick();
      if (round % 3 == 2) begin
        r2 = last_admitted(1'b1);
        expect_no_fwd(r2, "read in the completion's cycle");
        settle();
      end
      idle(2);
      if (line_queue[line].size() != 0) fail_test("line busy after its write");
    end
    idle(4);
    if (u_dut.valid != '0) fail_test("an entry stayed valid after forwarded reads");
  endtask

  // With forwarding off every read takes the CAM path
  task automatic test_fwd_disabled();
    int w;
    int r;
    model_enable = 1'b0;
    host_write_good(5, 35, w);
    lookup_key_read(5, 0, 35, r);
    expect_no_fwd(r, "read with forwarding off");
    model_enable = 1'b1;
    lookup_key_read(5, 0, 35, r);
    expect_fwd(r, w, "read with forwarding on again");
    settle();
    host_write_good(5, 35, w);
    model_enable = 1'b0;
    plan_rd = 1'b1;
    plan_rd_kid = 5;
    plan_rd_line = 35;
    tick();
    model_enable = 1'b1;
    r = last_admitted(1'b1);
    expect_no_fwd(r, "enable off in the lookup cycle only");
    settle();
  endtask

  // RUN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "rand_few_lines";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    trace = $test$plusargs("TRACE");
    if (!$value$plusargs("LINES=%d", num_lines)) num_lines = 3;
    if (!$value$plusargs("OPS=%d", num_ops)) num_ops = 20000;
    if (!$value$plusargs("PCT_READ=%d", pct_read)) pct_read = 50;
    if (!$value$plusargs("PCT_WRITE=%d", pct_write)) pct_write = 50;
    if (!$value$plusargs("PCT_FAIL=%d", pct_fail)) pct_fail = 3;
    if (!$value$plusargs("MAX_DELAY=%d", max_delay)) max_delay = 6;
    if (!$value$plusargs("LONG_PCT=%d", long_pct)) long_pct = 0;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 400000;
    fwd_mix = $test$plusargs("FWD");
    if (num_lines > MAX_LINES) num_lines = MAX_LINES;
    is_random = (test_name.substr(0, 8) == "cam_rand_");
    if (!is_random && test_name != "cam_line_rate" && test_name != "cam_reset") num_lines = 16;
    void'($urandom(seed));

    // Line values differ in high and low index bits
    for (int l = 0; l < MAX_LINES; l++) begin
      line_value[l] = {$urandom, $urandom};
      for (int m = 0; m < l; m++) begin
        if (line_value[m] == line_value[l]) line_value[l] ^= line_idx_t'(1) << (l % LINE_IDX_W);
      end
    end
    if (num_lines >= 2) line_value[1] = line_value[0] ^ (line_idx_t'(1) << (LINE_IDX_W - 1));

    for (int t = 0; t < NUM_TAGS; t++) begin
      op_state[t] = OP_FREE;
      op_grant_at[t] = -1;
    end
    for (int l = 0; l < MAX_LINES; l++) begin
      last_lookup[l] = -10;
      last_empty[l] = -10;
      last_wake[l] = -10;
      last_fwd[l] = -10;
      line_youngest[l] = -1;
    end
    for (int t = 0; t < NUM_TAGS; t++) begin
      op_kid[t] = 0;
      op_fwd_src[t] = -1;
    end
    model_epoch = 1'b0;
    model_shadow_live = 1'b0;
    model_shadow_kid = 0;
    model_enable = 1'b1;
    plan_kg = -1;
    plan_switch = 1'b0;
    plan_shadow_clear = 1'b0;
    plan_wr_kind = 0;
    plan_wr_kid = 0;
    plan_wr_old = 0;
    plan_rd_kid = 0;
    plan_rd_old = 0;
    key_phase = 100;
    looked_up = 1'b0;
    kg_valid = 1'b0;
    kg_tag = '0;
    switch_valid = 1'b0;
    key_epoch = 1'b0;
    shadow_live = 1'b0;
    shadow_kid = '0;
    fwd_enable = 1'b1;
    wr_lk_host = 1'b0;
    wr_lk_kid = '0;
    wr_lk_epoch = 1'b0;
    rd_lk_kid = '0;
    rd_lk_epoch = 1'b0;
    plan_wr = 1'b0;
    plan_rd = 1'b0;
    foreach (plan_cpl[k]) plan_cpl[k] = -1;
    foreach (plan_fail[k]) plan_fail[k] = -1;
    wr_lk_valid = 1'b0;
    rd_lk_valid = 1'b0;
    cpl_valid = '0;
    fail_valid = '0;
    cycle = 0;
    load = 100;
    running = 1'b0;

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n   = 1'b1;
    running = 1'b1;

    case (test_name)
      "murphi_fail_waiting_read": test_fail_waiting_read();
      "murphi_read_behind_waiting_write": test_read_behind_waiting_write();
      "murphi_write_waits_for_reads": test_write_waits_for_all_reads();
      "murphi_write_wakes_write": test_write_wakes_write();
      "cam_forwarding": test_forwarding();
      "cam_lookup_meets_completion": test_lookup_meets_completion();
      "cam_read_chain": test_read_chain();
      "failed_in_chain": test_failed_in_chain();
      "fail_at_wake": test_fail_at_wake();
      "cam_line_rate": test_line_rate();
      "cam_reset": test_reset();
      "cam_spare_full": test_spare_full();
      "cam_fwd_plain": test_fwd_plain();
      "cam_fwd_before_kg": test_fwd_before_kg();
      "cam_fwd_rmw_youngest": test_fwd_rmw_youngest();
      "cam_fwd_other_kid": test_fwd_other_kid();
      "cam_fwd_shadow": test_fwd_shadow();
      "cam_fwd_switch": test_fwd_switch();
      "cam_fwd_same_cycle": test_fwd_same_cycle();
      "cam_fwd_write_ahead": test_fwd_write_ahead();
      "cam_fwd_event_in_lookup": test_fwd_event_in_lookup();
      "cam_fwd_meets_empty": test_fwd_meets_empty();
      "cam_fwd_disabled": test_fwd_disabled();
      default: begin
        if (!is_random) fail_test({"unknown test ", test_name});
        run_random();
      end
    endcase
    drain();

    $display("ops %0d granted %0d dropped %0d completed %0d forwarded %0d cycles %0d", admitted,
             granted, dropped, completed, forwarded, cycle);
    $display(
        "forward coverage forwarded %0d meet_empty %0d kg_same %0d held back: kid %0d kg %0d flag %0d shadow %0d rmw %0d",
        cov_fwd, cov_fwd_meet_empty, cov_fwd_kg_same, cov_no_fwd_kid, cov_no_fwd_kg,
        cov_no_fwd_flag, cov_no_fwd_shadow, cov_no_fwd_rmw);
    $display(
        "coverage same_cycle %0d back_to_back %0d gap_two %0d meet_empty %0d wait_drop %0d live_drop %0d wake %0d chain %0d max_reads %0d full %0d",
        cov_same_cycle, cov_back_to_back, cov_gap_two, cov_meet_empty, cov_wait_drop,
        cov_live_drop, cov_wake, cov_chain, cov_max_reads, cov_full);

    // Random runs must reach the cases they exist for
    if (is_random) begin
      if (cov_same_cycle == 0 || cov_back_to_back == 0 || cov_wake == 0)
        fail_test("random run missed a forwarding or wake-up case");
      if (num_lines > 1 && cov_meet_empty == 0)
        fail_test("random run never looked up a line as it emptied");
      if (pct_fail > 0 && (cov_live_drop == 0 || (num_lines < 16 && cov_wait_drop == 0)))
        fail_test("random run missed a failed op case");
      if (pct_read > 0 && num_lines < 8 && (cov_max_reads < 2 || cov_chain == 0))
        fail_test("random run never had reads in flight together");
      if (fwd_mix && (cov_fwd == 0 || cov_fwd_meet_empty == 0 || cov_no_fwd_kid == 0 ||
                      cov_no_fwd_kg == 0 || cov_no_fwd_flag == 0 || cov_no_fwd_shadow == 0 ||
                      cov_no_fwd_rmw == 0))
        fail_test("random run missed a forward case");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
