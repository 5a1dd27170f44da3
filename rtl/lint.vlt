`verilator_config

// The package holds the full set of encodings and sizes, not all used by every build
lint_off -rule UNUSEDPARAM -file "*rtl/ime_pkg.sv"

// The admitted byte mask is for the read-modify-write engine, which is not built yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/ime_top.sv" -match "*wr_adm_mask*"
