rtl/crn_pkg.sv
rtl/code/crn_code_check.sv
rtl/code/crn_code_store.sv
rtl/code/crn_code_table.sv
rtl/common/crn_ram_1p.sv
rtl/common/crn_ram_1r1w.sv
rtl/common/crn_rst_sync.sv
rtl/common/crn_secded_dec.sv
rtl/common/crn_secded_enc.sv
rtl/core/crn_check_issue.sv
rtl/core/crn_check_pipe.sv
rtl/core/crn_check_update.sv
rtl/core/crn_col_scoreboard.sv
rtl/core/crn_core_mem.sv
rtl/core/crn_core_out.sv
rtl/core/crn_dec_core.sv
rtl/core/crn_iter_ctrl.sv
rtl/core/crn_layer_seq.sv
rtl/core/crn_parity_gen.sv
rtl/core/crn_popcount.sv
rtl/core/crn_shift.sv
rtl/ctrl/crn_cq.sv
rtl/ctrl/crn_ctrl.sv
rtl/ctrl/crn_fault_log.sv
rtl/ctrl/crn_irq.sv
rtl/ctrl/crn_log_hold.sv
rtl/ctrl/crn_regs_decode.sv
rtl/ctrl/crn_regs.sv
rtl/ctrl/crn_ring_mgr.sv
rtl/ctrl/crn_stats.sv
rtl/ctrl/crn_stats_counter.sv
rtl/dma/crn_dma_rd.sv
rtl/dma/crn_dma_wr.sv
rtl/rx/crn_crc32.sv
rtl/rx/crn_derate.sv
rtl/rx/crn_disp_pkg.sv
rtl/rx/crn_disp_admit.sv
rtl/rx/crn_disp_bufs.sv
rtl/rx/crn_disp_copy.sv
rtl/rx/crn_disp_cores.sv
rtl/rx/crn_disp_records.sv
rtl/rx/crn_dispatch.sv
rtl/rx/crn_ingress.sv
rtl/rx/crn_arq_combine.sv
rtl/rx/crn_load_bus.sv
rtl/rx/crn_mem_src.sv
rtl/rx/crn_rob.sv
rtl/rx/crn_unload.sv
rtl/rx/crn_unload_ctrl.sv
rtl/rx/crn_unload_pack.sv
rtl/rx/crn_unload_queue.sv
rtl/rx/crn_watchdog.sv
rtl/tx/crn_enc_pkg.sv
rtl/tx/crn_enc_core.sv
rtl/tx/crn_enc_table.sv
rtl/tx/crn_enc_in.sv
rtl/tx/crn_enc_pack.sv
rtl/tx/crn_enc_out.sv
rtl/tx/crn_encoder.sv
rtl/tx/crn_tx_reject.sv
rtl/crn_top.sv
