// Unit testbench of the share regulator with modelled intakes and tag pools.
module tb_regulator;

  import ime_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int WINDOW = CAP_WINDOW;
  localparam int TOKEN_BURST = 16;  // lines a full bucket may send ahead of the cap
  localparam int CAP_SLACK = 16;  // lines a saturated port may fall short of its cap

  typedef enum int {
    POOL_RD,
    POOL_WR,
    POOL_RMW,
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
  logic [NUM_PORTS-1:0] rd_rel;
  logic [NUM_PORTS-1:0][1:0] wr_rel_cnt;
  logic [NUM_PORTS-1:0][1:0] rmw_rel_cnt;

  // TRAFFIC SETTINGS
  int rd_load[NUM_PORTS];  // percent of cycles with a line ready
  int wr_load[NUM_PORTS];
  int err_pct;
  int noop_pct;
  int rmw_pct;
  int lat_min;
  int lat_max;
  int stall_pct;  // per thousand cycles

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

  // SLIDING WINDOWS
  int slide_lines[NUM_PORTS][WINDOW];  // lines admitted per cycle, by cycle modulo the window
  bit slide_busy[NUM_PORTS][WINDOW];  // a line was waiting
  int slide_sum[NUM_PORTS];
  int slide_busy_sum[NUM_PORTS];
  int slide_cap[NUM_PORTS];  // CAP seen at the input in this cycle
  int slide_from[NUM_PORTS];  // first cycle under the current CAP
  bit slide_floor[NUM_PORTS];  // the test keeps this port free of weight and quota limits
  int slide_max[NUM_PORTS];
  int slide_min[NUM_PORTS];
  int slide_checks;
  int floor_checks;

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
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cfg         (cfg),
      .i_bank_stall  (bank_stall),
      .i_rd_valid    (rd_valid),
      .i_rd_line     (rd_line),
      .o_rd_grant    (rd_grant),
      .o_rd_adm_valid(rd_adm_valid),
      .o_rd_adm_port (rd_adm_port),
      .o_rd_adm_line (rd_adm_line),
      .i_wr_valid    (wr_valid),
      .i_wr_line     (wr_line),
      .i_wr_data     (wr_data),
      .i_wr_mask     (wr_mask),
      .o_wr_grant    (wr_grant),
      .o_wr_adm_valid(wr_adm_valid),
      .o_wr_adm_port (wr_adm_port),
      .o_wr_adm_line (wr_adm_line),
      .o_wr_adm_data (wr_adm_data),
      .o_wr_adm_mask (wr_adm_mask),
      .i_rd_rel      (rd_rel),
      .i_wr_rel_cnt  (wr_rel_cnt),
      .i_rmw_rel_cnt (rmw_rel_cnt)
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
    port_cfg = cfg[port];
    return int'(port_cfg.cap);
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

    // Releases: one read and up to two writes and two RMW tags per port per cycle
    rd_rel = '0;
    wr_rel_cnt = '0;
    rmw_rel_cnt = '0;
    released = '{'{0, 0, 0}, '{0, 0, 0}};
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
        end
        if (taken) begin
          released[p][hold.pool]++;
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
    expect_true($onehot0(rd_grant) && $onehot0(wr_grant), "grant not one-hot");
    expect_true((rd_grant & ~rd_valid) == '0, "read grant without a line");
    expect_true((wr_grant & ~wr_valid) == '0, "write grant without a line");
    if (bank_stall) expect_true(rd_grant == '0 && wr_grant == '0, "grant during a bank stall");
    expect_true(rd_adm_valid == (rd_grant != '0), "o_rd_adm_valid");
    expect_true(wr_adm_valid == (wr_grant != '0), "o_wr_adm_valid");

    for (int p = 0; p < NUM_PORTS; p++) begin
      int q;
      q = 1 - p;
      if (rd_grant[p]) begin
        int reserve;
        reserve = (held[q][POOL_RD] < RD_RESERVE) ? RD_RESERVE - held[q][POOL_RD] : 0;
        expect_true(rd_adm_port == 1'(p) && rd_adm_line == rd_line[p], "read admission mux");
        expect_true(held[0][POOL_RD] + held[1][POOL_RD] + reserve < RD_TAGS, $sformatf(
                    "read grant to port %0d eats the reserve or an empty pool", p));
        if (weights_settled) begin
          expect_true(held[p][POOL_RD] * sum < RD_TAGS * weight[p], $sformatf(
                      "read grant to port %0d over its quota (%0d held)", p, held[p][POOL_RD]));
        end
      end
      if (wr_grant[p]) begin
        pool_e pool;
        pool = write_pool(wr_line[p]);
        expect_true(
            wr_adm_port == 1'(p) && wr_adm_line == wr_line[p] && wr_adm_data == wr_data[p]
                    && wr_adm_mask == wr_mask[p],
            "write admission mux");
        if (pool != POOL_NONE) begin
          expect_true(held[0][pool] + held[1][pool] < pool_size(pool), $sformatf(
                      "write grant to port %0d with pool %0d empty", p, pool));
          if (wr_valid[q] && weights_settled) begin
            expect_true(held[p][pool] * sum < pool_size(pool) * weight[p], $sformatf(
                        "write grant to port %0d over quota in pool %0d", p, pool));
          end
        end
      end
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
        pool = write_pool(wr_line[p]);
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
    rd_taken = rd_grant;
    wr_taken = wr_grant;
    slide_step();

    // Windows
    run_cycle++;
    if (run_cycle % WINDOW == 0) check_window();
  endtask

  // A CAP seen first in cycle c was written in cycle c - 1, so it binds
  // every window that starts in cycle c + 1 or later.
  task automatic slide_step();
    int slot;
    slot = cycle % WINDOW;
    for (int p = 0; p < NUM_PORTS; p++) begin
      int lines;
      int cap;
      cap = cap_of(p);
      if (cap != slide_cap[p]) begin
        slide_cap[p]  = cap;
        slide_from[p] = cycle + 1;
        slide_max[p]  = 0;
        slide_min[p]  = WINDOW * 2;
      end
      lines = int'(rd_grant[p]) + int'(wr_grant[p]);
      slide_sum[p] += lines - slide_lines[p][slot];
      slide_busy_sum[p] += int'(rd_valid[p] || wr_valid[p]) - int'(slide_busy[p][slot]);
      slide_lines[p][slot] = lines;
      slide_busy[p][slot] = rd_valid[p] || wr_valid[p];
      if (cycle - WINDOW + 1 >= slide_from[p] && slide_cap[p] < CAP_WINDOW) begin
        slide_checks++;
        if (slide_sum[p] > slide_max[p]) slide_max[p] = slide_sum[p];
        expect_true(slide_sum[p] <= slide_cap[p], $sformatf(
                    "port %0d admitted %0d lines in the window ending here, CAP %0d", p,
                    slide_sum[p], slide_cap[p]));
      end
      if (cycle - WINDOW + 1 >= slide_from[p] && slide_floor[p] && slide_busy_sum[p] == WINDOW) begin
        floor_checks++;
        if (slide_sum[p] < slide_min[p]) slide_min[p] = slide_sum[p];
        expect_true(slide_sum[p] >= slide_cap[p] - CAP_SLACK, $sformatf(
                    "saturated port %0d admitted only %0d lines in the window ending here, CAP %0d",
                    p, slide_sum[p], slide_cap[p]));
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
    window_rd = '{0, 0};
    window_wr = '{0, 0};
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
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < WINDOW; i++) begin
        slide_lines[p][i] = 0;
        slide_busy[p][i]  = 1'b0;
      end
      slide_sum[p] = 0;
      slide_busy_sum[p] = 0;
      slide_cap[p] = -1;
      slide_from[p] = 0;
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
