dv/model/ime_dpi_pkg.sv
dv/bench/key_store/tb_key_store.sv
