// Column scoreboard proof harness

module crn_col_scoreboard_formal
  import crn_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               sb_flush,
    input logic [  COL_W-1:0] pipe_sb_check_col,
    input logic               pipe_sb_set_valid,
    input logic [  COL_W-1:0] pipe_sb_set_col,
    input logic [LAYER_W-1:0] pipe_sb_set_layer,
    input logic               pipe_sb_clear_valid,
    input logic [  COL_W-1:0] pipe_sb_clear_col
);

  logic                            sb_pipe_pending;
  logic [LAYER_W-1:0]              sb_pipe_layer;
  logic [COL_MAX-1:0]              ref_pending_q;
  logic [COL_MAX-1:0][LAYER_W-1:0] ref_layer_q;
  logic                            started = 1'b0;

  crn_col_scoreboard u_scoreboard (
      .clk                (clk),
      .rst_n              (rst_n),
      .sb_flush           (sb_flush),
      .pipe_sb_check_col  (pipe_sb_check_col),
      .sb_pipe_pending    (sb_pipe_pending),
      .sb_pipe_layer      (sb_pipe_layer),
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

  // Reference pending set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_pending_q <= '0;
    end else if (sb_flush) begin
      ref_pending_q <= '0;
    end else begin
      if (pipe_sb_set_valid) ref_pending_q[pipe_sb_set_col] <= 1'b1;
      if (pipe_sb_clear_valid) ref_pending_q[pipe_sb_clear_col] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_sb_set_valid) ref_layer_q[pipe_sb_set_col] <= pipe_sb_set_layer;
  end

  // No column is reported free while its write is pending
  a_no_read_pending :
  assert property (@(posedge clk) !rst_n || sb_pipe_pending || !ref_pending_q[pipe_sb_check_col]);

  // No stall without a pending write
  a_no_false_stall :
  assert property (@(posedge clk) !rst_n || !sb_pipe_pending || ref_pending_q[pipe_sb_check_col]);

  // The pending write's layer is reported
  a_layer :
  assert property (@(posedge clk)
      !rst_n || !ref_pending_q[pipe_sb_check_col] ||
      sb_pipe_layer == ref_layer_q[pipe_sb_check_col]);

endmodule
