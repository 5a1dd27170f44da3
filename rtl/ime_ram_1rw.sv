// Single-port RAM wrapper with a registered read.
module ime_ram_1rw #(
    parameter int DEPTH  = 512,
    parameter int WIDTH  = 288,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata   // cycle after a read
);

  // Synthesis maps arrays above 4,096 bits to ASAP7 macros here and keeps
  // the rest in flops. The read data holds over a write cycle.
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) mem[i_addr] <= i_wdata;
      else o_rdata <= mem[i_addr];
    end
  end

endmodule
