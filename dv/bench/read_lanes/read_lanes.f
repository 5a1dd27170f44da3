dv/model/ime_dpi_pkg.sv
dv/bench/read_lanes/tb_mac_ref.c
dv/bench/read_lanes/tb_read_lanes.sv
