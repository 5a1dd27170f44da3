// Unit testbench of the read lanes with a key store stand-in and the C model.
module tb_read_lanes;

  import ime_pkg::*;
  import ime_dpi_pkg::*;

  localparam int TEST_KIDS = 16;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int FRONT_CYCLES = 2;  // R beat to key and tweaks
  localparam int TAP_EXIT = FRONT_CYCLES + 2 * NR_XTS128;
  localparam int END_EXIT = FRONT_CYCLES + 2 * NR_XTS256;

  typedef enum int {
    TAG_FREE,
    TAG_ADMITTED,
    TAG_TWEAKED,
    TAG_IN_PIPE,
    TAG_DONE
  } tag_state_e;

  typedef struct {
    tag_state_e state;
    int         kid;
    logic       port;
    logic       epoch;
    line_idx_t  line;
    line_data_t plain;
    line_data_t cipher;
    block_t     t0;
    logic       r_err;
    logic       ue;
    int         stamp;       // cycle of the last state change
    int         exit_cycle;
  } tag_rec_t;

  typedef struct {
    logic valid;
    logic fetch;
    rd_tag_t tag;
    logic ue;
  } lookup_t;

  typedef struct {
    int         cycle;
    err_entry_t entry;
  } err_expect_t;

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

  ime_read_lanes u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_adm_valid(adm_valid),
      .i_adm_tag(adm_tag),
      .i_adm_port(adm_port),
      .i_adm_kid(adm_kid),
      .i_adm_epoch(adm_epoch),
      .i_adm_cipher(adm_cipher),
      .i_adm_line(adm_line),
      .i_rt_valid(rt_valid),
      .i_rt_tag(rt_tag),
      .i_rt_t0(rt_t0),
      .i_rmw_adm_valid(fadm_valid),
      .i_rmw_adm_tag(fadm_tag),
      .i_rmw_adm_kid(fadm_kid),
      .i_rmw_adm_epoch(fadm_epoch),
      .i_rmw_adm_cipher(fadm_cipher),
      .i_r_valid(r_valid),
      .i_r_fetch(r_fetch),
      .i_r_tag(r_tag),
      .i_r_data(r_data),
      .i_r_err(r_err),
      .o_rk1d_req(rk1d_req),
      .o_rk1d_kid(rk1d_kid),
      .o_rk1d_epoch(rk1d_epoch),
      .o_rk1d_close(rk1d_close),
      .i_rk1d_valid(rk1d_valid),
      .i_rk1d_key(rk1d_key),
      .i_rk1d_ue(rk1d_ue),
      .o_t0_req(t0_req),
      .o_t0_tag(t0_tag),
      .i_fetch_t0(fetch_t0),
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
      .o_err(err)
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
  int          kid_of_mode     [        3] [$];

  tag_rec_t    tags            [  RD_TAGS];
  tag_rec_t    fetches         [ RMW_TAGS];  // RMW fetches, T0 held by the engine stand-in
  int          fetch_percent;
  int          fetch_count;
  int          fetch_fail_count;
  bit          long_exit       [int];
  lookup_t     lookup_now;
  lookup_t     lookup_prev;
  err_expect_t err_queue       [        $];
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
    return rec;
  endfunction

  function automatic int pick_tag(input tag_state_e state, input int before_cycle);
    int candidates[$];
    for (int t = 0; t < RD_TAGS; t++) begin
      if (tags[t].state == state && tags[t].stamp < before_cycle) candidates.push_back(t);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(0, candidates.size()-1)];
  endfunction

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
    fadm_kid   <= '0;
    fadm_epoch <= 1'b0;
    fadm_cipher <= CIPH_BYPASS;
    r_fetch    <= 1'b0;
    fetch_t0   <= '0;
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
    lines_started++;
    fadm_valid  <= 1'b1;
    fadm_tag    <= rmw_tag_t'(f);
    fadm_kid    <= kid_t'(kid);
    fadm_epoch  <= fetches[f].epoch;
    fadm_cipher <= kid_cipher[kid];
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
    tags[t].state = TAG_ADMITTED;
    tags[t].kid = kid;
    tags[t].port = 1'($urandom_range(0, 1));
    tags[t].epoch = 1'($urandom_range(0, 1));
    tags[t].line = {$urandom(), $urandom()};
    tags[t].plain = random_line();
    tags[t].r_err = percent(r_err_percent);
    tags[t].ue = percent(ue_percent);
    tags[t].stamp = next_cycle;
    if (kid_cipher[kid] == CIPH_BYPASS) begin
      tags[t].cipher = tags[t].plain;
      tags[t].t0 = {$urandom(), $urandom(), $urandom(), $urandom()};
    end else begin
      logic [511:0] tweaks;
      dpi_xts_encrypt_line(kid_k1[kid], kid_k2[kid], nk_of(kid_cipher[kid]), 64'(tags[t].line),
                           tags[t].plain, tags[t].cipher);
      dpi_xts_tweaks(kid_k2[kid], nk_of(kid_cipher[kid]), 64'(tags[t].line), tweaks);
      tags[t].t0 = tweaks[127:0];
    end
    lines_started++;
    adm_valid  <= 1'b1;
    adm_tag    <= rd_tag_t'(t);
    adm_port   <= tags[t].port;
    adm_kid    <= kid_t'(kid);
    adm_epoch  <= tags[t].epoch;
    adm_cipher <= kid_cipher[kid];
    adm_line   <= tags[t].line;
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
    if (tags[t].r_err || tags[t].ue) begin
      err_expect_t expected;
      expected.cycle = next_cycle + 3;
      expected.entry.addr = {tags[t].line, 6'b0};
      expected.entry.kid = kid_t'(tags[t].kid);
      expected.entry.port = tags[t].port;
      expected.entry.write = 1'b0;
      expected.entry.cause = tags[t].r_err ? ERR_DS_RD : ERR_KEY_UE;
      err_queue.push_back(expected);
    end
    r_valid <= 1'b1;
    r_tag   <= rd_tag_t'(t);
    r_data  <= tags[t].r_err ? random_line() : tags[t].cipher;
    r_err   <= tags[t].r_err;
  endtask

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
    r_valid <= 1'b1;
    r_fetch <= 1'b1;
    r_tag   <= rd_tag_t'(f);
    r_data  <= fetches[f].r_err ? random_line() : fetches[f].cipher;
    r_err   <= fetches[f].r_err;
  endtask

  // Key store stand-in, two cycles from request to key
  task automatic drive_lookup();
    rk1d_valid <= lookup_prev.valid;
    rk1d_ue <= lookup_prev.valid && lookup_prev.ue;
    rk1d_key <= !lookup_prev.valid || lookup_prev.ue ? '0 :
        lookup_prev.fetch ? kid_start[fetches[lookup_prev.tag].kid] : kid_start[tags[lookup_prev.tag].kid];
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
    lookup_now.valid = 1'b0;

    // Lookup
    if (rk1d_req !== r_valid) fail("R-K1D request not in the R cycle");
    if (r_valid && rk1d_close !== !r_fetch) fail("lookup close flag is wrong");
    if (t0_req !== (r_valid && r_fetch)) fail("T0 request not in the fetch R cycle");
    fetch_t0 <= fetches[t0_tag].t0;
    if (r_valid && r_fetch) begin
      expect_eq(512'(t0_tag), 512'(r_tag), "T0 request tag");
      expect_eq(512'(rk1d_kid), 512'(fetches[r_tag].kid), "fetch lookup kid");
      expect_eq(512'(rk1d_epoch), 512'(fetches[r_tag].epoch), "fetch lookup epoch");
      lookup_now.valid = 1'b1;
      lookup_now.fetch = 1'b1;
      lookup_now.tag = r_tag;
      lookup_now.ue = fetches[r_tag].ue;
    end else if (r_valid) begin
      expect_eq(512'(rk1d_kid), 512'(tags[r_tag].kid), "lookup kid");
      expect_eq(512'(rk1d_epoch), 512'(tags[r_tag].epoch), "lookup epoch");
      lookup_now.valid = 1'b1;
      lookup_now.fetch = 1'b0;
      lookup_now.tag = r_tag;
      lookup_now.ue = tags[r_tag].ue;
    end

    // Fetched plaintext, to the engine stand-in only
    if (fetch_valid === 1'b1) begin
      tag_rec_t rec;
      rec = fetches[fetch_tag];
      if (rec.state != TAG_IN_PIPE) fail($sformatf("fetch %0d out but not in the pipe", fetch_tag));
      expect_eq(512'(cycle), 512'(rec.exit_cycle), $sformatf("exit cycle of fetch %0d", fetch_tag));
      expect_eq(512'(fetch_err), 512'(rec.r_err || rec.ue), "fetch error flag");
      if (rec.r_err || rec.ue) begin
        expect_eq(512'(fetch_cause), 512'(rec.r_err ? ERR_RMW_FETCH : ERR_KEY_UE), "fetch cause");
        fetch_fail_count++;
      end
      expect_eq(fetch_data, (rec.r_err || rec.ue) ? '0 : rec.plain, $sformatf(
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
      expect_eq(512'(done_err), 512'(rec.r_err || rec.ue), "done error flag");
      expect_eq(done_data, (rec.r_err || rec.ue) ? '0 : rec.plain, $sformatf(
                "plaintext of tag %0d", done_tag));
      m = int'(kid_cipher[rec.kid]);
      mode_count[m]++;
      if (cycle - rec.stamp < latency_min[m]) latency_min[m] = cycle - rec.stamp;
      if (cycle - rec.stamp > latency_max[m]) latency_max[m] = cycle - rec.stamp;
      if (m != int'(CIPH_XTS256)) begin
        if (cycle - rec.stamp == TAP_EXIT) early_count++;
        else ride_count++;
      end
      if (rec.r_err || rec.ue) err_count++;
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

    // Error log
    if (err_valid === 1'b1) begin
      if (err_queue.size() == 0) fail("unexpected error log entry");
      expect_eq(512'(cycle), 512'(err_queue[0].cycle), "error log cycle");
      expect_eq(512'(err), 512'(err_queue[0].entry), "error log entry");
      void'(err_queue.pop_front());
    end else if (err_valid !== 1'b0) begin
      fail("error log valid unknown");
    end
    if (err_queue.size() > 0 && err_queue[0].cycle < cycle) fail("missing error log entry");

    // RDB read-back of the grant one cycle earlier
    if (rdb_check_valid) begin
      tag_rec_t rec;
      rec = tags[rdb_check_tag];
      expect_eq(rdb_data, (rec.r_err || rec.ue) ? '0 : rec.plain, $sformatf(
                "RDB data of tag %0d", rdb_check_tag));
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
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (rdb_gnt[p]) begin
          if (rdb_tag[p] != rdb_queue[p][0]) fail("RDB request tag");
          if (tags[rdb_tag[p]].state != TAG_DONE) fail("RDB read of a line not done");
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
    err_queue.delete();
    for (int p = 0; p < NUM_PORTS; p++) rdb_queue[p].delete();
    rdb_last = 1'b0;
    rdb_check_valid = 1'b0;
    lookup_now = '{valid: 1'b0, fetch: 1'b0, tag: '0, ue: 1'b0};
    lookup_prev = lookup_now;
    run_length = 0;
    for (int i = 0; i < 3; i++) begin
      @(posedge clk);
      cycle++;
      if (i > 0 && (done_valid !== 1'b0 || err_valid !== 1'b0 || fetch_valid !== 1'b0)) begin
        fail("output during reset");
      end
    end
    rst_n <= 1'b1;
  endtask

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
      end
      "read_lanes_reset": begin
        lines_wanted = 2000;
        reset_at = $urandom_range(300, 900);
      end
      "read_lanes_idle": begin
        lines_wanted = 60;
        idle_mode = 1'b1;
        fetch_percent = 0;
        r_err_percent = 0;
        ue_percent = 0;
        rdb_percent = 100;
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    void'($value$plusargs("LINES=%d", lines_wanted));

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
    lookup_now = '{valid: 1'b0, fetch: 1'b0, tag: '0, ue: 1'b0};
    lookup_prev = lookup_now;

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
      drive_admission(cycle);
      drive_fetch_admission(cycle);
      drive_tweak(cycle);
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
    if (fetch_percent > 0 && fetch_count == 0) fail("no fetch went through");
    if (test_name == "read_lanes_errors" && fetch_fail_count == 0) fail("no fetch failed");
    $display("%0d checks", checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
