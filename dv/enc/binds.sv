// Shifter checker bind for the encoder testbench

bind crn_shift crn_shift_chk #(
    .LANES(LANES),
    .WIDTH(WIDTH)
) u_shift_chk (.*);
