dv/bench/rmw_engine/tb_rmw_engine.sv
