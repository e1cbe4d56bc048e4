// Statistics counter with snapshot

module crn_stats_counter #(
    parameter  int ADDEND_W = 1,
    localparam int COUNT_W  = 48,
    localparam int HALF_W   = COUNT_W / 2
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
  logic               pend_valid_q;
  logic               pend_carry_q;
  logic [ HALF_W-1:0] pend_addend_q;
  logic [ HALF_W-1:0] snap_low_q;
  logic [ HALF_W-1:0] snap_high_q;

  assign addend = COUNT_W'(event_addend);

  // Add the low half in the event cycle and the high half one cycle later.
  // A 48-bit carry chain does not fit one 600 MHz cycle at the slow corner.
  assign low_sum = {1'b0, low_q} + {1'b0, addend[HALF_W-1:0]};
  assign low_next = event_valid ? low_sum[HALF_W-1:0] : low_q;
  assign high_next = pend_valid_q ? high_q + pend_addend_q + HALF_W'(pend_carry_q) : high_q;

  // Low half and pending carry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q <= '0;
    end else if (event_valid) begin
      low_q <= low_sum[HALF_W-1:0];
    end
  end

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

  // High half
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_q <= '0;
    end else if (pend_valid_q) begin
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
