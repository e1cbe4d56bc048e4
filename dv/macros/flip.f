dv/macros/crn_ram_1p_flip.sv
dv/macros/crn_ram_1r1w_flip.sv
