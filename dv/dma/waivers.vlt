`verilator_config
// Package constants are shared by every unit, so a unit build leaves most unused
lint_off -rule UNUSEDPARAM -file "*/rtl/crn_pkg.sv"
lint_off -rule UNUSEDPARAM -file "rtl/crn_pkg.sv"
// Testbench processes update scoreboards with blocking assignments and mix int
// arithmetic into address math on purpose
lint_off -rule BLKSEQ -file "*dv/dma/*"
lint_off -rule WIDTHEXPAND -file "*dv/dma/*"
lint_off -rule WIDTHTRUNC -file "*dv/dma/*"
lint_off -rule PROCASSINIT -file "*dv/dma/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/dma/*"
// The testbench samples reset on the clock to check that outputs stay quiet
lint_off -rule SYNCASYNCNET -file "*dv/dma/*"
// Scoreboard queues and error counts are shared by several testbench processes
lint_off -rule MULTIDRIVENPROC -file "*dv/dma/*"
