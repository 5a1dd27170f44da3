// Unit testbench of the AES arithmetic package and the XTS-128 pipe against the C model.
module tb_aes;

  import ime_pkg::*;
  import ime_aes_pkg::*;
  import ime_dpi_pkg::*;
  import tb_gate_pkg::*;

  localparam int PIPE_LANES = 2;
  localparam int PIPE_SIDE_W = 32;
  localparam int PIPE_LATENCY = NR_XTS128 - 1;

  string                    test_name;
  int                       seed;
  int                       checks;

  // AES-128 PIPE
  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  logic                     pipe_valid = 1'b0;
  logic                     pipe_bypass = 1'b0;
  block_t [ PIPE_LANES-1:0] pipe_state = '0;
  key_t                     pipe_key = '0;
  logic   [PIPE_SIDE_W-1:0] pipe_side = '0;
  logic                     soon_valid;
  logic   [PIPE_SIDE_W-1:0] soon_side;
  logic                     exit_valid;
  logic                     exit_bypass;
  block_t [ PIPE_LANES-1:0] exit_state;
  logic   [PIPE_SIDE_W-1:0] exit_side;

  // TWIN PIPE
  // Pipe A runs with its gates enabled and pipe B beside it with every gate open, through
  // i_gate_open or i_test_en by seed.
  logic                     gate_open = 1'b1;
  logic                     twin_gate_open = 1'b1;
  logic                     twin_test_en = 1'b0;
  logic                     twin_soon_valid;
  logic   [PIPE_SIDE_W-1:0] twin_soon_side;
  logic                     twin_exit_valid;
  logic                     twin_exit_bypass;
  block_t [ PIPE_LANES-1:0] twin_exit_state;
  logic   [PIPE_SIDE_W-1:0] twin_exit_side;

  always #1 clk = ~clk;

  bind ime_clock_gate tb_gate_counter u_counter (.i_gclk(o_gclk));

  typedef struct {
    logic                    bypass;
    block_t [PIPE_LANES-1:0] state;
    logic [PIPE_SIDE_W-1:0]  side;
  } pipe_line_t;

  ime_aes_enc_pipe #(
      .LANES (PIPE_LANES),
      .SIDE_W(PIPE_SIDE_W),
      .AES256(1'b0)
  ) u_pipe128 (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_gate_open(gate_open),
      .i_test_en(1'b0),
      .i_valid(pipe_valid),
      .i_xts256(1'b0),
      .i_bypass(pipe_bypass),
      .i_state(pipe_state),
      .i_key(pipe_key),
      .i_side(pipe_side),
      .o_soon_valid(soon_valid),
      .o_soon_side(soon_side),
      .o_exit_valid(exit_valid),
      .o_exit_bypass(exit_bypass),
      .o_exit_state(exit_state),
      .o_exit_side(exit_side)
  );

  ime_aes_enc_pipe #(
      .LANES (PIPE_LANES),
      .SIDE_W(PIPE_SIDE_W),
      .AES256(1'b0)
  ) u_twin128 (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_gate_open(twin_gate_open),
      .i_test_en(twin_test_en),
      .i_valid(pipe_valid),
      .i_xts256(1'b0),
      .i_bypass(pipe_bypass),
      .i_state(pipe_state),
      .i_key(pipe_key),
      .i_side(pipe_side),
      .o_soon_valid(twin_soon_valid),
      .o_soon_side(twin_soon_side),
      .o_exit_valid(twin_exit_valid),
      .o_exit_bypass(twin_exit_bypass),
      .o_exit_state(twin_exit_state),
      .o_exit_side(twin_exit_side)
  );

  // CHECKING
  task automatic fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  task automatic expect_eq(input logic [255:0] got, input logic [255:0] want, input string what);
    checks++;
    if (got !== want) fail($sformatf("%s: got %h, want %h", what, got, want));
  endtask

  // Vectors are typed in the order printed in FIPS-197, first byte leftmost
  function automatic block_t printed(input logic [127:0] text);
    block_t result;
    for (int k = 0; k < 16; k++) result[8*k+:8] = text[8*(15-k)+:8];
    return result;
  endfunction

  function automatic key_t printed_key(input logic [255:0] text, input bit xts256);
    key_t result;
    result = '0;
    if (xts256) for (int k = 0; k < 32; k++) result[8*k+:8] = text[8*(31-k)+:8];
    else for (int k = 0; k < 16; k++) result[8*k+:8] = text[8*(15-k)+:8];
    return result;
  endfunction

  // KEY SCHEDULE THROUGH THE PACKAGE
  function automatic void expand(input key_t key, input bit xts256, output block_t round_keys[15]);
    key_t window;
    int   nk;
    nk = xts256 ? 8 : 4;
    window = key;
    round_keys[0] = key[127:0];
    if (xts256) round_keys[1] = key[255:128];
    for (int i = nk; i < 4 * (num_rounds(xts256) + 1); i += 4) begin
      if (xts256) begin
        window = key_forward_step(window, 1'b1, i % 8 == 0, rcon(4'(i / 8)));
        round_keys[i/4] = window[255:128];
      end else begin
        window = key_forward_step(window, 1'b0, 1'b1, rcon(4'(i / 4)));
        round_keys[i/4] = window[127:0];
      end
    end
  endfunction

  // Round keys from the last Nk words, walking the schedule backwards
  function automatic void expand_reverse(input key_t last_words, input bit xts256,
                                         output block_t round_keys[15]);
    key_t window;
    int   nr;
    nr = int'(num_rounds(xts256));
    window = last_words;
    if (xts256) begin
      round_keys[nr-1] = window[127:0];
      round_keys[nr]   = window[255:128];
      for (int b = 4 * (nr - 1); b > 0; b -= 4) begin
        window = key_reverse_step(window, 1'b1, (b + 4) % 8 == 0, rcon(4'((b + 4) / 8)));
        round_keys[b/4-1] = window[127:0];
      end
    end else begin
      round_keys[nr] = window[127:0];
      for (int b = 4 * nr; b > 0; b -= 4) begin
        window = key_reverse_step(window, 1'b0, 1'b1, rcon(4'(b / 4)));
        round_keys[b/4-1] = window[127:0];
      end
    end
  endfunction

  function automatic block_t encrypt(input key_t key, input bit xts256, input block_t plain);
    block_t round_keys[15];
    block_t state;
    int     nr;
    nr = int'(num_rounds(xts256));
    expand(key, xts256, round_keys);
    state = plain ^ round_keys[0];
    for (int r = 1; r < nr; r++) state = enc_round(state, round_keys[r]);
    return enc_final_round(state, round_keys[nr]);
  endfunction

  function automatic block_t decrypt(input key_t key, input bit xts256, input block_t cipher);
    block_t round_keys  [15];
    block_t forward_keys[15];
    key_t   last_words;
    block_t state;
    int     nr;
    nr = int'(num_rounds(xts256));
    expand(key, xts256, forward_keys);
    last_words = xts256 ? {forward_keys[nr], forward_keys[nr-1]} : {128'h0, forward_keys[nr]};
    expand_reverse(last_words, xts256, round_keys);
    state = cipher ^ round_keys[nr];
    for (int r = nr - 1; r > 0; r--) state = dec_round_mix(dec_round_sub(state), round_keys[r]);
    return dec_round_sub(state) ^ round_keys[0];
  endfunction

  function automatic key_t random_key(input bit xts256);
    key_t key;
    for (int w = 0; w < 8; w++) key[32*w+:32] = $urandom();
    if (!xts256) key[255:128] = '0;
    return key;
  endfunction

  function automatic block_t random_block();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // TESTS
  task automatic test_gf_products();
    byte_t power;
    byte_t expected_powers[5] = '{8'h57, 8'hae, 8'h47, 8'h8e, 8'h07};

    // Worked examples of Lin, Yeh and Yang, introduction to Rijndael, section 2
    expect_eq(256'(gf_mul(8'h57, 8'h83)), 256'(8'hc1), "'57'.'83'");
    expect_eq(256'(gf_mul(8'h57, 8'h13)), 256'(8'hfe), "'57'.'13'");
    expect_eq(256'(8'h57 ^ 8'h83), 256'(8'hd4), "'57'+'83'");
    power = 8'h57;
    for (int i = 0; i < 5; i++) begin
      expect_eq(256'(power), 256'(expected_powers[i]), $sformatf("xtime chain step %0d", i));
      power = xtime(power);
    end

    for (int a = 0; a < 256; a++) begin
      expect_eq(256'(xtime(8'(a))), 256'(byte_t'(dpi_xtime(8'(a)))), $sformatf("xtime(%02x)", a));
      if (a != 0)
        expect_eq(256'(gf_mul(8'(a), gf_inv(8'(a)))), 256'(1), $sformatf("inverse of %02x", a));
      for (int b = 0; b < 256; b++) begin
        expect_eq(256'(gf_mul(8'(a), 8'(b))), 256'(byte_t'(dpi_gf_mul(8'(a), 8'(b)))), $sformatf(
                  "gf_mul(%02x,%02x)", a, b));
      end
    end
    expect_eq(256'(gf_inv(8'h00)), 256'(0), "inverse of 00");
  endtask

  task automatic test_sbox();
    bit use_model;
    use_model = !$test$plusargs("NO_MODEL");

    // FIPS-197 section 5.1.1 and the round key example of Appendix A.1
    expect_eq(256'(sbox(8'h00)), 256'(8'h63), "sbox(00)");
    expect_eq(256'(sbox(8'h53)), 256'(8'hed), "sbox(53)");
    expect_eq(256'(sbox(8'hcf)), 256'(8'h8a), "sbox(cf)");
    expect_eq(256'(inv_sbox(8'h63)), 256'(8'h00), "inv_sbox(63)");

    for (int a = 0; a < 256; a++) begin
      expect_eq(256'(inv_sbox(sbox(8'(a)))), 256'(a), $sformatf("inv_sbox(sbox(%02x))", a));
      if (use_model) begin
        expect_eq(256'(sbox(8'(a))), 256'(byte_t'(dpi_sbox(8'(a)))), $sformatf("sbox(%02x)", a));
        expect_eq(256'(inv_sbox(8'(a))), 256'(byte_t'(dpi_inv_sbox(8'(a)))), $sformatf(
                  "inv_sbox(%02x)", a));
      end
    end
  endtask

  task automatic test_fips();
    key_t           key;
    block_t         plain;
    block_t         cipher;
    block_t         round_keys[15];
    block_t         model_key;
    bit             xts256;
    logic   [511:0] tweaks;
    logic   [127:0] model_out;

    // Round counts and constants
    expect_eq(256'(num_rounds(1'b0)), 256'(10), "Nr for Nk = 4");
    expect_eq(256'(num_rounds(1'b1)), 256'(14), "Nr for Nk = 8");
    expect_eq(256'(rcon(4'd1)), 256'(8'h01), "rcon(1)");
    expect_eq(256'(rcon(4'd8)), 256'(8'h80), "rcon(8)");
    expect_eq(256'(rcon(4'd9)), 256'(8'h1b), "rcon(9)");
    expect_eq(256'(rcon(4'd10)), 256'(8'h36), "rcon(10)");

    // FIPS-197 Appendix A.1 and A.3, last words of the expansion
    key = printed_key(256'h2b7e151628aed2a6abf7158809cf4f3c, 1'b0);
    expand(key, 1'b0, round_keys);
    expect_eq(256'(round_keys[10]), 256'(printed(128'hd014f9a8c9ee2589e13f0cc8b6630ca6)),
              "A.1 w[40..43]");
    key = printed_key(256'h603deb1015ca71be2b73aef0857d77811f352c073b6108d72d9810a30914dff4, 1'b1);
    expand(key, 1'b1, round_keys);
    expect_eq(256'(round_keys[14]), 256'(printed(128'hfe4890d1e6188d0b046df344706c631e)),
              "A.3 w[56..59]");

    // FIPS-197 Appendix C.1 and C.3
    plain = printed(128'h00112233445566778899aabbccddeeff);
    key = printed_key(256'h000102030405060708090a0b0c0d0e0f, 1'b0);
    cipher = printed(128'h69c4e0d86a7b0430d8cdb78070b4c55a);
    expect_eq(256'(encrypt(key, 1'b0, plain)), 256'(cipher), "C.1 encrypt");
    expect_eq(256'(decrypt(key, 1'b0, cipher)), 256'(plain), "C.1 decrypt");
    key = printed_key(256'h000102030405060708090a0b0c0d0e0f101112131415161718191a1b1c1d1e1f, 1'b1);
    cipher = printed(128'h8ea2b7ca516745bfeafc49904b496089);
    expect_eq(256'(encrypt(key, 1'b1, plain)), 256'(cipher), "C.3 encrypt");
    expect_eq(256'(decrypt(key, 1'b1, cipher)), 256'(plain), "C.3 decrypt");

    // Random keys and blocks against the C model
    for (int n = 0; n < 400; n++) begin
      xts256 = n[0];
      key = random_key(xts256);
      plain = random_block();
      expand(key, xts256, round_keys);
      for (int r = 0; r <= int'(num_rounds(xts256)); r++) begin
        dpi_aes_round_key(key, xts256 ? 8 : 4, r, model_key);
        expect_eq(256'(round_keys[r]), 256'(model_key), $sformatf("round key %0d", r));
      end
      dpi_aes_encrypt(key, xts256 ? 8 : 4, plain, model_out);
      expect_eq(256'(encrypt(key, xts256, plain)), 256'(model_out), "random encrypt");
      dpi_aes_decrypt(key, xts256 ? 8 : 4, plain, model_out);
      expect_eq(256'(decrypt(key, xts256, plain)), 256'(model_out), "random decrypt");
      expect_eq(256'(inv_shift_rows(shift_rows(plain))), 256'(plain), "inv_shift_rows");
      expect_eq(256'(inv_mix_columns(mix_columns(plain))), 256'(plain), "inv_mix_columns");

      // Tweak doubling
      dpi_xts_tweaks(key, xts256 ? 8 : 4, {$urandom(), $urandom()}, tweaks);
      for (int j = 1; j < BLOCKS; j++) begin
        expect_eq(256'(xts_double(tweaks[128*(j-1)+:128])), 256'(tweaks[128*j+:128]), $sformatf(
                  "xts_double T%0d", j));
      end
    end
  endtask

  task automatic check_same(input string name, input logic [255:0] gated, input logic [255:0] open);
    if (gated !== open) fail($sformatf("%s differs: gated %h, open %h", name, gated, open));
  endtask

  task automatic compare_twins();
    check_same("o_soon_valid", 256'(soon_valid), 256'(twin_soon_valid));
    if (soon_valid) check_same("o_soon_side", 256'(soon_side), 256'(twin_soon_side));
    check_same("o_exit_valid", 256'(exit_valid), 256'(twin_exit_valid));
    if (exit_valid) begin
      check_same("o_exit_bypass", 256'(exit_bypass), 256'(twin_exit_bypass));
      check_same("o_exit_state", 256'(exit_state), 256'(twin_exit_state));
      check_same("o_exit_side", 256'(exit_side), 256'(twin_exit_side));
    end
  endtask

  // Random AES-128 blocks and bypass lines through the 10-stage pipe, one line offered per cycle
  // at random. Each line's side carries its entry cycle, so the exit cycle is checked too.
  // Register r of pipe A must see an edge exactly in the cycles in which round r holds a line or
  // the gates are held open.
  task automatic test_pipe128();
    pipe_line_t                      expected      [        $];
    pipe_line_t                      line;
    logic          [          127:0] model_out;
    logic          [PIPE_SIDE_W-1:0] soon_side_r;
    logic                            soon_valid_r;
    key_t                            key;
    block_t        [ PIPE_LANES-1:0] plain;
    int                              cycle;
    int                              lines;
    int                              toggle_every;
    enc_pipe_model                   model;
    int                              stage_gate    [NR_XTS128];
    longint                          edges_base    [NR_XTS128];
    longint                          edges_expected[NR_XTS128];
    int                              gated_cycles;

    if (!$value$plusargs("CG_TOGGLE=%d", toggle_every)) toggle_every = 0;
    twin_test_en = seed[0];
    twin_gate_open = !twin_test_en;
    model = new(NR_XTS128, 0);
    gated_cycles = 0;

    cycle = 0;
    lines = 0;
    soon_valid_r = 1'b0;
    soon_side_r = '0;
    repeat (3) @(negedge clk);
    stage_gate[0] = -1;
    for (int k = 1; k < NR_XTS128; k++) begin
      stage_gate[k] = -1;
      foreach (gate_names[i])
      if (gate_names[i] == $sformatf("tb_aes.u_pipe128.g_stage[%0d].u_gate", k)) stage_gate[k] = i;
      if (stage_gate[k] < 0) fail($sformatf("no clock gate for register %0d", k));
    end
    foreach (gate_names[i])
      if (starts_with(gate_names[i], "tb_aes.u_pipe128.") && !(i inside {stage_gate}))
        fail($sformatf("gate %s without a prediction", gate_names[i]));
    rst_n = 1'b1;
    gate_open = 1'b0;
    for (int k = 1; k < NR_XTS128; k++) begin
      edges_base[k] = gate_edges[stage_gate[k]];
      edges_expected[k] = 0;
    end
    while (cycle < 4000 || expected.size() != 0) begin
      compare_twins();

      // Outputs of this cycle
      if (soon_valid_r && !exit_valid) fail("notice without an exit");
      if (exit_valid) begin
        if (!soon_valid_r) fail("exit without a notice");
        if (soon_side_r != exit_side) fail("notice side differs from the exit");
        if (expected.size() == 0) fail("exit with no line in the pipe");
        line = expected.pop_front();
        expect_eq(256'(exit_side), 256'(line.side), "exit side");
        expect_eq(256'(cycle - int'(exit_side)), 256'(PIPE_LATENCY), "exit cycle");
        expect_eq(256'(exit_bypass), 256'(line.bypass), "exit bypass");
        for (int b = 0; b < PIPE_LANES; b++) begin
          expect_eq(256'(exit_state[b]), 256'(line.state[b]), $sformatf("lane %0d state", b));
        end
      end
      soon_valid_r = soon_valid;
      soon_side_r = soon_side;

      // Inputs of the next cycle
      pipe_valid = cycle < 4000 && ($urandom_range(99) < 70);
      pipe_bypass = $urandom_range(99) < 15;
      pipe_side = PIPE_SIDE_W'(cycle);
      key = random_key(1'b0);
      pipe_key = $urandom_range(3) == 0 ? key : {random_block(), key[127:0]};
      for (int b = 0; b < PIPE_LANES; b++) begin
        plain[b] = random_block();
        pipe_state[b] = pipe_bypass ? plain[b] : plain[b] ^ key[127:0];
      end
      if (toggle_every > 0 && $urandom_range(toggle_every - 1, 0) == 0) gate_open = !gate_open;
      if (!gate_open) gated_cycles++;
      model.step(pipe_valid, 1'b0);
      for (int k = 1; k < NR_XTS128; k++)
      edges_expected[k] += longint'(gate_open || model.loads[k]);
      if (pipe_valid) begin
        line.bypass = pipe_bypass;
        line.side   = pipe_side;
        for (int b = 0; b < PIPE_LANES; b++) begin
          dpi_aes_encrypt(key, 4, plain[b], model_out);
          line.state[b] = pipe_bypass ? plain[b] : model_out;
        end
        expected.push_back(line);
        lines++;
      end
      @(negedge clk);
      cycle++;
    end
    if (lines < 2000) fail($sformatf("only %0d lines", lines));
    $display("%0d lines through the AES-128 pipe", lines);
    for (int k = 1; k < NR_XTS128; k++) begin
      if (gate_edges[stage_gate[k]] - edges_base[k] != edges_expected[k]) begin
        fail($sformatf(
             "register %0d: %0d edges, %0d expected",
             k,
             gate_edges[stage_gate[k]] - edges_base[k],
             edges_expected[k]
             ));
      end
    end
    if (gated_cycles < 1000) fail("gating was on in too few cycles");
    $display("edges as expected at %0d gates, gating on in %0d cycles, twin open by %s",
             NR_XTS128 - 1, gated_cycles, twin_test_en ? "i_test_en" : "i_gate_open");
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "aes_fips";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    checks = 0;
    case (test_name)
      "aes_gf_products": test_gf_products();
      "aes_sbox": test_sbox();
      "aes_fips": test_fips();
      "aes_pipe128", "aes_pipe128_cg_toggle": test_pipe128();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    $display("%0d checks", checks);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #1ms;
    fail("watchdog");
  end

endmodule
