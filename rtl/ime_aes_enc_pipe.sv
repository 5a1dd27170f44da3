// AES encrypt pipe, one round per stage, with its key schedule beside the data and an early tap.
module ime_aes_enc_pipe
  import ime_pkg::*;
  import ime_aes_pkg::*;
#(
    parameter int LANES  = 1,
    parameter int SIDE_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // ENTRY (state already whitened with round key 0, round 1 runs in this cycle)
    input logic                i_valid,
    input logic                i_xts256,
    input logic                i_bypass,
    input block_t [ LANES-1:0] i_state,
    input key_t                i_key,
    input logic   [SIDE_W-1:0] i_side,

    // EXIT NEXT CYCLE
    output logic              o_soon_valid,
    output logic [SIDE_W-1:0] o_soon_side,

    // EXIT (result of the final round, combinational)
    output logic                o_exit_valid,
    output logic                o_exit_bypass,
    output block_t [ LANES-1:0] o_exit_state,
    output logic   [SIDE_W-1:0] o_exit_side
);

  localparam int STAGES = NR_XTS256;
  localparam int TAP = NR_XTS128;

  typedef struct packed {
    logic               xts256;
    logic               bypass;
    logic               done;    // finished at the tap, riding to the end
    block_t [LANES-1:0] state;
    key_t               window;  // last Nk schedule words, oldest in word 0
    logic [SIDE_W-1:0]  side;
  } stage_t;

  // ROUND INPUTS, OUTPUTS AND REGISTERS
  logic   [  STAGES:1] valid_in;
  stage_t [  STAGES:1] stage_in;
  stage_t [  STAGES:1] stage_out;
  logic   [STAGES-1:1] valid_r;
  stage_t [STAGES-1:1] stage_r;
  logic                late_exit;
  logic                early_exit;

  assign valid_in[1] = i_valid;
  assign stage_in[1] = '{
          xts256: i_xts256,
          bypass: i_bypass,
          done: 1'b0,
          state: i_state,
          window: i_key,
          side: i_side
      };

  for (genvar r = 2; r <= STAGES; r++) begin : g_link
    assign valid_in[r] = valid_r[r-1];
    assign stage_in[r] = stage_r[r-1];
  end

  // ROUNDS
  for (genvar r = 1; r <= STAGES; r++) begin : g_round
    localparam logic [3:0] ROUND = 4'(r);
    localparam logic [3:0] NEXT = 4'(r + 1);
    localparam logic ROTATE_256 = (((r + 1) % 2) == 0);
    localparam byte_t RCON_128 = rcon(ROUND);
    localparam byte_t RCON_256 = rcon(4'(NEXT / 2));

    key_t               window_next;
    block_t             round_key;
    block_t [LANES-1:0] state_next;
    logic               compute;

    // Only XTS-256 lines compute past the tap, so the later stages build the Nk = 8 step alone.
    if (r <= TAP) begin : g_both_modes
      assign window_next = key_forward_step(
          stage_in[r].window,
          stage_in[r].xts256,
          stage_in[r].xts256 ? ROTATE_256 : 1'b1,
          stage_in[r].xts256 ? RCON_256 : RCON_128
      );
    end else if (r < STAGES) begin : g_long_only
      assign window_next = key_forward_step(stage_in[r].window, 1'b1, ROTATE_256, RCON_256);
    end else begin : g_final
      assign window_next = {128'h0, stage_in[r].window[255:128]};
    end

    assign round_key = window_next[127:0];
    assign compute   = !stage_in[r].bypass && !stage_in[r].done;

    // The tap stage shares SubBytes and ShiftRows between the full and the final round.
    for (genvar b = 0; b < LANES; b++) begin : g_lane
      block_t shifted;
      block_t round_out;

      assign shifted = shift_rows(sub_bytes(stage_in[r].state[b]));
      if (r == STAGES) begin : g_final_round
        assign round_out = shifted ^ round_key;
      end else if (r == TAP) begin : g_either_round
        assign round_out = (stage_in[r].xts256 ? mix_columns(shifted) : shifted) ^ round_key;
      end else begin : g_full_round
        assign round_out = mix_columns(shifted) ^ round_key;
      end
      assign state_next[b] = compute ? round_out : stage_in[r].state[b];
    end

    always_comb begin
      stage_out[r] = stage_in[r];
      stage_out[r].window = window_next;
      stage_out[r].done = stage_in[r].done || (r >= TAP && !stage_in[r].xts256);
      stage_out[r].state = state_next;
    end
  end

  // EXIT SELECTION
  // A line in the last register always leaves, so an XTS-128 line at the tap leaves early only
  // when that slot is empty and otherwise rides on unchanged.
  assign late_exit = valid_r[STAGES-1];
  assign early_exit = valid_r[TAP-1] && !stage_r[TAP-1].xts256 && !late_exit;

  assign o_exit_valid = late_exit || early_exit;
  assign o_exit_bypass = late_exit ? stage_out[STAGES].bypass : stage_out[TAP].bypass;
  assign o_exit_state = late_exit ? stage_out[STAGES].state : stage_out[TAP].state;
  assign o_exit_side = late_exit ? stage_out[STAGES].side : stage_out[TAP].side;

  assign o_soon_valid = valid_r[STAGES-2] || (valid_r[TAP-2] && !stage_r[TAP-2].xts256);
  assign o_soon_side = valid_r[STAGES-2] ? stage_r[STAGES-2].side : stage_r[TAP-2].side;

  // STAGE REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      for (int r = 1; r < STAGES; r++) valid_r[r] <= valid_in[r];
      valid_r[TAP] <= valid_in[TAP] && !early_exit;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 1; r < STAGES; r++) stage_r[r] <= stage_out[r];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic              tap_ready;
  int                occupancy;
  int                occupancy_expected_r;
  logic              soon_valid_r;
  logic [SIDE_W-1:0] soon_side_r;

  assign tap_ready = valid_r[TAP-1] && !stage_r[TAP-1].xts256;
  assign occupancy = $countones(valid_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occupancy_expected_r <= 0;
      soon_valid_r <= 1'b0;
    end else begin
      occupancy_expected_r <= occupancy + int'(i_valid) - int'(o_exit_valid);
      soon_valid_r <= o_soon_valid;
    end
    soon_side_r <= o_soon_side;
  end

  a_tap_rides_when_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tap_ready && valid_r[STAGES-1] |=> valid_r[TAP] && stage_r[TAP].done);

  a_tap_leaves_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tap_ready && !valid_r[STAGES-1] |=> !valid_r[TAP]);

  a_past_tap_long_or_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[TAP] |-> (stage_r[TAP].xts256 != stage_r[TAP].done));

  a_no_line_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occupancy == occupancy_expected_r);

  a_soon_then_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      soon_valid_r |-> o_exit_valid && (o_exit_side == soon_side_r));

  a_exit_was_soon :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_exit_valid |-> soon_valid_r);
`endif

endmodule
