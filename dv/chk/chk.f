dv/chk/crn_check_issue_chk.sv
dv/chk/crn_check_pipe_chk.sv
dv/chk/crn_check_update_chk.sv
dv/chk/crn_arq_combine_chk.sv
dv/chk/crn_code_check_chk.sv
dv/chk/crn_code_store_chk.sv
dv/chk/crn_code_table_chk.sv
dv/chk/crn_col_scoreboard_chk.sv
dv/chk/crn_cq_chk.sv
dv/chk/crn_ctrl_chk.sv
dv/chk/crn_dec_core_chk.sv
dv/chk/crn_derate_chk.sv
dv/chk/crn_dispatch_chk.sv
dv/chk/crn_disp_copy_chk.sv
dv/chk/crn_disp_cores_chk.sv
dv/chk/crn_dma_rd_chk.sv
dv/chk/crn_dma_wr_chk.sv
dv/chk/crn_fault_log_chk.sv
dv/chk/crn_ingress_chk.sv
dv/chk/crn_irq_chk.sv
dv/chk/crn_log_hold_chk.sv
dv/chk/crn_layer_seq_chk.sv
dv/chk/crn_mem_src_chk.sv
dv/chk/crn_regs_chk.sv
dv/chk/crn_ring_mgr_chk.sv
dv/chk/crn_rob_chk.sv
dv/chk/crn_shift_chk.sv
dv/chk/crn_stats_counter_chk.sv
dv/chk/crn_unload_chk.sv
dv/chk/crn_unload_ctrl_chk.sv
dv/chk/crn_unload_queue_chk.sv
dv/chk/crn_enc_core_chk.sv
dv/chk/crn_enc_in_chk.sv
dv/chk/crn_enc_pack_chk.sv
dv/chk/crn_enc_out_chk.sv
dv/chk/crn_enc_table_chk.sv
