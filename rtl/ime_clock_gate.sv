// Integrated clock gate for one register bank, enable sampled while the clock is low.
module ime_clock_gate (
    input  logic i_clk,
    input  logic i_en,       // open for the next rising edge
    input  logic i_test_en,  // opens the gate for scan shift
    output logic o_gclk
);

`ifdef IME_SYNTH_MACROS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (i_clk),
      .ENA (i_en),
      .SE  (i_test_en),
      .GCLK(o_gclk)
  );
`else
  // The gated clock is a continuous assignment, so that the flops behind it sample in the same
  // time step as the free-running flops and see the values of the cycle before.
  logic open_l;

  always_latch begin
    if (!i_clk) open_l = i_en || i_test_en;
  end

  assign o_gclk = i_clk && open_l;
`endif

endmodule
