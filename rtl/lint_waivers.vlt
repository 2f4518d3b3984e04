`verilator_config

// Package constants serve every unit, and each unit uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/ikr_pkg.sv"
