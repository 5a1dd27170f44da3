dv/model/ime_dpi_pkg.sv
dv/bench/key_expander/tb_key_expander.sv
