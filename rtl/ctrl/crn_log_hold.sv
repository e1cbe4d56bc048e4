// Fault event holding queue

module crn_log_hold
  import crn_pkg::*;
#(
    parameter  int DEPTH   = 4,
    parameter  int INPUTS  = 1,
    localparam int PTR_W   = $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam int LOST_W  = $clog2(INPUTS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Event pulses without a ready, lower input first
    input logic         [INPUTS-1:0] src_hold_valid,
    input fault_event_t [INPUTS-1:0] src_hold_event,

    // Fault log source
    output logic         hold_log_valid,
    output fault_event_t hold_log_event,
    input  logic         log_hold_ready,

    // Events lost this cycle
    output logic [LOST_W-1:0] hold_log_lost
);

  fault_event_t [  DEPTH-1:0]              store_q;
  logic         [  PTR_W-1:0]              rd_ptr_q;
  logic         [  PTR_W-1:0]              wr_ptr_q;
  logic         [COUNT_W-1:0]              count_q;
  logic                                    pop;
  logic         [COUNT_W-1:0]              room;
  logic         [ INPUTS-1:0]              accept;
  logic         [ INPUTS-1:0][  PTR_W-1:0] accept_slot;
  logic         [COUNT_W-1:0]              push_count;
  logic         [ LOST_W-1:0]              lost_count;

  // Pointer a number of slots on, wrapping at the depth
  function automatic logic [PTR_W-1:0] advance(input logic [PTR_W-1:0] ptr,
                                               input logic [COUNT_W-1:0] steps);
    logic [COUNT_W:0] sum;
    sum = (COUNT_W + 1)'(ptr) + (COUNT_W + 1)'(steps);
    if (sum >= (COUNT_W + 1)'(DEPTH)) sum = sum - (COUNT_W + 1)'(DEPTH);
    return PTR_W'(sum);
  endfunction

  // Free slots, counting the one being sent as free
  assign pop  = hold_log_valid && log_hold_ready;
  assign room = COUNT_W'(DEPTH) - count_q + COUNT_W'(pop);

  // Take events in input order while slots are free
  always_comb begin
    accept      = '0;
    accept_slot = '0;
    push_count  = '0;
    lost_count  = '0;
    for (int i = 0; i < INPUTS; i++) begin
      if (src_hold_valid[i]) begin
        if (push_count < room) begin
          accept[i]      = 1'b1;
          accept_slot[i] = advance(wr_ptr_q, push_count);
          push_count     = push_count + 1'b1;
        end else begin
          lost_count = lost_count + 1'b1;
        end
      end
    end
  end

  assign hold_log_lost = lost_count;

  // Queue pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (pop) rd_ptr_q <= advance(rd_ptr_q, COUNT_W'(1));
      if (accept != '0) wr_ptr_q <= advance(wr_ptr_q, push_count);
      if (accept != '0 || pop) count_q <= count_q + push_count - COUNT_W'(pop);
    end
  end

  // Event storage, data only
  always_ff @(posedge clk) begin
    for (int i = 0; i < INPUTS; i++) begin
      if (accept[i]) store_q[accept_slot[i]] <= src_hold_event[i];
    end
  end

  assign hold_log_valid = count_q != '0;
  assign hold_log_event = store_q[rd_ptr_q];

endmodule
