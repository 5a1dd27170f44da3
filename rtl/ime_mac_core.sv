// Line MAC pipe: GHASH of the ciphertext in three stages, then AES-128 under Km in ten.
module ime_mac_core
  import ime_pkg::*;
  import ime_ghash_pkg::*;
#(
    parameter int SIDE_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // CLOCK GATING
    input logic i_gate_open,  // every gate open: reset or gating disabled
    input logic i_test_en,

    // LINE IN (every input from flops or a RAM output)
    input logic                    i_valid,
    input logic                    i_check,  // line needs its MAC
    input line_data_t              i_line,   // ciphertext
    input block_t                  i_h,
    input block_t                  i_km,
    input block_t                  i_bind,
    input logic       [SIDE_W-1:0] i_side,

    // MAC OUT, MAC_LATENCY cycles later
    output logic              o_valid,
    output logic [ MAC_W-1:0] o_mac,    // only for a line with i_check
    output logic [SIDE_W-1:0] o_side
);

  localparam int AES_REGS = NR_XTS128 - 1;

  // Every stage has a side bank, loaded by each line, and a data bank, loaded by a checked line
  typedef struct packed {
    logic              check;
    logic [SIDE_W-1:0] side;
  } side_t;

  typedef struct packed {
    block_t c0h;
    block_t c1;
    block_t c2h;
    block_t c3;
    block_t h2;
    block_t h4;
    block_t tail;  // L.H xor B xor Km
    block_t km;
  } inner_t;

  typedef struct packed {
    block_t outer0;
    block_t outer1;
    block_t tail;
    block_t km;
  } outer_t;

  typedef struct packed {
    block_t state;  // S xor B xor Km, AES input after round key 0
    block_t km;
  } folded_t;

  block_t  [BLOCKS-1:0] blocks;
  logic                 inner_valid_r;
  side_t                inner_side_r;
  inner_t               inner_r;
  block_t               c0h;
  block_t               c2h;
  block_t               h2;
  block_t               h4;
  block_t               lh;
  logic                 outer_valid_r;
  side_t                outer_side_r;
  outer_t               outer_r;
  block_t               outer0;
  block_t               outer1;
  logic                 folded_valid_r;
  side_t                folded_side_r;
  folded_t              folded_r;
  logic    [AES_REGS:1] chain_valid_r;
  side_t   [AES_REGS:1] chain_side;
  logic                 exit_valid;
  logic                 exit_bypass;
  block_t  [       0:0] exit_state;

  logic                 inner_side_gclk;
  logic                 inner_data_gclk;
  logic                 outer_side_gclk;
  logic                 outer_data_gclk;
  logic                 folded_side_gclk;
  logic                 folded_data_gclk;
  logic                 output_side_gclk;
  logic                 output_data_gclk;

  assign blocks = i_line;

  // STAGE 1: C0.H, C2.H, H^2, H^4, L.H
  ime_ghash_mul u_c0h (
      .i_a      (blocks[0]),
      .i_b      (i_h),
      .o_product(c0h)
  );

  ime_ghash_mul u_c2h (
      .i_a      (blocks[2]),
      .i_b      (i_h),
      .o_product(c2h)
  );

  // Squares and the product with the constant length block are fixed XOR networks.
  ime_ghash_map #(
      .EXPONENT(2)
  ) u_h2 (
      .i_value(i_h),
      .o_value(h2)
  );

  ime_ghash_map #(
      .EXPONENT(4)
  ) u_h4 (
      .i_value(i_h),
      .o_value(h4)
  );

  ime_ghash_map #(
      .FACTOR(MAC_LENGTH_BLOCK)
  ) u_lh (
      .i_value(i_h),
      .o_value(lh)
  );

  ime_clock_gate u_gate_inner_side (
      .i_clk(i_clk),
      .i_en(i_valid || i_gate_open),
      .i_test_en(i_test_en),
      .o_gclk(inner_side_gclk)
  );

  ime_clock_gate u_gate_inner_data (
      .i_clk(i_clk),
      .i_en((i_valid && i_check) || i_gate_open),
      .i_test_en(i_test_en),
      .o_gclk(inner_data_gclk)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) inner_valid_r <= 1'b0;
    else inner_valid_r <= i_valid;
  end

  always_ff @(posedge inner_side_gclk) begin
    inner_side_r.check <= i_check;
    inner_side_r.side  <= i_side;
  end

  always_ff @(posedge inner_data_gclk) begin
    inner_r.c0h  <= c0h;
    inner_r.c1   <= blocks[1];
    inner_r.c2h  <= c2h;
    inner_r.c3   <= blocks[3];
    inner_r.h2   <= h2;
    inner_r.h4   <= h4;
    inner_r.tail <= lh ^ i_bind ^ i_km;
    inner_r.km   <= i_km;
  end

  // STAGE 2: OUTER PRODUCTS
  ime_ghash_mul u_outer0 (
      .i_a      (inner_r.c0h ^ inner_r.c1),
      .i_b      (inner_r.h4),
      .o_product(outer0)
  );

  ime_ghash_mul u_outer1 (
      .i_a      (inner_r.c2h ^ inner_r.c3),
      .i_b      (inner_r.h2),
      .o_product(outer1)
  );

  ime_clock_gate u_gate_outer_side (
      .i_clk(i_clk),
      .i_en(inner_valid_r || i_gate_open),
      .i_test_en(i_test_en),
      .o_gclk(outer_side_gclk)
  );

  ime_clock_gate u_gate_outer_data (
      .i_clk(i_clk),
      .i_en((inner_valid_r && inner_side_r.check) || i_gate_open),
      .i_test_en(i_test_en),
      .o_gclk(outer_data_gclk)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) outer_valid_r <= 1'b0;
    else outer_valid_r <= inner_valid_r;
  end

  always_ff @(posedge outer_side_gclk) begin
    outer_side_r <= inner_side_r;
  end

  always_ff @(posedge outer_data_gclk) begin
    outer_r.outer0 <= outer0;
    outer_r.outer1 <= outer1;
    outer_r.tail   <= inner_r.tail;
    outer_r.km     <= inner_r.km;
  end

  // STAGE 3: FOLD, BINDING AND WHITENING
  ime_clock_gate u_gate_folded_side (
      .i_clk(i_clk),
      .i_en(outer_valid_r || i_gate_open),
      .i_test_en(i_test_en),
      .o_gclk(folded_side_gclk)
  );

  ime_clock_gate u_gate_folded_data (
      .i_clk(i_clk),
      .i_en((outer_valid_r && outer_side_r.check) || i_gate_open),
      .i_test_en(i_test_en),
      .o_gclk(folded_data_gclk)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) folded_valid_r <= 1'b0;
    else folded_valid_r <= outer_valid_r;
  end

  always_ff @(posedge folded_side_gclk) begin
    folded_side_r <= outer_side_r;
  end

  always_ff @(posedge folded_data_gclk) begin
    folded_r.state <= outer_r.outer0 ^ outer_r.outer1 ^ outer_r.tail;
    folded_r.km    <= outer_r.km;
  end

  // AES-128 UNDER Km
  // Only checked lines enter the AES pipe, so its stage gates stay shut for the others. The side
  // fields of every line run in a chain of the same depth beside it, which keeps the output
  // in the cycle MAC_LATENCY after the input for every line.
  ime_aes_enc_pipe #(
      .LANES (1),
      .SIDE_W(1),
      .AES256(1'b0)
  ) u_aes (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_gate_open(i_gate_open),
      .i_test_en(i_test_en),
      .i_valid(folded_valid_r && folded_side_r.check),
      .i_xts256(1'b0),
      .i_bypass(1'b0),
      .i_state(folded_r.state),
      .i_key({128'h0, folded_r.km}),
      .i_side(1'b0),
      // verilator lint_off PINCONNECTEMPTY
      .o_soon_valid(),
      .o_soon_side(),
      .o_exit_side(),
      // verilator lint_on PINCONNECTEMPTY
      .o_exit_valid(exit_valid),
      .o_exit_bypass(exit_bypass),
      .o_exit_state(exit_state)
  );

  // SIDE CHAIN
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) chain_valid_r <= '0;
    else chain_valid_r <= {chain_valid_r[AES_REGS-1:1], folded_valid_r};
  end

  for (genvar k = 1; k <= AES_REGS; k++) begin : g_chain
    logic  load;
    side_t side_in;
    logic  gclk;
    side_t side_r;

    assign load    = k == 1 ? folded_valid_r : chain_valid_r[k-1];
    assign side_in = k == 1 ? folded_side_r : chain_side[k-1];

    ime_clock_gate u_gate_side (
        .i_clk(i_clk),
        .i_en(load || i_gate_open),
        .i_test_en(i_test_en),
        .o_gclk(gclk)
    );

    always_ff @(posedge gclk) begin
      side_r <= side_in;
    end

    assign chain_side[k] = side_r;
  end

  // OUTPUT
  // The MAC is the first four bytes of the AES output.
  ime_clock_gate u_gate_output_side (
      .i_clk(i_clk),
      .i_en(chain_valid_r[AES_REGS] || i_gate_open),
      .i_test_en(i_test_en),
      .o_gclk(output_side_gclk)
  );

  ime_clock_gate u_gate_output_data (
      .i_clk(i_clk),
      .i_en(exit_valid || i_gate_open),
      .i_test_en(i_test_en),
      .o_gclk(output_data_gclk)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_valid <= 1'b0;
    else o_valid <= chain_valid_r[AES_REGS];
  end

  always_ff @(posedge output_side_gclk) begin
    o_side <= chain_side[AES_REGS].side;
  end

  always_ff @(posedge output_data_gclk) begin
    o_mac <= exit_state[0][MAC_W-1:0];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [MAC_LATENCY-1:0] valid_history_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_history_r <= '0;
    else valid_history_r <= {valid_history_r[MAC_LATENCY-2:0], i_valid};
  end

  a_fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid == valid_history_r[MAC_LATENCY-1]);

  a_aes_never_bypassed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exit_valid |-> !exit_bypass);

  a_aes_beside_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      exit_valid == (chain_valid_r[AES_REGS] && chain_side[AES_REGS].check));
`endif

endmodule
