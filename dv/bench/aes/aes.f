dv/model/ime_dpi_pkg.sv
dv/bench/write_lanes/tb_gate_pkg.sv
dv/bench/aes/tb_aes.sv
