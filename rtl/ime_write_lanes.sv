// Four AES encrypt lanes with a shared key schedule, lane entry scheduler and write output buffer.
module ime_write_lanes
  import ime_pkg::*;
  import ime_aes_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // WRITE ADMISSION (write-side index, plaintext into the write data buffer unless RMW)
    input logic       i_adm_valid,
    input logic       i_adm_rmw,
    input wr_tag_t    i_adm_tag,
    input kid_t       i_adm_kid,
    input logic       i_adm_epoch,
    input cipher_e    i_adm_cipher,
    input line_idx_t  i_adm_line,
    input line_data_t i_adm_data,

    // TWEAKS
    input logic       i_wt_soon,      // i_wt_valid without ue follows in exactly three cycles
    input wr_tag_t    i_wt_soon_tag,
    input logic       i_wt_valid,
    input wr_tag_t    i_wt_tag,
    input line_data_t i_wt_tweak,
    input logic       i_wt_ue,

    // CAM CLEARANCE FROM THE TRACKER
    input logic    [1:0] i_go_valid,
    input wr_tag_t [1:0] i_go_tag,

    // MERGED RMW LINES (data and T0 the cycle after the read)
    input  logic       [RMW_TAGS-1:0] i_rmw_ready,
    output logic                      o_rmw_read_en,
    output rmw_tag_t                  o_rmw_read_tag,
    input  line_data_t                i_rmw_data,
    input  block_t                    i_rmw_t0,

    // W-K1 LOOKUP
    input  logic    i_bank_stall_early,  // the next cycle is a switch stall
    output logic    o_wk1_req,
    output kid_t    o_wk1_kid,
    output logic    o_wk1_epoch,
    input  logic    i_wk1_valid,
    input  key_t    i_wk1_key,
    input  logic    i_wk1_ue,
    output logic    o_ue_valid,    // line dropped on an uncorrectable k1 word
    output wr_tag_t o_ue_tag,

    // CIPHERTEXT TO THE DOWNSTREAM PORT
    output logic       o_out_valid,
    output wr_tag_t    o_out_tag,
    output line_idx_t  o_out_line,
    output line_data_t o_out_data,
    input  logic       i_out_ready
);

  // A credit is held from the launch decision to the output handshake, Nr + 5 cycles at line
  // rate.
  localparam int WOB_DEPTH = 20;
  localparam int CREDIT_W = $clog2(WOB_DEPTH + 1);
  localparam logic [CREDIT_W-1:0] CREDITS = CREDIT_W'(WOB_DEPTH);
  localparam int WT_TAGS = WR_TAGS + RMW_TAGS;

  typedef struct packed {
    kid_t    kid;
    logic    epoch;
    cipher_e cipher;
  } tag_info_t;

  typedef struct packed {
    wr_tag_t   tag;
    line_idx_t line;
    block_t    t0;
  } lane_side_t;

  typedef struct packed {
    wr_tag_t    tag;
    line_idx_t  line;
    line_data_t data;
  } out_t;

  // PER-TAG STATE
  tag_info_t tag_info_r[WT_TAGS];
  logic [WR_TAGS-1:0] go_r;
  logic [WR_TAGS-1:0] tweak_r;  // T0 is in the tweak buffer
  logic [WT_TAGS-1:0] entered_r;
  logic [WT_TAGS-1:0] ready;
  logic adm_write;
  logic wt_write;

  // STORED CANDIDATE
  logic cand_valid;
  wr_tag_t cand_tag;
  logic stored_first_r;  // the candidate lost to a fresh write last cycle

  // LAUNCH
  logic soon_write;
  logic fresh_go;
  logic fresh_ok;
  logic can_launch;
  logic launch_stored;
  logic launch_fresh;
  logic launch;
  wr_tag_t launch_tag;
  tag_info_t launch_info;
  tag_info_t fresh_info;
  tag_info_t stored_info;

  // W-K1 LOOKUP
  logic lookup_valid_r;
  logic lookup_fresh_r;
  wr_tag_t lookup_tag_r;
  tag_info_t lookup_info_r;

  // FETCH AND WHITENING
  logic fetch_valid_r;
  logic fetch_fresh_r;
  logic fetch_rmw;
  wr_tag_t fetch_tag_r;
  cipher_e fetch_cipher_r;
  logic white_valid_r;
  logic white_fresh_r;
  logic white_rmw_r;
  wr_tag_t white_tag_r;
  cipher_e white_cipher_r;
  logic white_bypass;
  line_data_t wdb_data;
  block_t wtb_data;
  line_data_t plain_text;
  line_idx_t line_data;
  block_t [BLOCKS-1:0] stored_tweaks;
  block_t [BLOCKS-1:0] tweaks;
  block_t [BLOCKS-1:0] whitened;
  logic enter;
  logic drop;

  // LANE ENTRY
  logic entry_valid_r;
  logic entry_xts256_r;
  logic entry_bypass_r;
  block_t [BLOCKS-1:0] entry_state_r;
  key_t entry_key_r;
  lane_side_t entry_side_r;

  // LANE EXIT
  logic exit_valid;
  logic exit_bypass;
  block_t [BLOCKS-1:0] exit_state;
  lane_side_t exit_side;
  block_t [BLOCKS-1:0] exit_tweaks;
  line_data_t cipher_text;

  // OUTPUT BUFFER AND CREDITS
  out_t out_head;
  logic out_empty;
  logic out_full;
  logic [CREDIT_W-1:0] out_count;
  logic out_pop;
  logic [CREDIT_W-1:0] owned_r;
  logic ue_valid_r;
  wr_tag_t ue_tag_r;

  // ADMISSION
  always_ff @(posedge i_clk) begin
    if (i_adm_valid) begin
      tag_info_r[i_adm_tag] <= '{kid: i_adm_kid, epoch: i_adm_epoch, cipher: i_adm_cipher};
    end
  end

  // Every buffer enable is gated with reset, because the enable registers hold random values
  // until the first reset edge and the buffers must see no access before then.
  ime_ram_1r1w #(
      .DEPTH(WR_TAGS),
      .WIDTH(LINE_W)
  ) u_wdb (
      .i_clk(i_clk),
      .i_wr_en(i_adm_valid && !i_adm_rmw && i_rst_n),
      .i_wr_addr(i_adm_tag),
      .i_wr_data(i_adm_data),
      .i_rd_en(fetch_valid_r && !fetch_rmw && i_rst_n),
      .i_rd_addr(fetch_tag_r),
      .o_rd_data(wdb_data)
  );

  ime_ram_1r1w #(
      .DEPTH(WT_TAGS),
      .WIDTH(LINE_IDX_W)
  ) u_line_table (
      .i_clk(i_clk),
      .i_wr_en(i_adm_valid && i_rst_n),
      .i_wr_addr(i_adm_tag),
      .i_wr_data(i_adm_line),
      .i_rd_en(fetch_valid_r && i_rst_n),
      .i_rd_addr(fetch_tag_r),
      .o_rd_data(line_data)
  );

  // TWEAK BUFFER
  ime_ram_1r1w #(
      .DEPTH(WR_TAGS),
      .WIDTH(BLOCK_W)
  ) u_wtb (
      .i_clk(i_clk),
      .i_wr_en(i_wt_valid && !i_wt_ue && wt_write && i_rst_n),
      .i_wr_addr(i_wt_tag),
      .i_wr_data(i_wt_tweak[BLOCK_W-1:0]),
      .i_rd_en(fetch_valid_r && !fetch_fresh_r && !fetch_rmw && i_rst_n),
      .i_rd_addr(fetch_tag_r),
      .o_rd_data(wtb_data)
  );

  // PER-TAG FLAGS
  // Admission clears a tag before the go of the same cycle sets it again. Only write tags carry
  // a go and a tweak flag, because RMW lines are ready once merged.
  assign adm_write = i_adm_tag < wr_tag_t'(WR_TAGS);
  assign wt_write  = i_wt_tag < wr_tag_t'(WR_TAGS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      go_r      <= '0;
      tweak_r   <= '0;
      entered_r <= '0;
    end else begin
      if (i_adm_valid && adm_write) begin
        go_r[i_adm_tag]    <= 1'b0;
        tweak_r[i_adm_tag] <= 1'b0;
      end
      if (i_adm_valid) entered_r[i_adm_tag] <= 1'b0;
      for (int k = 0; k < 2; k++) begin
        if (i_go_valid[k]) go_r[i_go_tag[k]] <= 1'b1;
      end
      if (i_wt_valid && !i_wt_ue && wt_write) tweak_r[i_wt_tag] <= 1'b1;
      if (launch) entered_r[launch_tag] <= 1'b1;
    end
  end

  // A merged RMW line is ready as soon as the engine holds it, and T0 comes with its data.
  assign ready = {i_rmw_ready, (go_r & tweak_r)} & ~entered_r;

  // STORED CANDIDATE
  // Round-robin over woken writes whose tweak sits in the buffer and merged RMW lines. One
  // pointer over both classes keeps either from starving the other.
  ime_rr_candidate #(
      .N(WT_TAGS)
  ) u_candidate (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (ready),
      .i_take (launch_stored),
      .o_valid(cand_valid),
      .o_idx  (cand_tag)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stored_first_r <= 1'b0;
    end else begin
      if (launch_stored) stored_first_r <= 1'b0;
      else if (launch_fresh && cand_valid) stored_first_r <= 1'b1;
    end
  end

  // LAUNCH
  // The launch is decided a cycle before its W-K1 lookup, so that the lookup leaves from flops.
  // A fresh write is decided in its i_wt_soon cycle and its tweak then meets the data from the
  // tweak engine output. A candidate passed over once wins the next cycle to avoid starving.
  assign soon_write = i_wt_soon_tag < wr_tag_t'(WR_TAGS);

  always_comb begin
    fresh_go = soon_write && go_r[i_wt_soon_tag];
    for (int k = 0; k < 2; k++) begin
      if (i_go_valid[k] && (i_go_tag[k] == i_wt_soon_tag)) fresh_go = 1'b1;
    end
  end

  assign fresh_ok      = i_wt_soon && fresh_go;
  assign can_launch    = !i_bank_stall_early && (owned_r != CREDITS);
  assign launch_stored = can_launch && cand_valid && (!fresh_ok || stored_first_r);
  assign launch_fresh  = can_launch && fresh_ok && !launch_stored;
  assign launch        = launch_stored || launch_fresh;
  assign launch_tag    = launch_fresh ? i_wt_soon_tag : cand_tag;

  assign fresh_info    = tag_info_r[i_wt_soon_tag];
  assign stored_info   = tag_info_r[cand_tag];
  assign launch_info   = launch_fresh ? fresh_info : stored_info;

  // W-K1 LOOKUP
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) lookup_valid_r <= 1'b0;
    else lookup_valid_r <= launch;
  end

  always_ff @(posedge i_clk) begin
    lookup_fresh_r <= launch_fresh;
    lookup_tag_r   <= launch_tag;
    lookup_info_r  <= launch_info;
  end

  assign o_wk1_req      = lookup_valid_r;
  assign o_wk1_kid      = lookup_info_r.kid;
  assign o_wk1_epoch    = lookup_info_r.epoch;

  // FETCH
  assign fetch_rmw      = fetch_tag_r >= wr_tag_t'(WR_TAGS);
  assign o_rmw_read_en  = fetch_valid_r && fetch_rmw;
  assign o_rmw_read_tag = rmw_tag_t'(fetch_tag_r - wr_tag_t'(WR_TAGS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_valid_r <= 1'b0;
      white_valid_r <= 1'b0;
    end else begin
      fetch_valid_r <= lookup_valid_r;
      white_valid_r <= fetch_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    fetch_fresh_r  <= lookup_fresh_r;
    fetch_tag_r    <= lookup_tag_r;
    fetch_cipher_r <= lookup_info_r.cipher;
    white_fresh_r  <= fetch_fresh_r;
    white_rmw_r    <= fetch_rmw;
    white_tag_r    <= fetch_tag_r;
    white_cipher_r <= fetch_cipher_r;
  end

  // WHITENING
  assign stored_tweaks[0] = white_rmw_r ? i_rmw_t0 : wtb_data;
  assign plain_text = white_rmw_r ? i_rmw_data : wdb_data;
  for (genvar j = 1; j < BLOCKS; j++) begin : g_stored_double
    assign stored_tweaks[j] = xts_double(stored_tweaks[j-1]);
  end

  assign white_bypass = (white_cipher_r == CIPH_BYPASS);

  always_comb begin
    for (int j = 0; j < BLOCKS; j++) begin
      tweaks[j] = '0;
      if (!white_bypass)
        tweaks[j] = white_fresh_r ? i_wt_tweak[BLOCK_W*j+:BLOCK_W] : stored_tweaks[j];
      whitened[j] = plain_text[BLOCK_W*j+:BLOCK_W] ^ tweaks[j]
                  ^ (white_bypass ? '0 : i_wk1_key[BLOCK_W-1:0]);
    end
  end

  assign enter = white_valid_r && !i_wk1_ue;
  assign drop  = white_valid_r && i_wk1_ue;

  // LANE ENTRY
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_valid_r <= 1'b0;
      ue_valid_r    <= 1'b0;
    end else begin
      entry_valid_r <= enter;
      ue_valid_r    <= drop;
    end
  end

  always_ff @(posedge i_clk) begin
    entry_xts256_r <= (white_cipher_r == CIPH_XTS256);
    entry_bypass_r <= white_bypass;
    entry_state_r  <= whitened;
    entry_key_r    <= i_wk1_key;
    entry_side_r   <= '{tag: white_tag_r, line: line_data, t0: tweaks[0]};
    ue_tag_r       <= white_tag_r;
  end

  assign o_ue_valid = ue_valid_r;
  assign o_ue_tag   = ue_tag_r;

  // LANES
  ime_aes_enc_pipe #(
      .LANES (BLOCKS),
      .SIDE_W($bits(lane_side_t))
  ) u_lanes (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(entry_valid_r),
      .i_xts256(entry_xts256_r),
      .i_bypass(entry_bypass_r),
      .i_state(entry_state_r),
      .i_key(entry_key_r),
      .i_side(entry_side_r),
      // verilator lint_off PINCONNECTEMPTY
      // The output buffer needs no notice ahead of an exit.
      .o_soon_valid(),
      .o_soon_side(),
      // verilator lint_on PINCONNECTEMPTY
      .o_exit_valid(exit_valid),
      .o_exit_bypass(exit_bypass),
      .o_exit_state(exit_state),
      .o_exit_side(exit_side)
  );

  // TWEAK XOR
  // T0 rides down the lanes and T1 to T3 are doubled again here, beside the final round.
  assign exit_tweaks[0] = exit_side.t0;
  for (genvar j = 1; j < BLOCKS; j++) begin : g_exit_double
    assign exit_tweaks[j] = xts_double(exit_tweaks[j-1]);
  end

  always_comb begin
    for (int j = 0; j < BLOCKS; j++) begin
      cipher_text[BLOCK_W*j+:BLOCK_W] = exit_state[j] ^ exit_tweaks[j];
    end
  end

  // OUTPUT BUFFER
  ime_fifo #(
      .WIDTH($bits(out_t)),
      .DEPTH(WOB_DEPTH)
  ) u_out_buffer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (exit_valid),
      .i_data ({exit_side.tag, exit_side.line, cipher_text}),
      .o_full (out_full),
      .i_pop  (out_pop),
      .o_data (out_head),
      .o_empty(out_empty),
      .o_count(out_count)
  );

  assign o_out_valid = !out_empty;
  assign o_out_tag   = out_head.tag;
  assign o_out_line  = out_head.line;
  assign o_out_data  = out_head.data;
  assign out_pop     = o_out_valid && i_out_ready;

  // CREDITS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r <= '0;
    end else begin
      owned_r <= owned_r + CREDIT_W'(launch) - CREDIT_W'(drop) - CREDIT_W'(out_pop);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  int   in_lanes_r;
  int   held;
  logic out_waiting_r;
  out_t out_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_lanes_r    <= 0;
      out_waiting_r <= 1'b0;
    end else begin
      in_lanes_r    <= in_lanes_r + int'(entry_valid_r) - int'(exit_valid);
      out_waiting_r <= o_out_valid && !i_out_ready;
    end
    out_held_r <= out_head;
  end

  assign held = int'(lookup_valid_r) + int'(fetch_valid_r) + int'(white_valid_r)
              + int'(entry_valid_r) + in_lanes_r + int'(out_count);

  a_credits_match_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(owned_r) == held);

  a_credits_never_negative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(owned_r) + int'(launch) >= int'(drop) + int'(out_pop));

  a_credits_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owned_r <= CREDITS);

  a_no_double_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch |-> !entered_r[launch_tag]);

  a_launch_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      launch_stored |-> (launch_tag >= wr_tag_t'(WR_TAGS)) ?
        i_rmw_ready[rmw_tag_t'(launch_tag - wr_tag_t'(WR_TAGS))] :
        go_r[launch_tag] && tweak_r[launch_tag]);

  a_fresh_is_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      launch_fresh |-> launch_tag < wr_tag_t'(WR_TAGS));

  a_go_is_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_go_valid[0] || i_go_tag[0] < wr_tag_t'(WR_TAGS))
      && (!i_go_valid[1] || i_go_tag[1] < wr_tag_t'(WR_TAGS)));

  a_wk1_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wk1_valid == white_valid_r);

  a_fresh_tweak_meets_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      white_valid_r && white_fresh_r |-> i_wt_valid && !i_wt_ue && (i_wt_tag == white_tag_r));

  a_out_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exit_valid |-> !out_full);

  a_one_go_per_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_go_valid[0] && i_go_valid[1] && (i_go_tag[0] == i_go_tag[1]))
      && !(i_go_valid[0] && go_r[i_go_tag[0]]) && !(i_go_valid[1] && go_r[i_go_tag[1]]));

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_waiting_r |-> o_out_valid && (out_head == out_held_r));

  a_bypass_without_tweak :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      exit_valid && exit_bypass |-> exit_side.t0 == '0);
`endif

endmodule
