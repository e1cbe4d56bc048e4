// Statistics counter with snapshot

module crn_stats_counter #(
    parameter  int ADDEND_W   = 1,
    // Register the event before counting it, for an event that arrives late in
    // its cycle. Needs ADDEND_W = 1, and both snapshot pulses one cycle after
    // the snapshot cycle.
    parameter  bit LATE_EVENT = 1'b0,
    localparam int COUNT_W    = 48,
    localparam int HALF_W     = COUNT_W / 2
) (
    input logic clk,
    input logic rst_n,

    input logic                event_valid,
    input logic [ADDEND_W-1:0] event_addend,

    input  logic               snap_low,
    input  logic               snap_high,
    output logic [COUNT_W-1:0] snap_value
);

  logic [COUNT_W-1:0] addend;
  logic [ HALF_W-1:0] low_q;
  logic [ HALF_W-1:0] high_q;
  logic [   HALF_W:0] low_sum;
  logic [ HALF_W-1:0] low_next;
  logic [ HALF_W-1:0] high_next;
  logic               low_full_q;
  logic               low_step;
  logic               high_step;
  logic               pend_valid_q;
  logic               pend_carry_q;
  logic [ HALF_W-1:0] pend_addend_q;
  logic [ HALF_W-1:0] snap_low_q;
  logic [ HALF_W-1:0] snap_high_q;
  // Tells the checker which way the count is formed
  logic               late_event;
  logic               unused;

  assign addend = COUNT_W'(event_addend);
  assign late_event = LATE_EVENT;

  if (LATE_EVENT) begin : g_late
    // The event waits a cycle in the pending register and then steps the
    // count. The high half steps in the same cycle when the low half is all
    // ones, so the halves agree and one snapshot pulse takes both.
    assign low_step  = pend_valid_q;
    assign low_sum   = {1'b0, low_q} + (HALF_W + 1)'(1);
    assign high_step = pend_valid_q && low_full_q;
    assign high_next = high_step ? high_q + 1'b1 : high_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) pend_valid_q <= 1'b0;
      else pend_valid_q <= event_valid;
    end

    // Flag the all-ones low half one step ahead. The compare across the low
    // half would otherwise sit in front of the high half's step and its
    // snapshot.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) low_full_q <= 1'b0;
      else if (low_step) low_full_q <= low_q == {{(HALF_W - 1) {1'b1}}, 1'b0};
    end

    assign pend_carry_q = 1'b0;
    assign pend_addend_q = '0;
    assign unused = ^{addend, low_sum[HALF_W], pend_carry_q, pend_addend_q, late_event};
  end else begin : g_split
    // Add the low half in the event cycle and the high half one cycle later.
    // A 48-bit carry chain does not fit one 600 MHz cycle at the slow corner.
    assign low_step = event_valid;
    assign low_sum = {1'b0, low_q} + {1'b0, addend[HALF_W-1:0]};
    assign high_step = pend_valid_q;
    assign high_next = pend_valid_q ? high_q + pend_addend_q + HALF_W'(pend_carry_q) : high_q;
    assign low_full_q = 1'b0;
    assign unused = ^{late_event, low_full_q};

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pend_valid_q  <= 1'b0;
        pend_carry_q  <= 1'b0;
        pend_addend_q <= '0;
      end else begin
        pend_valid_q <= event_valid;
        if (event_valid) begin
          pend_carry_q  <= low_sum[HALF_W];
          pend_addend_q <= addend[COUNT_W-1:HALF_W];
        end
      end
    end
  end

  assign low_next = low_step ? low_sum[HALF_W-1:0] : low_q;

  // Low half
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q <= '0;
    end else if (low_step) begin
      low_q <= low_sum[HALF_W-1:0];
    end
  end

  // High half
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_q <= '0;
    end else if (high_step) begin
      high_q <= high_next;
    end
  end

  // Snapshot, each half taken when it holds the events up to the snapshot cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_low_q  <= '0;
      snap_high_q <= '0;
    end else begin
      if (snap_low) snap_low_q <= low_next;
      if (snap_high) snap_high_q <= high_next;
    end
  end

  assign snap_value = {snap_high_q, snap_low_q};

endmodule
