// SECDED checker and corrector

module crn_secded_dec #(
    parameter  int DATA_W  = 64,
    // Callers size their check fields with the same expression
    localparam int CHECK_W = $clog2(DATA_W + $clog2(DATA_W) + 1) + 1
) (
    input  logic [ DATA_W-1:0] secded_data_in,
    input  logic [CHECK_W-1:0] secded_check_in,
    output logic [ DATA_W-1:0] secded_data_out,
    output logic               secded_corrected,
    output logic               secded_uncorrectable
);

  localparam int HAMMING_W = CHECK_W - 1;
  localparam int LAST_POSITION = DATA_W + HAMMING_W;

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

  logic [HAMMING_W-1:0] syndrome;
  logic                 parity_error;
  logic                 position_valid;
  logic [   DATA_W-1:0] data_flip;

  // Recompute syndrome
  for (genvar j = 0; j < HAMMING_W; j++) begin : g_syndrome
    localparam logic [DATA_W-1:0] COVER = cover_mask(j);
    assign syndrome[j] = ^(secded_data_in & COVER) ^ secded_check_in[j];
  end

  assign parity_error   = ^{secded_data_in, secded_check_in};
  assign position_valid = 32'(syndrome) <= LAST_POSITION;

  // Flip the data bit the syndrome names
  for (genvar i = 0; i < DATA_W; i++) begin : g_flip
    localparam logic [HAMMING_W-1:0] POSITION = HAMMING_W'(data_position(i));
    assign data_flip[i] = parity_error && (syndrome == POSITION);
  end

  assign secded_data_out = secded_data_in ^ data_flip;

  // Classify: odd parity is one error unless it names no bit
  assign secded_corrected = parity_error && position_valid;
  assign secded_uncorrectable = parity_error ? !position_valid : (syndrome != '0);

endmodule
