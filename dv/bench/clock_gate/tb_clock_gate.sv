// Unit testbench of the clock gate wrapper with flops on the free-running and the gated clock.
module tb_clock_gate;

  localparam int HALF = 5;
  localparam int MIN_EACH = 200;  // cycles of each enable and test enable pair

  string test_name;
  int seed;
  int cycles;
  int cycle;
  int checks;
  int count[2][2];  // cycles by enable and test enable

  logic clk = 1'b0;
  logic en = 1'b0;
  logic test_en = 1'b0;
  logic gclk;
  logic [31:0] source_next = '0;
  logic [31:0] source_r;  // free-running
  logic [31:0] gated_r;  // on the gated clock
  logic [31:0] after_r;  // free-running, behind the gated flop

  always #HALF clk = ~clk;

  ime_clock_gate u_gate (
      .i_clk(clk),
      .i_en(en),
      .i_test_en(test_en),
      .o_gclk(gclk)
  );

  // FLOP CHAIN
  always_ff @(posedge clk) source_r <= source_next;
  always_ff @(posedge gclk) gated_r <= source_r;
  always_ff @(posedge clk) after_r <= gated_r;

  // CHECKING
  task automatic fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  task automatic expect_eq(input logic [31:0] got, input logic [31:0] want, input string what);
    checks++;
    if (got !== want) fail($sformatf("cycle %0d %s: got %h, want %h", cycle, what, got, want));
  endtask

  // GATED EDGES
  // Every edge of the gated clock must fall on an edge of the free-running clock.
  int  gclk_edges;
  time clk_edge_time;

  always @(posedge clk) clk_edge_time = $time;

  always @(posedge gclk) begin
    gclk_edges++;
    if ($time != clk_edge_time || clk !== 1'b1)
      fail($sformatf("gated edge at %0t off the clock edge at %0t", $time, clk_edge_time));
  end

  // TESTS
  // The driver acts at fixed offsets into each cycle of ten time units. The enable flops change
  // just after the rising edge, a glitch can follow in the high phase, and a late change can come
  // in the low phase. The model samples the enables and the source flop one unit before the edge.
  int          glitches_open;
  int          glitches_closed;
  logic        open_expected;
  logic        known;  // the gated flop has captured once
  logic [31:0] gated_expected;
  int          edges_before;

  task automatic sample_model();
    open_expected = en || test_en;
    count[en][test_en]++;
    edges_before = gclk_edges;
    if (open_expected) begin
      gated_expected = source_r;
      known = 1'b1;
    end
  endtask

  task automatic test_clock_gate(input int total);
    logic [31:0] after_expected;
    logic        after_known;

    known = 1'b0;
    #(HALF - 1);
    sample_model();
    for (cycle = 0; cycle < total; cycle++) begin

      // Rising edge and the enable flops
      @(posedge clk);
      en <= 1'($urandom_range(0, 1));
      test_en <= ($urandom_range(0, 99) < 20);
      #1;
      if (known) expect_eq(gated_r, gated_expected, "gated flop");
      if (cycle > 0 && after_known)
        expect_eq(after_r, after_expected, "flop behind the gated flop");
      expect_eq(gclk_edges - edges_before, 32'(open_expected), "gated edges");
      after_expected = gated_expected;
      after_known = known;
      do source_next = $urandom; while (source_next == source_r);

      // Glitch in the high phase
      if ($urandom_range(0, 3) == 0) begin
        if (open_expected) glitches_open++;
        else glitches_closed++;
        en = !en;
        test_en = !test_en;
        #1;
        en = !en;
        test_en = !test_en;
      end else begin
        #1;
      end

      // Gated clock in the high and the low phase
      #2;
      checks++;
      if (gclk !== open_expected)
        fail($sformatf("cycle %0d: gated clock %b in the high phase", cycle, gclk));
      #2;
      checks++;
      if (gclk !== 1'b0) fail($sformatf("cycle %0d: gated clock %b in the low phase", cycle, gclk));

      // Late change in the low phase
      if ($urandom_range(0, 3) == 0) en = 1'($urandom_range(0, 1));
      #3;
      sample_model();
    end
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "cg_wrapper";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    checks = 0;
    gclk_edges = 0;
    if (test_name == "cg_wrapper") test_clock_gate(cycles);
    else fail($sformatf("unknown test %s", test_name));
    for (int e = 0; e < 2; e++) begin
      for (int t = 0; t < 2; t++) begin
        if (count[e][t] < MIN_EACH)
          fail($sformatf("enable %0d test enable %0d: %0d cycles", e, t, count[e][t]));
      end
    end
    if (glitches_open < MIN_EACH || glitches_closed < MIN_EACH)
      fail($sformatf("glitches: %0d open, %0d closed", glitches_open, glitches_closed));
    $display("checks: %0d gated edges: %0d", checks, gclk_edges);
    $display("TEST PASSED");
    $finish;
  end

endmodule
