// Shifter proof harness

module crn_shift_formal
  import crn_pkg::*;
#(
    parameter int LANES  = 16,
    parameter int STAGES = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic               shift_en,
    input logic [    Z_W-1:0] shift_z,
    input logic [SHIFT_W-1:0] shift_amount,
    input logic [  LANES-1:0] shift_in
);

  logic [LANES-1:0] shift_out;
  logic             started = 1'b0;

  // Reset in the first cycle
  always @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    if (shift_en) begin
      assume (shift_z >= 1 && int'(shift_z) <= LANES);
      assume (int'(shift_amount) < int'(shift_z));
    end
  end

  crn_shift #(
      .LANES (LANES),
      .WIDTH (1),
      .STAGES(STAGES)
  ) u_shift (
      .clk         (clk),
      .rst_n       (rst_n),
      .shift_en    (shift_en),
      .shift_z     (shift_z),
      .shift_amount(shift_amount),
      .shift_in    (shift_in),
      .shift_out   (shift_out)
  );

  crn_shift_chk #(
      .LANES (LANES),
      .WIDTH (1),
      .STAGES(STAGES)
  ) u_shift_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .shift_en    (shift_en),
      .shift_z     (shift_z),
      .shift_amount(shift_amount),
      .shift_in    (shift_in),
      .shift_out   (shift_out)
  );

endmodule
