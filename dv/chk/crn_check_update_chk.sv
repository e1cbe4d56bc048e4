// Second-phase checker

module crn_check_update_chk
  import crn_pkg::*;
#(
    parameter int RS_SLOTS = 4
) (
    input logic       clk,
    input logic       rst_n,
    input logic       pipe_upd_clear,
    input logic       pipe_upd_rs_push,
    input logic       rs_pop,
    input logic       pipe_upd_msg_wr_grant,
    input logic [1:0] wrq_count_q,
    input logic       msg_enqueue,
    input logic       valid_q3,
    input logic       valid_q4,
    input logic       commit_q3,
    input logic       commit_q4,
    input logic [ITER_W-1:0] iter_upd_commit,
    input logic [ITER_W-1:0] ctl_q3_iter,
    input logic [ITER_W-1:0] ctl_q4_iter
);

  localparam int CNT_W = $clog2(RS_SLOTS + 1) + 1;

  logic [CNT_W-1:0] rs_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rs_count_q <= '0;
    else if (pipe_upd_clear) rs_count_q <= '0;
    else rs_count_q <= rs_count_q + CNT_W'(pipe_upd_rs_push) - CNT_W'(rs_pop);
  end

  // Row-state queue
  upd_rs_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || pipe_upd_clear)
      pipe_upd_rs_push |-> rs_count_q < CNT_W'(RS_SLOTS) || rs_pop);

  upd_rs_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || pipe_upd_clear)
      rs_pop |-> rs_count_q != '0);

  // Message write queue
  upd_wrq_grant_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n || pipe_upd_clear)
      pipe_upd_msg_wr_grant |-> wrq_count_q != '0);

  upd_wrq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || pipe_upd_clear)
      msg_enqueue && wrq_count_q == 2'd2 |-> pipe_upd_msg_wr_grant);

  // The two-bit commit test agrees with the full compare
  upd_commit_q3 :
  assert property (@(posedge clk) disable iff (!rst_n || pipe_upd_clear)
      valid_q3 |-> commit_q3 == (ctl_q3_iter <= iter_upd_commit));

  upd_commit_q4 :
  assert property (@(posedge clk) disable iff (!rst_n || pipe_upd_clear)
      valid_q4 |-> commit_q4 == (ctl_q4_iter <= iter_upd_commit));

endmodule

bind crn_check_update crn_check_update_chk #(
    .RS_SLOTS(RS_SLOTS)
) u_check_update_chk (
    .*,
    .ctl_q3_iter(ctl_q3.iter),
    .ctl_q4_iter(ctl_q4.iter)
);
