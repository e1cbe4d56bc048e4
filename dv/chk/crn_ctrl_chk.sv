// Control block checker

module crn_ctrl_chk
  import crn_pkg::*;
#(
    localparam int JOBS_W = 8
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic        [NUM_RINGS-1:0] desc_ring_pop,
    input ring_state_e [NUM_RINGS-1:0] ring_state,
    input logic                        rob_cq_valid,
    input logic        [   RING_W-1:0] rob_cq_ring,
    input logic                        cq_rob_ready
);

  // Jobs of each ring between their pop and their retirement
  logic [NUM_RINGS-1:0][JOBS_W-1:0] jobs_q;
  logic [NUM_RINGS-1:0]             retire;

  always_comb begin
    retire = '0;
    if (rob_cq_valid && cq_rob_ready) retire[rob_cq_ring] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) jobs_q <= '0;
    else begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        jobs_q[r] <= jobs_q[r] + JOBS_W'(desc_ring_pop[r]) - JOBS_W'(retire[r]);
      end
    end
  end

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    // Exactly one retirement per popped descriptor
    retire_popped :
    assert property (@(posedge clk) disable iff (!rst_n)
      retire[r] |-> jobs_q[r] != '0 || desc_ring_pop[r]);

    stopped_retired :
    assert property (@(posedge clk) disable iff (!rst_n)
      ring_state[r] == RING_STOPPED |-> jobs_q[r] == '0);

    jobs_bound :
    assert property (@(posedge clk) disable iff (!rst_n) jobs_q[r] <= JOBS_W'(ROB_PER_RING));
  end

endmodule

bind crn_ctrl crn_ctrl_chk u_ctrl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .desc_ring_pop(desc_ring_pop),
    .ring_state(ring_state),
    .rob_cq_valid(rob_cq_valid),
    .rob_cq_ring(rob_cq_ring),
    .cq_rob_ready(cq_rob_ready)
);
