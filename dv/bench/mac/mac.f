dv/model/ime_dpi_pkg.sv
dv/bench/mac/gate_edge_counter.sv
dv/bench/mac/tb_mac.sv
dv/bench/mac/mac_dpi.c
