// Two-port RAM wrapper, one read and one write port, registered read.
module ime_ram_1r1w #(
    parameter int DEPTH  = 128,
    parameter int WIDTH  = 512,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_wr_en,
    input logic [ADDR_W-1:0] i_wr_addr,
    input logic [WIDTH-1:0] i_wr_data,
    input logic i_rd_en,
    input logic [ADDR_W-1:0] i_rd_addr,
    output logic [WIDTH-1:0]  o_rd_data   // cycle after a read; old data when written in the same cycle
);

  // Synthesis maps arrays above 4,096 bits to ASAP7 macros here and keeps
  // the rest in flops.
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_wr_en) mem[i_wr_addr] <= i_wr_data;
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_en) o_rd_data <= mem[i_rd_addr];
  end

endmodule
