# Dispatcher with two cores: an idle core holding a frame reported loaded starts one
# within one cycle, checked on every trace of up to 16 cycles from reset
[options]
mode bmc
depth 16

[engines]
smtbmc yices

[script]
read_slang --top crn_dispatch_formal crn_pkg.sv crn_watchdog.sv crn_mem_src.sv crn_dispatch.sv crn_dispatch_formal.sv
prep -top crn_dispatch_formal

[files]
../../../rtl/crn_pkg.sv
../../../rtl/rx/crn_watchdog.sv
../../../rtl/rx/crn_mem_src.sv
../../../rtl/rx/crn_dispatch.sv
crn_dispatch_formal.sv
