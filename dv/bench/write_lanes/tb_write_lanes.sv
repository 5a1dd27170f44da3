// Unit testbench of the write lanes and the MAC unit behind the tweak engine, against the C model.
module tb_write_lanes;

  import ime_pkg::*;
  import ime_dpi_pkg::*;

  localparam int KEY_SLOTS = 24;
  localparam int DRAIN_LIMIT = 4000;
  localparam int GO_DELAY = 2;
  localparam int MODES = 3;

  typedef struct {
    int               tag;
    kid_t             kid;
    logic             epoch;
    cipher_e          cipher;
    logic             integrity;
    line_idx_t        line;
    line_data_t       plain;
    line_data_t       cipher_text;
    logic [MAC_W-1:0] mac;
    logic             k2_ue;
    bit               rmw;         // merged RMW line, data and T0 from the engine stand-in
    block_t           t0;
    bit               t0_ready;
    bit               launched;
    bit               kg_seen;
    longint           admitted;
    longint           go_due;
    bit               go_sent;
    longint           first_valid;
  } op_t;

  typedef struct {
    logic valid;
    key_t key;
    logic ue;
  } lookup_t;

  typedef struct {
    kid_t kid;
    logic epoch;
  } kid_epoch_t;

  typedef struct {
    longint    due;
    wob_slot_t slot;
  } mac_due_t;

  typedef struct {
    bit   good;
    kid_t kid;
    logic epoch;
  } key_result_t;

  typedef struct {
    rd_tag_t    tag;
    line_data_t data;
  } fwd_expect_t;

  // SETTINGS
  string                  test_name;
  int                     seed;
  int                     cycles;
  int                     rate_pct;
  int                     xts256_pct;
  int                     bypass_pct;
  int                     k2_ue_pct;
  int                     k1_ue_pct;
  int                     ready_pct;
  int                     go_late_pct;
  int                     go_max;
  int                     stall_per_mille;
  int                     min_rate_pct;
  int                     integrity_pct;
  int                     mac_ue_pct;
  int                     min_both;
  bit                     idle;
  int                     reset_every;
  int                     fwd_pct;
  int                     rmw_pct;

  // KEY STORE STAND-IN
  kid_t                   slot_kid         [KEY_SLOTS];
  key_t                   slot_k1          [KEY_SLOTS];
  key_t                   slot_k2          [KEY_SLOTS];
  cipher_e                slot_cipher      [KEY_SLOTS];
  logic                   slot_integrity   [KEY_SLOTS];
  mac_key_t               slot_mac_key     [KEY_SLOTS];
  lookup_t                wk2_bank_r;
  lookup_t                wk1_bank_r;
  lookup_t                wmac_bank_r;
  int                     stall_left;
  bit                     stall_next;
  bit                     last_stall;
  bit                     last_stall_early;
  bit                     last_wk1;
  int                     stall_count;
  int                     busy_stalls;
  int                     k1_lookups       [int];
  int                     mac_lookups      [int];
  kid_epoch_t             k1_ue_queue      [        $];
  mac_due_t               mac_due          [        $];
  key_result_t            key_result       [  longint];  // by the cycle of its event
  line_data_t             wdb_model        [  WR_TAGS];
  bit                     wdb_written      [  WR_TAGS];
  fwd_expect_t            fwd_expect       [  longint];  // by the cycle of the line out

  // SCOREBOARD
  op_t                    ops              [int];
  longint                 now;
  bit                     stimulus_on;
  int                     admitted_count;
  int                     written_count;
  int                     k1_drop_count;
  int                     k2_fail_count;
  int                     reset_drop_count;
  int                     window_writes;
  int                     mac_line_count;
  int                     mac_drop_count;
  int                     both_ready_count;
  int                     in_flight;
  int                     in_flight_max;
  int                     kg_count;
  int                     kg_missing;  // good key words without an event, one per RMW line
  int                     rmw_written;
  int                     rmw_count;
  int                     fwd_count;
  int                     fwd_live;  // forward reads of a write in flight
  int                     admitted_tag;  // tag admitted by the current drive, or -1
  int                     fwd_read_tag = -1;  // write tag of the WDB-F request just driven
  longint                 latency_min      [  2*MODES];
  longint                 latency_max      [  2*MODES];
  longint                 latency_sum      [  2*MODES];
  int                     latency_count    [  2*MODES];

  // DUT
  logic                   clk;
  logic                   rst_n;
  logic                   adm_valid;
  wr_tag_t                adm_tag;
  wr_tag_t                adm_wr_tag;
  rmw_tag_t               adm_rmw_tag;
  kid_t                   adm_kid;
  logic                   adm_epoch;
  cipher_e                adm_cipher;
  logic                   adm_integrity;
  line_idx_t              adm_line;
  line_data_t             adm_data;
  logic                   wk2_req;
  kid_t                   wk2_kid;
  logic                   wk2_epoch;
  logic                   wk2_valid;
  key_t                   wk2_key;
  logic                   wk2_ue;
  logic                   wt_soon;
  wr_tag_t                wt_soon_tag;
  logic                   wt_valid;
  wr_tag_t                wt_tag;
  line_data_t             wt_tweak;
  logic                   wt_ue;
  logic                   wt_pass;
  logic       [      1:0] go_valid;
  wr_tag_t    [      1:0] go_tag;
  logic                   bank_stall;
  logic                   bank_stall_early;
  logic                   wk1_req;
  kid_t                   wk1_kid;
  logic                   wk1_epoch;
  logic                   wk1_valid;
  key_t                   wk1_key;
  logic                   wk1_ue;
  logic                   ue_valid;
  wr_tag_t                ue_tag;
  logic                   wmac_req;
  logic                   wmac_valid;
  key_t                   wmac_key;
  logic                   wmac_ue;
  logic                   mkey_we;
  wr_tag_t                mkey_tag;
  logic                   mac_read_valid;
  wr_tag_t                mac_read_tag;
  logic                   mac_in_valid;
  logic                   mac_read_valid_q;
  wr_tag_t                mac_read_tag_q;
  line_data_t             mac_in_text;
  kid_t                   mac_in_kid;
  line_idx_t              mac_in_line;
  wob_slot_t              mac_in_slot;
  logic                   mac_out_valid;
  wob_slot_t              mac_out_slot;
  logic       [MAC_W-1:0] mac_out;
  logic                   out_valid;
  wr_tag_t                out_tag;
  line_idx_t              out_line;
  line_data_t             out_data;
  logic       [MAC_W-1:0] out_mac;
  logic                   out_ready;
  logic                   rk2_req;
  kid_t                   rk2_kid;
  logic                   rk2_epoch;
  logic                   rt_start;
  rd_tag_t                rt_start_tag;
  logic                   rt_valid;
  rd_tag_t                rt_tag;
  block_t                 rt_t0;
  logic                   rt_ue;
  logic                   adm_rmw;
  logic       [RMW_TAGS-1:0] rmw_ready;
  logic                   rmw_read_en;
  rmw_tag_t               rmw_read_tag;
  line_data_t             rmw_data;
  block_t                 rmw_t0;
  logic                   wdbf_req;
  wr_tag_t                wdbf_wtag;
  rd_tag_t                wdbf_rtag;
  logic                   fwd_valid;
  rd_tag_t                fwd_tag;
  line_data_t             fwd_data;
  logic                   kg_valid;
  wr_tag_t                kg_tag;

  ime_tweak_engine u_tweak_engine (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_rd_valid(1'b0),
      .i_rd_tag('0),
      .i_rd_kid('0),
      .i_rd_epoch(1'b0),
      .i_rd_cipher(CIPH_BYPASS),
      .i_rd_line('0),
      .i_wr_valid(adm_valid),
      .i_wr_tag(adm_tag),
      .i_wr_kid(adm_kid),
      .i_wr_epoch(adm_epoch),
      .i_wr_cipher(adm_cipher),
      .i_wr_line(adm_line),
      .i_wr_job(1'b0),
      .i_wr_dst_kid(adm_kid),
      .i_wr_dst_epoch(adm_epoch),
      .i_wr_dst_cipher(adm_cipher),
      .o_rk2_req(rk2_req),
      .o_rk2_kid(rk2_kid),
      .o_rk2_epoch(rk2_epoch),
      .i_rk2_valid(1'b0),
      .i_rk2_key('0),
      .i_rk2_ue(1'b0),
      .o_wk2_req(wk2_req),
      .o_wk2_kid(wk2_kid),
      .o_wk2_epoch(wk2_epoch),
      .i_wk2_valid(wk2_valid),
      .i_wk2_key(wk2_key),
      .i_wk2_ue(wk2_ue),
      .o_rt_start(rt_start),
      .o_rt_start_tag(rt_start_tag),
      .o_rt_valid(rt_valid),
      .o_rt_tag(rt_tag),
      .o_rt_t0(rt_t0),
      .o_rt_ue(rt_ue),
      .o_wt_soon(wt_soon),
      .o_wt_soon_tag(wt_soon_tag),
      .o_wt_valid(wt_valid),
      .o_wt_tag(wt_tag),
      .o_wt_tweak(wt_tweak),
      .o_wt_ue(wt_ue),
      .o_wt_pass(wt_pass)
  );

  ime_write_lanes u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_adm_valid(adm_valid),
      .i_adm_rmw(adm_rmw),
      .i_adm_tag(adm_tag),
      .i_adm_wr_tag(adm_wr_tag),
      .i_adm_rmw_tag(adm_rmw_tag),
      .i_adm_kid(adm_kid),
      .i_adm_epoch(adm_epoch),
      .i_adm_cipher(adm_cipher),
      .i_adm_integrity(adm_integrity),
      .i_adm_line(adm_line),
      .i_adm_data(adm_data),
      .i_wdbf_req(wdbf_req),
      .i_wdbf_wtag(wdbf_wtag),
      .i_wdbf_rtag(wdbf_rtag),
      .o_fwd_valid(fwd_valid),
      .o_fwd_tag(fwd_tag),
      .o_fwd_data(fwd_data),
      .i_wt_soon(wt_soon),
      .i_wt_soon_tag(wt_soon_tag),
      .i_wt_valid(wt_valid),
      .i_wt_tag(wt_tag),
      .i_wt_tweak(wt_tweak),
      .i_wt_ue(wt_ue),
      .i_go_valid(go_valid),
      .i_go_tag(go_tag),
      .i_rmw_ready(rmw_ready),
      .o_rmw_read_en(rmw_read_en),
      .o_rmw_read_tag(rmw_read_tag),
      .i_rmw_data(rmw_data),
      .i_rmw_t0(rmw_t0),
      .i_bank_stall_early(bank_stall_early),
      .o_wk1_req(wk1_req),
      .o_wk1_kid(wk1_kid),
      .o_wk1_epoch(wk1_epoch),
      .i_wk1_valid(wk1_valid),
      .i_wk1_key(wk1_key),
      .i_wk1_ue(wk1_ue),
      .o_ue_valid(ue_valid),
      .o_ue_tag(ue_tag),
      .o_kg_valid(kg_valid),
      .o_kg_tag(kg_tag),
      .o_wmac_req(wmac_req),
      .i_wmac_valid(wmac_valid),
      .i_wmac_ue(wmac_ue),
      .o_mkey_we(mkey_we),
      .o_mkey_tag(mkey_tag),
      .o_mac_read_valid(mac_read_valid),
      .o_mac_read_tag(mac_read_tag),
      .o_mac_valid(mac_in_valid),
      .o_mac_text(mac_in_text),
      .o_mac_kid(mac_in_kid),
      .o_mac_line(mac_in_line),
      .o_mac_slot(mac_in_slot),
      .i_mac_valid(mac_out_valid),
      .i_mac_slot(mac_out_slot),
      .i_mac(mac_out),
      .o_out_valid(out_valid),
      .o_out_tag(out_tag),
      .o_out_line(out_line),
      .o_out_data(out_data),
      .o_out_mac(out_mac),
      .i_out_ready(out_ready)
  );

  ime_mac_gen u_mac_gen (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_key_we(mkey_we),
      .i_key_tag(mkey_tag),
      .i_key(wmac_key),
      .i_read_valid(mac_read_valid),
      .i_read_tag(mac_read_tag),
      .i_valid(mac_in_valid),
      .i_text(mac_in_text),
      .i_kid(mac_in_kid),
      .i_line(mac_in_line),
      .i_slot(mac_in_slot),
      .o_valid(mac_out_valid),
      .o_slot(mac_out_slot),
      .o_mac(mac_out)
  );

  // CHECKING
  task automatic fail(input string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, now);
    $fatal(1, reason);
  endtask

  function automatic int percent();
    return int'($urandom_range(99, 0));
  endfunction

  // Integrity lines are counted apart from the others in modes 3 to 5.
  function automatic int mode_of(input cipher_e cipher, input logic integrity);
    return ((cipher == CIPH_BYPASS) ? 0 : (cipher == CIPH_XTS128) ? 1 : 2) + (integrity ? MODES : 0);
  endfunction

  function automatic string mode_name(input int mode);
    string name;
    name = (mode % MODES == 0) ? "bypass" : (mode % MODES == 1) ? "XTS-128" : "XTS-256";
    return (mode >= MODES) ? {name, " MAC"} : name;
  endfunction

  // Idle budget from admission to o_out_valid: key 2, tweak Nr, lanes Nr, read-ahead 1, and for
  // an integrity line the MAC register, the MAC pipe and the ready queue
  function automatic int budget_of(input int mode);
    int nr;
    nr = (mode % MODES == 2) ? NR_XTS256 : NR_XTS128;
    return 2 + nr + nr + 1 + ((mode >= MODES) ? MAC_LATENCY + 1 : 0);
  endfunction

  function automatic int lookup_key(input kid_t kid, input logic epoch);
    return 2 * int'(kid) + int'(epoch);
  endfunction

  // KEYS
  task automatic make_keys();
    slot_kid[0]       = '0;
    slot_k1[0]        = '0;
    slot_k2[0]        = '0;
    slot_cipher[0]    = CIPH_BYPASS;
    slot_integrity[0] = 1'b0;
    slot_mac_key[0]   = '0;
    for (int s = 1; s < KEY_SLOTS; s++) begin
      slot_kid[s] = kid_t'(s * 21 + int'($urandom_range(20, 1)));
      for (int w = 0; w < 8; w++) begin
        slot_k1[s][32*w+:32] = $urandom();
        slot_k2[s][32*w+:32] = $urandom();
      end
      slot_cipher[s] = (percent() < 50) ? CIPH_XTS256 : CIPH_XTS128;
      slot_integrity[s] = percent() < integrity_pct;
      slot_mac_key[s] = '{
          km: {$urandom(), $urandom(), $urandom(), $urandom()},
          h: {$urandom(), $urandom(), $urandom(), $urandom()}
      };
      if (slot_cipher[s] == CIPH_XTS128) begin
        slot_k1[s][255:128] = '0;
        slot_k2[s][255:128] = '0;
      end
    end
  endtask

  function automatic int slot_of(input kid_t kid);
    for (int s = 0; s < KEY_SLOTS; s++) if (slot_kid[s] == kid) return s;
    return -1;
  endfunction

  function automatic int pick_slot();
    int      roll;
    cipher_e want;
    roll = percent();
    if (roll < bypass_pct) return 0;
    want = (roll < bypass_pct + xts256_pct) ? CIPH_XTS256 : CIPH_XTS128;
    for (int tries = 0; tries < 200; tries++) begin
      int s;
      s = int'($urandom_range(KEY_SLOTS - 1, 1));
      if (slot_cipher[s] == want) return s;
    end
    return 0;
  endfunction

  // ADMISSION
  function automatic int free_rmw_tag();
    int free[$];
    for (int r = 0; r < RMW_TAGS; r++) if (!ops.exists(WR_TAGS + r)) free.push_back(WR_TAGS + r);
    if (free.size() == 0) return -1;
    return free[$urandom_range(free.size() - 1, 0)];
  endfunction

  task automatic admit();
    op_t op;
    int  slot;
    int  tag;
    tag = -1;
    if (rmw_pct > 0 && percent() < rmw_pct) tag = free_rmw_tag();
    if (tag < 0) begin
      do tag = int'($urandom_range(WR_TAGS - 1, 0)); while (ops.exists(tag) || tag == fwd_read_tag);
    end
    op.rmw = tag >= WR_TAGS;
    op.t0 = '0;
    op.t0_ready = 1'b0;
    op.launched = 1'b0;
    op.kg_seen = 1'b0;
    slot = pick_slot();
    op.tag = tag;
    op.kid = slot_kid[slot];
    op.epoch = 1'($urandom());
    op.cipher = slot_cipher[slot];
    op.integrity = slot_integrity[slot];
    op.line = {$urandom(), $urandom()};
    for (int w = 0; w < LINE_W / 32; w++) op.plain[32*w+:32] = $urandom();
    if (op.cipher == CIPH_BYPASS) begin
      op.cipher_text = op.plain;
    end else begin
      dpi_xts_encrypt_line(slot_k1[slot], slot_k2[slot], op.cipher == CIPH_XTS256 ? 8 : 4,
                           64'(op.line), op.plain, op.cipher_text);
    end
    op.mac = '0;
    if (op.integrity) begin
      op.mac = MAC_W'(dpi_mac_line(slot_mac_key[slot].h, slot_mac_key[slot].km, 64'(op.line),
                                   int'(op.kid), op.cipher_text));
    end
    op.k2_ue = percent() < k2_ue_pct;
    op.admitted = now + 1;
    op.go_due = op.admitted + GO_DELAY;
    if (percent() < go_late_pct) op.go_due = op.admitted + longint'($urandom_range(go_max, 0));
    op.go_sent = 1'b0;
    op.first_valid = -1;
    ops[tag] = op;
    admitted_count++;
    adm_valid  <= 1'b1;
    adm_tag    <= wr_tag_t'(tag);
    // the other pool's head is whatever that pool holds, here a count that draws no random number
    adm_wr_tag <= op.rmw ? wr_tag_t'(admitted_count % WR_TAGS) : wr_tag_t'(tag);
    adm_rmw_tag <= op.rmw ? rmw_tag_t'(tag - WR_TAGS) : rmw_tag_t'(admitted_count % RMW_TAGS);
    adm_kid    <= op.kid;
    adm_epoch  <= op.epoch;
    adm_cipher <= op.cipher;
    adm_integrity <= op.integrity;
    adm_line   <= op.line;
    adm_data   <= op.plain;
    adm_rmw    <= op.rmw;
    admitted_tag = tag;
    if (op.rmw) begin
      adm_data <= ~op.plain;
      rmw_count++;
    end else begin
      wdb_model[tag]   = op.plain;
      wdb_written[tag] = 1'b1;
    end
  endtask

  task automatic finish_op(input int tag);
    ops.delete(tag);
  endtask

  // KEY STORE STAND-IN
  // Both banks answer two cycles after the request. A W-K1 word is made uncorrectable at random.
  task automatic serve_lookups();
    lookup_t next;
    lookup_t mac_next;
    int      slot;

    // Every bank lookup pauses in both switch stall cycles. The write lanes see only the early
    // flag, a cycle ahead, so their W-K1 lookups are checked against it.
    if (last_stall_early && wk1_req) begin
      fail("W-K1 lookup from the write lanes in the cycle after the early stall flag");
    end
    if (bank_stall && wk2_req) fail("W-K2 lookup during a switch stall");
    last_stall_early = bank_stall_early;

    // Stalls that cut into a W-K1 lookup stream
    if (bank_stall && !last_stall) begin
      stall_count++;
      if (last_wk1) busy_stalls++;
    end
    last_stall = bank_stall;
    last_wk1 = wk1_req;

    next = '{valid: 1'b0, key: '0, ue: 1'b0};
    if (wk2_req) begin
      int tag;
      tag = -1;
      foreach (ops[t]) if (ops[t].admitted == now) tag = t;
      if (tag < 0) fail("W-K2 lookup without an admission");
      if (wk2_kid !== ops[tag].kid || wk2_epoch !== ops[tag].epoch) fail("W-K2 kid or epoch");
      next.valid = 1'b1;
      next.ue = ops[tag].k2_ue;
      next.key = next.ue ? '0 : slot_k2[slot_of(wk2_kid)];
    end
    wk2_valid <= wk2_bank_r.valid;
    wk2_key <= wk2_bank_r.key;
    wk2_ue <= wk2_bank_r.ue;
    wk2_bank_r = next;

    next = '{valid: 1'b0, key: '0, ue: 1'b0};
    mac_next = '{valid: 1'b0, key: '0, ue: 1'b0};
    if (wmac_req && !wk1_req) fail("W-MAC lookup without W-K1");
    if (wk1_req) begin
      slot = slot_of(wk1_kid);
      if (slot < 0) fail("W-K1 lookup of an unknown kid");
      next.valid = 1'b1;
      next.ue = percent() < k1_ue_pct;
      next.key = next.ue ? '0 : slot_k1[slot];
      if (!k1_lookups.exists(lookup_key(wk1_kid, wk1_epoch)))
        k1_lookups[lookup_key(wk1_kid, wk1_epoch)] = 0;
      k1_lookups[lookup_key(wk1_kid, wk1_epoch)]++;

      // The W-MAC lookup goes out with W-K1 and uses its kid and epoch, for integrity lines
      // only. An uncorrectable MAC key word drops the line like a bad k1 word.
      if (wmac_req != slot_integrity[slot]) fail("W-MAC lookup does not follow the integrity flag");
      if (wmac_req) begin
        mac_next.valid = 1'b1;
        mac_next.ue = percent() < mac_ue_pct;
        mac_next.key = mac_next.ue ? '0 : slot_mac_key[slot];
        if (mac_next.ue && !next.ue) mac_drop_count++;
        if (!mac_lookups.exists(lookup_key(wk1_kid, wk1_epoch)))
          mac_lookups[lookup_key(wk1_kid, wk1_epoch)] = 0;
        mac_lookups[lookup_key(wk1_kid, wk1_epoch)]++;
      end
      if (next.ue || mac_next.ue) k1_ue_queue.push_back('{kid: wk1_kid, epoch: wk1_epoch});
      key_result[now+3] = '{good: !(next.ue || mac_next.ue), kid: wk1_kid, epoch: wk1_epoch};
    end
    wk1_valid <= wk1_bank_r.valid;
    wk1_key <= wk1_bank_r.key;
    wk1_ue <= wk1_bank_r.ue;
    wk1_bank_r = next;
    wmac_valid <= wmac_bank_r.valid;
    wmac_key <= wmac_bank_r.key;
    wmac_ue <= wmac_bank_r.ue;
    wmac_bank_r = mac_next;
  endtask

  // Every line that leaves or is dropped must have made exactly one W-K1 lookup with its kid and epoch
  task automatic close_lookup(input int tag);
    int key;
    key = lookup_key(ops[tag].kid, ops[tag].epoch);
    if (!k1_lookups.exists(key) || k1_lookups[key] == 0)
      fail($sformatf("tag %0d left without a W-K1 lookup", tag));
    k1_lookups[key]--;
    if (ops[tag].integrity) begin
      if (!mac_lookups.exists(key) || mac_lookups[key] == 0)
        fail($sformatf("integrity tag %0d left without a W-MAC lookup", tag));
      mac_lookups[key]--;
    end
  endtask

  // The MAC path never waits: every integrity line that enters the MAC unit comes back exactly
  // MAC_LATENCY cycles later with its slot.
  task automatic check_mac_path();
    if (mac_out_valid) begin
      mac_due_t head;
      if (mac_due.size() == 0) fail("MAC out of the MAC unit without a line in");
      head = mac_due.pop_front();
      if (head.due != now || head.slot != mac_out_slot) fail("MAC unit output out of step");
      mac_line_count++;
    end else if (mac_due.size() != 0 && mac_due[0].due <= now) begin
      fail("MAC unit output missing");
    end
    if (mac_in_valid) mac_due.push_back('{due: now + MAC_LATENCY, slot: mac_in_slot});

    // The key table is read for exactly the integrity line that enters the MAC unit next cycle
    if (mac_in_valid != mac_read_valid_q) fail("key table read and MAC unit entry out of step");
    if (mac_read_valid && !(ops.exists(int'(mac_read_tag)) && ops[int'(mac_read_tag)].integrity))
      fail($sformatf("key table read for tag %0d, which is no integrity line in flight", mac_read_tag));
    if (mac_in_valid && !(ops.exists(int'(mac_read_tag_q)) && mac_in_kid == ops[int'(mac_read_tag_q)].kid))
      fail($sformatf("line into the MAC unit is not tag %0d of the key table read", mac_read_tag_q));
    mac_read_valid_q = mac_read_valid;
    mac_read_tag_q   = mac_read_tag;
    if (mac_out_valid && u_dut.exit_plain) both_ready_count++;

    // Credits: lines between the W-K1 lookup and the output handshake or the drop
    in_flight += int'(wk1_req);
    if (in_flight > in_flight_max) in_flight_max = in_flight;
    if (in_flight > WOB_LINES) fail($sformatf("%0d lines hold credits", in_flight));
  endtask

  // KEYS-GOOD EVENT AND FORWARD READS
  // A W-K1 lookup in cycle L gives its outcome in cycle L + 3, the cycle of a drop. Good key
  // words must give the event exactly for a host write, so every good lookup without an event is
  // counted against the RMW lines, and every host write must have had its event when it leaves.
  task automatic check_forwarding();
    if (key_result.exists(now)) begin
      key_result_t result;
      result = key_result[now];
      key_result.delete(now);
      if (kg_valid === 1'b1) begin
        int tag;
        tag = int'(kg_tag);
        if (!result.good) fail($sformatf("keys-good event of tag %0d after a bad key word", tag));
        if (!ops.exists(tag)) fail($sformatf("keys-good event of tag %0d, not in flight", tag));
        if (ops[tag].rmw) fail($sformatf("keys-good event of RMW line %0d", tag));
        if (ops[tag].kid != result.kid || ops[tag].epoch != result.epoch)
          fail($sformatf("keys-good event of tag %0d is not the line of that lookup", tag));
        if (ops[tag].kg_seen) fail($sformatf("second keys-good event of tag %0d", tag));
        if (!ops[tag].go_sent) fail($sformatf("keys-good event of tag %0d before its go", tag));
        ops[tag].kg_seen = 1'b1;
        kg_count++;
      end else if (kg_valid !== 1'b0) begin
        fail("keys-good valid unknown");
      end else if (result.good) begin
        kg_missing++;
      end
    end else if (kg_valid !== 1'b0) begin
      fail("keys-good event without a W-K1 lookup three cycles earlier");
    end

    if (fwd_expect.exists(now)) begin
      if (fwd_valid !== 1'b1) fail("forward read did not come back after WDBF_LATENCY cycles");
      if (fwd_tag !== fwd_expect[now].tag)
        fail($sformatf("forward read tag %0d, want %0d", fwd_tag, fwd_expect[now].tag));
      if (fwd_data !== fwd_expect[now].data)
        fail($sformatf("forward read of read tag %0d: %h, want %h", fwd_tag, fwd_data,
                       fwd_expect[now].data));
      fwd_expect.delete(now);
      fwd_count++;
    end else if (fwd_valid !== 1'b0) begin
      fail("forward read output without a request");
    end
  endtask

  // OUTPUT CHECKS
  task automatic check_outputs();
    if (wt_valid && wt_pass) fail("second tweak pass of a line that makes one");

    if (wt_valid && !wt_ue && int'(wt_tag) >= WR_TAGS) begin
      int tag;
      tag = int'(wt_tag);
      if (!ops.exists(tag) || !ops[tag].rmw)
        fail($sformatf("tweak for RMW tag %0d not in flight", tag));
      ops[tag].t0 = wt_tweak[BLOCK_W-1:0];
      ops[tag].t0_ready = 1'b1;
    end

    // The engine stand-in answers a merged line read in the next cycle
    if (rmw_read_en) begin
      int tag;
      tag = WR_TAGS + int'(rmw_read_tag);
      if (!ops.exists(tag) || !ops[tag].rmw || !ops[tag].go_sent || ops[tag].launched)
        fail($sformatf("merged line read of RMW tag %0d, not ready", tag));
      ops[tag].launched = 1'b1;
      rmw_data <= ops[tag].plain;
      rmw_t0   <= ops[tag].t0;
    end else begin
      rmw_data <= ~rmw_data;
      rmw_t0   <= ~rmw_t0;
    end

    if (wt_valid && wt_ue) begin
      int tag;
      tag = int'(wt_tag);
      if (!ops.exists(tag) || !ops[tag].k2_ue)
        fail($sformatf("unexpected tweak ue for tag %0d", tag));
      k2_fail_count++;
      finish_op(tag);
    end

    if (ue_valid) begin
      kid_epoch_t dropped;
      int         tag;
      tag = int'(ue_tag);
      if (k1_ue_queue.size() == 0) fail("o_ue_valid without an uncorrectable W-K1 word");
      dropped = k1_ue_queue.pop_front();
      if (!ops.exists(tag)) fail($sformatf("o_ue_tag %0d not in flight", tag));
      if (ops[tag].kid != dropped.kid || ops[tag].epoch != dropped.epoch)
        fail("o_ue_tag kid or epoch");
      if (!ops[tag].go_sent) fail("dropped line entered without its go");
      if (ops[tag].kg_seen) fail($sformatf("tag %0d dropped after its keys-good event", tag));
      in_flight--;
      close_lookup(tag);
      k1_drop_count++;
      finish_op(tag);
    end

    if (out_valid) begin
      int tag;
      int mode;
      tag = int'(out_tag);
      if (!ops.exists(tag)) fail($sformatf("output of tag %0d not in flight", tag));
      if (!ops[tag].go_sent) fail($sformatf("tag %0d left without its go", tag));
      if (ops[tag].k2_ue) fail($sformatf("tag %0d left after a tweak ue", tag));
      if (ops[tag].first_valid < 0) begin
        ops[tag].first_valid = now;
        mode = mode_of(ops[tag].cipher, ops[tag].integrity);
        if (now - ops[tag].admitted < latency_min[mode])
          latency_min[mode] = now - ops[tag].admitted;
        if (now - ops[tag].admitted > latency_max[mode])
          latency_max[mode] = now - ops[tag].admitted;
        latency_sum[mode] += now - ops[tag].admitted;
        latency_count[mode]++;
        if (idle && now - ops[tag].admitted != budget_of(mode)) begin
          fail($sformatf(
               "%s line took %0d cycles, idle figure %0d",
               mode_name(
                   mode
               ),
               now - ops[tag].admitted,
               budget_of(
                   mode
               )
               ));
        end
      end
      if (out_ready) begin
        if (out_line !== ops[tag].line)
          fail($sformatf("tag %0d: line %h, want %h", tag, out_line, ops[tag].line));
        if (out_data !== ops[tag].cipher_text) begin
          fail($sformatf(
               "tag %0d %s line %h: ciphertext %h, want %h",
               tag,
               mode_name(
                   mode_of(ops[tag].cipher, ops[tag].integrity)
               ),
               ops[tag].line,
               out_data,
               ops[tag].cipher_text
               ));
        end
        if (out_mac !== ops[tag].mac) begin
          fail($sformatf(
               "tag %0d %s line %h: MAC %h, want %h",
               tag,
               mode_name(
                   mode_of(ops[tag].cipher, ops[tag].integrity)
               ),
               ops[tag].line,
               out_mac,
               ops[tag].mac
               ));
        end
        if (ops[tag].kg_seen == ops[tag].rmw)
          fail($sformatf("%s %0d left with keys-good seen %0b", ops[tag].rmw ? "RMW line" : "write",
                         tag, ops[tag].kg_seen));
        if (ops[tag].rmw) rmw_written++;
        in_flight--;
        close_lookup(tag);
        written_count++;
        if (stimulus_on) window_writes++;
        finish_op(tag);
      end
    end
  endtask

  // STIMULUS
  task automatic drive_inputs();
    int                     due           [$];
    logic    [         1:0] go_valid_next;
    wr_tag_t [         1:0] go_tag_next;
    logic    [RMW_TAGS-1:0] rmw_ready_next;

    // Switch stalls come in pairs of cycles, and nothing is admitted during them. The early
    // stall flag leads each stall cycle by one, as in the key store.
    if (stall_left > 0) stall_left--;
    else if (stimulus_on && int'($urandom_range(999, 0)) < stall_per_mille) stall_left = 2;
    bank_stall       <= stall_next;
    bank_stall_early <= (stall_left > 0);

    out_ready        <= percent() < ready_pct;

    adm_valid        <= 1'b0;
    adm_rmw          <= 1'b0;
    adm_data         <= {LINE_W / 32{$urandom()}};
    admitted_tag = -1;
    if (stimulus_on && !stall_next && ops.num() < WR_TAGS && percent() < rate_pct
        && (!idle || ops.num() == 0)) begin
      admit();
    end

    // Forward reads, mostly of writes in flight, never of the tag admitted in the same cycle. The
    // tracker holds a requested tag back from admission until its WDB-F read is done, so the
    // next admission skips it.
    wdbf_req <= 1'b0;
    fwd_read_tag = -1;
    if (fwd_pct > 0 && stimulus_on && percent() < fwd_pct) begin
      int pool[$];
      if (percent() < 80) begin
        foreach (ops[t])
          if (!ops[t].rmw && t != admitted_tag && ops[t].admitted <= now) pool.push_back(t);
      end
      if (pool.size() == 0) begin
        for (int t = 0; t < WR_TAGS; t++) if (wdb_written[t] && t != admitted_tag) pool.push_back(t);
      end
      if (pool.size() > 0) begin
        int      tag;
        rd_tag_t read_tag;
        tag = pool[$urandom_range(pool.size() - 1, 0)];
        read_tag = rd_tag_t'($urandom());
        if (ops.exists(tag)) fwd_live++;
        wdbf_req  <= 1'b1;
        wdbf_wtag <= wr_tag_t'(tag);
        fwd_read_tag = tag;
        wdbf_rtag <= read_tag;
        fwd_expect[now+1+WDBF_LATENCY] = '{tag: read_tag, data: wdb_model[tag]};
      end
    end

    // Merged RMW lines become ready once their tweak is in and their wait is over
    rmw_ready_next = '0;
    foreach (ops[t]) begin
      if (ops[t].rmw && ops[t].t0_ready && !ops[t].launched && ops[t].go_due <= now + 1) begin
        rmw_ready_next[t-WR_TAGS] = 1'b1;
        ops[t].go_sent = 1'b1;
      end
    end
    rmw_ready <= rmw_ready_next;

    // Up to two gos per cycle, in random order among those due. The vectors are built first
    // because Verilator keeps only the last of several indexed nonblocking writes in a task loop.
    foreach (ops[t])
      if (!ops[t].rmw && !ops[t].go_sent && ops[t].go_due <= now + 1 && ops[t].admitted <= now)
        due.push_back(t);
    due.shuffle();
    go_valid_next = '0;
    go_tag_next   = '0;
    for (int k = 0; k < 2 && k < due.size(); k++) begin
      go_valid_next[k] = 1'b1;
      go_tag_next[k] = wr_tag_t'(due[k]);
      ops[due[k]].go_sent = 1'b1;
    end
    go_valid <= go_valid_next;
    go_tag   <= go_tag_next;
    stall_next = (stall_left > 0);
  endtask

  // RESET IN MID-TRAFFIC
  // Everything in flight is dropped, and the first admission lands in the first cycle after reset.
  task automatic mid_reset();
    reset_drop_count += ops.num();
    ops.delete();
    k1_lookups.delete();
    mac_lookups.delete();
    k1_ue_queue.delete();
    mac_due.delete();
    key_result.delete();
    fwd_expect.delete();
    mac_read_valid_q = 1'b0;
    in_flight = 0;
    wk1_bank_r = '{valid: 1'b0, key: '0, ue: 1'b0};
    wk2_bank_r = '{valid: 1'b0, key: '0, ue: 1'b0};
    wmac_bank_r = '{valid: 1'b0, key: '0, ue: 1'b0};
    stall_left = 0;
    stall_next = 1'b0;
    last_stall = 1'b0;
    last_stall_early = 1'b0;
    last_wk1 = 1'b0;
    rst_n <= 1'b0;
    adm_valid <= 1'b0;
    wdbf_req <= 1'b0;
    rmw_ready <= '0;
    go_valid <= '0;
    bank_stall <= 1'b0;
    bank_stall_early <= 1'b0;
    wk1_valid <= 1'b0;
    wk2_valid <= 1'b0;
    wmac_valid <= 1'b0;
    repeat (3) begin
      @(posedge clk);
      now++;
    end
    rst_n <= 1'b1;
    drive_inputs();
  endtask

  // CLOCK AND MAIN LOOP
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    longint stop;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "wl_mix";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("RATE=%d", rate_pct)) rate_pct = 100;
    if (!$value$plusargs("XTS256=%d", xts256_pct)) xts256_pct = 40;
    if (!$value$plusargs("BYPASS=%d", bypass_pct)) bypass_pct = 15;
    if (!$value$plusargs("K2UE=%d", k2_ue_pct)) k2_ue_pct = 0;
    if (!$value$plusargs("K1UE=%d", k1_ue_pct)) k1_ue_pct = 0;
    if (!$value$plusargs("READY=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("GO_LATE=%d", go_late_pct)) go_late_pct = 0;
    if (!$value$plusargs("GO_MAX=%d", go_max)) go_max = 60;
    if (!$value$plusargs("STALL=%d", stall_per_mille)) stall_per_mille = 0;
    if (!$value$plusargs("MIN_RATE=%d", min_rate_pct)) min_rate_pct = 0;
    if (!$value$plusargs("INTEGRITY=%d", integrity_pct)) integrity_pct = 0;
    if (!$value$plusargs("MACUE=%d", mac_ue_pct)) mac_ue_pct = 0;
    if (!$value$plusargs("MIN_BOTH=%d", min_both)) min_both = 0;
    idle = $test$plusargs("IDLE");
    if (!$value$plusargs("RESET_EVERY=%d", reset_every)) reset_every = 0;
    if (!$value$plusargs("FWD=%d", fwd_pct)) fwd_pct = 0;
    if (!$value$plusargs("RMW=%d", rmw_pct)) rmw_pct = 0;
    void'($urandom(seed));
    make_keys();
    $display(
        "%s: seed %0d, %0d cycles, rate %0d%%, XTS-256 %0d%%, bypass %0d%%, k2 ue %0d%%, k1 ue %0d%%",
        test_name, seed, cycles, rate_pct, xts256_pct, bypass_pct, k2_ue_pct, k1_ue_pct);
    $display("  ready %0d%%, late go %0d%% up to %0d cycles, stall %0d per mille%s", ready_pct,
             go_late_pct, go_max, stall_per_mille, idle ? ", idle" : "");
    $display("  integrity on %0d%% of the keys, MAC key ue %0d%%", integrity_pct, mac_ue_pct);
    $display("  RMW lines %0d%%, forward reads %0d%% of the cycles", rmw_pct, fwd_pct);

    for (int m = 0; m < 2 * MODES; m++) begin
      latency_min[m]   = 1 << 30;
      latency_max[m]   = 0;
      latency_sum[m]   = 0;
      latency_count[m] = 0;
    end
    now = -1;
    stimulus_on = 1'b0;
    stall_left = 0;
    stall_next = 1'b0;
    last_stall = 1'b0;
    last_stall_early = 1'b0;
    last_wk1 = 1'b0;
    wk1_bank_r = '{valid: 1'b0, key: '0, ue: 1'b0};
    wk2_bank_r = '{valid: 1'b0, key: '0, ue: 1'b0};
    wmac_bank_r = '{valid: 1'b0, key: '0, ue: 1'b0};
    in_flight = 0;
    in_flight_max = 0;
    kg_count = 0;
    kg_missing = 0;
    rmw_written = 0;
    rmw_count = 0;
    fwd_count = 0;
    fwd_live = 0;
    foreach (wdb_written[t]) wdb_written[t] = 1'b0;
    rst_n = 1'b0;
    adm_rmw = 1'b0;
    wdbf_req = 1'b0;
    wdbf_wtag = '0;
    wdbf_rtag = '0;
    rmw_ready = '0;
    rmw_data = '0;
    rmw_t0 = '0;
    mac_read_valid_q = 1'b0;
    adm_valid = 1'b0;
    go_valid = '0;
    bank_stall = 1'b0;
    bank_stall_early = 1'b0;
    out_ready = 1'b0;
    wk1_valid = 1'b0;
    wk2_valid = 1'b0;
    wk1_key = '0;
    wk2_key = '0;
    wk1_ue = 1'b0;
    wk2_ue = 1'b0;
    wmac_valid = 1'b0;
    wmac_key = '0;
    wmac_ue = 1'b0;
    repeat (4) @(posedge clk);

    // The first admission lands in the first cycle after reset
    rst_n <= 1'b1;
    stimulus_on = 1'b1;
    drive_inputs();
    stop = cycles;
    while (stimulus_on || ops.num() != 0) begin
      @(posedge clk);
      now++;
      if (now == stop) stimulus_on = 1'b0;
      if (now > stop + DRAIN_LIMIT) begin
        foreach (ops[t]) begin
          $display("tag %0d: admitted %0d, go due %0d, go sent %0b, k2 ue %0b, first valid %0d", t,
                   ops[t].admitted, ops[t].go_due, ops[t].go_sent, ops[t].k2_ue,
                   ops[t].first_valid);
        end
        fail($sformatf("%0d lines never finished", ops.num()));
      end
      check_mac_path();
      check_forwarding();
      check_outputs();
      if (stimulus_on && reset_every > 0 && now % reset_every == reset_every - 1) begin
        mid_reset();
        continue;
      end
      serve_lookups();
      drive_inputs();
    end
    repeat (4) @(posedge clk);
    if (k1_ue_queue.size() != 0) fail("uncorrectable W-K1 word without o_ue_valid");
    foreach (k1_lookups[k])
    if (k1_lookups[k] != 0) fail("W-K1 lookup count does not match the lines");
    foreach (mac_lookups[k])
    if (mac_lookups[k] != 0) fail("W-MAC lookup count does not match the integrity lines");
    if (mac_due.size() != 0) fail("line left in the MAC unit");
    if (key_result.size() != 0 || fwd_expect.size() != 0) fail("key outcome or forward read left over");

    $display(
        "%0d lines: %0d written, %0d dropped on a k1 ue, %0d failed on a k2 ue, %0d dropped by reset",
        admitted_count, written_count, k1_drop_count, k2_fail_count, reset_drop_count);
    if (written_count + k1_drop_count + k2_fail_count + reset_drop_count != admitted_count) begin
      fail("line counts do not add up");
    end
    for (int m = 0; m < 2 * MODES; m++) begin
      if (latency_count[m] > 0) begin
        $display(
            "  %-7s latency from admission to o_out_valid: min %0d, mean %0.1f, max %0d cycles (budget %0d idle)",
            mode_name(m), latency_min[m], real'(latency_sum[m]) / real'(latency_count[m]),
            latency_max[m], budget_of(m));
      end
    end
    $display("  %0d switch stalls, %0d of them right after a W-K1 lookup", stall_count,
             busy_stalls);
    $display(
        "  %0d lines through the MAC unit, %0d dropped on a MAC key ue, %0d cycles with a MAC and a plain exit",
        mac_line_count, mac_drop_count, both_ready_count);
    $display("  at most %0d lines held output credits (%0d credits)", in_flight_max, WOB_LINES);
    $display("  %0d keys-good events, %0d RMW lines admitted and %0d written, %0d good key reads without an event",
             kg_count, rmw_count, rmw_written, kg_missing);
    $display("  %0d forward reads, %0d of them of a write in flight", fwd_count, fwd_live);
    if (reset_every == 0 && kg_missing != rmw_written)
      fail("good key reads without an event are not the RMW lines written");
    if (reset_every == 0 && kg_count + rmw_written != written_count)
      fail("keys-good events do not match the host writes written");
    if (fwd_pct > 0 && fwd_live < 100) fail("too few forward reads of writes in flight");
    if (rmw_pct > 0 && rmw_written == 0) fail("no RMW line written");
    if (integrity_pct > 0 && mac_line_count == 0) fail("no line went through the MAC unit");
    if (mac_ue_pct > 0 && mac_drop_count == 0) fail("no line dropped on a MAC key ue");
    if (both_ready_count < min_both) fail("too few cycles with a MAC and a plain exit together");
    if (stall_per_mille > 0 && busy_stalls == 0) fail("no switch stall met a W-K1 lookup stream");
    $display("  throughput %0.3f lines per cycle while admitting",
             real'(window_writes) / real'(cycles));
    if (real'(window_writes) < real'(cycles) * real'(min_rate_pct) / 100.0)
      fail("throughput below target");
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #10ms;
    fail("watchdog");
  end

endmodule
