`verilator_config
coverage_off -file "dv/*"
coverage_off -file "rtl/*_pkg.sv"
