// Transmit job rejection for builds without the encoder

module crn_tx_reject
  import crn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Rings
    input  logic       [NUM_RINGS-1:0] ring_desc_valid,
    input  job_t       [NUM_RINGS-1:0] ring_desc_job,
    output logic       [NUM_RINGS-1:0] tx_ring_pop,
    input  ring_type_e [NUM_RINGS-1:0] ring_type,
    input  logic       [NUM_RINGS-1:0] ring_accepting,

    // Reorder buffer
    input  logic     [ NUM_RINGS-1:0]                 rob_free,
    input  logic     [ NUM_RINGS-1:0][ROB_SLOT_W-1:0] rob_tail_slot,
    output logic     [ NUM_RINGS-1:0]                 tx_rob_alloc,
    output logic                                      tx_rob_valid,
    input  logic                                      rob_tx_ready,
    output logic     [ROB_ADDR_W-1:0]                 tx_rob_index,
    output cpl_rec_t                                  tx_rob_rec
);

  logic     [NUM_RINGS-1:0] ring_request;
  logic     [NUM_RINGS-1:0] ring_pick;
  logic     [NUM_RINGS-1:0] ring_rotate_q;
  logic     [   RING_W-1:0] ring_index;
  logic                     take;
  job_t                     job;
  logic                     rec_valid_q;
  logic     [ROB_ADDR_W-1:0] rec_index_q;
  cpl_rec_t                 rec_q;

  // Only the control word, tag, index and payload address are judged
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic tx_desc_bad(input job_t tx_job);
    return tx_job.desc.ctrl.reserved != '0 || tx_job.desc.addr_in[4:0] != '0 ||
        tx_job.desc.addr_in[63:48] != '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Pick a TX ring in rotation, one job at a time
  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_request
    assign ring_request[r] = ring_type[r] == RING_TX && ring_desc_valid[r] &&
        ring_accepting[r] && rob_free[r];
  end

  always_comb begin
    logic [NUM_RINGS-1:0] masked;
    masked = ring_request & ring_rotate_q;
    if (masked != '0) ring_pick = masked & (~masked + 1'b1);
    else ring_pick = ring_request & (~ring_request + 1'b1);
    ring_index = '0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (ring_pick[r]) ring_index = ring_index | RING_W'(r);
    end
  end

  assign take = !rec_valid_q && ring_request != '0;
  assign tx_ring_pop = take ? ring_pick : '0;
  assign tx_rob_alloc = tx_ring_pop;
  assign job = ring_desc_job[ring_index];

  // Hold the record until the reorder buffer takes it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_q   <= 1'b0;
      ring_rotate_q <= '1;
    end else begin
      if (take) begin
        rec_valid_q   <= 1'b1;
        ring_rotate_q <= ~((ring_pick - 1'b1) | ring_pick);
      end else if (rob_tx_ready) begin
        rec_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      rec_index_q       <= {ring_index, rob_tail_slot[ring_index]};
      rec_q             <= '0;
      rec_q.status      <= tx_desc_bad(job) ? ST_BAD_DESCRIPTOR : ST_UNSUPPORTED;
      rec_q.code_id     <= job.desc.ctrl.code_id;
      rec_q.tag         <= job.desc.tag;
      rec_q.desc_index  <= job.desc_index;
      rec_q.ring        <= ring_index;
    end
  end

  assign tx_rob_valid = rec_valid_q;
  assign tx_rob_index = rec_index_q;
  assign tx_rob_rec   = rec_q;

endmodule
