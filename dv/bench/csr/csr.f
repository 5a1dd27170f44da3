dv/bench/csr/tb_csr.sv
