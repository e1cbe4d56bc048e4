# Reorder buffer at 2 rings of 4 entries: a filled head with room leaves within the bound
# Unbounded proof by k-induction: the asserted invariants of the harness let the step close
# at a length of 8, and the base case checks every trace of 10 cycles from reset.
[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang -D ROB_PROGRESS -G REC_W=1 -G SLICE_W=1 --top crn_rob_formal crn_pkg.sv crn_ram_1r1w.sv crn_secded_enc.sv crn_secded_dec.sv crn_log_hold.sv crn_rob.sv crn_rob_formal.sv
prep -top crn_rob_formal

[files]
../../../rtl/crn_pkg.sv
../../../rtl/common/crn_ram_1r1w.sv
../../../rtl/common/crn_secded_enc.sv
../../../rtl/common/crn_secded_dec.sv
../../../rtl/ctrl/crn_log_hold.sv
../../../rtl/rx/crn_rob.sv
crn_rob_formal.sv
