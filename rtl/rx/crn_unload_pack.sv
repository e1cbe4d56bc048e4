// Unload column packing pipeline

module crn_unload_pack
  import crn_pkg::*;
#(
    localparam int BEAT_W      = AXI_DATA_W,
    localparam int WIDE_W      = 2 * BEAT_W,
    localparam int FILL_W      = $clog2(BEAT_W),
    localparam int WIDTH_W     = FILL_W + 1,
    localparam int DIFF_W      = LEN_W + 1,
    localparam int GROUP_W     = 16,
    localparam int GROUPS      = LANES_MAX / GROUP_W,
    localparam int GROUP_CNT_W = $clog2(GROUP_W + 1),
    localparam int COL_CNT_W   = $clog2(LANES_MAX + 1)
) (
    input logic clk,
    input logic rst_n,

    // Pass control and job lengths
    input logic             unld_pack_restart,
    input logic             unld_pack_out_start,
    input logic             unld_pack_save,
    input logic [  Z_W-1:0] unld_pack_z,
    input logic [LEN_W-1:0] unld_pack_out_len,
    input logic [LEN_W-1:0] unld_pack_info_len,
    input logic [LEN_W-1:0] unld_pack_k_len,
    input logic [LEN_W-1:0] unld_pack_sent_end,

    // Column taken from the core
    input logic                 unld_pack_take,
    input logic                 unld_pack_last,
    input logic [LANES_MAX-1:0] unld_pack_dec,
    input logic [LANES_MAX-1:0] unld_pack_hard,
    input logic [LANES_MAX-1:0] unld_pack_erase,

    // Shifted column and its counts
    output logic                 pack_unld_valid_s6,
    output logic                 pack_unld_last_s6,
    output logic                 pack_unld_emit_s6,
    output logic [   FILL_W-1:0] pack_unld_fill_after_s6,
    output logic [   WIDE_W-1:0] pack_unld_wide_s6,
    output logic [LANES_MAX-1:0] pack_unld_erase_s6,
    output logic [COL_CNT_W-1:0] pack_unld_fixed_s6,
    output logic [COL_CNT_W-1:0] pack_unld_erased_s6
);

  // Stage 1: column word and its first position
  logic                 pipe_valid_s1;
  logic                 pipe_last_s1;
  logic [    LEN_W-1:0] pipe_base_s1;
  logic [LANES_MAX-1:0] pipe_dec_s1;
  logic [LANES_MAX-1:0] pipe_hard_s1;
  logic [LANES_MAX-1:0] pipe_erase_s1;
  logic [    LEN_W-1:0] col_base_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_s1 <= 1'b0;
      pipe_last_s1  <= 1'b0;
      pipe_base_s1  <= '0;
      col_base_q    <= '0;
    end else begin
      pipe_valid_s1 <= unld_pack_take;
      if (unld_pack_restart) col_base_q <= '0;
      else if (unld_pack_take) col_base_q <= col_base_q + LEN_W'(unld_pack_z);
      if (unld_pack_take) begin
        pipe_last_s1 <= unld_pack_last;
        pipe_base_s1 <= col_base_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (unld_pack_take) begin
      pipe_dec_s1   <= unld_pack_dec;
      pipe_hard_s1  <= unld_pack_hard;
      pipe_erase_s1 <= unld_pack_erase;
    end
  end

  // Stage 2: distances from the column start to each boundary
  logic                 pipe_valid_s2;
  logic                 pipe_last_s2;
  logic [   DIFF_W-1:0] dist_out_s2;
  logic [   DIFF_W-1:0] dist_info_s2;
  logic [   DIFF_W-1:0] dist_k_s2;
  logic [   DIFF_W-1:0] dist_sent_s2;
  logic [LANES_MAX-1:0] pipe_dec_s2;
  logic [LANES_MAX-1:0] pipe_hard_s2;
  logic [LANES_MAX-1:0] pipe_erase_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_s2 <= 1'b0;
      pipe_last_s2  <= 1'b0;
      dist_out_s2   <= '0;
      dist_info_s2  <= '0;
      dist_k_s2     <= '0;
      dist_sent_s2  <= '0;
    end else begin
      pipe_valid_s2 <= pipe_valid_s1;
      if (pipe_valid_s1) begin
        pipe_last_s2 <= pipe_last_s1;
        dist_out_s2  <= DIFF_W'(unld_pack_out_len) - DIFF_W'(pipe_base_s1);
        dist_info_s2 <= DIFF_W'(unld_pack_info_len) - DIFF_W'(pipe_base_s1);
        dist_k_s2    <= DIFF_W'(unld_pack_k_len) - DIFF_W'(pipe_base_s1);
        dist_sent_s2 <= DIFF_W'(unld_pack_sent_end) - DIFF_W'(pipe_base_s1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_valid_s1) begin
      pipe_dec_s2   <= pipe_dec_s1;
      pipe_hard_s2  <= pipe_hard_s1;
      pipe_erase_s2 <= pipe_erase_s1;
    end
  end

  // Stage 3: distances clipped to the column
  function automatic logic [WIDTH_W-1:0] clip(input logic [DIFF_W-1:0] distance,
                                              input logic [Z_W-1:0] z);
    if (distance[DIFF_W-1]) return '0;
    if (distance > DIFF_W'(z)) return WIDTH_W'(z);
    return WIDTH_W'(distance);
  endfunction

  logic                 pipe_valid_s3;
  logic                 pipe_last_s3;
  logic [  WIDTH_W-1:0] width_out_s3;
  logic [  WIDTH_W-1:0] width_info_s3;
  logic [  WIDTH_W-1:0] width_k_s3;
  logic [  WIDTH_W-1:0] width_sent_s3;
  logic [LANES_MAX-1:0] pipe_dec_s3;
  logic [LANES_MAX-1:0] pipe_hard_s3;
  logic [LANES_MAX-1:0] pipe_erase_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_s3 <= 1'b0;
      pipe_last_s3  <= 1'b0;
      width_out_s3  <= '0;
      width_info_s3 <= '0;
      width_k_s3    <= '0;
      width_sent_s3 <= '0;
    end else begin
      pipe_valid_s3 <= pipe_valid_s2;
      if (pipe_valid_s2) begin
        pipe_last_s3  <= pipe_last_s2;
        width_out_s3  <= clip(dist_out_s2, unld_pack_z);
        width_info_s3 <= clip(dist_info_s2, unld_pack_z);
        width_k_s3    <= clip(dist_k_s2, unld_pack_z);
        width_sent_s3 <= clip(dist_sent_s2, unld_pack_z);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_valid_s2) begin
      pipe_dec_s3   <= pipe_dec_s2;
      pipe_hard_s3  <= pipe_hard_s2;
      pipe_erase_s3 <= pipe_erase_s2;
    end
  end

  // Stage 4: lane masks, counted lanes and the output fill
  function automatic logic [LANES_MAX-1:0] lanes_below(input logic [WIDTH_W-1:0] width);
    logic [LANES_MAX-1:0] mask;
    for (int i = 0; i < LANES_MAX; i++) mask[i] = WIDTH_W'(i) < width;
    return mask;
  endfunction

  logic [LANES_MAX-1:0] out_mask;
  logic [LANES_MAX-1:0] sent_mask;
  logic [LANES_MAX-1:0] z_mask;
  logic [WIDTH_W:0] fill_sum;
  logic [FILL_W-1:0] fill_q;

  assign out_mask = lanes_below(width_out_s3);
  assign sent_mask = lanes_below(
      width_sent_s3
  ) & ~(lanes_below(
      width_k_s3
  ) & ~lanes_below(
      width_info_s3
  ));
  assign z_mask = lanes_below(WIDTH_W'(unld_pack_z));
  assign fill_sum = (WIDTH_W + 1)'(fill_q) + (WIDTH_W + 1)'(width_out_s3);

  logic                 pipe_valid_s4;
  logic                 pipe_last_s4;
  logic                 pipe_emit_s4;
  logic [   FILL_W-1:0] pipe_fill_s4;
  logic [   FILL_W-1:0] pipe_fill_after_s4;
  logic [LANES_MAX-1:0] pipe_data_s4;
  logic [LANES_MAX-1:0] pipe_erase_s4;
  logic [LANES_MAX-1:0] count_fixed_s4;
  logic [LANES_MAX-1:0] count_erased_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_s4      <= 1'b0;
      pipe_last_s4       <= 1'b0;
      pipe_emit_s4       <= 1'b0;
      pipe_fill_s4       <= '0;
      pipe_fill_after_s4 <= '0;
      fill_q             <= '0;
    end else begin
      pipe_valid_s4 <= pipe_valid_s3;
      if (unld_pack_out_start) fill_q <= '0;
      else if (pipe_valid_s3 && !unld_pack_save) fill_q <= fill_sum[FILL_W-1:0];
      if (pipe_valid_s3) begin
        pipe_last_s4       <= pipe_last_s3;
        pipe_emit_s4       <= fill_sum[WIDTH_W:FILL_W] != '0;
        pipe_fill_s4       <= unld_pack_save ? '0 : fill_q;
        pipe_fill_after_s4 <= fill_sum[FILL_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_valid_s3) begin
      pipe_data_s4    <= unld_pack_save ? pipe_hard_s3 & z_mask : pipe_dec_s3 & out_mask;
      pipe_erase_s4   <= pipe_erase_s3 & z_mask;
      count_fixed_s4  <= sent_mask & ~pipe_erase_s3 & (pipe_dec_s3 ^ pipe_hard_s3);
      count_erased_s4 <= sent_mask & pipe_erase_s3;
    end
  end

  // Stage 5: coarse shift and group counts
  logic                                  pipe_valid_s5;
  logic                                  pipe_last_s5;
  logic                                  pipe_emit_s5;
  logic [   FILL_W-3:0]                  pipe_fill_s5;
  logic [   FILL_W-1:0]                  pipe_fill_after_s5;
  logic [   WIDE_W-1:0]                  pipe_wide_s5;
  logic [LANES_MAX-1:0]                  pipe_erase_s5;
  logic [   GROUPS-1:0][GROUP_CNT_W-1:0] group_fixed_s5;
  logic [   GROUPS-1:0][GROUP_CNT_W-1:0] group_erased_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_s5      <= 1'b0;
      pipe_last_s5       <= 1'b0;
      pipe_emit_s5       <= 1'b0;
      pipe_fill_s5       <= '0;
      pipe_fill_after_s5 <= '0;
    end else begin
      pipe_valid_s5 <= pipe_valid_s4;
      if (pipe_valid_s4) begin
        pipe_last_s5       <= pipe_last_s4;
        pipe_emit_s5       <= pipe_emit_s4;
        pipe_fill_s5       <= pipe_fill_s4[FILL_W-3:0];
        pipe_fill_after_s5 <= pipe_fill_after_s4;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_valid_s4) begin
      pipe_wide_s5  <= WIDE_W'(pipe_data_s4) << {pipe_fill_s4[FILL_W-1:FILL_W-2], 6'd0};
      pipe_erase_s5 <= pipe_erase_s4;
      for (int g = 0; g < GROUPS; g++) begin
        group_fixed_s5[g]  <= GROUP_CNT_W'($countones(count_fixed_s4[g*GROUP_W+:GROUP_W]));
        group_erased_s5[g] <= GROUP_CNT_W'($countones(count_erased_s4[g*GROUP_W+:GROUP_W]));
      end
    end
  end

  // Stage 6: fine shift and column counts
  logic                 pipe_valid_s6;
  logic                 pipe_last_s6;
  logic                 pipe_emit_s6;
  logic [   FILL_W-1:0] pipe_fill_after_s6;
  logic [   WIDE_W-1:0] pipe_wide_s6;
  logic [LANES_MAX-1:0] pipe_erase_s6;
  logic [COL_CNT_W-1:0] col_fixed_s6;
  logic [COL_CNT_W-1:0] col_erased_s6;
  logic [COL_CNT_W-1:0] fixed_sum;
  logic [COL_CNT_W-1:0] erased_sum;

  always_comb begin
    fixed_sum  = '0;
    erased_sum = '0;
    for (int g = 0; g < GROUPS; g++) begin
      fixed_sum  = fixed_sum + COL_CNT_W'(group_fixed_s5[g]);
      erased_sum = erased_sum + COL_CNT_W'(group_erased_s5[g]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_s6      <= 1'b0;
      pipe_last_s6       <= 1'b0;
      pipe_emit_s6       <= 1'b0;
      pipe_fill_after_s6 <= '0;
      col_fixed_s6       <= '0;
      col_erased_s6      <= '0;
    end else begin
      pipe_valid_s6 <= pipe_valid_s5;
      if (pipe_valid_s5) begin
        pipe_last_s6       <= pipe_last_s5;
        pipe_emit_s6       <= pipe_emit_s5;
        pipe_fill_after_s6 <= pipe_fill_after_s5;
        col_fixed_s6       <= fixed_sum;
        col_erased_s6      <= erased_sum;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_valid_s5) begin
      pipe_wide_s6  <= pipe_wide_s5 << pipe_fill_s5;
      pipe_erase_s6 <= pipe_erase_s5;
    end
  end

  assign pack_unld_valid_s6      = pipe_valid_s6;
  assign pack_unld_last_s6       = pipe_last_s6;
  assign pack_unld_emit_s6       = pipe_emit_s6;
  assign pack_unld_fill_after_s6 = pipe_fill_after_s6;
  assign pack_unld_wide_s6       = pipe_wide_s6;
  assign pack_unld_erase_s6      = pipe_erase_s6;
  assign pack_unld_fixed_s6      = col_fixed_s6;
  assign pack_unld_erased_s6     = col_erased_s6;

endmodule
