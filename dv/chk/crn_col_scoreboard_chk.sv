// Column scoreboard checker

module crn_col_scoreboard_chk
  import crn_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               sb_flush,
    input logic [COL_MAX-1:0] pending_q,
    input logic               pipe_sb_set_valid,
    input logic [  COL_W-1:0] pipe_sb_set_col,
    input logic               pipe_sb_clear_valid,
    input logic [  COL_W-1:0] pipe_sb_clear_col
);

  // A column is read only when no write to it is pending
  always @(posedge clk) begin
    if (rst_n && !sb_flush && pipe_sb_set_valid) begin
      assert (!pending_q[pipe_sb_set_col])
      else $error("column %0d read with a write pending", pipe_sb_set_col);
    end
  end

  sb_read_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_sb_set_valid && !sb_flush |-> !pending_q[pipe_sb_set_col]);

  // A write clears a column that is pending
  sb_clear_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_sb_clear_valid && !sb_flush |-> pending_q[pipe_sb_clear_col]);

  // Set and clear never meet on one column
  sb_set_clear_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_sb_set_valid && pipe_sb_clear_valid |-> pipe_sb_set_col != pipe_sb_clear_col);

endmodule

bind crn_col_scoreboard crn_col_scoreboard_chk u_col_scoreboard_chk (.*);
