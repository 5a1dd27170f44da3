// Forwarded reads: WDB-F requests, ready notices, single closes and read tag releases.
module ime_tracker_fwd
  import ime_pkg::*;
#(
    localparam int POOL_W = $clog2(WR_TAGS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // ADMISSION
    input logic                 i_rd_adm_valid,
    input rd_tag_t              i_rd_adm_tag,
    input logic                 i_rd_live,
    input logic                 i_wr_live,       // host write takes a write tag
    input logic    [POOL_W-1:0] i_wr_adm_tag,

    // FORWARD OUTCOME FROM THE CAM
    input logic                 i_fwd_valid,
    input rd_tag_t              i_fwd_rd_tag,
    input logic    [POOL_W-1:0] i_fwd_wr_tag,

    // READ TWEAKS
    input logic    i_rt_start,
    input rd_tag_t i_rt_start_tag,
    input logic    i_rt_valid,
    input rd_tag_t i_rt_tag,
    input logic    i_rt_ue,

    // WDB-F READ
    output logic    o_wdbf_req,
    output wr_tag_t o_wdbf_wtag,
    output rd_tag_t o_wdbf_rtag,

    // RESULTS TO THE RECORDS
    output logic    [RD_TAGS-1:0] o_fwd,           // tag is a forwarded read
    output logic                  o_fail_valid,    // bad R-K2 word of a forwarded read
    output rd_tag_t               o_fail_tag,
    output logic                  o_notice_valid,  // OKAY notice goes out next cycle
    output rd_tag_t               o_notice_tag,
    output logic                  o_close_valid,   // outcome and good R-K2 result both in
    output rd_tag_t               o_close_tag,

    // READ TAG RELEASES
    input  logic    [NUM_PORTS-1:0] i_rd_free_valid,    // from the intakes
    input  rd_tag_t [NUM_PORTS-1:0] i_rd_free_tag,
    output logic    [  NUM_PORTS:0] o_pool_free_valid,
    output rd_tag_t [  NUM_PORTS:0] o_pool_free_tag,
    output logic    [NUM_PORTS-1:0] o_rd_rel            // one read tag of the port back in the pool
);

  localparam int REL_W = 5;

  // READ TAG STATE
  logic    [     RD_TAGS-1:0]            fwd_r;
  logic    [     RD_TAGS-1:0]            started_r;  // R-K2 word was good
  logic    [     RD_TAGS-1:0]            in_pipe_r;  // read tweak not yet out of its pipe
  logic    [     RD_TAGS-1:0]            held_r;  // released by its intake, tweak still in the pipe
  logic    [     RD_TAGS-1:0]            held_port_r;

  // NOTICE PIPE
  logic    [WDBF_LATENCY-1:0]            wait_valid_r;
  rd_tag_t [WDBF_LATENCY-1:0]            wait_tag_r;
  logic                                  wait_done;
  rd_tag_t                               wait_tag;

  // RELEASES
  logic    [   NUM_PORTS-1:0]            direct;
  logic    [   NUM_PORTS-1:0]            at_exit;  // released in the cycle its tweak leaves
  logic                                  late_nxt;
  logic                                  late_port_nxt;
  logic                                  late_r;  // held release, one cycle after the tweak exit
  rd_tag_t                               late_tag_r;
  logic                                  late_port_r;
  logic    [   NUM_PORTS-1:0][REL_W-1:0] rel_owed_r;
  logic    [   NUM_PORTS-1:0][REL_W-1:0] rel_total;
  logic    [   NUM_PORTS-1:0]            rel_r;

  // ---------------------------------------------------------------------------
  // WDB-F READ
  // ---------------------------------------------------------------------------

  // The CAM's outcome is registered, so the request leaves in the outcome cycle
  assign o_wdbf_req  = i_fwd_valid;
  assign o_wdbf_wtag = wr_tag_t'(i_fwd_wr_tag);
  assign o_wdbf_rtag = i_fwd_rd_tag;

  // ---------------------------------------------------------------------------
  // READ TAG STATE
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_r       <= '0;
      started_r   <= '0;
      in_pipe_r   <= '0;
      held_r      <= '0;
      held_port_r <= '0;
    end else begin
      if (i_rd_adm_valid) begin
        fwd_r[i_rd_adm_tag]     <= 1'b0;
        started_r[i_rd_adm_tag] <= 1'b0;
        in_pipe_r[i_rd_adm_tag] <= i_rd_live;
      end
      if (i_fwd_valid) fwd_r[i_fwd_rd_tag] <= 1'b1;
      if (i_rt_start) started_r[i_rt_start_tag] <= 1'b1;
      if (i_rt_valid) begin
        in_pipe_r[i_rt_tag] <= 1'b0;
        held_r[i_rt_tag]    <= 1'b0;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (i_rd_free_valid[p] && !direct[p] && !at_exit[p]) begin
          held_r[i_rd_free_tag[p]]      <= 1'b1;
          held_port_r[i_rd_free_tag[p]] <= 1'(p);
        end
      end
    end
  end

  assign o_fwd = fwd_r;

  // ---------------------------------------------------------------------------
  // NOTICES, FAILURES AND CLOSES
  // ---------------------------------------------------------------------------

  // The WDB-F line reaches the FDB WDBF_LATENCY cycles after the request, and the read data port
  // can read it from the cycle after that, so the notice is decided in the FDB write cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_valid_r <= '0;
    end else begin
      wait_valid_r <= {wait_valid_r[WDBF_LATENCY-2:0], i_fwd_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    wait_tag_r <= {wait_tag_r[WDBF_LATENCY-2:0], i_fwd_rd_tag};
  end

  assign wait_done = wait_valid_r[WDBF_LATENCY-1];
  assign wait_tag = wait_tag_r[WDBF_LATENCY-1];

  // A read with a bad k2 word never starts its tweak, and fails when the tweak leaves the pipe
  assign o_notice_valid = wait_done && started_r[wait_tag];
  assign o_notice_tag = wait_tag;

  assign o_fail_valid = i_rt_valid && i_rt_ue && fwd_r[i_rt_tag];
  assign o_fail_tag = i_rt_tag;

  // A tweak starts exactly two cycles after admission, ahead of the outcome, so a good read
  // closes at its outcome. A read with a bad k2 word is closed with the other failed ops at its
  // tweak exit, which always follows its outcome.
  assign o_close_valid = i_fwd_valid && started_r[i_fwd_rd_tag];
  assign o_close_tag = i_fwd_rd_tag;

  // ---------------------------------------------------------------------------
  // READ TAG RELEASES
  // ---------------------------------------------------------------------------

  // A forwarded read can send its R beat while its tweak is still in the pipe, whose exit writes
  // the RTB at the tag. Its intake's release is held and goes to the pool in the cycle after that
  // exit, so that the tag is not handed out under it. The exit is registered first, which keeps
  // the tweak tag off the pool's refill. The regulator counts a release in the cycle after the
  // pool has the tag, one per port and cycle, and owed releases follow in later cycles.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      direct[p] = i_rd_free_valid[p] && !in_pipe_r[i_rd_free_tag[p]];
      at_exit[p] = i_rd_free_valid[p] && in_pipe_r[i_rd_free_tag[p]] && i_rt_valid &&
          i_rt_tag == i_rd_free_tag[p];
      o_pool_free_valid[p] = direct[p];
      o_pool_free_tag[p] = i_rd_free_tag[p];
    end
    late_nxt = i_rt_valid && (held_r[i_rt_tag] || (|at_exit));
    late_port_nxt = held_r[i_rt_tag] ? held_port_r[i_rt_tag] : at_exit[1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_r <= 1'b0;
    end else begin
      late_r <= late_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    late_tag_r  <= i_rt_tag;
    late_port_r <= late_port_nxt;
  end

  assign o_pool_free_valid[NUM_PORTS] = late_r;
  assign o_pool_free_tag[NUM_PORTS] = late_tag_r;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      rel_total[p] = rel_owed_r[p] + REL_W'(direct[p]) + REL_W'(late_r && late_port_r == 1'(p));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_owed_r <= '0;
      rel_r      <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        rel_r[p]      <= (rel_total[p] != '0);
        rel_owed_r[p] <= rel_total[p] - REL_W'(rel_total[p] != '0);
      end
    end
  end

  assign o_rd_rel = rel_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------

  // The held release keeps one port bit (held_port_r, at_exit[1]), so only two ports are built
  if (NUM_PORTS != 2) begin : g_ports_check
    $error("ime_tracker_fwd is written for two ports, NUM_PORTS is %0d", NUM_PORTS);
  end

`ifndef SYNTHESIS
  if (WDBF_LATENCY < 2) begin : g_latency_check
    $error("the notice pipe needs WDBF_LATENCY of at least 2");
  end

  // Outcomes name live reads, once each
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fwd_valid |-> in_pipe_r[i_fwd_rd_tag] && !fwd_r[i_fwd_rd_tag] && !held_r[i_fwd_rd_tag])
  else $error("forward outcome for read tag %0d, which is not a live read", i_fwd_rd_tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fwd_valid |-> !(i_rd_adm_valid && i_rd_adm_tag == i_fwd_rd_tag))
  else $error("forward outcome in the admission cycle of its tag");

  // The R-K2 result of a forwarded read with a good word is in when its notice is decided
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_rt_start && fwd_r[i_rt_start_tag]))
  else $error("tweak of forwarded read tag %0d started after its outcome", i_rt_start_tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_notice_valid |-> fwd_r[wait_tag])
  else $error("notice for read tag %0d, which is not forwarded", wait_tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rt_valid && !i_rt_ue && fwd_r[i_rt_tag] |-> started_r[i_rt_tag])
  else $error("good tweak of forwarded read tag %0d without its start", i_rt_tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rt_valid && i_rt_ue |-> !started_r[i_rt_tag])
  else $error("bad tweak of read tag %0d after a good start", i_rt_tag);

  // A tag in the tweak pipe is never handed out again
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_adm_valid |-> !in_pipe_r[i_rd_adm_tag] && !held_r[i_rd_adm_tag])
  else $error("read tag %0d allocated with its tweak still in the pipe", i_rd_adm_tag);
  generate
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_free_checks
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rd_free_valid[p] |-> !held_r[i_rd_free_tag[p]])
      else $error("read tag %0d released twice", i_rd_free_tag[p]);
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rd_free_valid[p] && !direct[p] |-> fwd_r[i_rd_free_tag[p]])
      else $error("release held for read tag %0d, which is not forwarded", i_rd_free_tag[p]);
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(direct[p] && late_r && late_tag_r == i_rd_free_tag[p]))
      else $error("read tag %0d released twice into the pool", i_rd_free_tag[p]);
      assert property (@(posedge i_clk) disable iff (!i_rst_n) rel_total[p] < REL_W'(RD_TAGS / 8))
      else $error("regulator releases of port %0d pile up", p);
    end
  endgenerate

  // WDB-F window
  // No write admission may rewrite W's WDB-F line between the read's lookup and the last cycle
  // in which the write lanes can read it for the read.
  int unsigned cycle_r;
  int unsigned rd_adm_at_r[RD_TAGS];
  int unsigned wr_adm_at_r[WR_TAGS];
  int unsigned wdbf_until_r[WR_TAGS];
  bit wdbf_busy_r[WR_TAGS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= 0;
      for (int t = 0; t < WR_TAGS; t++) wdbf_busy_r[t] <= 1'b0;
    end else begin
      cycle_r <= cycle_r + 1;
      if (i_rd_adm_valid) rd_adm_at_r[i_rd_adm_tag] <= cycle_r;
      if (i_wr_live) begin
        wr_adm_at_r[i_wr_adm_tag] <= cycle_r;
        assert (!wdbf_busy_r[i_wr_adm_tag] || cycle_r > wdbf_until_r[i_wr_adm_tag])
        else
          $error(
              "write tag %0d admitted before the WDB-F read of a read forwarded from it",
              i_wr_adm_tag
          );
      end
      if (i_fwd_valid) begin
        assert (wr_adm_at_r[i_fwd_wr_tag] <= rd_adm_at_r[i_fwd_rd_tag])
        else
          $error(
              "write tag %0d admitted again between the lookup and the outcome of read %0d",
              i_fwd_wr_tag,
              i_fwd_rd_tag
          );
        wdbf_busy_r[i_fwd_wr_tag]  <= 1'b1;
        wdbf_until_r[i_fwd_wr_tag] <= cycle_r + WDBF_LATENCY - 1;
      end
    end
  end
`endif

endmodule
