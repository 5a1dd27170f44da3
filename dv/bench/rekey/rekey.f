dv/bench/rekey/tb_rekey.sv
