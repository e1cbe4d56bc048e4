// Decode watchdog

module crn_watchdog (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        disp_wdog_start,
    input  logic        disp_wdog_stop,
    input  logic [23:0] regs_wdog_limit,
    output logic        wdog_disp_expired
);

  localparam int COUNT_W = 24;

  logic               running_q;
  logic               reached_q;
  logic [COUNT_W-1:0] ahead_q;
  logic               running_next;
  logic               reach_next;

  // Decide the expiry one cycle ahead, so that it leaves a flop. The count runs two ahead of
  // the cycles since the start, and the limit is compared as it was one cycle earlier.
  assign running_next = disp_wdog_start || (running_q && !disp_wdog_stop && !reached_q);
  assign reach_next = running_next && regs_wdog_limit != '0 &&
      (disp_wdog_start ? regs_wdog_limit == COUNT_W'(1) : ahead_q >= regs_wdog_limit);

  // Expire once, never in the cycle that the decode stops
  assign wdog_disp_expired = reached_q && !disp_wdog_stop;

  // Count cycles of one decode
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      reached_q <= 1'b0;
      ahead_q   <= '0;
    end else begin
      running_q <= running_next;
      reached_q <= reach_next;
      if (disp_wdog_start) ahead_q <= COUNT_W'(2);
      else if (running_q) ahead_q <= ahead_q + 1'b1;
    end
  end

endmodule
