rtl/crn_pkg.sv
rtl/rx/crn_unload_pack.sv
