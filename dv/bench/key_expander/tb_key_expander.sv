// Unit testbench of the iterative key expander against FIPS-197 and the C model.
module tb_key_expander;

  import ime_pkg::*;
  import ime_dpi_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;

  logic  clk;
  logic  rst_n;
  logic  window_clk;
  logic  start;
  logic  clear;
  key_t  key;
  logic  xts256;
  logic  busy;
  logic  done;
  key_t  dec_key;

  string test_name;
  int    seed;
  int    checks;
  int    cycle;

  // The window clock rises only in the edges the expander asks for
  ime_clock_gate u_gate (
      .i_clk(clk),
      .i_en(!rst_n || start || clear || busy),
      .i_test_en(1'b0),
      .o_gclk(window_clk)
  );

  ime_key_expander u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_window_clk(window_clk),
      .i_start(start),
      .i_clear(clear),
      .i_key(key),
      .i_xts256(xts256),
      .o_busy(busy),
      .o_done(done),
      .o_dec_key(dec_key)
  );

  // CLOCK AND WATCHDOG
  initial clk = 1'b0;
  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog");
  end

  // CHECKING
  task automatic fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  task automatic expect_eq(input logic [255:0] got, input logic [255:0] want, input string what);
    checks++;
    if (got !== want) fail($sformatf("%s: got %h, want %h", what, got, want));
  endtask

  function automatic key_t printed_key(input logic [255:0] text, input bit nk8);
    key_t result;
    result = '0;
    if (nk8) for (int k = 0; k < 32; k++) result[8*k+:8] = text[8*(31-k)+:8];
    else for (int k = 0; k < 16; k++) result[8*k+:8] = text[8*(15-k)+:8];
    return result;
  endfunction

  function automatic logic [127:0] printed_block(input logic [127:0] text);
    logic [127:0] result;
    for (int k = 0; k < 16; k++) result[8*k+:8] = text[8*(15-k)+:8];
    return result;
  endfunction

  // Decryption start words from the C model
  function automatic key_t model_start_words(input key_t k, input bit nk8);
    logic [127:0] last;
    logic [127:0] before_last;
    dpi_aes_round_key(k, nk8 ? 8 : 4, nk8 ? 14 : 10, last);
    dpi_aes_round_key(k, nk8 ? 8 : 4, 13, before_last);
    return nk8 ? {last, before_last} : {128'h0, last};
  endfunction

  // DRIVING
  task automatic idle_inputs();
    start  <= 1'b0;
    clear  <= 1'b0;
    key    <= '0;
    xts256 <= 1'b0;
  endtask

  // Start one expansion and check busy, the done cycle and the result
  task automatic expand_and_check(input key_t k, input bit nk8, input string what);
    int waited;
    @(posedge clk);
    start  <= 1'b1;
    key    <= k;
    xts256 <= nk8;
    @(posedge clk);
    idle_inputs();
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (!done && !busy) fail($sformatf("%s: busy dropped before done", what));
      if (waited > 20) fail($sformatf("%s: no done", what));
    end while (!done);
    expect_eq(256'(waited), nk8 ? 256'(14) : 256'(11), {what, " done cycle"});
    expect_eq(dec_key, model_start_words(k, nk8), {what, " start words"});
  endtask

  function automatic key_t random_key(input bit nk8);
    key_t k;
    for (int w = 0; w < 8; w++) k[32*w+:32] = $urandom();
    if (!nk8) k[255:128] = '0;
    return k;
  endfunction

  // TESTS
  task automatic test_vectors();
    key_t k;

    // FIPS-197 Appendix A.1, words 40..43
    k = printed_key(256'h2b7e151628aed2a6abf7158809cf4f3c, 1'b0);
    expand_and_check(k, 1'b0, "A.1");
    expect_eq(dec_key, {128'h0, printed_block(128'hd014f9a8c9ee2589e13f0cc8b6630ca6)}, "A.1 w40");

    // FIPS-197 Appendix A.3, words 56..59
    k = printed_key(256'h603deb1015ca71be2b73aef0857d77811f352c073b6108d72d9810a30914dff4, 1'b1);
    expand_and_check(k, 1'b1, "A.3");
    expect_eq(256'(dec_key[255:128]), 256'(printed_block(128'hfe4890d1e6188d0b046df344706c631e)),
              "A.3 w56");

    // The result must stay until the next start
    repeat (5) @(posedge clk);
    expect_eq(256'(dec_key[255:128]), 256'(printed_block(128'hfe4890d1e6188d0b046df344706c631e)),
              "A.3 held");

    for (int n = 0; n < 200; n++) begin
      bit nk8;
      nk8 = 1'($urandom_range(0, 1));
      k   = random_key(nk8);
      expand_and_check(k, nk8, $sformatf("random %0d", n));
    end
  endtask

  task automatic test_clear();
    key_t k;
    key_t k_other;

    // Clear after done
    k = random_key(1'b1);
    expand_and_check(k, 1'b1, "before clear");
    @(posedge clk);
    clear <= 1'b1;
    @(posedge clk);
    idle_inputs();
    @(posedge clk);
    expect_eq(dec_key, '0, "cleared after done");
    expect_eq(256'(busy), 256'(0), "idle after clear");

    // Clear in mid-expansion, then no done may follow
    for (int n = 0; n < 40; n++) begin
      int at;
      at = $urandom_range(0, 12);
      @(posedge clk);
      start  <= 1'b1;
      key    <= random_key(n[0]);
      xts256 <= n[0];
      @(posedge clk);
      idle_inputs();
      repeat (at) @(posedge clk);
      clear <= 1'b1;
      @(posedge clk);
      idle_inputs();
      for (int i = 0; i < 20; i++) begin
        @(posedge clk);
        if (done || busy) fail("done or busy after a clear");
        expect_eq(dec_key, '0, "cleared in mid-expansion");
      end
    end

    // A restart while busy gives the new key, and start wins over clear
    for (int n = 0; n < 40; n++) begin
      k = random_key(n[1]);
      k_other = random_key(!n[1]);
      @(posedge clk);
      start  <= 1'b1;
      key    <= k_other;
      xts256 <= !n[1];
      @(posedge clk);
      idle_inputs();
      repeat ($urandom_range(0, 8)) @(posedge clk);
      clear <= n[0];
      expand_and_check(k, n[1], $sformatf("restart %0d", n));
    end
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "key_expander_vectors";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    checks = 0;
    cycle  = 0;
    idle_inputs();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    expect_eq(dec_key, '0, "reset value");
    case (test_name)
      "key_expander_vectors": test_vectors();
      "key_expander_clear": test_clear();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    $display("%0d checks", checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
