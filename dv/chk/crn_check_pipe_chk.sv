// Check pipeline checker

module crn_check_pipe_chk
  import crn_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  clear,
    input logic                  core_pipe_run,
    input logic                  seq_pipe_valid,
    input logic                  pipe_seq_ready,
    input logic                  pipe_acc_rd_en,
    input logic [     COL_W-1:0] pipe_acc_rd_col,
    input logic                  pipe_acc_wr_en,
    input logic [     COL_W-1:0] pipe_acc_wr_col,
    input logic                  pipe_msg_en,
    input logic                  pipe_msg_we,
    input logic [MSG_ADDR_W-1:0] pipe_msg_addr,
    input logic                  pipe_lbuf_rd_en,
    input logic                  pipe_lbuf_wr_en,
    input logic [           1:0] wrq_count
);

  localparam int OCC_W = $clog2(LAYER_BUF_DEPTH + 1) + 1;

  // Columns read by the first phase and not yet written back, seen at the RAM ports
  logic [COL_MAX-1:0] column_open_q;
  logic [MSG_WORDS-1:0] word_read_q;
  logic [OCC_W-1:0] lbuf_occupancy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_open_q <= '0;
      word_read_q <= '0;
      lbuf_occupancy_q <= '0;
    end else if (clear) begin
      column_open_q <= '0;
      word_read_q <= '0;
      lbuf_occupancy_q <= '0;
    end else begin
      if (pipe_acc_wr_en) column_open_q[pipe_acc_wr_col] <= 1'b0;
      if (pipe_acc_rd_en) column_open_q[pipe_acc_rd_col] <= 1'b1;
      if (pipe_msg_en && pipe_msg_we) word_read_q[pipe_msg_addr] <= 1'b0;
      if (pipe_msg_en && !pipe_msg_we) word_read_q[pipe_msg_addr] <= 1'b1;
      lbuf_occupancy_q <= lbuf_occupancy_q + OCC_W'(pipe_lbuf_wr_en) - OCC_W'(pipe_lbuf_rd_en);
    end
  end

  // No first-phase read of a column with a write pending
  always @(posedge clk) begin
    if (rst_n && !clear && pipe_acc_rd_en) begin
      assert (!column_open_q[pipe_acc_rd_col])
      else $error("column %0d read before its write", pipe_acc_rd_col);
    end
  end

  pipe_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      pipe_acc_rd_en |-> !column_open_q[pipe_acc_rd_col]);

  // A message word is read again only after its write
  pipe_msg_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      pipe_msg_en && !pipe_msg_we |-> !word_read_q[pipe_msg_addr]);

  // Layer buffer never overflows or underflows
  pipe_lbuf_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      pipe_lbuf_rd_en |-> lbuf_occupancy_q != '0);

  pipe_lbuf_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      lbuf_occupancy_q <= OCC_W'(LAYER_BUF_DEPTH));

  // Message write queue within its two words
  pipe_wrq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wrq_count <= 2'd2);

  // Entries are taken only while decoding
  pipe_take_while_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_seq_ready |-> seq_pipe_valid && core_pipe_run);

endmodule

bind crn_check_pipe crn_check_pipe_chk u_check_pipe_chk (.*);
