// Four AES encrypt lanes with a shared key schedule, lane entry scheduler, MAC join and output buffer.
module ime_write_lanes
  import ime_pkg::*;
  import ime_aes_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // CLOCK GATING
    input logic i_cg_enable,  // CG_CTRL.ENABLE, registered here
    input logic i_test_en,

    // WRITE ADMISSION (write-side index, plaintext into the write data buffer unless RMW)
    input logic       i_adm_valid,
    input logic       i_adm_rmw,
    input wr_tag_t    i_adm_tag,
    input wr_tag_t    i_adm_wr_tag,     // write pool's head, i_adm_tag of a write
    input rmw_tag_t   i_adm_rmw_tag,    // RMW pool's head, i_adm_tag - WR_TAGS of an RMW
    input kid_t       i_adm_kid,
    input logic       i_adm_epoch,
    input cipher_e    i_adm_cipher,
    input logic       i_adm_integrity,
    input line_idx_t  i_adm_line,
    input line_data_t i_adm_data,

    // FORWARD READ OF THE WRITE DATA BUFFER COPY
    input  logic       i_wdbf_req,
    input  wr_tag_t    i_wdbf_wtag,
    input  rd_tag_t    i_wdbf_rtag,
    output logic       o_fwd_valid,  // WDBF_LATENCY cycles after i_wdbf_req
    output rd_tag_t    o_fwd_tag,
    output line_data_t o_fwd_data,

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
    output logic    o_ue_valid,    // line dropped on an uncorrectable k1 or MAC key word
    output wr_tag_t o_ue_tag,
    output logic    o_kg_valid,    // host write whose last key words came back correctable
    output wr_tag_t o_kg_tag,

    // W-MAC LOOKUP (kid and epoch of the W-K1 lookup, keys to the MAC unit)
    output logic    o_wmac_req,
    input  logic    i_wmac_valid,
    input  logic    i_wmac_ue,
    output logic    o_mkey_we,     // the W-MAC word of this cycle belongs to o_mkey_tag
    output wr_tag_t o_mkey_tag,

    // INTEGRITY LINES TO THE MAC UNIT
    output logic                   o_mac_read_valid,  // o_mac_valid follows in the next cycle
    output wr_tag_t                o_mac_read_tag,
    output logic                   o_mac_valid,
    output line_data_t             o_mac_text,
    output kid_t                   o_mac_kid,
    output line_idx_t              o_mac_line,
    output wob_slot_t              o_mac_slot,
    input  logic                   i_mac_valid,
    input  wob_slot_t              i_mac_slot,
    input  logic       [MAC_W-1:0] i_mac,

    // CIPHERTEXT TO THE DOWNSTREAM PORT
    output logic                   o_out_valid,
    output wr_tag_t                o_out_tag,
    output line_idx_t              o_out_line,
    output line_data_t             o_out_data,
    output logic       [MAC_W-1:0] o_out_mac,
    input  logic                   i_out_ready
);

  // A credit is held from the launch decision to the output handshake, Nr + 5 cycles at line
  // rate and MAC_LATENCY + 1 more for an integrity line. The buffer has a line for every credit.
  localparam int CREDIT_W = $clog2(WOB_LINES + 1);
  localparam logic [CREDIT_W-1:0] CREDITS = CREDIT_W'(WOB_LINES);
  localparam int WRITE_W = $clog2(WR_TAGS);

  typedef logic [WRITE_W-1:0] write_index_t;  // write tags only, without the RMW positions

  typedef struct packed {
    kid_t    kid;
    logic    epoch;
    cipher_e cipher;
    logic    integrity;
  } tag_info_t;

  typedef struct packed {
    wr_tag_t   tag;
    kid_t      kid;
    logic      integrity;
    line_idx_t line;
    block_t    t0;
  } lane_side_t;

  typedef struct packed {
    wr_tag_t          tag;
    line_idx_t        line;
    line_data_t       data;
    logic [MAC_W-1:0] mac;
  } out_t;

  // Only write tags index the WDB, the WTB and the go and tweak flags.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic write_index_t write_index(input wr_tag_t tag);
    return write_index_t'(tag);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // CLOCK GATING
  logic cg_enable_r;
  logic gate_open;
  logic read_ahead_clk;
  logic entry_clk;

  // PER-TAG STATE
  tag_info_t tag_info_r[WR_INDEXES];
  logic [WR_TAGS-1:0] go_r;
  logic [WR_TAGS-1:0] tweak_r;  // T0 is in the tweak buffer
  logic [WR_INDEXES-1:0] entered_r;
  logic [WR_INDEXES-1:0] ready;
  logic [WR_INDEXES-1:0] adm_hit;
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
  kid_t fetch_kid_r;
  logic fetch_integrity_r;
  logic white_valid_r;
  logic white_fresh_r;
  logic white_rmw_r;
  wr_tag_t white_tag_r;
  cipher_e white_cipher_r;
  kid_t white_kid_r;
  logic white_integrity_r;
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
  logic soon_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  lane_side_t soon_side;  // tag and integrity only
  /* verilator lint_on UNUSEDSIGNAL */
  logic exit_valid;
  logic exit_bypass;
  block_t [BLOCKS-1:0] exit_state;
  lane_side_t exit_side;
  block_t [BLOCKS-1:0] exit_tweaks;
  line_data_t cipher_text;
  logic exit_plain;  // leaves without a MAC

  // MAC PATH
  logic mac_read_valid_r;
  wr_tag_t mac_read_tag_r;
  logic mac_valid_r;
  line_data_t mac_text_r;
  kid_t mac_kid_r;
  line_idx_t mac_line_r;
  wob_slot_t mac_slot_r;

  // OUTPUT BUFFER AND CREDITS
  out_t slot_r[WOB_LINES];
  wob_slot_t free_r[WOB_LINES];
  wob_slot_t free_head_r;
  wob_slot_t free_tail_r;
  logic [CREDIT_W-1:0] free_count_r;
  wob_slot_t ready_r[WOB_LINES];
  wob_slot_t ready_head_r;
  wob_slot_t ready_tail_r;
  logic [CREDIT_W-1:0] ready_count_r;
  wob_slot_t exit_slot;
  wob_slot_t head_slot;
  out_t out_head;
  logic out_pop;
  logic [1:0] ready_pushes;
  logic [CREDIT_W-1:0] owned_r;
  logic ue_valid_r;
  logic kg_valid_r;
  wr_tag_t key_event_tag_r;

  // CLOCK GATING
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cg_enable_r <= 1'b0;
    else cg_enable_r <= i_cg_enable;
  end

  assign gate_open = !i_rst_n || !cg_enable_r;

  // ADMISSION
  // Each entry compares the early head of its own pool, and the late rmw bit only gates the
  // result. A decode of the muxed index was the linked top's worst path.
  always_comb begin
    for (int t = 0; t < WR_INDEXES; t++) begin
      if (t < WR_TAGS) adm_hit[t] = i_adm_valid && !i_adm_rmw && (i_adm_wr_tag == wr_tag_t'(t));
      else adm_hit[t] = i_adm_valid && i_adm_rmw && (i_adm_rmw_tag == rmw_tag_t'(t - WR_TAGS));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < WR_INDEXES; t++) begin
      if (adm_hit[t]) begin
        tag_info_r[t] <= '{
            kid: i_adm_kid,
            epoch: i_adm_epoch,
            cipher: i_adm_cipher,
            integrity: i_adm_integrity
        };
      end
    end
  end

  // Every buffer enable is gated with reset, because the enable registers hold random values
  // until the first reset edge and the buffers must see no access before then.
  ime_write_data_buffer u_wdb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_wr_en(i_adm_valid && !i_adm_rmw && i_rst_n),
      .i_wr_tag(i_adm_wr_tag),
      .i_wr_data(i_adm_data),
      .i_rd_en(fetch_valid_r && !fetch_rmw && i_rst_n),
      .i_rd_tag(fetch_tag_r),
      .o_rd_data(wdb_data),
      .i_fwd_req(i_wdbf_req),
      .i_fwd_wtag(i_wdbf_wtag),
      .i_fwd_rtag(i_wdbf_rtag),
      .o_fwd_valid(o_fwd_valid),
      .o_fwd_tag(o_fwd_tag),
      .o_fwd_data(o_fwd_data)
  );

  ime_ram_1r1w #(
      .DEPTH(WR_INDEXES),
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
      .i_wr_addr(write_index(i_wt_tag)),
      .i_wr_data(i_wt_tweak[BLOCK_W-1:0]),
      .i_rd_en(fetch_valid_r && !fetch_fresh_r && !fetch_rmw && i_rst_n),
      .i_rd_addr(write_index(fetch_tag_r)),
      .o_rd_data(wtb_data)
  );

  // PER-TAG FLAGS
  // Admission clears a tag before the go of the same cycle sets it again. Only write tags carry
  // a go and a tweak flag, because RMW lines are ready once merged.
  assign wt_write = i_wt_tag < wr_tag_t'(WR_TAGS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      go_r      <= '0;
      tweak_r   <= '0;
      entered_r <= '0;
    end else begin
      for (int t = 0; t < WR_TAGS; t++) begin
        if (adm_hit[t]) begin
          go_r[t]    <= 1'b0;
          tweak_r[t] <= 1'b0;
        end
      end
      entered_r <= entered_r & ~adm_hit;
      for (int k = 0; k < 2; k++) begin
        if (i_go_valid[k]) go_r[write_index(i_go_tag[k])] <= 1'b1;
      end
      if (i_wt_valid && !i_wt_ue && wt_write) tweak_r[write_index(i_wt_tag)] <= 1'b1;
      if (launch) entered_r[launch_tag] <= 1'b1;
    end
  end

  // A merged RMW line is ready as soon as the engine holds it, and T0 comes with its data.
  assign ready = {i_rmw_ready, (go_r & tweak_r)} & ~entered_r;

  // STORED CANDIDATE
  // Round-robin over woken writes whose tweak sits in the buffer and merged RMW lines. One
  // pointer over both classes keeps either from starving the other.
  ime_rr_candidate #(
      .N(WR_INDEXES)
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
    fresh_go = soon_write && go_r[write_index(i_wt_soon_tag)];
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
  assign o_wmac_req     = lookup_valid_r && lookup_info_r.integrity;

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
    fetch_kid_r <= lookup_info_r.kid;
    fetch_integrity_r <= lookup_info_r.integrity;
  end

  // READ-AHEAD REGISTER
  ime_clock_gate u_gate_read_ahead (
      .i_clk(i_clk),
      .i_en(fetch_valid_r || gate_open),
      .i_test_en(i_test_en),
      .o_gclk(read_ahead_clk)
  );

  always_ff @(posedge read_ahead_clk) begin
    white_fresh_r  <= fetch_fresh_r;
    white_rmw_r    <= fetch_rmw;
    white_tag_r    <= fetch_tag_r;
    white_cipher_r <= fetch_cipher_r;
    white_kid_r <= fetch_kid_r;
    white_integrity_r <= fetch_integrity_r;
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

  // An uncorrectable W-MAC word drops an integrity line exactly like a bad k1 word.
  assign enter = white_valid_r && !i_wk1_ue && !(white_integrity_r && i_wmac_ue);
  assign drop = white_valid_r && !enter;

  // H and Km go to the MAC unit's key table at the line's own index.
  assign o_mkey_we = white_valid_r && white_integrity_r;
  assign o_mkey_tag = white_tag_r;

  // LANE ENTRY
  // A host write that enters has passed its last key reads, which the CAM needs before it lets
  // a read take the write's data. The event leaves with the same timing as a drop.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_valid_r <= 1'b0;
      ue_valid_r    <= 1'b0;
      kg_valid_r    <= 1'b0;
    end else begin
      entry_valid_r <= enter;
      ue_valid_r    <= drop;
      kg_valid_r    <= enter && !white_rmw_r;
    end
  end

  ime_clock_gate u_gate_entry (
      .i_clk(i_clk),
      .i_en(enter || gate_open),
      .i_test_en(i_test_en),
      .o_gclk(entry_clk)
  );

  always_ff @(posedge entry_clk) begin
    entry_xts256_r <= (white_cipher_r == CIPH_XTS256);
    entry_bypass_r <= white_bypass;
    entry_state_r <= whitened;
    entry_key_r <= i_wk1_key;
    entry_side_r <= '{
        tag: white_tag_r,
        kid: white_kid_r,
        integrity: white_integrity_r,
        line: line_data,
        t0: tweaks[0]
    };
  end

  // A dropped line reports its tag from here, so this register stays on the free clock.
  always_ff @(posedge i_clk) begin
    key_event_tag_r <= white_tag_r;
  end

  assign o_ue_valid = ue_valid_r;
  assign o_ue_tag   = key_event_tag_r;
  assign o_kg_valid = kg_valid_r;
  assign o_kg_tag   = key_event_tag_r;

  // LANES
  ime_aes_enc_pipe #(
      .LANES (BLOCKS),
      .SIDE_W($bits(lane_side_t))
  ) u_lanes (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_gate_open(gate_open),
      .i_test_en(i_test_en),
      .i_valid(entry_valid_r),
      .i_xts256(entry_xts256_r),
      .i_bypass(entry_bypass_r),
      .i_state(entry_state_r),
      .i_key(entry_key_r),
      .i_side(entry_side_r),
      .o_soon_valid(soon_valid),
      .o_soon_side(soon_side),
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

  // MAC PATH
  // The key table read leaves from flops a cycle ahead of the line, and the line enters the MAC
  // unit from flops, so neither the final round nor the tweak XOR reaches the GF multipliers.
  assign exit_plain = exit_valid && !exit_side.integrity;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mac_read_valid_r <= 1'b0;
      mac_valid_r      <= 1'b0;
    end else begin
      mac_read_valid_r <= soon_valid && soon_side.integrity;
      mac_valid_r      <= exit_valid && exit_side.integrity;
    end
  end

  always_ff @(posedge i_clk) begin
    mac_read_tag_r <= soon_side.tag;
    mac_text_r     <= cipher_text;
    mac_kid_r      <= exit_side.kid;
    mac_line_r     <= exit_side.line;
    mac_slot_r     <= exit_slot;
  end

  assign o_mac_read_valid = mac_read_valid_r;
  assign o_mac_read_tag   = mac_read_tag_r;
  assign o_mac_valid      = mac_valid_r;
  assign o_mac_text       = mac_text_r;
  assign o_mac_kid        = mac_kid_r;
  assign o_mac_line       = mac_line_r;
  assign o_mac_slot       = mac_slot_r;

  // OUTPUT BUFFER
  // Every line takes a slot at its lane exit. A line without integrity is ready at once and an
  // integrity line when its MAC comes back, so lines leave in the order they become ready.
  function automatic wob_slot_t wob_advance(input wob_slot_t position, input logic [1:0] step);
    logic [WOB_SLOT_W:0] sum;
    sum = {1'b0, position} + (WOB_SLOT_W + 1)'(step);
    if (sum >= (WOB_SLOT_W + 1)'(WOB_LINES)) sum = sum - (WOB_SLOT_W + 1)'(WOB_LINES);
    return sum[WOB_SLOT_W-1:0];
  endfunction

  assign exit_slot = free_r[free_head_r];
  assign head_slot = ready_r[ready_head_r];
  assign out_head = slot_r[head_slot];
  assign ready_pushes = 2'(i_mac_valid) + 2'(exit_plain);

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < WOB_LINES; k++) begin
      if (exit_valid && (exit_slot == wob_slot_t'(k))) begin
        slot_r[k] <= '{tag: exit_side.tag, line: exit_side.line, data: cipher_text, mac: '0};
      end
      if (i_mac_valid && (i_mac_slot == wob_slot_t'(k))) slot_r[k].mac <= i_mac;
    end
  end

  // FREE SLOTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < WOB_LINES; k++) free_r[k] <= wob_slot_t'(k);
      free_head_r  <= '0;
      free_tail_r  <= '0;
      free_count_r <= CREDITS;
    end else begin
      if (out_pop) free_r[free_tail_r] <= head_slot;
      if (exit_valid) free_head_r <= wob_advance(free_head_r, 2'd1);
      if (out_pop) free_tail_r <= wob_advance(free_tail_r, 2'd1);
      free_count_r <= free_count_r + CREDIT_W'(out_pop) - CREDIT_W'(exit_valid);
    end
  end

  // READY QUEUE
  // A MAC that comes back and a plain line that leaves the lanes in the same cycle are both
  // queued, the MAC first, so neither path ever waits.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_head_r  <= '0;
      ready_tail_r  <= '0;
      ready_count_r <= '0;
    end else begin
      if (out_pop) ready_head_r <= wob_advance(ready_head_r, 2'd1);
      ready_tail_r  <= wob_advance(ready_tail_r, ready_pushes);
      ready_count_r <= ready_count_r + CREDIT_W'(ready_pushes) - CREDIT_W'(out_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_mac_valid) ready_r[ready_tail_r] <= i_mac_slot;
    if (exit_plain) ready_r[wob_advance(ready_tail_r, 2'(i_mac_valid))] <= exit_slot;
  end

  assign o_out_valid = (ready_count_r != '0);
  assign o_out_tag   = out_head.tag;
  assign o_out_line  = out_head.line;
  assign o_out_data  = out_head.data;
  assign o_out_mac   = out_head.mac;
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
  int                           in_lanes_r;
  int                           held;
  logic                         out_waiting_r;
  out_t                         out_held_r;
  logic         [WOB_LINES-1:0] mac_waiting_r;  // slot holds an integrity line without its MAC
  write_index_t                 launch_write;
  write_index_t [          1:0] go_write;

  assign launch_write = write_index(launch_tag);
  assign go_write[0]  = write_index(i_go_tag[0]);
  assign go_write[1]  = write_index(i_go_tag[1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_lanes_r    <= 0;
      out_waiting_r <= 1'b0;
      mac_waiting_r <= '0;
    end else begin
      in_lanes_r    <= in_lanes_r + int'(entry_valid_r) - int'(exit_valid);
      out_waiting_r <= o_out_valid && !i_out_ready;
      if (i_mac_valid) mac_waiting_r[i_mac_slot] <= 1'b0;
      if (exit_valid && exit_side.integrity) mac_waiting_r[exit_slot] <= 1'b1;
    end
    out_held_r <= out_head;
  end

  assign held = int'(lookup_valid_r) + int'(fetch_valid_r) + int'(white_valid_r)
              + int'(entry_valid_r) + in_lanes_r + WOB_LINES - int'(free_count_r);

  a_adm_heads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_adm_valid |-> i_adm_tag == (i_adm_rmw ? wr_tag_t'(WR_TAGS) + wr_tag_t'(i_adm_rmw_tag) : i_adm_wr_tag));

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
        go_r[launch_write] && tweak_r[launch_write]);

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exit_valid |-> free_count_r != '0);

  a_slots_accounted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(ready_count_r) + $countones(
      mac_waiting_r
  ) + int'(free_count_r) == WOB_LINES);

  a_mac_for_waiting_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mac_valid |-> mac_waiting_r[i_mac_slot]);

  a_wmac_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wmac_valid == (white_valid_r && white_integrity_r));

  a_mac_read_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mac_read_valid_r == (exit_valid && exit_side.integrity)
      && (!mac_read_valid_r || (mac_read_tag_r == exit_side.tag)));

  a_plain_without_mac :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_valid && !tag_info_r[o_out_tag].integrity |-> o_out_mac == '0);

  a_one_go_per_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_go_valid[0] && i_go_valid[1] && (i_go_tag[0] == i_go_tag[1]))
      && !(i_go_valid[0] && go_r[go_write[0]]) && !(i_go_valid[1] && go_r[go_write[1]]));

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_waiting_r |-> o_out_valid && (out_head == out_held_r));

  a_one_key_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_kg_valid && o_ue_valid));

  a_bypass_without_tweak :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      exit_valid && exit_bypass |-> exit_side.t0 == '0);
`endif

endmodule
