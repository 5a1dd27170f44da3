dv/bench/hazard_cam/tb_hazard_cam.sv
