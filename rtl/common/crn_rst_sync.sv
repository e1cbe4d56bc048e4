// Reset synchronizer

module crn_rst_sync (
    input  logic clk,
    input  logic rst_n,
    output logic sync_rst_n
);

  logic [1:0] sync_stage_q;

  // Assert at once, release after two rising edges
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sync_stage_q <= '0;
    else sync_stage_q <= {sync_stage_q[0], 1'b1};
  end

  assign sync_rst_n = sync_stage_q[1];

endmodule
