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

  typedef enum int {
    OP_FREE,
    OP_WAIT,
    OP_GRANTED,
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

  ime_hazard_cam u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_wr_lk_valid(wr_lk_valid),
      .i_wr_lk_tag(wr_lk_tag),
      .i_wr_lk_line(wr_lk_line),
      .i_rd_lk_valid(rd_lk_valid),
      .i_rd_lk_tag(rd_lk_tag),
      .i_rd_lk_line(rd_lk_line),
      .i_cpl_valid(cpl_valid),
      .i_cpl_tag(cpl_tag),
      .i_fail_valid(fail_valid),
      .i_fail_tag(fail_tag),
      .o_grant_valid(grant_valid),
      .o_grant_tag(grant_tag),
      .o_drop_valid(drop_valid),
      .o_drop_tag(drop_tag)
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
    foreach (line_queue[line][i]) begin
      if (line_queue[line][i] == tag) begin
        line_queue[line].delete(i);
        break;
      end
    end
    if (line_queue[line].size() == 0) begin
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
  function automatic int free_tag(bit read);
    int pool[$];
    int lo;
    int hi;
    lo = read ? 0 : NUM_READ_TAGS;
    hi = read ? NUM_READ_TAGS : NUM_TAGS;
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
    line_queue[line].push_back(tag);
    if (trace) $display("%0d admit %0d line %0d direct %0d", cycle, tag, line, direct);
    admitted++;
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
      end
    end

    // Lookups, the write first
    if (plan_wr) begin
      tag = free_tag(1'b0);
      if (tag >= 0) begin
        wr_lk_valid = 1'b1;
        wr_lk_tag   = TAG_W'(tag);
        wr_lk_line  = line_value[plan_wr_line];
        admit(tag, plan_wr_line);
      end
    end
    if (plan_rd) begin
      tag = free_tag(1'b1);
      if (tag >= 0) begin
        rd_lk_valid = 1'b1;
        rd_lk_tag   = TAG_W'(tag);
        rd_lk_line  = line_value[plan_rd_line];
        admit(tag, plan_rd_line);
      end
    end

    plan_wr = 1'b0;
    plan_rd = 1'b0;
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
        if (op_state[t] == OP_WAIT || op_state[t] == OP_GRANTED) busy = 1'b1;
      end
    end
    idle(10);
    for (int l = 0; l < MAX_LINES; l++) begin
      if (line_queue[l].size() != 0) fail_test($sformatf("line %0d not drained", l));
    end
    if (granted + cov_wait_drop != admitted) fail_test("granted and dropped ops do not add up");
    if (completed + dropped != admitted) fail_test("completed and dropped ops do not add up");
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
      for (int l = 0; l < MAX_LINES; l++) line_queue[l].delete();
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
      last_empty[l]  = -10;
      last_wake[l]   = -10;
    end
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
      default: begin
        if (!is_random) fail_test({"unknown test ", test_name});
        run_random();
      end
    endcase
    drain();

    $display("ops %0d granted %0d dropped %0d completed %0d cycles %0d", admitted, granted,
             dropped, completed, cycle);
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
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
