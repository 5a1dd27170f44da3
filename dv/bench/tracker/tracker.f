dv/bench/tracker/tb_tracker.sv
