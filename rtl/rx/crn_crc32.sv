// zlib CRC-32 over 256-bit words

module crn_crc32
  import crn_pkg::*;
#(
    parameter  int DATA_W  = AXI_DATA_W,
    localparam int BYTES   = DATA_W / 8,
    localparam int BYTES_W = $clog2(BYTES + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               src_crc_valid,
    input  logic               src_crc_first,
    input  logic               src_crc_last,
    input  logic [BYTES_W-1:0] src_crc_bytes,
    input  logic [ DATA_W-1:0] src_crc_data,
    output logic               crc_src_done,
    output logic [       31:0] crc_src_value
);

  localparam int CRC_W = 32;
  localparam logic [CRC_W-1:0] POLY = 32'hEDB8_8320;
  localparam logic [CRC_W-1:0] INIT = 32'hFFFF_FFFF;
  localparam int SYM_W = CRC_W + DATA_W;
  localparam int PARTS = 4;
  localparam int PART_W = DATA_W / PARTS;
  localparam int PAD_W = $clog2(BYTES);

  typedef logic [CRC_W-1:0][SYM_W-1:0] word_matrix_t;
  typedef logic [CRC_W-1:0][CRC_W-1:0] state_matrix_t;

  // Bit-serial reflected CRC run on masks over {data, state}
  function automatic word_matrix_t word_matrix();
    word_matrix_t state;
    logic [SYM_W-1:0] feedback;
    for (int i = 0; i < CRC_W; i++) state[i] = SYM_W'(1) << i;
    for (int k = 0; k < DATA_W; k++) begin
      feedback = state[0] ^ (SYM_W'(1) << (CRC_W + k));
      for (int i = 0; i < CRC_W - 1; i++) state[i] = state[i+1];
      state[CRC_W-1] = '0;
      for (int i = 0; i < CRC_W; i++) if (POLY[i]) state[i] ^= feedback;
    end
    return state;
  endfunction

  // Inverse of a run of zero bytes, as masks over the state
  function automatic state_matrix_t unwind_matrix(input int zero_bytes);
    state_matrix_t state;
    state_matrix_t step;
    for (int i = 0; i < CRC_W; i++) state[i] = CRC_W'(1) << i;
    for (int k = 0; k < 8 * zero_bytes; k++) begin
      step[0] = state[CRC_W-1];
      for (int i = 1; i < CRC_W; i++) step[i] = state[i-1] ^ (POLY[i-1] ? state[CRC_W-1] : '0);
      state = step;
    end
    return state;
  endfunction

  localparam word_matrix_t WORD_MATRIX = word_matrix();

  // Input stage
  logic              crc_valid_s1;
  logic              crc_first_s1;
  logic              crc_last_s1;
  logic [ PAD_W-1:0] crc_pad_s1;
  logic [DATA_W-1:0] crc_data_s1;
  logic [DATA_W-1:0] byte_keep;

  // Clear bytes past the count
  for (genvar b = 0; b < BYTES; b++) begin : g_keep
    assign byte_keep[8*b+:8] = {8{BYTES_W'(b) < src_crc_bytes}};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_valid_s1 <= 1'b0;
      crc_first_s1 <= 1'b0;
      crc_last_s1  <= 1'b0;
      crc_pad_s1   <= '0;
    end else begin
      crc_valid_s1 <= src_crc_valid;
      if (src_crc_valid) begin
        crc_first_s1 <= src_crc_first;
        crc_last_s1  <= src_crc_last;
        crc_pad_s1   <= PAD_W'(BYTES_W'(BYTES) - src_crc_bytes);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (src_crc_valid) crc_data_s1 <= src_crc_data & byte_keep;
  end

  // Reduce the data part in quarters
  logic                        crc_valid_s2;
  logic                        crc_first_s2;
  logic                        crc_last_s2;
  logic [PAD_W-1:0]            crc_pad_s2;
  logic [CRC_W-1:0][PARTS-1:0] crc_part_s2;
  logic [CRC_W-1:0][PARTS-1:0] part_next;

  for (genvar i = 0; i < CRC_W; i++) begin : g_row
    for (genvar q = 0; q < PARTS; q++) begin : g_part
      localparam logic [PART_W-1:0] MASK = WORD_MATRIX[i][CRC_W+q*PART_W+:PART_W];
      assign part_next[i][q] = ^(crc_data_s1[q*PART_W+:PART_W] & MASK);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_valid_s2 <= 1'b0;
      crc_first_s2 <= 1'b0;
      crc_last_s2  <= 1'b0;
      crc_pad_s2   <= '0;
    end else begin
      crc_valid_s2 <= crc_valid_s1;
      if (crc_valid_s1) begin
        crc_first_s2 <= crc_first_s1;
        crc_last_s2  <= crc_last_s1;
        crc_pad_s2   <= crc_pad_s1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (crc_valid_s1) crc_part_s2 <= part_next;
  end

  // Advance the state by one word
  logic             crc_valid_s3;
  logic             crc_last_s3;
  logic [PAD_W-1:0] crc_pad_s3;
  logic [CRC_W-1:0] crc_state_s3;
  logic [CRC_W-1:0] state_in;
  logic [CRC_W-1:0] state_next;

  assign state_in = crc_first_s2 ? INIT : crc_state_s3;

  for (genvar i = 0; i < CRC_W; i++) begin : g_state
    localparam logic [CRC_W-1:0] MASK = WORD_MATRIX[i][CRC_W-1:0];
    assign state_next[i] = ^(state_in & MASK) ^ (^crc_part_s2[i]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_valid_s3 <= 1'b0;
      crc_last_s3  <= 1'b0;
      crc_pad_s3   <= '0;
      crc_state_s3 <= INIT;
    end else begin
      crc_valid_s3 <= crc_valid_s2;
      if (crc_valid_s2) begin
        crc_last_s3  <= crc_last_s2;
        crc_pad_s3   <= crc_pad_s2;
        crc_state_s3 <= state_next;
      end
    end
  end

  // Remove the zero bytes that filled the last word, one power of two per stage
  logic [  PAD_W:0]            unwind_valid;
  logic [PAD_W-1:0][PAD_W-1:0] unwind_pad;
  logic [  PAD_W:0][CRC_W-1:0] unwind_state;

  assign unwind_valid[0] = crc_valid_s3 && crc_last_s3;
  assign unwind_pad[0]   = crc_pad_s3;
  assign unwind_state[0] = crc_state_s3;

  for (genvar k = 0; k < PAD_W; k++) begin : g_unwind
    localparam state_matrix_t UNWIND = unwind_matrix(1 << k);
    logic [CRC_W-1:0] unwound;

    for (genvar i = 0; i < CRC_W; i++) begin : g_bit
      localparam logic [CRC_W-1:0] MASK = UNWIND[i];
      assign unwound[i] = ^(unwind_state[k] & MASK);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        unwind_valid[k+1] <= 1'b0;
        unwind_state[k+1] <= '0;
      end else begin
        unwind_valid[k+1] <= unwind_valid[k];
        if (unwind_valid[k]) unwind_state[k+1] <= unwind_pad[k][k] ? unwound : unwind_state[k];
      end
    end

    // Carry the pad count to the stages that still need it
    if (k < PAD_W - 1) begin : g_pad
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) unwind_pad[k+1] <= '0;
        else if (unwind_valid[k]) unwind_pad[k+1] <= unwind_pad[k];
      end
    end
  end

  // Final inversion
  assign crc_src_done  = unwind_valid[PAD_W];
  assign crc_src_value = ~unwind_state[PAD_W];

endmodule
