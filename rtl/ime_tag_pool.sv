// Free tag list that keeps the next tag to hand out in a register.
module ime_tag_pool #(
    parameter int N = 128,
    parameter int FREES = 2,
    localparam int TAG_W = $clog2(N)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_alloc,       // o_tag is taken this cycle
    output logic                        o_valid,
    output logic [TAG_W-1:0]            o_tag,
    input  logic [FREES-1:0]            i_free_valid,
    input  logic [FREES-1:0][TAG_W-1:0] i_free_tag
);

  logic [    N-1:0] free_r;  // free tags other than the one in o_tag
  logic [    N-1:0] freed;
  logic [    N-1:0] avail;
  logic             head_valid_r;
  logic [TAG_W-1:0] head_r;
  logic             refill;
  logic             pick_valid;
  logic [    N-1:0] pick_onehot;
  logic [TAG_W-1:0] pick_idx;

  // FREES
  // Tags freed this cycle can refill the head at once, so a tag freed in one cycle can be handed
  // out in the next.
  always_comb begin
    freed = '0;
    for (int k = 0; k < FREES; k++) begin
      if (i_free_valid[k]) freed[i_free_tag[k]] = 1'b1;
    end
  end

  assign avail  = free_r | freed;
  assign refill = !head_valid_r || i_alloc;

  ime_pick_first #(
      .N(N)
  ) u_pick (
      .i_req(avail),
      .o_valid(pick_valid),
      .o_onehot(pick_onehot),
      .o_idx(pick_idx)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b1;
      head_r       <= '0;
      free_r       <= {{(N - 1) {1'b1}}, 1'b0};
    end else if (refill) begin
      head_valid_r <= pick_valid;
      head_r       <= pick_idx;
      free_r       <= avail & ~pick_onehot;
    end else begin
      free_r <= avail;
    end
  end

  assign o_valid = head_valid_r;
  assign o_tag   = head_r;

  // ASSERTIONS

`ifndef SYNTHESIS
  generate
    for (genvar k = 0; k < FREES; k++) begin : g_free_checks
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_free_valid[k] |-> !free_r[i_free_tag[k]] && !(head_valid_r && head_r == i_free_tag[k]))
      else $error("tag %0d freed twice", i_free_tag[k]);
      if (N < (1 << TAG_W)) begin : g_range
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_free_valid[k] |-> i_free_tag[k] < TAG_W'(N))
        else $error("freed tag out of range");
      end
      for (genvar m = k + 1; m < FREES; m++) begin : g_pair
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_free_valid[k] && i_free_valid[m] |-> i_free_tag[k] != i_free_tag[m])
        else $error("one tag freed on two ports");
      end
    end
  endgenerate

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> head_valid_r)
  else $error("tag taken from an empty pool");
`endif

endmodule
