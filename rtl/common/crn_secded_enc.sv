// SECDED check bit encoder

module crn_secded_enc #(
    parameter  int DATA_W  = 64,
    // Callers size their check fields with the same expression
    localparam int CHECK_W = $clog2(DATA_W + $clog2(DATA_W) + 1) + 1
) (
    input  logic [ DATA_W-1:0] secded_data_in,
    output logic [CHECK_W-1:0] secded_check_out
);

  localparam int HAMMING_W = CHECK_W - 1;

  // Hamming position of a data bit, powers of two skipped
  function automatic int data_position(input int index);
    int position;
    int count;
    position = 0;
    count = -1;
    while (count < index) begin
      position++;
      if ((position & (position - 1)) != 0) count++;
    end
    return position;
  endfunction

  // Data bits covered by one Hamming check bit
  function automatic logic [DATA_W-1:0] cover_mask(input int check);
    logic [DATA_W-1:0] mask;
    for (int i = 0; i < DATA_W; i++) mask[i] = ((data_position(i) >> check) & 1) != 0;
    return mask;
  endfunction

  logic [HAMMING_W-1:0] hamming_check;

  // Form Hamming bits
  for (genvar j = 0; j < HAMMING_W; j++) begin : g_hamming
    localparam logic [DATA_W-1:0] COVER = cover_mask(j);
    assign hamming_check[j] = ^(secded_data_in & COVER);
  end

  // Append overall parity
  assign secded_check_out = {^{secded_data_in, hamming_check}, hamming_check};

endmodule
