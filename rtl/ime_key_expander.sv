// Iterative forward key expansion to the decryption start words.
module ime_key_expander
  import ime_pkg::*;
  import ime_aes_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_window_clk,  // gated, must rise in reset and while i_start, i_clear or o_busy
    input  logic i_start,
    input  logic i_clear,   // wipe every key bit held
    input  key_t i_key,     // key byte b on bits [8b+7:8b]
    input  logic i_xts256,  // Nk = 8, else Nk = 4 on bits [127:0]
    output logic o_busy,
    output logic o_done,    // pulse, o_dec_key valid until i_clear or the next start
    output key_t o_dec_key  // last Nk schedule words in order, Nk = 4 on bits [127:0]
);

  localparam int STEP_CNT_W = 4;
  localparam logic [STEP_CNT_W-1:0] STEPS_NK4 = 4'd10;  // words 4..43
  localparam logic [STEP_CNT_W-1:0] STEPS_NK8 = 4'd13;  // words 8..59

  key_t                   window_r;
  key_t                   window_nxt;
  logic                   xts256_r;
  logic                   xts256_nxt;
  logic                   rotate_r;
  logic                   rotate_nxt;
  byte_t                  rcon_r;
  byte_t                  rcon_nxt;
  logic  [STEP_CNT_W-1:0] steps_left_r;
  logic  [STEP_CNT_W-1:0] steps_left_nxt;
  logic                   busy_r;
  logic                   busy_nxt;
  logic                   done_r;
  logic                   done_nxt;

  // EXPANSION STEP
  // A start in the same cycle as a clear wins, because loading the new key overwrites
  // every old key bit anyway and the start must not be lost.
  always_comb begin
    window_nxt     = window_r;
    xts256_nxt     = xts256_r;
    rotate_nxt     = rotate_r;
    rcon_nxt       = rcon_r;
    steps_left_nxt = steps_left_r;
    busy_nxt       = busy_r;
    done_nxt       = 1'b0;

    if (i_start) begin
      window_nxt     = i_xts256 ? i_key : {128'h0, i_key[127:0]};
      xts256_nxt     = i_xts256;
      rotate_nxt     = 1'b1;
      rcon_nxt       = 8'h01;
      steps_left_nxt = i_xts256 ? STEPS_NK8 : STEPS_NK4;
      busy_nxt       = 1'b1;
    end else if (i_clear) begin
      window_nxt     = '0;
      xts256_nxt     = 1'b0;
      rotate_nxt     = 1'b0;
      rcon_nxt       = '0;
      steps_left_nxt = '0;
      busy_nxt       = 1'b0;
    end else if (busy_r) begin
      window_nxt     = key_forward_step(window_r, xts256_r, rotate_r, rcon_r);
      rotate_nxt     = !xts256_r || !rotate_r;
      rcon_nxt       = rotate_r ? xtime(rcon_r) : rcon_r;
      steps_left_nxt = steps_left_r - 1'b1;
      busy_nxt       = steps_left_r != 4'd1;
      done_nxt       = steps_left_r == 4'd1;
    end
  end

  // REGISTERS
  always_ff @(posedge i_window_clk) begin
    if (!i_rst_n) begin
      window_r <= '0;
      xts256_r <= 1'b0;
      rotate_r <= 1'b0;
      rcon_r   <= '0;
    end else begin
      window_r <= window_nxt;
      xts256_r <= xts256_nxt;
      rotate_r <= rotate_nxt;
      rcon_r   <= rcon_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      steps_left_r <= '0;
      busy_r       <= 1'b0;
      done_r       <= 1'b0;
    end else begin
      steps_left_r <= steps_left_nxt;
      busy_r       <= busy_nxt;
      done_r       <= done_nxt;
    end
  end

  assign o_busy    = busy_r;
  assign o_done    = done_r;
  assign o_dec_key = window_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_done_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> !o_busy);

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);

  a_step_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy_r |-> (steps_left_r != '0) && (steps_left_r <= (xts256_r ? STEPS_NK8 : STEPS_NK4)));

  a_clear_wipes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_clear && !i_start) |=> (o_dec_key == '0) && !o_busy);
`endif

endmodule
