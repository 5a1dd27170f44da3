// Round-robin pick registered one cycle ahead of its use.
module ime_rr_candidate #(
    parameter int N = 8,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    input  logic             i_take,   // the candidate is used this cycle
    output logic             o_valid,
    output logic [IDX_W-1:0] o_idx
);

  logic [N-1:0] avail;
  logic load;
  logic pick_found;
  logic [IDX_W-1:0] pick_idx;
  logic valid_r;
  logic [IDX_W-1:0] idx_r;

  // PICK
  // The held candidate is masked, so a reload in its take cycle never picks it again.
  always_comb begin
    avail = i_req;
    if (valid_r) avail[idx_r] = 1'b0;
  end

  assign load = !valid_r || i_take;

  ime_rr_pick #(
      .N(N)
  ) u_pick (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req(avail),
      .i_take(load),
      .o_valid(pick_found),
      // verilator lint_off PINCONNECTEMPTY
      .o_onehot(),
      // verilator lint_on PINCONNECTEMPTY
      .o_idx(pick_idx)
  );

  // CANDIDATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      idx_r   <= '0;
    end else if (load) begin
      valid_r <= pick_found;
      idx_r   <= pick_idx;
    end
  end

  assign o_valid = valid_r;
  assign o_idx   = idx_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic held_r;
  logic [IDX_W-1:0] held_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) held_r <= 1'b0;
    else held_r <= valid_r && !i_take;
    held_idx_r <= idx_r;
  end

  a_candidate_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r |-> i_req[idx_r]);

  a_held_until_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_r |-> valid_r && (idx_r == held_idx_r));
`endif

endmodule
