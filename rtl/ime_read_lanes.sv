// Four AES inverse lanes with a shared reverse key schedule, tweak buffer and read data buffers.
module ime_read_lanes
  import ime_pkg::*;
  import ime_aes_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // CLOCK GATING
    input logic i_cg_enable,  // CG_CTRL.ENABLE, registered here
    input logic i_test_en,

    // READ ADMISSION (every admitted read, failed ones included)
    input logic      i_adm_valid,
    input rd_tag_t   i_adm_tag,
    input logic      i_adm_port,
    input kid_t      i_adm_kid,
    input logic      i_adm_epoch,
    input cipher_e   i_adm_cipher,
    input logic      i_adm_integrity,
    input line_idx_t i_adm_line,

    // READ TWEAKS INTO THE TWEAK BUFFER
    input logic    i_rt_valid,
    input rd_tag_t i_rt_tag,
    input block_t  i_rt_t0,

    // RMW ADMISSION (key flags for the fetch decrypt, SRC of a re-key line)
    input logic     i_rmw_adm_valid,
    input rmw_tag_t i_rmw_adm_tag,
    input logic     i_rmw_adm_job,
    input kid_t     i_rmw_adm_kid,
    input logic     i_rmw_adm_epoch,
    input cipher_e  i_rmw_adm_cipher,
    input logic     i_rmw_adm_integrity,

    // FORWARDED LINES FROM THE WRITE LANES
    input logic       i_fwd_valid,
    input rd_tag_t    i_fwd_tag,
    input line_data_t i_fwd_data,

    // CONTROLLER R BEAT (captured, tweak present)
    input logic                   i_r_valid,
    input logic                   i_r_fetch,  // RMW fetch, the tag is the RMW tag
    input rd_tag_t                i_r_tag,
    input line_data_t             i_r_data,
    input logic       [MAC_W-1:0] i_r_mac,
    input logic                   i_r_err,

    // R-K1D LOOKUP
    output logic o_rk1d_req,
    output kid_t o_rk1d_kid,
    output logic o_rk1d_epoch,
    output logic o_rk1d_close,
    input  logic i_rk1d_valid,
    input  key_t i_rk1d_key,
    input  logic i_rk1d_ue,

    // R-MAC LOOKUP (lines with integrity, never closes the line op)
    output logic o_rmac_req,
    output kid_t o_rmac_kid,
    output logic o_rmac_epoch,
    input  logic i_rmac_valid,
    input  logic i_rmac_ue,

    // FETCH T0 AND LINE FROM THE RMW ENGINE (cycle after the request)
    output logic      o_t0_req,
    output rmw_tag_t  o_t0_tag,
    input  block_t    i_fetch_t0,
    input  line_idx_t i_fetch_line,

    // CAPTURED R BEAT TO THE MAC CHECK
    output logic                   o_beat_valid,
    output logic                   o_beat_fetch,
    output rd_tag_t                o_beat_tag,
    output logic                   o_beat_err,
    output logic                   o_beat_integrity,
    output kid_t                   o_beat_kid,
    output line_idx_t              o_beat_line,
    output line_data_t             o_beat_data,
    output logic       [MAC_W-1:0] o_beat_mac,

    // MAC CHECK OUTCOME OF THE NEXT LINE TO LEAVE
    output logic       o_query_valid,
    output logic       o_query_fetch,
    output rd_tag_t    o_query_tag,
    input  err_cause_e i_cause,        // in the exit cycle

    // FETCHED PLAINTEXT TO THE RMW ENGINE
    output logic       o_fetch_valid,
    output rmw_tag_t   o_fetch_tag,
    output logic       o_fetch_err,
    output err_cause_e o_fetch_cause,
    output line_data_t o_fetch_data,

    // PLAINTEXT OUT, ALSO WRITTEN TO THE READ DATA BUFFER
    output logic       o_done_valid,
    output rd_tag_t    o_done_tag,
    output logic       o_done_err,
    output line_data_t o_done_data,

    // READ DATA BUFFER PORT, SHARED BY BOTH INTAKES
    input  logic       [NUM_PORTS-1:0] i_rdb_req,
    input  rd_tag_t    [NUM_PORTS-1:0] i_rdb_tag,
    output logic       [NUM_PORTS-1:0] o_rdb_gnt,
    output line_data_t                 o_rdb_data, // cycle after the grant

    // ERROR LOG AND MAC FAILURE COUNT
    output logic                       o_err_valid,
    output err_entry_t                 o_err,
    output logic       [NUM_PORTS-1:0] o_mac_fail
);

  typedef struct packed {
    kid_t    kid;
    logic    epoch;
    cipher_e cipher;
    logic    integrity;
  } tag_key_t;

  // Written at admission and read when a failed read leaves the lanes
  typedef struct packed {
    logic      port;
    kid_t      kid;
    line_idx_t line;
  } tag_log_t;

  // Stage registers ahead of the pipe: c2 holds the captured beat, c3 the whitened line
  typedef struct packed {
    logic    fetch;
    rd_tag_t tag;
    logic    err;
    cipher_e cipher;
  } front_ctrl_t;

  localparam int STAGES = 2 * NR_XTS256;
  localparam int TAP_STAGE = 2 * NR_XTS128;

  logic                        cg_enable_r;
  logic                        gate_open;
  logic                        c2_gclk;
  logic                        c3_gclk;

  tag_key_t                    tag_key_r       [ RD_TAGS];
  tag_key_t                    fetch_key_r     [RMW_TAGS];
  logic        [ RMW_TAGS-1:0] fetch_job_r;
  tag_key_t                    r_tag_key;
  rmw_tag_t                    r_rmw_tag;
  logic                        r_read;
  line_idx_t                   c2_read_line;

  logic                        c2_valid_r;
  front_ctrl_t                 c2_ctrl_r;
  kid_t                        c2_kid_r;
  logic                        c2_integrity_r;
  line_data_t                  c2_data_r;
  logic        [    MAC_W-1:0] c2_mac_r;
  block_t                      c2_t0;
  block_t                      rtb_t0;
  line_data_t                  c2_whitened;

  logic                        c3_valid_r;
  front_ctrl_t                 c3_ctrl_r;
  line_data_t                  c3_data_r;
  block_t                      c3_t0_r;
  logic                        c3_fail;

  // FETCH MARK BESIDE THE PIPE
  logic        [     STAGES:1] mark_valid_r;
  logic        [     STAGES:1] mark_xts256_r;
  logic        [     STAGES:1] mark_fetch_r;
  logic                        mark_early;
  logic                        next_late;
  logic                        next_early;
  logic                        next_valid;
  logic                        next_fetch;
  logic                        pipe_next_valid;
  rd_tag_t                     next_tag;
  logic                        exit_valid;
  logic                        exit_fetch;
  rd_tag_t                     exit_tag;
  logic                        exit_err;
  line_data_t                  exit_data;
  logic                        exit_mac_fail;
  logic                        exit_fail;
  line_data_t                  exit_plain;

  tag_log_t                    exit_log;
  logic                        exit_job_r;
  logic                        err_valid_r;
  err_entry_t                  err_r;
  logic        [NUM_PORTS-1:0] mac_fail_nxt;
  logic        [NUM_PORTS-1:0] mac_fail_r;

  logic        [NUM_PORTS-1:0] rdb_gnt;
  logic                        rdb_rd_en;
  rd_tag_t                     rdb_rd_tag;
  logic                        rdb_last_r;
  logic                        rdb_last_nxt;
  line_data_t                  rdb_line;

  logic        [  RD_TAGS-1:0] forwarded_r;
  logic        [NUM_PORTS-1:0] port_forwarded;
  logic                        read_forwarded;
  logic                        fdb_sel_r;
  line_data_t                  fdb_line;

  // CLOCK GATING
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cg_enable_r <= 1'b0;
    else cg_enable_r <= i_cg_enable;
  end

  assign gate_open = !i_rst_n || !cg_enable_r;

  // TAG TABLE
  // Kid, epoch, cipher and the integrity flag sit in flops because the key lookups leave in the
  // R cycle itself. The line index goes through a RAM read at the R beat for the MAC binding.
  always_ff @(posedge i_clk) begin
    if (i_adm_valid) begin
      tag_key_r[i_adm_tag] <= '{
          kid: i_adm_kid,
          epoch: i_adm_epoch,
          cipher: i_adm_cipher,
          integrity: i_adm_integrity
      };
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rmw_adm_valid) begin
      fetch_key_r[i_rmw_adm_tag] <= '{
          kid: i_rmw_adm_kid,
          epoch: i_rmw_adm_epoch,
          cipher: i_rmw_adm_cipher,
          integrity: i_rmw_adm_integrity
      };
      fetch_job_r[i_rmw_adm_tag] <= i_rmw_adm_job;
    end
  end

  assign r_rmw_tag = rmw_tag_t'(i_r_tag);
  assign r_read    = i_r_valid && !i_r_fetch;
  assign r_tag_key = i_r_fetch ? fetch_key_r[r_rmw_tag] : tag_key_r[i_r_tag];

  ime_ram_1r1w #(
      .DEPTH(RD_TAGS),
      .WIDTH(LINE_IDX_W)
  ) u_line_ram (
      .i_clk(i_clk),
      .i_wr_en(i_adm_valid),
      .i_wr_addr(i_adm_tag),
      .i_wr_data(i_adm_line),
      .i_rd_en(r_read && r_tag_key.integrity),
      .i_rd_addr(i_r_tag),
      .o_rd_data(c2_read_line)
  );

  ime_ram_1r1w #(
      .DEPTH(RD_TAGS),
      .WIDTH($bits(tag_log_t))
  ) u_log_ram (
      .i_clk(i_clk),
      .i_wr_en(i_adm_valid),
      .i_wr_addr(i_adm_tag),
      .i_wr_data({i_adm_port, i_adm_kid, i_adm_line}),
      .i_rd_en(next_valid && !next_fetch),
      .i_rd_addr(next_tag),
      .o_rd_data(exit_log)
  );

  // KEY LOOKUPS
  // Every R beat makes exactly one R-K1D lookup, error or not. A read closes its line op with
  // it, while a fetch leaves the op open for its W-K1 lookup. R-MAC never closes.
  assign o_rk1d_req   = i_r_valid;
  assign o_rk1d_kid   = r_tag_key.kid;
  assign o_rk1d_epoch = r_tag_key.epoch;
  assign o_rk1d_close = !i_r_fetch;

  assign o_rmac_req   = i_r_valid && r_tag_key.integrity;
  assign o_rmac_kid   = r_tag_key.kid;
  assign o_rmac_epoch = r_tag_key.epoch;

  // TWEAK BUFFER
  ime_ram_1r1w #(
      .DEPTH(RD_TAGS),
      .WIDTH(BLOCK_W)
  ) u_rtb (
      .i_clk(i_clk),
      .i_wr_en(i_rt_valid),
      .i_wr_addr(i_rt_tag),
      .i_wr_data(i_rt_t0),
      .i_rd_en(r_read),
      .i_rd_addr(i_r_tag),
      .o_rd_data(rtb_t0)
  );

  assign o_t0_req = i_r_valid && i_r_fetch;
  assign o_t0_tag = r_rmw_tag;
  assign c2_t0    = c2_ctrl_r.fetch ? i_fetch_t0 : rtb_t0;

  // CAPTURE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) c2_valid_r <= 1'b0;
    else c2_valid_r <= i_r_valid;
  end

  ime_clock_gate u_gate_capture (
      .i_clk(i_clk),
      .i_en(i_r_valid || gate_open),
      .i_test_en(i_test_en),
      .o_gclk(c2_gclk)
  );

  always_ff @(posedge c2_gclk) begin
    c2_ctrl_r.fetch  <= i_r_fetch;
    c2_ctrl_r.tag    <= i_r_tag;
    c2_ctrl_r.err    <= i_r_err;
    c2_ctrl_r.cipher <= r_tag_key.cipher;
    c2_kid_r         <= r_tag_key.kid;
    c2_integrity_r   <= r_tag_key.integrity;
    c2_data_r        <= i_r_data;
    c2_mac_r         <= i_r_mac;
  end

  // BEAT TO THE MAC CHECK
  assign o_beat_valid     = c2_valid_r;
  assign o_beat_fetch     = c2_ctrl_r.fetch;
  assign o_beat_tag       = c2_ctrl_r.tag;
  assign o_beat_err       = c2_ctrl_r.err;
  assign o_beat_integrity = c2_integrity_r;
  assign o_beat_kid       = c2_kid_r;
  assign o_beat_line      = c2_ctrl_r.fetch ? i_fetch_line : c2_read_line;
  assign o_beat_data      = c2_data_r;
  assign o_beat_mac       = c2_mac_r;

  // TWEAK DOUBLING AND PRE-WHITENING
  always_comb begin
    block_t tweak;
    tweak = c2_t0;
    c2_whitened = c2_data_r;
    for (int j = 0; j < BLOCKS; j++) begin
      if (c2_ctrl_r.cipher != CIPH_BYPASS) c2_whitened[BLOCK_W*j+:BLOCK_W] ^= tweak;
      tweak = xts_double(tweak);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) c3_valid_r <= 1'b0;
    else c3_valid_r <= c2_valid_r;
  end

  ime_clock_gate u_gate_secded (
      .i_clk(i_clk),
      .i_en(c2_valid_r || gate_open),
      .i_test_en(i_test_en),
      .o_gclk(c3_gclk)
  );

  always_ff @(posedge c3_gclk) begin
    c3_ctrl_r.fetch  <= c2_ctrl_r.fetch;
    c3_ctrl_r.tag    <= c2_ctrl_r.tag;
    c3_ctrl_r.err    <= c2_ctrl_r.err;
    c3_ctrl_r.cipher <= c2_ctrl_r.cipher;
    c3_data_r        <= c2_whitened;
    c3_t0_r          <= c2_t0;
  end

  // INVERSE LANES
  assign c3_fail = c3_ctrl_r.err || (i_rk1d_valid && i_rk1d_ue) || (i_rmac_valid && i_rmac_ue);

  ime_read_pipe u_pipe (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_gate_open(gate_open),
      .i_test_en(i_test_en),
      .i_valid(c3_valid_r),
      .i_tag(c3_ctrl_r.tag),
      .i_err(c3_fail),
      .i_cipher(c3_ctrl_r.cipher),
      .i_data(c3_data_r),
      .i_tweak(c3_t0_r),
      .i_key(i_rk1d_key),
      .o_next_valid(pipe_next_valid),
      .o_next_tag(next_tag),
      .o_valid(exit_valid),
      .o_tag(exit_tag),
      .o_err(exit_err),
      .o_data(exit_data)
  );

  // FETCH MARK
  // The pipe carries only a read tag, so a copy of its valid, cipher and tap rule runs beside it with
  // one mark bit. Lines leave out of order at the XTS-128 tap, and the copy follows them exactly.
  // The mark bits stay on the free-running clock and copy c3 even when it holds no line, so every
  // reader of a mark bit must qualify it with its mark valid.
  assign mark_early = mark_valid_r[TAP_STAGE] && !mark_xts256_r[TAP_STAGE] && !mark_valid_r[STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_valid_r <= '0;
    end else begin
      mark_valid_r <= {mark_valid_r[STAGES-1:1], c3_valid_r};
      mark_valid_r[TAP_STAGE+1] <= mark_valid_r[TAP_STAGE] && !mark_early;
    end
  end

  always_ff @(posedge i_clk) begin
    mark_xts256_r <= {mark_xts256_r[STAGES-1:1], c3_ctrl_r.cipher == CIPH_XTS256};
    mark_fetch_r  <= {mark_fetch_r[STAGES-1:1], c3_ctrl_r.fetch};
  end

  assign exit_fetch    = mark_early ? mark_fetch_r[TAP_STAGE] : mark_fetch_r[STAGES];

  // NEXT LINE TO LEAVE
  // The MAC outcome and the log fields are read one cycle ahead of the exit, so they are flops
  // when the line leaves.
  assign next_late     = mark_valid_r[STAGES-1];
  assign next_early    = mark_valid_r[TAP_STAGE-1] && !mark_xts256_r[TAP_STAGE-1] && !next_late;
  assign next_valid    = next_late || next_early;
  assign next_fetch    = next_late ? mark_fetch_r[STAGES-1] : mark_fetch_r[TAP_STAGE-1];

  assign o_query_valid = next_valid;
  assign o_query_fetch = next_fetch;
  assign o_query_tag   = next_tag;

  // EXIT
  // The MAC outcome ranks below a controller error and a key error, which the pipe has already
  // turned into a zero line.
  assign exit_mac_fail = i_cause == ERR_MAC;
  assign exit_fail     = exit_err || exit_mac_fail;
  assign exit_plain    = exit_mac_fail ? '0 : exit_data;

  assign o_done_valid  = exit_valid && !exit_fetch;
  assign o_done_tag    = exit_tag;
  assign o_done_err    = exit_fail;
  assign o_done_data   = exit_plain;

  assign o_fetch_valid = exit_valid && exit_fetch;
  assign o_fetch_tag   = rmw_tag_t'(exit_tag);
  assign o_fetch_err   = exit_fail;
  assign o_fetch_cause = i_cause;
  assign o_fetch_data  = exit_plain;

  // ERROR LOG
  // A failed fetch is logged by the tracker as the write of its RMW or re-key line.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) err_valid_r <= 1'b0;
    else err_valid_r <= o_done_valid && exit_fail;
  end

  always_ff @(posedge i_clk) begin
    err_r.addr  <= {exit_log.line, LINE_OFS_W'(0)};
    err_r.kid   <= exit_log.kid;
    err_r.port  <= exit_log.port;
    err_r.write <= 1'b0;
    err_r.rekey <= 1'b0;
    err_r.cause <= i_cause;
  end

  assign o_err_valid = err_valid_r;
  assign o_err       = err_r;

  // MAC FAILURE PULSES
  // At most one line leaves per cycle, so each port gets at most one pulse per cycle. A re-key
  // fetch belongs to no port and is not counted.
  always_ff @(posedge i_clk) begin
    exit_job_r <= next_fetch && fetch_job_r[rmw_tag_t'(next_tag)];
  end

  always_comb begin
    mac_fail_nxt = '0;
    if (exit_valid && exit_mac_fail) begin
      if (!exit_fetch) mac_fail_nxt[exit_log.port] = 1'b1;
      else if (!exit_job_r) mac_fail_nxt[PORT_IO] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mac_fail_r <= '0;
    else mac_fail_r <= mac_fail_nxt;
  end

  assign o_mac_fail = mac_fail_r;

  // READ DATA BUFFER
  ime_ram_1r1w #(
      .DEPTH(RD_TAGS),
      .WIDTH(LINE_W)
  ) u_rdb (
      .i_clk(i_clk),
      .i_wr_en(o_done_valid),
      .i_wr_addr(o_done_tag),
      .i_wr_data(o_done_data),
      .i_rd_en(rdb_rd_en && !read_forwarded),
      .i_rd_addr(rdb_rd_tag),
      .o_rd_data(rdb_line)
  );

  // FORWARD DATA BUFFER
  // The lane exit owns the RDB write port, so a forwarded line goes into a buffer of its own. A
  // tag's flag is set by its forwarded line and cleared when the tag is admitted again, so a
  // grant from the cycle after the FDB write on reads the FDB.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      forwarded_r <= '0;
    end else begin
      if (i_adm_valid) forwarded_r[i_adm_tag] <= 1'b0;
      if (i_fwd_valid) forwarded_r[i_fwd_tag] <= 1'b1;
    end
  end

  ime_ram_1r1w #(
      .DEPTH(RD_TAGS),
      .WIDTH(LINE_W)
  ) u_fdb (
      .i_clk(i_clk),
      .i_wr_en(i_fwd_valid),
      .i_wr_addr(i_fwd_tag),
      .i_wr_data(i_fwd_data),
      .i_rd_en(rdb_rd_en && read_forwarded),
      .i_rd_addr(rdb_rd_tag),
      .o_rd_data(fdb_line)
  );

  // The select follows the last read, so the output holds like the RAM output between reads.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fdb_sel_r <= 1'b0;
    else if (rdb_rd_en) fdb_sel_r <= read_forwarded;
  end

  assign o_rdb_data = fdb_sel_r ? fdb_line : rdb_line;

  // RDB ARBITER
  // Round robin between the two intakes. The port granted last loses a tie.
  if (NUM_PORTS != 2) begin : g_port_check
    $error("the RDB arbiter serves exactly two intakes");
  end

  // Each port's flag is looked up beside the arbitration, so only the grant mux follows it.
  always_comb begin
    rdb_gnt = i_rdb_req;
    if (&i_rdb_req) rdb_gnt = rdb_last_r ? 2'b01 : 2'b10;
    rdb_rd_en    = |rdb_gnt;
    rdb_rd_tag   = rdb_gnt[1] ? i_rdb_tag[1] : i_rdb_tag[0];
    rdb_last_nxt = rdb_rd_en ? rdb_gnt[1] : rdb_last_r;
    for (int p = 0; p < NUM_PORTS; p++) port_forwarded[p] = forwarded_r[i_rdb_tag[p]];
    read_forwarded = rdb_gnt[1] ? port_forwarded[1] : port_forwarded[0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rdb_last_r <= 1'b0;
    else rdb_last_r <= rdb_last_nxt;
  end

  assign o_rdb_gnt = rdb_gnt;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int MAX_AGE = 2 * NR_XTS256 + 2;

  logic [RD_TAGS-1:0] in_flight_r;
  logic [        7:0] age_r       [RD_TAGS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= '0;
    end else begin
      if (r_read) in_flight_r[i_r_tag] <= 1'b1;
      if (o_done_valid) in_flight_r[o_done_tag] <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < RD_TAGS; t++) begin
      if (r_read && (i_r_tag == rd_tag_t'(t))) age_r[t] <= '0;
      else if (in_flight_r[t]) age_r[t] <= age_r[t] + 1'b1;
    end
  end

  a_key_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rk1d_valid == c3_valid_r);

  a_tweak_written_before_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_rt_valid && r_read && (i_rt_tag == i_r_tag)));

  a_tag_not_duplicated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_read |-> !in_flight_r[i_r_tag]);

  a_fetch_tag_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_r_valid && i_r_fetch |-> i_r_tag < rd_tag_t'(RMW_TAGS));

  a_mark_follows_pipe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    exit_valid == (mark_early || mark_valid_r[STAGES]));

  a_next_follows_pipe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) next_valid == pipe_next_valid);

  a_next_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) next_valid |=> exit_fetch == $past(
      next_fetch
  ));

  a_rmac_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_rmac_valid || c3_valid_r);

  a_cause_agrees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    exit_valid |-> exit_err == (i_cause inside {ERR_DS_RD, ERR_RMW_FETCH, ERR_KEY_UE}));

  a_mac_fail_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_mac_fail));

  a_done_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done_valid |-> in_flight_r[o_done_tag]);

  for (genvar t = 0; t < RD_TAGS; t++) begin : g_tag_age
    a_tag_not_lost :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_flight_r[t] |-> (age_r[t] < 8'(MAX_AGE)));
  end

  a_forward_idle_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fwd_valid |-> !in_flight_r[i_fwd_tag] && !(i_adm_valid && (i_adm_tag == i_fwd_tag)));

  a_forwarded_without_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_read |-> !forwarded_r[i_r_tag]);

  a_rdb_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      o_rdb_gnt
  ) && ((o_rdb_gnt & ~i_rdb_req) == '0) && ((i_rdb_req != '0) == (o_rdb_gnt != '0)));
`endif

endmodule
