// Unit testbench of the tweak engine against the C model.
module tb_tweak_engine;

  import ime_pkg::*;
  import ime_aes_pkg::*;
  import ime_dpi_pkg::*;
  import tb_gate_pkg::*;

  localparam int KEY_SLOTS = 24;
  localparam int LOOKUP_CYCLES = 2;
  localparam int DRAIN_CYCLES = 40;

  // One pass of the pipe: a host line makes one, a re-key line two with the same tag
  typedef struct {
    int                tag;
    int                pass;
    kid_t              kid;
    logic              epoch;
    cipher_e           cipher;
    line_idx_t         line;
    logic              ue;
    longint            admitted;
    longint            looked;   // cycle of the k2 lookup
    longint            leaves;
    bit                rode;     // XTS-128 or bypass held past the tap by an older line
    logic [LINE_W-1:0] tweaks;
  } op_t;

  typedef struct {
    logic valid;
    key_t key;
    logic ue;
  } lookup_t;

  // SETTINGS
  string      test_name;
  int         seed;
  int         cycles;
  int         rate_pct;
  int         xts256_pct;
  int         bypass_pct;
  int         ue_pct;
  int         reset_every;
  int         job_pct;
  int         toggle_every;  // mean cycles between writes of the gated engine's enable

  // KEY STORE STAND-IN
  kid_t       slot_kid     [KEY_SLOTS];
  key_t       slot_k2      [KEY_SLOTS];
  cipher_e    slot_cipher  [KEY_SLOTS];
  lookup_t    rd_bank_r;
  lookup_t    wr_bank_r;

  // SCOREBOARD (index 0 read side, 1 write side)
  // A leave slot holds 2 x tag + pass, and a busy tag counts its passes still in the pipe.
  op_t        ops          [        2] [$];
  int         leaving      [        2] [longint];
  int         tag_busy     [        2] [int];
  int         admitted     [        2];
  int         finished     [        2];
  int         early_count  [        2];
  int         riding_count [        2];
  int         long_count   [        2];
  int         ue_count     [        2];
  int         dropped      [        2];
  longint     now;
  bit         stimulus_on;
  int         checks;

  // RE-KEY LINES
  bit         job_hold;          // the cycle after a job admission carries no write
  int         jobs;
  int         job_long_short [2];  // SRC XTS-256, DST XTS-128 or bypass, pass 1 left first
  int         job_short_long;      // the reverse, pass 0 left first
  int         job_pass1_first;
  int         job_pass0_first;
  int         job_flipped;       // both short, pass 0 rode and pass 1 left first
  int         job_rode;
  int         job_ue         [2];
  int         job_checks     [2];

  // CLOCK GATES
  // Engine A runs with its gates enabled and engine B beside it with every gate open, through
  // i_cg_enable low or i_test_en high by seed.
  logic       cg_enable;
  logic       twin_cg_enable;
  logic       twin_test_en;
  bit         twins_on;
  bit         edges_wanted;
  bit         edges_done;
  longint     edges_base     [$];
  longint     edges_expected [$];
  int         rd_stage_gate  [NR_XTS256];
  int         wr_stage_gate  [NR_XTS256];
  int         copy_gate      [NR_XTS128+1];
  int         rd_entry_gate;
  int         wr_entry_gate;
  int         toggles;
  int         gated_cycles;

  // DUT
  logic       clk;
  logic       rst_n;
  logic       rd_valid;
  rd_tag_t    rd_tag;
  kid_t       rd_kid;
  logic       rd_epoch;
  cipher_e    rd_cipher;
  line_idx_t  rd_line;
  logic       wr_valid;
  wr_tag_t    wr_tag;
  kid_t       wr_kid;
  logic       wr_epoch;
  cipher_e    wr_cipher;
  line_idx_t  wr_line;
  logic       wr_job;
  kid_t       wr_dst_kid;
  logic       wr_dst_epoch;
  cipher_e    wr_dst_cipher;
  logic       rk2_req;
  kid_t       rk2_kid;
  logic       rk2_epoch;
  logic       rk2_valid;
  key_t       rk2_key;
  logic       rk2_ue;
  logic       wk2_req;
  kid_t       wk2_kid;
  logic       wk2_epoch;
  logic       wk2_valid;
  key_t       wk2_key;
  logic       wk2_ue;
  logic       rt_start;
  rd_tag_t    rt_start_tag;
  logic       rt_valid;
  rd_tag_t    rt_tag;
  block_t     rt_t0;
  logic       rt_ue;
  logic       wt_soon;
  wr_tag_t    wt_soon_tag;
  logic       wt_valid;
  wr_tag_t    wt_tag;
  line_data_t wt_tweak;
  logic       wt_ue;
  logic       wt_pass;

  // TWIN OUTPUTS
  logic       twin_rk2_req;
  kid_t       twin_rk2_kid;
  logic       twin_rk2_epoch;
  logic       twin_wk2_req;
  kid_t       twin_wk2_kid;
  logic       twin_wk2_epoch;
  logic       twin_rt_start;
  rd_tag_t    twin_rt_start_tag;
  logic       twin_rt_valid;
  rd_tag_t    twin_rt_tag;
  block_t     twin_rt_t0;
  logic       twin_rt_ue;
  logic       twin_wt_soon;
  wr_tag_t    twin_wt_soon_tag;
  logic       twin_wt_valid;
  wr_tag_t    twin_wt_tag;
  line_data_t twin_wt_tweak;
  logic       twin_wt_ue;
  logic       twin_wt_pass;

  bind ime_clock_gate tb_gate_counter u_counter (.i_gclk(o_gclk));

  ime_tweak_engine u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_cg_enable(cg_enable),
      .i_test_en(1'b0),
      .i_rd_valid(rd_valid),
      .i_rd_tag(rd_tag),
      .i_rd_kid(rd_kid),
      .i_rd_epoch(rd_epoch),
      .i_rd_cipher(rd_cipher),
      .i_rd_line(rd_line),
      .i_wr_valid(wr_valid),
      .i_wr_tag(wr_tag),
      .i_wr_kid(wr_kid),
      .i_wr_epoch(wr_epoch),
      .i_wr_cipher(wr_cipher),
      .i_wr_line(wr_line),
      .i_wr_job(wr_job),
      .i_wr_dst_kid(wr_dst_kid),
      .i_wr_dst_epoch(wr_dst_epoch),
      .i_wr_dst_cipher(wr_dst_cipher),
      .o_rk2_req(rk2_req),
      .o_rk2_kid(rk2_kid),
      .o_rk2_epoch(rk2_epoch),
      .i_rk2_valid(rk2_valid),
      .i_rk2_key(rk2_key),
      .i_rk2_ue(rk2_ue),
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

  ime_tweak_engine u_twin (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_cg_enable(twin_cg_enable),
      .i_test_en(twin_test_en),
      .i_rd_valid(rd_valid),
      .i_rd_tag(rd_tag),
      .i_rd_kid(rd_kid),
      .i_rd_epoch(rd_epoch),
      .i_rd_cipher(rd_cipher),
      .i_rd_line(rd_line),
      .i_wr_valid(wr_valid),
      .i_wr_tag(wr_tag),
      .i_wr_kid(wr_kid),
      .i_wr_epoch(wr_epoch),
      .i_wr_cipher(wr_cipher),
      .i_wr_line(wr_line),
      .i_wr_job(wr_job),
      .i_wr_dst_kid(wr_dst_kid),
      .i_wr_dst_epoch(wr_dst_epoch),
      .i_wr_dst_cipher(wr_dst_cipher),
      .o_rk2_req(twin_rk2_req),
      .o_rk2_kid(twin_rk2_kid),
      .o_rk2_epoch(twin_rk2_epoch),
      .i_rk2_valid(rk2_valid),
      .i_rk2_key(rk2_key),
      .i_rk2_ue(rk2_ue),
      .o_wk2_req(twin_wk2_req),
      .o_wk2_kid(twin_wk2_kid),
      .o_wk2_epoch(twin_wk2_epoch),
      .i_wk2_valid(wk2_valid),
      .i_wk2_key(wk2_key),
      .i_wk2_ue(wk2_ue),
      .o_rt_start(twin_rt_start),
      .o_rt_start_tag(twin_rt_start_tag),
      .o_rt_valid(twin_rt_valid),
      .o_rt_tag(twin_rt_tag),
      .o_rt_t0(twin_rt_t0),
      .o_rt_ue(twin_rt_ue),
      .o_wt_soon(twin_wt_soon),
      .o_wt_soon_tag(twin_wt_soon_tag),
      .o_wt_valid(twin_wt_valid),
      .o_wt_tag(twin_wt_tag),
      .o_wt_tweak(twin_wt_tweak),
      .o_wt_ue(twin_wt_ue),
      .o_wt_pass(twin_wt_pass)
  );

  // CHECKING
  task automatic fail(input string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, now);
    $fatal(1, reason);
  endtask

  function automatic int percent();
    return int'($urandom_range(99, 0));
  endfunction

  // KEYS
  task automatic make_keys();
    slot_kid[0]    = '0;
    slot_k2[0]     = '0;
    slot_cipher[0] = CIPH_BYPASS;
    for (int s = 1; s < KEY_SLOTS; s++) begin
      slot_kid[s] = kid_t'(s * 21 + int'($urandom_range(20, 1)));
      for (int w = 0; w < 8; w++) slot_k2[s][32*w+:32] = $urandom();
      slot_cipher[s] = (percent() < 50) ? CIPH_XTS256 : CIPH_XTS128;
      if (slot_cipher[s] == CIPH_XTS128) slot_k2[s][255:128] = '0;
    end
  endtask

  function automatic int slot_of(input kid_t kid);
    for (int s = 0; s < KEY_SLOTS; s++) if (slot_kid[s] == kid) return s;
    return -1;
  endfunction

  // Picks a slot whose cipher follows the test mix
  function automatic int pick_slot();
    int      roll;
    cipher_e want;
    int      tries;
    roll = percent();
    if (roll < bypass_pct) want = CIPH_BYPASS;
    else if (roll < bypass_pct + xts256_pct) want = CIPH_XTS256;
    else want = CIPH_XTS128;
    if (want == CIPH_BYPASS) return 0;
    tries = 0;
    while (tries < 200) begin
      int s;
      s = int'($urandom_range(KEY_SLOTS - 1, 1));
      if (slot_cipher[s] == want) return s;
      tries++;
    end
    return 0;
  endfunction

  function automatic line_idx_t random_line();
    int roll;
    roll = percent();
    if (roll < 3) return '0;
    if (roll < 6) return '1;
    return {$urandom(), $urandom()};
  endfunction

  // ADMISSION
  // The leave cycle follows the early tap rule: an XTS-128 or bypass pass leaves Nr + 2 cycles
  // after its lookup unless that output slot already belongs to an older pass. Passes are
  // entered here in the order they enter the pipe.
  task automatic enter_pass(input int side, input int slot, inout op_t op);
    longint early;
    longint late;
    op.kid = slot_kid[slot];
    op.cipher = slot_cipher[slot];
    op.ue = percent() < ue_pct;
    early = op.looked + LOOKUP_CYCLES + NR_XTS128;
    late = op.looked + LOOKUP_CYCLES + NR_XTS256;
    op.rode = 1'b0;
    if (op.cipher != CIPH_XTS256 && !leaving[side].exists(early)) begin
      op.leaves = early;
      early_count[side]++;
    end else begin
      op.leaves = late;
      op.rode = op.cipher != CIPH_XTS256;
      if (op.cipher == CIPH_XTS256) long_count[side]++;
      else riding_count[side]++;
    end
    if (leaving[side].exists(op.leaves)) fail("bench leave slot reused");
    leaving[side][op.leaves] = 2 * op.tag + op.pass;
    if (op.cipher == CIPH_BYPASS) op.tweaks = '0;
    else dpi_xts_tweaks(slot_k2[slot], op.cipher == CIPH_XTS256 ? 8 : 4, 64'(op.line), op.tweaks);
    if (op.ue) ue_count[side]++;
    tag_busy[side][op.tag]++;
    ops[side].push_back(op);
    admitted[side]++;
  endtask

  task automatic admit(input int side, output op_t op);
    int tag;
    int tags;
    int slot;
    tags = (side == 0) ? RD_TAGS : WR_TAGS;
    do tag = int'($urandom_range(tags - 1, 0)); while (tag_busy[side].exists(tag));
    slot = pick_slot();
    op.tag = tag;
    op.pass = 0;
    op.epoch = 1'($urandom());
    op.line = random_line();
    op.admitted = now + 1;
    op.looked = op.admitted;
    enter_pass(side, slot, op);
  endtask

  // A re-key line takes an RMW tag, pass 0 under SRC in its admission cycle and pass 1 under
  // DST in the next. Bypass is key ID 0 only, so the two slots differ.
  task automatic admit_job(output op_t first, output op_t second);
    int tag;
    int src;
    int dst;
    do tag = WR_TAGS + int'($urandom_range(RMW_TAGS - 1, 0)); while (tag_busy[1].exists(tag));
    src = pick_slot();
    do dst = pick_slot(); while (dst == src);
    first.tag = tag;
    first.pass = 0;
    first.epoch = 1'($urandom());
    first.line = random_line();
    first.admitted = now + 1;
    first.looked = first.admitted;
    enter_pass(1, src, first);
    second = first;
    second.pass = 1;
    second.epoch = 1'($urandom());
    second.looked = first.admitted + 1;
    enter_pass(1, dst, second);

    jobs++;
    if (first.cipher == CIPH_XTS256 && second.cipher != CIPH_XTS256
        && second.leaves < first.leaves) begin
      job_long_short[second.cipher == CIPH_BYPASS]++;
    end
    if (first.cipher != CIPH_XTS256 && second.cipher == CIPH_XTS256
        && first.leaves < second.leaves) begin
      job_short_long++;
    end
    if (second.leaves < first.leaves) job_pass1_first++;
    else job_pass0_first++;
    if (first.rode && second.cipher != CIPH_XTS256 && second.leaves < first.leaves) job_flipped++;
    if (first.rode || second.rode) job_rode++;
    if (first.ue) job_ue[0]++;
    if (second.ue) job_ue[1]++;
  endtask

  function automatic bit job_tag_free();
    for (int t = WR_TAGS; t < WR_TAGS + RMW_TAGS; t++) if (!tag_busy[1].exists(t)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int find_op(input int side, input int tag, input int pass);
    foreach (ops[side][i]) if (ops[side][i].tag == tag && ops[side][i].pass == pass) return i;
    return -1;
  endfunction

  function automatic int looking_op(input int side);
    foreach (ops[side][i]) if (ops[side][i].looked == now) return i;
    return -1;
  endfunction

  // KEY STORE STAND-IN
  // Returns k2 of the requested kid two cycles after the request, with the ue chosen at admission.
  task automatic serve_lookup(input int side, input logic req, input kid_t kid, input logic epoch,
                              inout lookup_t bank);
    lookup_t next;
    int      index;
    int      slot;
    next = '{valid: 1'b0, key: '0, ue: 1'b0};
    if (req) begin
      index = looking_op(side);
      if (index < 0) fail("k2 lookup without an admission");
      if (kid !== ops[side][index].kid || epoch !== ops[side][index].epoch) begin
        fail($sformatf("side %0d tag %0d pass %0d: k2 lookup kid %0d epoch %0b, want %0d %0b",
                       side, ops[side][index].tag, ops[side][index].pass, kid, epoch,
                       ops[side][index].kid, ops[side][index].epoch));
      end
      slot = slot_of(kid);
      next.valid = 1'b1;
      next.ue = ops[side][index].ue;
      next.key = next.ue ? '0 : slot_k2[slot];
    end
    if (side == 0) begin
      rk2_valid <= bank.valid;
      rk2_key <= bank.key;
      rk2_ue <= bank.ue;
    end else begin
      wk2_valid <= bank.valid;
      wk2_key <= bank.key;
      wk2_ue <= bank.ue;
    end
    bank = next;
  endtask

  // OUTPUT CHECKS
  task automatic check_side(input int side, input logic valid, input int tag, input int pass,
                            input logic ue, input logic [LINE_W-1:0] tweaks, input int width);
    int index;
    int want_tag;
    int want_pass;
    logic [LINE_W-1:0] want;
    if (leaving[side].exists(now)) begin
      want_tag  = leaving[side][now] / 2;
      want_pass = leaving[side][now] % 2;
      if (!valid) begin
        fail($sformatf("side %0d: tag %0d pass %0d did not leave", side, want_tag, want_pass));
      end
      if (tag != want_tag || pass != want_pass) begin
        fail($sformatf("side %0d: tag %0d pass %0d left, tag %0d pass %0d expected", side, tag,
                       pass, want_tag, want_pass));
      end
      index = find_op(side, tag, pass);
      if (index < 0) fail("tag not in flight");
      if (ue !== ops[side][index].ue) begin
        fail($sformatf("side %0d tag %0d pass %0d: ue %0b", side, tag, pass, ue));
      end
      if (!ops[side][index].ue) begin
        want = ops[side][index].tweaks;
        if (width == BLOCK_W) want[LINE_W-1:BLOCK_W] = '0;
        if (tweaks !== want) begin
          fail($sformatf(
               "side %0d tag %0d pass %0d line %h cipher %s: tweaks %h, want %h",
               side,
               tag,
               pass,
               ops[side][index].line,
               ops[side][index].cipher.name(),
               tweaks,
               want
               ));
        end
        checks++;
        if (tag >= WR_TAGS && side == 1) job_checks[pass]++;
      end
      leaving[side].delete(now);
      tag_busy[side][tag]--;
      if (tag_busy[side][tag] == 0) tag_busy[side].delete(tag);
      ops[side].delete(index);
      finished[side]++;
    end else if (valid) begin
      fail($sformatf("side %0d: unexpected tweak for tag %0d pass %0d", side, tag, pass));
    end
  endtask

  task automatic check_outputs();
    logic expect_start;
    int   start_index;
    logic expect_soon;

    // Read start two cycles after admission unless the key word was bad
    expect_start = 1'b0;
    start_index  = -1;
    foreach (ops[0][i]) begin
      if (ops[0][i].admitted + LOOKUP_CYCLES == now && !ops[0][i].ue) begin
        expect_start = 1'b1;
        start_index  = i;
      end
    end
    if (rt_start !== expect_start)
      fail($sformatf("o_rt_start %0b, want %0b", rt_start, expect_start));
    if (expect_start && int'(rt_start_tag) != ops[0][start_index].tag) fail("o_rt_start_tag");

    // Write notice exactly three cycles ahead, never for a bad key word
    expect_soon = 1'b0;
    if (leaving[1].exists(now + 3)) begin
      int index;
      index = find_op(1, leaving[1][now+3] / 2, leaving[1][now+3] % 2);
      expect_soon = !ops[1][index].ue;
    end
    if (wt_soon !== expect_soon) fail($sformatf("o_wt_soon %0b, want %0b", wt_soon, expect_soon));
    if (expect_soon && int'(wt_soon_tag) != leaving[1][now+3] / 2) fail("o_wt_soon_tag");

    check_side(0, rt_valid, int'(rt_tag), 0, rt_ue, LINE_W'(rt_t0), BLOCK_W);
    check_side(1, wt_valid, int'(wt_tag), int'(wt_pass), wt_ue, wt_tweak, LINE_W);
  endtask

  // STIMULUS
  // A host line drives garbage on the DST inputs, which the engine must ignore.
  task automatic drive_admissions();
    op_t op;
    op_t second;
    bit  hold;
    rd_valid <= 1'b0;
    wr_valid <= 1'b0;
    wr_job   <= 1'b0;
    hold = job_hold;
    job_hold = 1'b0;
    if (job_pct > 0) begin
      wr_dst_kid    <= kid_t'($urandom());
      wr_dst_epoch  <= 1'($urandom());
      wr_dst_cipher <= cipher_e'($urandom_range(2, 0));
    end
    if (toggle_every > 0 && $urandom_range(toggle_every - 1, 0) == 0) begin
      cg_enable <= !cg_enable;
      toggles++;
    end
    if (!stimulus_on) return;
    if (percent() < rate_pct && tag_busy[0].num() < RD_TAGS) begin
      admit(0, op);
      rd_valid  <= 1'b1;
      rd_tag    <= rd_tag_t'(op.tag);
      rd_kid    <= op.kid;
      rd_epoch  <= op.epoch;
      rd_cipher <= op.cipher;
      rd_line   <= op.line;
    end else begin
      rd_kid  <= kid_t'($urandom());
      rd_line <= line_idx_t'({$urandom(), $urandom()});
    end
    if (!hold && job_pct > 0 && percent() < job_pct && percent() < rate_pct
        && job_tag_free()) begin
      admit_job(op, second);
      job_hold      = 1'b1;
      wr_valid      <= 1'b1;
      wr_job        <= 1'b1;
      wr_tag        <= wr_tag_t'(op.tag);
      wr_kid        <= op.kid;
      wr_epoch      <= op.epoch;
      wr_cipher     <= op.cipher;
      wr_line       <= op.line;
      wr_dst_kid    <= second.kid;
      wr_dst_epoch  <= second.epoch;
      wr_dst_cipher <= second.cipher;
    end else if (!hold && percent() < rate_pct && tag_busy[1].num() < WR_TAGS) begin
      admit(1, op);
      wr_valid  <= 1'b1;
      wr_tag    <= wr_tag_t'(op.tag);
      wr_kid    <= op.kid;
      wr_epoch  <= op.epoch;
      wr_cipher <= op.cipher;
      wr_line   <= op.line;
    end else begin
      wr_kid  <= kid_t'($urandom());
      wr_line <= line_idx_t'({$urandom(), $urandom()});
    end
  endtask

  // RESET IN MID-TRAFFIC
  // Everything in flight is dropped, and the first admission lands in the first cycle after reset.
  task automatic mid_reset();
    for (int side = 0; side < 2; side++) begin
      dropped[side] += ops[side].size();
      ops[side].delete();
      leaving[side].delete();
      tag_busy[side].delete();
    end
    rd_bank_r = '{valid: 1'b0, key: '0, ue: 1'b0};
    wr_bank_r = '{valid: 1'b0, key: '0, ue: 1'b0};
    job_hold = 1'b0;
    rst_n <= 1'b0;
    rd_valid <= 1'b0;
    wr_valid <= 1'b0;
    rk2_valid <= 1'b0;
    wk2_valid <= 1'b0;
    repeat (3) begin
      @(posedge clk);
      now++;
    end
    rst_n <= 1'b1;
    drive_admissions();
  endtask

  // TWIN COMPARE
  task automatic check_same(input string name, input logic [LINE_W-1:0] gated,
                            input logic [LINE_W-1:0] open);
    if (gated !== open) fail($sformatf("%s differs: gated %h, open %h", name, gated, open));
  endtask

  task automatic compare_twins();
    check_same("o_rk2_req", LINE_W'(rk2_req), LINE_W'(twin_rk2_req));
    if (rk2_req) begin
      check_same("o_rk2_kid", LINE_W'(rk2_kid), LINE_W'(twin_rk2_kid));
      check_same("o_rk2_epoch", LINE_W'(rk2_epoch), LINE_W'(twin_rk2_epoch));
    end
    check_same("o_wk2_req", LINE_W'(wk2_req), LINE_W'(twin_wk2_req));
    if (wk2_req) begin
      check_same("o_wk2_kid", LINE_W'(wk2_kid), LINE_W'(twin_wk2_kid));
      check_same("o_wk2_epoch", LINE_W'(wk2_epoch), LINE_W'(twin_wk2_epoch));
    end
    check_same("o_rt_start", LINE_W'(rt_start), LINE_W'(twin_rt_start));
    if (rt_start) check_same("o_rt_start_tag", LINE_W'(rt_start_tag), LINE_W'(twin_rt_start_tag));
    check_same("o_rt_valid", LINE_W'(rt_valid), LINE_W'(twin_rt_valid));
    if (rt_valid) begin
      check_same("o_rt_tag", LINE_W'(rt_tag), LINE_W'(twin_rt_tag));
      check_same("o_rt_t0", LINE_W'(rt_t0), LINE_W'(twin_rt_t0));
      check_same("o_rt_ue", LINE_W'(rt_ue), LINE_W'(twin_rt_ue));
    end
    check_same("o_wt_soon", LINE_W'(wt_soon), LINE_W'(twin_wt_soon));
    if (wt_soon) check_same("o_wt_soon_tag", LINE_W'(wt_soon_tag), LINE_W'(twin_wt_soon_tag));
    check_same("o_wt_valid", LINE_W'(wt_valid), LINE_W'(twin_wt_valid));
    if (wt_valid) begin
      check_same("o_wt_tag", LINE_W'(wt_tag), LINE_W'(twin_wt_tag));
      check_same("o_wt_tweak", wt_tweak, twin_wt_tweak);
      check_same("o_wt_ue", LINE_W'(wt_ue), LINE_W'(twin_wt_ue));
      check_same("o_wt_pass", LINE_W'(wt_pass), LINE_W'(twin_wt_pass));
    end
  endtask

  // GATE EDGE MODEL
  // Built from the admissions at the ports. A lookup in cycle c fills the entry register in
  // c + 1 and round 1 in c + 2, and the second pass of a re-key line looks up in the cycle after
  // its admission. Every gate is open in reset and while the registered enable is low, which
  // includes the first cycle after reset.
  task automatic find_gate(input string path, output int index);
    index = -1;
    foreach (gate_names[i]) if (gate_names[i] == path) index = i;
    if (index < 0) fail($sformatf("no clock gate %s", path));
  endtask

  task automatic find_gates();
    string top;
    top = "tb_tweak_engine.u_dut";
    for (int k = 1; k < NR_XTS256; k++) begin
      find_gate($sformatf("%s.u_rd_pipe.g_stage[%0d].u_gate", top, k), rd_stage_gate[k]);
      find_gate($sformatf("%s.u_wr_pipe.g_stage[%0d].u_gate", top, k), wr_stage_gate[k]);
    end
    for (int k = 1; k <= NR_XTS128; k++) begin
      find_gate($sformatf("%s.g_copy[%0d].u_gate", top, k), copy_gate[k]);
    end
    find_gate({top, ".u_gate_rd_entry"}, rd_entry_gate);
    find_gate({top, ".u_gate_wr_entry"}, wr_entry_gate);
    foreach (gate_names[i]) begin
      edges_base.push_back(gate_edges[i]);
      edges_expected.push_back(0);
    end
  endtask

  task automatic check_edges();
    int counted;
    counted = 0;
    foreach (gate_names[i]) begin
      if (!starts_with(gate_names[i], "tb_tweak_engine.u_dut.")) continue;
      if (gate_edges[i] - edges_base[i] != edges_expected[i]) begin
        fail($sformatf("%s: %0d edges, %0d expected", gate_names[i],
                       gate_edges[i] - edges_base[i], edges_expected[i]));
      end
      counted++;
    end
    if (counted != 2 * (NR_XTS256 - 1) + NR_XTS128 + 2) fail("gate without a prediction");
    $display("edges at %0d gates as expected, gating on in %0d cycles, %0d enable writes",
             counted, gated_cycles, toggles);
  endtask

  initial begin
    enc_pipe_model rd_pipe;
    enc_pipe_model wr_pipe;
    bit            rst_n_last;
    bit            cg_enable_last;
    bit            cg_enable_r;
    bit            open_all;
    bit      [1:0] rd_wait;
    bit      [1:0] rd_wait_long;
    bit      [1:0] wr_wait;
    bit      [1:0] wr_wait_long;
    bit            pass1;
    bit            pass1_long;
    rd_pipe = new(NR_XTS256, NR_XTS128);
    wr_pipe = new(NR_XTS256, NR_XTS128);
    rst_n_last = 1'b0;
    cg_enable_last = 1'b0;
    rd_wait = '0;
    wr_wait = '0;
    pass1 = 1'b0;
    @(negedge clk);
    find_gates();
    forever begin
      if (edges_wanted && !edges_done) begin
        check_edges();
        edges_done = 1'b1;
      end
      if (rst_n) twins_on = 1'b1;
      if (twins_on) compare_twins();

      cg_enable_r = rst_n_last && cg_enable_last;
      open_all = !rst_n || !cg_enable_r;
      if (!open_all) gated_cycles++;
      if (rst_n) begin
        rd_pipe.step(rd_wait[1], rd_wait_long[1]);
        wr_pipe.step(wr_wait[1], wr_wait_long[1]);
      end else begin
        rd_pipe.flush();
        wr_pipe.flush();
      end
      for (int k = 1; k < NR_XTS256; k++) begin
        edges_expected[rd_stage_gate[k]] += longint'(open_all || rd_pipe.loads[k]);
        edges_expected[wr_stage_gate[k]] += longint'(open_all || wr_pipe.loads[k]);
      end
      for (int k = 1; k <= NR_XTS128; k++) begin
        edges_expected[copy_gate[k]] += longint'(open_all || wr_pipe.loads[k]);
      end
      edges_expected[rd_entry_gate] += longint'(open_all || (rst_n && rd_wait[0]));
      edges_expected[wr_entry_gate] += longint'(open_all || (rst_n && wr_wait[0]));

      // Lookups of this cycle
      rd_wait = {rd_wait[0], rst_n && rd_valid};
      rd_wait_long = {rd_wait_long[0], rd_cipher == CIPH_XTS256};
      wr_wait = {wr_wait[0], rst_n && (wr_valid || pass1)};
      wr_wait_long = {wr_wait_long[0], pass1 ? pass1_long : wr_cipher == CIPH_XTS256};
      pass1 = rst_n && wr_valid && wr_job;
      pass1_long = wr_dst_cipher == CIPH_XTS256;
      if (!rst_n) begin
        rd_wait = '0;
        wr_wait = '0;
      end
      rst_n_last = rst_n;
      cg_enable_last = cg_enable;
      @(negedge clk);
    end
  end

  // CLOCK AND MAIN LOOP
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "tweak_mix";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("RATE=%d", rate_pct)) rate_pct = 100;
    if (!$value$plusargs("XTS256=%d", xts256_pct)) xts256_pct = 40;
    if (!$value$plusargs("BYPASS=%d", bypass_pct)) bypass_pct = 15;
    if (!$value$plusargs("UE=%d", ue_pct)) ue_pct = 2;
    if (!$value$plusargs("RESET_EVERY=%d", reset_every)) reset_every = 0;
    if (!$value$plusargs("JOB=%d", job_pct)) job_pct = 0;
    if (!$value$plusargs("CG_TOGGLE=%d", toggle_every)) toggle_every = 0;
    cg_enable = 1'b1;
    twin_test_en = seed[0];
    twin_cg_enable = twin_test_en;
    twins_on = 1'b0;
    edges_wanted = 1'b0;
    edges_done = 1'b0;
    toggles = 0;
    gated_cycles = 0;
    void'($urandom(seed));
    make_keys();
    $display("%s: seed %0d, %0d cycles, rate %0d%%, XTS-256 %0d%%, bypass %0d%%, ue %0d%%",
             test_name, seed, cycles, rate_pct, xts256_pct, bypass_pct, ue_pct);
    if (job_pct > 0) $display("re-key lines in %0d%% of write admissions", job_pct);

    now = -1;
    checks = 0;
    stimulus_on = 1'b0;
    rd_bank_r = '{valid: 1'b0, key: '0, ue: 1'b0};
    wr_bank_r = '{valid: 1'b0, key: '0, ue: 1'b0};
    rst_n = 1'b0;
    rd_valid = 1'b0;
    wr_valid = 1'b0;
    wr_job = 1'b0;
    wr_dst_kid = '0;
    wr_dst_epoch = 1'b0;
    wr_dst_cipher = CIPH_BYPASS;
    job_hold = 1'b0;
    rk2_valid = 1'b0;
    wk2_valid = 1'b0;
    rk2_key = '0;
    wk2_key = '0;
    rk2_ue = 1'b0;
    wk2_ue = 1'b0;
    repeat (4) @(posedge clk);

    // The first admission lands in the first cycle after reset
    rst_n <= 1'b1;
    stimulus_on = 1'b1;
    drive_admissions();
    for (int c = 0; c < cycles + DRAIN_CYCLES; c++) begin
      @(posedge clk);
      now++;
      if (c == cycles) stimulus_on = 1'b0;
      check_outputs();
      if (stimulus_on && reset_every > 0 && c % reset_every == reset_every - 1) begin
        mid_reset();
        continue;
      end
      serve_lookup(0, rk2_req, rk2_kid, rk2_epoch, rd_bank_r);
      serve_lookup(1, wk2_req, wk2_kid, wk2_epoch, wr_bank_r);
      drive_admissions();
    end

    for (int side = 0; side < 2; side++) begin
      if (ops[side].size() != 0)
        fail($sformatf("side %0d: %0d lines never left", side, ops[side].size()));
      if (finished[side] + dropped[side] != admitted[side])
        fail("admitted and finished counts differ");
      $display(
          "side %s: %0d lines, %0d early, %0d riding, %0d XTS-256, %0d ue, %0d dropped by reset",
          side == 0 ? "read" : "write", admitted[side], early_count[side], riding_count[side],
          long_count[side], ue_count[side], dropped[side]);
    end
    if (rate_pct == 100 && xts256_pct > 0 && xts256_pct < 100 - bypass_pct
        && (riding_count[0] == 0 || riding_count[1] == 0)) begin
      fail("no line rode past the tap");
    end
    if (job_pct > 0) begin
      $display("re-key lines: %0d, XTS-256 to XTS-128 %0d, to bypass %0d, short to XTS-256 %0d",
               jobs, job_long_short[0], job_long_short[1], job_short_long);
      $display("re-key lines: pass 1 first %0d, pass 0 first %0d", job_pass1_first,
               job_pass0_first);
      $display("re-key lines: %0d with a pass past the tap, %0d flipped by it", job_rode,
               job_flipped);
      $display("re-key lines: ue on pass 0 %0d, pass 1 %0d", job_ue[0], job_ue[1]);
      $display("re-key tweak checks: pass 0 %0d, pass 1 %0d", job_checks[0], job_checks[1]);
      if (job_long_short[0] == 0 || job_long_short[1] == 0 || job_short_long == 0) begin
        fail("a re-key mode order was never made");
      end
      if (job_pass1_first == 0 || job_pass0_first == 0) fail("a re-key pass order was never seen");
      if (job_checks[0] == 0 || job_checks[1] == 0) fail("a re-key pass was never checked");
      if (job_rode == 0 || job_flipped == 0) begin
        fail("no re-key pass was held past the tap by a host line");
      end
      if (ue_pct > 0 && (job_ue[0] == 0 || job_ue[1] == 0)) begin
        fail("a re-key pass never had a bad k2");
      end
    end
    $display("%0d tweak checks", checks);
    $display("twin engine with its gates open by %s", twin_test_en ? "i_test_en" : "i_cg_enable");
    edges_wanted = 1'b1;
    wait (edges_done);
    if (gated_cycles < cycles / 4) fail("gating was on in too few cycles");
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #10ms;
    fail("watchdog");
  end

endmodule
