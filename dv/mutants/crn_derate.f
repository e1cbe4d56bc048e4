rtl/crn_pkg.sv
rtl/rx/crn_derate.sv
