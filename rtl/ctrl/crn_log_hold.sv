// Fault event holding queue

module crn_log_hold
  import crn_pkg::*;
#(
    parameter  int DEPTH   = 4,
    localparam int PTR_W   = $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Event pulses without a ready
    input logic         src_hold_valid,
    input fault_event_t src_hold_event,

    // Fault log source
    output logic         hold_log_valid,
    output fault_event_t hold_log_event,
    input  logic         log_hold_ready,

    // One event lost this cycle
    output logic hold_log_lost
);

  fault_event_t [  DEPTH-1:0] store_q;
  logic         [  PTR_W-1:0] rd_ptr_q;
  logic         [  PTR_W-1:0] wr_ptr_q;
  logic         [COUNT_W-1:0] count_q;
  logic                       push;
  logic                       pop;

  // Take a new event while a slot is free, counting the one being sent as free
  assign pop           = hold_log_valid && log_hold_ready;
  assign push          = src_hold_valid && ((count_q != COUNT_W'(DEPTH)) || pop);
  assign hold_log_lost = src_hold_valid && !push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (pop) rd_ptr_q <= (32'(rd_ptr_q) == DEPTH - 1) ? '0 : rd_ptr_q + 1'b1;
      if (push) wr_ptr_q <= (32'(wr_ptr_q) == DEPTH - 1) ? '0 : wr_ptr_q + 1'b1;
      if (push != pop) count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (push) store_q[wr_ptr_q] <= src_hold_event;
  end

  assign hold_log_valid = count_q != '0;
  assign hold_log_event = store_q[rd_ptr_q];

endmodule
