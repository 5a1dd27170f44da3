// Unit testbench of the line MAC pipe against the C model's MAC.
module tb_mac;

  import ime_pkg::*;
  import ime_dpi_pkg::*;

  localparam int SIDE_W = 16;
  localparam int OPENSSL_LINES = 300;
  localparam int AES_REGS = NR_XTS128 - 1;
  localparam int CORE_STAGES = 3 + AES_REGS + 1;  // GHASH, AES rounds 1 to 9, output

  import "DPI-C" function int bench_gcm_known_answers();
  import "DPI-C" function int bench_gcm_openssl_line(
    input bit [127:0] key,
    input bit [ 95:0] iv,
    input bit [511:0] line
  );

  typedef struct {
    longint            due;
    bit                check;
    logic [MAC_W-1:0]  mac;
    logic [SIDE_W-1:0] side;
  } expect_t;

  typedef struct {
    line_data_t text;
    block_t     h;
    block_t     km;
    kid_t       kid;
    line_idx_t  line;
  } stimulus_t;

  // SETTINGS
  string                   test_name;
  int                      seed;
  int                      cycles;
  int                      rate_pct;
  int                      key_count;
  int                      reset_every;
  int                      check_pct;
  int                      toggle_every;  // A's gating enable flips about this often, 0 for never
  bit                      open_by_test;  // the twin is held open by its test enable
  bit                      directed;

  // SCOREBOARD
  expect_t                 expected         [ $];
  stimulus_t               directed_lines   [ $];
  block_t                  pool_h           [];
  block_t                  pool_km          [];
  longint                  now;
  int                      sent_count;
  int                      checked_count;
  int                      openssl_count;
  int                      reset_drop_count;
  int                      back_to_back;
  int                      unchecked_count;
  int                      toggle_count;
  logic                    last_valid;
  logic       [SIDE_W-1:0] sequence_number;

  // GATE MODEL
  int                      side_gate        [CORE_STAGES];
  int                      data_gate        [CORE_STAGES];
  longint                  edge_cycle;
  bit                      twin_armed;

  // DUT AND ITS TWIN WITH EVERY GATE OPEN
  logic                    clk;
  logic                    rst_n;
  logic                    cg_enable;
  logic                    cg_enable_r;
  logic                    gate_open;
  logic                    in_valid;
  logic                    in_check;
  line_data_t              in_line;
  block_t                  in_h;
  block_t                  in_km;
  block_t                  in_bind;
  logic       [SIDE_W-1:0] in_side;
  logic                    out_valid;
  logic       [ MAC_W-1:0] out_mac;
  logic       [SIDE_W-1:0] out_side;
  logic                    open_valid;
  logic       [ MAC_W-1:0] open_mac;
  logic       [SIDE_W-1:0] open_side;

  // Gating enable registered as the MAC units do
  always_ff @(posedge clk) begin
    if (!rst_n) cg_enable_r <= 1'b0;
    else cg_enable_r <= cg_enable;
  end

  assign gate_open = !rst_n || !cg_enable_r;

  ime_mac_core #(
      .SIDE_W(SIDE_W)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_gate_open(gate_open),
      .i_test_en  (1'b0),
      .i_valid    (in_valid),
      .i_check    (in_check),
      .i_line     (in_line),
      .i_h        (in_h),
      .i_km       (in_km),
      .i_bind     (in_bind),
      .i_side     (in_side),
      .o_valid    (out_valid),
      .o_mac      (out_mac),
      .o_side     (out_side)
  );

  ime_mac_core #(
      .SIDE_W(SIDE_W)
  ) u_open (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_gate_open(!open_by_test),
      .i_test_en  (open_by_test),
      .i_valid    (in_valid),
      .i_check    (in_check),
      .i_line     (in_line),
      .i_h        (in_h),
      .i_km       (in_km),
      .i_bind     (in_bind),
      .i_side     (in_side),
      .o_valid    (open_valid),
      .o_mac      (open_mac),
      .o_side     (open_side)
  );

  task automatic fail(input string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, now);
    $fatal(1, reason);
  endtask

  function automatic block_t random_block();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic line_data_t random_line();
    line_data_t value;
    for (int w = 0; w < LINE_W / 32; w++) value[32*w+:32] = $urandom();
    return value;
  endfunction

  // DIRECTED LINES
  // Zero and all-ones operands, the GCM unit element as H, and the extreme key ID and line index
  task automatic make_directed();
    block_t one;
    one = '0;
    one[7] = 1'b1;
    directed_lines.push_back('{text: '0, h: '0, km: '0, kid: '0, line: '0});
    directed_lines.push_back('{text: '0, h: '0, km: random_block(), kid: '1, line: '1});
    directed_lines.push_back('{text: '1, h: '1, km: '1, kid: '1, line: '1});
    directed_lines.push_back('{text: random_line(), h: one, km: random_block(), kid: 9'd1,
                             line: 34'd1});
    directed_lines.push_back('{text: random_line(), h: '0, km: random_block(), kid: 9'd256,
                             line: 34'h2_0000_0000});
    for (int b = 0; b < 4; b++) begin
      line_data_t text;
      text = '0;
      text[BLOCK_W*b] = 1'b1;
      directed_lines.push_back('{text: text, h: random_block(), km: random_block(), kid: 9'd17,
                               line: 34'(b)});
    end
    for (int k = 0; k < 4; k++) begin
      directed_lines.push_back('{text: random_line(), h: one << (32 * k), km: random_block(),
                               kid: kid_t'($urandom()),
                               line: line_idx_t'({$urandom(), $urandom()})});
    end
  endtask

  // STIMULUS
  task automatic drive();
    stimulus_t line;
    logic [MAC_W-1:0] mac;
    bit send;
    bit check;
    int key;

    send  = 1'b0;
    check = int'($urandom_range(99, 0)) < check_pct;
    if (toggle_every > 0 && $urandom_range(toggle_every - 1, 0) == 0) begin
      cg_enable <= !cg_enable;
      toggle_count++;
    end
    if (now < cycles) begin
      if (directed && directed_lines.size() != 0) begin
        line = directed_lines.pop_front();
        send = 1'b1;
      end else if (int'($urandom_range(99, 0)) < rate_pct) begin
        key = int'($urandom_range(key_count - 1, 0));
        line = '{
            text: random_line(),
            h: pool_h[key],
            km: pool_km[key],
            kid: kid_t'($urandom()),
            line: line_idx_t'({$urandom(), $urandom()})
        };
        send = 1'b1;
      end
    end

    in_valid <= send;
    in_check <= 1'($urandom());
    in_line  <= random_line();
    in_h     <= random_block();
    in_km    <= random_block();
    in_bind  <= random_block();
    in_side  <= SIDE_W'($urandom());
    if (send) begin
      mac = check ? MAC_W'(dpi_mac_line(line.h, line.km, 64'(line.line), int'(line.kid), line.text)) : '0;
      expected.push_back('{due: now + 1 + MAC_LATENCY, check: check, mac: mac, side: sequence_number});
      in_check <= check;
      in_line <= line.text;
      in_h    <= line.h;
      in_km   <= line.km;
      in_bind <= {7'b0, line.kid, 78'b0, line.line};
      in_side <= sequence_number;
      sequence_number++;
      sent_count++;
      if (openssl_count < OPENSSL_LINES) begin
        int result;
        result =
            bench_gcm_openssl_line(random_block(), {$urandom(), $urandom(), $urandom()}, line.text);
        if (result != 1) fail($sformatf("GHASH model differs from OpenSSL GCM (%0d)", result));
        openssl_count++;
      end
    end
  endtask

  // CHECK
  task automatic check();
    if (out_valid) begin
      expect_t head;
      if (expected.size() == 0) fail("MAC out without a line in");
      head = expected.pop_front();
      if (head.due != now) fail($sformatf("MAC out at cycle %0d, due at %0d", now, head.due));
      if (out_side !== head.side) fail($sformatf("side %h, want %h", out_side, head.side));
      if (head.check && out_mac !== head.mac)
        fail($sformatf("line %0d: MAC %h, want %h", head.side, out_mac, head.mac));
      if (head.check) checked_count++;
      else unchecked_count++;
      if (last_valid) back_to_back++;
    end else if (expected.size() != 0 && expected[0].due <= now) begin
      fail($sformatf("MAC of line %0d not out at cycle %0d", expected[0].side, expected[0].due));
    end
    last_valid = out_valid;
  endtask

  // GATE MODEL
  // Every line opens the side gate of each stage it enters, and a checked line the data gate too.
  task automatic add_core_model(input string core);
    string ghash_stage[3];
    ghash_stage = '{"inner", "outer", "folded"};
    for (int k = 0; k < 3; k++) begin
      side_gate[k] = gate_edge_pkg::add_model($sformatf("%s.u_gate_%s_side", core, ghash_stage[k]));
      data_gate[k] = gate_edge_pkg::add_model($sformatf("%s.u_gate_%s_data", core, ghash_stage[k]));
    end
    // The AES pipe's gates are counted where that pipe has them
    for (int k = 1; k <= AES_REGS; k++) begin
      side_gate[2+k] = gate_edge_pkg::add_model($sformatf("%s.g_chain[%0d].u_gate_side", core, k));
      data_gate[2+k] = gate_edge_pkg::add_model($sformatf("%s.u_aes.g_stage[%0d].u_gate", core, k),
                                                1'b1);
    end
    side_gate[CORE_STAGES-1] = gate_edge_pkg::add_model({core, ".u_gate_output_side"});
    data_gate[CORE_STAGES-1] = gate_edge_pkg::add_model({core, ".u_gate_output_data"});
  endtask

  // TWIN COMPARE AND GATE EDGES
  // Both run in the second half of the cycle, after every edge of the rising clock has counted.
  task automatic twin_fail(input string what, input logic [SIDE_W-1:0] gated,
                           input logic [SIDE_W-1:0] open);
    fail($sformatf("twin differs on %s: gated %h, open %h", what, gated, open));
  endtask

  always @(negedge clk) begin
    string error;
    if (edge_cycle == 0) begin
      error = gate_edge_pkg::attach("tb_mac", "u_open.");
      if (error != "") fail(error);
    end

    if (rst_n) twin_armed = 1'b1;
    if (twin_armed) begin
      if (out_valid !== open_valid) twin_fail("o_valid", SIDE_W'(out_valid), SIDE_W'(open_valid));
      if (out_valid && out_side !== open_side) twin_fail("o_side", out_side, open_side);
      if (out_valid && expected.size() != 0 && expected[0].check && out_mac !== open_mac) begin
        twin_fail("o_mac", SIDE_W'(out_mac), SIDE_W'(open_mac));
      end
    end

    if (rst_n && in_valid) begin
      for (int k = 0; k < CORE_STAGES; k++) begin
        gate_edge_pkg::schedule(edge_cycle + k, side_gate[k]);
        if (in_check) gate_edge_pkg::schedule(edge_cycle + k, data_gate[k]);
      end
    end
    if (!rst_n) gate_edge_pkg::drop_lines();
    error = gate_edge_pkg::step(edge_cycle, gate_open);
    if (error != "") fail(error);
    edge_cycle++;
  end

  // RESET IN MID-TRAFFIC
  task automatic mid_reset();
    reset_drop_count += expected.size();
    expected.delete();
    rst_n <= 1'b0;
    in_valid <= 1'b0;
    // The first edge still runs the pipe, and the reset holds from the second one on
    for (int c = 0; c < 3; c++) begin
      @(posedge clk);
      now++;
      if (c > 0 && out_valid) fail("MAC out during reset");
    end
    rst_n <= 1'b1;
    last_valid = 1'b0;
    drive();
  endtask

  // CLOCK AND MAIN LOOP
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    int failures;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "mac_random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 5000;
    if (!$value$plusargs("RATE=%d", rate_pct)) rate_pct = 60;
    if (!$value$plusargs("KEYS=%d", key_count)) key_count = 4;
    if (!$value$plusargs("RESET_EVERY=%d", reset_every)) reset_every = 0;
    if (!$value$plusargs("CHECK=%d", check_pct)) check_pct = 100;
    if (!$value$plusargs("CG_TOGGLE=%d", toggle_every)) toggle_every = 0;
    directed = $test$plusargs("DIRECTED");
    open_by_test = seed % 2 == 1;
    void'($urandom(seed));
    $display("%s: seed %0d, %0d cycles, rate %0d%%, %0d keys, %0d%% checked%s", test_name, seed,
             cycles, rate_pct, key_count, check_pct, directed ? ", directed lines first" : "");
    if (open_by_test) $display("  twin held open by its test enable");
    else $display("  twin held open by a clear gating enable");
    add_core_model("u_dut");
    edge_cycle = 0;
    twin_armed = 1'b0;
    cg_enable = 1'b1;

    failures = bench_gcm_known_answers();
    if (failures != 0) fail($sformatf("%0d GCM known answers differ", failures));
    $display("  GHASH model matches the GCM test cases 2, 3 and 4");

    pool_h  = new[key_count];
    pool_km = new[key_count];
    foreach (pool_h[k]) begin
      pool_h[k]  = random_block();
      pool_km[k] = random_block();
    end
    if (directed) make_directed();

    now = -1;
    sequence_number = '0;
    last_valid = 1'b0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_check = 1'b0;
    repeat (4) @(posedge clk);

    // The first line enters in the first cycle after reset
    rst_n <= 1'b1;
    drive();
    while (now < cycles || expected.size() != 0) begin
      @(posedge clk);
      now++;
      if (now > cycles + 100) fail("lines still in flight");
      check();
      if (reset_every > 0 && now < cycles && now % reset_every == reset_every - 1) begin
        mid_reset();
        continue;
      end
      drive();
    end
    repeat (20) begin
      @(posedge clk);
      if (out_valid) fail("MAC out after the last line");
    end

    $display("%0d lines sent, %0d MACs checked, %0d dropped by reset, %0d back to back",
             sent_count, checked_count, reset_drop_count, back_to_back);
    $display("  %0d lines also checked against OpenSSL GCM", openssl_count);
    $display("  %0d lines without a MAC check, gating enable written %0d times", unchecked_count,
             toggle_count);
    $display("  %s", gate_edge_pkg::summary());
    if (checked_count + unchecked_count + reset_drop_count != sent_count) begin
      fail("line counts do not add up");
    end
    if (checked_count + unchecked_count < cycles * rate_pct / 200) fail("too few MACs checked");
    if (check_pct > 0 && check_pct < 100 && (checked_count == 0 || unchecked_count == 0)) begin
      fail("checked and unchecked lines not both seen");
    end
    if (toggle_every > 0 && toggle_count < 4) fail("gating enable hardly written");
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #10ms;
    fail("watchdog");
  end

endmodule
