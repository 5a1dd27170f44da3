// Lowest or highest set bit of a request vector.
module ime_pick_first #(
    parameter int N = 8,
    parameter bit FROM_TOP = 1'b0,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [    N-1:0] i_req,
    output logic             o_valid,
    output logic [    N-1:0] o_onehot,
    output logic [IDX_W-1:0] o_idx
);

  logic [N-1:0] req;
  logic [N-1:0] ahead;  // some request of higher priority is set
  logic [N-1:0] onehot;

  // ORDER
  always_comb begin
    for (int i = 0; i < N; i++) begin
      req[i] = FROM_TOP ? i_req[N-1-i] : i_req[i];
    end
  end

  // PREFIX OR
  // Doubling shifts keep the prefix OR at log depth instead of a ripple chain.
  always_comb begin
    ahead = req;
    for (int s = 1; s < N; s = s * 2) begin
      ahead = ahead | (ahead << s);
    end
    ahead = ahead << 1;
  end

  assign onehot = req & ~ahead;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      o_onehot[i] = FROM_TOP ? onehot[N-1-i] : onehot[i];
    end
  end

  // ENCODE
  always_comb begin
    o_idx = '0;
    for (int i = 0; i < N; i++) begin
      if (o_onehot[i]) o_idx = o_idx | IDX_W'(i);
    end
  end

  assign o_valid = |i_req;

endmodule
