`verilator_config

// Package constants serve every unit, and each unit uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/ikr_pkg.sv"

// The resets are also read as data by assertions and by the port's reset status; every flop
// still takes them only as asynchronous resets
lint_off -rule SYNCASYNCNET -file "*rtl/ikr_top.sv"
lint_off -rule SYNCASYNCNET -file "*rtl/common/ikr_reset_sync.sv"

// Each unit reads only its own fields of the shared control and link-control structs
lint_off -rule UNUSEDSIGNAL -file "*rtl/*.sv" -match "*'control'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/*.sv" -match "*'flit_control'*"

// Every unit takes the configuration struct, so that a build passes it the same way to all
lint_off -rule UNUSEDPARAM -file "*rtl/*.sv" -match "*'Cfg'*"

// The error-log encoder takes the whole decoded header and uses only the completion fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/ikr_tag_pkg.sv" -match "*'header'*"

// Lanes 4 to 7 of the x4 core are absent, so its transmit data there goes nowhere
lint_off -rule UNUSEDSIGNAL -file "*rtl/ikr_lane_steering.sv" -match "*'core_tx'*"
