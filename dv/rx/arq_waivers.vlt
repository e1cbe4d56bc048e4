`verilator_config
// Write channels and the other read clients are idle in the combiner testbench
lint_off -rule UNUSEDSIGNAL -file "*dv/rx/tb_crn_arq.sv"
