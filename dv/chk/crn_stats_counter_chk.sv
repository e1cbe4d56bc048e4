// Statistics counter checker

module crn_stats_counter_chk #(
    parameter int ADDEND_W = 1,
    parameter int COUNT_W  = 48,
    parameter int HALF_W   = 24
) (
    input logic                clk,
    input logic                rst_n,
    input logic                event_valid,
    input logic [ADDEND_W-1:0] event_addend,
    input logic                snap_low,
    input logic                snap_high,
    input logic [  HALF_W-1:0] low_q,
    input logic [  HALF_W-1:0] high_q,
    input logic                low_full_q,
    input logic                late_event,
    input logic                pend_valid_q,
    input logic                pend_carry_q,
    input logic [  HALF_W-1:0] pend_addend_q,
    input logic [  HALF_W-1:0] snap_low_q,
    input logic [  HALF_W-1:0] snap_high_q
);

  logic [COUNT_W-1:0] settled;

  // Count with the pending update folded in, the high half's update, or with
  // a registered event the pending event
  assign settled = late_event ? {high_q, low_q} + COUNT_W'(pend_valid_q) : {
    high_q + (pend_valid_q ? pend_addend_q + HALF_W'(pend_carry_q) : HALF_W'(0)), low_q
  };

  // Every event adds its addend exactly once, modulo 2^48
  settled_adds_event :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> settled == $past(
      settled
  ) + ($past(
      event_valid
  ) ? COUNT_W'($past(
      event_addend
  )) : '0));

  // The low half moves only on an event, or a registered event
  low_moves_on_event :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$stable(
      low_q
  ) |-> $past(
      late_event ? pend_valid_q : event_valid
  ));

  // With a registered event the halves step together: the high half steps
  // exactly when the low half wraps
  high_steps_on_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && late_event |-> (high_q != $past(
      high_q
  )) == ($past(
      pend_valid_q
  ) && $past(
      low_q
  ) == '1));

  // With a registered event the all-ones flag is exactly the low half's
  // compare, which it replaces in front of the high half
  low_full_matches :
  assert property (@(posedge clk) disable iff (!rst_n) late_event |-> low_full_q == (low_q == '1));

  // The snapshot halves move only on their own pulses
  snap_low_on_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$stable(
      snap_low_q
  ) |-> $past(
      snap_low
  ));

  snap_high_on_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$stable(
      snap_high_q
  ) |-> $past(
      snap_high
  ));

endmodule
