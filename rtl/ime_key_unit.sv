// Key command sequencer: staging, entropy draw, expansion and the bank switch.
module ime_key_unit
  import ime_pkg::*;
  import ime_aes_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // CLOCK GATING
    input logic i_cg_enable,  // CG_CTRL.ENABLE, registered here
    input logic i_test_en,

    // REGISTER ACCESS
    input  logic            i_kd_we,
    input  logic     [ 3:0] i_kd_idx,
    input  logic     [31:0] i_kd_wdata,
    output logic            o_kd_allowed,     // a KEY_DATA write is taken now
    input  logic            i_cmd_we,
    input  key_op_e         i_cmd_op,
    input  logic            i_cmd_xts256,
    input  logic            i_cmd_integrity,
    input  kid_t            i_cmd_kid,
    output logic            o_cmd_allowed,    // the presented command is taken now
    output key_sts_t        o_sts,
    output logic            o_done_pulse,

    // RE-KEY JOB
    input logic i_rekey_held,  // SRC and DST are held by a job
    input kid_t i_rekey_src,
    input kid_t i_rekey_dst,

    // ENTROPY
    input  logic             i_ent_valid,
    input  logic [ENT_W-1:0] i_ent_data,
    output logic             o_ent_ready,

    // KEY STORE
    input  logic     i_scrub_done,
    output logic     o_sw_req,
    output kid_t     o_sw_kid,
    output logic     o_sw_valid,
    output logic     o_sw_xts256,
    output logic     o_sw_integrity,
    output key_t     o_sw_k1,
    output key_t     o_sw_k2,
    output key_t     o_sw_k1d,
    output mac_key_t o_sw_mac,
    input  logic     i_sw_ack,
    input  logic     i_drain_done
);

  localparam int WORD_W = 32;
  localparam int HALF_WORDS = KEY_DATA_WORDS / 2;
  localparam int ENT_WORDS = ENT_W / WORD_W;

  // Words a mode uses: k1 in 0 to 7, k2 in 8 to 15, XTS-128 takes the low four of each
  localparam logic [KEY_DATA_WORDS-1:0] USED_XTS128 = 16'h0f0f;
  localparam logic [KEY_DATA_WORDS-1:0] USED_XTS256 = 16'hffff;

  typedef enum logic [2:0] {
    KU_IDLE,
    KU_START,   // waits for the scrub
    KU_DRAW,    // entropy words
    KU_CHECK,
    KU_EXPAND,  // H under k2, then Km and the decryption start words under k1
    KU_SWITCH,
    KU_DRAIN,
    KU_FINISH
  } ku_state_e;

  // CLOCK GATING
  logic                                       cg_enable_r;
  logic                                       gate_open;
  logic                                       staging_clk;  // KEY_DATA staging words
  logic                                       command_clk;  // expander window and AES state

  // COMMAND
  ku_state_e                                  state_r;
  ku_state_e                                  state_nxt;
  key_op_e                                    op_r;
  logic                                       xts256_r;
  logic                                       integrity_r;
  kid_t                                       kid_r;
  logic                                       busy;
  logic                                       cancel;
  logic                                       accept;
  logic                                       cmd_held;
  logic                                       held_r;  // refused with REKEY_HELD after the scrub

  // STAGING
  logic      [KEY_DATA_WORDS-1:0][WORD_W-1:0] kd_r;
  logic      [KEY_DATA_WORDS-1:0]             written_r;
  logic                                       kd_take;
  logic                                       staging_clear;
  logic      [KEY_DATA_WORDS-1:0]             used;
  logic      [               1:0]             draw_idx_r;
  logic      [               1:0]             draw_last;
  logic      [               3:0]             draw_base;
  logic                                       draw_take;
  key_t                                       k1;
  key_t                                       k2;
  logic                                       keys_equal;

  // EXPANSION
  logic                                       exp_start;
  logic                                       exp_clear;
  logic                                       exp_busy;
  logic                                       exp_done;
  key_t                                       exp_dec_key;
  key_t                                       exp_key;

  // MAC KEY DERIVATION
  logic                                       derive_k1_r;  // second pass, under k1
  logic                                       aes_busy_r;
  logic      [               3:0]             aes_round_r;
  logic                                       aes_last;
  block_t                                     aes_round_key;
  block_t                                     aes_state_r;
  block_t                                     aes_state_nxt;
  block_t                                     mac_h_r;
  logic                                       pass_done;

  // STATUS
  key_sts_t                                   sts_r;
  logic                                       done_pulse_r;
  logic                                       fail;
  key_err_e                                   fail_code;

  // ACCEPT
  // A zeroize may replace a random command that still waits for entropy. A zeroize of a held
  // key ID would only be refused, so it is not taken and the random command goes on.
  assign busy = (state_r != KU_IDLE);
  assign cmd_held = i_rekey_held && ((i_cmd_kid == i_rekey_src) || (i_cmd_kid == i_rekey_dst));
  assign cancel = (state_r == KU_DRAW) && (i_cmd_op == KEY_OP_ZEROIZE) && !cmd_held;
  assign o_cmd_allowed = (i_cmd_kid != '0) && (i_cmd_op != KEY_OP_NONE) && (!busy || cancel);
  assign accept = i_cmd_we && o_cmd_allowed;
  assign o_kd_allowed = !busy;
  assign kd_take = i_kd_we && o_kd_allowed;

  // CLOCK GATES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cg_enable_r <= 1'b0;
    else cg_enable_r <= i_cg_enable;
  end

  assign gate_open = !i_rst_n || !cg_enable_r;

  // The entropy draw and the wipe at the end or cancel of a command also write the staging
  // words. Its gate is therefore open in every state but idle.
  ime_clock_gate u_gate_staging (
      .i_clk    (i_clk),
      .i_en     (kd_take || busy || gate_open),
      .i_test_en(i_test_en),
      .o_gclk   (staging_clk)
  );

  ime_clock_gate u_gate_command (
      .i_clk    (i_clk),
      .i_en     (busy || gate_open),
      .i_test_en(i_test_en),
      .o_gclk   (command_clk)
  );

  // KEY WORDS
  assign used = xts256_r ? USED_XTS256 : USED_XTS128;
  always_comb begin
    k1 = '0;
    k2 = '0;
    for (int w = 0; w < HALF_WORDS; w++) begin
      if (used[w]) k1[w*WORD_W+:WORD_W] = kd_r[w];
      if (used[HALF_WORDS+w]) k2[w*WORD_W+:WORD_W] = kd_r[HALF_WORDS+w];
    end
  end
  assign keys_equal  = (k1 == k2);

  // ENTROPY DRAW
  // XTS-128 draws k1 then k2, XTS-256 draws k1 low, k1 high, k2 low, k2 high.
  assign o_ent_ready = (state_r == KU_DRAW);
  assign draw_take   = o_ent_ready && i_ent_valid;
  assign draw_last   = xts256_r ? 2'd3 : 2'd1;
  assign draw_base   = xts256_r ? {draw_idx_r, 2'b00} : {draw_idx_r[0], 3'b000};

  // SEQUENCE
  always_comb begin
    state_nxt = state_r;
    fail = 1'b0;
    fail_code = KEY_ERR_NONE;
    case (state_r)
      KU_IDLE:   if (accept) state_nxt = KU_START;
      KU_START: begin
        if (i_scrub_done && held_r) begin
          fail = 1'b1;
          fail_code = KEY_ERR_REKEY_HELD;
          state_nxt = KU_FINISH;
        end else if (i_scrub_done) begin
          case (op_r)
            KEY_OP_RANDOM:  state_nxt = KU_DRAW;
            KEY_OP_PROGRAM: state_nxt = KU_CHECK;
            default:        state_nxt = KU_SWITCH;
          endcase
        end
      end
      KU_DRAW: begin
        if (accept) state_nxt = KU_START;
        else if (draw_take && draw_idx_r == draw_last) state_nxt = KU_CHECK;
      end
      KU_CHECK: begin
        if ((written_r & used) != used && op_r == KEY_OP_PROGRAM) begin
          fail = 1'b1;
          fail_code = KEY_ERR_WORDS_MISSING;
          state_nxt = KU_FINISH;
        end else if (keys_equal) begin
          fail = 1'b1;
          fail_code = KEY_ERR_K1_EQ_K2;
          state_nxt = KU_FINISH;
        end else begin
          state_nxt = KU_EXPAND;
        end
      end
      KU_EXPAND: if (pass_done && derive_k1_r) state_nxt = KU_SWITCH;
      KU_SWITCH: if (i_sw_ack) state_nxt = KU_DRAIN;
      KU_DRAIN:  if (i_drain_done) state_nxt = KU_FINISH;
      KU_FINISH: state_nxt = KU_IDLE;
      default:   state_nxt = KU_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= KU_IDLE;
      op_r        <= KEY_OP_NONE;
      xts256_r    <= 1'b0;
      integrity_r <= 1'b0;
      kid_r       <= '0;
      held_r      <= 1'b0;
      draw_idx_r  <= '0;
    end else begin
      state_r <= state_nxt;
      if (accept) begin
        op_r        <= i_cmd_op;
        xts256_r    <= i_cmd_xts256 && (i_cmd_op != KEY_OP_ZEROIZE);
        integrity_r <= i_cmd_integrity && (i_cmd_op != KEY_OP_ZEROIZE);
        kid_r       <= i_cmd_kid;
        held_r      <= cmd_held;
        draw_idx_r  <= '0;
      end else if (draw_take) begin
        draw_idx_r <= draw_idx_r + 1'b1;
      end
      if (state_r == KU_FINISH) begin
        op_r   <= KEY_OP_NONE;
        held_r <= 1'b0;
      end
    end
  end

  // STAGING REGISTER
  // Entropy is drawn into the staging words, so the staging register is the
  // only copy of k1 and k2. It is wiped when a command ends or is cancelled.
  assign staging_clear = (state_r == KU_FINISH) || (accept && cancel);

  always_ff @(posedge staging_clk) begin
    if (!i_rst_n || staging_clear) begin
      kd_r <= '0;
    end else if (kd_take) begin
      kd_r[i_kd_idx] <= i_kd_wdata;
    end else if (draw_take) begin
      for (int w = 0; w < ENT_WORDS; w++) kd_r[draw_base+4'(w)] <= i_ent_data[w*WORD_W+:WORD_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || staging_clear) begin
      written_r <= '0;
    end else if (kd_take) begin
      written_r[i_kd_idx] <= 1'b1;
    end
  end

  // EXPANSION
  // The expander runs twice: first over k2 for H, then over k1 for Km, and the window it
  // ends with on k1 is the decryption start words.
  assign exp_start = ((state_r == KU_CHECK) && (state_nxt == KU_EXPAND))
      || ((state_r == KU_EXPAND) && pass_done && !derive_k1_r);
  assign exp_clear = (state_r == KU_FINISH);
  assign exp_key = (state_r == KU_CHECK) ? k2 : k1;

  ime_key_expander u_key_expander (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_window_clk(command_clk),
      .i_start     (exp_start),
      .i_clear     (exp_clear),
      .i_key       (exp_key),
      .i_xts256    (xts256_r),
      .o_busy      (exp_busy),
      .o_done      (exp_done),
      .o_dec_key   (exp_dec_key)
  );

  // MAC KEY DERIVATION
  // One AES round per cycle beside the expander. From the cycle after a start, the low half
  // of the window holds round key r - 1 in step r, and for Nk = 8 the high half holds round
  // key Nr once the expander has stopped.
  assign aes_last = (aes_round_r == num_rounds(xts256_r));
  assign aes_round_key = (aes_last && xts256_r) ? exp_dec_key[255:128] : exp_dec_key[127:0];
  assign pass_done = aes_busy_r && aes_last;

  always_comb begin
    if (aes_round_r == '0) begin
      aes_state_nxt = (derive_k1_r ? MAC_DERIVE_M : MAC_DERIVE_H) ^ aes_round_key;
    end else if (aes_last) begin
      aes_state_nxt = enc_final_round(aes_state_r, aes_round_key);
    end else begin
      aes_state_nxt = enc_round(aes_state_r, aes_round_key);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || exp_clear) begin
      derive_k1_r <= 1'b0;
      aes_busy_r  <= 1'b0;
      aes_round_r <= '0;
    end else if (exp_start) begin
      derive_k1_r <= (state_r == KU_EXPAND);
      aes_busy_r  <= 1'b1;
      aes_round_r <= '0;
    end else if (aes_busy_r) begin
      aes_busy_r  <= !aes_last;
      aes_round_r <= aes_round_r + 1'b1;
    end
  end

  always_ff @(posedge command_clk) begin
    if (!i_rst_n || exp_clear) begin
      aes_state_r <= '0;
      mac_h_r     <= '0;
    end else begin
      if (aes_busy_r) aes_state_r <= aes_state_nxt;
      if (pass_done && !derive_k1_r) mac_h_r <= aes_state_nxt;
    end
  end

  // SWITCH REQUEST
  // Key words leave the unit only while the switch is requested.
  assign o_sw_req       = (state_r == KU_SWITCH);
  assign o_sw_kid       = kid_r;
  assign o_sw_valid     = (op_r != KEY_OP_ZEROIZE);
  assign o_sw_xts256    = xts256_r;
  assign o_sw_integrity = integrity_r;
  assign o_sw_k1        = (o_sw_req && o_sw_valid) ? k1 : '0;
  assign o_sw_k2        = (o_sw_req && o_sw_valid) ? k2 : '0;
  assign o_sw_k1d       = (o_sw_req && o_sw_valid) ? exp_dec_key : '0;
  assign o_sw_mac       = (o_sw_req && o_sw_valid) ? '{km: aes_state_r, h: mac_h_r} : '0;

  // STATUS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sts_r        <= '0;
      done_pulse_r <= 1'b0;
    end else begin
      done_pulse_r <= (state_r == KU_FINISH);
      if (accept && cancel) begin
        sts_r.kid   <= i_cmd_kid;
        sts_r.error <= 1'b1;
        sts_r.code  <= KEY_ERR_CANCELLED;
      end else if (accept) begin
        sts_r <= '{
            busy: 1'b1,
            switched: 1'b0,
            done: 1'b0,
            error: 1'b0,
            code: KEY_ERR_NONE,
            kid: i_cmd_kid
        };
      end else begin
        if (i_sw_ack && state_r == KU_SWITCH) sts_r.switched <= 1'b1;
        if (fail) begin
          sts_r.error <= 1'b1;
          sts_r.code  <= fail_code;
        end
        if (state_r == KU_FINISH) begin
          sts_r.busy <= 1'b0;
          sts_r.done <= 1'b1;
        end
      end
    end
  end

  // The outcome fields read clear until the command has ended
  always_comb begin
    o_sts = sts_r;
    o_sts.busy = sts_r.busy || !i_scrub_done;
    if (o_sts.busy) begin
      o_sts.done  = 1'b0;
      o_sts.error = 1'b0;
      o_sts.code  = KEY_ERR_NONE;
    end
  end
  assign o_done_pulse = done_pulse_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_kid0_switch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sw_req |-> (o_sw_kid != '0));

  a_switch_after_scrub :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sw_req |-> i_scrub_done);

  a_ack_only_when_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sw_ack |-> o_sw_req);

  a_drain_only_when_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drain_done |-> (state_r == KU_DRAIN));

  a_expander_idle_outside_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == KU_IDLE) |-> !exp_busy);

  a_no_key_bits_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == KU_IDLE) && $past(
      state_r == KU_FINISH
  ) |-> (kd_r == '0) && (exp_dec_key == '0) && (aes_state_r == '0) && (mac_h_r == '0));

  a_derive_only_expanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aes_busy_r |-> (state_r == KU_EXPAND));

  a_schedule_ends_with_rounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    exp_done |-> aes_busy_r && (aes_round_r == (xts256_r ? 4'(NR_XTS256 - 1) : 4'(NR_XTS128))));

  a_held_never_switches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r |-> !o_sw_req && !o_ent_ready);

  a_no_switch_of_held_kid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sw_req && i_rekey_held |-> (o_sw_kid != i_rekey_src) && (o_sw_kid != i_rekey_dst));

  a_switch_words_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sw_req && !i_sw_ack |=> $stable(
      {o_sw_kid, o_sw_valid, o_sw_xts256, o_sw_integrity, o_sw_k1, o_sw_k2, o_sw_k1d, o_sw_mac}
  ));
`endif

endmodule
