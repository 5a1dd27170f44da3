+define+IME_TWIN_TOP
+incdir+dv/tb
dv/model/ime_model_pkg.sv
dv/tb/ime_tb_if.sv
dv/tb/ime_tb_pkg.sv
dv/tb/tb_top.sv
