dv/macros/crn_macro_pkg.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram7_2048x39.sv
dv/macros/fakeram7_256x32.sv
dv/macros/fakeram7_256x34.sv
dv/macros/fakeram7_128x64.sv
dv/macros/fakeram7_64x21.sv
dv/macros/fakeram7_64x25.sv
dv/macros/fakeram7_64x28.sv
rtl/crn_pkg.sv
rtl/common/crn_ram_1p.sv
rtl/common/crn_ram_1r1w.sv
rtl/core/crn_parity_gen.sv
rtl/core/crn_core_mem.sv
