`verilator_config

// The package holds the full set of encodings and sizes, not all used by every build
lint_off -rule UNUSEDPARAM -file "*rtl/ime_pkg.sv"
