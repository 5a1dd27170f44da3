// Queue of tags that takes several pushes per cycle in port order and gives one per cycle.
module ime_tag_queue #(
    parameter int N = 128,
    parameter int W = 7,
    parameter int PUSHES = 4,
    localparam int PTR_W = $clog2(N)
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic [PUSHES-1:0]        i_push_valid,
    input  logic [PUSHES-1:0][W-1:0] i_push_tag,
    input  logic                     i_pop,
    output logic                     o_valid,
    output logic [     W-1:0]        o_tag
);

  logic [    W-1:0] mem_r    [     N];
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [  PTR_W:0] count_r;
  logic [PTR_W-1:0] slot     [PUSHES];
  logic [  PTR_W:0] pushes;

  // Pushes are packed behind the write pointer in port order
  always_comb begin
    pushes = '0;
    for (int k = 0; k < PUSHES; k++) begin
      slot[k] = wr_ptr_r + PTR_W'(pushes);
      pushes  = pushes + (PTR_W + 1)'(i_push_valid[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < PUSHES; k++) begin
      if (i_push_valid[k]) mem_r[slot[k]] <= i_push_tag[k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_r + PTR_W'(pushes);
      if (i_pop) rd_ptr_r <= rd_ptr_r + PTR_W'(1);
      count_r <= count_r + pushes - (PTR_W + 1)'(i_pop);
    end
  end

  assign o_valid = (count_r != '0);
  assign o_tag   = mem_r[rd_ptr_r];

  // ASSERTIONS

  if (N != (1 << PTR_W)) begin : g_depth_check
    $error("tag queue depth must be a power of two");
  end

`ifndef SYNTHESIS

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid)
  else $error("pop from an empty tag queue");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(count_r) + 32'(pushes) - 32'(i_pop) <= N)
  else $error("tag queue overflow");
`endif

endmodule
