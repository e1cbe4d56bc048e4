# Reorder buffer at 2 rings of 4 entries: every job leaves once, in ring order, with its record
# Unbounded proof by k-induction: the asserted invariants of the harness let the step close
# at a length of 1, and the base case checks every trace of 4 cycles from reset.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top crn_rob_formal crn_pkg.sv crn_ram_1r1w.sv crn_secded_enc.sv crn_secded_dec.sv crn_log_hold.sv crn_rob.sv crn_rob_formal.sv
prep -top crn_rob_formal

[files]
../../../rtl/crn_pkg.sv
../../../rtl/common/crn_ram_1r1w.sv
../../../rtl/common/crn_secded_enc.sv
../../../rtl/common/crn_secded_dec.sv
../../../rtl/ctrl/crn_log_hold.sv
../../../rtl/rx/crn_rob.sv
crn_rob_formal.sv
