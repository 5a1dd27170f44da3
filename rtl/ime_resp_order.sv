// Per-ID response order kept by linking same-ID entries and queueing those ready to leave.
module ime_resp_order #(
    parameter int ENTRIES = 128,
    parameter int IDX_W = $clog2(ENTRIES),
    parameter int ID_W = 8,
    parameter int DONES = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // ALLOCATION
    input logic             i_alloc_valid,
    input logic [IDX_W-1:0] i_alloc_idx,
    input logic [ ID_W-1:0] i_alloc_id,

    // COMPLETIONS (each entry completes once)
    input logic [DONES-1:0]            i_done_valid,
    input logic [DONES-1:0][IDX_W-1:0] i_done_idx,

    // READY QUEUE (completed entries at the head of their ID)
    output logic             o_ready_valid,
    output logic [IDX_W-1:0] o_ready_idx,
    input  logic             i_pop,          // queue head released

    // RELEASE OF A COMPLETION THAT SKIPS THE QUEUE
    input logic             i_bypass_valid,
    input logic [IDX_W-1:0] i_bypass_idx,

    // ENTRY STATE
    output logic [ENTRIES-1:0]           o_head,
    output logic [ENTRIES-1:0][ID_W-1:0] o_id
);

  localparam int NUM_IDS = 1 << ID_W;
  localparam int PUSHES = DONES + 1;
  localparam int PUSH_CNT_W = $clog2(PUSHES + 1);
  localparam int CNT_W = IDX_W + 1;

  // ENTRY STATE
  logic [ENTRIES-1:0][ID_W-1:0] id_r;
  logic [ENTRIES-1:0][ID_W-1:0] id_nxt;
  logic [ENTRIES-1:0][IDX_W-1:0] next_r;
  logic [ENTRIES-1:0][IDX_W-1:0] next_nxt;
  logic [ENTRIES-1:0] next_valid_r;
  logic [ENTRIES-1:0] next_valid_nxt;
  logic [ENTRIES-1:0] head_r;
  logic [ENTRIES-1:0] head_nxt;
  logic [ENTRIES-1:0] done_r;
  logic [ENTRIES-1:0] done_nxt;

  // TAIL TABLE
  logic [NUM_IDS-1:0][IDX_W-1:0] tail_r;
  logic [NUM_IDS-1:0][IDX_W-1:0] tail_nxt;
  logic [NUM_IDS-1:0] tail_valid_r;
  logic [NUM_IDS-1:0] tail_valid_nxt;

  // READY QUEUE
  logic [ENTRIES-1:0][IDX_W-1:0] queue_r;
  logic [ENTRIES-1:0][IDX_W-1:0] queue_nxt;
  logic [IDX_W-1:0] rd_ptr_r;
  logic [IDX_W-1:0] wr_ptr_r;
  logic [CNT_W-1:0] count_r;
  logic [CNT_W-1:0] count_nxt;
  logic [PUSHES-1:0] push_valid;
  logic [PUSHES-1:0][IDX_W-1:0] push_idx;
  logic [PUSH_CNT_W-1:0] push_count;

  // RELEASE AND SUCCESSOR
  logic [IDX_W-1:0] queue_head;
  logic release_valid;
  logic [IDX_W-1:0] release_idx;
  logic succ_valid;
  logic [IDX_W-1:0] succ_idx;
  logic succ_done_now;

  // ALLOCATION LINK
  logic [IDX_W-1:0] alloc_tail;
  logic tail_leaving;
  logic link;

  assign queue_head = queue_r[rd_ptr_r];
  assign o_ready_valid = (count_r != '0);
  assign o_ready_idx = queue_head;
  assign o_head = head_r;
  assign o_id = id_r;

  assign release_valid = i_pop || i_bypass_valid;
  assign release_idx = i_pop ? queue_head : i_bypass_idx;

  // The successor is looked up for both release sources before the late pop selects one.
  assign succ_valid = i_pop ? next_valid_r[queue_head] : (i_bypass_valid && next_valid_r[i_bypass_idx]);
  assign succ_idx = i_pop ? next_r[queue_head] : next_r[i_bypass_idx];

  always_comb begin
    succ_done_now = 1'b0;
    for (int k = 0; k < DONES; k++) begin
      if (i_done_valid[k] && (i_done_idx[k] == succ_idx)) succ_done_now = 1'b1;
    end
  end

  // A tail that leaves in this cycle is no predecessor, so the new entry starts as head.
  assign alloc_tail = tail_r[i_alloc_id];
  assign tail_leaving = (i_pop && (queue_head == alloc_tail))
      || (i_bypass_valid && (i_bypass_idx == alloc_tail));
  assign link = i_alloc_valid && tail_valid_r[i_alloc_id] && !tail_leaving;

  // READY PUSHES
  always_comb begin
    for (int k = 0; k < DONES; k++) begin
      push_valid[k] = i_done_valid[k] && head_r[i_done_idx[k]];
      push_idx[k]   = i_done_idx[k];
    end
    push_valid[DONES] = succ_valid && (done_r[succ_idx] || succ_done_now);
    push_idx[DONES]   = succ_idx;
  end

  always_comb begin
    queue_nxt  = queue_r;
    push_count = '0;
    for (int k = 0; k < PUSHES; k++) begin
      if (push_valid[k]) begin
        queue_nxt[wr_ptr_r+IDX_W'(push_count)] = push_idx[k];
        push_count = push_count + 1'b1;
      end
    end
    count_nxt = count_r + CNT_W'(push_count) - CNT_W'(i_pop);
  end

  // ENTRY UPDATE
  always_comb begin
    id_nxt = id_r;
    next_nxt = next_r;
    next_valid_nxt = next_valid_r;
    head_nxt = head_r;
    done_nxt = done_r;

    for (int k = 0; k < DONES; k++) begin
      if (i_done_valid[k]) done_nxt[i_done_idx[k]] = 1'b1;
    end

    if (release_valid) head_nxt[release_idx] = 1'b0;
    if (succ_valid) head_nxt[succ_idx] = 1'b1;

    if (link) begin
      next_nxt[alloc_tail] = i_alloc_idx;
      next_valid_nxt[alloc_tail] = 1'b1;
    end

    if (i_alloc_valid) begin
      id_nxt[i_alloc_idx] = i_alloc_id;
      head_nxt[i_alloc_idx] = !link;
      next_valid_nxt[i_alloc_idx] = 1'b0;
      done_nxt[i_alloc_idx] = 1'b0;
    end
  end

  // TAIL UPDATE
  always_comb begin
    tail_nxt = tail_r;
    tail_valid_nxt = tail_valid_r;

    if (release_valid && !next_valid_r[release_idx]) tail_valid_nxt[id_r[release_idx]] = 1'b0;

    if (i_alloc_valid) begin
      tail_nxt[i_alloc_id] = i_alloc_idx;
      tail_valid_nxt[i_alloc_id] = 1'b1;
    end
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r <= '0;
      head_r <= '0;
      done_r <= '0;
      tail_valid_r <= '0;
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r <= '0;
    end else begin
      next_valid_r <= next_valid_nxt;
      head_r <= head_nxt;
      done_r <= done_nxt;
      tail_valid_r <= tail_valid_nxt;
      rd_ptr_r <= rd_ptr_r + IDX_W'(i_pop);
      wr_ptr_r <= wr_ptr_r + IDX_W'(push_count);
      count_r <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    id_r <= id_nxt;
    next_r <= next_nxt;
    tail_r <= tail_nxt;
    queue_r <= queue_nxt;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [ENTRIES-1:0] used_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
    end else begin
      if (release_valid) used_r[release_idx] <= 1'b0;
      if (i_alloc_valid) used_r[i_alloc_idx] <= 1'b1;
    end
  end

  initial begin
    assert (ENTRIES == (1 << IDX_W))
    else $fatal(1, "ENTRIES must be a power of two");
  end

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> !used_r[i_alloc_idx]);

  a_pop_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_ready_valid && done_r[queue_head]);

  a_one_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_pop && i_bypass_valid));

  // An entry leaves only as the head of its ID
  a_release_at_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_valid |-> used_r[release_idx] && head_r[release_idx]);

  a_tail_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (release_valid && !next_valid_r[release_idx])
      |-> tail_valid_r[id_r[release_idx]] && (tail_r[id_r[release_idx]] == release_idx));

  a_queue_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(count_r) + int'(push_count)) <= ENTRIES);

  for (genvar k = 0; k < DONES; k++) begin : g_done_checks
    a_done_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_done_valid[k] |-> used_r[i_done_idx[k]] && !done_r[i_done_idx[k]]
        && !(i_alloc_valid && (i_alloc_idx == i_done_idx[k])));
  end

  for (genvar k = 1; k < DONES; k++) begin : g_done_distinct
    a_done_distinct :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_done_valid[0] && i_done_valid[k]) |-> (i_done_idx[0] != i_done_idx[k]));
  end
`endif

endmodule
