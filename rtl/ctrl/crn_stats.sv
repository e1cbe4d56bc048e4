// Statistics counters

module crn_stats
  import crn_pkg::*;
#(
    parameter  int NUM_CORES     = 4,
    localparam int COUNT_W       = 48,
    localparam int SEL_W         = 8,
    localparam int RING_COUNTERS = 8,
    localparam int CORE_COUNTERS = 2,
    localparam int CORE_UNIT     = NUM_RINGS,
    localparam int COUNTERS      = NUM_RINGS * RING_COUNTERS + NUM_CORES_MAX * CORE_COUNTERS,
    localparam int INDEX_W       = $clog2(COUNTERS)
) (
    input logic clk,
    input logic rst_n,

    // Completion records accepted by the completion queue
    input logic                  rob_stats_valid,
    input logic     [RING_W-1:0] rob_stats_ring,
    // Only the status and the summed fields are counted
    /* verilator lint_off UNUSEDSIGNAL */
    input cpl_rec_t              rob_stats_rec,
    /* verilator lint_on UNUSEDSIGNAL */

    // Dropped line frames
    input logic [NUM_RINGS-1:0] ingr_stats_drop,

    // Core events
    input logic [NUM_CORES-1:0] core_stats_done,
    input logic [NUM_CORES-1:0] disp_stats_fault,

    // Register side
    input  logic               regs_stats_snap,
    input  logic [  SEL_W-1:0] regs_stats_sel,
    output logic [COUNT_W-1:0] stats_regs_value
);

  // Counter numbers within a unit
  localparam int RC_COMPLETED = 0;
  localparam int RC_GOOD = 1;
  localparam int RC_FAILED = 2;
  localparam int RC_CRC_ERROR = 3;
  localparam int RC_DROPPED = 4;
  localparam int RC_ITERATION = 5;
  localparam int RC_CORRECTED = 6;
  localparam int RC_ERASURE = 7;
  localparam int CC_DECODED = 0;
  localparam int CC_FAULT = 1;

  logic                              snap_high_q;
  logic [ COUNTERS-1:0][COUNT_W-1:0] snap_values;
  logic [NUM_RINGS-1:0]              retire;
  logic [  INDEX_W-1:0]              sel_index;
  logic                              sel_valid;
  logic [  COUNT_W-1:0]              value_q;

  // Take the high halves one cycle after the low halves
  // The counters of single events register the event, because it arrives late
  // from the completion queue's handshake, the dispatcher's watchdog compare
  // or the ingress, and its carry would run through the whole low half. They
  // count it one cycle later and take both halves with this pulse. The sum
  // counters add their low half in the event cycle and take it with the
  // STATS_SNAP pulse. Every snapshot then holds the events up to the pulse.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) snap_high_q <= 1'b0;
    else snap_high_q <= regs_stats_snap;
  end

  // Ring counters
  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    localparam int Base = r * RING_COUNTERS;

    assign retire[r] = rob_stats_valid && (rob_stats_ring == RING_W'(r));

    crn_stats_counter #(
        .LATE_EVENT(1'b1)
    ) u_completed (
        .clk         (clk),
        .rst_n       (rst_n),
        .event_valid (retire[r]),
        .event_addend(1'b1),
        .snap_low    (snap_high_q),
        .snap_high   (snap_high_q),
        .snap_value  (snap_values[Base+RC_COMPLETED])
    );

    crn_stats_counter #(
        .LATE_EVENT(1'b1)
    ) u_good (
        .clk         (clk),
        .rst_n       (rst_n),
        .event_valid (retire[r] && (rob_stats_rec.status == ST_OK)),
        .event_addend(1'b1),
        .snap_low    (snap_high_q),
        .snap_high   (snap_high_q),
        .snap_value  (snap_values[Base+RC_GOOD])
    );

    crn_stats_counter #(
        .LATE_EVENT(1'b1)
    ) u_failed (
        .clk         (clk),
        .rst_n       (rst_n),
        .event_valid (retire[r] && (rob_stats_rec.status == ST_DECODE_FAIL)),
        .event_addend(1'b1),
        .snap_low    (snap_high_q),
        .snap_high   (snap_high_q),
        .snap_value  (snap_values[Base+RC_FAILED])
    );

    crn_stats_counter #(
        .LATE_EVENT(1'b1)
    ) u_crc_error (
        .clk         (clk),
        .rst_n       (rst_n),
        .event_valid (retire[r] && (rob_stats_rec.status == ST_CRC_ERROR)),
        .event_addend(1'b1),
        .snap_low    (snap_high_q),
        .snap_high   (snap_high_q),
        .snap_value  (snap_values[Base+RC_CRC_ERROR])
    );

    crn_stats_counter #(
        .LATE_EVENT(1'b1)
    ) u_dropped (
        .clk         (clk),
        .rst_n       (rst_n),
        .event_valid (ingr_stats_drop[r]),
        .event_addend(1'b1),
        .snap_low    (snap_high_q),
        .snap_high   (snap_high_q),
        .snap_value  (snap_values[Base+RC_DROPPED])
    );

    crn_stats_counter #(
        .ADDEND_W(ITER_W)
    ) u_iterations (
        .clk         (clk),
        .rst_n       (rst_n),
        .event_valid (retire[r]),
        .event_addend(rob_stats_rec.iterations),
        .snap_low    (regs_stats_snap),
        .snap_high   (snap_high_q),
        .snap_value  (snap_values[Base+RC_ITERATION])
    );

    crn_stats_counter #(
        .ADDEND_W(32)
    ) u_corrected (
        .clk         (clk),
        .rst_n       (rst_n),
        .event_valid (retire[r]),
        .event_addend(rob_stats_rec.corrected),
        .snap_low    (regs_stats_snap),
        .snap_high   (snap_high_q),
        .snap_value  (snap_values[Base+RC_CORRECTED])
    );

    crn_stats_counter #(
        .ADDEND_W(32)
    ) u_erasures (
        .clk         (clk),
        .rst_n       (rst_n),
        .event_valid (retire[r]),
        .event_addend(rob_stats_rec.erasures),
        .snap_low    (regs_stats_snap),
        .snap_high   (snap_high_q),
        .snap_value  (snap_values[Base+RC_ERASURE])
    );
  end

  // Core counters, absent cores read zero
  for (genvar c = 0; c < NUM_CORES_MAX; c++) begin : g_core
    localparam int Base = NUM_RINGS * RING_COUNTERS + c * CORE_COUNTERS;

    if (c < NUM_CORES) begin : g_present
      crn_stats_counter #(
          .LATE_EVENT(1'b1)
      ) u_decoded (
          .clk         (clk),
          .rst_n       (rst_n),
          .event_valid (core_stats_done[c]),
          .event_addend(1'b1),
          .snap_low    (snap_high_q),
          .snap_high   (snap_high_q),
          .snap_value  (snap_values[Base+CC_DECODED])
      );

      crn_stats_counter #(
          .LATE_EVENT(1'b1)
      ) u_fault (
          .clk         (clk),
          .rst_n       (rst_n),
          .event_valid (disp_stats_fault[c]),
          .event_addend(1'b1),
          .snap_low    (snap_high_q),
          .snap_high   (snap_high_q),
          .snap_value  (snap_values[Base+CC_FAULT])
      );
    end else begin : g_absent
      assign snap_values[Base+CC_DECODED] = '0;
      assign snap_values[Base+CC_FAULT]   = '0;
    end
  end

  // Decode the selection, unit in [7:4] and counter in [3:0]
  always_comb begin
    sel_index = '0;
    sel_valid = 1'b0;
    if (regs_stats_sel[7:4] < 4'(CORE_UNIT)) begin
      sel_index = INDEX_W'(regs_stats_sel[7:4]) * INDEX_W'(RING_COUNTERS)
          + INDEX_W'(regs_stats_sel[2:0]);
      sel_valid = regs_stats_sel[3] == 1'b0;
    end else if (regs_stats_sel[7:4] < 4'(CORE_UNIT + NUM_CORES_MAX)) begin
      sel_index = INDEX_W'(NUM_RINGS * RING_COUNTERS)
          + INDEX_W'(regs_stats_sel[5:4]) * INDEX_W'(CORE_COUNTERS) + INDEX_W'(regs_stats_sel[0]);
      sel_valid = regs_stats_sel[3:1] == '0;
    end
  end

  // Selected snapshot, registered for the read path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) value_q <= '0;
    else value_q <= sel_valid ? snap_values[sel_index] : '0;
  end

  assign stats_regs_value = value_q;

endmodule
