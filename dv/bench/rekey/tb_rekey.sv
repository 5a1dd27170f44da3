// Unit testbench of the re-key job against a behavioural model of the job.
module tb_rekey;

  import ime_pkg::*;

  localparam int CLK_HALF = 5;
  localparam longint LINE_SPACE = 64'h4_0000_0000;  // line indexes below 2^34
  localparam longint WORD_SPACE = 64'h1_0000_0000;
  localparam int HOLE_ENTRIES = 16;
  localparam int TAGS = 16;
  localparam int CANDIDATES = 4;
  localparam int POOL_KIDS = 6;  // key IDs 0 to 5 are drawn most often, so that SRC and DST meet
  localparam int SETTLE = 2000;  // cycles at the end with no new job, so that runs end

  // Job states and refusal codes as numbered in the register description
  localparam int S_IDLE = 0;
  localparam int S_RUNNING = 1;
  localparam int S_DONE = 2;
  localparam int S_STOPPED = 3;
  localparam int C_OK = 0;
  localparam int C_NOT_IDLE = 1;
  localparam int C_SAME_KID = 2;
  localparam int C_KID_INVALID = 3;
  localparam int C_NO_LINES = 4;
  localparam int C_PAST_TOP = 5;
  localparam int C_KEY_BUSY = 6;
  localparam int C_HOLES_FULL = 7;
  localparam int C_BAD_STATE = 8;
  localparam int C_BAD_CMD = 9;
  localparam int CODES = 10;
  localparam logic [3:0] CMD_START = 4'b0001;
  localparam logic [3:0] CMD_STOP = 4'b0010;
  localparam logic [3:0] CMD_RESUME = 4'b0100;
  localparam logic [3:0] CMD_RELEASE = 4'b1000;

  typedef enum int {
    TAG_FREE,
    TAG_HOST,  // an RMW of the I/O port holds it
    TAG_JOB
  } tag_owner_e;

  typedef enum int {
    END_DONE,
    END_DS_WR,  // the write's B was an error, which fails the line as a bad fetch does
    END_FAIL
  } end_kind_e;

  // DUT SIGNALS
  logic clk;
  logic rst_n;
  rekey_cfg_t cfg;
  rekey_share_t share;
  logic ctrl_valid;
  logic [3:0] ctrl;
  logic [REKEY_HOLE_W-1:0] hole_index;
  rekey_status_t status;
  rekey_ptr_t ptr;
  line_idx_t fail_line;
  logic hole_valid;
  line_idx_t hole_line;
  logic [31:0] written;
  logic end_pulse;
  logic held;
  kid_t src;
  kid_t dst;
  logic key_busy;
  kid_t key_busy_kid;
  logic src_valid;
  cipher_e src_cipher;
  logic src_integrity;
  logic dst_valid;
  cipher_e dst_cipher;
  logic dst_integrity;
  logic stall_early;
  logic req_valid;
  wr_line_t req_line;
  logic grant;
  rmw_tag_t grant_tag;
  logic done_valid;
  rmw_tag_t done_tag;
  logic fail_valid;
  rmw_tag_t fail_tag;
  logic [CANDIDATES-1:0] cand_valid;
  line_idx_t [CANDIDATES-1:0] cand_line;
  kid_t [CANDIDATES-1:0] cand_kid;
  logic [CANDIDATES-1:0] cand_remap;
  logic [CANDIDATES-1:0] cand_dst;
  logic [CANDIDATES-1:0] cand_wait;
  logic [CANDIDATES-1:0] cand_ptr_wait;
  cipher_e out_src_cipher;
  logic out_src_integrity;
  cipher_e out_dst_cipher;
  logic out_dst_integrity;

  // SETTINGS
  string test_name;
  int seed;
  int cycles;
  int apb_pct;  // chance of a register write in a cycle with the bus free
  int random_cmd_pct;  // a REKEY_CTRL write takes any value of [3:0]
  int stop_pct;  // chance that the command written while RUNNING is a STOP
  int grant_pct;
  int reuse_pct;  // a grant takes a tag that ends in the same cycle
  int host_pct;  // chance per cycle that the I/O port takes a free RMW tag
  int lat_min;
  int lat_max;
  int fail_pct;
  int err_pct;
  int lines_max;
  int huge_pct;  // LINES drawn from the whole 32-bit range
  int top_pct;  // a region placed at or just past the top of the line space
  int busy_pct;
  int invalid_pct;
  bit scramble;  // registers and key flags change under a held job
  bit wild_contexts;  // CONTEXTS written outside 1 to 16
  int reset_gap;  // mean cycles between resets, 0 for none
  int ctx_fixed;  // CONTEXTS held at this value, 0 for random writes

  // KEY FLAGS AS THE TOP LOOKS THEM UP
  bit kid_valid[NUM_KIDS];
  cipher_e kid_cipher[NUM_KIDS];
  bit kid_integrity[NUM_KIDS];
  bit epoch;
  int stall_pct;  // per thousand cycles, a switch stall starts in the next cycle

  // MODEL OF THE JOB
  int m_state;
  bit m_stopping;
  bit m_error;
  bit m_run_failed;  // a line failed since the last START or RESUME
  bit m_late_stop;  // a STOP was taken with every line of the region admitted
  bit m_resumed_at_end;
  bit m_refused;
  int m_code;
  int m_src;
  int m_dst;
  cipher_e m_src_cipher;
  bit m_src_integrity;
  cipher_e m_dst_cipher;
  bit m_dst_integrity;
  longint m_base;
  longint m_end;
  longint m_ptr;
  longint m_fail;
  longint m_written;
  longint m_holes[$];
  longint m_flight[int];  // line of each job line in flight, by RMW tag
  bit m_end_pulse;
  int m_contexts;  // CONTEXTS in force this cycle

  // TRACKER AND TAG POOL MODEL
  tag_owner_e owner[TAGS];
  longint due[TAGS];
  end_kind_e fate[TAGS];

  // RUN STATE
  longint cycle;
  longint checks;
  int apb_wait;
  int reset_left;
  bit settling;
  logic [3:0] last_cmd;

  // EVENTS SEEN
  int codes_seen[CODES];
  int taken_seen[4];
  int dones;
  int stops;
  int end_pulses;
  int grants;
  int fails;
  int done_errs;
  int reuses;
  int resets;
  int full_lists;
  int waits_flight;
  int waits_ptr;
  int served_dst;
  int served_src_below;  // below PTR, on SRC because the line is a hole
  int served_src_above;
  int edge_hits;
  int top_jobs;
  int top_dones;  // DONE with PTR at 2^34
  int late_stop_dones;  // DONE after a STOP taken once every line was admitted
  int resume_dones;  // DONE after a RESUME with PTR at the end
  int max_flight[TAGS+1];  // most lines in flight seen under each CONTEXTS

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #CLK_HALF clk = !clk;
  end

  ime_rekey u_rekey (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_share        (share),
      .i_ctrl_valid   (ctrl_valid),
      .i_ctrl         (ctrl),
      .i_hole_index   (hole_index),
      .o_status       (status),
      .o_ptr          (ptr),
      .o_fail_line    (fail_line),
      .o_hole_valid   (hole_valid),
      .o_hole_line    (hole_line),
      .o_written      (written),
      .o_end          (end_pulse),
      .o_held         (held),
      .o_src          (src),
      .o_dst          (dst),
      .i_key_busy     (key_busy),
      .i_key_busy_kid (key_busy_kid),
      .i_src_valid    (src_valid),
      .i_src_cipher   (src_cipher),
      .i_src_integrity(src_integrity),
      .i_dst_valid    (dst_valid),
      .i_dst_cipher   (dst_cipher),
      .i_dst_integrity(dst_integrity),
      .i_epoch        (epoch),
      .i_bank_stall_early(stall_early),
      .o_req_valid    (req_valid),
      .o_req_line     (req_line),
      .i_grant        (grant),
      .i_grant_tag    (grant_tag),
      .i_done_valid   (done_valid),
      .i_done_tag     (done_tag),
      .i_fail_valid   (fail_valid),
      .i_fail_tag     (fail_tag),
      .i_cand_valid   (cand_valid),
      .i_cand_line    (cand_line),
      .i_cand_kid     (cand_kid),
      .o_cand_remap   (cand_remap),
      .o_cand_dst     (cand_dst),
      .o_cand_wait    (cand_wait),
      .o_cand_ptr_wait(cand_ptr_wait),
      .o_src_cipher   (out_src_cipher),
      .o_src_integrity(out_src_integrity),
      .o_dst_cipher   (out_dst_cipher),
      .o_dst_integrity(out_dst_integrity)
  );

  // The top looks up the flags of the key IDs in the job registers
  assign src_valid = kid_valid[cfg.src];
  assign src_cipher = kid_cipher[cfg.src];
  assign src_integrity = kid_integrity[cfg.src];
  assign dst_valid = kid_valid[cfg.dst];
  assign dst_cipher = kid_cipher[cfg.dst];
  assign dst_integrity = kid_integrity[cfg.dst];

  // CHECKING
  function automatic void fail(input string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, reason);
  endfunction

  function automatic void expect_true(input bit condition, input string what);
    checks++;
    if (!condition) fail(what);
  endfunction

  function automatic longint random_line();
    return {$urandom, $urandom} % LINE_SPACE;
  endfunction

  // MODEL: COMMANDS
  function automatic int contexts_of(input int written_value);
    if (written_value == 0) return 1;
    if (written_value > 16) return 16;
    return written_value;
  endfunction

  function automatic int refusal(input logic [3:0] command);
    if ($countones(command) != 1) return C_BAD_CMD;
    if (command == CMD_START) begin
      if (m_state != S_IDLE) return C_NOT_IDLE;
      if (cfg.src == cfg.dst) return C_SAME_KID;
      if (key_busy && (key_busy_kid == cfg.src || key_busy_kid == cfg.dst)) return C_KEY_BUSY;
      if (!kid_valid[cfg.src] || !kid_valid[cfg.dst]) return C_KID_INVALID;
      if (cfg.lines == 0) return C_NO_LINES;
      if (longint'(cfg.base) + longint'(cfg.lines) > LINE_SPACE) return C_PAST_TOP;
      return C_OK;
    end
    if (command == CMD_STOP) return m_state == S_RUNNING ? C_OK : C_BAD_STATE;
    if (command == CMD_RESUME) begin
      if (m_state != S_STOPPED) return C_BAD_STATE;
      if (m_holes.size() == HOLE_ENTRIES) return C_HOLES_FULL;
      return C_OK;
    end
    return (m_state == S_DONE || m_state == S_STOPPED) ? C_OK : C_BAD_STATE;
  endfunction

  // MODEL: WHAT THE JOB OFFERS AND HOW A LINE IS SERVED
  function automatic bit m_request();
    return m_state == S_RUNNING && !m_stopping && m_ptr < m_end
        && m_flight.num() < m_contexts && HOLE_ENTRIES - m_holes.size() > m_flight.num();
  endfunction

  function automatic bit m_is_hole(input longint line);
    foreach (m_holes[i]) if (m_holes[i] == line) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit m_in_flight(input longint line);
    foreach (m_flight[t]) if (m_flight[t] == line) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit m_remapped(input bit valid, input longint line, input int kid);
    return valid && m_state != S_IDLE && (kid == m_src || kid == m_dst) && line >= m_base
        && line < m_end;
  endfunction

  // MODEL: ONE CYCLE
  // Commands are judged on the state before the cycle, and a job line that
  // ends frees its tag for a grant of the same cycle.
  function automatic void model_step();
    int pre_state;
    bit stop_seen;
    int code;
    pre_state = m_state;
    stop_seen = 1'b0;
    m_end_pulse = 1'b0;
    code = C_OK;
    if (ctrl_valid) begin
      code = refusal(ctrl);
      m_refused = (code != C_OK);
      m_code = code;
      codes_seen[code]++;
    end

    if (done_valid) begin
      m_flight.delete(int'(done_tag));
      m_written = (m_written + 1) % WORD_SPACE;
    end
    if (fail_valid) begin
      longint line;
      line = m_flight[int'(fail_tag)];
      m_flight.delete(int'(fail_tag));
      m_holes.push_back(line);
      if (!m_error) m_fail = line;
      m_error = 1'b1;
      m_run_failed = 1'b1;
      stop_seen = 1'b1;
    end
    if (grant) begin
      m_flight[int'(grant_tag)] = m_ptr;
      m_ptr++;
      if (m_flight.num() > max_flight[m_contexts]) max_flight[m_contexts] = m_flight.num();
    end

    if (ctrl_valid && code == C_OK) begin
      case (ctrl)
        CMD_START: begin
          taken_seen[0]++;
          m_state = S_RUNNING;
          m_stopping = 1'b0;
          m_src = int'(cfg.src);
          m_dst = int'(cfg.dst);
          m_src_cipher = kid_cipher[cfg.src];
          m_src_integrity = kid_integrity[cfg.src];
          m_dst_cipher = kid_cipher[cfg.dst];
          m_dst_integrity = kid_integrity[cfg.dst];
          m_base = longint'(cfg.base);
          m_end = m_base + longint'(cfg.lines);
          m_ptr = m_base;
          m_holes.delete();
          m_fail = 0;
          m_written = 0;
          m_error = 1'b0;
          m_run_failed = 1'b0;
          m_late_stop = 1'b0;
          m_resumed_at_end = 1'b0;
          if (m_end == LINE_SPACE) top_jobs++;
        end
        CMD_STOP: begin
          taken_seen[1]++;
          stop_seen = 1'b1;
          if (m_ptr == m_end) m_late_stop = 1'b1;
        end
        CMD_RESUME: begin
          taken_seen[2]++;
          m_state = S_RUNNING;
          m_stopping = 1'b0;
          m_run_failed = 1'b0;
          m_late_stop = 1'b0;
          m_resumed_at_end = (m_ptr == m_end);
        end
        default: begin
          taken_seen[3]++;
          m_state = S_IDLE;
          m_holes.delete();
        end
      endcase
    end

    // A run ends with nothing in flight, after a stop or with every line
    // admitted, and it is DONE exactly when every line was admitted and none
    // of the run failed
    if (pre_state == S_RUNNING) begin
      if (stop_seen) m_stopping = 1'b1;
      if (m_flight.num() == 0 && (m_stopping || m_ptr == m_end)) begin
        m_stopping = 1'b0;
        m_end_pulse = 1'b1;
        if (m_ptr == m_end && !m_run_failed) begin
          m_state = S_DONE;
          dones++;
          if (m_ptr == LINE_SPACE) top_dones++;
          if (m_late_stop) late_stop_dones++;
          if (m_resumed_at_end) resume_dones++;
        end else begin
          m_state = S_STOPPED;
          stops++;
        end
      end
    end
    if (m_holes.size() == HOLE_ENTRIES && fail_valid) full_lists++;
    m_contexts = contexts_of(int'(share.contexts));
  endfunction

  function automatic void model_reset();
    m_state = S_IDLE;
    m_stopping = 1'b0;
    m_error = 1'b0;
    m_run_failed = 1'b0;
    m_late_stop = 1'b0;
    m_resumed_at_end = 1'b0;
    m_refused = 1'b0;
    m_code = C_OK;
    m_src = 0;
    m_dst = 0;
    m_base = 0;
    m_end = 0;
    m_ptr = 0;
    m_fail = 0;
    m_written = 0;
    m_holes.delete();
    m_flight.delete();
    m_end_pulse = 1'b0;
    m_contexts = contexts_of(int'(share.contexts));
    for (int t = 0; t < TAGS; t++) owner[t] = TAG_FREE;
  endfunction

  // CHECKS OF EVERY CYCLE
  function automatic void check_outputs();
    longint hole_expect;
    int index;
    bit request;
    expect_true(int'(status.state) == m_state, $sformatf(
                "STATE %0d, expected %0d", status.state, m_state));
    expect_true(status.stopping == m_stopping, $sformatf(
                "STOPPING %0b, expected %0b", status.stopping, m_stopping));
    expect_true(status.error == m_error, "ERROR");
    expect_true(status.refused == m_refused, $sformatf(
                "REFUSED %0b, expected %0b", status.refused, m_refused));
    expect_true(int'(status.code) == m_code, $sformatf(
                "CODE %0d, expected %0d", status.code, m_code));
    expect_true(int'(status.holes) == m_holes.size(), $sformatf(
                "HOLES %0d, expected %0d", status.holes, m_holes.size()));
    expect_true(longint'(ptr) == m_ptr, $sformatf(
                "PTR %h, expected %h", ptr, m_ptr));
    expect_true(longint'(fail_line) == m_fail, $sformatf(
                "FAIL %h, expected %h", fail_line, m_fail));
    expect_true(longint'(written) == m_written, $sformatf(
                "WRITTEN %0d, expected %0d", written, m_written));
    expect_true(end_pulse == m_end_pulse, $sformatf("end pulse %0b, expected %0b", end_pulse,
                                                    m_end_pulse));
    index = int'(hole_index);
    hole_expect = 0;
    if (index < m_holes.size()) hole_expect = m_holes[index];
    expect_true(hole_valid == (index < m_holes.size()), "hole VALID");
    expect_true(longint'(hole_line) == hole_expect, $sformatf(
                "hole %0d line %h, expected %h", hole_index, hole_line, hole_expect));

    expect_true(held == (m_state != S_IDLE), "held key IDs");
    if (m_state != S_IDLE) begin
      expect_true(int'(src) == m_src && int'(dst) == m_dst, "SRC and DST held");
      expect_true(out_src_cipher == m_src_cipher && out_src_integrity == m_src_integrity,
                  "SRC flags");
      expect_true(out_dst_cipher == m_dst_cipher && out_dst_integrity == m_dst_integrity,
                  "DST flags");
    end

    request = m_request();
    expect_true(req_valid == (request && !stall_early), $sformatf(
                "job request %0b, expected %0b (in flight %0d, holes %0d, CONTEXTS %0d, stall %0b)",
                req_valid, request, m_flight.num(), m_holes.size(), m_contexts, stall_early));
    if (request) begin
      expect_true(longint'(req_line.line) == m_ptr && req_line.job && int'(req_line.kid) == m_dst
                  && int'(req_line.src_kid) == m_src, "job line: line or key IDs");
      expect_true(req_line.cipher == m_dst_cipher && req_line.integrity == m_dst_integrity,
                  "job line: DST flags");
      expect_true(req_line.src_cipher == m_src_cipher && req_line.src_integrity == m_src_integrity,
                  "job line: SRC flags");
      expect_true(req_line.epoch == epoch && req_line.src_epoch == epoch && req_line.counted,
                  "job line: not counted in the epoch of this cycle");
      expect_true(req_line.err == ERR_NONE && !req_line.noop, "job line: error or empty");
    end

    for (int c = 0; c < CANDIDATES; c++) begin
      longint line;
      bit remap;
      bit dst_expect;
      bit must_wait;
      bit ptr_wait;
      line = longint'(cand_line[c]);
      remap = m_remapped(cand_valid[c], line, int'(cand_kid[c]));
      dst_expect = (line < m_ptr) && !m_is_hole(line);
      must_wait = remap && m_in_flight(line);
      ptr_wait = remap && line == m_ptr && request;
      expect_true(cand_remap[c] == remap, $sformatf(
                  "candidate %0d line %h kid %0d: remap %0b, expected %0b", c, line, cand_kid[c],
                  cand_remap[c], remap));
      if (remap) begin
        expect_true(cand_dst[c] == dst_expect, $sformatf(
                    "candidate %0d line %h: DST %0b, expected %0b (PTR %h)", c, line, cand_dst[c],
                    dst_expect, m_ptr));
      end
      expect_true(cand_wait[c] == must_wait, $sformatf(
                  "candidate %0d line %h: wait %0b, expected %0b", c, line, cand_wait[c],
                  must_wait));
      expect_true(cand_ptr_wait[c] == ptr_wait, $sformatf(
                  "candidate %0d line %h: wait at PTR %0b, expected %0b", c, line,
                  cand_ptr_wait[c], ptr_wait));
      if (remap) begin
        if (must_wait) waits_flight++;
        else if (ptr_wait) waits_ptr++;
        else if (dst_expect) served_dst++;
        else if (line < m_ptr) served_src_below++;
        else served_src_above++;
        if (line == m_base || line == m_end - 1) edge_hits++;
      end
    end
  endfunction

  // STIMULUS: KEY IDS AND REGION
  function automatic kid_t pick_kid();
    if ($urandom_range(99) < 80) return kid_t'($urandom_range(POOL_KIDS - 1));
    return kid_t'($urandom);
  endfunction

  function automatic void new_region();
    longint lines;
    longint base;
    int kind;
    kind = $urandom_range(99);
    if (kind < 4) lines = 0;
    else if (kind < 4 + huge_pct) lines = {$urandom} % WORD_SPACE;
    else lines = $urandom_range(1, lines_max);
    if ($urandom_range(99) < top_pct) begin
      // The region ends one below the top, at the top, or one or two past it
      base = LINE_SPACE - lines - 1 + longint'($urandom_range(3));
      if (base >= LINE_SPACE) base = LINE_SPACE - 1;
    end else if (lines > 0 && $urandom_range(99) < 90) begin
      base = random_line() % (LINE_SPACE - lines + 1);
    end else begin
      base = random_line();
    end
    cfg.base  = line_idx_t'(base);
    cfg.lines = 32'(lines);
  endfunction

  function automatic void new_kids();
    cfg.src = pick_kid();
    cfg.dst = ($urandom_range(99) < 10) ? cfg.src : pick_kid();
  endfunction

  // Flags of key IDs change only where the key unit would take a command
  function automatic void change_key_flags();
    kid_t kid;
    kid = pick_kid();
    if (kid == 0) return;
    if (!scramble && m_state != S_IDLE && (int'(kid) == m_src || int'(kid) == m_dst)) return;
    kid_valid[kid] = ($urandom_range(99) >= invalid_pct);
    kid_cipher[kid] = $urandom_range(1) ? CIPH_XTS256 : CIPH_XTS128;
    kid_integrity[kid] = 1'($urandom);
  endfunction

  // STIMULUS: REGISTER WRITES
  // One write at a time with a gap after it, as over APB, so a register
  // reaches the job at least a cycle before the next access phase.
  function automatic void drive_apb();
    ctrl_valid = 1'b0;
    ctrl = 4'($urandom);
    if (apb_wait > 0) begin
      apb_wait--;
      return;
    end
    if ($urandom_range(99) >= apb_pct) return;
    apb_wait = $urandom_range(1, 4);
    case ($urandom_range(9))
      0, 1: begin
        if (m_state == S_IDLE || scramble) new_region();
      end
      2: begin
        if (m_state == S_IDLE || scramble) new_kids();
      end
      3: begin
        if (ctx_fixed != 0) share.contexts = REKEY_CTX_W'(ctx_fixed);
        else if (wild_contexts) share.contexts = REKEY_CTX_W'($urandom);
        else share.contexts = REKEY_CTX_W'($urandom_range(1, 16));
        share.weight = WEIGHT_W'($urandom);
        share.cap = CAP_W'($urandom);
      end
      default: begin
        ctrl_valid = 1'b1;
        if ($urandom_range(99) < random_cmd_pct) begin
          ctrl = 4'($urandom);
        end else begin
          case (m_state)
            S_IDLE: ctrl = settling ? CMD_STOP : CMD_START;
            S_RUNNING: ctrl = (settling || $urandom_range(99) < stop_pct) ? CMD_STOP : 4'b0000;
            S_DONE: ctrl = CMD_RELEASE;
            default: ctrl = (settling || $urandom_range(3) == 0) ? CMD_RELEASE : CMD_RESUME;
          endcase
          if (ctrl == 4'b0000) ctrl_valid = 1'b0;
        end
        if (settling && ctrl_valid && $countones(ctrl) == 1 && ctrl[0]) ctrl_valid = 1'b0;
      end
    endcase
  endfunction

  // STIMULUS: KEY COMMANDS RUNNING
  function automatic void drive_key_busy();
    if ($urandom_range(99) < 5) begin
      key_busy = ($urandom_range(99) < busy_pct);
      case ($urandom_range(3))
        0: key_busy_kid = cfg.src;
        1: key_busy_kid = cfg.dst;
        default: key_busy_kid = pick_kid();
      endcase
    end
    if ($urandom_range(999) < 5) epoch ^= 1'b1;
    stall_early = ($urandom_range(999) < stall_pct);
    if ($urandom_range(99) < 2) change_key_flags();
    if (scramble && m_state != S_IDLE && apb_wait > 1 && $urandom_range(999) < 5) begin
      new_region();
      new_kids();
      apb_wait = 2;
    end
  endfunction

  // STIMULUS: TRACKER ENDS AND ADMISSION GRANTS
  function automatic void drive_lines();
    int order[$];
    int ending[$];
    int free_tags[$];
    done_valid = 1'b0;
    fail_valid = 1'b0;
    grant = 1'b0;
    done_tag = rmw_tag_t'($urandom);
    fail_tag = rmw_tag_t'($urandom);
    grant_tag = rmw_tag_t'($urandom);

    // Tags held by the I/O port come and go
    for (int t = 0; t < TAGS; t++) begin
      if (owner[t] == TAG_HOST && due[t] <= cycle) owner[t] = TAG_FREE;
    end
    if ($urandom_range(99) < host_pct) begin
      int t;
      t = $urandom_range(TAGS - 1);
      if (owner[t] == TAG_FREE) begin
        owner[t] = TAG_HOST;
        due[t] = cycle + $urandom_range(lat_min, lat_max);
      end
    end

    // At most one B and one failure a cycle, the rest wait
    for (int t = 0; t < TAGS; t++) order.push_back(t);
    order.shuffle();
    foreach (order[i]) begin
      int t;
      t = order[i];
      if (owner[t] != TAG_JOB || due[t] > cycle) continue;
      if (fate[t] != END_DONE && !fail_valid) begin
        fail_valid = 1'b1;
        fail_tag = rmw_tag_t'(t);
        ending.push_back(t);
        fails++;
        if (fate[t] == END_DS_WR) done_errs++;
      end else if (fate[t] == END_DONE && !done_valid) begin
        done_valid = 1'b1;
        done_tag = rmw_tag_t'(t);
        ending.push_back(t);
      end
    end

    if (m_request() && !stall_early && $urandom_range(99) < grant_pct) begin
      for (int t = 0; t < TAGS; t++) if (owner[t] == TAG_FREE) free_tags.push_back(t);
      if (ending.size() > 0 && (free_tags.size() == 0 || $urandom_range(99) < reuse_pct)) begin
        free_tags.delete();
        free_tags.push_back(ending[$urandom_range(ending.size() - 1)]);
        reuses++;
      end
      if (free_tags.size() > 0) begin
        int t;
        int roll;
        t = free_tags[$urandom_range(free_tags.size() - 1)];
        grant = 1'b1;
        grant_tag = rmw_tag_t'(t);
        grants++;
        roll = $urandom_range(99);
        if (roll < fail_pct) fate[t] = END_FAIL;
        else if (roll < fail_pct + err_pct) fate[t] = END_DS_WR;
        else fate[t] = END_DONE;
      end
    end
    foreach (ending[i]) owner[ending[i]] = TAG_FREE;
    if (grant) begin
      owner[int'(grant_tag)] = TAG_JOB;
      due[int'(grant_tag)] = cycle + $urandom_range(lat_min, lat_max);
    end
  endfunction

  // STIMULUS: REGULATOR CANDIDATES
  function automatic longint pick_line();
    longint line;
    case ($urandom_range(11))
      0: line = m_base;
      1: line = m_base - 1;
      2: line = m_end - 1;
      3: line = m_end;
      4: line = m_ptr;
      5: line = m_ptr - 1;
      6: line = m_ptr + 1;
      7: begin
        line = m_ptr;
        foreach (m_flight[t]) if ($urandom_range(1) == 0) line = m_flight[t];
      end
      8: line = (m_holes.size() > 0) ? m_holes[$urandom_range(m_holes.size() - 1)] : m_ptr;
      9: line = random_line();
      default: begin
        if (m_end > m_base) line = m_base + {$urandom, $urandom} % (m_end - m_base);
        else line = random_line();
      end
    endcase
    if (line < 0) line = LINE_SPACE - 1;
    return line % LINE_SPACE;
  endfunction

  function automatic void drive_candidates();
    for (int c = 0; c < CANDIDATES; c++) begin
      cand_valid[c] = ($urandom_range(99) < 85);
      cand_line[c]  = line_idx_t'(pick_line());
      case ($urandom_range(5))
        0, 1: cand_kid[c] = kid_t'(m_src);
        2, 3: cand_kid[c] = kid_t'(m_dst);
        4: cand_kid[c] = 0;
        default: cand_kid[c] = kid_t'($urandom);
      endcase
    end
    hole_index = REKEY_HOLE_W'($urandom);
  endfunction

  // ONE CYCLE
  // Inputs are set at the falling edge and every output is read just after,
  // so both belong to the cycle that ends at the next rising edge.
  task automatic cycle_step();
    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) begin
        rst_n = 1'b1;
        model_reset();
      end
    end else if (reset_gap > 0 && !settling && $urandom_range(reset_gap - 1) == 0) begin
      rst_n = 1'b0;
      reset_left = $urandom_range(1, 4);
      resets++;
    end
    if (!rst_n) begin
      ctrl_valid = 1'b0;
      grant = 1'b0;
      done_valid = 1'b0;
      fail_valid = 1'b0;
      apb_wait = 1;
      return;
    end

    drive_key_busy();
    drive_apb();
    drive_lines();
    drive_candidates();
    #1;
    check_outputs();
    if (end_pulse) end_pulses++;
    model_step();
  endtask

  always @(negedge clk) cycle_step();
  always @(posedge clk) cycle <= cycle + 1;

  // SETTINGS OF EACH TEST
  task automatic defaults();
    cycles = 200000;
    apb_pct = 20;
    random_cmd_pct = 10;
    stop_pct = 10;
    grant_pct = 60;
    reuse_pct = 10;
    host_pct = 10;
    lat_min = 4;
    lat_max = 60;
    fail_pct = 3;
    err_pct = 1;
    lines_max = 40;
    huge_pct = 3;
    top_pct = 3;
    busy_pct = 10;
    invalid_pct = 10;
    scramble = 1'b0;
    wild_contexts = 1'b0;
    reset_gap = 0;
    ctx_fixed = 0;
    stall_pct = 20;
  endtask

  task automatic settings();
    case (test_name)
      "rekey_unit_states": ;
      "rekey_unit_refusals": begin
        apb_pct = 60;
        random_cmd_pct = 40;
        stop_pct = 30;
        busy_pct = 40;
        invalid_pct = 30;
        huge_pct = 20;
        top_pct = 20;
        lines_max = 60;
        fail_pct = 30;
      end
      "rekey_unit_holes": begin
        fail_pct = 25;
        err_pct = 3;
        stop_pct = 2;
        lines_max = 200;
        host_pct = 2;
      end
      "rekey_unit_remap": begin
        scramble = 1'b1;
        lines_max = 300;
        lat_min = 20;
        lat_max = 120;
        fail_pct = 5;
        top_pct = 10;
      end
      "rekey_unit_contexts": begin
        wild_contexts = 1'b1;
        grant_pct = 90;
        host_pct = 1;
        lat_min = 40;
        lat_max = 200;
        fail_pct = 0;
        err_pct = 0;
        stop_pct = 2;
        lines_max = 600;
      end
      "rekey_unit_reset": begin
        reset_gap = 3000;
        lines_max = 500;
        fail_pct = 5;
      end
      "rekey_unit_end": begin
        stop_pct = 60;
        apb_pct = 50;
        lines_max = 6;
        lat_min = 2;
        lat_max = 30;
        fail_pct = 8;
      end
      "rekey_unit_top": begin
        top_pct = 60;
        lines_max = 100;
        huge_pct = 10;
      end
      default: fail({"unknown test ", test_name});
    endcase
    void'($value$plusargs("CYCLES=%d", cycles));
    void'($value$plusargs("FAIL=%d", fail_pct));
    void'($value$plusargs("GRANT=%d", grant_pct));
    void'($value$plusargs("CONTEXTS=%d", ctx_fixed));
    void'($value$plusargs("RESET_GAP=%d", reset_gap));
  endtask

  // What each test must have met, beside the checks of every cycle
  task automatic final_checks();
    int codes_missing;
    string codes;
    $display("checks %0d, grants %0d, fails %0d, DS_WR %0d, DONE %0d, STOPPED %0d, resets %0d",
             checks, grants, fails, done_errs, dones, stops, resets);
    codes = "";
    for (int k = 0; k < CODES; k++) codes = {codes, $sformatf(" %0d", codes_seen[k])};
    $display("taken START %0d STOP %0d RESUME %0d RELEASE %0d, codes 0 to 9 seen%s", taken_seen[0],
             taken_seen[1], taken_seen[2], taken_seen[3], codes);
    $display("waits on lines in flight %0d, on PTR %0d, served DST %0d, SRC below PTR %0d, above %0d",
             waits_flight, waits_ptr, served_dst, served_src_below, served_src_above);
    $display("full hole lists %0d, same-cycle tag reuses %0d, jobs ending at the top %0d",
             full_lists, reuses, top_jobs);
    codes = "";
    for (int k = 1; k <= 16; k++) codes = {codes, $sformatf(" %0d", max_flight[k])};
    $display("most lines in flight under CONTEXTS 1 to 16:%s", codes);
    expect_true(checks > 100000, "too few checks");
    expect_true(end_pulses > 0, "no end pulse");
    expect_true(grants > 500 && dones > 10 && stops > 5, "too few jobs ran to their end");
    expect_true(waits_flight > 0 && waits_ptr > 0 && served_dst > 0 && served_src_above > 0,
                "a remap case was never met");
    case (test_name)
      "rekey_unit_refusals": begin
        codes_missing = 0;
        for (int k = 0; k < CODES; k++) if (codes_seen[k] == 0) codes_missing++;
        expect_true(codes_missing == 0, "a refusal code was never seen");
      end
      "rekey_unit_holes": begin
        expect_true(full_lists > 0 && codes_seen[C_HOLES_FULL] > 0, "the hole list never filled");
        expect_true(served_src_below > 0, "no hole was served with SRC");
        expect_true(done_errs > 0, "no job write ended in DS_WR");
      end
      "rekey_unit_contexts": begin
        for (int k = 1; k <= 16; k++) begin
          expect_true(max_flight[k] >= k, $sformatf(
                      "CONTEXTS %0d held at most %0d lines in flight", k, max_flight[k]));
        end
      end
      "rekey_unit_reset": expect_true(resets > 20, "too few resets");
      "rekey_unit_end": begin
        $display("DONE after a late STOP %0d, after a RESUME at the end %0d", late_stop_dones,
                 resume_dones);
        expect_true(late_stop_dones > 0 && resume_dones > 0, "no late STOP or RESUME at the end");
      end
      "rekey_unit_top": begin
        expect_true(top_jobs > 0 && codes_seen[C_PAST_TOP] > 0, "no job at the top");
        expect_true(top_dones > 0, "no job at the top reached DONE");
      end
      "rekey_unit_remap": expect_true(served_src_below > 0 && edge_hits > 0, "remap edges not met");
      default: ;
    endcase
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "rekey_unit_states";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    defaults();
    settings();
    cycle = 0;
    checks = 0;
    settling = 1'b0;
    apb_wait = 0;
    reset_left = 0;
    epoch = 1'b0;
    stall_early = 1'b0;
    for (int k = 0; k < NUM_KIDS; k++) begin
      kid_valid[k] = (k == 0) || ($urandom_range(99) >= invalid_pct);
      kid_cipher[k] = (k == 0) ? CIPH_BYPASS : ($urandom_range(1) ? CIPH_XTS256 : CIPH_XTS128);
      kid_integrity[k] = (k != 0) && 1'($urandom);
    end
    cfg = '0;
    share = '0;
    share.contexts = REKEY_CTX_W'((ctx_fixed != 0) ? ctx_fixed : 8);
    key_busy = 1'b0;
    key_busy_kid = '0;
    ctrl_valid = 1'b0;
    ctrl = '0;
    grant = 1'b0;
    done_valid = 1'b0;
    fail_valid = 1'b0;
    cand_valid = '0;
    new_region();
    new_kids();
    model_reset();

    rst_n = 1'b0;
    reset_left = 3;
    repeat (cycles) @(posedge clk);

    // No new job, then every job stops or ends and is released
    settling = 1'b1;
    repeat (SETTLE) @(posedge clk);
    final_checks();
    $display("TEST PASSED");
    $finish;
  end

endmodule
