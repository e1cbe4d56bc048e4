// Unload control checker

module crn_unload_ctrl_chk
  import crn_pkg::*;
#(
    parameter  int OUT_DEPTH  = 16,
    parameter  int PIPE_CNT_W = 4,
    localparam int OUT_CNT_W  = $clog2(OUT_DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [   BEATS_W-1:0] beats_due_q,
    input logic [ OUT_CNT_W-1:0] out_count_q,
    input logic [PIPE_CNT_W-1:0] pipe_count_q,
    input logic                  save_pass_q,
    input logic                  flush_pending_q,
    input logic                  erase_pending_q,
    input logic                  out_push,
    input logic                  unld_rob_valid,
    input logic                  disp_unld_kill,
    input logic                  kill_take,
    input logic                  job_open
);

  // The output queue has a place for every beat still owed to it: the beats in the queue, one per
  // column in the packing pipeline of the output pass and the flush of its partial beat, or two
  // per column in the pipeline of the save pass and the erase beat that follows a hard beat. A
  // column is taken only with room for all of them, so the queue never takes a beat while full
  // and never overwrites the beat that it offers to the write client.
  logic [31:0] beats_owed;

  assign beats_owed = 32'(out_count_q) + (save_pass_q ?
      2 * 32'(pipe_count_q) + 32'(erase_pending_q) : 32'(pipe_count_q) + 32'(flush_pending_q));

  out_room :
  assert property (@(posedge clk) disable iff (!rst_n) beats_owed <= 32'(OUT_DEPTH));

  out_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_push |-> 32'(out_count_q) < 32'(OUT_DEPTH));

  // Every requested beat is made before the record
  beats_complete :
  assert property (@(posedge clk) disable iff (!rst_n) unld_rob_valid |-> beats_due_q == '0);


  // A registered kill follows an offer and finds its job still open
  kill_after_offer :
  assert property (@(posedge clk) disable iff (!rst_n) kill_take |-> $past(disp_unld_kill));

  kill_job_open :
  assert property (@(posedge clk) disable iff (!rst_n) kill_take |-> job_open);

  no_record_on_kill :
  assert property (@(posedge clk) disable iff (!rst_n) kill_take |-> !unld_rob_valid);

endmodule

bind crn_unload_ctrl crn_unload_ctrl_chk #(
    .OUT_DEPTH (OUT_DEPTH),
    .PIPE_CNT_W(PIPE_CNT_W)
) u_unload_ctrl_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .beats_due_q    (beats_due_q),
    .out_count_q    (out_count_q),
    .pipe_count_q   (pipe_count_q),
    .save_pass_q    (save_pass_q),
    .flush_pending_q(flush_pending_q),
    .erase_pending_q(erase_pending_q),
    .out_push       (out_push),
    .unld_rob_valid (unld_rob_valid),
    .disp_unld_kill (disp_unld_kill),
    .kill_take      (kill_take),
    .job_open       ((state_q != UL_IDLE) && (state_q != UL_KILL))
);
