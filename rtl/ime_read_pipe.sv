// Inverse AES pipeline for one line: four lanes, a shared reverse key schedule and the XTS-128 tap.
module ime_read_pipe
  import ime_pkg::*;
  import ime_aes_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // CLOCK GATING
    input logic i_gate_open,  // every gate open: reset or gating disabled
    input logic i_test_en,

    // LINE IN, KEY AND TWEAK ALIGNED
    input logic       i_valid,
    input rd_tag_t    i_tag,
    input logic       i_err,
    input cipher_e    i_cipher,
    input line_data_t i_data,    // ciphertext already XORed with T0..T3
    input block_t     i_tweak,   // T0
    input key_t       i_key,     // decryption start words

    // LINE THAT LEAVES IN THE NEXT CYCLE
    output logic    o_next_valid,
    output rd_tag_t o_next_tag,

    // PLAINTEXT OUT
    output logic       o_valid,
    output rd_tag_t    o_tag,
    output logic       o_err,
    output line_data_t o_data    // zero when o_err
);

  localparam int STAGES = 2 * NR_XTS256;
  localparam int TAP_STAGE = 2 * NR_XTS128;

  typedef struct packed {
    logic    valid;
    rd_tag_t tag;
    logic    err;
    logic    xts256;
    logic    bypass;
  } stage_ctrl_t;

  // Index 0 is the pipe input, index s the register behind stage s
  stage_ctrl_t ctrl_q     [STAGES+1];
  line_data_t  data_q     [STAGES+1];
  block_t      tweak_q    [STAGES+1];
  key_t        key_q      [STAGES+1];
  line_data_t  data_nxt   [1:STAGES];
  key_t        key_nxt    [1:STAGES];

  logic        take_early;
  logic        next_late;

  // INPUT
  assign ctrl_q[0] = '{
          valid: i_valid,
          tag: i_tag,
          err: i_err,
          xts256: i_cipher == CIPH_XTS256,
          bypass: i_cipher == CIPH_BYPASS
      };
  assign data_q[0] = i_data;
  assign tweak_q[0] = i_tweak;
  assign key_q[0] = i_key;

  // ROUNDS
  // Odd stages do InvShiftRows and InvSubBytes and step the key schedule back by four
  // words. Even stages add the round key and do InvMixColumns, or finish the line.
  for (genvar r = 1; r <= NR_XTS256; r++) begin : g_round
    ime_aes_dec_round #(
        .ROUND(r)
    ) u_round (
        .i_sub_xts256(ctrl_q[2*r-2].xts256),
        .i_sub_bypass(ctrl_q[2*r-2].bypass),
        .i_sub_data(data_q[2*r-2]),
        .i_sub_key(key_q[2*r-2]),
        .o_sub_data(data_nxt[2*r-1]),
        .o_sub_key(key_nxt[2*r-1]),
        .i_mix_xts256(ctrl_q[2*r-1].xts256),
        .i_mix_bypass(ctrl_q[2*r-1].bypass),
        .i_mix_data(data_q[2*r-1]),
        .i_mix_key(key_q[2*r-1][127:0]),
        .i_mix_tweak(tweak_q[2*r-1]),
        .o_mix_data(data_nxt[2*r])
    );

    assign key_nxt[2*r] = key_q[2*r-1];
  end

  // STAGE REGISTERS
  // The gate of each stage follows the valid that loads it, so a line that leaves at the tap does
  // not clock register TAP_STAGE + 1.
  for (genvar s = 1; s <= STAGES; s++) begin : g_stage
    stage_ctrl_t ctrl_in;
    logic        gclk;
    logic        valid_r;
    rd_tag_t     tag_r;
    logic        err_r;
    logic        xts256_r;
    logic        bypass_r;
    line_data_t  data_r;
    block_t      tweak_r;
    key_t        key_r;

    // XTS-128 lines that ride past the tap keep their place but are not processed again
    always_comb begin
      ctrl_in = ctrl_q[s-1];
      if (s == TAP_STAGE + 1) ctrl_in.valid = ctrl_q[s-1].valid && !take_early;
    end

    ime_clock_gate u_gate (
        .i_clk(i_clk),
        .i_en(ctrl_in.valid || i_gate_open),
        .i_test_en(i_test_en),
        .o_gclk(gclk)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) valid_r <= 1'b0;
      else valid_r <= ctrl_in.valid;
    end

    always_ff @(posedge gclk) begin
      tag_r    <= ctrl_in.tag;
      err_r    <= ctrl_in.err;
      xts256_r <= ctrl_in.xts256;
      bypass_r <= ctrl_in.bypass;
      data_r   <= data_nxt[s];
      tweak_r  <= tweak_q[s-1];
      key_r    <= key_nxt[s];
    end

    assign ctrl_q[s] = '{
            valid: valid_r,
            tag: tag_r,
            err: err_r,
            xts256: xts256_r,
            bypass: bypass_r
        };
    assign data_q[s] = data_r;
    assign tweak_q[s] = tweak_r;
    assign key_q[s] = key_r;
  end

  // OUTPUT AND EARLY TAP
  assign take_early = ctrl_q[TAP_STAGE].valid && !ctrl_q[TAP_STAGE].xts256 && !ctrl_q[STAGES].valid;

  always_comb begin
    o_valid = ctrl_q[STAGES].valid || take_early;
    if (take_early) begin
      o_tag  = ctrl_q[TAP_STAGE].tag;
      o_err  = ctrl_q[TAP_STAGE].err;
      o_data = ctrl_q[TAP_STAGE].err ? '0 : data_q[TAP_STAGE];
    end else begin
      o_tag  = ctrl_q[STAGES].tag;
      o_err  = ctrl_q[STAGES].err;
      o_data = ctrl_q[STAGES].err ? '0 : data_q[STAGES];
    end
  end

  // NEXT EXIT
  // The tap rule one stage earlier: the stage ahead of the last and the stage ahead of the tap
  // move on unchanged.
  assign next_late    = ctrl_q[STAGES-1].valid;
  assign o_next_valid = next_late || (ctrl_q[TAP_STAGE-1].valid && !ctrl_q[TAP_STAGE-1].xts256);
  assign o_next_tag   = next_late ? ctrl_q[STAGES-1].tag : ctrl_q[TAP_STAGE-1].tag;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_cipher_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> i_cipher inside {CIPH_BYPASS, CIPH_XTS128, CIPH_XTS256});

  a_tap_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(take_early && ctrl_q[STAGES].valid));

  a_next_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_next_valid |=> o_valid && (o_tag == $past(o_next_tag)));

  a_exit_announced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && $past(i_rst_n) |-> $past(o_next_valid));

  a_tap_not_xts256 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_early |-> !ctrl_q[TAP_STAGE].xts256);

  for (genvar s = 1; s < STAGES; s++) begin : g_no_loss
    if (s == TAP_STAGE) begin : g_tap
      a_rides_on :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (ctrl_q[s].valid && !take_early) |=> ctrl_q[s+1].valid);
    end else begin : g_plain
      a_moves_on :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ctrl_q[s].valid |=> ctrl_q[s+1].valid);
    end
  end
`endif

endmodule
