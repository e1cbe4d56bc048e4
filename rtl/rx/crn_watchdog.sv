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
  logic [COUNT_W-1:0] cycles_q;
  logic               limit_reached;

  // Expire on the cycle that reaches the limit, never with a zero limit
  assign limit_reached = running_q && regs_wdog_limit != '0 && cycles_q >= regs_wdog_limit - 1'b1;
  assign wdog_disp_expired = limit_reached && !disp_wdog_stop;

  // Count cycles of one decode
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      cycles_q  <= '0;
    end else begin
      if (disp_wdog_start) begin
        running_q <= 1'b1;
        cycles_q  <= '0;
      end else if (disp_wdog_stop || limit_reached) begin
        running_q <= 1'b0;
      end else if (running_q) begin
        cycles_q <= cycles_q + 1'b1;
      end
    end
  end

endmodule
