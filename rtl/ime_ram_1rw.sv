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
    output logic [ WIDTH-1:0] o_rdata   // cycle after a read, held until the next read
);

`ifdef IME_SYNTH_MACROS
  localparam int MAX_FLOP_BITS = 4096;

  if (DEPTH * WIDTH > MAX_FLOP_BITS) begin : g_macro
    // ASAP7 single-port macros, 256 deep, in 256-bit columns and then 32-bit columns
    localparam int MACRO_DEPTH = 256;
    localparam int MACRO_ADDR_W = 8;
    localparam int WIDE_W = 256;
    localparam int NARROW_W = 32;
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int WIDE_COLS = WIDTH / WIDE_W;
    localparam int NARROW_COLS = (WIDTH - WIDE_COLS * WIDE_W + NARROW_W - 1) / NARROW_W;
    localparam int PAD_W = WIDE_COLS * WIDE_W + NARROW_COLS * NARROW_W;
    localparam int LOW_W = (ADDR_W < MACRO_ADDR_W) ? ADDR_W : MACRO_ADDR_W;

    logic [MACRO_ADDR_W-1:0] addr;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] row_r;
    logic             read_r;
    logic [PAD_W-1:0] wdata;
    logic [PAD_W-1:0] row_rdata [ROWS];
    logic [WIDTH-1:0] hold_r;

    if (ROWS > 1) begin : g_row
      assign row = ROW_W'(i_addr >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign row = '0;
    end

    always_comb begin
      addr = '0;
      addr[LOW_W-1:0] = i_addr[LOW_W-1:0];
      wdata = '0;
      wdata[WIDTH-1:0] = i_wdata;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_rows
      logic row_en;

      assign row_en = i_en && (row == ROW_W'(r));

      for (genvar c = 0; c < WIDE_COLS; c++) begin : g_wide
        fakeram7_256x256 u_macro (
            .clk    (i_clk),
            .ce_in  (row_en),
            .we_in  (i_we),
            .addr_in(addr),
            .wd_in  (wdata[c*WIDE_W+:WIDE_W]),
            .rd_out (row_rdata[r][c*WIDE_W+:WIDE_W])
        );
      end

      for (genvar c = 0; c < NARROW_COLS; c++) begin : g_narrow
        fakeram7_256x32 u_macro (
            .clk    (i_clk),
            .ce_in  (row_en),
            .we_in  (i_we),
            .addr_in(addr),
            .wd_in  (wdata[WIDE_COLS*WIDE_W+c*NARROW_W+:NARROW_W]),
            .rd_out (row_rdata[r][WIDE_COLS*WIDE_W+c*NARROW_W+:NARROW_W])
        );
      end
    end

    // The macro output is only defined after a read, so a copy keeps the
    // held value of the flop model over writes and idle cycles.
    always_ff @(posedge i_clk) begin
      read_r <= i_en && !i_we;
      if (i_en && !i_we) row_r <= row;
      hold_r <= o_rdata;
    end

    assign o_rdata = read_r ? row_rdata[row_r][WIDTH-1:0] : hold_r;

  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) mem[i_addr] <= i_wdata;
        else o_rdata <= mem[i_addr];
      end
    end
  end

`else
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) mem[i_addr] <= i_wdata;
      else o_rdata <= mem[i_addr];
    end
  end
`endif

endmodule
