// Unit testbench of the SECDED encoder and decoder over every single and double flip.
module tb_secded;

  localparam int DATA_W = 64;
  localparam int CODE_W = 72;
  localparam int WORDS = 300;
  localparam int WORD_CHECKS = 1 + CODE_W + CODE_W * (CODE_W - 1) / 2;

  string             test_name;
  int                seed;
  int                checks;

  logic [DATA_W-1:0] data;
  logic [CODE_W-1:0] code;
  logic [CODE_W-1:0] bad_code;
  logic [DATA_W-1:0] fixed;
  logic              ce;
  logic              ue;

  ime_secded_enc u_enc (
      .i_data(data),
      .o_code(code)
  );

  ime_secded_dec u_dec (
      .i_code(bad_code),
      .o_data(fixed),
      .o_ce  (ce),
      .o_ue  (ue)
  );

  // CHECKING
  task automatic fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  // TESTS
  task automatic test_secded();
    for (int t = 0; t < WORDS; t++) begin
      data = {$urandom, $urandom};
      if (t == 0) data = '0;
      if (t == 1) data = '1;
      #1;
      bad_code = code;
      #1;
      checks++;
      if ({fixed, ce, ue} !== {data, 2'b00}) fail($sformatf("word %0d %h: clean word", t, data));

      for (int i = 0; i < CODE_W; i++) begin
        bad_code = code ^ (CODE_W'(1) << i);
        #1;
        checks++;
        if ({fixed, ce, ue} !== {data, 2'b10})
          fail($sformatf("word %0d %h: single flip %0d", t, data, i));

        for (int j = i + 1; j < CODE_W; j++) begin
          bad_code = code ^ (CODE_W'(1) << i) ^ (CODE_W'(1) << j);
          #1;
          checks++;
          if ({ce, ue} !== 2'b01) fail($sformatf("word %0d %h: double flip %0d %0d", t, data, i, j));
        end
      end
    end
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "secded";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    checks = 0;
    case (test_name)
      "secded": test_secded();
      default:  fail($sformatf("unknown test %s", test_name));
    endcase
    if (checks != WORDS * WORD_CHECKS) fail($sformatf("%0d checks, want %0d", checks, WORDS * WORD_CHECKS));
    $display("checks: %0d", checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
