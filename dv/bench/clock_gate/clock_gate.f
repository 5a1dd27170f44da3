dv/bench/clock_gate/tb_clock_gate.sv
