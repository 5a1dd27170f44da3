// One inverse AES round of a line as two half-round stages, with its reverse key schedule step.
module ime_aes_dec_round
  import ime_pkg::*;
  import ime_aes_pkg::*;
#(
    parameter int ROUND = 1
) (
    // SUB HALF (InvShiftRows, InvSubBytes, key schedule step)
    input  logic       i_sub_xts256,
    input  logic       i_sub_bypass,
    input  line_data_t i_sub_data,
    input  key_t       i_sub_key,
    output line_data_t o_sub_data,
    output key_t       o_sub_key,

    // MIX HALF (round key and InvMixColumns, or the last key and the tweaks)
    input  logic       i_mix_xts256,
    input  logic       i_mix_bypass,
    input  line_data_t i_mix_data,
    input  block_t     i_mix_key,
    input  block_t     i_mix_tweak,   // T0
    output line_data_t o_mix_data
);

  localparam bit NK4_LIVE = ROUND <= NR_XTS128;
  localparam bit NK8_STEP = ROUND >= 2;
  localparam bit NK8_ROTATE = (ROUND % 2) == 0;
  localparam logic [3:0] NK4_RCON_INDEX = 4'(NR_XTS128 + 1 - ROUND);
  localparam logic [3:0] NK8_RCON_INDEX = 4'((NR_XTS256 + 2 - ROUND) / 2);

  logic   sub_active;
  block_t first_key;
  logic   mix_active;
  logic   last_half;
  block_t tweaks     [BLOCKS];

  // SUB HALF
  // Round 1 also adds the first round key, the last four words of the schedule.
  always_comb begin
    o_sub_data = i_sub_data;
    o_sub_key  = i_sub_key;
    sub_active = !i_sub_bypass && (i_sub_xts256 || NK4_LIVE);
    first_key  = '0;
    if (ROUND == 1) first_key = i_sub_xts256 ? i_sub_key[255:128] : i_sub_key[127:0];

    if (sub_active) begin
      for (int j = 0; j < BLOCKS; j++) begin
        o_sub_data[BLOCK_W*j+:BLOCK_W] = dec_round_sub(i_sub_data[BLOCK_W*j+:BLOCK_W] ^ first_key);
      end
      if (i_sub_xts256 && NK8_STEP) begin
        o_sub_key = key_reverse_step(i_sub_key, 1'b1, NK8_ROTATE, rcon(NK8_RCON_INDEX));
      end else if (!i_sub_xts256 && NK4_LIVE) begin
        o_sub_key = key_reverse_step(i_sub_key, 1'b0, 1'b1, rcon(NK4_RCON_INDEX));
      end
    end
  end

  // MIX HALF
  always_comb begin
    o_mix_data = i_mix_data;
    mix_active = !i_mix_bypass && (i_mix_xts256 || NK4_LIVE);
    last_half  = i_mix_xts256 ? (ROUND == NR_XTS256) : (ROUND == NR_XTS128);

    tweaks[0]  = i_mix_tweak;
    for (int j = 1; j < BLOCKS; j++) tweaks[j] = xts_double(tweaks[j-1]);

    if (mix_active && last_half) begin
      for (int j = 0; j < BLOCKS; j++) begin
        o_mix_data[BLOCK_W*j+:BLOCK_W] = i_mix_data[BLOCK_W*j+:BLOCK_W] ^ i_mix_key ^ tweaks[j];
      end
    end else if (mix_active) begin
      for (int j = 0; j < BLOCKS; j++) begin
        o_mix_data[BLOCK_W*j+:BLOCK_W] = dec_round_mix(i_mix_data[BLOCK_W*j+:BLOCK_W], i_mix_key);
      end
    end
  end

endmodule
