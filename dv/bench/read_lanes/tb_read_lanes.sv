// Unit testbench of the read lanes and the MAC check with a key store stand-in and the C model.
module tb_read_lanes;

  import ime_pkg::*;
  import ime_dpi_pkg::*;

  // Line GHASH of the C model against OpenSSL
  import "DPI-C" function int tb_ghash_check(
    input int seed,
    input int trials
  );

  localparam int TEST_KIDS = 16;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int FRONT_CYCLES = 2;  // R beat to key and tweaks
  localparam int TAP_EXIT = FRONT_CYCLES + 2 * NR_XTS128;
  localparam int END_EXIT = FRONT_CYCLES + 2 * NR_XTS256;
  localparam int AES_REGS = NR_XTS128 - 1;
  localparam int CORE_STAGES = 3 + AES_REGS + 1;  // MAC core: GHASH, AES rounds 1 to 9, output

  typedef enum int {
    TAG_FREE,
    TAG_ADMITTED,
    TAG_TWEAKED,
    TAG_IN_PIPE,
    TAG_FORWARDED,
    TAG_DONE
  } tag_state_e;

  typedef enum int {
    TAMPER_NONE,
    TAMPER_DATA,
    TAMPER_MAC
  } tamper_e;

  typedef enum int {
    OUT_PASS,
    OUT_DS,
    OUT_UE,
    OUT_MAC
  } outcome_e;

  typedef struct {
    tag_state_e       state;
    int               kid;
    logic             port;
    logic             epoch;
    line_idx_t        line;
    line_data_t       plain;
    line_data_t       cipher;
    block_t           t0;
    logic             r_err;
    logic             ue;
    logic             integrity;
    logic             rmac_ue;
    tamper_e          tamper;
    logic [MAC_W-1:0] mac;
    logic             job;         // re-key fetch, no MAC failure count
    bit               fwd;         // line from the write lanes, plain is the forwarded data
    int               stamp;       // cycle of the last state change
    int               exit_cycle;
  } tag_rec_t;

  typedef struct {
    logic valid;
    logic fetch;
    rd_tag_t tag;
    logic ue;
    logic rmac;
    logic rmac_ue;
  } lookup_t;

  // DUT SIGNALS
  logic                       clk;
  logic                       rst_n;
  logic                       adm_valid;
  rd_tag_t                    adm_tag;
  logic                       adm_port;
  kid_t                       adm_kid;
  logic                       adm_epoch;
  cipher_e                    adm_cipher;
  line_idx_t                  adm_line;
  logic                       rt_valid;
  rd_tag_t                    rt_tag;
  block_t                     rt_t0;
  logic                       r_valid;
  rd_tag_t                    r_tag;
  line_data_t                 r_data;
  logic                       r_err;
  logic                       rk1d_req;
  kid_t                       rk1d_kid;
  logic                       rk1d_epoch;
  logic                       rk1d_valid;
  key_t                       rk1d_key;
  logic                       rk1d_ue;
  logic                       rmac_req;
  kid_t                       rmac_kid;
  logic                       rmac_epoch;
  logic                       rmac_valid;
  mac_key_t                   rmac_key;
  logic                       rmac_ue;
  logic       [    MAC_W-1:0] r_user;
  logic                       adm_integrity;
  logic                       fadm_integrity;
  line_idx_t                  fetch_line;
  logic                       beat_valid;
  logic                       beat_fetch;
  rd_tag_t                    beat_tag;
  logic                       beat_err;
  logic                       beat_integrity;
  kid_t                       beat_kid;
  line_idx_t                  beat_line;
  line_data_t                 beat_data;
  logic       [    MAC_W-1:0] beat_user;
  logic                       query_valid;
  logic                       query_fetch;
  rd_tag_t                    query_tag;
  err_cause_e                 exit_cause;
  logic       [NUM_PORTS-1:0] mac_fail;
  logic                       done_valid;
  rd_tag_t                    done_tag;
  logic                       done_err;
  line_data_t                 done_data;
  logic       [NUM_PORTS-1:0] rdb_req;
  rd_tag_t    [NUM_PORTS-1:0] rdb_tag;
  logic       [NUM_PORTS-1:0] rdb_gnt;
  line_data_t                 rdb_data;
  logic                       err_valid;
  err_entry_t                 err;
  logic                       rk1d_close;
  logic                       fadm_valid;
  rmw_tag_t                   fadm_tag;
  logic                       fadm_job;
  kid_t                       fadm_kid;
  logic                       fadm_epoch;
  cipher_e                    fadm_cipher;
  logic                       r_fetch;
  logic                       t0_req;
  rmw_tag_t                   t0_tag;
  block_t                     fetch_t0;
  logic                       fetch_valid;
  rmw_tag_t                   fetch_tag;
  logic                       fetch_err;
  err_cause_e                 fetch_cause;
  line_data_t                 fetch_data;
  logic                       fwd_valid;
  rd_tag_t                    fwd_tag;
  line_data_t                 fwd_data;

  logic                       cg_enable;
  logic                       open_cg_enable;
  logic                       open_test_en;
  logic                       rk1d_req_open;
  kid_t                       rk1d_kid_open;
  logic                       rk1d_epoch_open;
  logic                       rk1d_close_open;
  logic                       rmac_req_open;
  kid_t                       rmac_kid_open;
  logic                       rmac_epoch_open;
  logic                       t0_req_open;
  rmw_tag_t                   t0_tag_open;
  logic                       beat_valid_open;
  logic                       beat_fetch_open;
  rd_tag_t                    beat_tag_open;
  logic                       beat_err_open;
  logic                       beat_integrity_open;
  kid_t                       beat_kid_open;
  line_idx_t                  beat_line_open;
  line_data_t                 beat_data_open;
  logic       [    MAC_W-1:0] beat_user_open;
  logic                       query_valid_open;
  logic                       query_fetch_open;
  rd_tag_t                    query_tag_open;
  logic                       fetch_valid_open;
  rmw_tag_t                   fetch_tag_open;
  logic                       fetch_err_open;
  err_cause_e                 fetch_cause_open;
  line_data_t                 fetch_data_open;
  logic                       done_valid_open;
  rd_tag_t                    done_tag_open;
  logic                       done_err_open;
  line_data_t                 done_data_open;
  logic       [NUM_PORTS-1:0] rdb_gnt_open;
  line_data_t                 rdb_data_open;
  logic                       err_valid_open;
  err_entry_t                 err_open;
  logic       [NUM_PORTS-1:0] mac_fail_open;
  err_cause_e                 exit_cause_open;

  ime_read_lanes u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_cg_enable(cg_enable),
      .i_test_en(1'b0),
      .i_adm_valid(adm_valid),
      .i_adm_tag(adm_tag),
      .i_adm_port(adm_port),
      .i_adm_kid(adm_kid),
      .i_adm_epoch(adm_epoch),
      .i_adm_cipher(adm_cipher),
      .i_adm_integrity(adm_integrity),
      .i_adm_line(adm_line),
      .i_rt_valid(rt_valid),
      .i_rt_tag(rt_tag),
      .i_rt_t0(rt_t0),
      .i_fwd_valid(fwd_valid),
      .i_fwd_tag(fwd_tag),
      .i_fwd_data(fwd_data),
      .i_rmw_adm_valid(fadm_valid),
      .i_rmw_adm_tag(fadm_tag),
      .i_rmw_adm_job(fadm_job),
      .i_rmw_adm_kid(fadm_kid),
      .i_rmw_adm_epoch(fadm_epoch),
      .i_rmw_adm_cipher(fadm_cipher),
      .i_rmw_adm_integrity(fadm_integrity),
      .i_r_valid(r_valid),
      .i_r_fetch(r_fetch),
      .i_r_tag(r_tag),
      .i_r_data(r_data),
      .i_r_mac(r_user),
      .i_r_err(r_err),
      .o_rk1d_req(rk1d_req),
      .o_rk1d_kid(rk1d_kid),
      .o_rk1d_epoch(rk1d_epoch),
      .o_rk1d_close(rk1d_close),
      .i_rk1d_valid(rk1d_valid),
      .i_rk1d_key(rk1d_key),
      .i_rk1d_ue(rk1d_ue),
      .o_rmac_req(rmac_req),
      .o_rmac_kid(rmac_kid),
      .o_rmac_epoch(rmac_epoch),
      .i_rmac_valid(rmac_valid),
      .i_rmac_ue(rmac_ue),
      .o_t0_req(t0_req),
      .o_t0_tag(t0_tag),
      .i_fetch_t0(fetch_t0),
      .i_fetch_line(fetch_line),
      .o_beat_valid(beat_valid),
      .o_beat_fetch(beat_fetch),
      .o_beat_tag(beat_tag),
      .o_beat_err(beat_err),
      .o_beat_integrity(beat_integrity),
      .o_beat_kid(beat_kid),
      .o_beat_line(beat_line),
      .o_beat_data(beat_data),
      .o_beat_mac(beat_user),
      .o_query_valid(query_valid),
      .o_query_fetch(query_fetch),
      .o_query_tag(query_tag),
      .i_cause(exit_cause),
      .o_fetch_valid(fetch_valid),
      .o_fetch_tag(fetch_tag),
      .o_fetch_err(fetch_err),
      .o_fetch_cause(fetch_cause),
      .o_fetch_data(fetch_data),
      .o_done_valid(done_valid),
      .o_done_tag(done_tag),
      .o_done_err(done_err),
      .o_done_data(done_data),
      .i_rdb_req(rdb_req),
      .i_rdb_tag(rdb_tag),
      .o_rdb_gnt(rdb_gnt),
      .o_rdb_data(rdb_data),
      .o_err_valid(err_valid),
      .o_err(err),
      .o_mac_fail(mac_fail)
  );

  ime_mac_check u_check (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_cg_enable(cg_enable),
      .i_test_en(1'b0),
      .i_beat_valid(beat_valid),
      .i_beat_fetch(beat_fetch),
      .i_beat_tag(beat_tag),
      .i_beat_err(beat_err),
      .i_beat_integrity(beat_integrity),
      .i_beat_kid(beat_kid),
      .i_beat_line(beat_line),
      .i_beat_data(beat_data),
      .i_beat_mac(beat_user),
      .i_rk1d_valid(rk1d_valid),
      .i_rk1d_ue(rk1d_ue),
      .i_rmac_valid(rmac_valid),
      .i_rmac_key(rmac_key),
      .i_rmac_ue(rmac_ue),
      .i_query_valid(query_valid),
      .i_query_fetch(query_fetch),
      .i_query_tag(query_tag),
      .o_cause(exit_cause)
  );

  // TWIN WITH EVERY GATE OPEN
  ime_read_lanes u_dut_open (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_cg_enable(open_cg_enable),
      .i_test_en(open_test_en),
      .i_adm_valid(adm_valid),
      .i_adm_tag(adm_tag),
      .i_adm_port(adm_port),
      .i_adm_kid(adm_kid),
      .i_adm_epoch(adm_epoch),
      .i_adm_cipher(adm_cipher),
      .i_adm_integrity(adm_integrity),
      .i_adm_line(adm_line),
      .i_rt_valid(rt_valid),
      .i_rt_tag(rt_tag),
      .i_rt_t0(rt_t0),
      .i_fwd_valid(fwd_valid),
      .i_fwd_tag(fwd_tag),
      .i_fwd_data(fwd_data),
      .i_rmw_adm_valid(fadm_valid),
      .i_rmw_adm_tag(fadm_tag),
      .i_rmw_adm_job(fadm_job),
      .i_rmw_adm_kid(fadm_kid),
      .i_rmw_adm_epoch(fadm_epoch),
      .i_rmw_adm_cipher(fadm_cipher),
      .i_rmw_adm_integrity(fadm_integrity),
      .i_r_valid(r_valid),
      .i_r_fetch(r_fetch),
      .i_r_tag(r_tag),
      .i_r_data(r_data),
      .i_r_mac(r_user),
      .i_r_err(r_err),
      .o_rk1d_req(rk1d_req_open),
      .o_rk1d_kid(rk1d_kid_open),
      .o_rk1d_epoch(rk1d_epoch_open),
      .o_rk1d_close(rk1d_close_open),
      .i_rk1d_valid(rk1d_valid),
      .i_rk1d_key(rk1d_key),
      .i_rk1d_ue(rk1d_ue),
      .o_rmac_req(rmac_req_open),
      .o_rmac_kid(rmac_kid_open),
      .o_rmac_epoch(rmac_epoch_open),
      .i_rmac_valid(rmac_valid),
      .i_rmac_ue(rmac_ue),
      .o_t0_req(t0_req_open),
      .o_t0_tag(t0_tag_open),
      .i_fetch_t0(fetch_t0),
      .i_fetch_line(fetch_line),
      .o_beat_valid(beat_valid_open),
      .o_beat_fetch(beat_fetch_open),
      .o_beat_tag(beat_tag_open),
      .o_beat_err(beat_err_open),
      .o_beat_integrity(beat_integrity_open),
      .o_beat_kid(beat_kid_open),
      .o_beat_line(beat_line_open),
      .o_beat_data(beat_data_open),
      .o_beat_mac(beat_user_open),
      .o_query_valid(query_valid_open),
      .o_query_fetch(query_fetch_open),
      .o_query_tag(query_tag_open),
      .i_cause(exit_cause_open),
      .o_fetch_valid(fetch_valid_open),
      .o_fetch_tag(fetch_tag_open),
      .o_fetch_err(fetch_err_open),
      .o_fetch_cause(fetch_cause_open),
      .o_fetch_data(fetch_data_open),
      .o_done_valid(done_valid_open),
      .o_done_tag(done_tag_open),
      .o_done_err(done_err_open),
      .o_done_data(done_data_open),
      .i_rdb_req(rdb_req),
      .i_rdb_tag(rdb_tag),
      .o_rdb_gnt(rdb_gnt_open),
      .o_rdb_data(rdb_data_open),
      .o_err_valid(err_valid_open),
      .o_err(err_open),
      .o_mac_fail(mac_fail_open)
  );

  ime_mac_check u_check_open (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_cg_enable(open_cg_enable),
      .i_test_en(open_test_en),
      .i_beat_valid(beat_valid_open),
      .i_beat_fetch(beat_fetch_open),
      .i_beat_tag(beat_tag_open),
      .i_beat_err(beat_err_open),
      .i_beat_integrity(beat_integrity_open),
      .i_beat_kid(beat_kid_open),
      .i_beat_line(beat_line_open),
      .i_beat_data(beat_data_open),
      .i_beat_mac(beat_user_open),
      .i_rk1d_valid(rk1d_valid),
      .i_rk1d_ue(rk1d_ue),
      .i_rmac_valid(rmac_valid),
      .i_rmac_key(rmac_key),
      .i_rmac_ue(rmac_ue),
      .i_query_valid(query_valid_open),
      .i_query_fetch(query_fetch_open),
      .i_query_tag(query_tag_open),
      .o_cause(exit_cause_open)
  );

  // TEST STATE
  string       test_name;
  int          seed;
  int          cycle;
  int          checks;
  int          lines_wanted;
  int          lines_started;
  int          lines_freed;
  int          adm_percent;
  int          rt_percent;
  int          r_percent;
  int          rdb_percent;
  int          r_err_percent;
  int          ue_percent;
  int          mode_weight     [        3];
  bit          idle_mode;
  int          reset_at;
  int          dropped;

  key_t        kid_k1          [TEST_KIDS];
  key_t        kid_k2          [TEST_KIDS];
  key_t        kid_start       [TEST_KIDS];
  cipher_e     kid_cipher      [TEST_KIDS];
  logic        kid_integrity   [TEST_KIDS];
  block_t      kid_h           [TEST_KIDS];
  block_t      kid_km          [TEST_KIDS];
  int          integrity_percent;
  int          tamper_percent;
  int          rmac_ue_percent;
  bit          alias_mode;
  int          kid_of_mode     [        3] [$];

  tag_rec_t    tags            [  RD_TAGS];
  tag_rec_t    fetches         [ RMW_TAGS];  // RMW fetches, T0 held by the engine stand-in
  int          fetch_percent;
  int          fetch_count;
  int          fetch_fail_count;
  bit          long_exit       [int];
  lookup_t     lookup_now;
  lookup_t     lookup_prev;
  err_entry_t  err_expect      [      int];  // by cycle
  int          mac_fail_expect [      int];  // port by cycle
  rd_tag_t     rdb_queue       [NUM_PORTS] [$];
  logic        rdb_last;
  logic        rdb_check_valid;
  rd_tag_t     rdb_check_tag;

  int          latency_min     [        3];
  int          latency_max     [        3];
  int          mode_count      [        3];
  int          early_count;
  int          ride_count;
  int          err_count;
  int          run_length;
  int          longest_run;
  int          rdb_ties;
  int          outcome_count   [        4];
  int          fetch_outcome   [        4];
  int          integrity_lines;
  int          precedence_ds;    // controller error with a bad MAC
  int          precedence_ue;    // key error with a bad MAC
  int          precedence_rmac;  // R-MAC word error alone
  int          job_mac_fetches;  // re-key fetches that failed their MAC
  int          job_percent;  // fetches of re-key lines, drawn only when above zero
  int          alias_read_first;
  int          alias_fetch_first;
  int          fwd_percent;  // forwarded lines, drawn only when above zero
  int          fwd_count;
  int          fwd_reuse;  // forwarded line on a tag whose last line came from the RDB, or back
  int          switch_count;  // grants in back-to-back cycles, one from each buffer
  int          fdb_last_grant;  // cycle and buffer of the last grant
  bit          fdb_last_fwd;
  bit          tag_last_fwd [RD_TAGS];

  // OUTCOMES AT REUSED STORE POSITIONS
  outcome_e    last_outcome    [      int];  // read tag, or RD_TAGS + RMW tag
  int          outcome_table   [        2] [2] [4];  // integrity, fetch, outcome
  int          plain_after_mac [        2];  // by fetch
  int          plain_changed   [        2] [4];  // plain line, outcome other than the last one

  // GATES AND TWIN
  int          capture_gate;
  int          secded_gate;
  int          stage_gate      [1:2*NR_XTS256];
  int          side_gate       [CORE_STAGES];
  int          data_gate       [CORE_STAGES];
  int          toggle_every;  // A's gating enable flips about this often, 0 for never
  int          toggle_count;
  bit          open_by_test;  // the twin is held open by its test enable
  bit          twin_armed;
  bit          gates_attached;
  bit          query_last;
  bit          granted_last;
  bit          prev_rst_n;
  bit          prev_cg_enable;

  // CHECKING
  task automatic fail(input string reason);
    $display("TEST FAILED: cycle %0d: %s", cycle, reason);
    $fatal(1, reason);
  endtask

  task automatic expect_eq(input logic [511:0] got, input logic [511:0] want, input string what);
    checks++;
    if (got !== want) fail($sformatf("%s: got %h, want %h", what, got, want));
  endtask

  function automatic int nk_of(input cipher_e cipher);
    return cipher == CIPH_XTS256 ? 8 : 4;
  endfunction

  // KEYS FROM THE C MODEL
  function automatic key_t random_key(input cipher_e cipher);
    key_t k;
    for (int w = 0; w < 8; w++) k[32*w+:32] = $urandom();
    if (cipher != CIPH_XTS256) k[255:128] = '0;
    return k;
  endfunction

  task automatic make_keys();
    for (int m = 0; m < 3; m++) kid_of_mode[m].delete();
    for (int kid = 0; kid < TEST_KIDS; kid++) begin
      logic [127:0] last;
      logic [127:0] before_last;
      if (kid == 0) kid_cipher[kid] = CIPH_BYPASS;
      else kid_cipher[kid] = kid % 2 == 1 ? CIPH_XTS128 : CIPH_XTS256;
      if (kid_cipher[kid] == CIPH_BYPASS) begin
        kid_k1[kid] = '0;
        kid_k2[kid] = '0;
        kid_start[kid] = '0;
      end else begin
        kid_k1[kid] = random_key(kid_cipher[kid]);
        do kid_k2[kid] = random_key(kid_cipher[kid]); while (kid_k2[kid] == kid_k1[kid]);
        if (kid_cipher[kid] == CIPH_XTS256) begin
          dpi_aes_round_key(kid_k1[kid], 8, NR_XTS256, last);
          dpi_aes_round_key(kid_k1[kid], 8, NR_XTS256 - 1, before_last);
          kid_start[kid] = {last, before_last};
        end else begin
          dpi_aes_round_key(kid_k1[kid], 4, NR_XTS128, last);
          kid_start[kid] = {128'h0, last};
        end
      end
      kid_integrity[kid] = kid != 0 && percent(integrity_percent);
      dpi_aes_encrypt(kid_k2[kid], nk_of(kid_cipher[kid]), MAC_DERIVE_H, kid_h[kid]);
      dpi_aes_encrypt(kid_k1[kid], nk_of(kid_cipher[kid]), MAC_DERIVE_M, kid_km[kid]);
      kid_of_mode[int'(kid_cipher[kid])].push_back(kid);
    end
  endtask

  function automatic int pick_mode();
    int total;
    int roll;
    total = mode_weight[0] + mode_weight[1] + mode_weight[2];
    roll  = $urandom_range(0, total - 1);
    for (int m = 0; m < 3; m++) begin
      if (roll < mode_weight[m]) return m;
      roll -= mode_weight[m];
    end
    return 0;
  endfunction

  function automatic line_data_t random_line();
    line_data_t value;
    for (int w = 0; w < LINE_W / 32; w++) value[32*w+:32] = $urandom();
    return value;
  endfunction

  function automatic block_t random_block();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic bit percent(input int p);
    return $urandom_range(0, 99) < p;
  endfunction

  function automatic int pick_fetch(input tag_state_e state, input int before_cycle);
    int candidates[$];
    for (int t = 0; t < RMW_TAGS; t++) begin
      if (fetches[t].state == state && fetches[t].stamp < before_cycle) candidates.push_back(t);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(0, candidates.size()-1)];
  endfunction

  function automatic tag_rec_t new_line(input int kid, input int stamp);
    tag_rec_t rec;
    rec.state = TAG_ADMITTED;
    rec.kid = kid;
    rec.port = 1'($urandom_range(0, 1));
    rec.epoch = 1'($urandom_range(0, 1));
    rec.line = {$urandom(), $urandom()};
    rec.plain = random_line();
    rec.r_err = percent(r_err_percent);
    rec.ue = percent(ue_percent);
    rec.integrity = kid_integrity[kid];
    rec.rmac_ue = rec.integrity && percent(rmac_ue_percent);
    rec.tamper = TAMPER_NONE;
    if (rec.integrity && percent(tamper_percent)) rec.tamper = percent(50) ? TAMPER_DATA : TAMPER_MAC;
    rec.job = 1'b0;
    rec.fwd = 1'b0;
    rec.stamp = stamp;
    if (kid_cipher[kid] == CIPH_BYPASS) begin
      rec.cipher = rec.plain;
      rec.t0 = {$urandom(), $urandom(), $urandom(), $urandom()};
    end else begin
      logic [511:0] tweaks;
      dpi_xts_encrypt_line(kid_k1[kid], kid_k2[kid], nk_of(kid_cipher[kid]), 64'(rec.line),
                           rec.plain, rec.cipher);
      dpi_xts_tweaks(kid_k2[kid], nk_of(kid_cipher[kid]), 64'(rec.line), tweaks);
      rec.t0 = tweaks[127:0];
    end
    rec.mac = MAC_W'(dpi_mac_line(kid_h[kid], kid_km[kid], 64'(rec.line), kid, rec.cipher));
    return rec;
  endfunction

  // Expected result in the order of precedence of the interface
  function automatic outcome_e outcome_of(input tag_rec_t rec);
    if (rec.r_err) return OUT_DS;
    if (rec.ue || rec.rmac_ue) return OUT_UE;
    if (rec.integrity && rec.tamper != TAMPER_NONE) return OUT_MAC;
    return OUT_PASS;
  endfunction

  function automatic err_cause_e cause_of(input tag_rec_t rec, input bit fetch);
    case (outcome_of(rec))
      OUT_DS:  return fetch ? ERR_RMW_FETCH : ERR_DS_RD;
      OUT_UE:  return ERR_KEY_UE;
      OUT_MAC: return ERR_MAC;
      default: return ERR_NONE;
    endcase
  endfunction

  // Beat as the controller returns it, tampered where the record says so
  function automatic line_data_t beat_data_of(input tag_rec_t rec);
    line_data_t value;
    value = rec.r_err ? random_line() : rec.cipher;
    if (rec.tamper == TAMPER_DATA) value[$urandom_range(0, LINE_W-1)] ^= 1'b1;
    return value;
  endfunction

  function automatic logic [MAC_W-1:0] beat_user_of(input tag_rec_t rec);
    logic [MAC_W-1:0] value;
    if (!rec.integrity || rec.r_err) return $urandom();
    value = rec.mac;
    if (rec.tamper == TAMPER_MAC) value[$urandom_range(0, MAC_W-1)] ^= 1'b1;
    return value;
  endfunction

  // Statistics and expectations of one line entering the lanes
  task automatic count_entry(input tag_rec_t rec, input bit fetch);
    outcome_e result;
    result = outcome_of(rec);
    if (rec.integrity) integrity_lines++;
    if (rec.r_err && rec.integrity && rec.tamper != TAMPER_NONE) precedence_ds++;
    if (!rec.r_err && rec.ue && rec.tamper != TAMPER_NONE) precedence_ue++;
    if (!rec.r_err && !rec.ue && rec.rmac_ue) precedence_rmac++;
    if (fetch) begin
      fetch_outcome[int'(result)]++;
      if (rec.job && result == OUT_MAC) job_mac_fetches++;
    end else begin
      outcome_count[int'(result)]++;
      if (result != OUT_PASS) begin
        err_entry_t entry;
        entry.addr = {rec.line, 6'b0};
        entry.kid = kid_t'(rec.kid);
        entry.port = rec.port;
        entry.write = 1'b0;
        entry.rekey = 1'b0;
        entry.cause = cause_of(rec, 1'b0);
        err_expect[rec.exit_cycle+1] = entry;
      end
    end
    if (result == OUT_MAC && !rec.job) mac_fail_expect[rec.exit_cycle+1] = fetch ? PORT_IO : int'(rec.port);
  endtask

  function automatic int pick_tag(input tag_state_e state, input int before_cycle);
    int candidates[$];
    for (int t = 0; t < (alias_mode ? RMW_TAGS : RD_TAGS); t++) begin
      if (tags[t].state == state && tags[t].stamp < before_cycle) candidates.push_back(t);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(0, candidates.size()-1)];
  endfunction

  // GATE MODEL
  task automatic add_gate_model();
    string ghash_stage[3];
    capture_gate = gate_edge_pkg::add_model("u_dut.u_gate_capture");
    secded_gate  = gate_edge_pkg::add_model("u_dut.u_gate_secded");
    for (int s = 1; s <= 2 * NR_XTS256; s++) begin
      stage_gate[s] = gate_edge_pkg::add_model($sformatf("u_dut.u_pipe.g_stage[%0d].u_gate", s));
    end
    ghash_stage = '{"inner", "outer", "folded"};
    for (int k = 0; k < 3; k++) begin
      side_gate[k] = gate_edge_pkg::add_model($sformatf("u_check.u_core.u_gate_%s_side", ghash_stage[k]));
      data_gate[k] = gate_edge_pkg::add_model($sformatf("u_check.u_core.u_gate_%s_data", ghash_stage[k]));
    end
    // The AES pipe's gates are counted where that pipe has them
    for (int k = 1; k <= AES_REGS; k++) begin
      side_gate[2+k] = gate_edge_pkg::add_model($sformatf("u_check.u_core.g_chain[%0d].u_gate_side", k));
      data_gate[2+k] = gate_edge_pkg::add_model(
          $sformatf("u_check.u_core.u_aes.g_stage[%0d].u_gate", k), 1'b1);
    end
    side_gate[CORE_STAGES-1] = gate_edge_pkg::add_model("u_check.u_core.u_gate_output_side");
    data_gate[CORE_STAGES-1] = gate_edge_pkg::add_model("u_check.u_core.u_gate_output_data");
  endtask

  // Gates opened by a line whose R beat is in cycle c: the capture, the SECDED stage, inverse
  // stages 1 to 20 or all 28 when it rides past the tap, and in the MAC check every side gate and,
  // with integrity, every data gate
  task automatic schedule_gates(input int c, input bit rides, input bit integrity);
    gate_edge_pkg::schedule(c, capture_gate);
    gate_edge_pkg::schedule(c + 1, secded_gate);
    for (int s = 1; s <= 2 * (rides ? NR_XTS256 : NR_XTS128); s++) begin
      gate_edge_pkg::schedule(c + 1 + s, stage_gate[s]);
    end
    for (int k = 0; k < CORE_STAGES; k++) begin
      gate_edge_pkg::schedule(c + 2 + k, side_gate[k]);
      if (integrity) gate_edge_pkg::schedule(c + 2 + k, data_gate[k]);
    end
  endtask

  // Outcome statistics of a line, against the last line at its store position
  task automatic note_outcome(input tag_rec_t rec, input bit fetch, input int tag);
    outcome_e result;
    int       position;
    result   = outcome_of(rec);
    position = fetch ? RD_TAGS + tag : tag;
    outcome_table[rec.integrity][fetch][int'(result)]++;
    if (!rec.integrity && last_outcome.exists(position)) begin
      if (last_outcome[position] == OUT_MAC) plain_after_mac[fetch]++;
      if (last_outcome[position] != result) plain_changed[fetch][int'(result)]++;
    end
    last_outcome[position] = result;
  endtask

  // DRIVERS
  task automatic idle_inputs();
    adm_valid  <= 1'b0;
    adm_tag    <= '0;
    adm_port   <= 1'b0;
    adm_kid    <= '0;
    adm_epoch  <= 1'b0;
    adm_cipher <= CIPH_BYPASS;
    adm_line   <= '0;
    rt_valid   <= 1'b0;
    rt_tag     <= '0;
    rt_t0      <= '0;
    fwd_valid  <= 1'b0;
    fwd_tag    <= '0;
    fwd_data   <= '0;
    r_valid    <= 1'b0;
    r_tag      <= '0;
    r_data     <= '0;
    r_err      <= 1'b0;
    rk1d_valid <= 1'b0;
    rk1d_key   <= '0;
    rk1d_ue    <= 1'b0;
    rdb_req    <= '0;
    rdb_tag    <= '0;
    fadm_valid <= 1'b0;
    fadm_tag   <= '0;
    fadm_job   <= 1'b0;
    fadm_kid   <= '0;
    fadm_epoch <= 1'b0;
    fadm_cipher <= CIPH_BYPASS;
    r_fetch    <= 1'b0;
    fetch_t0   <= '0;
    fetch_line <= '0;
    r_user     <= '0;
    rmac_valid <= 1'b0;
    rmac_key   <= '0;
    rmac_ue    <= 1'b0;
    adm_integrity <= 1'b0;
    fadm_integrity <= 1'b0;
  endtask

  // RMW admission, a fetch is ready for its R beat at once because T0 sits in the engine
  task automatic drive_fetch_admission(input int next_cycle);
    int f;
    int mode;
    int kid;
    fadm_valid <= 1'b0;
    if (lines_started >= lines_wanted || idle_mode || !percent(fetch_percent)) return;
    f = pick_fetch(TAG_FREE, next_cycle);
    if (f < 0) return;
    mode = pick_mode();
    kid = kid_of_mode[mode][$urandom_range(0, kid_of_mode[mode].size()-1)];
    fetches[f] = new_line(kid, next_cycle);
    fetches[f].state = TAG_TWEAKED;
    if (job_percent > 0) fetches[f].job = percent(job_percent);
    lines_started++;
    fadm_valid  <= 1'b1;
    fadm_tag    <= rmw_tag_t'(f);
    fadm_job    <= fetches[f].job;
    fadm_kid    <= kid_t'(kid);
    fadm_epoch  <= fetches[f].epoch;
    fadm_cipher <= kid_cipher[kid];
    fadm_integrity <= kid_integrity[kid];
  endtask

  // Admission of a fresh line, ciphertext from the C model
  task automatic drive_admission(input int next_cycle);
    int t;
    int mode;
    int kid;
    adm_valid <= 1'b0;
    if (lines_started >= lines_wanted || !percent(adm_percent)) return;
    if (idle_mode && lines_started != lines_freed) return;
    t = pick_tag(TAG_FREE, next_cycle);
    if (t < 0) return;
    mode = pick_mode();
    kid = kid_of_mode[mode][$urandom_range(0, kid_of_mode[mode].size()-1)];
    tags[t] = new_line(kid, next_cycle);
    lines_started++;
    adm_valid  <= 1'b1;
    adm_tag    <= rd_tag_t'(t);
    adm_port   <= tags[t].port;
    adm_kid    <= kid_t'(kid);
    adm_epoch  <= tags[t].epoch;
    adm_cipher <= kid_cipher[kid];
    adm_integrity <= kid_integrity[kid];
    adm_line   <= tags[t].line;
  endtask

  // Forwarded line of an admitted read, before or after its tweak, in place of its R beat
  task automatic drive_forward(input int next_cycle);
    int t;
    fwd_valid <= 1'b0;
    if (fwd_percent == 0) return;
    fwd_data <= random_line();
    if (!percent(fwd_percent)) return;
    t = pick_tag(percent(50) ? TAG_ADMITTED : TAG_TWEAKED, next_cycle);
    if (t < 0) return;
    tags[t].state = TAG_FORWARDED;
    tags[t].stamp = next_cycle;
    tags[t].fwd = 1'b1;
    tags[t].r_err = 1'b0;
    tags[t].ue = 1'b0;
    tags[t].rmac_ue = 1'b0;
    tags[t].tamper = TAMPER_NONE;
    tags[t].plain = random_line();
    fwd_valid <= 1'b1;
    fwd_tag   <= rd_tag_t'(t);
    fwd_data  <= tags[t].plain;
  endtask

  task automatic drive_tweak(input int next_cycle);
    int t;
    rt_valid <= 1'b0;
    if (!percent(rt_percent)) return;
    t = pick_tag(TAG_ADMITTED, next_cycle);
    if (t < 0) return;
    tags[t].state = TAG_TWEAKED;
    tags[t].stamp = next_cycle;
    rt_valid <= 1'b1;
    rt_tag   <= rd_tag_t'(t);
    rt_t0    <= tags[t].t0;
  endtask

  // R beat, with the expected exit cycle from the tap rule: an XTS-128 or bypass line
  // leaves at the tap unless a line leaves the last stage in that cycle.
  task automatic drive_r(input int next_cycle);
    int t;
    cipher_e cipher;
    r_valid <= 1'b0;
    if (!percent(r_percent)) begin
      run_length = 0;
      return;
    end
    r_fetch <= 1'b0;
    if (percent(50)) begin
      int f;
      f = pick_fetch(TAG_TWEAKED, next_cycle);
      if (f >= 0) begin
        drive_fetch_r(f, next_cycle);
        return;
      end
    end
    t = pick_tag(TAG_TWEAKED, next_cycle);
    if (t < 0) begin
      run_length = 0;
      return;
    end
    run_length++;
    if (run_length > longest_run) longest_run = run_length;
    cipher = kid_cipher[tags[t].kid];
    tags[t].state = TAG_IN_PIPE;
    tags[t].stamp = next_cycle;
    if (cipher != CIPH_XTS256 && !long_exit.exists(next_cycle + TAP_EXIT)) begin
      tags[t].exit_cycle = next_cycle + TAP_EXIT;
    end else begin
      tags[t].exit_cycle = next_cycle + END_EXIT;
      long_exit[next_cycle+END_EXIT] = 1'b1;
    end
    count_entry(tags[t], 1'b0);
    note_outcome(tags[t], 1'b0, t);
    schedule_gates(next_cycle, tags[t].exit_cycle == next_cycle + END_EXIT, tags[t].integrity);
    if (t < RMW_TAGS && fetches[t].state == TAG_IN_PIPE && mac_differs(tags[t], fetches[t])) begin
      alias_fetch_first++;
    end
    r_valid <= 1'b1;
    r_tag   <= rd_tag_t'(t);
    r_data  <= beat_data_of(tags[t]);
    r_user  <= beat_user_of(tags[t]);
    r_err   <= tags[t].r_err;
  endtask

  // A read and a fetch of one tag number in the lanes together, exactly one failing its MAC
  function automatic bit mac_differs(input tag_rec_t read, input tag_rec_t fetch);
    return (outcome_of(read) == OUT_MAC) != (outcome_of(fetch) == OUT_MAC);
  endfunction

  // Fetch R beat, with the same tap rule as a read and no error log entry
  task automatic drive_fetch_r(input int f, input int next_cycle);
    cipher_e cipher;
    run_length++;
    if (run_length > longest_run) longest_run = run_length;
    cipher = kid_cipher[fetches[f].kid];
    fetches[f].state = TAG_IN_PIPE;
    fetches[f].stamp = next_cycle;
    if (cipher != CIPH_XTS256 && !long_exit.exists(next_cycle + TAP_EXIT)) begin
      fetches[f].exit_cycle = next_cycle + TAP_EXIT;
    end else begin
      fetches[f].exit_cycle = next_cycle + END_EXIT;
      long_exit[next_cycle+END_EXIT] = 1'b1;
    end
    count_entry(fetches[f], 1'b1);
    note_outcome(fetches[f], 1'b1, f);
    schedule_gates(next_cycle, fetches[f].exit_cycle == next_cycle + END_EXIT, fetches[f].integrity);
    if (tags[f].state == TAG_IN_PIPE && mac_differs(tags[f], fetches[f])) alias_read_first++;
    r_valid <= 1'b1;
    r_fetch <= 1'b1;
    r_tag   <= rd_tag_t'(f);
    r_data  <= beat_data_of(fetches[f]);
    r_user  <= beat_user_of(fetches[f]);
    r_err   <= fetches[f].r_err;
  endtask

  // Key store stand-in, two cycles from request to key
  task automatic drive_lookup();
    rk1d_valid <= lookup_prev.valid;
    rk1d_ue <= lookup_prev.valid && lookup_prev.ue;
    rk1d_key <= !lookup_prev.valid || lookup_prev.ue ? '0 :
        lookup_prev.fetch ? kid_start[fetches[lookup_prev.tag].kid] : kid_start[tags[lookup_prev.tag].kid];
    rmac_valid <= lookup_prev.rmac;
    rmac_ue <= lookup_prev.rmac && lookup_prev.rmac_ue;
    if (lookup_prev.rmac) begin
      int kid;
      kid = lookup_prev.fetch ? fetches[lookup_prev.tag].kid : tags[lookup_prev.tag].kid;
      rmac_key <= lookup_prev.rmac_ue ? '{km: random_block(), h: random_block()} :
          '{km: kid_km[kid], h: kid_h[kid]};
    end else begin
      rmac_key <= '{km: random_block(), h: random_block()};
    end
    lookup_prev = lookup_now;
  endtask

  // Intake stand-ins, each asks for its done lines and holds the request until granted
  task automatic drive_rdb();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rdb_req[p] && !rdb_gnt[p]) continue;
      if (rdb_queue[p].size() > 0 && percent(rdb_percent)) begin
        rdb_req[p] <= 1'b1;
        rdb_tag[p] <= rdb_queue[p][0];
      end else begin
        rdb_req[p] <= 1'b0;
      end
    end
  endtask

  // MONITORS, each sees the cycle that just ended
  task automatic observe();
    int m;
    lookup_now = '{valid: 1'b0, fetch: 1'b0, tag: '0, ue: 1'b0, rmac: 1'b0, rmac_ue: 1'b0};

    // Lookup
    if (rk1d_req !== r_valid) fail("R-K1D request not in the R cycle");
    if (r_valid && rk1d_close !== !r_fetch) fail("lookup close flag is wrong");
    if (t0_req !== (r_valid && r_fetch)) fail("T0 request not in the fetch R cycle");
    fetch_t0 <= fetches[t0_tag].t0;
    fetch_line <= fetches[t0_tag].line;
    if (r_valid) begin
      tag_rec_t rec;
      rec = r_fetch ? fetches[r_tag] : tags[r_tag];
      if (r_fetch) expect_eq(512'(t0_tag), 512'(r_tag), "T0 request tag");
      expect_eq(512'(rk1d_kid), 512'(rec.kid), "lookup kid");
      expect_eq(512'(rk1d_epoch), 512'(rec.epoch), "lookup epoch");
      expect_eq(512'(rmac_req), 512'(rec.integrity), "R-MAC request");
      expect_eq(512'(u_dut.u_line_ram.i_rd_en), 512'(!r_fetch && rec.integrity), "line RAM read");
      if (rec.integrity) begin
        expect_eq(512'(rmac_kid), 512'(rec.kid), "R-MAC lookup kid");
        expect_eq(512'(rmac_epoch), 512'(rec.epoch), "R-MAC lookup epoch");
      end
      lookup_now.valid = 1'b1;
      lookup_now.fetch = r_fetch;
      lookup_now.tag = r_tag;
      lookup_now.ue = rec.ue;
      lookup_now.rmac = rec.integrity;
      lookup_now.rmac_ue = rec.rmac_ue;
    end else if (rmac_req !== 1'b0) begin
      fail("R-MAC request without an R beat");
    end else if (u_dut.u_line_ram.i_rd_en !== 1'b0) begin
      fail("line RAM read without an R beat");
    end

    // Fetched plaintext, to the engine stand-in only
    if (fetch_valid === 1'b1) begin
      tag_rec_t rec;
      rec = fetches[fetch_tag];
      if (rec.state != TAG_IN_PIPE) fail($sformatf("fetch %0d out but not in the pipe", fetch_tag));
      expect_eq(512'(cycle), 512'(rec.exit_cycle), $sformatf("exit cycle of fetch %0d", fetch_tag));
      expect_eq(512'(fetch_err), 512'(outcome_of(rec) != OUT_PASS), $sformatf(
                "error flag of fetch %0d", fetch_tag));
      expect_eq(512'(fetch_cause), 512'(cause_of(rec, 1'b1)), $sformatf("outcome of fetch %0d",
                                                                         fetch_tag));
      if (outcome_of(rec) != OUT_PASS) fetch_fail_count++;
      expect_eq(fetch_data, (outcome_of(rec) != OUT_PASS) ? '0 : rec.plain, $sformatf(
                "plaintext of fetch %0d", fetch_tag));
      fetch_count++;
      fetches[fetch_tag].state = TAG_FREE;
      fetches[fetch_tag].stamp = cycle;
      lines_freed++;
    end else if (fetch_valid !== 1'b0) begin
      fail("fetch valid unknown");
    end
    foreach (fetches[f]) begin
      if (fetches[f].state == TAG_IN_PIPE && fetches[f].exit_cycle <= cycle) begin
        fail($sformatf("fetch %0d lost in the pipe", f));
      end
    end

    // Plaintext
    if (done_valid === 1'b1) begin
      tag_rec_t rec;
      rec = tags[done_tag];
      if (rec.state != TAG_IN_PIPE) fail($sformatf("done for tag %0d not in the pipe", done_tag));
      expect_eq(512'(cycle), 512'(rec.exit_cycle), $sformatf("exit cycle of tag %0d", done_tag));
      expect_eq(512'(done_err), 512'(outcome_of(rec) != OUT_PASS), $sformatf(
                "error flag of tag %0d", done_tag));
      expect_eq(done_data, (outcome_of(rec) != OUT_PASS) ? '0 : rec.plain, $sformatf(
                "plaintext of tag %0d", done_tag));
      expect_eq(512'(exit_cause), 512'(cause_of(rec, 1'b0)), $sformatf("outcome of tag %0d",
                                                                       done_tag));
      m = int'(kid_cipher[rec.kid]);
      mode_count[m]++;
      if (cycle - rec.stamp < latency_min[m]) latency_min[m] = cycle - rec.stamp;
      if (cycle - rec.stamp > latency_max[m]) latency_max[m] = cycle - rec.stamp;
      if (m != int'(CIPH_XTS256)) begin
        if (cycle - rec.stamp == TAP_EXIT) early_count++;
        else ride_count++;
      end
      if (outcome_of(rec) != OUT_PASS) err_count++;
      tags[done_tag].state = TAG_DONE;
      tags[done_tag].stamp = cycle;
      rdb_queue[rec.port].push_back(done_tag);
    end else if (done_valid !== 1'b0) begin
      fail("done valid unknown");
    end
    foreach (tags[t]) begin
      if (tags[t].state == TAG_IN_PIPE && tags[t].exit_cycle <= cycle) begin
        fail($sformatf("tag %0d lost in the pipe", t));
      end
    end

    // A forwarded line may be asked for from the cycle after its FDB write
    if (fwd_valid === 1'b1) begin
      if (tags[fwd_tag].state != TAG_FORWARDED) fail($sformatf("forward of tag %0d not driven", fwd_tag));
      tags[fwd_tag].state = TAG_DONE;
      tags[fwd_tag].stamp = cycle;
      fwd_count++;
      rdb_queue[tags[fwd_tag].port].push_back(fwd_tag);
    end

    // Error log, the cycle after the failed read leaves
    if (err_valid === 1'b1) begin
      if (!err_expect.exists(cycle)) fail("unexpected error log entry");
      expect_eq(512'(err), 512'(err_expect[cycle]), "error log entry");
      err_expect.delete(cycle);
    end else if (err_valid !== 1'b0) begin
      fail("error log valid unknown");
    end else if (err_expect.exists(cycle)) begin
      fail("missing error log entry");
    end

    // MAC failure pulses, the cycle after the line leaves
    begin
      logic [NUM_PORTS-1:0] want;
      want = '0;
      if (mac_fail_expect.exists(cycle)) begin
        want[mac_fail_expect[cycle]] = 1'b1;
        mac_fail_expect.delete(cycle);
      end
      if (mac_fail !== want) fail($sformatf("MAC failure pulses %b, want %b", mac_fail, want));
    end

    // RDB read-back of the grant one cycle earlier
    if (rdb_check_valid) begin
      tag_rec_t rec;
      rec = tags[rdb_check_tag];
      expect_eq(rdb_data, (outcome_of(rec) != OUT_PASS) ? '0 : rec.plain, $sformatf(
                "%s data of tag %0d", rec.fwd ? "FDB" : "RDB", rdb_check_tag));
      if (rec.fwd != tag_last_fwd[rdb_check_tag]) fwd_reuse++;
      tag_last_fwd[rdb_check_tag] = rec.fwd;
      tags[rdb_check_tag].state = TAG_FREE;
      tags[rdb_check_tag].stamp = cycle;
      lines_freed++;
    end
    rdb_check_valid = 1'b0;

    // RDB grant, round robin with the last granted port losing a tie
    begin
      logic [NUM_PORTS-1:0] want;
      want = rdb_req;
      if (&rdb_req) begin
        want = rdb_last ? 2'b01 : 2'b10;
        rdb_ties++;
      end
      expect_eq(512'(rdb_gnt), 512'(want), "RDB grant");
      if (want == '0) begin
        expect_eq(512'({u_dut.u_rdb.i_rd_en, u_dut.u_fdb.i_rd_en}), 512'(0), "buffer read without a grant");
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (rdb_gnt[p]) begin
          bit fwd;
          if (rdb_tag[p] != rdb_queue[p][0]) fail("RDB request tag");
          if (tags[rdb_tag[p]].state != TAG_DONE) fail("RDB read of a line not done");
          fwd = tags[rdb_tag[p]].fwd;
          expect_eq(512'({u_dut.u_rdb.i_rd_en, u_dut.u_fdb.i_rd_en}), 512'({!fwd, fwd}), $sformatf(
                    "buffer read of tag %0d, forwarded %0b", rdb_tag[p], fwd));
          if (fdb_last_grant == cycle - 1 && fdb_last_fwd != fwd) switch_count++;
          fdb_last_grant = cycle;
          fdb_last_fwd = fwd;
          rdb_check_valid = 1'b1;
          rdb_check_tag = rdb_tag[p];
          rdb_last = 1'(p);
          void'(rdb_queue[p].pop_front());
        end
      end
    end
  endtask

  // Reset in mid-traffic drops every line the lanes hold
  task automatic reset_in_traffic();
    rst_n <= 1'b0;
    idle_inputs();
    foreach (tags[t]) begin
      if (tags[t].state != TAG_FREE) begin
        tags[t].state = TAG_FREE;
        dropped++;
      end
      tags[t].stamp = -1;
    end
    foreach (fetches[f]) begin
      if (fetches[f].state != TAG_FREE) begin
        fetches[f].state = TAG_FREE;
        dropped++;
      end
      fetches[f].stamp = -1;
    end
    long_exit.delete();
    err_expect.delete();
    mac_fail_expect.delete();
    for (int p = 0; p < NUM_PORTS; p++) rdb_queue[p].delete();
    foreach (tag_last_fwd[t]) tag_last_fwd[t] = 1'b0;
    rdb_last = 1'b0;
    rdb_check_valid = 1'b0;
    lookup_now = '{valid: 1'b0, fetch: 1'b0, tag: '0, ue: 1'b0, rmac: 1'b0, rmac_ue: 1'b0};
    lookup_prev = lookup_now;
    run_length = 0;
    for (int i = 0; i < 3; i++) begin
      @(posedge clk);
      cycle++;
      if (i > 0 && (done_valid !== 1'b0 || err_valid !== 1'b0 || fetch_valid !== 1'b0 ||
                    u_dut.forwarded_r !== '0 ||
                    mac_fail !== '0)) begin
        fail("output during reset");
      end
    end
    rst_n <= 1'b1;
  endtask

  // TWIN COMPARE
  task automatic same(input string what, input logic [511:0] gated, input logic [511:0] open);
    if (gated !== open) fail($sformatf("twin differs on %s: gated %h, open %h", what, gated, open));
  endtask

  task automatic compare_twin();
    same("o_rk1d_req", 512'(rk1d_req), 512'(rk1d_req_open));
    same("o_rk1d_close", 512'(rk1d_close), 512'(rk1d_close_open));
    same("o_rmac_req", 512'(rmac_req), 512'(rmac_req_open));
    same("o_t0_req", 512'(t0_req), 512'(t0_req_open));
    same("o_beat_valid", 512'(beat_valid), 512'(beat_valid_open));
    same("o_query_valid", 512'(query_valid), 512'(query_valid_open));
    same("o_fetch_valid", 512'(fetch_valid), 512'(fetch_valid_open));
    same("o_done_valid", 512'(done_valid), 512'(done_valid_open));
    same("o_rdb_gnt", 512'(rdb_gnt), 512'(rdb_gnt_open));
    same("o_err_valid", 512'(err_valid), 512'(err_valid_open));
    same("o_mac_fail", 512'(mac_fail), 512'(mac_fail_open));

    if (rk1d_req) begin
      same("o_rk1d_kid", 512'(rk1d_kid), 512'(rk1d_kid_open));
      same("o_rk1d_epoch", 512'(rk1d_epoch), 512'(rk1d_epoch_open));
    end
    if (rmac_req) begin
      same("o_rmac_kid", 512'(rmac_kid), 512'(rmac_kid_open));
      same("o_rmac_epoch", 512'(rmac_epoch), 512'(rmac_epoch_open));
    end
    if (t0_req) same("o_t0_tag", 512'(t0_tag), 512'(t0_tag_open));
    if (beat_valid) begin
      same("o_beat_fetch", 512'(beat_fetch), 512'(beat_fetch_open));
      same("o_beat_tag", 512'(beat_tag), 512'(beat_tag_open));
      same("o_beat_err", 512'(beat_err), 512'(beat_err_open));
      same("o_beat_integrity", 512'(beat_integrity), 512'(beat_integrity_open));
      same("o_beat_kid", 512'(beat_kid), 512'(beat_kid_open));
      same("o_beat_data", beat_data, beat_data_open);
      same("o_beat_mac", 512'(beat_user), 512'(beat_user_open));
      // A read without integrity does not read the line RAM, which holds its last output
      if (beat_integrity || beat_fetch) same("o_beat_line", 512'(beat_line), 512'(beat_line_open));
    end
    if (query_valid) begin
      same("o_query_fetch", 512'(query_fetch), 512'(query_fetch_open));
      same("o_query_tag", 512'(query_tag), 512'(query_tag_open));
    end
    if (query_last) same("MAC check o_cause", 512'(exit_cause), 512'(exit_cause_open));
    if (fetch_valid) begin
      same("o_fetch_tag", 512'(fetch_tag), 512'(fetch_tag_open));
      same("o_fetch_err", 512'(fetch_err), 512'(fetch_err_open));
      same("o_fetch_cause", 512'(fetch_cause), 512'(fetch_cause_open));
      same("o_fetch_data", fetch_data, fetch_data_open);
    end
    if (done_valid) begin
      same("o_done_tag", 512'(done_tag), 512'(done_tag_open));
      same("o_done_err", 512'(done_err), 512'(done_err_open));
      same("o_done_data", done_data, done_data_open);
    end
    if (granted_last) same("o_rdb_data", rdb_data, rdb_data_open);
    if (err_valid) same("o_err", 512'(err), 512'(err_open));
    query_last   = query_valid;
    granted_last = rdb_gnt != '0;
  endtask

  // GATE EDGES AND TWIN
  // Both run in the second half of the cycle, after every edge of the rising clock has counted. The
  // enable model copies the unit's register of CG_CTRL.ENABLE, cleared in reset.
  always @(negedge clk) begin
    string error;
    bit    cg_enable_r;
    if (!gates_attached) begin
      error = gate_edge_pkg::attach("tb_read_lanes", "u_dut_open.", "u_check_open.");
      if (error != "") fail(error);
      gates_attached = 1'b1;
    end

    if (rst_n) twin_armed = 1'b1;
    if (twin_armed) compare_twin();

    cg_enable_r = prev_rst_n && prev_cg_enable;
    if (!rst_n) gate_edge_pkg::drop_lines();
    error = gate_edge_pkg::step(cycle, !rst_n || !cg_enable_r);
    if (error != "") fail(error);
    prev_rst_n     = rst_n;
    prev_cg_enable = cg_enable;
  end

  // CLOCK
  initial clk = 1'b0;
  always #1 clk = !clk;

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "read_lanes_random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

    lines_wanted = 5000;
    adm_percent = 100;
    rt_percent = 100;
    r_percent = 100;
    rdb_percent = 70;
    r_err_percent = 3;
    ue_percent = 3;
    mode_weight = '{2, 4, 4};
    idle_mode = 1'b0;
    reset_at = -1;
    fetch_percent = 10;
    integrity_percent = 50;
    tamper_percent = 5;
    rmac_ue_percent = 2;
    alias_mode = 1'b0;
    job_percent = 0;
    fwd_percent = 0;
    toggle_every = 0;
    case (test_name)
      "read_lanes_random": ;
      "read_lanes_bursty": begin
        rt_percent  = 80;
        r_percent   = 60;
        rdb_percent = 95;
        mode_weight = '{1, 6, 3};
      end
      "read_lanes_errors": begin
        lines_wanted = 1500;
        r_err_percent = 25;
        ue_percent = 25;
        tamper_percent = 30;
        rmac_ue_percent = 15;
      end
      "read_lanes_mac": begin
        lines_wanted = 3000;
        integrity_percent = 100;
        tamper_percent = 25;
        fetch_percent = 30;
      end
      "read_lanes_rekey": begin
        lines_wanted = 3000;
        integrity_percent = 100;
        tamper_percent = 25;
        fetch_percent = 40;
        job_percent = 50;
      end
      "read_lanes_mac_alias": begin
        lines_wanted = 3000;
        alias_mode = 1'b1;
        integrity_percent = 100;
        tamper_percent = 30;
        rmac_ue_percent = 0;
        r_err_percent = 0;
        ue_percent = 0;
        fetch_percent = 60;
      end
      "read_lanes_forward": begin
        lines_wanted = 6000;
        fwd_percent = 40;
        rdb_percent = 90;
      end
      "read_lanes_forward_reset": begin
        lines_wanted = 3000;
        fwd_percent = 30;
        reset_at = $urandom_range(300, 900);
      end
      "read_lanes_reset": begin
        lines_wanted = 2000;
        reset_at = $urandom_range(300, 900);
      end
      "read_lanes_outcome_reuse": begin
        lines_wanted = 3000;
        alias_mode = 1'b1;
        integrity_percent = 50;
        tamper_percent = 40;
        r_err_percent = 15;
        ue_percent = 15;
        rmac_ue_percent = 10;
        fetch_percent = 50;
      end
      "read_lanes_cg_toggle": begin
        lines_wanted = 3000;
        r_percent = 70;
        fetch_percent = 20;
        toggle_every = 100;
        reset_at = $urandom_range(300, 900);
      end
      "read_lanes_idle": begin
        lines_wanted = 60;
        idle_mode = 1'b1;
        fetch_percent = 0;
        r_err_percent = 0;
        ue_percent = 0;
        tamper_percent = 0;
        rmac_ue_percent = 0;
        rdb_percent = 100;
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    void'($value$plusargs("LINES=%d", lines_wanted));
    void'($value$plusargs("CG_TOGGLE=%d", toggle_every));

    // The twin alternates by seed between a clear gating enable and a high test enable
    open_by_test   = seed % 2 == 1;
    open_cg_enable = open_by_test;
    open_test_en   = open_by_test;
    cg_enable      = 1'b1;
    add_gate_model();

    make_keys();
    foreach (tags[t]) begin
      tags[t].state = TAG_FREE;
      tags[t].stamp = -1;
    end
    foreach (fetches[f]) begin
      fetches[f].state = TAG_FREE;
      fetches[f].stamp = -1;
    end
    fetch_count = 0;
    fetch_fail_count = 0;
    for (int m = 0; m < 3; m++) begin
      latency_min[m] = 1 << 30;
      latency_max[m] = 0;
      mode_count[m]  = 0;
    end
    checks = 0;
    cycle = 0;
    lines_started = 0;
    lines_freed = 0;
    early_count = 0;
    ride_count = 0;
    err_count = 0;
    run_length = 0;
    longest_run = 0;
    rdb_ties = 0;
    dropped = 0;
    rdb_last = 1'b0;
    rdb_check_valid = 1'b0;
    lookup_now = '{valid: 1'b0, fetch: 1'b0, tag: '0, ue: 1'b0, rmac: 1'b0, rmac_ue: 1'b0};
    lookup_prev = lookup_now;
    integrity_lines = 0;
    precedence_ds = 0;
    precedence_ue = 0;
    precedence_rmac = 0;
    alias_read_first = 0;
    alias_fetch_first = 0;
    outcome_count = '{0, 0, 0, 0};
    fetch_outcome = '{0, 0, 0, 0};
    job_mac_fetches = 0;
    fwd_count = 0;
    fwd_reuse = 0;
    switch_count = 0;
    fdb_last_grant = -10;
    fdb_last_fwd = 1'b0;
    foreach (tag_last_fwd[t]) tag_last_fwd[t] = 1'b0;
    begin
      int bad;
      bad = tb_ghash_check(seed, 20);
      if (bad != 0) fail($sformatf("model GHASH disagrees with OpenSSL AES-GCM (%0d)", bad));
    end

    idle_inputs();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Cycle n is the one between edge n and edge n + 1
    forever begin
      @(posedge clk);
      if (rst_n) observe();
      cycle++;
      if (cycle > WATCHDOG_CYCLES) fail("watchdog");
      if (lines_freed + dropped == lines_wanted) break;
      if (cycle == reset_at) reset_in_traffic();
      if (toggle_every > 0 && $urandom_range(toggle_every - 1, 0) == 0) begin
        cg_enable <= !cg_enable;
        toggle_count++;
      end
      drive_admission(cycle);
      drive_fetch_admission(cycle);
      drive_tweak(cycle);
      drive_forward(cycle);
      drive_r(cycle);
      drive_lookup();
      drive_rdb();
    end

    if (dropped > 0) $display("lines dropped by the reset %0d", dropped);
    $display("lines %0d: bypass %0d, XTS-128 %0d, XTS-256 %0d, failed %0d", lines_freed,
             mode_count[0], mode_count[1], mode_count[2], err_count);
    for (int m = 0; m < 3; m++) begin
      if (mode_count[m] > 0) begin
        $display("latency R beat to done, %s: min %0d, max %0d cycles",
                 m == 0 ? "bypass" : m == 1 ? "XTS-128" : "XTS-256", latency_min[m],
                 latency_max[m]);
      end
    end
    $display("early tap %0d, rode to the end %0d, longest R run %0d, RDB ties %0d", early_count,
             ride_count, longest_run, rdb_ties);
    if (test_name == "read_lanes_random" && (ride_count == 0 || early_count == 0 || longest_run < 200)) begin
      fail("traffic did not reach the tap cases or line rate");
    end
    if (test_name == "read_lanes_idle" && (latency_max[1] != TAP_EXIT || latency_max[2] != END_EXIT)) begin
      fail("idle latency");
    end
    $display("fetches %0d, failed %0d", fetch_count, fetch_fail_count);
    $display("lines with integrity %0d", integrity_lines);
    $display("reads: pass %0d, controller error %0d, key error %0d, MAC %0d", outcome_count[0],
             outcome_count[1], outcome_count[2], outcome_count[3]);
    $display("fetches: pass %0d, controller error %0d, key error %0d, MAC %0d", fetch_outcome[0],
             fetch_outcome[1], fetch_outcome[2], fetch_outcome[3]);
    $display("re-key fetches that failed their MAC %0d", job_mac_fetches);
    $display("bad MAC under a controller error %0d, under a key error %0d, R-MAC word error %0d",
             precedence_ds, precedence_ue, precedence_rmac);
    $display("same tag number, one bad MAC: read first %0d, fetch first %0d", alias_read_first,
             alias_fetch_first);
    if (integrity_percent > 0 && integrity_lines == 0) fail("no line with integrity");
    if (tamper_percent > 0 && !idle_mode && outcome_count[OUT_MAC] == 0) fail("no read failed its MAC");
    if (test_name inside {"read_lanes_mac", "read_lanes_mac_alias"} &&
        (fetch_outcome[OUT_MAC] == 0 || fetch_outcome[OUT_PASS] == 0 || outcome_count[OUT_PASS] == 0)) begin
      fail("MAC outcomes of reads and fetches not all reached");
    end
    if (test_name == "read_lanes_rekey" &&
        (job_mac_fetches == 0 || fetch_outcome[OUT_MAC] == job_mac_fetches)) begin
      fail("MAC failures of host and re-key fetches not both reached");
    end
    if (test_name == "read_lanes_errors" &&
        (precedence_ds == 0 || precedence_ue == 0 || precedence_rmac == 0)) begin
      fail("precedence cases not reached");
    end
    if (test_name == "read_lanes_mac_alias" && (alias_read_first == 0 || alias_fetch_first == 0)) begin
      fail("a read and a fetch of one tag number did not meet in both orders");
    end
    if (fetch_percent > 0 && fetch_count == 0) fail("no fetch went through");
    $display("forwarded lines %0d, tag changed between RDB and FDB %0d, back-to-back grants from both buffers %0d",
             fwd_count, fwd_reuse, switch_count);
    if (fwd_percent > 0 && (fwd_count < lines_wanted / 10 || fwd_reuse < 50 || switch_count < 100)) begin
      fail("forwarded lines did not mix with the RDB lines");
    end
    if (test_name == "read_lanes_errors" && fetch_fail_count == 0) fail("no fetch failed");
    $display("reused positions, line without integrity after a MAC failure: read %0d, fetch %0d",
             plain_after_mac[0], plain_after_mac[1]);
    $display("reused positions, line without integrity changing to a controller error: read %0d, fetch %0d, to a key error: read %0d, fetch %0d",
             plain_changed[0][OUT_DS], plain_changed[1][OUT_DS], plain_changed[0][OUT_UE],
             plain_changed[1][OUT_UE]);
    if (test_name == "read_lanes_outcome_reuse") begin
      for (int f = 0; f < 2; f++) begin
        if (plain_after_mac[f] == 0 || plain_changed[f][OUT_DS] == 0 || plain_changed[f][OUT_UE] == 0) begin
          fail("reuse of a store position by a line without integrity not reached");
        end
        for (int i = 0; i < 2; i++) begin
          if (outcome_table[i][f][OUT_PASS] == 0 || outcome_table[i][f][OUT_DS] == 0 ||
              outcome_table[i][f][OUT_UE] == 0 || (i == 1 && outcome_table[i][f][OUT_MAC] == 0)) begin
            fail("outcomes of lines with and without integrity not all reached");
          end
        end
      end
    end
    if (open_by_test) $display("twin held open by its test enable");
    else $display("twin held open by a clear gating enable");
    $display("gating enable written %0d times", toggle_count);
    $display("%s", gate_edge_pkg::summary());
    if (toggle_every > 0 && toggle_count < 4) fail("gating enable hardly written");
    $display("%0d checks", checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
