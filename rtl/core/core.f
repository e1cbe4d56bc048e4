rtl/crn_pkg.sv
rtl/common/crn_ram_1p.sv
rtl/common/crn_ram_1r1w.sv
rtl/core/crn_shift.sv
rtl/core/crn_layer_seq.sv
rtl/core/crn_parity_gen.sv
rtl/core/crn_popcount.sv
rtl/core/crn_col_scoreboard.sv
rtl/core/crn_check_issue.sv
rtl/core/crn_iter_ctrl.sv
rtl/core/crn_core_mem.sv
rtl/core/crn_check_update.sv
rtl/core/crn_check_pipe.sv
rtl/core/crn_core_out.sv
rtl/core/crn_dec_core.sv
