// Checker binds for units whose checkers carry no bind of their own

bind crn_shift crn_shift_chk #(
    .LANES (LANES),
    .WIDTH (WIDTH),
    .STAGES(STAGES)
) u_shift_chk (.*);

bind crn_layer_seq crn_layer_seq_chk #(.PREFETCH(PREFETCH)) u_layer_seq_chk (.*);

bind crn_code_store crn_code_store_chk #(.NUM_CORES(NUM_CORES)) u_code_store_chk (.*);

bind crn_code_table crn_code_table_chk u_code_table_chk (.*);

bind crn_code_check crn_code_check_chk u_code_check_chk (.*);

bind crn_dma_rd crn_dma_rd_chk #(
    .CLIENTS(CLIENTS),
    .OUTSTANDING(OUTSTANDING),
    .CREDIT_W(CREDIT_W)
) u_dma_rd_chk (.*);

bind crn_dma_wr crn_dma_wr_chk #(
    .CLIENTS(CLIENTS),
    .OUTSTANDING(OUTSTANDING)
) u_dma_wr_chk (.*);

bind crn_unload crn_unload_chk #(.NUM_CORES(NUM_CORES)) u_unload_chk (.*);

bind crn_stats_counter crn_stats_counter_chk #(.ADDEND_W(ADDEND_W)) u_stats_counter_chk (.*);
