// Fault log checker

module crn_fault_log_chk
  import crn_pkg::*;
#(
    parameter int NUM_SOURCES = 4,
    parameter int DEPTH = 16
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic         [    NUM_SOURCES-1:0] log_src_valid,
    input fault_event_t [    NUM_SOURCES-1:0] log_src_event,
    input logic         [    NUM_SOURCES-1:0] log_src_ready,
    input logic         [$clog2(DEPTH+1)-1:0] count_q,
    input logic                               overflow_q,
    input logic                               drop,
    input logic                               lost_any,
    input logic         [               47:0] stamp_now,
    input logic                               stamp_carry_q,
    input logic         [               23:0] stamp_low_q
);

  count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q) <= DEPTH);

  single_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(log_src_ready));

  overflow_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) drop |-> 32'(count_q) == DEPTH);

  overflow_cause :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(overflow_q) |-> $past(lost_any));

  lost_counted :
  assert property (@(posedge clk) disable iff (!rst_n) drop |-> lost_any);

  // Stamp steps by one every cycle across the split
  logic [47:0] stamp_expect_q;
  logic        stamp_known_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_expect_q <= '0;
      stamp_known_q  <= 1'b0;
    end else begin
      stamp_expect_q <= stamp_now + 48'd1;
      stamp_known_q  <= 1'b1;
    end
  end

  stamp_step :
  assert property (@(posedge clk) disable iff (!rst_n) stamp_known_q |-> stamp_now == stamp_expect_q);

  stamp_carry_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) stamp_carry_q == (stamp_low_q == '1));

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source
    // Sources hold their event until taken
    source_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      log_src_valid[s] && !log_src_ready[s] |=> log_src_valid[s] && $stable(
        log_src_event[s]
    ));

    ready_with_valid :
    assert property (@(posedge clk) disable iff (!rst_n) log_src_ready[s] |-> log_src_valid[s]);

    // Lower source index first
    if (s > 0) begin : g_order
      lower_first :
      assert property (@(posedge clk) disable iff (!rst_n)
        log_src_ready[s] |-> log_src_valid[s-1:0] == '0);
    end
  end

endmodule

bind crn_fault_log crn_fault_log_chk #(
    .NUM_SOURCES(NUM_SOURCES),
    .DEPTH(DEPTH)
) u_fault_log_chk (
    .clk(clk),
    .rst_n(rst_n),
    .log_src_valid(log_src_valid),
    .log_src_event(log_src_event),
    .log_src_ready(log_src_ready),
    .count_q(count_q),
    .overflow_q(overflow_q),
    .drop(drop),
    .lost_any(lost_sum != '0),
    .stamp_now(stamp_now),
    .stamp_carry_q(stamp_carry_q),
    .stamp_low_q(stamp_low_q)
);
