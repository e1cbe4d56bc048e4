// Fault event holding queue checker

module crn_log_hold_chk
  import crn_pkg::*;
#(
    parameter int DEPTH  = 4,
    parameter int INPUTS = 1
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic         [           INPUTS-1:0] src_hold_valid,
    input logic                                 hold_log_valid,
    input fault_event_t                         hold_log_event,
    input logic                                 log_hold_ready,
    input logic         [$clog2(INPUTS+1)-1:0] hold_log_lost,
    input logic         [$clog2(DEPTH+1)-1:0]  count_q,
    input logic         [$clog2(DEPTH+1)-1:0]  push_count
);

  count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q) <= DEPTH);

  // Offers held until taken
  hold_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold_log_valid && !log_hold_ready |=> hold_log_valid && $stable(
      hold_log_event
  ));

  // Every event is either queued or counted as lost
  events_accounted :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'($countones(src_hold_valid)) == 32'(push_count) + 32'(hold_log_lost));

  // Loss only when the queue ends the cycle full
  lost_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold_log_lost != '0 |=> 32'(count_q) == DEPTH);

endmodule

bind crn_log_hold crn_log_hold_chk #(
    .DEPTH (DEPTH),
    .INPUTS(INPUTS)
) u_log_hold_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .src_hold_valid(src_hold_valid),
    .hold_log_valid(hold_log_valid),
    .hold_log_event(hold_log_event),
    .log_hold_ready(log_hold_ready),
    .hold_log_lost (hold_log_lost),
    .count_q       (count_q),
    .push_count    (push_count)
);
