// Unit testbench of the tracker and the downstream port with models of their neighbours.
module tb_tracker;
  import ime_pkg::*;

  localparam int MAX_OPS = 1 << 17;
  localparam int MAX_LINES = 256;
  localparam int WT_TAGS = WR_INDEXES;
  localparam int TWEAK_EARLY = 12;  // admission to T0 for XTS-128
  localparam int TWEAK_LATE = 16;  // admission to T0 for XTS-256
  localparam int START_AT = 2;  // admission to tweak start
  localparam int LANE_WRITE = 12;  // write lane entry to output
  localparam int LANE_READ = 24;  // R beat to read completion, also to the fetched line
  localparam int KG_DELAY = 3;  // write lane entry to the keys-good event
  localparam int FWD_OUTCOME = 3;  // read admission to its forward outcome, as a CAM grant
  localparam int FWD_WINDOW = 4;  // events this close to a lookup may or may not count for it
  localparam int FWD_NOTICE = WDBF_LATENCY + 1;  // WDB-F request to the ready notice

  typedef enum int {
    KIND_READ,
    KIND_WRITE
  } kind_e;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic                              clk;
  logic                              rst_n;
  logic                              rd_adm_valid;
  logic                              rd_adm_port;
  rd_line_t                          rd_adm_line;
  rd_tag_t                           rd_adm_tag;
  logic                              wr_adm_valid;
  logic                              wr_adm_port;
  wr_line_t                          wr_adm_line;
  wr_tag_t                           wr_adm_tag;
  rmw_tag_t                          rmw_adm_tag;
  wr_tag_t                           wr_pool_tag;
  logic                              rt_start;
  rd_tag_t                           rt_start_tag;
  logic                              rt_valid;
  rd_tag_t                           rt_tag;
  logic                              rt_ue;
  logic                              wt_valid;
  wr_tag_t                           wt_tag;
  logic                              wt_ue;
  logic                              wt_pass;
  logic       [    RD_TAGS-1:0]      rd_tweak_done;
  logic       [            1:0]      go_valid;
  wr_tag_t    [            1:0]      go_tag;
  logic                              wk1_ue_valid;
  wr_tag_t                           wk1_ue_tag;
  logic       [   RMW_TAGS-1:0]      rmw_go;
  logic                              fetch_valid;
  rmw_tag_t                          fetch_tag;
  line_idx_t                         fetch_line;
  logic                              fetch_take;
  logic                              rmw_fail_valid;
  rmw_tag_t                          rmw_fail_tag;
  err_cause_e                        rmw_fail_cause;
  logic                              ar_valid;
  ds_id_t                            ar_id;
  addr_t                             ar_addr;
  logic                              ar_ready;
  logic                              r_valid;
  ds_id_t                            r_id;
  line_data_t                        r_data;
  logic       [      MAC_W-1:0]      r_mac;
  logic                              r_err;
  logic                              b_valid;
  ds_id_t                            b_id;
  logic                              b_err;
  logic                              rd_done_valid;
  rd_tag_t                           rd_done_tag;
  logic                              rd_done_err;
  logic       [            1:0]      wr_done_valid;
  logic       [            1:0]      wr_done_port;
  bslot_t     [            1:0]      wr_done_bslot;
  logic       [            1:0]      wr_done_err;
  logic       [  NUM_PORTS-1:0]      rd_free_valid;
  rd_tag_t    [  NUM_PORTS-1:0]      rd_free_tag;
  logic       [  NUM_PORTS-1:0][1:0] wr_rel_cnt;
  logic       [  NUM_PORTS-1:0][1:0] rmw_rel_cnt;
  logic       [            1:0]      job_rel_cnt;
  logic                              job_done_valid;
  logic                              job_fail_valid;
  rmw_tag_t                          job_tag;
  logic       [            2:0]      close_valid;
  logic       [            2:0]      close_epoch;
  logic                              fwd_enable;
  logic                              key_epoch;
  logic                              shadow_live;
  kid_t                              shadow_kid;
  logic                              key_switch;
  logic                              kg_valid;
  wr_tag_t                           kg_tag;
  logic                              wdbf_req;
  wr_tag_t                           wdbf_wtag;
  rd_tag_t                           wdbf_rtag;
  logic       [  NUM_PORTS-1:0]      rd_fwd;
  logic       [  NUM_PORTS-1:0]      rd_rel;
  logic       [            1:0]      trk_err_valid;
  err_entry_t [            1:0]      trk_err;
  logic                              w_valid;
  wr_tag_t                           w_tag;
  line_idx_t                         w_line;
  line_data_t                        w_data;
  logic       [      MAC_W-1:0]      w_mac;
  logic                              w_ready;
  logic                              bank_stall_early;
  logic                              ds_err_valid;
  err_entry_t                        ds_err;

  ds_id_t                            m_awid;
  addr_t                             m_awaddr;
  logic       [  AXI_LEN_W-1:0]      m_awlen;
  logic       [ AXI_SIZE_W-1:0]      m_awsize;
  logic       [AXI_BURST_W-1:0]      m_awburst;
  logic                              m_awvalid;
  logic                              m_awready;
  line_data_t                        m_wdata;
  line_mask_t                        m_wstrb;
  logic                              m_wlast;
  logic       [      MAC_W-1:0]      m_wuser;
  logic                              m_wvalid;
  logic                              m_wready;
  ds_id_t                            m_bid;
  logic       [ AXI_RESP_W-1:0]      m_bresp;
  logic                              m_bvalid;
  logic                              m_bready;
  ds_id_t                            m_arid;
  addr_t                             m_araddr;
  logic       [  AXI_LEN_W-1:0]      m_arlen;
  logic       [ AXI_SIZE_W-1:0]      m_arsize;
  logic       [AXI_BURST_W-1:0]      m_arburst;
  logic                              m_arvalid;
  logic                              m_arready;
  ds_id_t                            m_rid;
  line_data_t                        m_rdata;
  logic       [      MAC_W-1:0]      m_ruser;
  logic       [ AXI_RESP_W-1:0]      m_rresp;
  logic                              m_rlast;
  logic                              m_rvalid;
  logic                              m_rready;

  ime_tracker u_tracker (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_rd_adm_valid(rd_adm_valid),
      .i_rd_adm_port(rd_adm_port),
      .i_rd_adm_line(rd_adm_line),
      .o_rd_adm_tag(rd_adm_tag),
      .i_wr_adm_valid(wr_adm_valid),
      .i_wr_adm_port(wr_adm_port),
      .i_wr_adm_line(wr_adm_line),
      .o_wr_adm_tag(wr_adm_tag),
      .o_rmw_adm_tag(rmw_adm_tag),
      .o_wr_pool_tag(wr_pool_tag),
      .i_fwd_enable(fwd_enable),
      .i_key_epoch(key_epoch),
      .i_shadow_live(shadow_live),
      .i_shadow_kid(shadow_kid),
      .i_switch(key_switch),
      .i_kg_valid(kg_valid),
      .i_kg_tag(kg_tag),
      .o_wdbf_req(wdbf_req),
      .o_wdbf_wtag(wdbf_wtag),
      .o_wdbf_rtag(wdbf_rtag),
      .o_rd_fwd(rd_fwd),
      .i_rt_start(rt_start),
      .i_rt_start_tag(rt_start_tag),
      .i_rt_valid(rt_valid),
      .i_rt_tag(rt_tag),
      .i_rt_ue(rt_ue),
      .i_wt_valid(wt_valid),
      .i_wt_tag(wt_tag),
      .i_wt_ue(wt_ue),
      .i_wt_pass(wt_pass),
      .o_rd_tweak_done(rd_tweak_done),
      .o_go_valid(go_valid),
      .o_go_tag(go_tag),
      .i_wk1_ue_valid(wk1_ue_valid),
      .i_wk1_ue_tag(wk1_ue_tag),
      .o_rmw_go(rmw_go),
      .i_fetch_valid(fetch_valid),
      .i_fetch_tag(fetch_tag),
      .i_fetch_line(fetch_line),
      .o_fetch_take(fetch_take),
      .i_rmw_fail_valid(rmw_fail_valid),
      .i_rmw_fail_tag(rmw_fail_tag),
      .i_rmw_fail_cause(rmw_fail_cause),
      .o_ar_valid(ar_valid),
      .o_ar_id(ar_id),
      .o_ar_addr(ar_addr),
      .i_ar_ready(ar_ready),
      .i_r_valid(r_valid),
      .i_r_id(r_id),
      .i_b_valid(b_valid),
      .i_b_id(b_id),
      .i_b_err(b_err),
      .o_rd_done_valid(rd_done_valid),
      .o_rd_done_tag(rd_done_tag),
      .o_rd_done_err(rd_done_err),
      .o_wr_done_valid(wr_done_valid),
      .o_wr_done_port(wr_done_port),
      .o_wr_done_bslot(wr_done_bslot),
      .o_wr_done_err(wr_done_err),
      .o_job_done_valid(job_done_valid),
      .o_job_fail_valid(job_fail_valid),
      .o_job_tag(job_tag),
      .i_rd_free_valid(rd_free_valid),
      .i_rd_free_tag(rd_free_tag),
      .o_rd_rel(rd_rel),
      .o_wr_rel_cnt(wr_rel_cnt),
      .o_rmw_rel_cnt(rmw_rel_cnt),
      .o_job_rel_cnt(job_rel_cnt),
      .o_close_valid(close_valid),
      .o_close_epoch(close_epoch),
      .o_err_valid(trk_err_valid),
      .o_err(trk_err)
  );

  ime_ds_port u_ds_port (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_ar_valid(ar_valid),
      .i_ar_id(ar_id),
      .i_ar_addr(ar_addr),
      .o_ar_ready(ar_ready),
      .i_w_valid(w_valid),
      .i_w_tag(w_tag),
      .i_w_line(w_line),
      .i_w_data(w_data),
      .i_w_mac(w_mac),
      .o_w_ready(w_ready),
      .o_m_awid(m_awid),
      .o_m_awaddr(m_awaddr),
      .o_m_awlen(m_awlen),
      .o_m_awsize(m_awsize),
      .o_m_awburst(m_awburst),
      .o_m_awvalid(m_awvalid),
      .i_m_awready(m_awready),
      .o_m_wdata(m_wdata),
      .o_m_wstrb(m_wstrb),
      .o_m_wlast(m_wlast),
      .o_m_wuser(m_wuser),
      .o_m_wvalid(m_wvalid),
      .i_m_wready(m_wready),
      .i_m_bid(m_bid),
      .i_m_bresp(m_bresp),
      .i_m_bvalid(m_bvalid),
      .o_m_bready(m_bready),
      .o_m_arid(m_arid),
      .o_m_araddr(m_araddr),
      .o_m_arlen(m_arlen),
      .o_m_arsize(m_arsize),
      .o_m_arburst(m_arburst),
      .o_m_arvalid(m_arvalid),
      .i_m_arready(m_arready),
      .i_m_rid(m_rid),
      .i_m_rdata(m_rdata),
      .i_m_ruser(m_ruser),
      .i_m_rresp(m_rresp),
      .i_m_rlast(m_rlast),
      .i_m_rvalid(m_rvalid),
      .o_m_rready(m_rready),
      .i_rd_tweak_done(rd_tweak_done),
      .i_bank_stall_early(bank_stall_early),
      .o_r_valid(r_valid),
      .o_r_id(r_id),
      .o_r_data(r_data),
      .o_r_mac(r_mac),
      .o_r_err(r_err),
      .o_b_valid(b_valid),
      .o_b_id(b_id),
      .o_b_err(b_err),
      .o_err_valid(ds_err_valid),
      .o_err(ds_err)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // SETTINGS
  // ---------------------------------------------------------------------------

  string test_name;
  int seed;
  int num_ops;
  int num_lines;
  int pct_read;
  int pct_write;
  int pct_adm_err;  // failed at the handshake
  int pct_noop;
  int pct_rmw;
  int pct_refill;  // RMW writes in a cycle the full RMW pool reopens
  int pct_job;  // re-key lines among the writes
  int pct_k2_ue;
  int pct_k1_ue;
  int pct_ds_err;
  int pct_stray;  // per thousand cycles
  int pct_stall;  // per thousand cycles
  int pct_ready;  // controller ready
  int pct_hold;  // controller holds back a due response
  int ctl_min;
  int ctl_max;
  int free_delay;
  int max_cycles;
  int cycle;
  bit admit_on;
  bit trace;
  bit sequential_lines;
  int num_kids;  // key IDs 1 to num_kids, 0 for any key ID
  bit fwd_on;
  int shadow_kid_set;  // key ID whose epoch-1 ops use the retiring key, -1 for none
  bit draining;  // no more strays, so that the last one is logged before the end

  // ---------------------------------------------------------------------------
  // OPS
  // ---------------------------------------------------------------------------

  // One record per line op, indexed by an op number in admission order (write first in a cycle)
  kind_e op_kind[MAX_OPS];
  int op_port[MAX_OPS];
  int op_line[MAX_OPS];
  kid_t op_kid[MAX_OPS];
  bit op_epoch[MAX_OPS];
  err_cause_e op_adm_err[MAX_OPS];
  bit op_noop[MAX_OPS];
  bit op_rmw[MAX_OPS];
  bit op_counted[MAX_OPS];
  int op_tag[MAX_OPS];
  int op_bslot[MAX_OPS];
  int op_admit[MAX_OPS];
  bit op_k2_ue[MAX_OPS];
  bit op_k1_ue[MAX_OPS];
  bit op_issued[MAX_OPS];
  bit op_ds_err[MAX_OPS];
  bit op_fetch_fail[MAX_OPS];  // RMW fetch error or R-K1D error
  int op_issue_at[MAX_OPS];
  int op_done_at[MAX_OPS];
  bit op_finished[MAX_OPS];  // no longer holds its line at the controller
  bit op_done[MAX_OPS];  // completion seen by the intake model
  int op_grant_at[MAX_OPS];  // go, RMW go or, for a read, its AR
  int op_finish_at[MAX_OPS];
  bit op_log_owed[MAX_OPS];
  bit op_logged[MAX_OPS];
  bit op_fetch_slverr[MAX_OPS];  // fetch answered with SLVERR whatever PCT_DS_ERR says
  bit op_free_due[MAX_OPS];
  bit op_job[MAX_OPS];  // re-key line: RMW tag, two tweak passes, ends to the job
  kid_t op_src_kid[MAX_OPS];
  bit op_pass_ue[MAX_OPS][2];
  int op_passes[MAX_OPS];
  bit op_hold_b[MAX_OPS];  // controller holds the op's B until the test clears this
  int op_fwd_w[MAX_OPS];  // youngest write-type op of a read's line at its lookup, -1 for none
  bit op_fwd[MAX_OPS];  // read forwarded
  int op_fwd_at[MAX_OPS];
  int op_kg_at[MAX_OPS];  // keys-good event of a host write
  int op_cpl_at[MAX_OPS];  // controller B seen by the tracker
  int op_done_seen[MAX_OPS];
  int op_log_seen[MAX_OPS];
  int op_rel_due[MAX_OPS];  // cycle its write tag is due back at the regulator
  int num_ops_made;
  int last_wtype[MAX_LINES];  // last write-type op admitted on each line

  int rd_tag_op[RD_TAGS];  // op holding each tag, -1 when free
  int wt_tag_op[WT_TAGS];
  int bslot_op[NUM_PORTS][BSLOTS];
  int line_ops[MAX_LINES][$];  // unfinished ops in admission order
  int last_ar_op[MAX_LINES][NUM_PORTS];

  // Regulator view of the pools
  int held_rd;
  int held_wr;
  int held_rmw;
  int wr_rel_late;  // releases seen last cycle, applied now as the regulator's registered flag does
  int rmw_rel_late;

  // Expected completions and log entries
  err_entry_t log_expect[$];
  int log_expect_op[$];  // op of each entry, -1 for a stray
  int close_expect[2];
  int close_seen[2];
  int errors_logged;
  int stray_sent;

  // Coverage
  int cov_reads_together;
  int cov_r_held;
  int cov_stray_r;
  int cov_stray_b;
  int cov_two_wr_done;
  int cov_ar_stall;
  int cov_rel_two;
  int cov_wr_refill;  // write tag taken in the first cycle the release allows
  int cov_rmw_refill;
  bit wr_reopen;
  bit rmw_reopen;
  int cov_rmw_written;
  int cov_rmw_fetch_fail;
  int cov_job_done;
  int cov_job_ds_wr;
  int cov_job_fail;
  int cov_job_k2_both;  // both tweak passes of one line carried a bad k2
  int cov_job_log_dst;  // entries of re-key lines that name DST
  int cov_fwd;  // reads forwarded
  int cov_fwd_k2_ue;  // forwarded reads with a bad k2 word
  int cov_fwd_either;  // reads whose lookup met a keys-good event or a B in its window
  int cov_fwd_shadow;  // reads kept from forwarding by the retiring key only
  int cov_rd_held;  // read tag releases held for a tweak in the pipe
  int cov_rel_owed;  // regulator read releases owed to a later cycle
  int jobs_made;
  int job_ends;
  int jobs_released;
  int reads_done;
  int dropped_by_reset;
  int writes_done;

  // Directed admissions, one op per cycle, all to plan_line
  typedef struct {
    kind_e kind;
    bit rmw;
    bit fetch_err;
    bit refill;
    int line;  // -1 for plan_line
    int kid;  // -1 for the op number plus one
    bit hold_b;
  } plan_t;
  plan_t plan[$];
  int plan_line;
  int plan_ops[$];
  int dir_rd_at = -1;  // directed read admission
  int dir_rd_line;
  int dir_rd_kid;
  int dir_rd_op;
  int failed_rmw = -1;
  int refill_rmw = -1;  // RMW that can only take the failed RMW's tag
  bit check_rmw_free;  // needs one log entry value per op
  int rmw_free_owed[NUM_PORTS];  // RMW ops whose completion and log entry are out
  int rmw_released;
  int rmw_taken[NUM_PORTS];  // host RMWs admitted with a tag, per port
  int rmw_given[NUM_PORTS];  // RMW tag releases counted to the port

  function automatic void fail_test(string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, "TEST FAILED: %s", reason);
  endfunction

  function automatic addr_t line_addr(int line);
    return {line_idx_t'(line) ^ line_idx_t'(34'h2_0000_0000), LINE_OFS_W'(0)};
  endfunction

  function automatic line_idx_t line_index(int line);
    return line_idx_t'(line) ^ line_idx_t'(34'h2_0000_0000);
  endfunction

  function automatic int line_of_addr(addr_t addr);
    return int'(addr[ADDR_W-1:LINE_OFS_W] ^ line_idx_t'(34'h2_0000_0000));
  endfunction

  function automatic line_data_t op_data(int op);
    return {16{32'(op)}};
  endfunction

  // User bits differ between the W beat and the R beat of one op, and from its data
  function automatic logic [MAC_W-1:0] op_mac(int op, bit r_beat);
    return MAC_W'(op) * MAC_W'(32'h9E37_79B1) ^ (r_beat ? MAC_W'(32'hA5A5_5A5A) : MAC_W'(32'h0F0F_F0F0));
  endfunction

  // A re-key line's entry names SRC, or DST (op_kid) where the word or transfer that failed is DST's
  function automatic void expect_log(int op, err_cause_e cause, bit dst_key = 1'b0);
    err_entry_t entry;
    entry.addr  = line_addr(op_line[op]);
    entry.kid   = (op_job[op] && !dst_key) ? op_src_kid[op] : op_kid[op];
    if (op_job[op] && dst_key) cov_job_log_dst++;
    entry.port  = op_job[op] ? 1'b0 : op_port[op][0];
    entry.write = (op_kind[op] == KIND_WRITE);
    entry.rekey = op_job[op];
    entry.cause = cause;
    log_expect.push_back(entry);
    log_expect_op.push_back(op);
    op_log_owed[op] = 1'b1;
  endfunction

  function automatic void expect_stray(bit write);
    log_expect.push_back('{addr: '0, kid: '0, port: 1'b0, write: write, rekey: 1'b0, cause: ERR_STRAY});
    log_expect_op.push_back(-1);
  endfunction

  // An RMW tag may go back to the pool once its op's completion and log entry are out
  function automatic void rmw_free_check(int op);
    if (!op_rmw[op] || op_job[op] || op_free_due[op] || !op_done[op]) return;
    if (op_log_owed[op] && !op_logged[op]) return;
    op_free_due[op] = 1'b1;
    rmw_free_owed[op_port[op]]++;
  endfunction

  function automatic void see_log(err_entry_t entry);
    foreach (log_expect[i]) begin
      if (log_expect[i] == entry) begin
        int op;
        op = log_expect_op[i];
        log_expect.delete(i);
        log_expect_op.delete(i);
        errors_logged++;
        if (op >= 0) begin
          op_logged[op] = 1'b1;
          op_log_seen[op] = cycle;
          rmw_free_check(op);
          write_release_check(op);
        end
        return;
      end
    end
    fail_test($sformatf(
              "unexpected log entry addr %h kid %0d port %0d write %0d cause %s",
              entry.addr,
              entry.kid,
              entry.port,
              entry.write,
              entry.cause.name()
              ));
  endfunction

  // Op leaves its line for ordering purposes
  function automatic void finish(int op);
    int line;
    if (op_finished[op]) return;
    op_finished[op] = 1'b1;
    op_finish_at[op] = cycle;
    line = op_line[op];
    foreach (line_ops[line][i]) begin
      if (line_ops[line][i] == op) begin
        line_ops[line].delete(i);
        break;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // ORDER AT THE CONTROLLER
  // ---------------------------------------------------------------------------

  // A write reaches the controller only with nothing older on its line, a read only with no older
  // write. Reads of one line and port leave in admission order.
  function automatic void check_issue(int op);
    int line;
    int reads;
    line  = op_line[op];
    reads = 0;
    foreach (line_ops[line][i]) begin
      int other;
      other = line_ops[line][i];
      if (other == op) break;
      if (op_kind[op] == KIND_WRITE || op_kind[other] == KIND_WRITE) begin
        fail_test($sformatf(
                  "op %0d issued to line %0d while older op %0d is in flight", op, line, other));
      end
      if (op_issued[other]) reads++;
    end
    if (reads > 0) cov_reads_together++;
    if (op_kind[op] == KIND_READ) begin
      if (last_ar_op[line][op_port[op]] > op) begin
        fail_test($sformatf(
                  "read op %0d issued after younger op %0d of its line and port",
                  op,
                  last_ar_op[line][op_port[op]]
                  ));
      end
      last_ar_op[line][op_port[op]] = op;
    end
    op_issued[op]   = 1'b1;
    op_issue_at[op] = cycle;
    if (op_kind[op] == KIND_READ) op_grant_at[op] = cycle;
  endfunction

  // ---------------------------------------------------------------------------
  // ADMISSION MODEL
  // ---------------------------------------------------------------------------

  int tweak_rd_at  [int];  // cycle -> op with a read tweak result
  int tweak_wr_at  [int];
  int start_at     [int];
  bit tweak_busy_rd[int];
  bit tweak_busy_wr[int];
  int bslot_free   [NUM_PORTS]                                    [$];

  int tweak_wr_pass[int];  // cycle -> pass of a re-key line leaving then
  bit job_block;  // a re-key line took this cycle's write admission slot

  function automatic int tweak_exit(bit write, bit xts256, int from = cycle);
    int early;
    int late;
    early = from + TWEAK_EARLY;
    late  = from + TWEAK_LATE;
    if (write) begin
      if (!xts256 && !tweak_busy_wr.exists(early)) begin
        tweak_busy_wr[early] = 1'b1;
        return early;
      end
      tweak_busy_wr[late] = 1'b1;
      return late;
    end
    if (!xts256 && !tweak_busy_rd.exists(early)) begin
      tweak_busy_rd[early] = 1'b1;
      return early;
    end
    tweak_busy_rd[late] = 1'b1;
    return late;
  endfunction

  function automatic err_cause_e random_adm_err();
    case ($urandom % 3)
      0: return ERR_KID_INVALID;
      1: return ERR_KID_RANGE;
      default: return ERR_UNSUPPORTED;
    endcase
  endfunction

  int force_line = -1;  // line and key ID of a directed read
  int force_kid;

  function automatic int new_op(kind_e kind);
    int op;
    op = num_ops_made++;
    op_kind[op] = kind;
    op_port[op] = $urandom % NUM_PORTS;
    op_line[op] = sequential_lines ? op % num_lines : $urandom % num_lines;
    op_kid[op] = kid_t'($urandom);
    op_epoch[op] = 1'($urandom);
    op_adm_err[op] = (($urandom % 100) < pct_adm_err) ? random_adm_err() : ERR_NONE;
    op_noop[op] = 1'b0;
    op_rmw[op] = 1'b0;
    op_counted[op] = 1'b1;
    op_admit[op] = cycle;
    op_k2_ue[op] = 1'b0;
    op_k1_ue[op] = 1'b0;
    op_issued[op] = 1'b0;
    op_ds_err[op] = 1'b0;
    op_fetch_fail[op] = 1'b0;
    op_finished[op] = 1'b0;
    op_done[op] = 1'b0;
    op_tag[op] = -1;
    op_bslot[op] = -1;
    op_grant_at[op] = -1;
    op_finish_at[op] = -1;
    op_log_owed[op] = 1'b0;
    op_logged[op] = 1'b0;
    op_fetch_slverr[op] = 1'b0;
    op_free_due[op] = 1'b0;
    op_job[op] = 1'b0;
    op_src_kid[op] = op_kid[op];
    op_pass_ue[op] = '{1'b0, 1'b0};
    op_passes[op] = 0;
    op_hold_b[op] = 1'b0;
    op_fwd_w[op] = -1;
    op_fwd[op] = 1'b0;
    op_fwd_at[op] = -1;
    op_kg_at[op] = -1;
    op_cpl_at[op] = -1;
    op_done_seen[op] = -1;
    op_log_seen[op] = -1;
    op_rel_due[op] = -1;
    if (num_kids > 0) op_kid[op] = kid_t'(1 + $urandom % num_kids);
    if (force_line >= 0) begin
      op_line[op] = force_line;
      op_kid[op]  = kid_t'(force_kid);
    end else if (plan.size() != 0) begin
      op_line[op] = plan[0].line >= 0 ? plan[0].line : plan_line;
      op_kid[op]  = kid_t'(plan[0].kid >= 0 ? plan[0].kid : op + 1);
      op_hold_b[op] = plan[0].hold_b;
      if (plan[0].rmw) op_port[op] = 1;
      op_fetch_slverr[op] = plan[0].fetch_err;
    end
    return op;
  endfunction

  int last_write_op;

  // A re-key line comes from port 0 without a B slot, fetches under SRC and writes under kid. Its
  // second tweak pass takes the next cycle's write admission slot.
  function automatic void admit_job();
    int op;
    bit xts256;
    if (held_rmw >= RMW_TAGS) return;
    op = new_op(KIND_WRITE);
    op_job[op] = 1'b1;
    op_port[op] = 0;
    op_src_kid[op] = kid_t'($urandom);
    op_adm_err[op] = ERR_NONE;
    op_rmw[op] = 1'b1;
    last_write_op = op;
    jobs_made++;
    job_block = 1'b1;

    wr_adm_valid = 1'b1;
    wr_adm_port = 1'b0;
    wr_adm_line = '0;
    wr_adm_line.line = line_index(op_line[op]);
    wr_adm_line.kid = op_kid[op];
    wr_adm_line.cipher = CIPH_XTS128;
    wr_adm_line.epoch = op_epoch[op];
    wr_adm_line.counted = 1'b1;
    wr_adm_line.rmw = 1'b1;
    wr_adm_line.job = 1'b1;
    wr_adm_line.src_kid = op_src_kid[op];
    wr_adm_line.src_cipher = CIPH_XTS256;
    wr_adm_line.src_epoch = op_epoch[op];

    held_rmw++;
    if (rmw_reopen) cov_rmw_refill++;
    line_ops[op_line[op]].push_back(op);
    last_wtype[op_line[op]] = op;
    for (int pass = 0; pass < 2; pass++) begin
      int at;
      op_pass_ue[op][pass] = ($urandom % 100) < pct_k2_ue;
      xts256 = 1'($urandom);
      at = tweak_exit(1'b1, xts256, cycle + pass);
      tweak_wr_at[at] = op;
      tweak_wr_pass[at] = pass;
    end
    op_k2_ue[op] = op_pass_ue[op][0] || op_pass_ue[op][1];
    if (op_k2_ue[op]) begin
      expect_log(op, ERR_KEY_UE, !op_pass_ue[op][0]);
      close_expect[op_epoch[op]]++;
    end
  endfunction

  // Write admission, driven before the read of the same cycle
  function automatic void admit_write();
    int op;
    bit xts256;
    // No draw without re-key lines, so that the other tests keep their stimulus
    if (pct_job > 0 && plan.size() == 0) begin
      if (($urandom % 100) < pct_job) begin
        admit_job();
        return;
      end
    end
    op = new_op(KIND_WRITE);
    if (bslot_free[op_port[op]].size() == 0) begin
      num_ops_made--;
      return;
    end
    last_write_op = op;
    if (op_adm_err[op] == ERR_NONE) begin
      op_noop[op] = ($urandom % 100) < pct_noop;
      op_rmw[op]  = !op_noop[op] && (($urandom % 100) < pct_rmw);
      if (plan.size() != 0) op_rmw[op] = plan[0].rmw;
    end

    // A cycle in which the full RMW pool reopens is rare, so a test that must admit an RMW in it
    // raises the odds there. No draw without PCT_REFILL, so that the other tests keep their
    // stimulus. The draw has its own if, because Verilator draws a $urandom on the right of && in a
    // function even when the left is false.
    if (pct_refill > 0 && plan.size() == 0 && rmw_reopen) begin
      if (($urandom % 100) < pct_refill) begin
        op_adm_err[op] = ERR_NONE;
        op_noop[op] = 1'b0;
        op_rmw[op] = 1'b1;
      end
    end

    if (op_adm_err[op] != ERR_NONE || op_noop[op]) op_counted[op] = 1'($urandom);
    if (op_adm_err[op] == ERR_NONE && !op_noop[op]) begin
      if (op_rmw[op] ? held_rmw >= RMW_TAGS : held_wr >= WR_TAGS) begin
        num_ops_made--;
        return;
      end
    end
    op_bslot[op] = bslot_free[op_port[op]].pop_front();
    bslot_op[op_port[op]][op_bslot[op]] = op;

    wr_adm_valid = 1'b1;
    wr_adm_port = op_port[op][0];
    wr_adm_line = '0;
    wr_adm_line.line = line_index(op_line[op]);
    wr_adm_line.kid = op_kid[op];
    wr_adm_line.cipher = CIPH_XTS128;
    wr_adm_line.epoch = op_epoch[op];
    wr_adm_line.err = op_adm_err[op];
    wr_adm_line.counted = op_counted[op];
    wr_adm_line.rmw = op_rmw[op];
    wr_adm_line.noop = op_noop[op];
    wr_adm_line.bslot = bslot_t'(op_bslot[op]);

    // Expected outcome
    if (op_adm_err[op] != ERR_NONE) begin
      expect_log(op, op_adm_err[op]);
      if (op_counted[op]) close_expect[op_epoch[op]]++;
    end else if (op_noop[op]) begin
      if (op_counted[op]) close_expect[op_epoch[op]]++;
    end else begin
      if (op_rmw[op]) held_rmw++;
      else held_wr++;
      if (op_rmw[op] && rmw_reopen) cov_rmw_refill++;
      if (!op_rmw[op] && wr_reopen) cov_wr_refill++;
      line_ops[op_line[op]].push_back(op);
      last_wtype[op_line[op]] = op;
      op_k2_ue[op] = ($urandom % 100) < pct_k2_ue;
      op_k1_ue[op] = !op_rmw[op] && !op_k2_ue[op] && (($urandom % 100) < pct_k1_ue);
      xts256 = 1'($urandom);
      tweak_wr_at[tweak_exit(1'b1, xts256)] = op;
      if (op_k2_ue[op] || op_k1_ue[op]) expect_log(op, ERR_KEY_UE);
      if (op_k2_ue[op]) close_expect[op_epoch[op]]++;
    end
  endfunction

  function automatic void admit_read();
    int op;
    bit xts256;
    if (held_rd >= RD_TAGS) return;
    op = new_op(KIND_READ);
    held_rd++;
    rd_adm_valid = 1'b1;
    rd_adm_port = op_port[op][0];
    rd_adm_line = '0;
    rd_adm_line.line = line_index(op_line[op]);
    rd_adm_line.kid = op_kid[op];
    rd_adm_line.cipher = CIPH_XTS256;
    rd_adm_line.epoch = op_epoch[op];
    rd_adm_line.err = op_adm_err[op];
    if (op_adm_err[op] != ERR_NONE) begin
      expect_log(op, op_adm_err[op]);
    end else begin
      line_ops[op_line[op]].push_back(op);
      op_fwd_w[op] = last_wtype[op_line[op]];
      fwd_resolve_at[cycle+FWD_OUTCOME] = op;
      op_k2_ue[op] = ($urandom % 100) < pct_k2_ue;
      xts256 = 1'($urandom);
      tweak_rd_at[tweak_exit(1'b0, xts256)] = op;
      if (!op_k2_ue[op]) start_at[cycle+START_AT] = op;
      if (op_k2_ue[op]) begin
        expect_log(op, ERR_KEY_UE);
        close_expect[op_epoch[op]]++;
      end
    end
  endfunction

  function automatic void admit_planned();
    int made;
    int op;

    // The refill waits for the line to wake, so that a line left locked fails on the lock bound
    // and not on a CAM assertion when the stale tag is inserted again.
    if (plan[0].refill && op_grant_at[plan_ops[1]] < 0) return;

    made = num_ops_made;
    if (plan[0].kind == KIND_WRITE) admit_write();
    else admit_read();
    if (num_ops_made == made) return;
    op = num_ops_made - 1;
    if (plan[0].fetch_err) failed_rmw = op;
    if (plan[0].refill) refill_rmw = op;
    plan_ops.push_back(op);
    void'(plan.pop_front());
  endfunction

  // ---------------------------------------------------------------------------
  // WRITE LANE MODEL
  // ---------------------------------------------------------------------------

  bit wl_go      [WT_TAGS];
  bit wl_tweak_ok[WT_TAGS];
  int wl_exit_at [int];  // cycle -> write tag leaving the lanes
  int wl_out     [      $];
  int wl_ue      [      $];
  bit wl_entered [WT_TAGS];

  // RMW ENGINE MODEL
  bit rmw_fetched    [WT_TAGS];
  bit rmw_merged     [WT_TAGS];
  int fetch_done_at  [int];  // cycle -> RMW write-side index with its fetched line
  int rmw_fail_queue [$];
  int fetch_cur = -1;
  bit op_fetch_k1_ue [MAX_OPS];

  function automatic void lanes_write();
    // Go and tweak
    for (int i = 0; i < 2; i++) begin
      if (go_valid[i]) begin
        int op;
        op = wt_tag_op[go_tag[i]];
        if (op < 0 || op_kind[op] != KIND_WRITE || op_rmw[op])
          fail_test($sformatf("go for idle tag %0d", go_tag[i]));
        if (wl_go[go_tag[i]]) fail_test($sformatf("second go for tag %0d", go_tag[i]));
        wl_go[go_tag[i]] = 1'b1;
        op_grant_at[op]  = cycle;
      end
    end
    if (go_valid == 2'b11) cov_two_wr_done++;

    // One lane entry per cycle
    for (int t = 0; t < WT_TAGS; t++) begin
      if ((t < WR_TAGS ? wl_go[t] && wl_tweak_ok[t] : rmw_merged[t]) && !wl_entered[t]) begin
        wl_entered[t] = 1'b1;
        wl_exit_at[cycle+LANE_WRITE] = t;
        if (t < WR_TAGS && !op_k1_ue[wt_tag_op[t]]) kg_due[cycle+KG_DELAY] = t;
        break;
      end
    end
    if (wl_exit_at.exists(cycle)) begin
      int t;
      t = wl_exit_at[cycle];
      if (op_k1_ue[wt_tag_op[t]]) wl_ue.push_back(t);
      else wl_out.push_back(t);
      wl_exit_at.delete(cycle);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // CONTROLLER MODEL
  // ---------------------------------------------------------------------------

  typedef struct {
    ds_id_t                id;
    int                    at;
    logic [AXI_RESP_W-1:0] resp;
    int                    op;
  } response_t;

  response_t  ctl_r       [$];
  response_t  ctl_b       [$];
  int         ctl_aw      [$];  // ops whose AW was taken, waiting for W
  line_data_t ctl_w       [$];
  logic [MAC_W-1:0] ctl_wuser[$];
  int         ctl_aw_seen;
  int         ctl_w_seen;

  function automatic int latency();
    return ctl_min + ($urandom % (ctl_max - ctl_min + 1));
  endfunction

  function automatic logic [AXI_RESP_W-1:0] response();
    return (($urandom % 100) < pct_ds_err) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
  endfunction

  // ---------------------------------------------------------------------------
  // INTAKE MODEL
  // ---------------------------------------------------------------------------

  int read_done_at[int];  // cycle -> read tag completed by the lane model
  int free_queue  [NUM_PORTS]                                             [$];
  int free_at     [  RD_TAGS];

  function automatic void read_completed(int tag, bit err, bit by_tracker);
    int op;
    op = rd_tag_op[tag];
    if (op < 0) fail_test($sformatf("read completion for idle tag %0d", tag));
    if (op_done[op]) fail_test($sformatf("read op %0d completed twice", op));
    op_done[op] = 1'b1;
    reads_done++;
    if (by_tracker) begin
      if (op_fwd[op] && !op_k2_ue[op]) begin
        if (err) fail_test($sformatf("forwarded read op %0d completed with an error", op));
      end else begin
        if (op_adm_err[op] == ERR_NONE && !op_k2_ue[op]) begin
          fail_test($sformatf("tracker completed read op %0d, which did not fail", op));
        end
        if (!err) fail_test("tracker read completion without error");
      end
      finish(op);
    end
    free_at[tag] = cycle + 1 + ($urandom % (free_delay + 1));
    free_queue[op_port[op]].push_back(tag);
  endfunction

  function automatic void write_completed(int port, int bslot, bit err);
    int op;
    bit want_err;
    op = bslot_op[port][bslot];
    if (op < 0) fail_test($sformatf("write completion for idle slot %0d of port %0d", bslot, port));
    if (op_done[op]) fail_test($sformatf("write op %0d completed twice", op));
    want_err = op_adm_err[op] != ERR_NONE || op_fetch_fail[op] || op_k1_ue[op] || op_k2_ue[op] ||
        op_ds_err[op];
    if (op_fetch_fail[op] && !op_finished[op]) begin
      fail_test($sformatf("RMW op %0d completed before its failure", op));
    end
    if (!want_err && !op_noop[op] && !op_issued[op]) begin
      fail_test($sformatf("write op %0d completed before it was written", op));
    end
    if (op_issued[op] && !op_finished[op])
      fail_test($sformatf("write op %0d completed before its B", op));
    if (err != want_err) begin
      fail_test($sformatf("write op %0d completed with err %0d", op, err));
    end
    op_done[op] = 1'b1;
    op_done_at[op] = cycle;
    op_done_seen[op] = cycle;
    writes_done++;
    finish(op);
    rmw_free_check(op);
    write_release_check(op);
    bslot_op[port][bslot] = -1;
    bslot_free[port].push_back(bslot);
    if (op_tag[op] >= 0) wt_tag_op[op_tag[op]] = -1;
  endfunction

  // Ends of re-key lines come from the tracker, one per cycle, never to an intake
  // A DS_WR on the job's write fails the line like a failed fetch
  function automatic void job_completed(int tag, bit done);
    int op;
    bit failed;
    if (done && job_fail_valid) fail_test("re-key line done and failed in one cycle");
    if (tag >= RMW_TAGS) fail_test("re-key line end outside the RMW tags");
    op = wt_tag_op[WR_TAGS+tag];
    if (op < 0 || !op_job[op]) fail_test($sformatf("re-key line end for RMW tag %0d", tag));
    if (op_done[op]) fail_test($sformatf("re-key op %0d ended twice", op));
    failed = op_k2_ue[op] || op_fetch_fail[op] || op_k1_ue[op] || op_ds_err[op];
    if (done == failed) fail_test($sformatf("re-key op %0d ended done %0d, failed %0d", op, done, failed));
    if (!op_finished[op]) fail_test($sformatf("re-key op %0d ended before it left its line", op));
    if (done) begin
      if (!op_issued[op]) fail_test($sformatf("re-key op %0d done before it was written", op));
      cov_job_done++;
    end else begin
      cov_job_fail++;
      if (op_ds_err[op] && !op_fetch_fail[op]) cov_job_ds_wr++;
    end
    if (trace) $display("%0d: re-key op %0d tag %0d ended, done %0d", cycle, op, tag, done);
    op_done[op] = 1'b1;
    op_done_at[op] = cycle;
    writes_done++;
    job_ends++;
    wt_tag_op[op_tag[op]] = -1;
  endfunction

  // ---------------------------------------------------------------------------
  // FORWARDING MODEL
  // ---------------------------------------------------------------------------

  // A read is forwarded when the youngest write-type op of its line is a host write that the
  // CAM still holds, whose keys-good event came before the lookup, under the read's key ID, with
  // neither op on the retiring key and forwarding on. A keys-good event or a controller B within
  // FWD_WINDOW cycles of the lookup may count either way, because where the CAM puts the cut is
  // its own pipeline's business. Everything after the outcome is exact.
  int fwd_resolve_at[int];  // cycle -> read whose outcome is due
  int notice_due[int];  // cycle -> forwarded read whose OKAY notice is due
  int close2_due[int];  // cycle -> epoch of a forwarded read's close
  int kg_due[int];  // cycle -> write tag of a keys-good event
  int wr_rel_due[NUM_PORTS][int];  // cycle -> write tags due back at the regulator
  bit rd_in_pipe[RD_TAGS];  // tweak of the tag's read not yet out
  int rd_held_port[RD_TAGS];  // intake release held for the tweak, -1 for none
  int rd_rel_new[NUM_PORTS];  // pool releases of this cycle
  int rd_rel_late[NUM_PORTS];  // held releases, in the pool a cycle after the tweak exit
  int rd_rel_late_prev[NUM_PORTS];
  int rd_rel_owed[NUM_PORTS];
  int rd_rel_out[NUM_PORTS];  // regulator release due next cycle
  int rt_now_tag = -1;  // read tag whose tweak leaves in this cycle

  function automatic bit uses_shadow(int op);
    return shadow_kid_set >= 0 && int'(op_kid[op]) == shadow_kid_set && op_epoch[op];
  endfunction

  function automatic void resolve_forward();
    int r;
    int w;
    int at;
    bit static_ok;
    bit must_not;
    bit must;
    bit seen;
    if (wdbf_req && !fwd_resolve_at.exists(cycle)) fail_test("WDB-F request without a lookup due");
    if (!fwd_resolve_at.exists(cycle)) return;
    r = fwd_resolve_at[cycle];
    fwd_resolve_at.delete(cycle);
    w = op_fwd_w[r];
    at = op_admit[r];
    static_ok = fwd_on && w >= 0 && !op_rmw[w] && !op_job[w] && op_kid[w] == op_kid[r];
    if (static_ok && (uses_shadow(w) || uses_shadow(r))) begin
      static_ok = 1'b0;
      if (op_kg_at[w] >= 0 && op_kg_at[w] <= at - FWD_WINDOW && op_cpl_at[w] < 0) cov_fwd_shadow++;
    end
    must_not = !static_ok || op_kg_at[w] < 0 || op_kg_at[w] >= at + FWD_OUTCOME ||
        (op_cpl_at[w] >= 0 && op_cpl_at[w] <= at - FWD_WINDOW);
    must = !must_not && op_kg_at[w] <= at - FWD_WINDOW &&
        (op_cpl_at[w] < 0 || op_cpl_at[w] >= at + FWD_OUTCOME);
    if (!must && !must_not) cov_fwd_either++;
    seen = wdbf_req && int'(wdbf_rtag) == op_tag[r];
    if (wdbf_req && !seen) fail_test($sformatf("WDB-F request for read tag %0d, read %0d due", wdbf_rtag, r));
    if (must && !seen) begin
      fail_test($sformatf("read op %0d not forwarded from write op %0d (keys good %0d, B %0d)", r,
                          w, op_kg_at[w], op_cpl_at[w]));
    end
    if (must_not && seen) fail_test($sformatf("read op %0d forwarded against the rules", r));
    if (!seen) return;
    if (int'(wdbf_wtag) != op_tag[w]) begin
      fail_test($sformatf("read op %0d forwarded from write tag %0d, not %0d of op %0d", r, wdbf_wtag,
                          op_tag[w], w));
    end
    if (trace) $display("%0d: read op %0d forwarded from write op %0d", cycle, r, w);
    op_fwd[r] = 1'b1;
    op_fwd_at[r] = cycle;
    finish(r);
    cov_fwd++;
    if (op_k2_ue[r]) begin
      cov_fwd_k2_ue++;
    end else begin
      notice_due[cycle+FWD_NOTICE] = r;
      close2_due[cycle+1] = int'(op_epoch[r]);
      close_expect[op_epoch[r]]++;
    end
  endfunction

  // The ready notice, its counter pulse and the third close come in exactly their cycles
  function automatic void check_forward_outputs();
    logic [NUM_PORTS-1:0] want_fwd;
    want_fwd = '0;
    if (notice_due.exists(cycle)) begin
      int r;
      r = notice_due[cycle];
      if (!rd_done_valid || int'(rd_done_tag) != op_tag[r] || rd_done_err) begin
        fail_test($sformatf("OKAY notice of forwarded read op %0d missing", r));
      end
      want_fwd[op_port[r]] = 1'b1;
      notice_due.delete(cycle);
    end
    if (rd_fwd != want_fwd) fail_test($sformatf("PORTn_RD_FWD pulses %b, expected %b", rd_fwd, want_fwd));
    if (close_valid[2] != close2_due.exists(cycle)) fail_test("third close in the wrong cycle");
    if (close2_due.exists(cycle)) begin
      if (int'(close_epoch[2]) != close2_due[cycle]) fail_test("third close with the wrong epoch");
      close2_due.delete(cycle);
    end
  endfunction

  // A write tag is due back at the regulator WR_TAG_HOLD cycles after both its completion and its
  // log entry are out
  function automatic void write_release_check(int op);
    int due;
    if (op_kind[op] != KIND_WRITE || op_tag[op] < 0 || op_rmw[op] || op_rel_due[op] >= 0) return;
    if (!op_done[op]) return;
    if (op_log_owed[op] && !op_logged[op]) return;
    due = (op_log_seen[op] > op_done_seen[op] ? op_log_seen[op] : op_done_seen[op]) + WR_TAG_HOLD;
    op_rel_due[op] = due;
    if (trace) $display("%0d: write op %0d tag %0d due back in %0d (done %0d, log %0d)", cycle, op, op_tag[op], due, op_done_seen[op], op_log_seen[op]);
    if (!wr_rel_due[op_port[op]].exists(due)) wr_rel_due[op_port[op]][due] = 0;
    wr_rel_due[op_port[op]][due]++;
  endfunction

  function automatic void check_write_releases();
    for (int p = 0; p < NUM_PORTS; p++) begin
      int want;
      want = wr_rel_due[p].exists(cycle) ? wr_rel_due[p][cycle] : 0;
      if (int'(wr_rel_cnt[p]) != want) begin
        fail_test($sformatf("%0d write tags of port %0d released, expected %0d", wr_rel_cnt[p], p,
                            want));
      end
      wr_rel_due[p].delete(cycle);
    end
  endfunction

  // A read tag goes back once its intake has released it and its tweak has left the pipe, a held
  // one in the cycle after the exit. The regulator hears of it in the cycle after the pool, one
  // release per port and cycle.
  function automatic void check_read_releases();
    for (int p = 0; p < NUM_PORTS; p++) begin
      int total;
      if (int'(rd_rel[p]) != rd_rel_out[p]) begin
        fail_test($sformatf("read release of port %0d is %0d, expected %0d", p, rd_rel[p],
                            rd_rel_out[p]));
      end
      held_rd -= int'(rd_rel[p]);
      total = rd_rel_owed[p] + rd_rel_new[p] + rd_rel_late_prev[p];
      if (total > 1) cov_rel_owed++;
      rd_rel_out[p] = (total != 0);
      rd_rel_owed[p] = total - rd_rel_out[p];
      rd_rel_late_prev[p] = rd_rel_late[p];
      rd_rel_late[p] = 0;
      rd_rel_new[p] = 0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // CYCLE
  // ---------------------------------------------------------------------------

  int stall_left;
  int stall_gap;

  function automatic void step();
    // Registered outputs of this cycle
    if (b_valid && b_id[DS_ID_W-1-:DS_KIND_W] == DS_KIND_WRITE) begin
      int op;
      op = wt_tag_op[int'(b_id[DS_TAG_W-1:0])];
      if (op >= 0) op_cpl_at[op] = cycle;
    end
    lanes_write();
    if (rd_done_valid) read_completed(rd_done_tag, rd_done_err, 1'b1);
    for (int i = 0; i < 2; i++) begin
      if (wr_done_valid[i]) write_completed(wr_done_port[i], wr_done_bslot[i], wr_done_err[i]);
    end
    for (int i = 0; i < 2; i++) begin
      if (trk_err_valid[i]) begin
        if (trk_err[i].write != (i == 1)) fail_test("log entry on the wrong port");
        see_log(trk_err[i]);
      end
      if (close_valid[i]) close_seen[close_epoch[i]]++;
    end
    if (close_valid[2]) close_seen[close_epoch[2]]++;
    resolve_forward();
    check_forward_outputs();
    check_write_releases();
    if (ds_err_valid) see_log(ds_err);
    if (job_done_valid || job_fail_valid) job_completed(int'(job_tag), job_done_valid);
    wr_reopen = held_wr >= WR_TAGS && wr_rel_late != 0;
    rmw_reopen = held_rmw >= RMW_TAGS && rmw_rel_late != 0;
    held_wr -= wr_rel_late;
    held_rmw -= rmw_rel_late;
    wr_rel_late = 0;
    rmw_rel_late = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (check_rmw_free && int'(rmw_rel_cnt[p]) > rmw_free_owed[p]) begin
        fail_test($sformatf(
                  "%0d RMW tags of port %0d back in the pool, but only %0d RMW ops are completed and logged",
                  rmw_rel_cnt[p],
                  p,
                  rmw_free_owed[p]
                  ));
      end
      rmw_free_owed[p] -= int'(rmw_rel_cnt[p]);
      rmw_released += int'(rmw_rel_cnt[p]);
      rmw_given[p] += int'(rmw_rel_cnt[p]);
      wr_rel_late += int'(wr_rel_cnt[p]);
      rmw_rel_late += int'(rmw_rel_cnt[p]);
      if (wr_rel_cnt[p] > 1) cov_rel_two++;
    end
    jobs_released += int'(job_rel_cnt);
    rmw_rel_late += int'(job_rel_cnt);
    if (jobs_released > job_ends) fail_test("RMW tag of a re-key line released before its end");
    if (held_wr < 0 || held_rmw < 0) fail_test("more tags released than held");

    // Tracker and downstream port to the read lanes
    if (r_valid && r_id[DS_ID_W-1-:DS_KIND_W] == DS_KIND_RMW) begin
      int tag;
      tag = WR_TAGS + int'(r_id[RMW_TAG_W-1:0]);
      if (wt_tag_op[tag] < 0 || r_data != op_data(wt_tag_op[tag])) fail_test("fetch data is wrong");
      if (r_mac != op_mac(wt_tag_op[tag], 1'b1)) fail_test("fetch RUSER is wrong");
      if (r_err != op_ds_err[wt_tag_op[tag]]) fail_test("fetch error flag is wrong");
      fetch_done_at[cycle+LANE_READ] = tag;
    end else if (r_valid) begin
      int tag;
      tag = int'(r_id[RD_TAG_W-1:0]);
      if (!rd_tweak_done[tag]) fail_test("R beat passed on before its tweak");
      if (rd_tag_op[tag] < 0 || r_data != op_data(rd_tag_op[tag])) fail_test("R data is wrong");
      if (r_mac != op_mac(rd_tag_op[tag], 1'b1)) fail_test("R RUSER is wrong");
      if (r_err != op_ds_err[rd_tag_op[tag]]) fail_test("R error flag is wrong");
      read_done_at[cycle+LANE_READ] = tag;
    end
    if (read_done_at.exists(cycle)) begin
      read_completed(read_done_at[cycle], 1'b0, 1'b0);
      read_done_at.delete(cycle);
    end

    // RMW engine model: a fetched line fails or is merged
    for (int t = WR_TAGS; t < WT_TAGS; t++) begin
      if (rmw_go[t-WR_TAGS]) begin
        if (wt_tag_op[t] < 0 || wl_go[t]) fail_test($sformatf("bad RMW grant for tag %0d", t));
        wl_go[t] = 1'b1;
        op_grant_at[wt_tag_op[t]] = cycle;
      end
    end
    if (fetch_done_at.exists(cycle)) begin
      int t;
      int op;
      t  = fetch_done_at[cycle];
      op = wt_tag_op[t];
      fetch_done_at.delete(cycle);
      if (op_ds_err[op] || op_fetch_k1_ue[op]) begin
        op_fetch_fail[op] = 1'b1;
        cov_rmw_fetch_fail++;
        expect_log(op, op_ds_err[op] ? ERR_RMW_FETCH : ERR_KEY_UE);
        if (op_counted[op]) close_expect[op_epoch[op]]++;
        rmw_fail_queue.push_back(t);
      end else begin
        rmw_merged[t] = 1'b1;
        op_k1_ue[op] = ($urandom % 100) < pct_k1_ue;
        if (op_k1_ue[op]) expect_log(op, ERR_KEY_UE, 1'b1);
      end
    end
  endfunction

  // Inputs of this cycle. Valids accepted at the end of the last cycle drop first.
  bit w_taken;
  bit r_taken;
  bit b_taken;

  function automatic void drive();
    if (w_taken) w_valid = 1'b0;
    if (r_taken) m_rvalid = 1'b0;
    if (b_taken) m_bvalid = 1'b0;
    w_taken = 1'b0;
    r_taken = 1'b0;
    b_taken = 1'b0;

    // Tweak events
    rt_start = 1'b0;
    rt_valid = 1'b0;
    rt_now_tag = -1;
    rt_ue = 1'b0;
    wt_valid = 1'b0;
    wt_ue = 1'b0;
    wt_pass = 1'b0;
    if (start_at.exists(cycle)) begin
      rt_start = 1'b1;
      rt_start_tag = rd_tag_t'(op_tag[start_at[cycle]]);
      start_at.delete(cycle);
    end
    if (tweak_rd_at.exists(cycle)) begin
      int op;
      op = tweak_rd_at[cycle];
      rt_valid = 1'b1;
      rt_tag = rd_tag_t'(op_tag[op]);
      rt_ue = op_k2_ue[op];
      rd_in_pipe[op_tag[op]] = 1'b0;
      rt_now_tag = op_tag[op];
      if (rd_held_port[op_tag[op]] >= 0) begin
        rd_rel_late[rd_held_port[op_tag[op]]]++;
        rd_held_port[op_tag[op]] = -1;
      end
      if (op_k2_ue[op]) finish(op);
      tweak_rd_at.delete(cycle);
    end
    if (tweak_wr_at.exists(cycle)) begin
      int op;
      op = tweak_wr_at[cycle];
      wt_valid = 1'b1;
      wt_tag = wr_tag_t'(op_tag[op]);
      if (op_job[op]) begin
        // The line fails, and leaves its line, at the second pass
        wt_ue = op_pass_ue[op][tweak_wr_pass[cycle]];
        wt_pass = 1'(tweak_wr_pass[cycle]);
        op_passes[op]++;
        if (op_passes[op] == 2) begin
          wl_tweak_ok[op_tag[op]] = !op_k2_ue[op];
          if (op_k2_ue[op]) finish(op);
          if (op_pass_ue[op][0] && op_pass_ue[op][1]) cov_job_k2_both++;
        end
        tweak_wr_pass.delete(cycle);
      end else begin
        wt_ue = op_k2_ue[op];
        wl_tweak_ok[op_tag[op]] = !op_k2_ue[op];
        if (op_k2_ue[op]) finish(op);
      end
      tweak_wr_at.delete(cycle);
    end

    // Keys-good events of host writes
    kg_valid = 1'b0;
    if (kg_due.exists(cycle)) begin
      kg_valid = 1'b1;
      kg_tag = wr_tag_t'(kg_due[cycle]);
      op_kg_at[wt_tag_op[kg_due[cycle]]] = cycle;
      kg_due.delete(cycle);
    end

    // RMW engine model: fetch candidate held until taken, failures one per cycle
    if (fetch_cur < 0) begin
      for (int t = WR_TAGS; t < WT_TAGS; t++) begin
        if (wl_go[t] && wl_tweak_ok[t] && !rmw_fetched[t] && wt_tag_op[t] >= 0) begin
          fetch_cur = t;
          break;
        end
      end
    end
    fetch_valid = (fetch_cur >= 0);
    fetch_tag = rmw_tag_t'(fetch_cur - WR_TAGS);
    fetch_line = (fetch_cur >= 0) ? line_index(op_line[wt_tag_op[fetch_cur]]) : '0;
    rmw_fail_valid = 1'b0;
    if (rmw_fail_queue.size() != 0) begin
      int t;
      t = rmw_fail_queue.pop_front();
      rmw_fail_valid = 1'b1;
      rmw_fail_tag = rmw_tag_t'(t - WR_TAGS);
      rmw_fail_cause = op_ds_err[wt_tag_op[t]] ? ERR_RMW_FETCH : ERR_KEY_UE;
      finish(wt_tag_op[t]);
    end

    // Lane key errors
    wk1_ue_valid = 1'b0;
    if (wl_ue.size() != 0) begin
      wk1_ue_valid = 1'b1;
      wk1_ue_tag   = wr_tag_t'(wl_ue.pop_front());
      finish(wt_tag_op[wk1_ue_tag]);
    end

    // Write output stream
    if (!w_valid && wl_out.size() != 0) begin
      int t;
      t = wl_out.pop_front();
      w_valid = 1'b1;
      w_tag = wr_tag_t'(t);
      w_line = line_index(op_line[wt_tag_op[t]]);
      w_data = op_data(wt_tag_op[t]);
      w_mac = op_mac(wt_tag_op[t], 1'b0);
    end

    // Bank stall, early copy high for two cycles with a gap after it
    if (stall_left == 0 && stall_gap == 0 && ($urandom % 1000) < pct_stall) stall_left = 2;
    bank_stall_early = (stall_left > 0);
    if (stall_left > 0) begin
      stall_left--;
      if (stall_left == 0) stall_gap = 4;
    end else if (stall_gap > 0) begin
      stall_gap--;
    end

    // Controller readies and responses
    m_arready = ($urandom % 100) < pct_ready;
    m_awready = ($urandom % 100) < pct_ready;
    m_wready  = ($urandom % 100) < pct_ready;
    if (!m_rvalid) begin
      if (!draining && ($urandom % 1000) < pct_stray) begin
        m_rvalid = 1'b1;
        m_rid = {DS_KIND_WRITE, 7'($urandom)};
        m_rresp = AXI_RESP_OKAY;
        m_rdata = '0;
        m_ruser = '0;
        stray_sent++;
        cov_stray_r++;
        expect_stray(1'b0);
      end else begin
        foreach (ctl_r[i]) begin
          if (cycle >= ctl_r[i].at && ($urandom % 100) >= pct_hold) begin
            m_rvalid = 1'b1;
            m_rid = ctl_r[i].id;
            m_rresp = ctl_r[i].resp;
            m_rdata = op_data(ctl_r[i].op);
            m_ruser = op_mac(ctl_r[i].op, 1'b1);
            ctl_r.delete(i);
            break;
          end
        end
      end
    end
    if (!m_bvalid) begin
      if (!draining && ($urandom % 1000) < pct_stray) begin
        m_bvalid = 1'b1;
        m_bid = {DS_KIND_READ, 7'($urandom)};
        m_bresp = AXI_RESP_OKAY;
        stray_sent++;
        cov_stray_b++;
        expect_stray(1'b1);
      end else begin
        foreach (ctl_b[i]) begin
          if (cycle >= ctl_b[i].at && !op_hold_b[ctl_b[i].op] && ($urandom % 100) >= pct_hold) begin
            m_bvalid = 1'b1;
            m_bid = ctl_b[i].id;
            m_bresp = ctl_b[i].resp;
            ctl_b.delete(i);
            break;
          end
        end
      end
    end

    // Admissions, the write first
    rd_adm_valid = 1'b0;
    wr_adm_valid = 1'b0;
    if (admit_on && num_ops_made < num_ops) begin
      if (job_block) job_block = 1'b0;
      else if (($urandom % 100) < pct_write) admit_write();
      if (($urandom % 100) < pct_read) admit_read();
    end
    if (plan.size() != 0) admit_planned();
    if (dir_rd_at == cycle) begin
      force_line = dir_rd_line;
      force_kid  = dir_rd_kid;
      admit_read();
      force_line = -1;
      dir_rd_op  = num_ops_made - 1;
    end

    // Tag releases by the intakes, usable for admission from the next cycle
    rd_free_valid = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (free_queue[p].size() != 0 && cycle >= free_at[free_queue[p][0]]) begin
        int tag;
        tag = free_queue[p].pop_front();
        rd_free_valid[p] = 1'b1;
        rd_free_tag[p] = rd_tag_t'(tag);
        rd_tag_op[tag] = -1;
        if (rd_in_pipe[tag]) begin
          rd_held_port[tag] = p;
          cov_rd_held++;
        end else if (tag == rt_now_tag) begin
          rd_rel_late[p]++;
        end else begin
          rd_rel_new[p]++;
        end
      end
    end
  endfunction

  // Handshakes at the end of this cycle, once the combinational readies have settled
  function automatic void handshake();
    check_read_releases();
    if (rd_adm_valid) begin
      int op;
      op = num_ops_made - 1;
      if (rd_tag_op[rd_adm_tag] >= 0)
        fail_test($sformatf("read tag %0d handed out twice", rd_adm_tag));
      if (rd_in_pipe[rd_adm_tag] || rd_held_port[rd_adm_tag] >= 0) begin
        fail_test($sformatf("read tag %0d handed out with its tweak in the pipe", rd_adm_tag));
      end
      rd_in_pipe[rd_adm_tag] = (op_adm_err[op] == ERR_NONE);
      rd_tag_op[rd_adm_tag] = op;
      op_tag[op] = int'(rd_adm_tag);
    end
    if (wr_adm_valid && wr_adm_line.err == ERR_NONE && !wr_adm_line.noop) begin
      int op;
      int index;
      op = wr_adm_line.job ? last_write_op : bslot_op[wr_adm_port][wr_adm_line.bslot];
      index = int'(wr_adm_tag);
      if (wr_adm_line.rmw != (index >= WR_TAGS)) fail_test("write-side index of the wrong pool");
      if (wr_adm_line.rmw && int'(rmw_adm_tag) != index - WR_TAGS)
        fail_test($sformatf("RMW tag %0d beside write-side index %0d", rmw_adm_tag, index));
      if (!wr_adm_line.rmw && int'(wr_pool_tag) != index)
        fail_test($sformatf("write pool tag %0d beside write-side index %0d", wr_pool_tag, index));
      if (wr_adm_line.rmw && !wr_adm_line.job) rmw_taken[wr_adm_port]++;
      if (wt_tag_op[index] >= 0) fail_test($sformatf("write tag %0d handed out twice", index));
      if (op == refill_rmw) check_refill(index);
      wt_tag_op[index] = op;
      op_tag[op] = index;
      wl_go[index] = 1'b0;
      wl_tweak_ok[index] = 1'b0;
      wl_entered[index] = 1'b0;
      rmw_fetched[index] = 1'b0;
      rmw_merged[index] = 1'b0;
    end
    if (fetch_valid && fetch_take) begin
      rmw_fetched[WR_TAGS+int'(fetch_tag)] = 1'b1;
      fetch_cur = -1;
    end

    // Write output stream
    w_taken = w_valid && w_ready;

    // Controller
    if (m_arvalid && m_arready) begin
      int tag;
      int op;
      response_t rsp;
      tag = int'(m_arid[RD_TAG_W-1:0]);
      if (m_arid[DS_ID_W-1-:DS_KIND_W] == DS_KIND_RMW) begin
        op = (tag < RMW_TAGS) ? wt_tag_op[WR_TAGS+tag] : -1;
        if (op < 0 || !rmw_fetched[WR_TAGS+tag]) fail_test("fetch AR for an idle RMW tag");
      end else begin
        op = rd_tag_op[tag];
        if (m_arid[DS_ID_W-1-:DS_KIND_W] != DS_KIND_READ || op < 0) fail_test("AR for an idle tag");
        if (op_fwd[op]) fail_test($sformatf("AR for forwarded read op %0d", op));
      end
      if (line_of_addr(m_araddr) != op_line[op]) fail_test("AR address is not the op's line");
      if (m_arlen != 0 || m_arsize != AXI_SIZE_LINE || m_arburst != AXI_BURST_INCR) begin
        fail_test("AR is not one line");
      end
      check_issue(op);
      rsp.id = m_arid;
      rsp.at = cycle + latency();
      rsp.resp = response();
      rsp.op = op;
      if (op_fetch_slverr[op]) rsp.resp = AXI_RESP_SLVERR;
      op_ds_err[op] = (rsp.resp != AXI_RESP_OKAY);
      if (op_rmw[op]) op_fetch_k1_ue[op] = !op_ds_err[op] && (($urandom % 100) < pct_k1_ue);
      ctl_r.push_back(rsp);
    end
    if (m_awvalid && m_awready) begin
      int tag;
      int op;
      tag = int'(m_awid[DS_TAG_W-1:0]);
      if (m_awid[DS_ID_W-1-:DS_KIND_W] == DS_KIND_RMW) tag += WR_TAGS;
      else if (m_awid[DS_ID_W-1-:DS_KIND_W] != DS_KIND_WRITE) tag = -1;
      op = (tag >= 0 && tag < WT_TAGS) ? wt_tag_op[tag] : -1;
      if (op < 0) fail_test("AW for an idle tag");
      if (op_rmw[op] && !rmw_merged[tag]) fail_test("RMW written before its merge");
      if (op_rmw[op]) cov_rmw_written++;
      if (line_of_addr(m_awaddr) != op_line[op]) fail_test("AW address is not the op's line");
      if (m_awlen != 0 || m_awsize != AXI_SIZE_LINE || m_awburst != AXI_BURST_INCR) begin
        fail_test("AW is not one line");
      end
      check_issue(op);
      ctl_aw.push_back(op);
    end
    // The W beat is presented with or after its AW and may be taken first
    if (m_wvalid && ctl_aw_seen + (m_awvalid ? 1 : 0) <= ctl_w_seen) fail_test("W before its AW");
    if (m_awvalid && m_awready) ctl_aw_seen++;
    if (m_wvalid && m_wready) begin
      if (m_wstrb != '1 || !m_wlast) fail_test("W is not one full beat");
      ctl_w.push_back(m_wdata);
      ctl_wuser.push_back(m_wuser);
      ctl_w_seen++;
    end
    while (ctl_aw.size() != 0 && ctl_w.size() != 0) begin
      int op;
      response_t rsp;
      op = ctl_aw.pop_front();
      if (ctl_w.pop_front() != op_data(op)) fail_test($sformatf("W data of op %0d is wrong", op));
      if (ctl_wuser.pop_front() != op_mac(op, 1'b0)) begin
        fail_test($sformatf("WUSER of op %0d is wrong", op));
      end
      rsp.id = op_rmw[op] ? {DS_KIND_RMW, 7'(op_tag[op] - WR_TAGS)} :
          {DS_KIND_WRITE, 7'(op_tag[op])};
      rsp.at = cycle + latency();
      rsp.resp = response();
      rsp.op = op;
      op_ds_err[op] = (rsp.resp != AXI_RESP_OKAY);
      if (rsp.resp != AXI_RESP_OKAY) expect_log(op, ERR_DS_WR, 1'b1);
      ctl_b.push_back(rsp);
    end
    if (m_rvalid && m_rready) begin
      if (m_rid[DS_ID_W-1-:DS_KIND_W] == DS_KIND_READ) begin
        int op;
        op = rd_tag_op[int'(m_rid[RD_TAG_W-1:0])];
        finish(op);
      end
      r_taken = 1'b1;
    end
    if (m_rvalid && !m_rready) cov_r_held++;
    if (m_rvalid && bank_stall_early) cov_ar_stall++;
    if (m_bvalid) begin
      if (!m_bready) fail_test("B not accepted");
      if (m_bid[DS_ID_W-1-:DS_KIND_W] == DS_KIND_WRITE) begin
        finish(wt_tag_op[int'(m_bid[DS_TAG_W-1:0])]);
      end else if (m_bid[DS_ID_W-1-:DS_KIND_W] == DS_KIND_RMW) begin
        finish(wt_tag_op[WR_TAGS+int'(m_bid[RMW_TAG_W-1:0])]);
      end
      b_taken = 1'b1;
    end
  endfunction

  bit   running;
  event cycle_done;

  always @(negedge clk) begin
    if (running) begin
      cycle++;
      if (cycle > max_cycles) begin
        $display(
            "made %0d reads %0d writes %0d held %0d/%0d/%0d ctl_r %0d ctl_b %0d aw %0d wl_out %0d",
            num_ops_made, reads_done, writes_done, held_rd, held_wr, held_rmw, ctl_r.size(),
            ctl_b.size(), ctl_aw.size(), wl_out.size());
        for (int o = 0; o < num_ops_made; o++) begin
          if (!op_done[o]) begin
            $display(
                "op %0d kind %s tag %0d line %0d admit %0d err %s noop %0d rmw %0d k2 %0d k1 %0d issued %0d",
                o, op_kind[o].name(), op_tag[o], op_line[o], op_admit[o], op_adm_err[o].name(),
                op_noop[o], op_rmw[o], op_k2_ue[o], op_k1_ue[o], op_issued[o]);
          end
        end
        fail_test("watchdog");
      end
      step();
      drive();
      #1;
      if (trace) begin
        $display(
            "%0d: free %b %0d %0d adm r%0d/%0d w%0d/%0d start %0d/%0d rt %0d/%0d/%0d wt %0d/%0d/%0d go %b %0d %0d arv %0d %0d arr %0d | m_ar %0d/%0d m_r %0d/%0d rv %0d id %h | w %0d/%0d aw %0d/%0d wv %0d/%0d b %0d",
            cycle, rd_free_valid, rd_free_tag[0], rd_free_tag[1], rd_adm_valid, rd_adm_tag,
            wr_adm_valid, wr_adm_tag, rt_start, rt_start_tag, rt_valid, rt_tag, rt_ue, wt_valid,
            wt_tag, wt_ue, go_valid, go_tag[0], go_tag[1], ar_valid, ar_id, ar_ready, m_arvalid,
            m_arready, m_rvalid, m_rready, r_valid, r_id, w_valid, w_ready, m_awvalid, m_awready,
            m_wvalid, m_wready, m_bvalid);
      end
      handshake();
      ->cycle_done;
    end
  end

  // ---------------------------------------------------------------------------
  // RMW FETCH ERROR
  // ---------------------------------------------------------------------------

  // A locked line never wakes, so any bound well above the CAM's wake-up time will do
  localparam int LOCK_LIMIT = 200;

  // Every other RMW tag is held by an op waiting behind the failed RMW, so the refill can only
  // take the failed RMW's tag.
  function automatic void check_refill(int index);
    int free_index[$];
    for (int t = WR_TAGS; t < WT_TAGS; t++) begin
      if (wt_tag_op[t] < 0) free_index.push_back(t);
    end
    if (free_index.size() != 1 || free_index[0] != op_tag[failed_rmw]) begin
      fail_test($sformatf(
                "refill RMW op %0d admitted with %0d RMW tags free in the model",
                refill_rmw,
                free_index.size()
                ));
    end
    if (index != op_tag[failed_rmw]) begin
      fail_test($sformatf(
                "refill RMW op %0d took tag %0d, the only free tag is %0d of failed op %0d",
                refill_rmw,
                index,
                op_tag[failed_rmw],
                failed_rmw
                ));
    end
  endfunction

  function automatic bit write_type(int op);
    return op_kind[op] == KIND_WRITE;
  endfunction

  function automatic void add_planned(kind_e kind, bit rmw, bit fetch_err = 1'b0,
                                      bit refill = 1'b0);
    plan.push_back('{kind: kind, rmw: rmw, fetch_err: fetch_err, refill: refill, line: -1, kid: -1,
                     hold_b: 1'b0});
  endfunction

  // The first RMW fails its fetch while it holds the line, and every other op waits behind it.
  // The RMWs behind it take every other RMW tag.
  task automatic run_rmw_fetch_error();
    admit_on  = 1'b0;
    plan_line = 1;
    add_planned(KIND_WRITE, 1'b1, 1'b1);
    add_planned(KIND_WRITE, 1'b1);
    add_planned(KIND_WRITE, 1'b0);
    add_planned(KIND_READ, 1'b0);
    add_planned(KIND_READ, 1'b0);
    add_planned(KIND_WRITE, 1'b1);
    add_planned(KIND_WRITE, 1'b0);
    for (int i = 3; i < RMW_TAGS; i++) add_planned(KIND_WRITE, 1'b1);
    add_planned(KIND_READ, 1'b0);
    add_planned(KIND_WRITE, 1'b1, 1'b0, 1'b1);
    add_planned(KIND_READ, 1'b0);
    num_ops = plan.size();

    // Line must wake after the failure
    while (plan_ops.size() < 2 || op_finish_at[failed_rmw] < 0) @(cycle_done);
    while (op_grant_at[plan_ops[1]] < 0) begin
      if (cycle > op_finish_at[failed_rmw] + LOCK_LIMIT) begin
        fail_test($sformatf(
                  "line %0d still locked %0d cycles after the CAM completion of failed RMW op %0d",
                  plan_line,
                  LOCK_LIMIT,
                  failed_rmw
                  ));
      end
      @(cycle_done);
    end
    while (plan.size() != 0) @(cycle_done);
  endtask

  function automatic void check_rmw_fetch_error();
    int failed;
    int rmws;
    failed = failed_rmw;

    // Case reached
    if (!op_issued[failed] || !op_ds_err[failed] || !op_fetch_fail[failed]) begin
      fail_test($sformatf("fetch of RMW op %0d did not fail", failed));
    end
    if (op_grant_at[failed] < 0 || op_grant_at[failed] >= op_issue_at[failed]) begin
      fail_test($sformatf("RMW op %0d fetched without a grant", failed));
    end
    if (refill_rmw < 0 || op_tag[refill_rmw] != op_tag[failed]) begin
      fail_test("the failed RMW's tag was not taken again");
    end

    // Ending of the failed RMW
    if (!op_logged[failed]) fail_test($sformatf("failed RMW op %0d was not logged", failed));
    if (op_done_at[failed] <= op_finish_at[failed]) begin
      fail_test($sformatf("failed RMW op %0d completed before its CAM completion", failed));
    end

    // Younger ops woken after it, in order
    for (int j = 1; j < plan_ops.size(); j++) begin
      int op;
      op = plan_ops[j];
      if (op_grant_at[op] <= op_finish_at[failed]) begin
        fail_test($sformatf(
                  "op %0d granted in cycle %0d, not after the CAM completion of failed RMW op %0d in cycle %0d",
                  op,
                  op_grant_at[op],
                  failed,
                  op_finish_at[failed]
                  ));
      end
      for (int k = 1; k < j; k++) begin
        int older;
        older = plan_ops[k];
        if ((write_type(op) || write_type(older)) && op_grant_at[op] <= op_finish_at[older]) begin
          fail_test($sformatf(
                    "op %0d granted in cycle %0d, before older op %0d of its line finished in cycle %0d",
                    op,
                    op_grant_at[op],
                    older,
                    op_finish_at[older]
                    ));
        end
      end
    end

    // Nothing lost or doubled
    rmws = 0;
    foreach (plan_ops[j]) begin
      if (op_rmw[plan_ops[j]]) rmws++;
    end
    if (num_ops_made != plan_ops.size() || writes_done + reads_done != num_ops_made) begin
      fail_test($sformatf(
                "%0d ops planned, %0d made, %0d completed",
                plan_ops.size(),
                num_ops_made,
                writes_done + reads_done
                ));
    end
    if (rmw_released != rmws) begin
      fail_test($sformatf("%0d RMW tags released for %0d RMW ops", rmw_released, rmws));
    end
    $display("failed RMW op %0d tag %0d granted %0d fetch %0d CAM completion %0d done %0d", failed,
             op_tag[failed], op_grant_at[failed], op_issue_at[failed], op_finish_at[failed],
             op_done_at[failed]);
    $display("next op %0d granted %0d, refill RMW op %0d admitted %0d", plan_ops[1],
             op_grant_at[plan_ops[1]], refill_rmw, op_admit[refill_rmw]);
  endfunction

  // ---------------------------------------------------------------------------
  // WRITE TAG REUSE UNDER A FORWARDED READ
  // ---------------------------------------------------------------------------

  // Write W of line A holds one write tag and 127 writes of other lines hold the rest, all with
  // their B held at the controller, and write N waits for a tag. W's B is let go in cycle D and a
  // read R of A is admitted near D, so that the CAM takes W's B around R's lookup. When R is
  // forwarded from W, N takes W's tag, the only free one, in the first cycle its release allows,
  // and that must come after R's WDB-F read. The offsets cover the last lookup that still sees W.
  localparam int REUSE_FIRST = -6;
  localparam int REUSE_LAST = 6;

  task automatic wait_for(string what, int limit);
    int start;
    start = cycle;
    while (1) begin
      case (what)
        "idle": if (reads_done + writes_done == num_ops_made && plan.size() == 0) return;
        "plan": if (plan.size() == 0) return;
        default: return;
      endcase
      if (cycle - start > limit) fail_test({"directed run stuck waiting for ", what});
      @(cycle_done);
    end
  endtask

  function automatic bit b_waiting(int op);
    foreach (ctl_b[i]) begin
      if (ctl_b[i].op == op) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic run_fwd_reuse();
    int forwarded;
    int plain;
    int latest;
    int tightest;  // least cycles from R's admission to W's B at the tracker among forwarded reads
    admit_on = 1'b0;
    tightest = 1000;
    forwarded = 0;
    plain = 0;
    latest = REUSE_FIRST - 1;
    for (int offset = REUSE_FIRST; offset <= REUSE_LAST; offset++) begin
      int line_a;
      int w;
      int n;
      int r;
      int release_at;
      int start;
      line_a = 1 + (offset - REUSE_FIRST);
      w = num_ops_made;
      plan.push_back('{kind: KIND_WRITE, rmw: 1'b0, fetch_err: 1'b0, refill: 1'b0, line: line_a,
                       kid: 5, hold_b: 1'b1});
      wait_for("plan", 100);
      start = cycle;
      while (op_kg_at[w] < 0 || !b_waiting(w)) begin
        if (cycle - start > 500) fail_test("write W never reached the controller");
        @(cycle_done);
      end
      for (int j = 0; j < WR_TAGS - 1; j++) begin
        plan.push_back('{kind: KIND_WRITE, rmw: 1'b0, fetch_err: 1'b0, refill: 1'b0,
                         line: 32 + j, kid: 7, hold_b: 1'b1});
      end
      wait_for("plan", 1000);
      if (held_wr != WR_TAGS) fail_test("write tags not all held");
      plan.push_back('{kind: KIND_WRITE, rmw: 1'b0, fetch_err: 1'b0, refill: 1'b0, line: 200,
                       kid: 9, hold_b: 1'b0});
      repeat (20) @(cycle_done);
      if (plan.size() == 0) fail_test("write N admitted without a free tag");

      // W's B leaves the controller model in cycle D, R is admitted in D + offset
      release_at = cycle + 10;
      dir_rd_at = release_at + offset;
      dir_rd_line = line_a;
      dir_rd_kid = 5;
      dir_rd_op = -1;
      while (cycle < release_at - 1) @(cycle_done);
      op_hold_b[w] = 1'b0;
      start = cycle;
      while (plan.size() != 0 || dir_rd_op < 0 || !op_done[dir_rd_op]) begin
        if (cycle - start > 500) fail_test("write N or read R never completed");
        @(cycle_done);
      end
      r = dir_rd_op;
      n = plan_ops[plan_ops.size()-1];
      dir_rd_at = -1;
      if (op_kind[r] != KIND_READ || op_kind[n] != KIND_WRITE) fail_test("directed ops out of order");
      if (op_tag[n] != op_tag[w]) fail_test("write N did not take W's tag");
      if (op_admit[n] != op_rel_due[w] + 1) begin
        fail_test($sformatf("write N admitted in cycle %0d, W's tag was back in cycle %0d",
                            op_admit[n], op_rel_due[w]));
      end
      $display("offset %0d: W B at tracker %0d, R admitted %0d, forwarded %0d (outcome %0d), W tag back %0d, N admitted %0d",
               offset, op_cpl_at[w], op_admit[r], op_fwd[r], op_fwd_at[r], op_rel_due[w],
               op_admit[n]);
      if (op_fwd[r]) begin
        if (op_admit[n] < op_fwd_at[r] + WDBF_LATENCY) begin
          fail_test($sformatf("W's tag admitted again in cycle %0d, before the WDB-F read for R",
                              op_admit[n]));
        end
        forwarded++;
        latest = offset;
        if (op_cpl_at[w] - op_admit[r] < tightest) tightest = op_cpl_at[w] - op_admit[r];
      end else begin
        plain++;
      end

      // Let everything drain before the next offset
      for (int o = 0; o < num_ops_made; o++) op_hold_b[o] = 1'b0;
      wait_for("idle", 5000);
    end
    $display("reuse offsets forwarded %0d, not forwarded %0d, latest forwarded offset %0d, B %0d cycles after R",
             forwarded, plain, latest, tightest);
    if (forwarded == 0 || plain == 0) fail_test("the offsets did not cross the forwarding cut");

    // The tightest race, in which the CAM takes W's B in the update cycle of R's lookup
    if (tightest > 1) fail_test("no forwarded read met W's B in its lookup");
    if (latest == REUSE_LAST) fail_test("the latest offset was still forwarded");
  endtask

  // ---------------------------------------------------------------------------
  // RUN
  // ---------------------------------------------------------------------------

  task automatic drain();
    int quiet;
    admit_on = 1'b0;
    draining = 1'b1;
    quiet = 0;
    while (quiet < 100) begin
      @(cycle_done);
      if (reads_done + writes_done + dropped_by_reset == num_ops_made) quiet++;
    end
    for (int o = 0; o < num_ops_made; o++) begin
      if (!op_done[o]) fail_test($sformatf("op %0d never completed", o));
    end
    if (log_expect.size() != 0) begin
      fail_test($sformatf(
                "%0d expected log entries never seen, first cause %s",
                log_expect.size(),
                log_expect[0].cause.name()
                ));
    end
    if (close_seen[0] != close_expect[0] || close_seen[1] != close_expect[1]) begin
      fail_test($sformatf(
                "closes %0d/%0d, expected %0d/%0d",
                close_seen[0],
                close_seen[1],
                close_expect[0],
                close_expect[1]
                ));
    end
    if (held_wr != 0 || held_rmw != 0 || held_rd != 0) fail_test("tags still held after the drain");
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rmw_given[p] != rmw_taken[p]) begin
        fail_test($sformatf("%0d RMW tag releases counted to port %0d, which admitted %0d RMWs", rmw_given[p], p,
                            rmw_taken[p]));
      end
    end
  endtask

  // Everything in flight is dropped by a reset, in the models as in the design
  function automatic void reset_models();
    for (int o = 0; o < num_ops_made; o++) begin
      if (!op_done[o]) dropped_by_reset++;
      op_done[o] = 1'b1;
    end
    for (int t = 0; t < RD_TAGS; t++) rd_tag_op[t] = -1;
    for (int t = 0; t < WT_TAGS; t++) wt_tag_op[t] = -1;
    for (int t = 0; t < WT_TAGS; t++) begin
      wl_go[t] = 1'b0;
      wl_tweak_ok[t] = 1'b0;
      wl_entered[t] = 1'b1;
      rmw_fetched[t] = 1'b1;
      rmw_merged[t] = 1'b0;
    end
    fetch_done_at.delete();
    rmw_fail_queue.delete();
    fetch_cur = -1;
    fetch_valid = 1'b0;
    rmw_fail_valid = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      bslot_free[p].delete();
      for (int b = 0; b < BSLOTS; b++) begin
        bslot_op[p][b] = -1;
        bslot_free[p].push_back(b);
      end
      free_queue[p].delete();
    end
    for (int l = 0; l < MAX_LINES; l++) begin
      line_ops[l].delete();
      for (int p = 0; p < NUM_PORTS; p++) last_ar_op[l][p] = -1;
    end
    tweak_rd_at.delete();
    tweak_wr_at.delete();
    tweak_wr_pass.delete();
    job_block = 1'b0;
    job_ends = 0;
    jobs_released = 0;
    start_at.delete();
    tweak_busy_rd.delete();
    tweak_busy_wr.delete();
    wl_exit_at.delete();
    wl_out.delete();
    wl_ue.delete();
    ctl_r.delete();
    ctl_b.delete();
    ctl_aw.delete();
    ctl_w.delete();
    ctl_wuser.delete();
    ctl_aw_seen = 0;
    ctl_w_seen  = 0;
    read_done_at.delete();
    fwd_resolve_at.delete();
    notice_due.delete();
    close2_due.delete();
    kg_due.delete();
    for (int p = 0; p < NUM_PORTS; p++) begin
      wr_rel_due[p].delete();
      rd_rel_new[p]  = 0;
      rd_rel_late[p] = 0;
      rd_rel_late_prev[p] = 0;
      rd_rel_out[p] = 0;
      rd_rel_owed[p] = 0;
      rmw_taken[p] = 0;
      rmw_given[p] = 0;
    end
    for (int t = 0; t < RD_TAGS; t++) begin
      rd_in_pipe[t]   = 1'b0;
      rd_held_port[t] = -1;
    end
    for (int l = 0; l < MAX_LINES; l++) last_wtype[l] = -1;
    kg_valid = 1'b0;
    log_expect.delete();
    log_expect_op.delete();
    rmw_free_owed = '{0, 0};
    close_expect = '{0, 0};
    close_seen = '{0, 0};
    held_rd = 0;
    held_wr = 0;
    held_rmw = 0;
    wr_rel_late = 0;
    rmw_rel_late = 0;
    stall_left = 0;
    stall_gap = 0;
    w_valid = 1'b0;
    m_rvalid = 1'b0;
    m_bvalid = 1'b0;
    w_taken = 1'b0;
    r_taken = 1'b0;
    b_taken = 1'b0;
    rd_adm_valid = 1'b0;
    wr_adm_valid = 1'b0;
    rt_start = 1'b0;
    rt_valid = 1'b0;
    wt_valid = 1'b0;
    wk1_ue_valid = 1'b0;
    rd_free_valid = '0;
    bank_stall_early = 1'b0;
  endfunction

  // Reset in mid-traffic, with admissions from the first cycle after it
  task automatic run_reset();
    for (int round = 0; round < 3; round++) begin
      while (num_ops_made < (round + 1) * num_ops / 4) @(cycle_done);
      repeat ($urandom % 50) @(cycle_done);
      running = 1'b0;
      reset_models();
      rst_n = 1'b0;
      repeat (3) @(posedge clk);
      @(negedge clk);
      rst_n   = 1'b1;
      running = 1'b1;
    end
    while (num_ops_made < num_ops) @(cycle_done);
  endtask

  task automatic run_throughput(bit reads);
    int start_ops;
    int start_cycle;
    int admitted;
    admit_on = 1'b1;
    repeat (2000) @(cycle_done);
    start_ops   = num_ops_made;
    start_cycle = cycle;
    repeat (20000) @(cycle_done);
    admitted = num_ops_made - start_ops;
    $display("%s throughput %0.3f lines per cycle", reads ? "read" : "write",
             real'(admitted) / real'(cycle - start_cycle));
    if (!reads) begin
      int to_issue;
      int to_done;
      int count;
      to_issue = 0;
      to_done = 0;
      count = 0;
      for (int o = start_ops; o < start_ops + 1000; o++) begin
        if (op_done[o]) begin
          to_issue += op_issue_at[o] - op_admit[o];
          to_done += op_done_at[o] - op_admit[o];
          count++;
        end
      end
      $display("write admission to AW %0d, to completion %0d cycles on average", to_issue / count,
               to_done / count);
    end
    if (real'(admitted) < 0.95 * real'(cycle - start_cycle)) fail_test("throughput under 0.95");
  endtask

  // No failed admissions, key or controller errors, strays, stalls or back-pressure
  function automatic void quiet_settings();
    pct_adm_err = 0;
    pct_noop = 0;
    pct_k2_ue = 0;
    pct_k1_ue = 0;
    pct_ds_err = 0;
    pct_stray = 0;
    pct_stall = 0;
    pct_ready = 100;
    pct_hold = 0;
  endfunction

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "trk_mixed";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    trace = $test$plusargs("TRACE");
    if (!$value$plusargs("OPS=%d", num_ops)) num_ops = 20000;
    if (!$value$plusargs("LINES=%d", num_lines)) num_lines = 8;
    if (!$value$plusargs("PCT_READ=%d", pct_read)) pct_read = 50;
    if (!$value$plusargs("PCT_WRITE=%d", pct_write)) pct_write = 50;
    if (!$value$plusargs("PCT_ADM_ERR=%d", pct_adm_err)) pct_adm_err = 5;
    if (!$value$plusargs("PCT_NOOP=%d", pct_noop)) pct_noop = 3;
    if (!$value$plusargs("PCT_RMW=%d", pct_rmw)) pct_rmw = 2;
    if (!$value$plusargs("PCT_REFILL=%d", pct_refill)) pct_refill = 0;
    if (!$value$plusargs("PCT_JOB=%d", pct_job)) pct_job = 0;
    if (!$value$plusargs("PCT_K2_UE=%d", pct_k2_ue)) pct_k2_ue = 3;
    if (!$value$plusargs("PCT_K1_UE=%d", pct_k1_ue)) pct_k1_ue = 3;
    if (!$value$plusargs("PCT_DS_ERR=%d", pct_ds_err)) pct_ds_err = 3;
    if (!$value$plusargs("PER_MILLE_STRAY=%d", pct_stray)) pct_stray = 5;
    if (!$value$plusargs("PER_MILLE_STALL=%d", pct_stall)) pct_stall = 10;
    if (!$value$plusargs("PCT_READY=%d", pct_ready)) pct_ready = 80;
    if (!$value$plusargs("PCT_HOLD=%d", pct_hold)) pct_hold = 25;
    if (!$value$plusargs("CTL_MIN=%d", ctl_min)) ctl_min = 5;
    if (!$value$plusargs("CTL_MAX=%d", ctl_max)) ctl_max = 80;
    if (!$value$plusargs("FREE_DELAY=%d", free_delay)) free_delay = 6;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 500000;
    if (!$value$plusargs("KIDS=%d", num_kids)) num_kids = 0;
    if (!$value$plusargs("SHADOW_KID=%d", shadow_kid_set)) shadow_kid_set = -1;
    fwd_on = !$test$plusargs("FWD_OFF");
    if (num_lines > MAX_LINES) num_lines = MAX_LINES;
    void'($urandom(seed));

    if (test_name == "trk_read_throughput" || test_name == "trk_write_throughput") begin
      bit reads;
      reads = (test_name == "trk_read_throughput");
      pct_read = reads ? 100 : 0;
      pct_write = reads ? 0 : 100;
      quiet_settings();
      pct_rmw = 0;
      ctl_min = 60;
      ctl_max = 60;
      free_delay = 0;
      num_lines = MAX_LINES;
      sequential_lines = 1'b1;
      num_ops = MAX_OPS;
    end

    if (test_name == "trk_fwd_reuse") begin
      quiet_settings();
      pct_rmw = 0;
      ctl_min = 20;
      ctl_max = 20;
      free_delay = 0;
      max_cycles = 200000;
    end

    if (test_name == "trk_rmw_fetch_error") begin
      quiet_settings();
      ctl_min = 20;
      ctl_max = 20;
      max_cycles = 20000;
      check_rmw_free = 1'b1;
    end

    for (int t = 0; t < RD_TAGS; t++) rd_tag_op[t] = -1;
    for (int t = 0; t < WT_TAGS; t++) wt_tag_op[t] = -1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int b = 0; b < BSLOTS; b++) begin
        bslot_op[p][b] = -1;
        bslot_free[p].push_back(b);
      end
    end
    for (int l = 0; l < MAX_LINES; l++) begin
      for (int p = 0; p < NUM_PORTS; p++) last_ar_op[l][p] = -1;
      last_wtype[l] = -1;
    end
    for (int t = 0; t < RD_TAGS; t++) rd_held_port[t] = -1;
    fwd_enable = fwd_on;
    key_epoch = 1'b0;
    shadow_live = (shadow_kid_set >= 0);
    shadow_kid = kid_t'(shadow_kid_set >= 0 ? shadow_kid_set : 0);
    key_switch = 1'b0;
    kg_valid = 1'b0;
    kg_tag = '0;
    rd_adm_valid = 1'b0;
    wr_adm_valid = 1'b0;
    rt_start = 1'b0;
    rt_valid = 1'b0;
    wt_valid = 1'b0;
    wk1_ue_valid = 1'b0;
    fetch_valid = 1'b0;
    rmw_fail_valid = 1'b0;
    rd_free_valid = '0;
    w_valid = 1'b0;
    bank_stall_early = 1'b0;
    m_arready = 1'b0;
    m_awready = 1'b0;
    m_wready = 1'b0;
    m_rvalid = 1'b0;
    m_bvalid = 1'b0;
    m_rlast = 1'b1;
    m_rid = '0;
    m_bid = '0;
    m_rresp = '0;
    m_bresp = '0;
    m_rdata = '0;
    m_ruser = '0;
    cycle = 0;
    admit_on = 1'b1;
    job_block = 1'b0;
    jobs_made = 0;
    job_ends = 0;
    jobs_released = 0;

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n   = 1'b1;
    running = 1'b1;

    case (test_name)
      "trk_read_throughput": run_throughput(1'b1);
      "trk_write_throughput": run_throughput(1'b0);
      "trk_reset": run_reset();
      "trk_rmw_fetch_error": run_rmw_fetch_error();
      "trk_fwd_reuse": run_fwd_reuse();
      default: begin
        if (test_name.substr(0, 3) != "trk_") fail_test({"unknown test ", test_name});
        while (num_ops_made < num_ops) @(cycle_done);
      end
    endcase
    drain();
    if (test_name == "trk_rmw_fetch_error") check_rmw_fetch_error();

    $display("ops %0d reads %0d writes %0d reset %0d logged %0d strays %0d cycles %0d",
             num_ops_made, reads_done, writes_done, dropped_by_reset, errors_logged, stray_sent,
             cycle);
    $display(
        "coverage reads_together %0d r_held %0d r_in_stall %0d stray_r %0d stray_b %0d two_go %0d rel_two %0d",
        cov_reads_together, cov_r_held, cov_ar_stall, cov_stray_r, cov_stray_b, cov_two_wr_done,
        cov_rel_two);
    $display("coverage rmw_written %0d rmw_fetch_fail %0d", cov_rmw_written, cov_rmw_fetch_fail);
    $display("coverage wr_refill %0d rmw_refill %0d", cov_wr_refill, cov_rmw_refill);
    $display("coverage re-key lines %0d done %0d ds_wr %0d failed %0d k2_both %0d log_dst %0d released %0d",
             jobs_made, cov_job_done, cov_job_ds_wr, cov_job_fail, cov_job_k2_both, cov_job_log_dst,
             jobs_released);
    if (test_name == "trk_rekey" && (cov_job_done == 0 || cov_job_ds_wr == 0 || cov_job_fail == 0 ||
                                     cov_job_k2_both == 0 || cov_job_log_dst == 0)) begin
      fail_test("re-key run missed a case it exists for");
    end
    if (test_name == "trk_failed_lines" && (cov_rmw_written == 0 || cov_rmw_fetch_fail == 0)) begin
      fail_test("no RMW was written or no fetch failed");
    end
    if (test_name == "trk_failed_lines" && cov_rmw_refill == 0) begin
      fail_test("no RMW tag was taken as soon as its release allowed");
    end
    if (test_name == "trk_mixed" && cov_wr_refill == 0) begin
      fail_test("no write tag was taken as soon as its release allowed");
    end
    if (test_name == "trk_mixed" && (cov_reads_together == 0 || cov_r_held == 0 ||
                                 errors_logged == 0)) begin
      fail_test("mixed run missed a case it exists for");
    end
    $display("coverage forwarded %0d k2_ue %0d either %0d shadow %0d rd_held %0d rel_owed %0d",
             cov_fwd, cov_fwd_k2_ue, cov_fwd_either, cov_fwd_shadow, cov_rd_held, cov_rel_owed);
    if (test_name == "trk_fwd" && (cov_fwd == 0 || cov_fwd_k2_ue == 0 || cov_rd_held == 0 ||
                                   cov_fwd_either == 0)) begin
      fail_test("forwarding run missed a case it exists for");
    end
    if (test_name == "trk_fwd_shadow" && (cov_fwd == 0 || cov_fwd_shadow == 0)) begin
      fail_test("retiring-key run missed a case it exists for");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
