// Unit testbench of the key store and key unit against a bench model of the banks.
module tb_key_store;

  import ime_pkg::*;
  import ime_dpi_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int OP_KIDS = 12;  // ops use kids 0 to OP_KIDS-1, so switches hit live kids
  localparam int MAX_LIVE = 400;
  localparam int DRAIN_LIMIT = 6;  // cycles from the last retiring close to o_drain_done
  localparam int OLD_MAX = 4;  // requests of the switched kid left waiting in the intakes at a switch
  localparam int SWITCH_LIMIT = 6;  // cycles from a request to S
  localparam key_err_e CODE_REKEY_HELD = key_err_e'(4);  // KEY_STS.CODE of a held key ID
  localparam int MAX_ENT_WORDS = 1 << 30;

  typedef struct {
    kid_t kid;
    logic epoch;
    bit   write;
    bit   k2_done;
  } op_t;

  typedef struct {
    bit   valid;
    kid_t kid;
    key_t key;
    bit   ue;
    bit   ce_event;
    bit   ue_event;
    bit   check_bit;  // the corrected flip is in a check bit
  } lookup_t;

  // DUT SIGNALS
  logic clk;
  logic rst_n;
  logic scrub_done;
  kid_t [3:0] flag_kid;
  logic [3:0] flag_valid;
  logic [3:0] flag_xts256;
  logic [3:0] flag_integrity;
  kid_t info_kid;
  logic info_valid;
  logic info_xts256;
  logic info_integrity;
  logic epoch;
  logic [3:0] open;
  logic [3:0] open_epoch;
  logic job_open;
  logic old_pending;
  logic [NUM_BANKS-1:0] lk_req;
  kid_t [NUM_BANKS-1:0] lk_kid;
  logic [NUM_BANKS-1:0] lk_epoch;
  logic [NUM_BANKS-1:0] lk_close;
  logic [NUM_BANKS-1:0] lk_valid;
  key_t [NUM_BANKS-1:0] lk_key;
  logic [NUM_BANKS-1:0] lk_ue;
  logic [2:0] close_valid;
  logic [2:0] close_epoch;
  logic shadow_live;
  kid_t shadow_kid;
  logic bank_stall;
  logic bank_stall_early;
  logic sw_req;
  kid_t sw_kid;
  logic sw_valid;
  logic sw_xts256;
  logic sw_integrity;
  key_t sw_k1;
  key_t sw_k2;
  key_t sw_k1d;
  mac_key_t sw_mac;
  logic sw_ack;
  logic drain_done;
  logic [NUM_BANKS-1:0] ecc_ce;
  logic [NUM_BANKS-1:0] ecc_ue;

  // BENCH SWITCH PORT
  logic tb_sw_req;
  kid_t tb_sw_kid;
  logic tb_sw_valid;
  logic tb_sw_xts256;
  logic tb_sw_integrity;
  key_t tb_sw_k1;
  key_t tb_sw_k2;
  key_t tb_sw_k1d;
  mac_key_t tb_sw_mac;

  // KEY UNIT SIGNALS
  bit use_unit;
  logic kd_we;
  logic [3:0] kd_idx;
  logic [31:0] kd_wdata;
  logic kd_allowed;
  logic cmd_we;
  key_op_e cmd_op;
  logic cmd_xts256;
  logic cmd_integrity;
  kid_t cmd_kid;
  logic cmd_allowed;
  key_sts_t sts;
  logic done_pulse;
  logic ent_valid;
  logic [ENT_W-1:0] ent_data;
  logic ent_ready;
  logic ku_sw_req;
  kid_t ku_sw_kid;
  logic ku_sw_valid;
  logic ku_sw_xts256;
  logic ku_sw_integrity;
  key_t ku_sw_k1;
  key_t ku_sw_k2;
  key_t ku_sw_k1d;
  mac_key_t ku_sw_mac;
  logic rekey_held;
  kid_t rekey_src;
  kid_t rekey_dst;

  // OPEN TWIN OF THE KEY UNIT
  bit cg_enable_gated;  // i_cg_enable of u_key_unit
  bit open_by_test_en;  // u_key_unit_open is held open by i_test_en, else by a clear enable
  logic open_kd_allowed;
  logic open_cmd_allowed;
  key_sts_t open_sts;
  logic open_done_pulse;
  logic open_ent_ready;
  logic open_sw_req;
  kid_t open_sw_kid;
  logic open_sw_valid;
  logic open_sw_xts256;
  logic open_sw_integrity;
  key_t open_sw_k1;
  key_t open_sw_k2;
  key_t open_sw_k1d;
  mac_key_t open_sw_mac;
  bit compare_on;
  longint twin_checks;

  // GATE EDGES
  bit edges_on;
  bit command_pending;  // a taken command has not given its done pulse yet
  bit cg_enable_model;  // the gated unit's own copy of i_cg_enable
  bit toggle_on;  // i_cg_enable of u_key_unit flips at random
  longint cycles_counted;
  longint staging_edges;
  longint command_edges;
  longint staging_predicted;
  longint command_predicted;
  longint open_staging_edges;
  longint open_command_edges;

  // BENCH MODEL
  key_t bank_model[NUM_BANKS][NUM_KIDS];
  bit valid_model[NUM_KIDS];
  bit xts256_model[NUM_KIDS];
  bit integrity_model[NUM_KIDS];
  int err_model[NUM_BANKS][NUM_KIDS];  // flipped bits, 0 to 2
  bit check_model[NUM_BANKS][NUM_KIDS];  // the single flip is in a check bit
  bit inject_check;  // the next single flip goes into a check bit
  int check_ce_seen;
  key_t prev_key[NUM_BANKS];
  int prev_err[NUM_BANKS];
  kid_t prev_kid;
  logic epoch_model;
  int count_model[2];
  bit draining;
  bit shadow_live_model;  // retiring key held, from S+2 to the cycle after the drain
  int drain_wait;
  int old_wait;  // waiting requests marked old, opened in the retiring epoch during the drain
  int old_opened;
  bit stall_d1;  // o_bank_stall of the last cycle
  op_t live[$];
  lookup_t pipe[2][NUM_BANKS];
  bit capture_due[2];
  int sweep_kid;
  int inject_bank;
  kid_t inject_kid;
  int inject_flips;

  // SWITCH EXPECTATIONS
  bit switch_pending;
  kid_t next_kid;
  bit next_valid;
  bit next_xts256;
  bit next_integrity;
  key_t next_key[NUM_BANKS];
  int req_cycle;
  bit sw_req_seen;
  int s_cycle;
  int switches_seen;
  int shadow_hits;
  int mac_shadow_hits;
  int mac_ce_seen;
  int mac_ue_seen;
  int sweep_end;
  int ce_seen;
  int ue_seen;
  int drains_seen;

  // TRAFFIC CONTROL
  bit traffic_on;
  int open_pct;
  int old_pct;  // chance per cycle that a marked request leaves its intake
  int lookup_pct;
  int close_pct;
  int mac_pct;  // share of k1 lookups with their MAC bank lookup beside them

  // RUN STATE
  string test_name;
  int seed;
  int cycle;
  int checks;
  int reset_cycle;
  logic [ENT_W-1:0] ent_taken[$];
  bit ent_enable;
  int ent_limit;  // the source offers no word once this many were taken
  bit ent_took;  // handshake at the coming edge

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #CLK_HALF clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  assign sw_req       = use_unit ? ku_sw_req : tb_sw_req;
  assign sw_kid       = use_unit ? ku_sw_kid : tb_sw_kid;
  assign sw_valid     = use_unit ? ku_sw_valid : tb_sw_valid;
  assign sw_xts256    = use_unit ? ku_sw_xts256 : tb_sw_xts256;
  assign sw_k1        = use_unit ? ku_sw_k1 : tb_sw_k1;
  assign sw_k2        = use_unit ? ku_sw_k2 : tb_sw_k2;
  assign sw_k1d       = use_unit ? ku_sw_k1d : tb_sw_k1d;
  assign sw_integrity = use_unit ? ku_sw_integrity : tb_sw_integrity;
  assign sw_mac       = use_unit ? ku_sw_mac : tb_sw_mac;

  ime_key_store u_key_store (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .o_scrub_done      (scrub_done),
      .i_flag_kid        (flag_kid),
      .o_flag_valid      (flag_valid),
      .o_flag_xts256     (flag_xts256),
      .o_flag_integrity  (flag_integrity),
      .o_epoch           (epoch),
      .i_info_kid        (info_kid),
      .o_info_valid      (info_valid),
      .o_info_xts256     (info_xts256),
      .o_info_integrity  (info_integrity),
      .i_open            (open),
      .i_open_epoch      (open_epoch),
      .i_job_open        (job_open),
      .i_old_pending     (old_pending),
      .i_lk_req          (lk_req),
      .i_lk_kid          (lk_kid),
      .i_lk_epoch        (lk_epoch),
      .i_lk_close        (lk_close),
      .o_lk_valid        (lk_valid),
      .o_lk_key          (lk_key),
      .o_lk_ue           (lk_ue),
      .i_close_valid     (close_valid),
      .i_close_epoch     (close_epoch),
      .o_bank_stall      (bank_stall),
      .o_bank_stall_early(bank_stall_early),
      .i_sw_req          (sw_req),
      .i_sw_kid          (sw_kid),
      .i_sw_valid        (sw_valid),
      .i_sw_xts256       (sw_xts256),
      .i_sw_integrity    (sw_integrity),
      .i_sw_k1           (sw_k1),
      .i_sw_k2           (sw_k2),
      .i_sw_k1d          (sw_k1d),
      .i_sw_mac          (sw_mac),
      .o_sw_ack          (sw_ack),
      .o_drain_done      (drain_done),
      .o_shadow_live     (shadow_live),
      .o_shadow_kid      (shadow_kid),
      .o_ecc_ce          (ecc_ce),
      .o_ecc_ue          (ecc_ue)
  );

  ime_key_unit u_key_unit (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cg_enable    (cg_enable_gated),
      .i_test_en      (1'b0),
      .i_kd_we        (kd_we),
      .i_kd_idx       (kd_idx),
      .i_kd_wdata     (kd_wdata),
      .o_kd_allowed   (kd_allowed),
      .i_cmd_we       (cmd_we),
      .i_cmd_op       (cmd_op),
      .i_cmd_xts256   (cmd_xts256),
      .i_cmd_integrity(cmd_integrity),
      .i_cmd_kid      (cmd_kid),
      .o_cmd_allowed  (cmd_allowed),
      .o_sts          (sts),
      .o_done_pulse   (done_pulse),
      .i_rekey_held   (rekey_held),
      .i_rekey_src    (rekey_src),
      .i_rekey_dst    (rekey_dst),
      .i_ent_valid    (ent_valid),
      .i_ent_data     (ent_data),
      .o_ent_ready    (ent_ready),
      .i_scrub_done   (scrub_done),
      .o_sw_req       (ku_sw_req),
      .o_sw_kid       (ku_sw_kid),
      .o_sw_valid     (ku_sw_valid),
      .o_sw_xts256    (ku_sw_xts256),
      .o_sw_integrity (ku_sw_integrity),
      .o_sw_k1        (ku_sw_k1),
      .o_sw_k2        (ku_sw_k2),
      .o_sw_k1d       (ku_sw_k1d),
      .o_sw_mac       (ku_sw_mac),
      .i_sw_ack       (sw_ack && use_unit),
      .i_drain_done   (drain_done && use_unit)
  );

  ime_key_unit u_key_unit_open (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cg_enable    (open_by_test_en),
      .i_test_en      (open_by_test_en),
      .i_kd_we        (kd_we),
      .i_kd_idx       (kd_idx),
      .i_kd_wdata     (kd_wdata),
      .o_kd_allowed   (open_kd_allowed),
      .i_cmd_we       (cmd_we),
      .i_cmd_op       (cmd_op),
      .i_cmd_xts256   (cmd_xts256),
      .i_cmd_integrity(cmd_integrity),
      .i_cmd_kid      (cmd_kid),
      .o_cmd_allowed  (open_cmd_allowed),
      .o_sts          (open_sts),
      .o_done_pulse   (open_done_pulse),
      .i_rekey_held   (rekey_held),
      .i_rekey_src    (rekey_src),
      .i_rekey_dst    (rekey_dst),
      .i_ent_valid    (ent_valid),
      .i_ent_data     (ent_data),
      .o_ent_ready    (open_ent_ready),
      .i_scrub_done   (scrub_done),
      .o_sw_req       (open_sw_req),
      .o_sw_kid       (open_sw_kid),
      .o_sw_valid     (open_sw_valid),
      .o_sw_xts256    (open_sw_xts256),
      .o_sw_integrity (open_sw_integrity),
      .o_sw_k1        (open_sw_k1),
      .o_sw_k2        (open_sw_k2),
      .o_sw_k1d       (open_sw_k1d),
      .o_sw_mac       (open_sw_mac),
      .i_sw_ack       (sw_ack && use_unit),
      .i_drain_done   (drain_done && use_unit)
  );

  // TWIN COMPARE
  // Both instances are sampled at the rising edge, before either updates
  task automatic compare_output(input string name, input logic [255:0] gated,
                                input logic [255:0] open);
    twin_checks++;
    if (gated !== open) fail($sformatf("%s differs: gated %h, open %h", name, gated, open));
  endtask

  always @(posedge clk) begin
    if (compare_on) begin
      compare_output("o_kd_allowed", kd_allowed, open_kd_allowed);
      compare_output("o_cmd_allowed", cmd_allowed, open_cmd_allowed);
      compare_output("o_sts", sts, open_sts);
      compare_output("o_done_pulse", done_pulse, open_done_pulse);
      compare_output("o_ent_ready", ent_ready, open_ent_ready);
      compare_output("o_sw_req", ku_sw_req, open_sw_req);
      if (ku_sw_req) begin
        compare_output("o_sw_kid", ku_sw_kid, open_sw_kid);
        compare_output("o_sw_valid", ku_sw_valid, open_sw_valid);
        compare_output("o_sw_xts256", ku_sw_xts256, open_sw_xts256);
        compare_output("o_sw_integrity", ku_sw_integrity, open_sw_integrity);
        compare_output("o_sw_k1", ku_sw_k1, open_sw_k1);
        compare_output("o_sw_k2", ku_sw_k2, open_sw_k2);
        compare_output("o_sw_k1d", ku_sw_k1d, open_sw_k1d);
        compare_output("o_sw_mac", ku_sw_mac, open_sw_mac);
      end
    end
  end

  // GATE EDGE MODEL
  // A command runs from the cycle after it is taken to the cycle before its done pulse, and
  // KEY_DATA writes are taken only while none runs. The staging gate must open in reset, while
  // the unit's registered enable is clear, in a taken KEY_DATA write and while a command runs.
  // The command gate opens in the same cases but the KEY_DATA write.
  always @(posedge clk) begin
    if (edges_on) begin
      bit running;
      bit held_open;
      running = command_pending && !done_pulse;
      held_open = !rst_n || !cg_enable_model;
      cycles_counted++;
      staging_predicted += longint'(held_open || running || kd_we);
      command_predicted += longint'(held_open || running);
      if (!rst_n || done_pulse) command_pending = 1'b0;
      if (rst_n && cmd_we && cmd_allowed) command_pending = 1'b1;
      cg_enable_model = rst_n && cg_enable_gated;
      if (rst_n && kd_allowed !== !running) fail($sformatf("o_kd_allowed %b while running %b",
                                                           kd_allowed, running));
    end
  end

  always @(posedge u_key_unit.u_gate_staging.o_gclk) if (edges_on) staging_edges++;
  always @(posedge u_key_unit.u_gate_command.o_gclk) if (edges_on) command_edges++;
  always @(posedge u_key_unit_open.u_gate_staging.o_gclk) if (edges_on) open_staging_edges++;
  always @(posedge u_key_unit_open.u_gate_command.o_gclk) if (edges_on) open_command_edges++;

  always @(negedge clk) begin
    if (edges_on) begin
      if (staging_edges != staging_predicted || command_edges != command_predicted) begin
        fail($sformatf("gate edges staging %0d command %0d, predicted %0d and %0d",
                       staging_edges, command_edges, staging_predicted, command_predicted));
      end
      if (open_staging_edges != cycles_counted || open_command_edges != cycles_counted) begin
        fail($sformatf("open twin gate edges staging %0d command %0d in %0d cycles",
                       open_staging_edges, open_command_edges, cycles_counted));
      end
    end
    if (!rst_n) edges_on = 1'b1;
  end

  always @(negedge clk) begin
    if (toggle_on && $urandom_range(5) == 0) cg_enable_gated = !cg_enable_gated;
  end

  // CHECKING
  task automatic fail(input string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, reason);
  endtask

  task automatic expect_bit(input logic got, input logic want, input string what);
    checks++;
    if (got !== want) fail($sformatf("%s: got %b, want %b", what, got, want));
  endtask

  task automatic expect_key(input key_t got, input key_t want, input string what);
    checks++;
    if (got !== want) fail($sformatf("%s: got %h, want %h", what, got, want));
  endtask

  function automatic key_t random_key(input bit xts256);
    key_t key;
    for (int w = 0; w < 8; w++) key[32*w+:32] = $urandom;
    if (!xts256) key[255:128] = '0;
    return key;
  endfunction

  // Decryption start words: round key Nr, and round key Nr-1 below it for Nk = 8
  function automatic key_t dec_start(input key_t k1, input bit xts256);
    bit [127:0] last;
    bit [127:0] before_last;
    if (xts256) begin
      dpi_aes_round_key(k1, 8, NR_XTS256, last);
      dpi_aes_round_key(k1, 8, NR_XTS256 - 1, before_last);
      return {last, before_last};
    end
    dpi_aes_round_key(k1, 4, NR_XTS128, last);
    return {128'h0, last};
  endfunction

  // MAC keys from the C model's AES: H under k2 and Km under k1, each in the key's mode
  function automatic key_t mac_keys(input key_t k1, input key_t k2, input bit xts256);
    bit [127:0] h;
    bit [127:0] km;
    dpi_aes_encrypt(k2, xts256 ? 8 : 4, MAC_DERIVE_H, h);
    dpi_aes_encrypt(k1, xts256 ? 8 : 4, MAC_DERIVE_M, km);
    return {km, h};
  endfunction

  // BANK MODEL
  function automatic key_t expected_key(input int bank, input kid_t kid, input logic op_epoch,
                                        output bit ue, output bit from_bank);
    int   errors;
    key_t key;
    from_bank = 1'b1;
    key = bank_model[bank][kid];
    errors = err_model[bank][kid];
    if (op_epoch != epoch_model && kid == prev_kid) begin
      from_bank = 1'b0;
      key = prev_key[bank];
      errors = prev_err[bank];
    end
    ue = (errors >= 2);
    return ue ? '0 : key;
  endfunction

  task automatic apply_switch();
    for (int b = 0; b < NUM_BANKS; b++) begin
      prev_key[b] = bank_model[b][next_kid];
      prev_err[b] = err_model[b][next_kid];
      bank_model[b][next_kid] = next_key[b];
      err_model[b][next_kid] = 0;
    end
    prev_kid = next_kid;
    valid_model[next_kid] = next_valid;
    xts256_model[next_kid] = next_xts256;
    integrity_model[next_kid] = next_integrity;
    epoch_model = !epoch_model;
    draining = 1'b1;
    drain_wait = 0;
    old_wait = traffic_on ? $urandom_range(OLD_MAX) : 0;
    switch_pending = 1'b0;
    switches_seen++;
  endtask

  // Expected switch words for a program of kid with k1 and k2
  task automatic plan_switch(input kid_t kid, input bit valid, input bit xts256, input key_t k1,
                             input key_t k2, input bit integrity = 1'b0);
    next_kid = kid;
    next_valid = valid;
    next_xts256 = valid && xts256;
    next_integrity = valid && integrity;
    next_key[BANK_RK2] = valid ? k2 : '0;
    next_key[BANK_WK2] = valid ? k2 : '0;
    next_key[BANK_WK1] = valid ? k1 : '0;
    next_key[BANK_RK1D] = valid ? dec_start(k1, xts256) : '0;
    next_key[BANK_RMAC] = valid ? mac_keys(k1, k2, xts256) : '0;
    next_key[BANK_WMAC] = next_key[BANK_RMAC];
    switch_pending = 1'b1;
  endtask

  // PER-CYCLE MODEL AND TRAFFIC
  // Everything is sampled and driven at the falling edge, so the values seen
  // are those of the current cycle and the inputs set here are taken at the
  // next rising edge.
  task automatic cycle_step();
    lookup_t due[NUM_BANKS];
    int opened[2];
    int closed[2];

    // Lookup results of two cycles ago
    due = pipe[1];
    pipe[1] = pipe[0];
    for (int b = 0; b < NUM_BANKS; b++) pipe[0][b].valid = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      expect_bit(lk_valid[b], due[b].valid, $sformatf("o_lk_valid[%0d]", b));
      if (ecc_ce[b]) ce_seen++;
      if (lk_ue[b]) ue_seen++;
      if (b >= BANK_RMAC && ecc_ce[b]) mac_ce_seen++;
      if (b >= BANK_RMAC && lk_ue[b]) mac_ue_seen++;
      if (due[b].valid && due[b].check_bit && ecc_ce[b]) check_ce_seen++;
      if (due[b].valid) begin
        expect_bit(lk_ue[b], due[b].ue, $sformatf("o_lk_ue[%0d] kid %0d", b, due[b].kid));
        expect_key(lk_key[b], due[b].key, $sformatf("o_lk_key[%0d] kid %0d", b, due[b].kid));
      end
      if (!capture_due[1]) begin
        expect_bit(ecc_ce[b], due[b].valid && due[b].ce_event, $sformatf("o_ecc_ce[%0d]", b));
        expect_bit(ecc_ue[b], due[b].valid && due[b].ue_event, $sformatf("o_ecc_ue[%0d]", b));
      end else begin
        expect_bit(ecc_ce[b], prev_err[b] == 1, $sformatf("o_ecc_ce[%0d] at capture", b));
        expect_bit(ecc_ue[b], prev_err[b] >= 2, $sformatf("o_ecc_ue[%0d] at capture", b));
      end
    end
    capture_due[1] = capture_due[0];
    capture_due[0] = 1'b0;

    // Injected errors land before this cycle's bank reads
    if (inject_flips > 0) begin
      int code_word;
      int first;
      int second;
      code_word = $urandom_range(BANK_WORDS - 1);
      first = inject_check ? $urandom_range(SECDED_DATA_W, SECDED_CODE_W - 1) :
          $urandom_range(SECDED_CODE_W - 1);
      second = (first + $urandom_range(1, SECDED_CODE_W - 1)) % SECDED_CODE_W;
      u_key_store.inject_flip(inject_bank, inject_kid, 9'(code_word * SECDED_CODE_W + first));
      if (inject_flips > 1) begin
        u_key_store.inject_flip(inject_bank, inject_kid, 9'(code_word * SECDED_CODE_W + second));
      end
      if (err_model[inject_bank][inject_kid] != 0) fail("bench injected twice into one word");
      err_model[inject_bank][inject_kid] = inject_flips;
      check_model[inject_bank][inject_kid] = inject_flips == 1 && first >= SECDED_DATA_W;
      inject_flips = 0;
    end

    // Switch timing: early stall in S-1 and S, stall in S and S+1, ack in S+1
    if (bank_stall && !bank_stall_early && !sw_ack) fail("o_bank_stall without early or ack");
    if (sw_req && !switch_pending && !use_unit) fail("bench switch request without a plan");
    if (sw_req && !sw_req_seen) req_cycle = cycle;
    sw_req_seen = sw_req && !sw_ack;
    if (bank_stall_early && !bank_stall) begin
      if (s_cycle >= 0) fail("second S-1 before the switch ended");
      s_cycle = cycle + 1;
      if (s_cycle - req_cycle > SWITCH_LIMIT) fail("switch started too late");
    end
    if (s_cycle >= 0) begin
      expect_bit(bank_stall_early, cycle == s_cycle - 1 || cycle == s_cycle, "o_bank_stall_early");
      expect_bit(bank_stall, cycle == s_cycle || cycle == s_cycle + 1, "o_bank_stall");
      expect_bit(sw_ack, cycle == s_cycle + 1, "o_sw_ack");
      if (cycle == s_cycle) capture_due[0] = 1'b1;
    end else begin
      expect_bit(bank_stall, 1'b0, "o_bank_stall outside a switch");
      expect_bit(sw_ack, 1'b0, "o_sw_ack outside a switch");
    end

    // The capture reads kid K's old words, so their ECC events show two cycles later
    if (sw_ack) begin
      if (!switch_pending) fail("switch without a planned command");
      expect_bit(sw_req, 1'b1, "request held until the ack");
      if (use_unit) expect_bit(sw_integrity, next_integrity, "o_sw_integrity");
      expect_key(sw_mac, next_key[BANK_RMAC], "i_sw_mac");
      tb_sw_req = 1'b0;
      apply_switch();
      s_cycle = -1;
    end

    // Drain
    if (drain_done) begin
      drains_seen++;
      if (!draining) fail("o_drain_done without a switch");
      if (count_model[!epoch_model] != 0) begin
        fail($sformatf("o_drain_done with %0d retiring ops", count_model[!epoch_model]));
      end
      if (old_wait != 0) fail($sformatf("o_drain_done with %0d old requests waiting", old_wait));
      draining = 1'b0;
    end else if (draining && !sw_ack) begin
      if (count_model[!epoch_model] == 0 && old_wait == 0) drain_wait++;
      if (drain_wait > DRAIN_LIMIT) fail("o_drain_done missing after the retiring count emptied");
    end

    // Retiring key outputs
    expect_bit(shadow_live, shadow_live_model, "o_shadow_live");
    if (shadow_kid != (shadow_live_model ? prev_kid : '0)) begin
      fail($sformatf("o_shadow_kid %0d, expected %0d", shadow_kid,
                     shadow_live_model ? prev_kid : '0));
    end
    if (sw_ack) shadow_live_model = 1'b1;
    if (drain_done) shadow_live_model = 1'b0;

    // The key unit shows no key bit outside its switch request
    if (use_unit && !ku_sw_req) begin
      expect_key(ku_sw_k1 | ku_sw_k2 | ku_sw_k1d | ku_sw_mac, '0,
                 "key unit words outside a switch");
    end

    // Epoch and scrub
    if (scrub_done && !bank_stall && !sw_ack) expect_bit(epoch, epoch_model, "o_epoch");

    // New opens, lookups and closes for this cycle
    opened = '{0, 0};
    closed = '{0, 0};
    open = '0;
    open_epoch = '0;
    job_open = 1'b0;
    lk_req = '0;
    lk_close = '0;
    lk_kid = '0;
    lk_epoch = '0;
    close_valid = '0;
    close_epoch = '0;
    if (sweep_kid < sweep_end && scrub_done && !bank_stall) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        bit ue;
        bit from_bank;
        lk_req[b] = 1'b1;
        lk_kid[b] = kid_t'(sweep_kid);
        lk_epoch[b] = epoch_model;
        pipe[0][b].valid = 1'b1;
        pipe[0][b].kid = kid_t'(sweep_kid);
        pipe[0][b].key = expected_key(b, kid_t'(sweep_kid), epoch_model, ue, from_bank);
        pipe[0][b].ue = ue;
        pipe[0][b].ce_event = err_model[b][sweep_kid] == 1;
        pipe[0][b].check_bit = pipe[0][b].ce_event && check_model[b][sweep_kid];
        pipe[0][b].ue_event = ue;
      end
      sweep_kid++;
    end else if (traffic_on && scrub_done && !bank_stall) begin
      for (int b = 0; b < BANK_RMAC; b++) begin
        bit want_write;
        bit want_close;
        want_write = (b == BANK_WK2 || b == BANK_WK1);
        want_close = (b == BANK_RK1D || b == BANK_WK1);
        if (live.size() > 0 && $urandom_range(99) < lookup_pct) begin
          int start;
          start = $urandom_range(live.size() - 1);
          for (int n = 0; n < live.size(); n++) begin
            int i;
            i = (start + n) % live.size();
            if (live[i].write == want_write && live[i].k2_done == want_close) begin
              bit ue;
              bit from_bank;
              lk_req[b] = 1'b1;
              lk_kid[b] = live[i].kid;
              lk_epoch[b] = live[i].epoch;
              lk_close[b] = want_close;
              pipe[0][b].valid = 1'b1;
              pipe[0][b].kid = live[i].kid;
              pipe[0][b].key = expected_key(b, live[i].kid, live[i].epoch, ue, from_bank);
              pipe[0][b].ue = ue;
              pipe[0][b].ce_event = from_bank && err_model[b][live[i].kid] == 1;
              pipe[0][b].check_bit = pipe[0][b].ce_event && check_model[b][live[i].kid];
              if (!from_bank) shadow_hits++;
              pipe[0][b].ue_event = from_bank && ue;
              if (want_close) begin
                closed[live[i].epoch]++;
                live.delete(i);
              end else begin
                live[i].k2_done = 1'b1;
              end
              break;
            end
          end
        end
      end

      // MAC banks beside the k1 lookups, same kid and epoch, never a close
      for (int b = BANK_RMAC; b <= BANK_WMAC; b++) begin
        int k1_bank;
        k1_bank = (b == BANK_RMAC) ? BANK_RK1D : BANK_WK1;
        if (lk_req[k1_bank] && $urandom_range(99) < mac_pct) begin
          bit ue;
          bit from_bank;
          lk_req[b] = 1'b1;
          lk_kid[b] = lk_kid[k1_bank];
          lk_epoch[b] = lk_epoch[k1_bank];
          pipe[0][b].valid = 1'b1;
          pipe[0][b].kid = lk_kid[b];
          pipe[0][b].key = expected_key(b, lk_kid[b], lk_epoch[b], ue, from_bank);
          pipe[0][b].ue = ue;
          pipe[0][b].ce_event = from_bank && err_model[b][lk_kid[b]] == 1;
          pipe[0][b].check_bit = pipe[0][b].ce_event && check_model[b][lk_kid[b]];
          pipe[0][b].ue_event = from_bank && ue;
          if (!from_bank) begin
            shadow_hits++;
            mac_shadow_hits++;
          end
        end
      end

      for (int c = 0; c < 3; c++) begin
        if (live.size() > 0 && $urandom_range(999) < close_pct) begin
          int i;
          i = $urandom_range(live.size() - 1);
          close_valid[c] = 1'b1;
          close_epoch[c] = live[i].epoch;
          closed[live[i].epoch]++;
          live.delete(i);
        end
      end
    end

    // Opens come a cycle after the grant of their line, and nothing is granted in S and S+1. A
    // marked request opens in the retiring epoch, and the pending flag drops in the cycle of the
    // last one's open, as it does at the top.
    if (traffic_on && scrub_done && !stall_d1 && !(sweep_kid < sweep_end)) begin
      for (int src = 0; src < 4; src++) begin
        op_t op;
        op.write = src[0];
        op.k2_done = 1'b0;
        if (draining && old_wait > 0 && $urandom_range(99) < old_pct) begin
          op.kid = prev_kid;
          op.epoch = !epoch_model;
          old_wait--;
          old_opened++;
        end else if ($urandom_range(99) < open_pct && live.size() < MAX_LIVE) begin
          op.kid = kid_t'($urandom_range(OP_KIDS - 1));
          op.epoch = epoch_model;
        end else begin
          continue;
        end
        open[src] = 1'b1;
        open_epoch[src] = op.epoch;
        live.push_back(op);
        opened[op.epoch]++;
      end
      if ($urandom_range(99) < open_pct / 4 && live.size() < MAX_LIVE) begin
        op_t op;
        op.kid = kid_t'($urandom_range(OP_KIDS - 1));
        op.epoch = epoch_model;
        op.write = 1'b1;
        op.k2_done = 1'b0;
        job_open = 1'b1;
        live.push_back(op);
        opened[epoch_model]++;
      end
    end
    old_pending = draining && !sw_ack && (old_wait > 0);
    stall_d1 = bank_stall;

    // Lone lookups keep every bank read checked while no op traffic runs
    for (int e = 0; e < 2; e++) count_model[e] += opened[e] - closed[e];

    // Flag lookups
    for (int i = 0; i < 4; i++) flag_kid[i] = kid_t'($urandom_range(NUM_KIDS - 1));
    if ($urandom_range(3) == 0) flag_kid[0] = '0;
    if ($urandom_range(1) == 0) flag_kid[1] = kid_t'($urandom_range(OP_KIDS - 1));
    info_kid = ($urandom_range(3) == 0) ? '0 : kid_t'($urandom_range(NUM_KIDS - 1));
    if ($urandom_range(1) == 0) info_kid = kid_t'($urandom_range(OP_KIDS - 1));
    #1;
    for (int i = 0; i < 4; i++) begin
      if (scrub_done && !bank_stall && !sw_ack) begin
        expect_bit(flag_valid[i], flag_kid[i] == '0 || valid_model[flag_kid[i]], $sformatf(
                   "o_flag_valid kid %0d", flag_kid[i]));
        expect_bit(flag_xts256[i], flag_kid[i] != '0 && xts256_model[flag_kid[i]], $sformatf(
                   "o_flag_xts256 kid %0d", flag_kid[i]));
        expect_bit(flag_integrity[i], flag_kid[i] != '0 && integrity_model[flag_kid[i]], $sformatf(
                   "o_flag_integrity kid %0d", flag_kid[i]));
      end
    end
    if (scrub_done && !bank_stall && !sw_ack) begin
      expect_bit(info_valid, info_kid == '0 || valid_model[info_kid], $sformatf(
                 "o_info_valid kid %0d", info_kid));
      expect_bit(info_xts256, info_kid != '0 && xts256_model[info_kid], $sformatf(
                 "o_info_xts256 kid %0d", info_kid));
      expect_bit(info_integrity, info_kid != '0 && integrity_model[info_kid], $sformatf(
                 "o_info_integrity kid %0d", info_kid));
    end
  endtask

  always @(negedge clk) begin
    if (rst_n) cycle_step();
  end

  // RESET
  task automatic model_reset();
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int k = 0; k < NUM_KIDS; k++) begin
        bank_model[b][k] = '0;
        err_model[b][k]  = 0;
      end
      prev_key[b] = '0;
      prev_err[b] = 0;
      for (int s = 0; s < 2; s++) pipe[s][b].valid = 1'b0;
    end
    for (int k = 0; k < NUM_KIDS; k++) begin
      valid_model[k] = 1'b0;
      xts256_model[k] = 1'b0;
      integrity_model[k] = 1'b0;
    end
    capture_due = '{0, 0};
    sweep_kid = NUM_KIDS;
    sweep_end = NUM_KIDS;
    inject_flips = 0;
    prev_kid = '0;
    epoch_model = 1'b0;
    count_model = '{0, 0};
    draining = 1'b0;
    old_wait = 0;
    stall_d1 = 1'b0;
    shadow_live_model = 1'b0;
    switch_pending = 1'b0;
    s_cycle = -1;
    req_cycle = 0;
    sw_req_seen = 1'b0;
    live.delete();
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    tb_sw_req = 1'b0;
    kd_we = 1'b0;
    cmd_we = 1'b0;
    cmd_integrity = 1'b0;
    rekey_held = 1'b0;
    rekey_src = '0;
    rekey_dst = '0;
    ent_valid = 1'b0;
    open = '0;
    job_open = 1'b0;
    old_pending = 1'b0;
    lk_req = '0;
    close_valid = '0;
    repeat (3) @(negedge clk);
    model_reset();
    rst_n = 1'b1;
    reset_cycle = cycle;
    compare_on = 1'b1;
  endtask

  task automatic wait_scrub();
    while (!scrub_done) begin
      if (use_unit) expect_bit(sts.busy, 1'b1, "KEY_STS.BUSY during the scrub");
      @(negedge clk);
      if (cycle - reset_cycle > NUM_KIDS + 4) fail("scrub too long");
    end
    if (cycle - reset_cycle < NUM_KIDS)
      fail($sformatf("scrub done after %0d cycles", cycle - reset_cycle));
  endtask

  task automatic wait_idle_traffic(input int max_cycles);
    int start;
    start = cycle;
    while (live.size() > 0 || draining) begin
      @(negedge clk);
      if (cycle - start > max_cycles) fail("traffic did not drain");
    end
  endtask

  // BENCH SWITCH (drives the key store directly)
  // A zeroize still presents its integrity bit here, and the store must not set the flag
  task automatic bench_switch(input kid_t kid, input bit valid, input bit xts256,
                              input bit integrity = $urandom_range(1));
    key_t k1;
    key_t k2;
    k1 = random_key(xts256);
    k2 = random_key(xts256);
    while (draining || switch_pending) @(negedge clk);
    plan_switch(kid, valid, xts256, k1, k2, integrity);
    @(negedge clk);
    tb_sw_kid = kid;
    tb_sw_valid = valid;
    tb_sw_xts256 = valid && xts256;
    tb_sw_integrity = integrity;
    tb_sw_k1 = next_key[BANK_WK1];
    tb_sw_k2 = next_key[BANK_RK2];
    tb_sw_k1d = next_key[BANK_RK1D];
    tb_sw_mac = next_key[BANK_RMAC];
    tb_sw_req = 1'b1;
    while (switch_pending) @(negedge clk);
  endtask

  // KEY UNIT ACCESS
  task automatic kd_write(input int index, input logic [31:0] data, input bit allowed);
    @(negedge clk);
    kd_we = 1'b1;
    kd_idx = 4'(index);
    kd_wdata = data;
    #1;
    expect_bit(kd_allowed, allowed, "o_kd_allowed");
    @(negedge clk);
    kd_we = 1'b0;
  endtask

  task automatic write_key_data(input key_t k1, input key_t k2, input bit xts256);
    for (int w = 0; w < 8; w++) begin
      if (xts256 || w < 4) begin
        kd_write(w, k1[32*w+:32], 1'b1);
        kd_write(8 + w, k2[32*w+:32], 1'b1);
      end
    end
  endtask

  task automatic command(input key_op_e op, input bit xts256, input kid_t kid, input bit allowed,
                         input bit integrity = 1'b0);
    @(negedge clk);
    cmd_we = 1'b1;
    cmd_op = op;
    cmd_xts256 = xts256;
    cmd_integrity = integrity;
    cmd_kid = kid;
    #1;
    expect_bit(cmd_allowed, allowed, $sformatf("o_cmd_allowed op %0d kid %0d", op, kid));
    @(negedge clk);
    cmd_we = 1'b0;
  endtask

  task automatic wait_done(input int max_cycles);
    int start;
    start = cycle;
    while (!done_pulse) begin
      @(negedge clk);
      if (cycle - start > max_cycles) begin
        fail($sformatf("key command did not finish, unit in state %s", u_key_unit.state_r.name()));
      end
    end
  endtask

  task automatic expect_status(input bit switched, input bit error, input key_err_e code,
                               input kid_t kid);
    expect_bit(done_pulse, 1'b1, "o_done_pulse");
    expect_bit(sts.busy, 1'b0, "KEY_STS.BUSY at done");
    expect_bit(sts.done, 1'b1, "KEY_STS.DONE");
    expect_bit(sts.switched, switched, "KEY_STS.SWITCHED");
    expect_bit(sts.error, error, "KEY_STS.ERROR");
    checks++;
    if (sts.code != code) fail($sformatf("KEY_STS.CODE %0d, want %0d", sts.code, code));
    if (sts.kid != kid) fail($sformatf("KEY_STS.KID %0d, want %0d", sts.kid, kid));
  endtask

  // Key bits must be gone from the unit once a command ends
  task automatic expect_unit_clear();
    @(negedge clk);
    checks++;
    if (u_key_unit.kd_r != '0 || u_key_unit_open.kd_r != '0) begin
      fail("KEY_DATA staging holds bits after the command");
    end
    if (u_key_unit.exp_dec_key != '0 || u_key_unit_open.exp_dec_key != '0) begin
      fail("expander holds bits after the command");
    end
    if (u_key_unit.aes_state_r != '0 || u_key_unit.mac_h_r != '0
        || u_key_unit_open.aes_state_r != '0 || u_key_unit_open.mac_h_r != '0) begin
      fail("MAC key derivation holds bits after the command");
    end
    if (u_key_store.shadow_live_r == 1'b0 && u_key_store.shadow_key_r != '0) begin
      fail("shadow holds bits after the drain");
    end
  endtask

  task automatic program_keys(input kid_t kid, input bit xts256, input key_t k1, input key_t k2,
                              input bit integrity);
    write_key_data(k1, k2, xts256);
    plan_switch(kid, 1'b1, xts256, k1, k2, integrity);
    command(KEY_OP_PROGRAM, xts256, kid, 1'b1, integrity);
    wait_done(4000);
    expect_status(1'b1, 1'b0, KEY_ERR_NONE, kid);
    expect_unit_clear();
    probe(kid);
  endtask

  task automatic program_kid(input kid_t kid, input bit xts256,
                             input bit integrity = $urandom_range(1));
    program_keys(kid, xts256, random_key(xts256), random_key(xts256), integrity);
  endtask

  // Reads every bank word of one kid in one cycle and checks it against the model
  task automatic probe(input kid_t kid);
    while (draining) @(negedge clk);
    sweep_kid = int'(kid);
    sweep_end = int'(kid) + 1;
    while (sweep_kid < sweep_end) @(negedge clk);
    sweep_end = NUM_KIDS;
    repeat (3) @(negedge clk);
  endtask

  // ENTROPY SOURCE
  always @(negedge clk) begin
    if (!rst_n) begin
      ent_taken.delete();
      ent_took = 1'b0;
    end else begin
      if (ent_took || !ent_valid) begin
        ent_valid = ent_enable && (ent_taken.size() < ent_limit) && ($urandom_range(3) != 0);
        ent_data  = {$urandom, $urandom, $urandom, $urandom};
      end
      ent_took = ent_valid && ent_ready;
      if (ent_took) ent_taken.push_back(ent_data);
    end
  end

  // TESTS
  // Every word of every bank reads zero after the scrub
  task automatic test_scrub();
    wait_scrub();
    sweep_kid = 0;
    while (sweep_kid < NUM_KIDS) @(negedge clk);
    repeat (3) @(negedge clk);
  endtask

  task automatic test_switch();
    wait_scrub();
    for (int n = 0; n < 40; n++) begin
      bench_switch(kid_t'($urandom_range(1, NUM_KIDS - 1)), $urandom_range(3) != 0, $urandom_range(1
                   ));
    end
    traffic_on = 1'b1;
    open_pct   = 20;
    lookup_pct = 80;
    close_pct  = 20;
    repeat (500) @(negedge clk);
    open_pct = 0;
    wait_idle_traffic(5000);
  endtask

  task automatic test_traffic(input int switches);
    wait_scrub();
    traffic_on = 1'b1;
    for (int n = 0; n < switches; n++) begin
      open_pct   = $urandom_range(5, 40);
      lookup_pct = $urandom_range(30, 100);
      close_pct  = $urandom_range(0, 50);
      repeat ($urandom_range(0, 200)) @(negedge clk);
      bench_switch(kid_t'($urandom_range(1, OP_KIDS - 1)), $urandom_range(4) != 0, $urandom_range(1
                   ));
      if ($urandom_range(3) == 0) begin
        open_pct = 0;
        wait_idle_traffic(20000);
      end
    end
    open_pct = 0;
    wait_idle_traffic(20000);
    if (shadow_hits == 0) fail("no lookup took the shadow");
    if (mac_shadow_hits == 0) fail("no MAC bank lookup took the shadow");
    if (old_opened == 0) fail("no request was opened in the retiring epoch");
    if (switches_seen != switches) fail("switch count");
    if (drains_seen != switches) fail("drain count");
  endtask

  // Picks a clean word and has the next cycle step flip one or two of its bits
  task automatic inject(input int flips, input int bank_lo = 0, input int bank_hi = NUM_BANKS - 1);
    int tries;
    tries = 0;
    do begin
      inject_bank = $urandom_range(bank_lo, bank_hi);
      inject_kid  = kid_t'($urandom_range(OP_KIDS - 1));
      tries++;
      if (tries > 10000) fail("no clean word left to inject into");
    end while (err_model[inject_bank][inject_kid] != 0);
    inject_flips = flips;
    @(negedge clk);
  endtask

  task automatic test_ecc();
    wait_scrub();
    for (int k = 1; k < OP_KIDS; k++) bench_switch(kid_t'(k), 1'b1, $urandom_range(1));
    traffic_on = 1'b1;
    for (int round = 0; round < 30; round++) begin
      open_pct   = $urandom_range(5, 30);
      lookup_pct = $urandom_range(30, 100);
      close_pct  = $urandom_range(0, 30);
      // every fourth round injects one flip into a check bit, which the decoder corrects apart
      inject_check = (round % 4 == 1);
      inject(inject_check ? 1 : $urandom_range(1, 2));
      inject_check = 1'b0;
      repeat ($urandom_range(20, 200)) @(negedge clk);
      if (round % 3 == 0) begin
        while (draining) @(negedge clk);
        inject($urandom_range(1, 2));
        bench_switch(inject_kid == '0 ? 9'd1 : inject_kid, 1'b1, $urandom_range(1));
      end
    end
    open_pct = 0;
    wait_idle_traffic(20000);
    if (ce_seen == 0 || ue_seen == 0) fail("no corrected or no uncorrectable lookup");
    if (check_ce_seen == 0) fail("no lookup corrected a flipped check bit");
  endtask

  task automatic test_ku_program();
    use_unit = 1'b1;
    wait_scrub();
    traffic_on = 1'b1;
    open_pct   = 10;
    lookup_pct = 60;
    close_pct  = 10;
    for (int n = 0; n < 12; n++) program_kid(kid_t'($urandom_range(1, OP_KIDS - 1)), n % 2 == 1);
    for (int n = 0; n < 4; n++)
      program_kid(kid_t'($urandom_range(OP_KIDS, NUM_KIDS - 1)), n % 2 == 1);
    open_pct = 0;
    wait_idle_traffic(20000);
  endtask

  task automatic test_ku_random();
    use_unit = 1'b1;
    wait_scrub();
    traffic_on = 1'b1;
    open_pct   = 10;
    lookup_pct = 60;
    close_pct  = 10;
    for (int n = 0; n < 10; n++) begin
      kid_t kid;
      bit   xts256;
      bit   integrity;
      key_t k1;
      key_t k2;
      kid = kid_t'($urandom_range(1, OP_KIDS - 1));
      xts256 = n % 2 == 1;
      integrity = n % 4 < 2;
      ent_taken.delete();
      ent_enable = 1'b1;
      switch_pending = 1'b1;
      next_kid = kid;
      command(KEY_OP_RANDOM, xts256, kid, 1'b1, integrity);
      while (!sw_req) begin
        @(negedge clk);
        if (use_unit && done_pulse) fail("random command ended without a switch");
      end
      ent_enable = 1'b0;
      if (ent_taken.size() != (xts256 ? 4 : 2))
        fail($sformatf("%0d entropy words drawn", ent_taken.size()));
      k1 = xts256 ? {ent_taken[1], ent_taken[0]} : {128'h0, ent_taken[0]};
      k2 = xts256 ? {ent_taken[3], ent_taken[2]} : {128'h0, ent_taken[1]};
      plan_switch(kid, 1'b1, xts256, k1, k2, integrity);
      wait_done(4000);
      expect_status(1'b1, 1'b0, KEY_ERR_NONE, kid);
      expect_unit_clear();
      probe(kid);
    end
    open_pct = 0;
    wait_idle_traffic(20000);
  endtask

  task automatic test_ku_refuse();
    key_t k1;
    key_t k2;
    int   missing;
    use_unit = 1'b1;
    wait_scrub();

    // Kid 0 and an empty opcode are never taken
    command(KEY_OP_PROGRAM, 1'b0, '0, 1'b0);
    command(KEY_OP_ZEROIZE, 1'b0, '0, 1'b0);
    command(KEY_OP_NONE, 1'b0, 9'd5, 1'b0);

    // Missing words, each mode
    for (int xts256 = 0; xts256 < 2; xts256++) begin
      k1 = random_key(xts256);
      k2 = random_key(xts256);
      missing = $urandom_range(KEY_DATA_WORDS - 1);
      if (!xts256) missing = (missing % 4) + ((missing / 8) * 8);
      for (int w = 0; w < 8; w++) begin
        if ((xts256 || w < 4) && w != missing) kd_write(w, k1[32*w+:32], 1'b1);
        if ((xts256 || w < 4) && 8 + w != missing) kd_write(8 + w, k2[32*w+:32], 1'b1);
      end
      command(KEY_OP_PROGRAM, xts256, 9'd3, 1'b1);
      wait_done(100);
      expect_status(1'b0, 1'b1, KEY_ERR_WORDS_MISSING, 9'd3);
      expect_unit_clear();
    end

    // Staging is cleared by every command, so a program with no new words is refused
    program_kid(9'd4, 1'b1);
    command(KEY_OP_PROGRAM, 1'b1, 9'd4, 1'b1);
    wait_done(100);
    expect_status(1'b0, 1'b1, KEY_ERR_WORDS_MISSING, 9'd4);

    // k1 equal to k2 over the words the mode uses; XTS-128 ignores words 4 to 7 and 12 to 15
    k1 = random_key(1);
    write_key_data(k1, k1, 1'b1);
    command(KEY_OP_PROGRAM, 1'b1, 9'd6, 1'b1);
    wait_done(100);
    expect_status(1'b0, 1'b1, KEY_ERR_K1_EQ_K2, 9'd6);
    k2 = k1;
    k2[200] = !k2[200];
    write_key_data(k1, k2, 1'b1);
    command(KEY_OP_PROGRAM, 1'b0, 9'd6, 1'b1);
    wait_done(100);
    expect_status(1'b0, 1'b1, KEY_ERR_K1_EQ_K2, 9'd6);
    expect_unit_clear();

    // Random with equal entropy words
    ent_taken.delete();
    force ent_data = 128'h0123_4567_89ab_cdef_0011_2233_4455_6677;
    ent_enable = 1'b1;
    command(KEY_OP_RANDOM, 1'b0, 9'd7, 1'b1);
    wait_done(200);
    ent_enable = 1'b0;
    release ent_data;
    expect_status(1'b0, 1'b1, KEY_ERR_K1_EQ_K2, 9'd7);
    expect_unit_clear();

    // Writes while busy are refused and change nothing
    k1 = random_key(0);
    k2 = random_key(0);
    write_key_data(k1, k2, 1'b0);
    plan_switch(9'd8, 1'b1, 1'b0, k1, k2);
    command(KEY_OP_PROGRAM, 1'b0, 9'd8, 1'b1);
    kd_write(0, 32'hdead_beef, 1'b0);
    command(KEY_OP_ZEROIZE, 1'b0, 9'd9, 1'b0);
    command(KEY_OP_PROGRAM, 1'b0, 9'd9, 1'b0);
    wait_done(4000);
    expect_status(1'b1, 1'b0, KEY_ERR_NONE, 9'd8);
    expect_unit_clear();
    if (valid_model[9] || !valid_model[8]) fail("refused command changed a flag");
  endtask

  task automatic test_ku_cancel();
    use_unit = 1'b1;
    wait_scrub();
    program_kid(9'd5, 1'b1);
    traffic_on = 1'b1;
    open_pct   = 15;
    lookup_pct = 50;
    close_pct  = 5;

    // A random command waits for entropy and a zeroize replaces it
    for (int n = 0; n < 2; n++) begin
      ent_enable = 1'b0;
      command(KEY_OP_RANDOM, n == 1, 9'd5, 1'b1);
      repeat (20) @(negedge clk);
      if (n == 1) begin
        ent_enable = 1'b1;
        while (ent_taken.size() < 2) @(negedge clk);
        ent_enable = 1'b0;
      end
      expect_bit(sts.busy, 1'b1, "KEY_STS.BUSY while waiting for entropy");
      command(KEY_OP_PROGRAM, 1'b0, 9'd6, 1'b0);
      plan_switch(9'd5, 1'b0, 1'b0, '0, '0);
      command(KEY_OP_ZEROIZE, 1'b0, 9'd5, 1'b1);
      wait_done(20000);
      expect_status(1'b1, 1'b1, KEY_ERR_CANCELLED, 9'd5);
      expect_unit_clear();
      if (valid_model[5]) fail("zeroize after cancel left kid 5 valid");
      ent_taken.delete();
    end

    // Zeroize of a live kid, then a fresh command clears the error
    program_kid(9'd2, 1'b0);
    plan_switch(9'd2, 1'b0, 1'b0, '0, '0);
    command(KEY_OP_ZEROIZE, 1'b1, 9'd2, 1'b1);
    wait_done(20000);
    expect_status(1'b1, 1'b0, KEY_ERR_NONE, 9'd2);
    open_pct = 0;
    wait_idle_traffic(20000);
  endtask

  // MAC banks: lookups beside every k1 lookup, shadow, errors in MAC words, scrub after reset
  task automatic test_ks_mac();
    wait_scrub();
    for (int k = 1; k < OP_KIDS; k++) bench_switch(kid_t'(k), 1'b1, $urandom_range(1));
    traffic_on = 1'b1;
    mac_pct = 100;
    for (int round = 0; round < 15; round++) begin
      open_pct   = $urandom_range(5, 30);
      lookup_pct = $urandom_range(30, 100);
      close_pct  = $urandom_range(0, 30);
      inject($urandom_range(1, 2), BANK_RMAC, BANK_WMAC);
      repeat ($urandom_range(20, 200)) @(negedge clk);
      if (round % 3 == 0) begin
        while (draining) @(negedge clk);
        inject($urandom_range(1, 2), BANK_RMAC, BANK_WMAC);
        bench_switch(inject_kid == '0 ? 9'd1 : inject_kid, $urandom_range(4) != 0, $urandom_range(1
                     ));
      end
    end
    open_pct = 0;
    wait_idle_traffic(20000);
    if (mac_ce_seen == 0 || mac_ue_seen == 0) fail("no corrected or no uncorrectable MAC word");
    if (mac_shadow_hits == 0) fail("no MAC bank lookup took the shadow");

    // Every word of every bank reads zero after a reset
    traffic_on = 1'b0;
    do_reset();
    test_scrub();
  endtask

  // INTEGRITY flag and MAC keys through the key unit, with traffic running
  task automatic test_ku_integrity();
    key_t k1;
    key_t k2;
    key_t k1_other;
    key_t first_mac;
    use_unit = 1'b1;
    wait_scrub();
    traffic_on = 1'b1;
    open_pct   = 10;
    lookup_pct = 60;
    close_pct  = 10;

    // Each mode with and without integrity
    for (int n = 0; n < 8; n++) program_kid(kid_t'($urandom_range(1, OP_KIDS - 1)), n[1], n[0]);

    // A new k1 with the same k2 keeps H and changes Km
    for (int xts256 = 0; xts256 < 2; xts256++) begin
      k1 = random_key(xts256);
      k2 = random_key(xts256);
      k1_other = random_key(xts256);
      program_keys(9'd3, xts256, k1, k2, 1'b1);
      first_mac = bank_model[BANK_RMAC][3];
      program_keys(9'd3, xts256, k1_other, k2, 1'b1);
      checks++;
      if (bank_model[BANK_RMAC][3][127:0] != first_mac[127:0]
          || bank_model[BANK_RMAC][3][255:128] == first_mac[255:128]) begin
        fail("reference MAC keys do not follow k1 and k2");
      end
    end

    // Integrity off on a reprogram, then a zeroize that presents INTEGRITY
    program_kid(9'd4, 1'b1, 1'b1);
    program_kid(9'd4, 1'b0, 1'b0);
    program_kid(9'd4, 1'b0, 1'b1);
    plan_switch(9'd4, 1'b0, 1'b0, '0, '0);
    command(KEY_OP_ZEROIZE, 1'b1, 9'd4, 1'b1, 1'b1);
    wait_done(20000);
    expect_status(1'b1, 1'b0, KEY_ERR_NONE, 9'd4);
    expect_unit_clear();
    probe(9'd4);
    if (integrity_model[4] || valid_model[4]) fail("zeroize left kid 4 with a flag");

    // A random key with integrity
    for (int xts256 = 0; xts256 < 2; xts256++) begin
      ent_taken.delete();
      ent_enable = 1'b1;
      switch_pending = 1'b1;
      next_kid = 9'd5;
      command(KEY_OP_RANDOM, xts256, 9'd5, 1'b1, 1'b1);
      while (!sw_req) @(negedge clk);
      ent_enable = 1'b0;
      k1 = xts256 ? {ent_taken[1], ent_taken[0]} : {128'h0, ent_taken[0]};
      k2 = xts256 ? {ent_taken[3], ent_taken[2]} : {128'h0, ent_taken[1]};
      plan_switch(9'd5, 1'b1, xts256, k1, k2, 1'b1);
      wait_done(4000);
      expect_status(1'b1, 1'b0, KEY_ERR_NONE, 9'd5);
      expect_unit_clear();
      probe(9'd5);
    end
    open_pct = 0;
    wait_idle_traffic(20000);
  endtask

  // Known answers for H and Km, computed with OpenSSL's AES-128-ECB and AES-256-ECB over
  // D_H and D_M, key bytes 00 01 02 ... for k1 and the next 16 or 32 byte values for k2
  task automatic test_ku_derive_kat();
    key_t k1;
    key_t k2;
    key_t want;
    use_unit = 1'b1;
    wait_scrub();
    for (int xts256 = 0; xts256 < 2; xts256++) begin
      for (int b = 0; b < 32; b++) begin
        k1[8*b+:8] = 8'(b);
        k2[8*b+:8] = 8'(b + (xts256 ? 32 : 16));
      end
      if (!xts256) begin
        k1[255:128] = '0;
        k2[255:128] = '0;
      end
      want = xts256 ? {128'hab9a74917f3571b36665aa186b57b434, 128'h7203fee4d959c12628a42b371729ba23}
          : {128'h3a6216f276b72812a7945ad76e73998a, 128'h9c0a2476d55d6f2af6aaf241b27c8ce6};
      expect_key(mac_keys(k1, k2, xts256), want, "C model MAC keys against the known answer");
      program_keys(kid_t'(20 + xts256), xts256, k1, k2, 1'b1);
      expect_key(bank_model[BANK_RMAC][20+xts256], want, "R-MAC word after the program");
      probe(kid_t'(20 + xts256));
    end
  endtask

  // Reset in the middle of a command and of traffic
  task automatic test_ku_reset();
    key_t k1;
    key_t k2;
    use_unit = 1'b1;
    wait_scrub();
    traffic_on = 1'b1;
    open_pct   = 20;
    lookup_pct = 30;
    close_pct  = 0;
    program_kid(9'd3, 1'b1);
    k1 = random_key(1);
    k2 = random_key(1);
    write_key_data(k1, k2, 1'b1);
    plan_switch(9'd4, 1'b1, 1'b1, k1, k2);
    command(KEY_OP_PROGRAM, 1'b1, 9'd4, 1'b1);
    repeat ($urandom_range(1, 40)) @(negedge clk);
    traffic_on = 1'b0;
    do_reset();
    expect_bit(kd_allowed, 1'b1, "KEY_DATA open after reset");
    checks++;
    if (u_key_unit.kd_r != '0) fail("staging not cleared by reset");
    wait_scrub();
    expect_bit(sts.busy, 1'b0, "KEY_STS.BUSY after the scrub");
    traffic_on = 1'b1;
    program_kid(9'd4, 1'b0);
    open_pct = 0;
    wait_idle_traffic(20000);
  endtask

  // A command on a key ID held by a re-key job is taken and then refused. It must draw no
  // entropy, request no switch and end as a refused command does.
  task automatic refused_held(input key_op_e op, input kid_t kid);
    bit xts256;
    bit integrity;
    bit switch_seen;
    int start;
    xts256 = $urandom_range(1);
    integrity = $urandom_range(1);
    if (op == KEY_OP_PROGRAM) write_key_data(random_key(xts256), random_key(xts256), xts256);
    ent_taken.delete();
    ent_enable = (op == KEY_OP_RANDOM);
    command(op, xts256, kid, 1'b1, integrity);
    expect_bit(sts.busy, 1'b1, "KEY_STS.BUSY after a held command is taken");
    expect_bit(kd_allowed, 1'b0, "KEY_DATA closed while a held command runs");
    start = cycle;
    switch_seen = 1'b0;
    while (!done_pulse) begin
      switch_seen |= ku_sw_req;
      @(negedge clk);
      if (cycle - start > 100) fail($sformatf("held command op %0d kid %0d did not end", op, kid));
    end
    ent_enable = 1'b0;
    expect_status(1'b0, 1'b1, CODE_REKEY_HELD, kid);
    expect_bit(switch_seen, 1'b0, "switch request of a held command");
    checks++;
    if (ent_taken.size() != 0)
      fail($sformatf("held command drew %0d entropy words", ent_taken.size()));
    expect_unit_clear();
    expect_bit(done_pulse, 1'b0, "o_done_pulse lasts one cycle");
    expect_bit(sts.done && sts.error && !sts.busy, 1'b1, "KEY_STS keeps DONE and ERROR");
    probe(kid);
  endtask

  task automatic random_kid(input kid_t kid, input bit xts256, input bit integrity);
    key_t k1;
    key_t k2;
    ent_taken.delete();
    ent_enable = 1'b1;
    switch_pending = 1'b1;
    next_kid = kid;
    command(KEY_OP_RANDOM, xts256, kid, 1'b1, integrity);
    while (!sw_req) begin
      @(negedge clk);
      if (done_pulse) fail("random command ended without a switch");
    end
    ent_enable = 1'b0;
    k1 = xts256 ? {ent_taken[1], ent_taken[0]} : {128'h0, ent_taken[0]};
    k2 = xts256 ? {ent_taken[3], ent_taken[2]} : {128'h0, ent_taken[1]};
    plan_switch(kid, 1'b1, xts256, k1, k2, integrity);
    wait_done(4000);
    expect_status(1'b1, 1'b0, KEY_ERR_NONE, kid);
    expect_unit_clear();
    probe(kid);
  endtask

  task automatic zeroize_kid(input kid_t kid);
    plan_switch(kid, 1'b0, 1'b0, '0, '0);
    command(KEY_OP_ZEROIZE, $urandom_range(1), kid, 1'b1, $urandom_range(1));
    wait_done(20000);
    expect_status(1'b1, 1'b0, KEY_ERR_NONE, kid);
    expect_unit_clear();
    probe(kid);
  endtask

  // Key IDs held by a re-key job refuse every command kind, on both sides; others run as usual
  task automatic test_ku_rekey_held();
    kid_t held  [2];
    kid_t other;
    key_t k1;
    key_t k2;
    use_unit = 1'b1;
    wait_scrub();
    traffic_on = 1'b1;
    open_pct   = 10;
    lookup_pct = 60;
    close_pct  = 10;

    for (int round = 0; round < 2; round++) begin
      // round 0 holds two live key IDs, round 1 has key ID 0 on one side
      held[0] = (round == 0) ? kid_t'($urandom_range(1, 5)) : '0;
      held[1] = kid_t'($urandom_range(6, OP_KIDS - 2));
      other   = kid_t'(OP_KIDS - 1);
      if (held[0] != '0) program_kid(held[0], $urandom_range(1));
      program_kid(held[1], $urandom_range(1));
      program_kid(other, $urandom_range(1));

      rekey_held = 1'b1;
      rekey_src  = held[round];
      rekey_dst  = held[1-round];
      for (int side = 0; side < 2; side++) begin
        if (held[side] == '0) begin
          // key ID 0 takes no command whether held or not
          command(KEY_OP_PROGRAM, 1'b0, '0, 1'b0);
          command(KEY_OP_ZEROIZE, 1'b0, '0, 1'b0);
          continue;
        end
        refused_held(KEY_OP_PROGRAM, held[side]);
        refused_held(KEY_OP_RANDOM, held[side]);
        refused_held(KEY_OP_ZEROIZE, held[side]);
      end

      // Another key ID is served while the job holds its pair
      program_kid(other, $urandom_range(1));
      random_kid(other, $urandom_range(1), $urandom_range(1));
      zeroize_kid(other);

      // A zeroize of a held key ID does not cancel a random command waiting for entropy
      ent_taken.delete();
      ent_enable = 1'b0;
      switch_pending = 1'b1;
      next_kid = other;
      command(KEY_OP_RANDOM, 1'b1, other, 1'b1);
      repeat (10) @(negedge clk);
      command(KEY_OP_ZEROIZE, 1'b0, held[1], 1'b0);
      expect_bit(sts.busy, 1'b1, "random command still waits");

      // The rule for a command written while another runs comes before the held check
      command(KEY_OP_PROGRAM, 1'b0, held[1], 1'b0);
      command(KEY_OP_RANDOM, 1'b1, held[1], 1'b0);
      expect_bit(sts.busy, 1'b1, "random command still waits after the refused commands");
      ent_enable = 1'b1;
      while (!sw_req) begin
        @(negedge clk);
        if (done_pulse) fail("random command ended without a switch");
      end
      ent_enable = 1'b0;
      checks++;
      if (ent_taken.size() != 4) fail($sformatf("%0d entropy words drawn", ent_taken.size()));
      k1 = {ent_taken[1], ent_taken[0]};
      k2 = {ent_taken[3], ent_taken[2]};
      plan_switch(other, 1'b1, 1'b1, k1, k2);
      wait_done(4000);
      expect_status(1'b1, 1'b0, KEY_ERR_NONE, other);
      expect_unit_clear();

      // After RELEASE the pair takes commands again, and the words of a refused program are gone
      refused_held(KEY_OP_PROGRAM, held[1]);
      rekey_held = 1'b0;
      command(KEY_OP_PROGRAM, 1'b0, held[1], 1'b1);
      wait_done(100);
      expect_status(1'b0, 1'b1, KEY_ERR_WORDS_MISSING, held[1]);
      program_kid(held[1], $urandom_range(1));
      zeroize_kid(held[1]);
      if (held[0] != '0) random_kid(held[0], $urandom_range(1), $urandom_range(1));
    end
    open_pct = 0;
    wait_idle_traffic(20000);
  endtask

  // Random programs over KEY_DATA words staged beforehand, all or some of them. The drawn words
  // must become the key, which the probe of the banks shows.
  task automatic test_ku_random_staged();
    key_t staged_k1;
    key_t staged_k2;
    use_unit = 1'b1;
    wait_scrub();
    traffic_on = 1'b1;
    open_pct   = 10;
    lookup_pct = 60;
    close_pct  = 10;
    for (int n = 0; n < 8; n++) begin
      staged_k1 = random_key(1'b1);
      staged_k2 = random_key(1'b1);
      if (n[2]) begin
        write_key_data(staged_k1, staged_k2, 1'b1);
      end else begin
        for (int w = 0; w < 8; w++) begin
          if ($urandom_range(1)) kd_write(w, staged_k1[32*w+:32], 1'b1);
          if ($urandom_range(1)) kd_write(8 + w, staged_k2[32*w+:32], 1'b1);
        end
      end
      random_kid(kid_t'($urandom_range(1, OP_KIDS - 1)), n[0], n[1]);
    end

    // The staged words went with the command, so a program without new words is refused
    command(KEY_OP_PROGRAM, 1'b0, 9'd3, 1'b1);
    wait_done(100);
    expect_status(1'b0, 1'b1, KEY_ERR_WORDS_MISSING, 9'd3);
    expect_unit_clear();
    open_pct = 0;
    wait_idle_traffic(20000);
  endtask

  // A zeroize cancels a random program once its k1 has been drawn. The drawn k1 must be in the
  // staging words before the cancel and gone from the cycle after it.
  task automatic test_ku_cancel_drawn();
    key_t drawn_k1;
    key_t staged_k1;
    use_unit = 1'b1;
    wait_scrub();
    traffic_on = 1'b1;
    open_pct   = 10;
    lookup_pct = 60;
    close_pct  = 10;
    for (int n = 0; n < 8; n++) begin
      bit xts256;
      int k1_words;
      xts256 = n[0];
      k1_words = xts256 ? 2 : 1;
      program_kid(9'd5, $urandom_range(1));
      if (n[1]) write_key_data(random_key(1'b1), random_key(1'b1), 1'b1);
      ent_taken.delete();
      ent_limit  = k1_words;
      ent_enable = 1'b1;
      command(KEY_OP_RANDOM, xts256, 9'd5, 1'b1, n[2]);
      while (ent_taken.size() < k1_words) @(negedge clk);
      repeat ($urandom_range(1, 12)) @(negedge clk);
      ent_enable = 1'b0;
      expect_bit(ent_ready, 1'b1, "random program still draws");
      drawn_k1 = xts256 ? {ent_taken[1], ent_taken[0]} : {128'h0, ent_taken[0]};
      staged_k1 = xts256 ? key_t'(u_key_unit.kd_r[7:0]) : {128'h0, u_key_unit.kd_r[3:0]};
      expect_key(staged_k1, drawn_k1, "drawn k1 in the gated staging words");

      plan_switch(9'd5, 1'b0, 1'b0, '0, '0);
      command(KEY_OP_ZEROIZE, 1'b0, 9'd5, 1'b1);
      checks++;
      if (u_key_unit.kd_r != '0 || u_key_unit_open.kd_r != '0) fail("drawn k1 survived the cancel");
      wait_done(20000);
      expect_status(1'b1, 1'b1, KEY_ERR_CANCELLED, 9'd5);
      expect_unit_clear();
      probe(9'd5);
      ent_limit = MAX_ENT_WORDS;
    end
    open_pct = 0;
    wait_idle_traffic(20000);
  endtask

  // Refused program and random commands with k1 equal to k2
  task automatic refused_equal(input kid_t kid, input bit xts256, input bit integrity);
    key_t k1;
    k1 = random_key(xts256);
    write_key_data(k1, k1, xts256);
    command(KEY_OP_PROGRAM, xts256, kid, 1'b1, integrity);
    wait_done(100);
    expect_status(1'b0, 1'b1, KEY_ERR_K1_EQ_K2, kid);
    expect_unit_clear();

    ent_taken.delete();
    force ent_data = 128'h0f1e_2d3c_4b5a_6978_8796_a5b4_c3d2_e1f0;
    ent_enable = 1'b1;
    command(KEY_OP_RANDOM, xts256, kid, 1'b1, integrity);
    wait_done(200);
    ent_enable = 1'b0;
    release ent_data;
    expect_status(1'b0, 1'b1, KEY_ERR_K1_EQ_K2, kid);
    expect_unit_clear();
  endtask

  // Every command kind in each mode, integrity on and off
  task automatic test_ku_gated_kinds();
    kid_t kid;
    use_unit = 1'b1;
    wait_scrub();
    traffic_on = 1'b1;
    open_pct   = 10;
    lookup_pct = 60;
    close_pct  = 10;
    for (int n = 0; n < 4; n++) begin
      kid = kid_t'($urandom_range(1, OP_KIDS - 1));
      program_kid(kid, n[0], n[1]);
      random_kid(kid, n[0], n[1]);
      zeroize_kid(kid);
      refused_equal(kid, n[0], n[1]);
    end

    // A program with a word missing
    write_key_data(random_key(1'b1), random_key(1'b1), 1'b0);
    command(KEY_OP_PROGRAM, 1'b1, 9'd2, 1'b1);
    wait_done(100);
    expect_status(1'b0, 1'b1, KEY_ERR_WORDS_MISSING, 9'd2);
    expect_unit_clear();
    open_pct = 0;
    wait_idle_traffic(20000);
  endtask

  // The gated unit's enable flips at random, in and between commands of every kind
  task automatic test_ku_cg_toggle();
    kid_t kid;
    use_unit = 1'b1;
    wait_scrub();
    traffic_on = 1'b1;
    open_pct   = 10;
    lookup_pct = 60;
    close_pct  = 10;
    toggle_on  = 1'b1;
    for (int n = 0; n < 6; n++) begin
      kid = kid_t'($urandom_range(1, OP_KIDS - 1));
      program_kid(kid, n[0]);
      random_kid(kid, !n[0], $urandom_range(1));
      refused_equal(kid, n[0], $urandom_range(1));

      // A random program waiting for entropy and cancelled
      ent_enable = 1'b0;
      command(KEY_OP_RANDOM, n[1], kid, 1'b1);
      repeat ($urandom_range(1, 20)) @(negedge clk);
      plan_switch(kid, 1'b0, 1'b0, '0, '0);
      command(KEY_OP_ZEROIZE, 1'b0, kid, 1'b1);
      wait_done(20000);
      expect_status(1'b1, 1'b1, KEY_ERR_CANCELLED, kid);
      expect_unit_clear();
      probe(kid);
    end
    toggle_on = 1'b0;
    cg_enable_gated = 1'b1;
    open_pct = 0;
    wait_idle_traffic(20000);
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "ks_traffic";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    checks = 0;
    cg_enable_gated = 1'b1;
    open_by_test_en = seed[0];
    compare_on = 1'b0;
    twin_checks = 0;
    edges_on = 1'b0;
    command_pending = 1'b0;
    cg_enable_model = 1'b0;
    toggle_on = 1'b0;
    cycles_counted = 0;
    staging_edges = 0;
    command_edges = 0;
    staging_predicted = 0;
    command_predicted = 0;
    open_staging_edges = 0;
    open_command_edges = 0;
    ent_limit = MAX_ENT_WORDS;
    use_unit = 1'b0;
    traffic_on = 1'b0;
    ent_enable = 1'b0;
    switches_seen = 0;
    drains_seen = 0;
    shadow_hits = 0;
    ce_seen = 0;
    check_ce_seen = 0;
    ue_seen = 0;
    open_pct = 0;
    old_pct = 5;
    old_opened = 0;
    lookup_pct = 0;
    close_pct = 0;
    mac_pct = 75;
    mac_shadow_hits = 0;
    mac_ce_seen = 0;
    mac_ue_seen = 0;
    flag_kid = '0;
    info_kid = '0;
    do_reset();
    case (test_name)
      "ks_scrub":      test_scrub();
      "ks_switch":     test_switch();
      "ks_traffic":    test_traffic(40);
      "ks_ecc":        test_ecc();
      "ku_program":    test_ku_program();
      "ku_random":     test_ku_random();
      "ku_refuse":     test_ku_refuse();
      "ku_cancel":     test_ku_cancel();
      "ku_reset":      test_ku_reset();
      "ks_mac":        test_ks_mac();
      "ku_integrity":  test_ku_integrity();
      "ku_derive_kat": test_ku_derive_kat();
      "ku_rekey_held": test_ku_rekey_held();
      "ku_random_staged": test_ku_random_staged();
      "ku_cancel_drawn": test_ku_cancel_drawn();
      "ku_gated_kinds": test_ku_gated_kinds();
      "ku_cg_toggle": test_ku_cg_toggle();
      default:         fail($sformatf("unknown test %s", test_name));
    endcase
    repeat (4) @(negedge clk);
    if (checks < 100) fail($sformatf("only %0d checks", checks));
    if (twin_checks == 0 || cycles_counted == 0) fail("twin compare or gate edge count not run");
    $display("checks: %0d, twin compares: %0d", checks, twin_checks);
    $display("gate edges in %0d cycles: staging %0d, command %0d (open twin by %0s)",
             cycles_counted, staging_edges, command_edges,
             open_by_test_en ? "i_test_en" : "i_cg_enable clear");
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(2 * CLK_HALF * 2_000_000);
    fail("watchdog");
  end

endmodule
