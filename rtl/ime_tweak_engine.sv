// Two AES encrypt pipes that turn line indexes into XTS tweaks, read side and write side.
module ime_tweak_engine
  import ime_pkg::*;
  import ime_aes_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // CLOCK GATING
    input logic i_cg_enable,  // CG_CTRL.ENABLE, registered here
    input logic i_test_en,

    // READ ADMISSION (admission cycle, failed ops excluded)
    input logic      i_rd_valid,
    input rd_tag_t   i_rd_tag,
    input kid_t      i_rd_kid,
    input logic      i_rd_epoch,
    input cipher_e   i_rd_cipher,
    input line_idx_t i_rd_line,

    // WRITE ADMISSION (admission cycle, failed and empty lines excluded)
    input logic      i_wr_valid,
    input wr_tag_t   i_wr_tag,
    input kid_t      i_wr_kid,        // first pass, SRC of a re-key line
    input logic      i_wr_epoch,
    input cipher_e   i_wr_cipher,
    input line_idx_t i_wr_line,
    input logic      i_wr_job,        // re-key line, second pass under DST in the next cycle
    input kid_t      i_wr_dst_kid,
    input logic      i_wr_dst_epoch,
    input cipher_e   i_wr_dst_cipher,

    // K2 LOOKUPS (R-K2 and W-K2 banks, result two cycles later)
    output logic o_rk2_req,
    output kid_t o_rk2_kid,
    output logic o_rk2_epoch,
    input  logic i_rk2_valid,
    input  key_t i_rk2_key,
    input  logic i_rk2_ue,
    output logic o_wk2_req,
    output kid_t o_wk2_kid,
    output logic o_wk2_epoch,
    input  logic i_wk2_valid,
    input  key_t i_wk2_key,
    input  logic i_wk2_ue,

    // READ TWEAKS
    output logic    o_rt_start,      // tweak entered the pipe with a good key, downstream AR may go
    output rd_tag_t o_rt_start_tag,
    output logic    o_rt_valid,
    output rd_tag_t o_rt_tag,
    output block_t  o_rt_t0,
    output logic    o_rt_ue,

    // WRITE TWEAKS
    output logic o_wt_soon,  // o_wt_valid without ue follows for this tag in exactly three cycles
    output wr_tag_t o_wt_soon_tag,
    output logic o_wt_valid,
    output wr_tag_t o_wt_tag,
    output line_data_t o_wt_tweak,  // T0 to T3, T0 on bits [127:0]
    output logic o_wt_ue,
    output logic o_wt_pass  // second pass of a re-key line
);

  localparam int LOOKUP_CYCLES = 2;
  localparam int STAGES = NR_XTS256;
  localparam int TAP = NR_XTS128;
  localparam int NOTICE_LEAD = 3;  // cycles from the notice stage to the pipe exit
  localparam int LATE_AT = STAGES - 1 - NOTICE_LEAD;
  localparam int EARLY_AT = TAP - 1 - NOTICE_LEAD;

  typedef struct packed {
    rd_tag_t   tag;
    cipher_e   cipher;
    line_idx_t line;
  } rd_op_t;

  typedef struct packed {
    wr_tag_t   tag;
    logic      pass;
    cipher_e   cipher;
    line_idx_t line;
  } wr_op_t;

  typedef struct packed {
    rd_tag_t tag;
    logic    ue;
  } rd_side_t;

  typedef struct packed {
    wr_tag_t tag;
    logic    pass;
    logic    ue;
  } wr_side_t;

  // CLOCK GATING
  logic                           cg_enable_r;
  logic                           gate_open;
  logic                           rd_entry_clk;
  logic                           wr_entry_clk;

  // SECOND PASS
  logic                           pass1_valid_r;
  wr_op_t                         pass1_op_r;
  kid_t                           pass1_kid_r;
  logic                           pass1_epoch_r;
  wr_op_t                         wr_first_op;
  logic                           wr_lookup;
  wr_op_t                         wr_lookup_op;

  // LOOKUP WAIT
  logic       [LOOKUP_CYCLES-1:0] rd_wait_valid_r;
  rd_op_t                         rd_wait_r;  // first lookup cycle
  rd_op_t                         rd_entry_r;  // second lookup cycle, round 1 input
  logic       [LOOKUP_CYCLES-1:0] wr_wait_valid_r;
  wr_op_t                         wr_wait_r;
  wr_op_t                         wr_entry_r;

  // PIPE ENTRY
  logic                           rd_enter;
  rd_op_t                         rd_op;
  block_t                         rd_whitened;
  rd_side_t                       rd_entry_side;
  logic                           wr_enter;
  wr_op_t                         wr_op;
  block_t                         wr_whitened;
  wr_side_t                       wr_entry_side;

  // PIPE EXIT
  logic                           rd_exit_valid;
  logic                           rd_exit_bypass;
  block_t                         rd_exit_state;
  rd_side_t                       rd_exit_side;
  logic                           rd_soon_valid;
  rd_side_t                       rd_soon_side;
  logic                           wr_exit_valid;
  logic                           wr_exit_bypass;
  block_t                         wr_exit_state;
  wr_side_t                       wr_exit_side;
  logic                           wr_soon_valid;
  wr_side_t                       wr_soon_side;
  block_t     [       BLOCKS-1:0] wr_tweaks;

  // EXIT NOTICE
  logic       [       STAGES-1:1] copy_valid_nxt;
  logic       [       STAGES-1:1] copy_valid_r;
  logic       [          TAP-1:1] copy_xts256_in;
  logic       [          TAP-1:1] copy_xts256_r;
  wr_side_t   [        LATE_AT:1] copy_side_in;
  wr_side_t   [        LATE_AT:1] copy_side_r;
  logic                           copy_early;
  logic                           notice_late;
  wr_side_t                       notice_side;
  logic                           wt_soon_r;
  wr_tag_t                        wt_soon_tag_r;

  // OUTPUT REGISTERS
  logic                           rt_valid_r;
  rd_tag_t                        rt_tag_r;
  block_t                         rt_t0_r;
  logic                           rt_ue_r;
  logic                           wt_valid_r;
  wr_tag_t                        wt_tag_r;
  line_data_t                     wt_tweak_r;
  logic                           wt_ue_r;
  logic                           wt_pass_r;

  // CLOCK GATING
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cg_enable_r <= 1'b0;
    else cg_enable_r <= i_cg_enable;
  end

  assign gate_open = !i_rst_n || !cg_enable_r;

  // SECOND PASS
  // A re-key line looks up DST's k2 in the cycle after its admission. That cycle carries no
  // write admission, so the held pass takes the lookup port and the wait pipe.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pass1_valid_r <= 1'b0;
    else pass1_valid_r <= i_wr_valid && i_wr_job;
  end

  always_ff @(posedge i_clk) begin
    pass1_op_r    <= '{tag: i_wr_tag, pass: 1'b1, cipher: i_wr_dst_cipher, line: i_wr_line};
    pass1_kid_r   <= i_wr_dst_kid;
    pass1_epoch_r <= i_wr_dst_epoch;
  end

  assign wr_first_op = '{tag: i_wr_tag, pass: 1'b0, cipher: i_wr_cipher, line: i_wr_line};
  assign wr_lookup = i_wr_valid || pass1_valid_r;
  assign wr_lookup_op = pass1_valid_r ? pass1_op_r : wr_first_op;

  // K2 LOOKUPS
  assign o_rk2_req = i_rd_valid;
  assign o_rk2_kid = i_rd_kid;
  assign o_rk2_epoch = i_rd_epoch;
  assign o_wk2_req = wr_lookup;
  assign o_wk2_kid = pass1_valid_r ? pass1_kid_r : i_wr_kid;
  assign o_wk2_epoch = pass1_valid_r ? pass1_epoch_r : i_wr_epoch;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_wait_valid_r <= '0;
      wr_wait_valid_r <= '0;
    end else begin
      rd_wait_valid_r <= {rd_wait_valid_r[0], i_rd_valid};
      wr_wait_valid_r <= {wr_wait_valid_r[0], wr_lookup};
    end
  end

  // Only the second wait register is gated. The first one's load term is the admission itself,
  // which arrives too late in the cycle for a gate enable.
  always_ff @(posedge i_clk) begin
    rd_wait_r <= '{tag: i_rd_tag, cipher: i_rd_cipher, line: i_rd_line};
    wr_wait_r <= wr_lookup_op;
  end

  ime_clock_gate u_gate_rd_entry (
      .i_clk(i_clk),
      .i_en(rd_wait_valid_r[0] || gate_open),
      .i_test_en(i_test_en),
      .o_gclk(rd_entry_clk)
  );

  always_ff @(posedge rd_entry_clk) begin
    rd_entry_r <= rd_wait_r;
  end

  ime_clock_gate u_gate_wr_entry (
      .i_clk(i_clk),
      .i_en(wr_wait_valid_r[0] || gate_open),
      .i_test_en(i_test_en),
      .o_gclk(wr_entry_clk)
  );

  always_ff @(posedge wr_entry_clk) begin
    wr_entry_r <= wr_wait_r;
  end

  // WHITENING
  // The key comes straight from the key store register, so round key 0 is added in front of
  // round 1. Only the low index bits pass an extra gate, the rest of the state is the key.
  assign rd_enter = rd_wait_valid_r[LOOKUP_CYCLES-1];
  assign rd_op = rd_entry_r;
  assign rd_whitened = i_rk2_key[BLOCK_W-1:0] ^ BLOCK_W'(rd_op.line);
  assign rd_entry_side = '{tag: rd_op.tag, ue: i_rk2_ue};

  assign wr_enter = wr_wait_valid_r[LOOKUP_CYCLES-1];
  assign wr_op = wr_entry_r;
  assign wr_whitened = i_wk2_key[BLOCK_W-1:0] ^ BLOCK_W'(wr_op.line);
  assign wr_entry_side = '{tag: wr_op.tag, pass: wr_op.pass, ue: i_wk2_ue};

  // READ PIPE
  ime_aes_enc_pipe #(
      .LANES (1),
      .SIDE_W($bits(rd_side_t))
  ) u_rd_pipe (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_gate_open(gate_open),
      .i_test_en(i_test_en),
      .i_valid(rd_enter),
      .i_xts256(rd_op.cipher == CIPH_XTS256),
      .i_bypass(rd_op.cipher == CIPH_BYPASS),
      .i_state(rd_whitened),
      .i_key(i_rk2_key),
      .i_side(rd_entry_side),
      .o_soon_valid(rd_soon_valid),
      .o_soon_side(rd_soon_side),
      .o_exit_valid(rd_exit_valid),
      .o_exit_bypass(rd_exit_bypass),
      .o_exit_state(rd_exit_state),
      .o_exit_side(rd_exit_side)
  );

  assign o_rt_start     = rd_enter && !i_rk2_ue;
  assign o_rt_start_tag = rd_op.tag;

  // WRITE PIPE
  ime_aes_enc_pipe #(
      .LANES (1),
      .SIDE_W($bits(wr_side_t))
  ) u_wr_pipe (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_gate_open(gate_open),
      .i_test_en(i_test_en),
      .i_valid(wr_enter),
      .i_xts256(wr_op.cipher == CIPH_XTS256),
      .i_bypass(wr_op.cipher == CIPH_BYPASS),
      .i_state(wr_whitened),
      .i_key(i_wk2_key),
      .i_side(wr_entry_side),
      .o_soon_valid(wr_soon_valid),
      .o_soon_side(wr_soon_side),
      .o_exit_valid(wr_exit_valid),
      .o_exit_bypass(wr_exit_bypass),
      .o_exit_state(wr_exit_state),
      .o_exit_side(wr_exit_side)
  );

  // EXIT NOTICE
  // The write lanes decide a launch a cycle before its W-K1 lookup, so they need the notice
  // three cycles ahead of the tweak and from a register. The pipe's own notice comes only two
  // cycles ahead, so valid, mode and side run in a copy beside the pipe with the same tap rule.
  assign copy_early = copy_valid_r[TAP-1] && !copy_xts256_r[TAP-1] && !copy_valid_r[STAGES-1];

  always_comb begin
    copy_valid_nxt = {copy_valid_r[STAGES-2:1], wr_enter};
    copy_valid_nxt[TAP] = copy_valid_r[TAP-1] && !copy_early;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_valid_r <= '0;
      wt_soon_r    <= 1'b0;
    end else begin
      copy_valid_r <= copy_valid_nxt;
      wt_soon_r <= (notice_late || (copy_valid_r[EARLY_AT] && !copy_xts256_r[EARLY_AT]))
                && !notice_side.ue;
    end
  end

  always_ff @(posedge i_clk) begin
    wt_soon_tag_r <= notice_side.tag;
  end

  assign copy_xts256_in = {copy_xts256_r[TAP-2:1], wr_op.cipher == CIPH_XTS256};
  assign copy_side_in   = {copy_side_r[LATE_AT-1:1], wr_entry_side};

  // Register k of the copy loads exactly when its valid bit loads a line.
  for (genvar k = 1; k <= LATE_AT; k++) begin : g_copy
    logic     gated_clk;
    wr_side_t side_r;

    ime_clock_gate u_gate (
        .i_clk(i_clk),
        .i_en(copy_valid_nxt[k] || gate_open),
        .i_test_en(i_test_en),
        .o_gclk(gated_clk)
    );

    always_ff @(posedge gated_clk) begin
      side_r <= copy_side_in[k];
    end

    assign copy_side_r[k] = side_r;

    if (k < TAP) begin : g_mode
      logic xts256_r;

      always_ff @(posedge gated_clk) begin
        xts256_r <= copy_xts256_in[k];
      end

      assign copy_xts256_r[k] = xts256_r;
    end
  end

  assign notice_late  = copy_valid_r[LATE_AT];
  assign notice_side  = notice_late ? copy_side_r[LATE_AT] : copy_side_r[EARLY_AT];

  // DOUBLING
  // A bypass line gets zero tweaks.
  assign wr_tweaks[0] = wr_exit_bypass ? '0 : wr_exit_state;
  for (genvar j = 1; j < BLOCKS; j++) begin : g_double
    assign wr_tweaks[j] = xts_double(wr_tweaks[j-1]);
  end

  // OUTPUT REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rt_valid_r <= 1'b0;
      wt_valid_r <= 1'b0;
    end else begin
      rt_valid_r <= rd_exit_valid;
      wt_valid_r <= wr_exit_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    rt_tag_r   <= rd_exit_side.tag;
    rt_t0_r    <= rd_exit_bypass ? '0 : rd_exit_state;
    rt_ue_r    <= rd_exit_side.ue;
    wt_tag_r   <= wr_exit_side.tag;
    wt_tweak_r <= wr_tweaks;
    wt_ue_r    <= wr_exit_side.ue;
    wt_pass_r  <= wr_exit_side.pass;
  end

  assign o_rt_valid    = rt_valid_r;
  assign o_rt_tag      = rt_tag_r;
  assign o_rt_t0       = rt_t0_r;
  assign o_rt_ue       = rt_ue_r;

  assign o_wt_soon     = wt_soon_r;
  assign o_wt_soon_tag = wt_soon_tag_r;
  assign o_wt_valid    = wt_valid_r;
  assign o_wt_tag      = wt_tag_r;
  assign o_wt_tweak    = wt_tweak_r;
  assign o_wt_ue       = wt_ue_r;
  assign o_wt_pass     = wt_pass_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic     [1:0] rd_soon_valid_r;
  rd_side_t [1:0] rd_soon_side_r;
  logic     [2:0] soon_seen_r;
  wr_tag_t  [2:0] soon_tag_seen_r;
  logic           soon_pass_r;
  logic     [2:0] soon_pass_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_soon_valid_r <= '0;
      soon_seen_r <= '0;
    end else begin
      rd_soon_valid_r <= {rd_soon_valid_r[0], rd_soon_valid};
      soon_seen_r <= {soon_seen_r[1:0], o_wt_soon};
    end
    rd_soon_side_r   <= {rd_soon_side_r[0], rd_soon_side};
    soon_tag_seen_r  <= {soon_tag_seen_r[1:0], o_wt_soon_tag};
    soon_pass_r      <= notice_side.pass;
    soon_pass_seen_r <= {soon_pass_seen_r[1:0], soon_pass_r};
  end

  a_rk2_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rk2_valid == rd_enter);

  a_wk2_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wk2_valid == wr_enter);

  a_rt_two_after_soon :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_soon_valid_r[1] |-> o_rt_valid && (o_rt_tag == rd_soon_side_r[1].tag)
                             && (o_rt_ue == rd_soon_side_r[1].ue));

  a_wt_soon_three_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      soon_seen_r[2] |-> o_wt_valid && !o_wt_ue && (o_wt_tag == soon_tag_seen_r[2])
                         && (o_wt_pass == soon_pass_seen_r[2]));

  a_wt_valid_announced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wt_valid && !o_wt_ue |-> soon_seen_r[2] && (o_wt_tag == soon_tag_seen_r[2]));

  a_pass1_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass1_valid_r |-> !i_wr_valid);

  a_copy_follows_pipe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_soon_valid == (copy_valid_r[STAGES-2] || (copy_valid_r[TAP-2] && !copy_xts256_r[TAP-2])));

  a_copy_side_at_tap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_soon_valid && !copy_valid_r[STAGES-2] |-> wr_soon_side == copy_side_r[TAP-2]);
`endif

endmodule
