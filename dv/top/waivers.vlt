`verilator_config
// Checkers bind with (.*) and see every port of their unit, but check only some
lint_off -rule UNUSEDSIGNAL -file "*/dv/chk/*"
lint_off -rule UNUSEDSIGNAL -file "dv/chk/*"
lint_off -rule UNUSEDPARAM -file "*/dv/chk/*"
lint_off -rule UNUSEDPARAM -file "dv/chk/*"
