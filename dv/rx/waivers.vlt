`verilator_config
// The bound checkers sample reset on the clock in their disable conditions, while the design resets asynchronously
lint_off -rule SYNCASYNCNET -file "*dv/rx/tb_crn_*.sv"
// Scoreboard processes count events and errors with blocking assignments
lint_off -rule BLKSEQ -file "*dv/rx/tb_crn_rx*"
// Design outputs the receive path testbench does not check stay on named signals for tracing
lint_off -rule UNUSEDSIGNAL -file "*dv/rx/tb_crn_rx*"
// The recovery testbench models count and check with blocking assignments
lint_off -rule BLKSEQ -file "*dv/rx/tb_crn_recovery*"
// Its models read only the fields they check
lint_off -rule UNUSEDSIGNAL -file "*dv/rx/tb_crn_recovery*"
// The encoder package is compiled with the whole file list, but no encoder unit is in these testbenches
lint_off -rule UNUSEDPARAM -file "*rtl/tx/crn_enc_pkg.sv"
// The reorder buffer event testbench counts with blocking assignments, uses
// initialised counters and leaves the outputs it does not check unread
lint_off -rule BLKSEQ -file "*dv/rx/tb_crn_rob.sv"
lint_off -rule PROCASSINIT -file "*dv/rx/tb_crn_rob.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/rx/tb_crn_rob.sv"
