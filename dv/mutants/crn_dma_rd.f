rtl/crn_pkg.sv
rtl/common/crn_secded_enc.sv
rtl/common/crn_secded_dec.sv
rtl/common/crn_ram_1r1w.sv
rtl/dma/crn_dma_rd.sv
