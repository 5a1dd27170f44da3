dv/bench/regulator/tb_regulator.sv
