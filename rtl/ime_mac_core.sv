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
    input line_data_t              i_line,   // ciphertext
    input block_t                  i_h,
    input block_t                  i_km,
    input block_t                  i_bind,
    input logic       [SIDE_W-1:0] i_side,

    // MAC OUT, MAC_LATENCY cycles later
    output logic              o_valid,
    output logic [ MAC_W-1:0] o_mac,
    output logic [SIDE_W-1:0] o_side
);

  typedef struct packed {
    block_t            c0h;
    block_t            c1;
    block_t            c2h;
    block_t            c3;
    block_t            h2;
    block_t            h4;
    block_t            tail;  // L.H xor B xor Km
    block_t            km;
    logic [SIDE_W-1:0] side;
  } inner_t;

  typedef struct packed {
    block_t            outer0;
    block_t            outer1;
    block_t            tail;
    block_t            km;
    logic [SIDE_W-1:0] side;
  } outer_t;

  typedef struct packed {
    block_t            state;  // S xor B xor Km, AES input after round key 0
    block_t            km;
    logic [SIDE_W-1:0] side;
  } folded_t;

  block_t  [BLOCKS-1:0] blocks;
  logic                 inner_valid_r;
  inner_t               inner_r;
  block_t               c0h;
  block_t               c2h;
  block_t               h2;
  block_t               h4;
  block_t               lh;
  logic                 outer_valid_r;
  outer_t               outer_r;
  block_t               outer0;
  block_t               outer1;
  logic                 folded_valid_r;
  folded_t              folded_r;
  logic                 exit_valid;
  logic                 exit_bypass;
  block_t  [       0:0] exit_state;
  logic    [SIDE_W-1:0] exit_side;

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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) inner_valid_r <= 1'b0;
    else inner_valid_r <= i_valid;
  end

  always_ff @(posedge i_clk) begin
    inner_r.c0h  <= c0h;
    inner_r.c1   <= blocks[1];
    inner_r.c2h  <= c2h;
    inner_r.c3   <= blocks[3];
    inner_r.h2   <= h2;
    inner_r.h4   <= h4;
    inner_r.tail <= lh ^ i_bind ^ i_km;
    inner_r.km   <= i_km;
    inner_r.side <= i_side;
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) outer_valid_r <= 1'b0;
    else outer_valid_r <= inner_valid_r;
  end

  always_ff @(posedge i_clk) begin
    outer_r.outer0 <= outer0;
    outer_r.outer1 <= outer1;
    outer_r.tail   <= inner_r.tail;
    outer_r.km     <= inner_r.km;
    outer_r.side   <= inner_r.side;
  end

  // STAGE 3: FOLD, BINDING AND WHITENING
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) folded_valid_r <= 1'b0;
    else folded_valid_r <= outer_valid_r;
  end

  always_ff @(posedge i_clk) begin
    folded_r.state <= outer_r.outer0 ^ outer_r.outer1 ^ outer_r.tail;
    folded_r.km    <= outer_r.km;
    folded_r.side  <= outer_r.side;
  end

  // AES-128 UNDER Km
  ime_aes_enc_pipe #(
      .LANES (1),
      .SIDE_W(SIDE_W),
      .AES256(1'b0)
  ) u_aes (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_gate_open(i_gate_open),
      .i_test_en(i_test_en),
      .i_valid(folded_valid_r),
      .i_xts256(1'b0),
      .i_bypass(1'b0),
      .i_state(folded_r.state),
      .i_key({128'h0, folded_r.km}),
      .i_side(folded_r.side),
      // verilator lint_off PINCONNECTEMPTY
      .o_soon_valid(),
      .o_soon_side(),
      // verilator lint_on PINCONNECTEMPTY
      .o_exit_valid(exit_valid),
      .o_exit_bypass(exit_bypass),
      .o_exit_state(exit_state),
      .o_exit_side(exit_side)
  );

  // OUTPUT
  // The MAC is the first four bytes of the AES output.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_valid <= 1'b0;
    else o_valid <= exit_valid;
  end

  always_ff @(posedge i_clk) begin
    o_mac  <= exit_state[0][MAC_W-1:0];
    o_side <= exit_side;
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
`endif

endmodule
