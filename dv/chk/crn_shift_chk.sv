// Shifter checker

module crn_shift_chk
  import crn_pkg::*;
#(
    parameter int LANES  = 256,
    parameter int WIDTH  = 1,
    parameter int STAGES = 2
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   shift_en,
    input logic [        Z_W-1:0] shift_z,
    input logic [    SHIFT_W-1:0] shift_amount,
    input logic [LANES*WIDTH-1:0] shift_in,
    input logic [LANES*WIDTH-1:0] shift_out
);

  localparam int DATA_W = LANES * WIDTH;

  logic [DATA_W-1:0] expect_s1;
  logic [DATA_W-1:0] expect_s2;
  logic              expect_valid_s1;
  logic              expect_valid_s2;
  logic [DATA_W-1:0] rotate_s0;
  logic              legal_s0;

  // The shifter has no valid, so its user may clock it with any amount while
  // idle. Only outputs of legal inputs are checked.
  assign legal_s0 = shift_z >= 1 && int'(shift_z) <= LANES && int'(shift_amount) < int'(shift_z);

  // Reference rotate, lane i takes lane (i + amount) mod z
  always_comb begin
    rotate_s0 = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      int source;
      source = lane + int'(shift_amount);
      if (source >= int'(shift_z)) source = source - int'(shift_z);
      if (lane < int'(shift_z)) rotate_s0[lane*WIDTH+:WIDTH] = WIDTH'(shift_in >> (source * WIDTH));
    end
  end

  // Expected output, STAGES enabled cycles later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid_s1 <= 1'b0;
      expect_valid_s2 <= 1'b0;
    end else if (shift_en) begin
      expect_valid_s1 <= legal_s0;
      expect_valid_s2 <= expect_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (shift_en) begin
      expect_s1 <= rotate_s0;
      expect_s2 <= expect_s1;
    end
  end

  // Output equals the rotate
  if (STAGES == 1) begin : g_one_stage
    a_rotate :
    assert property (@(posedge clk) !rst_n || !expect_valid_s1 || shift_out == expect_s1);
  end else begin : g_two_stages
    a_rotate :
    assert property (@(posedge clk) !rst_n || !expect_valid_s2 || shift_out == expect_s2);
  end

  // Rotate amounts at both ends
  c_shift_zero :
  cover property (@(posedge clk) rst_n && shift_en && legal_s0 && shift_amount == '0);

  c_shift_top :
  cover property (@(posedge clk)
      rst_n && shift_en && legal_s0 && int'(shift_amount) == int'(shift_z) - 1);

endmodule
