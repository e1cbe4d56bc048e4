// Even parity per 64-bit slice

module crn_parity_gen
  import crn_pkg::*;
#(
    parameter  int DATA_W = 64,
    localparam int SLICES = (DATA_W + PARITY_SLICE - 1) / PARITY_SLICE
) (
    input  logic [DATA_W-1:0] parity_data,
    output logic [SLICES-1:0] parity_bits
);

  localparam int PAD_W = SLICES * PARITY_SLICE;

  logic [PAD_W-1:0] padded;

  assign padded = PAD_W'(parity_data);

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    assign parity_bits[slice] = ^padded[slice*PARITY_SLICE+:PARITY_SLICE];
  end

endmodule
