// Column hazard scoreboard

module crn_col_scoreboard
  import crn_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               sb_flush,
    input  logic [  COL_W-1:0] pipe_sb_hold_col,
    output logic               sb_pipe_hold_next,
    output logic [LAYER_W-1:0] sb_pipe_hold_layer,
    input  logic [  COL_W-1:0] pipe_sb_take_col,
    output logic               sb_pipe_take_next,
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

  // Look up two columns as they will be next cycle. The set and clear of this
  // cycle are applied after the array read, so the lookup stays a plain mux
  // from flops.
  function automatic logic pending_next(input logic [COL_W-1:0] col);
    logic next_pending;
    if (sb_flush) next_pending = 1'b0;
    else if (pipe_sb_set_valid && pipe_sb_set_col == col) next_pending = 1'b1;
    else if (pipe_sb_clear_valid && pipe_sb_clear_col == col) next_pending = 1'b0;
    else next_pending = pending_q[col];
    return next_pending;
  endfunction

  assign sb_pipe_hold_next  = pending_next(pipe_sb_hold_col);
  assign sb_pipe_take_next  = pending_next(pipe_sb_take_col);
  assign sb_pipe_hold_layer = layer_q[pipe_sb_hold_col];

endmodule
