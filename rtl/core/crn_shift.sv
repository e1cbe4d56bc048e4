// Cyclic lane shifter

module crn_shift
  import crn_pkg::*;
#(
    parameter int LANES  = 256,
    parameter int WIDTH  = 1,
    // Register stages, 2 with a register inside both barrels or 1 after the
    // lane select only
    parameter int STAGES = 2
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   shift_en,
    input  logic [        Z_W-1:0] shift_z,
    input  logic [    SHIFT_W-1:0] shift_amount,
    input  logic [LANES*WIDTH-1:0] shift_in,
    output logic [LANES*WIDTH-1:0] shift_out
);

  localparam int DATA_W = LANES * WIDTH;
  // A shift by LANES or more is needed only on the up path when the amount is 0,
  // and that path is never selected then, so the barrels stop one level short.
  localparam int LEVELS = $clog2(LANES);
  localparam int LOW_LEVELS = LEVELS / 2;
  localparam int HIGH_LEVELS = LEVELS - LOW_LEVELS;

  if (STAGES != 1 && STAGES != 2) begin : g_stages_check
    $error("STAGES must be 1 or 2");
  end

  // Each output lane i below z takes lane i + s of the input when that is below
  // z (the down path) and lane i + s - z otherwise (the up path, a shift up by
  // z - s). Both barrels are split after their low levels.

  logic [Z_W-1:0] up_amount_s0;
  logic [Z_W-1:0] down_amount_s0;
  logic [LOW_LEVELS:0][DATA_W-1:0] down_low_s0;
  logic [LOW_LEVELS:0][DATA_W-1:0] up_low_s0;
  logic [LANES-1:0] down_lanes_s0;
  logic [LANES-1:0] valid_lanes_s0;

  // Shift amounts of both paths
  assign down_amount_s0 = Z_W'(shift_amount);
  assign up_amount_s0   = shift_z - Z_W'(shift_amount);

  // Lane masks
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_mask
    assign down_lanes_s0[lane]  = Z_W'(lane) < up_amount_s0;
    assign valid_lanes_s0[lane] = Z_W'(lane) < shift_z;
  end

  // Low barrel levels
  assign down_low_s0[0] = shift_in;
  assign up_low_s0[0]   = shift_in;
  for (genvar level = 0; level < LOW_LEVELS; level++) begin : g_low
    assign down_low_s0[level+1] = down_amount_s0[level] ?
        down_low_s0[level] >> ((1 << level) * WIDTH) : down_low_s0[level];
    assign up_low_s0[level+1] = up_amount_s0[level] ?
        up_low_s0[level] << ((1 << level) * WIDTH) : up_low_s0[level];
  end

  if (STAGES == 2) begin : g_two_stages
    logic [DATA_W-1:0] down_low_s1;
    logic [DATA_W-1:0] up_low_s1;
    logic [Z_W-1:0] down_amount_s1;
    logic [Z_W-1:0] up_amount_s1;
    logic [LANES-1:0] down_lanes_s1;
    logic [LANES-1:0] valid_lanes_s1;
    logic [HIGH_LEVELS:0][DATA_W-1:0] down_high_s1;
    logic [HIGH_LEVELS:0][DATA_W-1:0] up_high_s1;
    logic [DATA_W-1:0] shift_result_s1;
    logic [DATA_W-1:0] shift_out_s2;

    // Stage 1 registers
    always_ff @(posedge clk) begin
      if (shift_en) begin
        down_low_s1 <= down_low_s0[LOW_LEVELS];
        up_low_s1   <= up_low_s0[LOW_LEVELS];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        down_amount_s1 <= '0;
        up_amount_s1   <= '0;
        down_lanes_s1  <= '0;
        valid_lanes_s1 <= '0;
      end else if (shift_en) begin
        down_amount_s1 <= down_amount_s0;
        up_amount_s1   <= up_amount_s0;
        down_lanes_s1  <= down_lanes_s0;
        valid_lanes_s1 <= valid_lanes_s0;
      end
    end

    // High barrel levels
    assign down_high_s1[0] = down_low_s1;
    assign up_high_s1[0]   = up_low_s1;
    for (genvar level = 0; level < HIGH_LEVELS; level++) begin : g_high
      localparam int BIT = LOW_LEVELS + level;
      assign down_high_s1[level+1] = down_amount_s1[BIT] ?
          down_high_s1[level] >> ((1 << BIT) * WIDTH) : down_high_s1[level];
      assign up_high_s1[level+1] = up_amount_s1[BIT] ?
          up_high_s1[level] << ((1 << BIT) * WIDTH) : up_high_s1[level];
    end

    // Per-lane path select
    for (genvar lane = 0; lane < LANES; lane++) begin : g_select
      assign shift_result_s1[lane*WIDTH+:WIDTH] =
          !valid_lanes_s1[lane] ? '0 :
          down_lanes_s1[lane] ? down_high_s1[HIGH_LEVELS][lane*WIDTH+:WIDTH] :
          up_high_s1[HIGH_LEVELS][lane*WIDTH+:WIDTH];
    end

    // Stage 2 register
    always_ff @(posedge clk) begin
      if (shift_en) shift_out_s2 <= shift_result_s1;
    end

    assign shift_out = shift_out_s2;
  end else begin : g_one_stage
    logic [HIGH_LEVELS:0][DATA_W-1:0] down_high_s0;
    logic [HIGH_LEVELS:0][DATA_W-1:0] up_high_s0;
    logic [DATA_W-1:0] shift_result_s0;
    logic [DATA_W-1:0] shift_out_s1;
    logic unused_reset;

    // High barrel levels
    assign down_high_s0[0] = down_low_s0[LOW_LEVELS];
    assign up_high_s0[0]   = up_low_s0[LOW_LEVELS];
    for (genvar level = 0; level < HIGH_LEVELS; level++) begin : g_high
      localparam int BIT = LOW_LEVELS + level;
      assign down_high_s0[level+1] = down_amount_s0[BIT] ?
          down_high_s0[level] >> ((1 << BIT) * WIDTH) : down_high_s0[level];
      assign up_high_s0[level+1] = up_amount_s0[BIT] ?
          up_high_s0[level] << ((1 << BIT) * WIDTH) : up_high_s0[level];
    end

    // Per-lane path select
    for (genvar lane = 0; lane < LANES; lane++) begin : g_select
      assign shift_result_s0[lane*WIDTH+:WIDTH] =
          !valid_lanes_s0[lane] ? '0 :
          down_lanes_s0[lane] ? down_high_s0[HIGH_LEVELS][lane*WIDTH+:WIDTH] :
          up_high_s0[HIGH_LEVELS][lane*WIDTH+:WIDTH];
    end

    // Output register
    always_ff @(posedge clk) begin
      if (shift_en) shift_out_s1 <= shift_result_s0;
    end

    assign shift_out = shift_out_s1;

    // Every register of this form is data, so the reset is not used
    assign unused_reset = rst_n;
  end

endmodule
