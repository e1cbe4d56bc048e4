// Column hazard scoreboard

module crn_col_scoreboard
  import crn_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               sb_flush,
    input  logic [  COL_W-1:0] pipe_sb_check_col,
    output logic               sb_pipe_pending,
    output logic [LAYER_W-1:0] sb_pipe_layer,
    input  logic               pipe_sb_set_valid,
    input  logic [  COL_W-1:0] pipe_sb_set_col,
    input  logic [LAYER_W-1:0] pipe_sb_set_layer,
    input  logic               pipe_sb_clear_valid,
    input  logic [  COL_W-1:0] pipe_sb_clear_col
);

  logic [COL_MAX-1:0] pending_q;
  logic [LAYER_W-1:0] layer_q[COL_MAX];

  // Pending bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      for (int col = 0; col < COL_MAX; col++) begin
        if (sb_flush) begin
          pending_q[col] <= 1'b0;
        end else if (pipe_sb_set_valid && pipe_sb_set_col == COL_W'(col)) begin
          pending_q[col] <= 1'b1;
        end else if (pipe_sb_clear_valid && pipe_sb_clear_col == COL_W'(col)) begin
          pending_q[col] <= 1'b0;
        end
      end
    end
  end

  // Layer of the pending read, for stall reports only
  always_ff @(posedge clk) begin
    if (pipe_sb_set_valid) layer_q[pipe_sb_set_col] <= pipe_sb_set_layer;
  end

  assign sb_pipe_pending = pending_q[pipe_sb_check_col];
  assign sb_pipe_layer   = layer_q[pipe_sb_check_col];

endmodule
