`verilator_config
// Macro simulation models come with the platform's port shapes
lint_off -file "*/dv/macros/*"
lint_off -file "dv/macros/*"
// Package constants name limits that only some builds and the testbenches use
lint_off -rule UNUSEDPARAM -file "*/rtl/crn_pkg.sv"
lint_off -rule UNUSEDPARAM -file "rtl/crn_pkg.sv"
// The synchronizer output feeds asynchronous resets, and its own flops are reset asynchronously by design
lint_off -rule SYNCASYNCNET -file "*/rtl/common/crn_rst_sync.sv"
lint_off -rule SYNCASYNCNET -file "rtl/common/crn_rst_sync.sv"
