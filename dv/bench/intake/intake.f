dv/bench/intake/tb_intake.sv
