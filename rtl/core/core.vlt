`verilator_config
// The shared package serves every unit, so a single unit uses only part of it
lint_off -rule UNUSEDPARAM -file "*rtl/crn_pkg.sv"
