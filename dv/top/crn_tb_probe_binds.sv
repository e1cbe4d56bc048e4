// Probe binds, on port lists only

bind crn_disp_cores crn_tb_start_probe #(
    .NUM_CORES(NUM_CORES),
    .SLOTS    (SLOTS)
) u_start_probe (.*);

bind crn_dec_core crn_tb_core_probe #(.CORE_ID(CORE_ID)) u_core_probe (.*);
