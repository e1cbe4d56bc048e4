// Fault log queue

module crn_fault_log
  import crn_pkg::*;
#(
    parameter int NUM_SOURCES = 4,
    parameter int DEPTH = 16,
    parameter int LOST_W = 3,
    localparam int LOST_COUNT_W = 16,
    localparam int LOST_SUM_W = LOST_W + $clog2(NUM_SOURCES + 1),
    localparam int STAMP_W = 48,
    localparam int STAMP_LOW_W = STAMP_W / 2,
    localparam int STAMP_HIGH_W = STAMP_W - STAMP_LOW_W,
    localparam int PTR_W = $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Event sources, lower index first
    input  logic         [NUM_SOURCES-1:0] log_src_valid,
    input  fault_event_t [NUM_SOURCES-1:0] log_src_event,
    output logic         [NUM_SOURCES-1:0] log_src_ready,

    // Events that sources could not hold
    input logic [NUM_SOURCES-1:0][LOST_W-1:0] log_src_lost,

    // Register side
    input  logic                            regs_log_pop,
    input  logic                            regs_log_clear_overflow,
    output logic         [     COUNT_W-1:0] log_regs_count,
    output logic                            log_regs_overflow,
    output logic         [LOST_COUNT_W-1:0] log_regs_lost,
    output logic         [     STAMP_W-1:0] log_regs_stamp,
    output fault_event_t                    log_regs_fault,

    // Interrupt
    output logic log_irq_logged
);

  typedef struct packed {
    logic [STAMP_W-1:0] stamp;
    fault_event_t       fault;
  } log_rec_t;

  logic         [ STAMP_LOW_W-1:0] stamp_low_q;
  logic         [STAMP_HIGH_W-1:0] stamp_high_q;
  logic                            stamp_carry_q;
  logic         [     STAMP_W-1:0] stamp_now;
  log_rec_t     [       DEPTH-1:0] store_q;
  logic         [       PTR_W-1:0] rd_ptr_q;
  logic         [       PTR_W-1:0] wr_ptr_q;
  logic         [     COUNT_W-1:0] count_q;
  logic                            overflow_q;
  logic                            logged_q;

  logic         [ NUM_SOURCES-1:0] grant;
  logic                            take;
  fault_event_t                    take_event;
  logic                            pop;
  logic                            push;
  logic                            drop;
  logic         [  LOST_SUM_W-1:0] lost_sum;
  logic         [  LOST_SUM_W-1:0] lost_sum_s1;
  logic         [  LOST_COUNT_W:0] lost_next;
  logic         [LOST_COUNT_W-1:0] lost_q;

  // Count cycles since reset
  // The high half takes its carry from a register that is set one cycle
  // before the low half wraps, so the stamp still steps by one every cycle
  // while neither add spans all 48 bits.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_low_q   <= '0;
      stamp_high_q  <= '0;
      stamp_carry_q <= 1'b0;
    end else begin
      stamp_low_q   <= stamp_low_q + 1'b1;
      stamp_carry_q <= stamp_low_q == {{(STAMP_LOW_W - 1) {1'b1}}, 1'b0};
      if (stamp_carry_q) stamp_high_q <= stamp_high_q + 1'b1;
    end
  end

  assign stamp_now = {stamp_high_q, stamp_low_q};

  // Grant the lowest valid source
  always_comb begin
    grant = '0;
    take_event = '0;
    for (int i = NUM_SOURCES - 1; i >= 0; i--) begin
      if (log_src_valid[i]) begin
        grant = '0;
        grant[i] = 1'b1;
        take_event = log_src_event[i];
      end
    end
  end

  assign take = |log_src_valid;
  assign log_src_ready = grant;

  // Queue moves
  assign pop = regs_log_pop && (count_q != '0);
  assign push = take && ((count_q != COUNT_W'(DEPTH)) || pop);
  assign drop = take && !push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (pop) rd_ptr_q <= rd_ptr_q + 1'b1;
      if (push) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (push != pop) count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  // Record storage, data only
  always_ff @(posedge clk) begin
    if (push) begin
      store_q[wr_ptr_q].stamp <= stamp_now;
      store_q[wr_ptr_q].fault <= take_event;
    end
  end

  // Sum the events lost this cycle
  always_comb begin
    lost_sum = LOST_SUM_W'(drop);
    for (int i = 0; i < NUM_SOURCES; i++) lost_sum = lost_sum + LOST_SUM_W'(log_src_lost[i]);
  end

  // Count lost events one cycle later, saturating
  assign lost_next = {1'b0, lost_q} + (LOST_COUNT_W + 1)'(lost_sum_s1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_sum_s1 <= '0;
      lost_q      <= '0;
    end else begin
      lost_sum_s1 <= lost_sum;
      if (regs_log_clear_overflow) lost_q <= '0;
      else if (lost_sum_s1 != '0)
        lost_q <= lost_next[LOST_COUNT_W] ? '1 : lost_next[LOST_COUNT_W-1:0];
    end
  end

  // Overflow flag and interrupt pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q <= 1'b0;
      logged_q   <= 1'b0;
    end else begin
      if (lost_sum != '0) overflow_q <= 1'b1;
      else if (regs_log_clear_overflow) overflow_q <= 1'b0;
      logged_q <= take || (log_src_lost != '0);
    end
  end

  // Oldest record, zero when empty
  always_comb begin
    log_regs_stamp = '0;
    log_regs_fault = '0;
    if (count_q != '0) begin
      log_regs_stamp = store_q[rd_ptr_q].stamp;
      log_regs_fault = store_q[rd_ptr_q].fault;
    end
  end

  assign log_regs_count    = count_q;
  assign log_regs_overflow = overflow_q;
  assign log_regs_lost     = lost_q;
  assign log_irq_logged    = logged_q;

endmodule
