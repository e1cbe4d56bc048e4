// Pipelined population count

module crn_popcount #(
    parameter  int WIDTH   = 256,
    localparam int COUNT_W = $clog2(WIDTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               count_in_valid,
    input  logic [  WIDTH-1:0] count_in_bits,
    output logic               count_out_valid,
    output logic [COUNT_W-1:0] count_out_value,
    output logic               count_busy
);

  localparam int GROUP = 16;
  localparam int GROUPS = (WIDTH + GROUP - 1) / GROUP;
  localparam int GROUP_W = $clog2(GROUP + 1);
  localparam int PAD_W = GROUPS * GROUP;

  logic [PAD_W-1:0] padded;
  logic [GROUP_W-1:0] group_count_s1[GROUPS];
  logic [GROUP_W-1:0] group_count_next[GROUPS];
  logic [COUNT_W-1:0] total_next;
  logic [COUNT_W-1:0] total_s2;
  logic valid_s1;
  logic valid_s2;

  assign padded = PAD_W'(count_in_bits);

  // Count each group of 16
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_count_next[group] = '0;
      for (int bit_index = 0; bit_index < GROUP; bit_index++) begin
        group_count_next[group] += GROUP_W'(padded[group*GROUP+bit_index]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (count_in_valid) group_count_s1 <= group_count_next;
  end

  // Sum the groups
  always_comb begin
    total_next = '0;
    for (int group = 0; group < GROUPS; group++) begin
      total_next += COUNT_W'(group_count_s1[group]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) total_s2 <= total_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= count_in_valid;
      valid_s2 <= valid_s1;
    end
  end

  assign count_out_valid = valid_s2;
  assign count_out_value = total_s2;
  assign count_busy = valid_s1 || valid_s2;

endmodule
