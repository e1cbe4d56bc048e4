// Core support checker binds

bind crn_shift crn_shift_chk #(
    .LANES (LANES),
    .WIDTH (WIDTH),
    .STAGES(STAGES)
) u_shift_chk (.*);

bind crn_layer_seq crn_layer_seq_chk #(.PREFETCH(PREFETCH)) u_layer_seq_chk (.*);
