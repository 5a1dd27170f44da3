// Round-robin pick of one request per cycle.
module ime_rr_pick #(
    parameter int N = 8,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    input  logic             i_take,    // the pick is used this cycle
    output logic             o_valid,
    output logic [    N-1:0] o_onehot,
    output logic [IDX_W-1:0] o_idx
);

  logic [    N-1:0] after_r;  // positions after the last pick taken
  logic [    N-1:0] after_nxt;
  logic             high_valid;
  logic [    N-1:0] high_onehot;
  logic [IDX_W-1:0] high_idx;
  logic             any_valid;
  logic [    N-1:0] any_onehot;
  logic [IDX_W-1:0] any_idx;

  ime_pick_first #(
      .N(N)
  ) u_high (
      .i_req(i_req & after_r),
      .o_valid(high_valid),
      .o_onehot(high_onehot),
      .o_idx(high_idx)
  );

  ime_pick_first #(
      .N(N)
  ) u_any (
      .i_req(i_req),
      .o_valid(any_valid),
      .o_onehot(any_onehot),
      .o_idx(any_idx)
  );

  assign o_valid  = any_valid;
  assign o_onehot = high_valid ? high_onehot : any_onehot;
  assign o_idx    = high_valid ? high_idx : any_idx;

  // POINTER
  always_comb begin
    after_nxt = o_onehot;
    for (int s = 1; s < N; s = s * 2) begin
      after_nxt = after_nxt | (after_nxt << s);
    end
    after_nxt = after_nxt << 1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      after_r <= '0;
    end else if (i_take && o_valid) begin
      after_r <= after_nxt;
    end
  end

endmodule
