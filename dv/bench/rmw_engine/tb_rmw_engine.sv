// Unit testbench of the RMW engine, with the tracker, read lanes and write lanes modelled around it.
module tb_rmw_engine;

  import ime_pkg::*;

  localparam int DRAIN_LIMIT = 20000;
  localparam int MERGE_DELAY = 2;  // fetched line in, merged line ready
  localparam int MASK_KINDS = 5;

  typedef enum int {
    MASK_RANDOM,
    MASK_NONE_NEW,  // no byte of new data, the fetched line is written back
    MASK_ALL_BUT_ONE,
    MASK_ONE,
    MASK_FULL
  } mask_kind_e;

  typedef enum int {
    CTX_FREE,
    CTX_LIVE,
    CTX_ENDING  // ended, tag not yet freed by the tracker model
  } ctx_state_e;

  typedef struct {
    ctx_state_e state;
    line_idx_t  line;
    line_data_t new_data;
    line_mask_t mask;
    bit         job;       // re-key line: two passes, whatever mask it was admitted with
    block_t     fetch_t0;
    block_t     write_t0;
    bit         k2_ue;     // on any pass
    bit         fetch_err;
    bit         k1_ue;
    bit         mac_fail;  // fetch failed its MAC check in the read lanes
    int         passes_seen;
    bit         go_seen;
    bit         fetch_taken;
    bit         returned;
    bit         merged;
    bit         read;
    line_data_t fetched;
    longint     ready_due;
    longint     free_at;
  } ctx_t;

  typedef struct {
    int         ctx;
    longint     at;
    int         pass;
    logic       ue;
    block_t     t0;
    logic       write_tag;  // a plain write's tweak, to be ignored
  } tweak_ev_t;

  typedef struct {
    int     ctx;
    longint at;
  } timed_t;

  // SETTINGS
  string      test_name;
  int         seed;
  int         num_ops;
  int         adm_pct;
  int         take_pct;
  int         read_pct;
  int         k2_ue_pct;
  int         fetch_err_pct;
  int         k1_ue_pct;
  int         mac_fail_pct;
  int         go_max;
  int         tweak_max;
  int         ds_min;
  int         ds_max;
  bit         batch;  // fill all contexts, return fetches only once all are out
  int         resets;
  int         job_pct;

  // MODEL
  ctx_t       ctx                  [RMW_TAGS];
  tweak_ev_t  tweak_q              [$];
  timed_t     go_q                 [$];
  timed_t     r_q                  [$];  // fetch R beats at the read lanes
  timed_t     ret_q                [$];  // fetched lines out of the read lanes
  timed_t     fail_q               [$];
  longint     now;
  int         admitted;
  int         ended;
  int         checks;
  bit         t0_check_valid;
  int         t0_check_ctx;
  bit         read_check_valid;
  int         read_check_ctx;
  int         outstanding;
  int         max_outstanding;
  int         mask_seen            [MASK_KINDS];
  int         fails_fetch;
  int         fails_k1;
  int         fails_mac;
  int         k2_failed;
  int         writes;
  int         resets_done;
  bit         batch_release;
  int         jobs;
  int         job_writes;
  int         job_pass1_first;
  int         job_pass0_first;
  int         job_k2_failed  [2];  // by the pass that had the bad k2

  // DUT
  logic                      clk;
  logic                      rst_n;
  logic                      adm_valid;
  rmw_tag_t                  adm_tag;
  line_idx_t                 adm_line;
  line_data_t                adm_data;
  line_mask_t                adm_mask;
  logic                      wt_valid;
  wr_tag_t                   wt_tag;
  block_t                    wt_t0;
  logic                      wt_ue;
  logic                      wt_pass;
  logic                      adm_job;
  logic       [RMW_TAGS-1:0] go;
  logic                      fetch_valid;
  rmw_tag_t                  fetch_tag;
  line_idx_t                 fetch_line;
  logic                      fetch_take;
  logic                      t0_req;
  line_idx_t                 t0_line;
  rmw_tag_t                  t0_tag;
  block_t                    t0;
  logic                      fetched_valid;
  rmw_tag_t                  fetched_tag;
  logic                      fetched_err;
  err_cause_e                fetched_cause;
  line_data_t                fetched_data;
  logic       [RMW_TAGS-1:0] ready;
  logic                      read_en;
  rmw_tag_t                  read_tag;
  line_data_t                read_data;
  block_t                    read_t0;
  logic                      fail_valid;
  rmw_tag_t                  fail_tag;
  err_cause_e                fail_cause;

  ime_rmw_engine u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_adm_valid(adm_valid),
      .i_adm_tag(adm_tag),
      .i_adm_line(adm_line),
      .i_adm_data(adm_data),
      .i_adm_mask(adm_mask),
      .i_adm_job(adm_job),
      .i_wt_valid(wt_valid),
      .i_wt_tag(wt_tag),
      .i_wt_t0(wt_t0),
      .i_wt_ue(wt_ue),
      .i_wt_pass(wt_pass),
      .i_go(go),
      .o_fetch_valid(fetch_valid),
      .o_fetch_tag(fetch_tag),
      .o_fetch_line(fetch_line),
      .i_fetch_take(fetch_take),
      .i_t0_req(t0_req),
      .i_t0_tag(t0_tag),
      .o_t0(t0),
      .o_t0_line(t0_line),
      .i_fetched_valid(fetched_valid),
      .i_fetched_tag(fetched_tag),
      .i_fetched_err(fetched_err),
      .i_fetched_cause(fetched_cause),
      .i_fetched_data(fetched_data),
      .o_ready(ready),
      .i_read_en(read_en),
      .i_read_tag(read_tag),
      .o_read_data(read_data),
      .o_read_t0(read_t0),
      .o_fail_valid(fail_valid),
      .o_fail_tag(fail_tag),
      .o_fail_cause(fail_cause)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // CHECKING
  function automatic void fail(string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, now);
    $fatal(1, "TEST FAILED: %s", reason);
  endfunction

  function automatic void expect_true(bit condition, string what);
    checks++;
    if (!condition) fail(what);
  endfunction

  function automatic ctx_t empty_ctx();
    ctx_t value;
    value = '{state: CTX_FREE, default: '0};
    return value;
  endfunction

  // Cause the read lanes give a failed fetch, after their precedence
  function automatic err_cause_e fetch_cause(int c);
    if (ctx[c].fetch_err) return ERR_RMW_FETCH;
    if (ctx[c].k1_ue) return ERR_KEY_UE;
    return ERR_MAC;
  endfunction

  function automatic bit percent(int p);
    return ($urandom % 100) < p;
  endfunction

  function automatic line_data_t random_line();
    line_data_t value;
    for (int w = 0; w < LINE_W / 32; w++) value[32*w+:32] = $urandom();
    return value;
  endfunction

  function automatic line_mask_t random_mask(output mask_kind_e kind);
    line_mask_t mask;
    kind = mask_kind_e'($urandom % MASK_KINDS);
    case (kind)
      MASK_NONE_NEW: mask = '0;
      MASK_ALL_BUT_ONE: begin
        mask = '1;
        mask[$urandom%MASK_W] = 1'b0;
      end
      MASK_ONE: begin
        mask = '0;
        mask[$urandom%MASK_W] = 1'b1;
      end
      MASK_FULL: mask = '1;
      default: mask = {$urandom(), $urandom()};
    endcase
    return mask;
  endfunction

  // Reference merge, byte by byte
  function automatic line_data_t merge(line_data_t new_data, line_mask_t mask, line_data_t old);
    line_data_t result;
    for (int b = 0; b < LINE_BYTES; b++) begin
      result[8*b+:8] = mask[b] ? new_data[8*b+:8] : old[8*b+:8];
    end
    return result;
  endfunction

  function automatic int passes(int c);
    return ctx[c].job ? 2 : 1;
  endfunction

  function automatic bit fetch_due(int c);
    return ctx[c].state == CTX_LIVE && ctx[c].passes_seen == passes(c) && !ctx[c].k2_ue &&
        ctx[c].go_seen && !ctx[c].fetch_taken;
  endfunction

  function automatic void end_context(int c);
    for (int i = go_q.size() - 1; i >= 0; i--) if (go_q[i].ctx == c) go_q.delete(i);
    ctx[c].state = CTX_ENDING;
    ctx[c].free_at = now + 1 + ($urandom % 30);
    ended++;
  endfunction

  // MONITOR (outputs after the edge that just passed, inputs of the last cycle)
  function automatic void observe();
    // Registered answers to last cycle's requests
    if (t0_check_valid) begin
      expect_true(t0 == ctx[t0_check_ctx].fetch_t0, $sformatf("fetch T0 of context %0d",
                                                              t0_check_ctx));
      expect_true(t0_line == ctx[t0_check_ctx].line, $sformatf("fetch line of context %0d",
                                                               t0_check_ctx));
    end
    if (read_check_valid) begin
      int c;
      line_data_t want;
      c = read_check_ctx;
      want = merge(ctx[c].new_data, ctx[c].job ? '0 : ctx[c].mask, ctx[c].fetched);
      if (read_data != want) begin
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (read_data[8*b+:8] != want[8*b+:8]) begin
            $display("byte %0d got %h want %h (mask %0d new %h fetched %h)", b, read_data[8*b+:8],
                     want[8*b+:8], ctx[c].mask[b], ctx[c].new_data[8*b+:8],
                     ctx[c].fetched[8*b+:8]);
          end
        end
      end
      expect_true(read_data == want, $sformatf("merged line of context %0d", c));
      expect_true(read_t0 == ctx[c].write_t0, $sformatf("lane T0 of context %0d", c));
      if (ctx[c].job) job_writes++;
    end

    // Failures, exactly MERGE_DELAY cycles after the fetched line
    if (fail_valid) begin
      int c;
      c = int'(fail_tag);
      expect_true(fail_q.size() != 0 && fail_q[0].ctx == c && fail_q[0].at == now,
                  $sformatf("unexpected failure of context %0d", c));
      expect_true(fail_cause == fetch_cause(c), $sformatf("failure cause %s of context %0d",
                                                         fail_cause.name(), c));
      void'(fail_q.pop_front());
      if (ctx[c].fetch_err) fails_fetch++;
      else if (ctx[c].k1_ue) fails_k1++;
      else fails_mac++;
      end_context(c);
    end
    expect_true(fail_q.size() == 0 || fail_q[0].at > now, "failure not reported");

    // Ready lines
    for (int c = 0; c < RMW_TAGS; c++) begin
      bit want;
      want = ctx[c].merged && now >= ctx[c].ready_due;
      expect_true(ready[c] == want, $sformatf("ready of context %0d is %0d", c, ready[c]));
    end

    // Fetch candidate
    if (fetch_valid) begin
      int c;
      c = int'(fetch_tag);
      expect_true(fetch_due(c), $sformatf("fetch of context %0d before its tweak and grant", c));
      expect_true(fetch_line == ctx[c].line, $sformatf("fetch line of context %0d", c));
    end
  endfunction

  // STIMULUS
  function automatic void idle_inputs();
    adm_valid = 1'b0;
    adm_job = 1'b0;
    wt_valid = 1'b0;
    wt_ue = 1'b0;
    wt_pass = 1'b0;
    go = '0;
    fetch_take = 1'b0;
    t0_req = 1'b0;
    fetched_valid = 1'b0;
    fetched_err = 1'b0;
    fetched_cause = ERR_NONE;
    read_en = 1'b0;
  endfunction

  function automatic void admit();
    int free[$];
    int c;
    mask_kind_e kind;
    tweak_ev_t ev;
    timed_t g;
    if (admitted >= num_ops || !percent(adm_pct)) return;
    if (batch && batch_release) return;
    for (int i = 0; i < RMW_TAGS; i++) if (ctx[i].state == CTX_FREE) free.push_back(i);
    if (free.size() == 0) return;
    c = free[$urandom%free.size()];
    ctx[c] = empty_ctx();
    ctx[c].state = CTX_LIVE;
    ctx[c].line = {$urandom(), $urandom()};
    ctx[c].new_data = random_line();
    ctx[c].mask = random_mask(kind);
    ctx[c].fetch_t0 = {$urandom(), $urandom(), $urandom(), $urandom()};
    ctx[c].write_t0 = ctx[c].fetch_t0;
    ctx[c].k2_ue = percent(k2_ue_pct);
    mask_seen[kind]++;
    admitted++;

    adm_valid = 1'b1;
    adm_tag = rmw_tag_t'(c);
    adm_line = ctx[c].line;
    adm_data = ctx[c].new_data;
    adm_mask = ctx[c].mask;

    // Tweak and grant come in either order, a failed tweak maybe without a grant
    ev.ctx = c;
    ev.pass = 0;
    ev.at = now + 1 + ($urandom % tweak_max);
    ev.ue = ctx[c].k2_ue;
    ev.t0 = ctx[c].fetch_t0;
    ev.write_tag = 1'b0;

    // A re-key line is admitted with a random mask, which the engine must ignore. Its two passes
    // come in either order with their own T0s, and a bad k2 on one or both.
    if (job_pct > 0 && percent(job_pct)) begin
      tweak_ev_t second;
      ctx[c].job = 1'b1;
      ctx[c].write_t0 = {$urandom(), $urandom(), $urandom(), $urandom()};
      adm_job = 1'b1;
      jobs++;
      second = ev;
      second.pass = 1;
      second.at = now + 1 + ($urandom % tweak_max);
      second.t0 = ctx[c].write_t0;
      if (ctx[c].k2_ue) begin
        case ($urandom % 3)
          0: second.ue = 1'b0;
          1: ev.ue = 1'b0;
          default: ;
        endcase
      end else begin
        second.ue = 1'b0;
      end
      tweak_q.push_back(second);
    end
    tweak_q.push_back(ev);
    if (!ctx[c].k2_ue || percent(50)) begin
      g.ctx = c;
      g.at  = now + 1 + ($urandom % go_max);
      go_q.push_back(g);
    end
  endfunction

  function automatic void drive();
    idle_inputs();

    // Tags freed by the tracker model
    for (int c = 0; c < RMW_TAGS; c++) begin
      if (ctx[c].state == CTX_ENDING && now >= ctx[c].free_at) ctx[c].state = CTX_FREE;
    end

    admit();

    // Write tweak pipe, one result per cycle, sometimes a plain write's
    if (percent(10)) begin
      wt_valid = 1'b1;
      wt_tag = wr_tag_t'($urandom % WR_TAGS);
      wt_t0 = {$urandom(), $urandom(), $urandom(), $urandom()};
      wt_ue = 1'($urandom);
      if (job_pct > 0) wt_pass = 1'($urandom);
    end else begin
      foreach (tweak_q[i]) begin
        if (tweak_q[i].at <= now) begin
          int c;
          c = tweak_q[i].ctx;
          wt_valid = 1'b1;
          wt_tag = wr_tag_t'(WR_TAGS + c);
          wt_t0 = tweak_q[i].t0;
          wt_ue = tweak_q[i].ue;
          wt_pass = 1'(tweak_q[i].pass);
          if (ctx[c].job && ctx[c].passes_seen == 0) begin
            if (tweak_q[i].pass == 1) job_pass1_first++;
            else job_pass0_first++;
          end
          if (ctx[c].job && tweak_q[i].ue) job_k2_failed[tweak_q[i].pass]++;
          ctx[c].passes_seen++;
          tweak_q.delete(i);

          // The tracker model frees a failed context's tag only after its last pass
          if (ctx[c].k2_ue && ctx[c].passes_seen == passes(c)) begin
            k2_failed++;
            end_context(c);
          end
          break;
        end
      end
    end

    // CAM grants, several per cycle
    for (int i = go_q.size() - 1; i >= 0; i--) begin
      if (go_q[i].at <= now && percent(70)) begin
        go[go_q[i].ctx] = 1'b1;
        ctx[go_q[i].ctx].go_seen = 1'b1;
        go_q.delete(i);
      end
    end

    // AR stage
    if (fetch_valid && percent(take_pct)) begin
      int c;
      timed_t r;
      c = int'(fetch_tag);
      fetch_take = 1'b1;
      ctx[c].fetch_taken = 1'b1;
      ctx[c].fetch_err = percent(fetch_err_pct);
      ctx[c].k1_ue = !ctx[c].fetch_err && percent(k1_ue_pct);
      ctx[c].mac_fail = !ctx[c].fetch_err && !ctx[c].k1_ue && percent(mac_fail_pct);
      ctx[c].fetched = random_line();
      r.ctx = c;
      r.at = now + ds_min + ($urandom % (ds_max - ds_min + 1));
      r_q.push_back(r);
      outstanding++;
      if (outstanding > max_outstanding) max_outstanding = outstanding;
    end
    if (batch && outstanding == RMW_TAGS) batch_release = 1'b1;

    // Controller R beat at the read lanes, T0 asked for in that cycle
    t0_check_valid = 1'b0;
    if (!batch || batch_release) begin
      foreach (r_q[i]) begin
        if (r_q[i].at <= now) begin
          timed_t ret;
          t0_req = 1'b1;
          t0_tag = rmw_tag_t'(r_q[i].ctx);
          t0_check_valid = 1'b1;
          t0_check_ctx = r_q[i].ctx;
          ret.ctx = r_q[i].ctx;
          ret.at = now + 21 + ($urandom % 9);
          ret_q.push_back(ret);
          r_q.delete(i);
          break;
        end
      end
    end

    // Fetched line out of the read lanes, zero data on an error
    foreach (ret_q[i]) begin
      if (ret_q[i].at <= now) begin
        int c;
        timed_t f;
        c = ret_q[i].ctx;
        ret_q.delete(i);
        fetched_valid = 1'b1;
        fetched_tag = rmw_tag_t'(c);
        fetched_err = ctx[c].fetch_err || ctx[c].k1_ue || ctx[c].mac_fail;
        fetched_cause = fetched_err ? fetch_cause(c) : ERR_NONE;
        fetched_data = fetched_err ? '0 : ctx[c].fetched;
        ctx[c].returned = 1'b1;
        outstanding--;
        if (fetched_err) begin
          f.ctx = c;
          f.at = now + MERGE_DELAY;
          fail_q.push_back(f);
        end else begin
          ctx[c].merged = 1'b1;
          ctx[c].ready_due = now + MERGE_DELAY;
        end
        break;
      end
    end

    // Lane entry read of a ready line
    read_check_valid = 1'b0;
    if (percent(read_pct)) begin
      int cands[$];
      for (int c = 0; c < RMW_TAGS; c++) begin
        if (ctx[c].merged && now >= ctx[c].ready_due && ctx[c].state == CTX_LIVE && !ctx[c].read) begin
          cands.push_back(c);
        end
      end
      if (cands.size() != 0) begin
        int c;
        c = cands[$urandom%cands.size()];
        read_en = 1'b1;
        read_tag = rmw_tag_t'(c);
        read_check_valid = 1'b1;
        read_check_ctx = c;
        ctx[c].read = 1'b1;
        writes++;
        end_context(c);
      end
    end
  endfunction

  // RESET
  function automatic void reset_model();
    for (int c = 0; c < RMW_TAGS; c++) ctx[c] = empty_ctx();
    tweak_q.delete();
    go_q.delete();
    r_q.delete();
    ret_q.delete();
    fail_q.delete();
    outstanding = 0;
    t0_check_valid = 1'b0;
    read_check_valid = 1'b0;
    batch_release = 1'b0;
  endfunction

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    idle_inputs();
    repeat (cycles) @(negedge clk);
    reset_model();
    rst_n = 1'b1;
    @(negedge clk);
    now++;
    expect_true(ready == '0 && !fetch_valid && !fail_valid, "engine not idle after reset");
  endtask

  // RUN
  longint reset_point[$];

  function automatic bit all_ended();
    for (int c = 0; c < RMW_TAGS; c++) if (ctx[c].state == CTX_LIVE) return 1'b0;
    return admitted >= num_ops;
  endfunction

  initial begin
    longint last_end;
    int last_ended;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "rmw_engine_merge";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    num_ops = 4000;
    adm_pct = 40;
    take_pct = 70;
    read_pct = 60;
    k2_ue_pct = 0;
    fetch_err_pct = 0;
    k1_ue_pct = 0;
    mac_fail_pct = 0;
    go_max = 20;
    tweak_max = 16;
    ds_min = 5;
    ds_max = 80;
    batch = 1'b0;
    resets = 0;
    job_pct = 0;
    case (test_name)
      "rmw_engine_merge": ;
      "rmw_engine_abort": begin
        k2_ue_pct = 15;
        fetch_err_pct = 15;
        k1_ue_pct = 15;
        mac_fail_pct = 15;
      end
      "rmw_engine_order": begin
        go_max = 60;
        tweak_max = 60;
        take_pct = 100;
        read_pct = 100;
        ds_min = 1;
        ds_max = 4;
      end
      "rmw_engine_all_in_flight": begin
        num_ops = RMW_TAGS * 40;
        adm_pct = 100;
        batch = 1'b1;
      end
      "rmw_engine_reset": begin
        k2_ue_pct = 5;
        fetch_err_pct = 5;
        k1_ue_pct = 5;
        mac_fail_pct = 5;
        resets = 4;
      end
      "rmw_engine_job": begin
        job_pct = 50;
        k2_ue_pct = 10;
        fetch_err_pct = 5;
        k1_ue_pct = 5;
        mac_fail_pct = 5;
      end
      "rmw_engine_job_order": begin
        job_pct = 50;
        go_max = 60;
        tweak_max = 60;
        take_pct = 100;
        read_pct = 100;
        ds_min = 1;
        ds_max = 4;
      end
      "rmw_engine_job_reset": begin
        job_pct = 50;
        k2_ue_pct = 5;
        fetch_err_pct = 5;
        k1_ue_pct = 5;
        mac_fail_pct = 5;
        resets = 4;
      end
      default: fail({"unknown test ", test_name});
    endcase
    for (int r = 0; r < resets; r++) reset_point.push_back((r + 1) * num_ops / (resets + 1));

    reset_model();
    now = 0;
    apply_reset(4);

    // Main loop, with resets at random cycles after each reset point
    last_end = now;
    last_ended = 0;
    while (!all_ended()) begin
      @(negedge clk);
      now++;
      if (reset_point.size() != 0 && admitted >= reset_point[0] && percent(5)) begin
        void'(reset_point.pop_front());
        apply_reset(1 + $urandom % 3);
        resets_done++;
        continue;
      end
      observe();
      drive();
      if (batch && batch_release && outstanding == 0 && r_q.size() == 0 && ret_q.size() == 0) begin
        batch_release = 1'b0;
      end
      if (ended != last_ended) begin
        last_end = now;
        last_ended = ended;
      end
      if (now - last_end > DRAIN_LIMIT) fail("contexts stopped ending");
    end

    // The last read is answered in the next cycle
    @(negedge clk);
    now++;
    observe();

    $display("admitted %0d ended %0d writes %0d k2 %0d fetch %0d k1 %0d mac %0d max out %0d resets %0d",
             admitted, ended, writes, k2_failed, fails_fetch, fails_k1, fails_mac, max_outstanding,
             resets_done);
    $display("masks random %0d none_new %0d all_but_one %0d one %0d full %0d checks %0d",
             mask_seen[MASK_RANDOM], mask_seen[MASK_NONE_NEW], mask_seen[MASK_ALL_BUT_ONE],
             mask_seen[MASK_ONE], mask_seen[MASK_FULL], checks);

    // Each test must reach what it is for
    if (writes == 0) fail("no merged line was written");
    foreach (mask_seen[k]) if (mask_seen[k] == 0) fail("a mask kind was never used");
    if (test_name == "rmw_engine_abort" &&
        (k2_failed == 0 || fails_fetch == 0 || fails_k1 == 0 || fails_mac == 0)) begin
      fail("an abort cause was never seen");
    end
    if (test_name == "rmw_engine_all_in_flight" && max_outstanding != RMW_TAGS) begin
      fail($sformatf("at most %0d fetches were out at once", max_outstanding));
    end
    if (resets_done != resets) fail("resets missing");
    if (job_pct > 0) begin
      $display("re-key lines %0d written %0d pass 1 first %0d pass 0 first %0d", jobs, job_writes,
               job_pass1_first, job_pass0_first);
      $display("re-key bad k2 on pass 0 %0d pass 1 %0d", job_k2_failed[0], job_k2_failed[1]);
      if (job_writes == 0) fail("no re-key line was written");
      if (job_pass1_first == 0 || job_pass0_first == 0) fail("a re-key pass order was never seen");
      if (k2_ue_pct > 0 && (job_k2_failed[0] == 0 || job_k2_failed[1] == 0)) begin
        fail("a re-key pass never had a bad k2");
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
