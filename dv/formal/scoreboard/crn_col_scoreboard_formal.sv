// Column scoreboard proof harness

module crn_col_scoreboard_formal
  import crn_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               sb_flush,
    input logic [  COL_W-1:0] pipe_sb_hold_col,
    input logic [  COL_W-1:0] pipe_sb_take_col,
    input logic               pipe_sb_set_valid,
    input logic [  COL_W-1:0] pipe_sb_set_col,
    input logic [LAYER_W-1:0] pipe_sb_set_layer,
    input logic               pipe_sb_clear_valid,
    input logic [  COL_W-1:0] pipe_sb_clear_col
);

  logic                            sb_pipe_hold_next;
  logic [LAYER_W-1:0]              sb_pipe_hold_layer;
  logic                            sb_pipe_take_next;
  logic [COL_MAX-1:0]              ref_pending_q;
  logic [COL_MAX-1:0]              ref_pending_next;
  logic [COL_MAX-1:0][LAYER_W-1:0] ref_layer_q;
  logic                            started = 1'b0;

  crn_col_scoreboard u_scoreboard (
      .clk                (clk),
      .rst_n              (rst_n),
      .sb_flush           (sb_flush),
      .pipe_sb_hold_col   (pipe_sb_hold_col),
      .sb_pipe_hold_next  (sb_pipe_hold_next),
      .sb_pipe_hold_layer (sb_pipe_hold_layer),
      .pipe_sb_take_col   (pipe_sb_take_col),
      .sb_pipe_take_next  (sb_pipe_take_next),
      .pipe_sb_set_valid  (pipe_sb_set_valid),
      .pipe_sb_set_col    (pipe_sb_set_col),
      .pipe_sb_set_layer  (pipe_sb_set_layer),
      .pipe_sb_clear_valid(pipe_sb_clear_valid),
      .pipe_sb_clear_col  (pipe_sb_clear_col)
  );

  // Reset in the first cycle
  always @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // The pipeline sets a column only after a free check and clears only a
  // pending column
  m_set_free :
  assume property (@(posedge clk) !pipe_sb_set_valid || !ref_pending_q[pipe_sb_set_col]);

  m_clear_pending :
  assume property (@(posedge clk) !pipe_sb_clear_valid || ref_pending_q[pipe_sb_clear_col]);

  m_set_clear_apart :
  assume property (@(posedge clk)
      !(pipe_sb_set_valid && pipe_sb_clear_valid && pipe_sb_set_col == pipe_sb_clear_col));

  // Reference pending set and its next state
  always_comb begin
    ref_pending_next = ref_pending_q;
    if (pipe_sb_set_valid) ref_pending_next[pipe_sb_set_col] = 1'b1;
    if (pipe_sb_clear_valid) ref_pending_next[pipe_sb_clear_col] = 1'b0;
    if (sb_flush) ref_pending_next = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ref_pending_q <= '0;
    else ref_pending_q <= ref_pending_next;
  end

  always_ff @(posedge clk) begin
    if (pipe_sb_set_valid) ref_layer_q[pipe_sb_set_col] <= pipe_sb_set_layer;
  end

  // Both lookups give the column's pending bit of the next cycle, so no column
  // is reported free while its write is pending and no stall is made up
  a_hold_next :
  assert property (@(posedge clk) !rst_n || sb_pipe_hold_next == ref_pending_next[pipe_sb_hold_col]);

  a_take_next :
  assert property (@(posedge clk) !rst_n || sb_pipe_take_next == ref_pending_next[pipe_sb_take_col]);

  // The pending write's layer is reported
  a_layer :
  assert property (@(posedge clk)
      !rst_n || !ref_pending_q[pipe_sb_hold_col] ||
      sb_pipe_hold_layer == ref_layer_q[pipe_sb_hold_col]);

endmodule
