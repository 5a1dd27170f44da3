formal/cam/ime_hazard_cam_check.sv
dv/bench/hazard_cam/hazard_cam_bind.sv
dv/bench/hazard_cam/tb_hazard_cam.sv
