# One-stage shifter equals a rotate for every z up to 16 and every amount below z
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -G STAGES=1 --top crn_shift_formal crn_pkg.sv crn_shift.sv crn_shift_chk.sv crn_shift_formal.sv
prep -top crn_shift_formal

[files]
../../../rtl/crn_pkg.sv
../../../rtl/core/crn_shift.sv
../../chk/crn_shift_chk.sv
crn_shift_formal.sv
