dv/bench/regulator/regulator_checker.sv
dv/bench/regulator/regulator_bind.sv
dv/bench/regulator/tb_regulator.sv
