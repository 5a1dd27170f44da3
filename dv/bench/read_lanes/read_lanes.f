dv/model/ime_dpi_pkg.sv
dv/bench/mac/gate_edge_counter.sv
dv/bench/read_lanes/read_lanes_dpi.c
dv/bench/read_lanes/tb_read_lanes.sv
