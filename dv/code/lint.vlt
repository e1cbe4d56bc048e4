`verilator_config
// The shared package serves every unit, so most of it is unused here
lint_off -rule UNUSEDPARAM -file "*/crn_pkg.sv"
lint_off -rule UNUSEDPARAM -file "rtl/crn_pkg.sv"
// Testbench tasks return every flag of an access, and tests use some of them
lint_off -rule UNUSEDSIGNAL -file "*/dv/code/tb_*"
lint_off -rule UNUSEDSIGNAL -file "dv/code/tb_*"
// Testbench processes count and sample with blocking assignments on purpose
lint_off -rule BLKSEQ -file "*/dv/code/tb_*"
lint_off -rule BLKSEQ -file "dv/code/tb_*"
lint_off -rule PROCASSINIT -file "*/dv/code/tb_*"
lint_off -rule PROCASSINIT -file "dv/code/tb_*"
lint_off -rule SYNCASYNCNET -file "*/dv/code/tb_*"
lint_off -rule SYNCASYNCNET -file "dv/code/tb_*"
// Checkers are bound by name and look at some fields of wide ports only
lint_off -rule UNUSEDSIGNAL -file "*/dv/chk/crn_code_*"
lint_off -rule UNUSEDSIGNAL -file "dv/chk/crn_code_*"
// Bound checkers read rst_n in disable iff, which is not a synchronous reset
lint_off -rule SYNCASYNCNET -file "*/rtl/code/crn_code_*" -match "*'rst_n'*"
lint_off -rule SYNCASYNCNET -file "rtl/code/crn_code_*" -match "*'rst_n'*"
