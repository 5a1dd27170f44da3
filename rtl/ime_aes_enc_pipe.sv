// AES encrypt pipe, one round per stage, with its key schedule beside the data and an early tap.
module ime_aes_enc_pipe
  import ime_pkg::*;
  import ime_aes_pkg::*;
#(
    parameter int LANES = 1,
    parameter int SIDE_W = 8,
    parameter bit AES256 = 1'b1  // 14 stages with the XTS-128 tap, else 10 stages for XTS-128 alone
) (
    input logic i_clk,
    input logic i_rst_n,

    // CLOCK GATING
    input logic i_gate_open,  // every gate open: reset or gating disabled
    input logic i_test_en,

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

  localparam int STAGES = AES256 ? NR_XTS256 : NR_XTS128;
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
  logic   [  STAGES:1]            valid_in;
  stage_t [  STAGES:1]            stage_in;
  stage_t [  STAGES:1]            stage_out;
  logic   [STAGES-1:1]            valid_r;
  stage_t [STAGES-1:1]            stage_r;
  block_t [  STAGES:1][LANES-1:0] state_next;
  key_t   [  STAGES:1]            window_next;
  logic                           late_exit;
  logic                           early_exit;

  assign valid_in[1] = i_valid;
  assign stage_in[1] = '{
          xts256: AES256 && i_xts256,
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
    ime_aes_enc_round #(
        .LANES (LANES),
        .ROUND (r),
        .AES256(AES256)
    ) u_round (
        .i_xts256(stage_in[r].xts256),
        .i_skip  (stage_in[r].bypass || stage_in[r].done),
        .i_state (stage_in[r].state),
        .i_window(stage_in[r].window),
        .o_state (state_next[r]),
        .o_window(window_next[r])
    );

    always_comb begin
      stage_out[r] = stage_in[r];
      stage_out[r].window = window_next[r];
      stage_out[r].done = stage_in[r].done || (r >= TAP && !stage_in[r].xts256);
      stage_out[r].state = state_next[r];
    end
  end

  // EXIT SELECTION
  // A line in the last register always leaves, so an XTS-128 line at the tap leaves early only
  // when that slot is empty and otherwise rides on unchanged.
  assign late_exit = valid_r[STAGES-1];
  if (AES256) begin : g_tap_exit
    assign early_exit = valid_r[TAP-1] && !stage_r[TAP-1].xts256 && !late_exit;

    assign o_exit_bypass = late_exit ? stage_out[STAGES].bypass : stage_out[TAP].bypass;
    assign o_exit_state = late_exit ? stage_out[STAGES].state : stage_out[TAP].state;
    assign o_exit_side = late_exit ? stage_out[STAGES].side : stage_out[TAP].side;

    assign o_soon_valid = valid_r[STAGES-2] || (valid_r[TAP-2] && !stage_r[TAP-2].xts256);
    assign o_soon_side = valid_r[STAGES-2] ? stage_r[STAGES-2].side : stage_r[TAP-2].side;
  end else begin : g_last_exit
    assign early_exit = 1'b0;

    assign o_exit_bypass = stage_out[STAGES].bypass;
    assign o_exit_state = stage_out[STAGES].state;
    assign o_exit_side = stage_out[STAGES].side;

    assign o_soon_valid = valid_r[STAGES-2];
    assign o_soon_side = stage_r[STAGES-2].side;
  end
  assign o_exit_valid = late_exit || early_exit;

  // STAGE REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      for (int r = 1; r < STAGES; r++) valid_r[r] <= valid_in[r];
      if (AES256) valid_r[TAP] <= valid_in[TAP] && !early_exit;
    end
  end

  // A line that leaves at the tap never enters the register behind it, so that register's gate
  // stays shut for it.
  for (genvar r = 1; r < STAGES; r++) begin : g_stage
    logic   load;
    logic   gated_clk;
    stage_t held_r;

    if (AES256 && r == TAP) begin : g_after_tap
      assign load = valid_in[r] && !early_exit;
    end else begin : g_in_line
      assign load = valid_in[r];
    end

    ime_clock_gate u_gate (
        .i_clk(i_clk),
        .i_en(load || i_gate_open),
        .i_test_en(i_test_en),
        .o_gclk(gated_clk)
    );

    always_ff @(posedge gated_clk) begin
      held_r <= stage_out[r];
    end

    assign stage_r[r] = held_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  int                occupancy;
  int                occupancy_expected_r;
  logic              soon_valid_r;
  logic [SIDE_W-1:0] soon_side_r;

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

  a_no_line_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occupancy == occupancy_expected_r);

  a_soon_then_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      soon_valid_r |-> o_exit_valid && (o_exit_side == soon_side_r));

  a_exit_was_soon :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_exit_valid |-> soon_valid_r);

  if (AES256) begin : g_tap_checks
    logic tap_ready;

    assign tap_ready = valid_r[TAP-1] && !stage_r[TAP-1].xts256;

    a_tap_rides_when_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        tap_ready && valid_r[STAGES-1] |=> valid_r[TAP] && stage_r[TAP].done);

    a_tap_leaves_when_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        tap_ready && !valid_r[STAGES-1] |=> !valid_r[TAP]);

    a_past_tap_long_or_done :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[TAP] |-> (stage_r[TAP].xts256 != stage_r[TAP].done));
  end else begin : g_short_checks
    a_short_only :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !i_xts256);
  end
`endif

endmodule
