// One AES encrypt round with its forward key schedule step, shared by every encrypt pipe.
module ime_aes_enc_round
  import ime_pkg::*;
  import ime_aes_pkg::*;
#(
    parameter int LANES  = 1,
    parameter int ROUND  = 1,
    parameter bit AES256 = 1'b1  // XTS-256 lines pass through, else XTS-128 alone
) (
    // ROUND IN
    // The mode is unused where one key size alone passes, and the final round of an XTS-256
    // line reads only the upper four schedule words.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic               i_xts256,
    input logic               i_skip,    // bypass line or finished line, state unchanged
    input block_t [LANES-1:0] i_state,
    input key_t               i_window,  // last Nk schedule words, oldest in word 0
    /* verilator lint_on UNUSEDSIGNAL */

    // ROUND OUT
    output block_t [LANES-1:0] o_state,
    output key_t               o_window
);

  localparam int LAST = AES256 ? NR_XTS256 : NR_XTS128;
  localparam logic [3:0] NEXT = 4'(ROUND + 1);
  localparam logic ROTATE_256 = ((NEXT % 2) == 0);
  localparam byte_t RCON_128 = rcon(4'(ROUND));
  localparam byte_t RCON_256 = rcon(4'(NEXT / 2));

  block_t round_key;

  // KEY SCHEDULE STEP
  // Only XTS-256 lines compute past round NR_XTS128, so the later rounds build the Nk = 8
  // step alone.
  if (!AES256) begin : g_short_only
    assign o_window = key_forward_step(i_window, 1'b0, 1'b1, RCON_128);
  end else if (ROUND <= NR_XTS128) begin : g_both_modes
    assign o_window = key_forward_step(
        i_window, i_xts256, i_xts256 ? ROTATE_256 : 1'b1, i_xts256 ? RCON_256 : RCON_128
    );
  end else if (ROUND < NR_XTS256) begin : g_long_only
    assign o_window = key_forward_step(i_window, 1'b1, ROTATE_256, RCON_256);
  end else begin : g_final
    assign o_window = {128'h0, i_window[255:128]};
  end

  assign round_key = o_window[127:0];

  // LANES
  // Round NR_XTS128 of the long pipe shares SubBytes and ShiftRows between the full and the
  // final round.
  for (genvar b = 0; b < LANES; b++) begin : g_lane
    block_t shifted;
    block_t round_out;

    assign shifted = shift_rows(sub_bytes(i_state[b]));
    if (ROUND == LAST) begin : g_final_round
      assign round_out = shifted ^ round_key;
    end else if (ROUND == NR_XTS128) begin : g_either_round
      assign round_out = (i_xts256 ? mix_columns(shifted) : shifted) ^ round_key;
    end else begin : g_full_round
      assign round_out = mix_columns(shifted) ^ round_key;
    end
    assign o_state[b] = i_skip ? i_state[b] : round_out;
  end

endmodule
