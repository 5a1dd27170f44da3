module ime_tb_gate_probe (
    input logic i_gclk
);
  import ime_tb_pkg::*;

  int index = -1;

  initial index = gate_register($sformatf("%m"));

  always @(posedge i_gclk) if (index >= 0) gate_edges[index]++;
endmodule

bind ime_clock_gate ime_tb_gate_probe u_edge_probe (.i_gclk(o_gclk));
