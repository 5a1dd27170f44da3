dv/bench/mac/tb_mac.sv
dv/bench/mac/mac_dpi.c
