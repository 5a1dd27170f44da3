dv/bench/secded/tb_secded.sv
