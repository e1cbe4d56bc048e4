rtl/crn_pkg.sv
rtl/core/crn_parity_gen.sv
rtl/core/crn_shift.sv
rtl/core/crn_check_update.sv
