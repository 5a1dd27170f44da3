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
    output logic [WIDTH-1:0]  o_rd_data   // cycle after a read and held, old data on a same-cycle write
);

`ifdef IME_SYNTH_MACROS
  localparam int MAX_FLOP_BITS = 4096;

  if (DEPTH * WIDTH > MAX_FLOP_BITS) begin : g_macro
    // ASAP7 register files, 128 x 64 with one read and one write port
    localparam int MACRO_DEPTH = 128;
    localparam int MACRO_ADDR_W = 7;
    localparam int MACRO_W = 64;
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
    localparam int PAD_W = COLS * MACRO_W;
    localparam int LOW_W = (ADDR_W < MACRO_ADDR_W) ? ADDR_W : MACRO_ADDR_W;

    logic [MACRO_ADDR_W-1:0] wr_addr;
    logic [MACRO_ADDR_W-1:0] rd_addr;
    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] rd_row;
    logic [ROW_W-1:0] rd_row_r;
    logic             read_r;
    logic [PAD_W-1:0] wr_data;
    logic [PAD_W-1:0] row_rdata [ROWS];
    logic [WIDTH-1:0] hold_r;

    if (ROWS > 1) begin : g_row
      assign wr_row = ROW_W'(i_wr_addr >> MACRO_ADDR_W);
      assign rd_row = ROW_W'(i_rd_addr >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end

    always_comb begin
      wr_addr = '0;
      wr_addr[LOW_W-1:0] = i_wr_addr[LOW_W-1:0];
      rd_addr = '0;
      rd_addr[LOW_W-1:0] = i_rd_addr[LOW_W-1:0];
      wr_data = '0;
      wr_data[WIDTH-1:0] = i_wr_data;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_rows
      for (genvar c = 0; c < COLS; c++) begin : g_cols
        fakeregfile_128x64 u_macro (
            .wclk     (i_clk),
            .wen_in   (i_wr_en && (wr_row == ROW_W'(r))),
            .waddr_in (wr_addr),
            .wdata_in (wr_data[c*MACRO_W+:MACRO_W]),
            .wmask_in ({MACRO_W{1'b1}}),
            .rclk     (i_clk),
            .ren_in   (i_rd_en && (rd_row == ROW_W'(r))),
            .raddr_in (rd_addr),
            .rdata_out(row_rdata[r][c*MACRO_W+:MACRO_W])
        );
      end
    end

    // The macro output is only defined after a read, so a copy keeps the
    // held value of the flop model between reads.
    always_ff @(posedge i_clk) begin
      read_r <= i_rd_en;
      if (i_rd_en) rd_row_r <= rd_row;
      hold_r <= o_rd_data;
    end

    assign o_rd_data = read_r ? row_rdata[rd_row_r][WIDTH-1:0] : hold_r;

  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_wr_en) mem[i_wr_addr] <= i_wr_data;
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) o_rd_data <= mem[i_rd_addr];
    end
  end

`else
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_wr_en) mem[i_wr_addr] <= i_wr_data;
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_en) o_rd_data <= mem[i_rd_addr];
  end
`endif

endmodule
