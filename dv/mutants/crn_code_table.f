rtl/crn_pkg.sv
rtl/code/crn_code_check.sv
rtl/code/crn_code_table.sv
