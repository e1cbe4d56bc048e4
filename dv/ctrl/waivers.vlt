`verilator_config
// The package serves every unit, so each unit uses only part of it
lint_off -rule UNUSEDPARAM -file "*crn_pkg.sv"
