// Interrupt status and coalescing

module crn_irq
  import crn_pkg::*;
#(
    localparam int IRQ_W   = 20,
    localparam int COUNT_W = 8,
    localparam int TIMER_W = 24
) (
    input logic clk,
    input logic rst_n,

    // Register side
    input logic [IRQ_W-1:0] regs_irq_clear,
    input logic [IRQ_W-1:0] regs_irq_enable,
    input logic [NUM_RINGS-1:0][COUNT_W-1:0] regs_irq_coalesce_count,
    input logic [NUM_RINGS-1:0][TIMER_W-1:0] regs_irq_coalesce_timer,
    output logic [IRQ_W-1:0] irq_regs_status,

    // Events
    input logic [NUM_RINGS-1:0] cq_irq_done,
    input logic [NUM_RINGS-1:0] ring_irq_error,
    input logic                 log_irq_logged,
    input logic [NUM_RINGS-1:0] ingr_regs_drop,
    input logic                 disp_regs_core_left,
    input logic                 code_regs_done,

    output logic irq
);

  localparam int BIT_ERROR = NUM_RINGS;
  localparam int BIT_FAULT = 2 * NUM_RINGS;
  localparam int BIT_DROP = BIT_FAULT + 1;
  localparam int BIT_CORE = BIT_FAULT + 2;
  localparam int BIT_CODE = BIT_FAULT + 3;

  logic [    IRQ_W-1:0]              status_q;
  logic [    IRQ_W-1:0]              status_set;
  logic                              irq_q;

  logic [NUM_RINGS-1:0][COUNT_W-1:0] count_q;
  logic [NUM_RINGS-1:0][TIMER_W-1:0] timer_q;
  logic [NUM_RINGS-1:0]              ring_set;

  // Coalesce completions per ring
  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    logic [COUNT_W-1:0] count_base;
    logic [COUNT_W-1:0] count_next;
    logic [COUNT_W-1:0] threshold;
    logic               held;
    logic               count_hit;
    logic               timer_hit;
    logic               timer_run;

    // A cleared bit restarts the count in the same cycle, so a completion that meets the clear is kept
    assign held = status_q[r] && !regs_irq_clear[r];
    assign count_base = regs_irq_clear[r] ? '0 : count_q[r];
    assign count_next = (cq_irq_done[r] && count_base != '1) ? count_base + 1'b1 : count_base;
    assign threshold = (regs_irq_coalesce_count[r] == '0) ? COUNT_W'(1) : regs_irq_coalesce_count[r];
    assign count_hit = !held && cq_irq_done[r] && (count_next >= threshold);

    // Timer runs from the first completion after a clear
    assign timer_run = !held && !regs_irq_clear[r] && (count_q[r] != '0)
        && (regs_irq_coalesce_timer[r] != '0);
    assign timer_hit = timer_run && (timer_q[r] + 1'b1 >= regs_irq_coalesce_timer[r]);

    assign ring_set[r] = count_hit || timer_hit;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[r] <= '0;
        timer_q[r] <= '0;
      end else begin
        if (!held) count_q[r] <= count_next;

        if (regs_irq_clear[r] || held) timer_q[r] <= '0;
        else if (timer_run) timer_q[r] <= timer_q[r] + 1'b1;
      end
    end
  end

  // Collect set events
  always_comb begin
    status_set = '0;
    status_set[NUM_RINGS-1:0] = ring_set;
    status_set[BIT_ERROR+:NUM_RINGS] = ring_irq_error;
    status_set[BIT_FAULT] = log_irq_logged;
    status_set[BIT_DROP] = |ingr_regs_drop;
    status_set[BIT_CORE] = disp_regs_core_left;
    status_set[BIT_CODE] = code_regs_done;
  end

  // Set wins over a clear in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
      irq_q    <= 1'b0;
    end else begin
      status_q <= (status_q & ~regs_irq_clear) | status_set;
      irq_q    <= |(status_q & regs_irq_enable);
    end
  end

  assign irq_regs_status = status_q;
  assign irq = irq_q;

endmodule
