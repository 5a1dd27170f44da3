// Unit testbench of the share regulator with modelled intakes and tag pools.
module tb_regulator;

  import ime_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int WINDOW = CAP_WINDOW;
  localparam int TOKEN_BURST = 16;  // lines a full bucket may send ahead of the cap
  localparam int CAP_SLACK = 16;  // lines a saturated port may fall short of its cap
  localparam int CANDS = 2 * NUM_PORTS;  // read heads, then write heads
  localparam int JOB = NUM_PORTS;  // the job's place beside the ports in the windows
  localparam int REQS = NUM_PORTS + 1;

  typedef enum int {
    POOL_RD,
    POOL_WR,
    POOL_RMW,
    POOL_JOB,
    POOL_NONE
  } pool_e;

  typedef struct packed {
    int    port;
    pool_e pool;
    int    due;
  } hold_t;

  // DUT SIGNALS
  logic clk;
  logic rst_n;
  port_cfg_t [NUM_PORTS-1:0] cfg;
  logic bank_stall;
  logic [NUM_PORTS-1:0] rd_valid;
  rd_line_t [NUM_PORTS-1:0] rd_line;
  logic [NUM_PORTS-1:0] rd_grant;
  logic rd_adm_valid;
  logic rd_adm_port;
  rd_line_t rd_adm_line;
  logic [NUM_PORTS-1:0] wr_valid;
  wr_line_t [NUM_PORTS-1:0] wr_line;
  line_data_t [NUM_PORTS-1:0] wr_data;
  line_mask_t [NUM_PORTS-1:0] wr_mask;
  logic [NUM_PORTS-1:0] wr_grant;
  logic wr_adm_valid;
  logic wr_adm_port;
  wr_line_t wr_adm_line;
  line_data_t wr_adm_data;
  line_mask_t wr_adm_mask;
  logic wr_adm_job;
  logic job_valid;
  wr_line_t job_line;
  rekey_share_t job_share;
  logic job_grant;
  logic [CANDS-1:0] remap;
  logic [CANDS-1:0] remap_dst;
  logic [CANDS-1:0] remap_wait;
  logic [CANDS-1:0] remap_ptr_wait;
  kid_t rekey_src;
  kid_t rekey_dst;
  cipher_e src_cipher;
  logic src_integrity;
  cipher_e dst_cipher;
  logic dst_integrity;
  logic [NUM_PORTS-1:0] rd_rel;
  logic [NUM_PORTS-1:0][1:0] wr_rel_cnt;
  logic [NUM_PORTS-1:0][1:0] rmw_rel_cnt;
  logic [1:0] job_rel_cnt;

  // TRAFFIC SETTINGS
  int rd_load[NUM_PORTS];  // percent of cycles with a line ready
  int wr_load[NUM_PORTS];
  int err_pct;
  int noop_pct;
  int rmw_pct;
  int lat_min;
  int lat_max;
  int stall_pct;  // per thousand cycles
  int remap_pct;  // percent of head candidates remapped
  int wait_pct;  // percent of remapped candidates that wait
  bit scramble;  // host write lines arrive with their job and src_* fields at random
  bit force_wait[CANDS];  // directed waits
  bit force_ptr_wait[CANDS];  // heads on line PTR while the job asks
  bit check_ptr_room;  // every head on line PTR waits while the job could be granted
  bit job_on;
  int job_lat_min;
  int job_lat_max;

  // MODEL
  int held[NUM_PORTS][3];
  int max_held[NUM_PORTS][3];
  logic [$bits(hold_t)-1:0] holds[$];  // Icarus has no queues of structs
  int weight[NUM_PORTS];
  int weight_change_cycle;
  int window_rd[NUM_PORTS];
  int window_wr[NUM_PORTS];
  int total_rd[NUM_PORTS];
  int total_wr[NUM_PORTS];
  bit check_share;
  int share_windows;
  int cap_check[NUM_PORTS];
  int cap_windows;
  int stall_left;
  logic [NUM_PORTS-1:0] rd_taken;
  logic [NUM_PORTS-1:0] wr_taken;

  // JOB MODEL
  // The job issues lines in index order while it holds fewer than CONTEXTS,
  // and each line holds one RMW tag until its release.
  int held_job;
  int max_held_job;
  int job_inflight;
  line_idx_t job_ptr;
  bit job_taken;
  int window_job;
  int total_job;
  bit check_job_share;
  int job_floor;  // least job lines in a window, or -1

  // REMAP COUNTS
  int remapped[2];  // read, write
  int range_failed[2];
  int err_kept;
  int refunds;
  int waited;
  int ptr_passed;  // heads on line PTR admitted because the job could not be

  // SLIDING WINDOWS (index port, then the job)
  int slide_lines[REQS][WINDOW];  // lines admitted per cycle, by cycle modulo the window
  bit slide_busy[REQS][WINDOW];  // a line was waiting
  int slide_sum[REQS];
  int slide_busy_sum[REQS];
  int slide_cap[REQS];  // CAP seen at the input in this cycle
  int slide_from[REQS];  // first cycle under the current CAP
  bit slide_floor[REQS];  // the test keeps this requester free of weight and quota limits
  int slide_rate[REQS];  // most lines the requester can send alone in a window
  int slide_max[REQS];
  int slide_min[REQS];
  int slide_checks;
  int floor_checks;

  // DIRECTED WAITS
  // A head of port 0 is held in the middle of its port's run, and the grants
  // after the wait must finish that run before port 1's.
  int wait_side;  // 0 none, 1 read heads, 2 write heads
  int wait_run;
  int wait_arm;
  int wait_left;
  int wait_expect[$];
  int wait_checks;

  // RUN STATE
  string test_name;
  int seed;
  int cycle;
  int run_cycle;
  int checks;

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #CLK_HALF clk = !clk;
  end

  ime_regulator u_regulator (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_bank_stall   (bank_stall),
      .i_rd_valid     (rd_valid),
      .i_rd_line      (rd_line),
      .o_rd_grant     (rd_grant),
      .o_rd_adm_valid (rd_adm_valid),
      .o_rd_adm_port  (rd_adm_port),
      .o_rd_adm_line  (rd_adm_line),
      .i_wr_valid     (wr_valid),
      .i_wr_line      (wr_line),
      .i_wr_data      (wr_data),
      .i_wr_mask      (wr_mask),
      .o_wr_grant     (wr_grant),
      .o_wr_adm_valid (wr_adm_valid),
      .o_wr_adm_port  (wr_adm_port),
      .o_wr_adm_job   (wr_adm_job),
      .o_wr_adm_line  (wr_adm_line),
      .o_wr_adm_data  (wr_adm_data),
      .o_wr_adm_mask  (wr_adm_mask),
      .i_job_valid    (job_valid),
      .i_job_line     (job_line),
      .i_job_share    (job_share),
      .o_job_grant    (job_grant),
      .i_remap        (remap),
      .i_remap_dst    (remap_dst),
      .i_remap_wait   (remap_wait),
      .i_remap_ptr_wait(remap_ptr_wait),
      .i_rekey_src    (rekey_src),
      .i_rekey_dst    (rekey_dst),
      .i_src_cipher   (src_cipher),
      .i_src_integrity(src_integrity),
      .i_dst_cipher   (dst_cipher),
      .i_dst_integrity(dst_integrity),
      .i_rd_rel       (rd_rel),
      .i_wr_rel_cnt   (wr_rel_cnt),
      .i_rmw_rel_cnt  (rmw_rel_cnt),
      .i_job_rel_cnt  (job_rel_cnt)
  );

  // CHECKING
  task automatic fail(input string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, reason);
  endtask

  task automatic expect_true(input bit condition, input string what);
    checks++;
    if (!condition) fail(what);
  endtask

  function automatic int pool_size(input pool_e pool);
    case (pool)
      POOL_RD: return RD_TAGS;
      POOL_WR: return WR_TAGS;
      default: return RMW_TAGS;
    endcase
  endfunction

  function automatic int cap_of(input int port);
    port_cfg_t port_cfg;
    if (port == JOB) return int'(job_share.cap);
    port_cfg = cfg[port];
    return int'(port_cfg.cap);
  endfunction

  function automatic int job_weight();
    return (job_share.weight == 0) ? 1 : int'(job_share.weight);
  endfunction

  function automatic int job_contexts();
    if (job_share.contexts == 0) return 1;
    if (job_share.contexts > RMW_TAGS) return RMW_TAGS;
    return int'(job_share.contexts);
  endfunction

  // RMW tags held by both ports and the job
  function automatic int pool_held(input pool_e pool);
    return held[0][pool] + held[1][pool] + ((pool == POOL_RMW) ? held_job : 0);
  endfunction

  function automatic int effective_weight(input int port);
    port_cfg_t port_cfg;
    port_cfg = cfg[port];
    return (port_cfg.weight == 0) ? 1 : int'(port_cfg.weight);
  endfunction

  function automatic pool_e write_pool(input wr_line_t line);
    if (line.err != ERR_NONE || line.noop) return POOL_NONE;
    if (line.rmw) return POOL_RMW;
    return POOL_WR;
  endfunction

  // INTAKE MODEL
  function automatic rd_line_t new_rd_line();
    rd_line_t line;
    line.line = {$urandom, $urandom};
    line.kid = kid_t'($urandom);
    line.cipher = cipher_e'($urandom_range(2));
    line.integrity = 1'($urandom);
    line.epoch = 1'($urandom);
    line.err = ERR_NONE;
    if ($urandom_range(99) < err_pct) line.err = ERR_KID_INVALID;
    return line;
  endfunction

  function automatic wr_line_t new_wr_line();
    wr_line_t line;
    line.line = {$urandom, $urandom};
    line.kid = kid_t'($urandom);
    line.cipher = cipher_e'($urandom_range(2));
    line.integrity = 1'($urandom);
    line.epoch = 1'($urandom);
    line.err = ERR_NONE;
    if ($urandom_range(99) < err_pct) line.err = ERR_KID_RANGE;
    line.counted = 1'($urandom);
    line.rmw = ($urandom_range(99) < rmw_pct);
    line.noop = !line.rmw && ($urandom_range(99) < noop_pct);
    line.bslot = bslot_t'($urandom);
    line.job = 1'b0;
    line.src_kid = line.kid;
    line.src_cipher = line.cipher;
    line.src_integrity = line.integrity;
    line.src_epoch = line.epoch;
    if (scramble) begin
      line.job = 1'($urandom);
      line.src_kid = kid_t'($urandom);
      line.src_cipher = cipher_e'($urandom_range(2));
      line.src_integrity = 1'($urandom);
      line.src_epoch = 1'($urandom);
    end
    return line;
  endfunction

  // The next line of the job's walk, DST on the write side and SRC on the fetch side
  function automatic wr_line_t new_job_line();
    wr_line_t line;
    line.line = job_ptr;
    line.kid = rekey_dst;
    line.cipher = dst_cipher;
    line.integrity = dst_integrity;
    line.epoch = 1'($urandom);
    line.err = ERR_NONE;
    line.counted = 1'b1;
    line.rmw = 1'($urandom);
    line.noop = 1'b0;
    line.bslot = bslot_t'($urandom);
    line.job = 1'($urandom);
    line.src_kid = rekey_src;
    line.src_cipher = src_cipher;
    line.src_integrity = src_integrity;
    line.src_epoch = 1'($urandom);
    return line;
  endfunction

  // REMAP MODEL
  // A remapped head that carries no error is served with SRC or DST and
  // fails KID_RANGE when its port's ALLOW range does not hold that key ID.
  function automatic bit allowed(input int port, input kid_t kid);
    port_cfg_t port_cfg;
    port_cfg = cfg[port];
    return (kid >= port_cfg.kid_lo) && (kid <= port_cfg.kid_hi);
  endfunction

  // Key of a head candidate as served: SRC or DST with their flags where the
  // head is remapped and carries no error, else the key of its handshake.
  // The epoch is never part of it, because a head stays in the epoch its
  // intake counted it in.
  typedef struct packed {
    kid_t       kid;
    cipher_e    cipher;
    logic       integrity;
    err_cause_e err;
  } served_t;

  function automatic served_t expected_key(input int cand);
    served_t key;
    int port;
    port = cand % NUM_PORTS;
    if (cand < NUM_PORTS) begin
      key = '{rd_line[port].kid, rd_line[port].cipher, rd_line[port].integrity, rd_line[port].err};
    end else begin
      key = '{wr_line[port].kid, wr_line[port].cipher, wr_line[port].integrity, wr_line[port].err};
    end
    if (remap[cand] && key.err == ERR_NONE) begin
      if (remap_dst[cand]) key = '{rekey_dst, dst_cipher, dst_integrity, ERR_NONE};
      else key = '{rekey_src, src_cipher, src_integrity, ERR_NONE};
      if (!allowed(port, key.kid)) key.err = ERR_KID_RANGE;
    end
    return key;
  endfunction

  function automatic rd_line_t expected_rd(input int port);
    rd_line_t line;
    line = rd_line[port];
    {line.kid, line.cipher, line.integrity, line.err} = expected_key(port);
    return line;
  endfunction

  // A host line fetches and writes under its served key, in the epoch of its handshake
  function automatic wr_line_t expected_wr(input int port);
    wr_line_t line;
    line = wr_line[port];
    {line.kid, line.cipher, line.integrity, line.err} = expected_key(NUM_PORTS + port);
    line.job = 1'b0;
    line.src_kid = line.kid;
    line.src_cipher = line.cipher;
    line.src_integrity = line.integrity;
    line.src_epoch = line.epoch;
    return line;
  endfunction

  function automatic wr_line_t expected_job();
    wr_line_t line;
    line = job_line;
    line.job = 1'b1;
    return line;
  endfunction

  // PER-CYCLE DRIVE AND CHECKS
  // Inputs are set at the falling edge and the combinational grants are read
  // just after, so both belong to the cycle that ends at the next rising edge.
  task automatic cycle_step();
    int w0;
    int w1;
    int sum;
    int released[NUM_PORTS][3];
    int released_job;
    bit weights_settled;

    // New heads: a taken head is replaced and an empty one may fill
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rd_taken[p] || !rd_valid[p]) begin
        rd_valid[p] = ($urandom_range(99) < rd_load[p]);
        rd_line[p]  = new_rd_line();
      end
      if (wr_taken[p] || !wr_valid[p]) begin
        wr_valid[p] = ($urandom_range(99) < wr_load[p]);
        wr_line[p]  = new_wr_line();
        wr_data[p]  = {16{$urandom}};
        wr_mask[p]  = {$urandom, $urandom};
      end
    end

    // Job line: the walk steps at a grant, and the job asks while it holds fewer than CONTEXTS
    if (job_taken) begin
      job_ptr  = job_ptr + 1'b1;
      job_line = new_job_line();
    end
    job_valid = job_on && (job_inflight < job_contexts());

    // Remap flags of the four heads, a wait only for a remapped head
    remap = '0;
    remap_dst = '0;
    remap_wait = '0;
    if (remap_pct > 0) begin
      for (int c = 0; c < CANDS; c++) begin
        remap[c] = ($urandom_range(99) < remap_pct);
        remap_dst[c] = 1'($urandom);
        remap_wait[c] = remap[c] && ($urandom_range(99) < wait_pct);
      end
    end
    for (int c = 0; c < CANDS; c++) begin
      if (force_wait[c]) begin
        remap[c] = 1'b1;
        remap_wait[c] = 1'b1;
      end
    end

    // The re-key unit reports a head on line PTR only while the job asks
    remap_ptr_wait = '0;
    for (int c = 0; c < CANDS; c++) begin
      if (force_ptr_wait[c] && job_valid) begin
        remap[c] = 1'b1;
        remap_dst[c] = 1'b0;
        remap_ptr_wait[c] = 1'b1;
      end
    end

    // Key switch stalls are two cycles long
    if (stall_left > 0) begin
      bank_stall = 1'b1;
      stall_left--;
    end else begin
      bank_stall = 1'b0;
      if ($urandom_range(999) < stall_pct) begin
        bank_stall = 1'b1;
        stall_left = 1;
      end
    end

    // Releases: one read and up to two writes and two RMW tags per port per cycle,
    // and up to two RMW tags of the job
    rd_rel = '0;
    wr_rel_cnt = '0;
    rmw_rel_cnt = '0;
    job_rel_cnt = '0;
    released = '{'{0, 0, 0}, '{0, 0, 0}};
    released_job = 0;
    for (int i = 0; i < holds.size(); i++) begin
      hold_t hold;
      hold = holds[i];
      if (hold.due <= cycle) begin
        int p;
        bit taken;
        p = hold.port;
        taken = 1'b0;
        if (hold.pool == POOL_RD && !rd_rel[p]) begin
          rd_rel[p] = 1'b1;
          taken = 1'b1;
        end else if (hold.pool == POOL_WR && wr_rel_cnt[p] < 2) begin
          wr_rel_cnt[p]++;
          taken = 1'b1;
        end else if (hold.pool == POOL_RMW && rmw_rel_cnt[p] < 2) begin
          rmw_rel_cnt[p]++;
          taken = 1'b1;
        end else if (hold.pool == POOL_JOB && job_rel_cnt < 2) begin
          job_rel_cnt++;
          released_job++;
          taken = 1'b1;
        end
        if (taken) begin
          if (hold.pool != POOL_JOB) released[p][hold.pool]++;
          holds.delete(i);
          i--;
        end
      end
    end

    #1;
    w0 = effective_weight(0);
    w1 = effective_weight(1);
    sum = w0 + w1;
    weights_settled = (cycle > weight_change_cycle);

    // Grants of this cycle against the rules
    expect_true($onehot0(rd_grant) && $onehot0({job_grant, wr_grant}), "grant not one-hot");
    expect_true((rd_grant & ~rd_valid) == '0, "read grant without a line");
    expect_true((wr_grant & ~wr_valid) == '0, "write grant without a line");
    expect_true(!job_grant || job_valid, "job grant without a job line");
    if (bank_stall) begin
      expect_true(rd_grant == '0 && wr_grant == '0 && !job_grant, "grant during a bank stall");
    end
    expect_true(rd_adm_valid == (rd_grant != '0), "o_rd_adm_valid");
    expect_true(wr_adm_valid == (wr_grant != '0 || job_grant), "o_wr_adm_valid");
    expect_true(wr_adm_job == job_grant, "o_wr_adm_job");
    expect_true((rd_grant & remap_wait[NUM_PORTS-1:0]) == '0
                && (wr_grant & remap_wait[CANDS-1:NUM_PORTS]) == '0, "a waiting head was admitted");
    if (job_taken) begin
      expect_true(wr_grant == '0 && !job_grant, "write admitted in the slot after a job line");
    end

    // A head on line PTR is never admitted beside the job's line, and waits
    // for it only while the job has a token, a free RMW tag and its slot
    if (({wr_grant, rd_grant} & remap_ptr_wait) != '0) begin
      ptr_passed++;
      expect_true(!job_grant, "a head on line PTR was admitted beside the job's line");
      if (check_ptr_room) begin
        expect_true(!(job_valid && pool_held(POOL_RMW) < RMW_TAGS && cap_of(JOB) >= CAP_WINDOW
                      && !job_taken && !bank_stall),
                    "a head on line PTR was admitted while the job could be granted");
      end
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      int q;
      q = 1 - p;
      if (rd_grant[p]) begin
        int reserve;
        rd_line_t want;
        want = expected_rd(p);
        reserve = (held[q][POOL_RD] < RD_RESERVE) ? RD_RESERVE - held[q][POOL_RD] : 0;
        expect_true(rd_adm_port == 1'(p) && rd_adm_line == want, "read admission mux");
        expect_true(held[0][POOL_RD] + held[1][POOL_RD] + reserve < RD_TAGS, $sformatf(
                    "read grant to port %0d eats the reserve or an empty pool", p));
        if (weights_settled) begin
          expect_true(held[p][POOL_RD] * sum < RD_TAGS * weight[p], $sformatf(
                      "read grant to port %0d over its quota (%0d held)", p, held[p][POOL_RD]));
        end
        if (remap[p] && rd_line[p].err != ERR_NONE) err_kept++;
        if (rd_line[p].kid != want.kid || rd_line[p].cipher != want.cipher) remapped[0]++;
        if (want.err == ERR_KID_RANGE && rd_line[p].err == ERR_NONE) range_failed[0]++;
      end
      if (wr_grant[p]) begin
        pool_e pool;
        wr_line_t want;
        want = expected_wr(p);
        pool = write_pool(want);
        expect_true(
            wr_adm_port == 1'(p) && wr_adm_line == want && wr_adm_data == wr_data[p]
                    && wr_adm_mask == wr_mask[p],
            "write admission mux");
        if (pool != POOL_NONE) begin
          expect_true(pool_held(pool) < pool_size(pool), $sformatf(
                      "write grant to port %0d with pool %0d empty", p, pool));
          if (wr_valid[q] && weights_settled) begin
            expect_true(held[p][pool] * sum < pool_size(pool) * weight[p], $sformatf(
                        "write grant to port %0d over quota in pool %0d", p, pool));
          end
        end
        if (remap[NUM_PORTS+p] && wr_line[p].err != ERR_NONE) err_kept++;
        if (wr_line[p].kid != want.kid || wr_line[p].cipher != want.cipher) remapped[1]++;
        if (want.err == ERR_KID_RANGE && wr_line[p].err == ERR_NONE) begin
          range_failed[1]++;
          if (write_pool(wr_line[p]) != POOL_NONE) refunds++;
        end
      end
      if (remap_wait[p] && rd_valid[p]) waited++;
      if (remap_wait[NUM_PORTS+p] && wr_valid[p]) waited++;
    end
    if (job_grant) begin
      expect_true(wr_adm_port == 1'b0 && wr_adm_line == expected_job() && wr_adm_mask == '0,
                  "job admission mux");
      expect_true(pool_held(POOL_RMW) < RMW_TAGS, "job grant with the RMW pool empty");
    end

    // Take the granted lines and hold their tags
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rd_grant[p]) begin
        hold_t hold;
        hold.port = p;
        hold.pool = POOL_RD;
        hold.due  = cycle + $urandom_range(lat_min, lat_max);
        holds.push_back(hold);
        held[p][POOL_RD]++;
        window_rd[p]++;
        total_rd[p]++;
      end
      if (wr_grant[p]) begin
        pool_e pool;
        pool = write_pool(expected_wr(p));
        if (pool != POOL_NONE) begin
          hold_t hold;
          hold.port = p;
          hold.pool = pool;
          hold.due  = cycle + $urandom_range(lat_min, lat_max);
          holds.push_back(hold);
          held[p][pool]++;
        end
        window_wr[p]++;
        total_wr[p]++;
      end
      for (int k = 0; k < 3; k++) begin
        held[p][k] -= released[p][k];
        if (held[p][k] > max_held[p][k]) max_held[p][k] = held[p][k];
      end
    end
    if (job_grant) begin
      hold_t hold;
      hold.port = 0;
      hold.pool = POOL_JOB;
      hold.due  = cycle + $urandom_range(job_lat_min, job_lat_max);
      holds.push_back(hold);
      held_job++;
      job_inflight++;
      window_job++;
      total_job++;
    end
    held_job -= released_job;
    job_inflight -= released_job;
    if (held_job > max_held_job) max_held_job = held_job;
    rd_taken  = rd_grant;
    wr_taken  = wr_grant;
    job_taken = job_grant;
    slide_step();
    if (wait_side != 0) wait_step();

    // Windows
    run_cycle++;
    if (run_cycle % WINDOW == 0) check_window();
  endtask

  // A CAP seen first in cycle c was written in cycle c - 1, so it binds
  // every window that starts in cycle c + 1 or later.
  task automatic slide_step();
    int slot;
    slot = cycle % WINDOW;
    for (int r = 0; r < REQS; r++) begin
      int lines;
      int cap;
      bit busy;
      cap = cap_of(r);
      if (cap != slide_cap[r]) begin
        slide_cap[r]  = cap;
        slide_from[r] = cycle + 1;
        slide_max[r]  = 0;
        slide_min[r]  = WINDOW * 2;
      end
      if (r == JOB) begin
        lines = int'(job_grant);
        busy  = job_valid;
      end else begin
        lines = int'(rd_grant[r]) + int'(wr_grant[r]);
        busy  = rd_valid[r] || wr_valid[r];
      end
      slide_sum[r] += lines - slide_lines[r][slot];
      slide_busy_sum[r] += int'(busy) - int'(slide_busy[r][slot]);
      slide_lines[r][slot] = lines;
      slide_busy[r][slot] = busy;
      if (cycle - WINDOW + 1 >= slide_from[r] && slide_cap[r] < CAP_WINDOW) begin
        slide_checks++;
        if (slide_sum[r] > slide_max[r]) slide_max[r] = slide_sum[r];
        expect_true(slide_sum[r] <= slide_cap[r], $sformatf(
                    "%s %0d admitted %0d lines in the window ending here, CAP %0d",
                    (r == JOB) ? "job" : "port", r, slide_sum[r], slide_cap[r]));
      end
      if (cycle - WINDOW + 1 >= slide_from[r] && slide_floor[r] && slide_busy_sum[r] == WINDOW) begin
        int floor;
        floor = (slide_cap[r] < slide_rate[r]) ? slide_cap[r] : slide_rate[r];
        floor_checks++;
        if (slide_sum[r] < slide_min[r]) slide_min[r] = slide_sum[r];
        expect_true(slide_sum[r] >= floor - CAP_SLACK, $sformatf(
                    "saturated %s %0d admitted only %0d lines in the window ending here, CAP %0d",
                    (r == JOB) ? "job" : "port", r, slide_sum[r], slide_cap[r]));
      end
    end
  endtask

  // DIRECTED WAIT STEP
  // The first cycle of the wait loses its slot, the held cycles and the one
  // after the wait go to port 1 without charge, and then port 0 finishes its
  // credit before port 1 has its own.
  task automatic wait_step();
    int granted;
    int cand;
    int w0;
    int w1;
    logic [NUM_PORTS-1:0] grant;
    grant = (wait_side == 1) ? rd_grant : wr_grant;
    cand = (wait_side == 1) ? 0 : NUM_PORTS;
    w0 = effective_weight(0);
    w1 = effective_weight(1);
    granted = grant[1] ? 1 : grant[0] ? 0 : -1;
    if (wait_expect.size() > 0) begin
      int want;
      want = wait_expect.pop_front();
      wait_checks++;
      expect_true(granted == want, $sformatf(
                  "around a wait of port 0 the slot went to %0d, want %0d (-1 for none)", granted,
                  want));
      if (wait_left > 0) begin
        wait_left--;
        if (wait_left == 0) force_wait[cand] = 1'b0;
      end
      if (wait_expect.size() == 0) begin
        wait_run = 0;
        wait_arm = $urandom_range(1, w0 - 1);
      end
    end else begin
      // Runs are counted from the first grant of port 1 on
      if (granted == 1) wait_run = 0;
      else if (granted == 0 && wait_run >= 0) wait_run++;
      if (granted == 0 && wait_run == wait_arm) begin
        force_wait[cand] = 1'b1;
        wait_left = $urandom_range(1, 6);
        wait_expect.push_back(-1);
        for (int i = 0; i < wait_left; i++) wait_expect.push_back(1);
        for (int i = wait_run; i < w0; i++) wait_expect.push_back(0);
        for (int i = 0; i < w1; i++) wait_expect.push_back(1);
      end
    end
  endtask

  task automatic check_window();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (check_share) begin
        real share;
        real want_rd;
        real want_wr;
        share   = real'(weight[p]) / real'(weight[0] + weight[1]);
        want_rd = share * real'(window_rd[0] + window_rd[1]);
        want_wr = share * real'(window_wr[0] + window_wr[1]);
        $display("window %0d port %0d: reads %0d (share %0.1f), writes %0d (share %0.1f)",
                 run_cycle / WINDOW, p, window_rd[p], want_rd, window_wr[p], want_wr);
        expect_true(real'(window_rd[p]) >= 0.95 * want_rd && real'(window_rd[p]) <= 1.05 * want_rd,
                    $sformatf("port %0d read share %0d, want %0.1f", p, window_rd[p], want_rd));
        expect_true(real'(window_wr[p]) >= 0.95 * want_wr && real'(window_wr[p]) <= 1.05 * want_wr,
                    $sformatf("port %0d write share %0d, want %0.1f", p, window_wr[p], want_wr));
      end
      if (cap_check[p] >= 0) begin
        int lines;
        lines = window_rd[p] + window_wr[p];
        $display("window %0d port %0d: %0d lines under a cap of %0d", run_cycle / WINDOW, p, lines,
                 cap_check[p]);
        expect_true(lines <= cap_check[p] + TOKEN_BURST + 1, $sformatf(
                    "port %0d sent %0d lines over a cap of %0d", p, lines, cap_check[p]));
        if (run_cycle > WINDOW) begin
          expect_true(lines >= cap_check[p] - TOKEN_BURST - 1, $sformatf(
                      "port %0d sent only %0d lines under a cap of %0d", p, lines, cap_check[p]));
        end
      end
    end

    // With every requester saturated, a round gives w0 and w1 slots to the
    // ports and the job's weight in units, two slots to a job line
    if (check_job_share) begin
      real round_units;
      real want_job;
      real want_wr;
      round_units = real'(weight[0] + weight[1] + job_weight());
      want_job = real'(WINDOW) * real'(job_weight()) / (2.0 * round_units);
      want_wr = real'(WINDOW) * real'(weight[0] + weight[1]) / round_units;
      $display("window %0d job: %0d lines (want %0.1f), port writes %0d (want %0.1f)",
               run_cycle / WINDOW, window_job, want_job, window_wr[0] + window_wr[1], want_wr);
      expect_true(real'(window_job) >= 0.95 * want_job && real'(window_job) <= 1.05 * want_job,
                  $sformatf("job share %0d, want %0.1f", window_job, want_job));
      expect_true(real'(window_wr[0] + window_wr[1]) >= 0.95 * want_wr
                  && real'(window_wr[0] + window_wr[1]) <= 1.05 * want_wr,
                  $sformatf("port write share %0d, want %0.1f", window_wr[0] + window_wr[1], want_wr));
    end
    if (job_floor >= 0) begin
      $display("window %0d job: %0d lines, at least %0d wanted", run_cycle / WINDOW, window_job,
               job_floor);
      expect_true(window_job >= job_floor, $sformatf(
                  "job admitted %0d lines in a window, want at least %0d", window_job, job_floor));
    end
    window_rd = '{0, 0};
    window_wr = '{0, 0};
    window_job = 0;
    if (check_share) share_windows++;
    cap_windows++;
  endtask

  always @(negedge clk) begin
    if (rst_n) cycle_step();
  end

  always @(posedge clk) cycle <= cycle + 1;

  // SETUP
  // Icarus writes no field of a struct picked by a variable index, so these copy the whole entry
  task automatic set_cap(input int port, input int cap);
    port_cfg_t port_cfg;
    port_cfg = cfg[port];
    port_cfg.cap = CAP_W'(cap);
    cfg[port] = port_cfg;
  endtask

  task automatic set_port_cfg(input int port, input kid_t kid_lo, input kid_t kid_hi,
                              input int cap);
    port_cfg_t port_cfg;
    port_cfg = cfg[port];
    port_cfg.kid_lo = kid_lo;
    port_cfg.kid_hi = kid_hi;
    port_cfg.cap = CAP_W'(cap);
    cfg[port] = port_cfg;
  endtask

  task automatic set_weights(input int w0, input int w1);
    cfg[0].weight = WEIGHT_W'(w0);
    cfg[1].weight = WEIGHT_W'(w1);
    weight[0] = effective_weight(0);
    weight[1] = effective_weight(1);
    weight_change_cycle = cycle;
  endtask

  task automatic defaults();
    for (int p = 0; p < NUM_PORTS; p++) begin
      set_port_cfg(p, '0, '1, CAP_WINDOW);
      rd_load[p] = 0;
      wr_load[p] = 0;
      window_rd[p] = 0;
      window_wr[p] = 0;
      total_rd[p] = 0;
      total_wr[p] = 0;
      cap_check[p] = -1;
      slide_floor[p] = 1'b0;
      for (int k = 0; k < 3; k++) begin
        held[p][k] = 0;
        max_held[p][k] = 0;
      end
    end
    set_weights(1, 1);
    err_pct = 0;
    noop_pct = 0;
    rmw_pct = 0;
    lat_min = 40;
    lat_max = 80;
    stall_pct = 0;
    stall_left = 0;
    check_share = 1'b0;
    share_windows = 0;
    cap_windows = 0;
    holds.delete();
    remap_pct = 0;
    wait_pct = 0;
    scramble = 1'b0;
    for (int c = 0; c < CANDS; c++) force_wait[c] = 1'b0;
    for (int c = 0; c < CANDS; c++) force_ptr_wait[c] = 1'b0;
    check_ptr_room = 1'b0;
    wait_side = 0;
    wait_expect.delete();
    job_on = 1'b0;
    job_lat_min = 20;
    job_lat_max = 30;
    job_share.weight = WEIGHT_W'(1);
    job_share.cap = CAP_W'(CAP_WINDOW);
    job_share.contexts = REKEY_CTX_W'(8);
    held_job = 0;
    max_held_job = 0;
    job_inflight = 0;
    window_job = 0;
    total_job = 0;
    check_job_share = 1'b0;
    job_floor = -1;
    slide_floor[JOB] = 1'b0;
    job_ptr = '0;
    job_line = '0;
    rekey_src = kid_t'(1);
    rekey_dst = kid_t'(2);
    src_cipher = CIPH_XTS128;
    dst_cipher = CIPH_XTS256;
    src_integrity = 1'b0;
    dst_integrity = 1'b0;
    for (int r = 0; r < REQS; r++) slide_rate[r] = 2 * WINDOW;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    // Cleared at the release, so that a step still running at the reset edge leaves no release
    repeat (3) @(negedge clk);
    bank_stall = 1'b0;
    rd_valid = '0;
    wr_valid = '0;
    rd_rel = '0;
    wr_rel_cnt = '0;
    rmw_rel_cnt = '0;
    rd_taken = '0;
    wr_taken = '0;
    job_valid = 1'b0;
    job_taken = 1'b0;
    job_rel_cnt = '0;
    remap = '0;
    remap_dst = '0;
    remap_wait = '0;
    remap_ptr_wait = '0;
    for (int r = 0; r < REQS; r++) begin
      for (int i = 0; i < WINDOW; i++) begin
        slide_lines[r][i] = 0;
        slide_busy[r][i]  = 1'b0;
      end
      slide_sum[r] = 0;
      slide_busy_sum[r] = 0;
      slide_cap[r] = -1;
      slide_from[r] = 0;
    end
    run_cycle = 0;
    rst_n = 1'b1;
  endtask

  task automatic run(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Both ports saturated on both channels
  // Long latencies make the tag quotas, not the round-robin, set the share
  task automatic test_share(input int w0, input int w1, input int latency);
    set_weights(w0, w1);
    rd_load = '{100, 100};
    wr_load = '{100, 100};
    lat_min = latency;
    lat_max = latency + 30;
    run(WINDOW);
    run_cycle   = 0;
    window_rd   = '{0, 0};
    window_wr   = '{0, 0};
    check_share = 1'b1;
    run(8 * WINDOW + 1);
    if (share_windows < 8) fail("share windows missing");
  endtask

  // One port alone fills its pools and runs at line rate
  task automatic test_single();
    set_weights(15, 1);
    rd_load = '{100, 0};
    wr_load = '{100, 0};
    lat_min = 60;
    lat_max = 100;
    run(20000);
    expect_true(
        total_rd[0] >= 19000 && total_wr[0] >= 19000, $sformatf(
        "single port reached %0d reads, %0d writes in 20000 cycles", total_rd[0], total_wr[0]));
  endtask

  // A token cap holds in every window and the rate follows the cap
  task automatic test_cap();
    int caps[NUM_PORTS];
    caps[0] = $urandom_range(200, 3800);
    caps[1] = $urandom_range(200, 3800);
    for (int p = 0; p < NUM_PORTS; p++) set_cap(p, caps[p]);
    set_weights(1, 1);
    rd_load = '{100, 100};
    wr_load = '{100, 60};
    lat_min = 20;
    lat_max = 30;
    run_cycle = 0;
    cap_check[0] = caps[0];
    cap_check[1] = caps[1];
    run(6 * WINDOW + 1);
    if (cap_windows < 6) fail("cap windows missing");
    cfg[1].cap = CAP_W'(0);
    cap_check  = '{-1, -1};
    run(100);
    total_rd[1] = 0;
    total_wr[1] = 0;
    run(2000);
    expect_true(total_rd[1] + total_wr[1] == 0, "a cap of zero let lines through");
  endtask

  // One port capped and the other free, in both orders
  task automatic test_cap_one();
    for (int capped = 0; capped < NUM_PORTS; capped++) begin
      int cap;
      defaults();
      cap = $urandom_range(200, 2000);
      set_cap(capped, cap);
      rd_load = '{100, 100};
      wr_load = '{100, 100};
      lat_min = 20;
      lat_max = 30;
      run_cycle = 0;
      cap_check[capped] = cap;
      run(6 * WINDOW + 1);
      if (cap_windows < 6) fail("cap windows missing");
      expect_true(total_wr[1-capped] > total_wr[capped], $sformatf(
                  "free port %0d wrote %0d lines, capped port %0d wrote %0d", 1 - capped,
                  total_wr[1-capped], capped, total_wr[capped]));
      do_reset();
    end
  endtask

  // Sliding windows over a list of caps, each set in mid-traffic
  // The floor is checked only for a saturated capped port with short tag
  // latencies, and with the other port idle or at most a third of its weight.
  task automatic test_cap_window();
    int caps[$];
    caps = '{0, 1, 8, 15, 16, 17, 3500, 4095, 4096};
    repeat (4) caps.push_back($urandom_range(0, 4096));
    // Icarus has no shuffle(), so the gate-level run takes the caps in list order
`ifndef IME_GLS
    caps.shuffle();
`endif
    lat_min = 20;
    lat_max = 30;
    foreach (caps[i]) begin
      int p;
      int q;
      int mode;
      p = $urandom_range(1);
      q = 1 - p;
      mode = $urandom_range(3);

      // Some phases start from an idle port with a full bucket
      if (mode == 3) begin
        rd_load[p] = 0;
        wr_load[p] = 0;
        run($urandom_range(50, 400));
      end

      set_cap(p, caps[i]);
      set_cap(q, $urandom_range(0, 4096));
      rd_load[p] = 100;
      wr_load[p] = 100;
      case (mode)
        0, 3: begin
          int heavy;
          heavy = $urandom_range(1, 15);
          if (p == 0) set_weights(heavy, $urandom_range(1, heavy));
          else set_weights($urandom_range(1, heavy), heavy);
          rd_load[q] = 0;
          wr_load[q] = 0;
        end
        1: begin
          int light;
          light = $urandom_range(1, 5);
          if (p == 0) set_weights(3 * light, light);
          else set_weights(light, 3 * light);
          rd_load[q] = 100;
          wr_load[q] = 100;
        end
        default: begin
          set_weights($urandom_range(1, 15), $urandom_range(1, 15));
          rd_load[q] = $urandom_range(0, 100);
          wr_load[q] = $urandom_range(0, 100);
        end
      endcase
      slide_floor[p] = (mode != 2);
      slide_floor[q] = 1'b0;
      $display("phase %0d: port %0d CAP %0d, port %0d CAP %0d, weights %0d:%0d, mode %0d", i, p,
               caps[i], q, cap_of(q), weight[0], weight[1], mode);
      run(3 * WINDOW);
      $display("phase %0d: port %0d windows held %0d to %0d lines", i, p, slide_min[p],
               slide_max[p]);
      if (caps[i] < CAP_WINDOW) begin
        expect_true(slide_max[p] <= caps[i], "window maximum");
      end
    end
    expect_true(slide_checks > 20 * WINDOW, $sformatf("only %0d window checks", slide_checks));
    expect_true(floor_checks > WINDOW, $sformatf("only %0d floor checks", floor_checks));
  endtask

  // With tags held for a long time the read quota and the write quotas bind
  task automatic test_quota();
    for (int round = 0; round < 6; round++) begin
      int w0;
      int w1;
      int sum;
      int want;
      w0 = $urandom_range(1, 15);
      w1 = $urandom_range(1, 15);
      defaults();
      set_weights(w0, w1);
      sum = w0 + w1;
      lat_min = 3000;
      lat_max = 3000;

      // Read quota with the other port idle, then both
      rd_load = '{100, 0};
      run(400);
      want = (RD_TAGS * w0 + sum - 1) / sum;
      expect_true(held[0][POOL_RD] == want, $sformatf(
                  "port 0 holds %0d read tags alone, weights %0d:%0d, want %0d",
                  held[0][POOL_RD],
                  w0,
                  w1,
                  want
                  ));
      rd_load = '{100, 100};
      run(400);
      want = (RD_TAGS * w1 + sum - 1) / sum;
      if (want > RD_TAGS - held[0][POOL_RD]) want = RD_TAGS - held[0][POOL_RD];
      expect_true(held[1][POOL_RD] == want, $sformatf(
                  "port 1 holds %0d read tags, want %0d", held[1][POOL_RD], want));

      // Write quota only while the other port waits
      wr_load = '{100, 0};
      run(400);
      expect_true(held[0][POOL_WR] == WR_TAGS, "port 0 alone did not fill the write pool");
      wr_load = '{100, 100};
      run(400);
      expect_true(held[1][POOL_WR] == 0, "port 1 took a write tag from a full pool");
      run(3000);
      want = (WR_TAGS * w1 + sum - 1) / sum;
      expect_true(
          held[1][POOL_WR] >= want - 1, $sformatf(
          "port 1 holds %0d write tags after the refill, want about %0d", held[1][POOL_WR], want));
      do_reset();
    end
  endtask

  // Mixed lines: errored reads take tags, errored and empty writes take none, RMW uses its own pool
  task automatic test_mixed();
    set_weights($urandom_range(0, 15), $urandom_range(0, 15));
    err_pct   = 10;
    noop_pct  = 10;
    rmw_pct   = 20;
    lat_min   = 20;
    lat_max   = 400;
    stall_pct = 5;
    for (int phase = 0; phase < 8; phase++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        rd_load[p] = $urandom_range(0, 100);
        wr_load[p] = $urandom_range(0, 100);
        set_cap(p, ($urandom_range(3) == 0) ? $urandom_range(100, 4095) : 4096);
      end
      if (phase == 4) set_weights($urandom_range(1, 15), $urandom_range(1, 15));
      run(3000);
    end
    expect_true(max_held[0][POOL_RMW] + max_held[1][POOL_RMW] > 0, "no RMW tag was taken");
  endtask

  // JOB SETUP
  task automatic set_job(input int job_weight_value, input int cap, input int contexts);
    job_share.weight = WEIGHT_W'(job_weight_value);
    job_share.cap = CAP_W'(cap);
    job_share.contexts = REKEY_CTX_W'(contexts);
  endtask

  // New SRC and DST, two different key IDs, with their flags
  task automatic new_keys();
    rekey_src = kid_t'($urandom);
    rekey_dst = kid_t'($urandom);
    if ($urandom_range(3) == 0) rekey_src = '0;
    else if ($urandom_range(3) == 0) rekey_dst = '0;
    if (rekey_dst == rekey_src) rekey_dst = rekey_src + 1'b1;
    src_cipher = cipher_e'($urandom_range(1, 2));
    dst_cipher = cipher_e'($urandom_range(1, 2));
    if (rekey_src == '0) src_cipher = CIPH_BYPASS;
    if (rekey_dst == '0) dst_cipher = CIPH_BYPASS;
    src_integrity = (rekey_src != '0) && 1'($urandom);
    dst_integrity = (rekey_dst != '0) && 1'($urandom);
  endtask

  task automatic start_job();
    job_ptr  = {$urandom, $urandom};
    job_line = new_job_line();
    job_on   = 1'b1;
  endtask

  // ALLOW ranges that hold SRC only, DST only, both, neither or a random range
  task automatic new_allow(input int port);
    kid_t lo;
    kid_t hi;
    case ($urandom_range(4))
      0: begin
        lo = rekey_src;
        hi = rekey_src;
      end
      1: begin
        lo = rekey_dst;
        hi = rekey_dst;
      end
      2: begin
        lo = '0;
        hi = '1;
      end
      3: begin
        lo = '0;
        hi = '0;
      end
      default: begin
        lo = kid_t'($urandom);
        hi = kid_t'($urandom);
        if (hi < lo) begin
          kid_t swap;
          swap = lo;
          lo = hi;
          hi = swap;
        end
      end
    endcase
    set_port_cfg(port, lo, hi, cap_of(port));
  endtask

  task automatic open_windows();
    run_cycle = 0;
    window_rd = '{0, 0};
    window_wr = '{0, 0};
    window_job = 0;
    share_windows = 0;
  endtask

  // Both ports saturated against the job
  // A job fast enough never to run out of contexts takes its weight in
  // units of the write slots. A job on the loop of a real RMW is held back
  // by its contexts, and the ports then keep their share of each other.
  task automatic test_job_share(input int w0, input int w1);
    int weights[2];
    int loop;
    set_weights(w0, w1);
    rd_load = '{100, 100};
    wr_load = '{100, 100};
    lat_min = 40;
    lat_max = 70;
    new_keys();
    weights[0] = 1;
    weights[1] = $urandom_range(2, 15);
    foreach (weights[i]) begin
      set_job(weights[i], CAP_WINDOW, 16);
      job_lat_min = 20;
      job_lat_max = 24;
      if (!job_on) start_job();
      run(WINDOW);
      open_windows();
      check_share = 1'b1;
      check_job_share = 1'b1;
      run(4 * WINDOW + 1);
      check_share = 1'b0;
      check_job_share = 1'b0;
      if (share_windows < 4) fail("share windows missing");
      $display("job weight %0d: %0d job lines so far", job_weight(), total_job);
    end

    set_job(1, CAP_WINDOW, 8);
    job_lat_min = 190;
    job_lat_max = 215;
    run(WINDOW);
    open_windows();
    check_share = 1'b1;
    loop = job_lat_max + 1 + 2 * (w0 + w1 + 2);
    job_floor = 3 * job_contexts() * (WINDOW / loop) / 4;
    run(4 * WINDOW + 1);
    if (share_windows < 4) fail("share windows missing");
  endtask

  // The job's CAP over sliding windows, with the ports idle and then busy
  // With 16 contexts on a 21-cycle loop the job alone is admitted in every
  // second cycle, which is its rate alone.
  task automatic test_job_cap();
    int caps[$];
    caps = '{64, 300, 4096, 64, 300, 0, 300};
    lat_min = 20;
    lat_max = 30;
    job_lat_min = 20;
    job_lat_max = 20;
    new_keys();
    set_job(1, caps[0], 16);
    start_job();
    slide_floor[JOB] = 1'b1;
    slide_rate[JOB]  = WINDOW / 2;
    foreach (caps[i]) begin
      set_job(1, caps[i], 16);
      $display("job phase %0d: CAP %0d, ports idle", i, caps[i]);
      run(3 * WINDOW);
      $display("job phase %0d: windows held %0d to %0d lines", i, slide_min[JOB], slide_max[JOB]);
      if (caps[i] < CAP_WINDOW) expect_true(slide_max[JOB] <= caps[i], "job window maximum");
      if (caps[i] == 0) expect_true(slide_max[JOB] == 0, "a job CAP of zero let lines through");
    end

    // Busy ports, CAP changed in mid-traffic, ceiling only
    slide_floor[JOB] = 1'b0;
    rd_load = '{100, 100};
    wr_load = '{100, 100};
    for (int i = 0; i < 4; i++) begin
      int cap;
      cap = (i == 0) ? 4096 : $urandom_range(40, 1500);
      set_job($urandom_range(1, 15), cap, 16);
      set_weights($urandom_range(1, 15), $urandom_range(1, 15));
      $display("job phase busy %0d: CAP %0d, job weight %0d", i, cap, job_weight());
      run(2 * WINDOW);
      $display("job phase busy %0d: windows held up to %0d lines", i, slide_max[JOB]);
    end
    expect_true(slide_checks > 10 * WINDOW, $sformatf("only %0d window checks", slide_checks));
    expect_true(floor_checks > 4 * WINDOW, $sformatf("only %0d floor checks", floor_checks));
  endtask

  // Remapped heads on both sides, with random ALLOW ranges, errors, waits and the job
  task automatic test_job_remap();
    scramble  = 1'b1;
    remap_pct = 50;
    wait_pct  = 20;
    err_pct   = 10;
    noop_pct  = 10;
    rmw_pct   = 25;
    stall_pct = 5;
    lat_min   = 20;
    lat_max   = 200;
    job_lat_min = 60;
    job_lat_max = 250;
    new_keys();
    start_job();
    for (int phase = 0; phase < 8; phase++) begin
      new_keys();
      for (int p = 0; p < NUM_PORTS; p++) begin
        new_allow(p);
        rd_load[p] = $urandom_range(30, 100);
        wr_load[p] = $urandom_range(30, 100);
      end
      set_weights($urandom_range(1, 15), $urandom_range(1, 15));
      set_job($urandom_range(0, 15), ($urandom_range(1) == 0) ? 4096 : $urandom_range(100, 3000),
              $urandom_range(0, 20));
      job_on = ($urandom_range(3) != 0);
      $display("remap phase %0d: SRC %0d DST %0d, ALLOW [%0d, %0d] and [%0d, %0d], job %0d",
               phase, rekey_src, rekey_dst, cfg[0].kid_lo, cfg[0].kid_hi, cfg[1].kid_lo,
               cfg[1].kid_hi, job_on);
      run(3000);
    end
    $display("remapped %0d reads and %0d writes, KID_RANGE %0d and %0d, %0d errors kept, %0d tags given back, %0d waits",
             remapped[0], remapped[1], range_failed[0], range_failed[1], err_kept, refunds, waited);
    expect_true(remapped[0] > 100 && remapped[1] > 100, "too few remapped heads");
    expect_true(range_failed[0] > 20 && range_failed[1] > 20, "too few KID_RANGE failures");
    expect_true(refunds > 10 && err_kept > 10 && waited > 100, "too few refunds, kept errors or waits");
    expect_true(total_job > 100, "the job made no progress");

    // Every tag comes back: with the traffic drained, one port alone fills
    // the write pool and then the RMW pool to the last tag
    remap_pct = 0;
    wait_pct = 0;
    job_on = 1'b0;
    rd_load = '{0, 0};
    wr_load = '{0, 0};
    run(lat_max + job_lat_max + 10);
    expect_true(holds.size() == 0 && held_job == 0, "tags still held after the drain");
    err_pct = 0;
    noop_pct = 0;
    rmw_pct = 0;
    stall_pct = 0;
    lat_min = 3000;
    lat_max = 3000;
    set_cap(0, CAP_WINDOW);
    wr_load = '{100, 0};
    run(400);
    expect_true(held[0][POOL_WR] == WR_TAGS, $sformatf(
                "port 0 alone filled only %0d write tags after the remap traffic", held[0][POOL_WR]));
    wr_load = '{0, 0};
    lat_min = 20;
    lat_max = 20;
    run(3100);
    expect_true(holds.size() == 0, "write tags still held after the second drain");
    lat_min = 3000;
    lat_max = 3000;
    set_cap(1, CAP_WINDOW);
    rmw_pct = 100;
    wr_load = '{0, 100};
    run(400);
    expect_true(held[1][POOL_RMW] == RMW_TAGS, $sformatf(
                "port 1 alone filled only %0d RMW tags after the remap traffic", held[1][POOL_RMW]));
  endtask

  // A head that waits with its port's turn keeps the port's credit, on the
  // read and the write side. Then the job and port 1 share the slots while
  // port 0's write head waits for good.
  task automatic test_job_wait();
    int lines[REQS];
    int begin_lines[REQS];
    real want;
    for (int side = 1; side <= 2; side++) begin
      set_weights($urandom_range(2, 8), $urandom_range(1, 8));
      rd_load = '{0, 0};
      wr_load = '{0, 0};
      if (side == 1) rd_load = '{100, 100};
      else wr_load = '{100, 100};
      lat_min = 20;
      lat_max = 40;
      new_keys();
      run(200);
      wait_side = side;
      wait_run = -1;
      wait_left = 0;
      wait_arm = $urandom_range(1, weight[0] - 1);
      wait_checks = 0;
      run(8000);
      wait_side = 0;
      for (int c = 0; c < CANDS; c++) force_wait[c] = 1'b0;
      wait_expect.delete();
      expect_true(wait_checks > 1000, $sformatf("only %0d grants checked after waits", wait_checks));
      $display("side %0d weights %0d:%0d: %0d grants checked after waits", side, weight[0],
               weight[1], wait_checks);
      run(100);
    end

    set_weights($urandom_range(1, 15), $urandom_range(1, 15));
    rd_load = '{0, 0};
    wr_load = '{100, 100};
    set_job(1, CAP_WINDOW, 16);
    job_lat_min = 20;
    job_lat_max = 24;
    start_job();
    run(500);
    force_wait[NUM_PORTS] = 1'b1;
    run(50);
    begin_lines[0] = total_wr[0];
    begin_lines[1] = total_wr[1];
    begin_lines[JOB] = total_job;
    run(3000);
    lines[0] = total_wr[0] - begin_lines[0];
    lines[1] = total_wr[1] - begin_lines[1];
    lines[JOB] = total_job - begin_lines[JOB];
    $display("port 0 waiting: port 0 %0d, port 1 %0d, job %0d lines in 3000 cycles", lines[0],
             lines[1], lines[2]);
    expect_true(lines[0] == 0, "a waiting head was admitted");
    expect_true(lines[1] >= 900 && lines[JOB] >= 900, "port 1 and the job did not share the free slots");
    force_wait[NUM_PORTS] = 1'b0;
    begin_lines[0] = total_wr[0];
    run(2000);
    want = 2000.0 * real'(weight[0]) / real'(weight[0] + weight[1] + job_weight());
    expect_true(real'(total_wr[0] - begin_lines[0]) >= 0.8 * want, $sformatf(
                "port 0 had %0d lines after its wait, want about %0.1f", total_wr[0] - begin_lines[0],
                want));
  endtask

  // Heads on line PTR against a job that cannot be granted there: with CAP
  // 0 and with the RMW pool full, every head goes ahead at once. Then, with
  // the job free to go, port 0's write head waits on line PTR until the
  // job's line is granted, which must come within one round of the pick.
  task automatic test_job_ptr_wait();
    int rd_before[NUM_PORTS];
    int wr_before[NUM_PORTS];
    int bound;
    int longest;
    int rounds;
    set_weights($urandom_range(1, 8), $urandom_range(1, 8));
    rd_load = '{100, 100};
    wr_load = '{100, 100};
    lat_min = 20;
    lat_max = 40;
    new_keys();
    set_job($urandom_range(1, 15), 0, 16);
    start_job();
    run(100);
    for (int c = 0; c < CANDS; c++) force_ptr_wait[c] = 1'b1;
    check_ptr_room = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      rd_before[p] = total_rd[p];
      wr_before[p] = total_wr[p];
    end
    run(3000);
    $display("CAP 0: reads %0d and %0d, writes %0d and %0d with every head on line PTR",
             total_rd[0] - rd_before[0], total_rd[1] - rd_before[1], total_wr[0] - wr_before[0],
             total_wr[1] - wr_before[1]);
    expect_true(total_job == 0, "a job line was admitted under CAP 0");
    for (int p = 0; p < NUM_PORTS; p++) begin
      int share;
      share = 3000 * weight[p] / (weight[0] + weight[1]);
      expect_true(total_rd[p] - rd_before[p] >= share * 9 / 10
                  && total_wr[p] - wr_before[p] >= share * 9 / 10,
                  $sformatf("port %0d heads on line PTR were held back by a job under CAP 0", p));
    end

    // Port 0 fills the RMW pool for a long time, then the job asks with no tag to take
    for (int c = 0; c < CANDS; c++) force_ptr_wait[c] = 1'b0;
    job_on = 1'b0;
    set_job($urandom_range(1, 15), CAP_WINDOW, 16);
    rmw_pct = 100;
    rd_load = '{0, 0};
    wr_load = '{100, 0};
    lat_min = 6000;
    lat_max = 6000;
    run(300);
    expect_true(pool_held(POOL_RMW) == RMW_TAGS, "port 0 did not fill the RMW pool");
    lat_min = 20;
    lat_max = 40;
    rd_load = '{100, 100};
    job_on = 1'b1;
    force_ptr_wait[0] = 1'b1;
    force_ptr_wait[1] = 1'b1;
    rd_before[0] = total_rd[0];
    rd_before[1] = total_rd[1];
    run(1000);
    $display("RMW pool full: reads %0d and %0d with both read heads on line PTR",
             total_rd[0] - rd_before[0], total_rd[1] - rd_before[1]);
    expect_true(total_job == 0, "a job line was admitted with the RMW pool full");
    for (int p = 0; p < NUM_PORTS; p++) begin
      expect_true(total_rd[p] - rd_before[p] >= 900 * weight[p] / (weight[0] + weight[1]),
                  $sformatf("port %0d read heads on line PTR were held back by a job with no RMW tag",
                            p));
    end

    // Drain, then the job is free to go
    force_ptr_wait[0] = 1'b0;
    force_ptr_wait[1] = 1'b0;
    job_on = 1'b0;
    rd_load = '{0, 0};
    wr_load = '{0, 0};
    run(6100);
    expect_true(holds.size() == 0, "tags still held after the drain");
    rmw_pct = 0;
    lat_min = 20;
    lat_max = 40;
    job_lat_min = 20;
    job_lat_max = 24;
    rd_load = '{100, 100};
    wr_load = '{100, 100};
    job_on = 1'b1;
    bound = 2 * (weight[0] + weight[1] + job_weight()) + job_lat_max + 8;
    longest = 0;
    rounds = 0;
    run(50);
    while (rounds < 200) begin
      int waited_cycles;
      int job_lines;
      force_ptr_wait[NUM_PORTS] = 1'b1;
      waited_cycles = 0;
      job_lines = total_job;
      while (total_job == job_lines && waited_cycles <= bound) begin
        run(1);
        waited_cycles++;
      end
      force_ptr_wait[NUM_PORTS] = 1'b0;
      if (waited_cycles > longest) longest = waited_cycles;
      expect_true(total_job > job_lines, $sformatf(
                  "port 0's write head waited %0d cycles on line PTR with no job line", waited_cycles));
      rounds++;
      run($urandom_range(1, 30));
    end
    $display("job free: %0d waits on line PTR, the longest %0d cycles (bound %0d), %0d passed",
             rounds, longest, bound, ptr_passed);
  endtask

  // Everything at once, with REKEY_SHARE and the port shares changed in mid-traffic
  task automatic test_job_mixed();
    scramble  = 1'b1;
    err_pct   = 10;
    noop_pct  = 10;
    rmw_pct   = 20;
    lat_min   = 20;
    lat_max   = 400;
    stall_pct = 5;
    job_lat_min = 30;
    job_lat_max = 300;
    set_weights($urandom_range(0, 15), $urandom_range(0, 15));
    new_keys();
    start_job();
    for (int phase = 0; phase < 10; phase++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        rd_load[p] = $urandom_range(0, 100);
        wr_load[p] = $urandom_range(0, 100);
        set_cap(p, ($urandom_range(3) == 0) ? $urandom_range(100, 4095) : 4096);
      end
      remap_pct = $urandom_range(0, 60);
      wait_pct = $urandom_range(0, 50);
      job_on = ($urandom_range(4) != 0);
      set_job($urandom_range(0, 15), ($urandom_range(2) == 0) ? $urandom_range(0, 4095) : 4096,
              $urandom_range(0, 31));
      if (phase % 3 == 2) set_weights($urandom_range(1, 15), $urandom_range(1, 15));
      if (phase % 4 == 1) new_keys();
      run(3000);
    end
    expect_true(max_held[0][POOL_RMW] + max_held[1][POOL_RMW] > 0 && max_held_job > 0,
                "no RMW tag was taken");
    expect_true(total_job > 200, "the job made no progress");
  endtask


  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "reg_share_3_1";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle  = 0;
    checks = 0;
    slide_checks = 0;
    floor_checks = 0;
    defaults();
    do_reset();
    // An if chain, because Icarus mis-compares strings in a case
    if (test_name == "reg_share_3_1") begin
      test_share(3, 1, 40);
    end else if (test_name == "reg_share_1_1") begin
      test_share(1, 1, 40);
    end else if (test_name == "reg_share_1_3") begin
      test_share(1, 3, 40);
    end else if (test_name == "reg_share_3_1_tags") begin
      test_share(3, 1, 160);
    end else if (test_name == "reg_share_1_1_tags") begin
      test_share(1, 1, 160);
    end else if (test_name == "reg_single") begin
      test_single();
    end else if (test_name == "reg_cap") begin
      test_cap();
    end else if (test_name == "reg_cap_one") begin
      test_cap_one();
    end else if (test_name == "reg_quota") begin
      test_quota();
    end else if (test_name == "reg_mixed") begin
      test_mixed();
    end else if (test_name == "reg_cap_window") begin
      test_cap_window();
    end else if (test_name == "reg_job_share_3_1") begin
      test_job_share(3, 1);
    end else if (test_name == "reg_job_share_1_1") begin
      test_job_share(1, 1);
    end else if (test_name == "reg_job_cap") begin
      test_job_cap();
    end else if (test_name == "reg_job_remap") begin
      test_job_remap();
    end else if (test_name == "reg_job_wait") begin
      test_job_wait();
    end else if (test_name == "reg_job_ptr_wait") begin
      test_job_ptr_wait();
    end else if (test_name == "reg_job_mixed") begin
      test_job_mixed();
    end else begin
      fail($sformatf("unknown test %s", test_name));
    end
    if (checks < 1000) fail($sformatf("only %0d checks", checks));
    $display("checks: %0d, sliding windows: %0d, floors: %0d", checks, slide_checks, floor_checks);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(2 * CLK_HALF * 1_000_000);
    fail("watchdog");
  end

endmodule
