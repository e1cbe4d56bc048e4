// Core service checker

module crn_disp_cores_chk
  import crn_pkg::*;
  import crn_disp_pkg::*;
#(
    parameter  int NUM_CORES = 4,
    localparam int SLOTS     = CHAN_BUFS + 1
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic       [NUM_CORES-1:0][           7:0] core_faults_q,
    input logic       [NUM_CORES-1:0]                 core_limit_next_q,
    input logic       [NUM_CORES-1:0]                 core_limit_hit,
    input logic       [NUM_CORES-1:0]                 core_kill_wdog,
    input logic       [NUM_CORES-1:0]                 core_disp_start_ready,
    input logic       [NUM_CORES-1:0]                 disp_core_start_valid,
    input logic       [          7:0]                 regs_disp_fault_limit,
    input buf_state_e [NUM_CORES-1:0][     SLOTS-1:0] buf_state_q,
    input job_t       [NUM_CORES-1:0][     SLOTS-1:0] buf_job_q,
    input logic       [NUM_CORES-1:0][CHAN_SEL_W-1:0] core_running_buf_q,
    input logic       [NUM_CORES-1:0][ NUM_RINGS-1:0] core_running_ring_q
);

  logic       seen_q;
  logic [7:0] limit_seen_q;

  // Keep the limit of the previous cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q       <= 1'b0;
      limit_seen_q <= '0;
    end else begin
      seen_q       <= 1'b1;
      limit_seen_q <= regs_disp_fault_limit;
    end
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    logic reaches;

    assign reaches = limit_seen_q != '0 && core_faults_q[c] != 8'hFF &&
        {1'b0, core_faults_q[c]} + 9'd1 >= {1'b0, limit_seen_q};

    // The flag is the limit compare of the count and the limit one cycle back
    limit_flag_exact :
    assert property (@(posedge clk) disable iff (!rst_n) seen_q |-> core_limit_next_q[c] == reaches)
    else $error("core %0d limit flag %0b at count %0d", c, core_limit_next_q[c], core_faults_q[c]);

    // The start hold leaves the watchdog kill out, which needs a busy core
    wdog_kill_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        core_kill_wdog[c] |-> !core_disp_start_ready[c])
    else $error("core %0d killed by its watchdog while ready for a start", c);

    // The one-hot ring of the running buffer is its job's ring while it decodes or unloads
    running_ring_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
        buf_state_q[c][core_running_buf_q[c]] inside {BUF_DECODING, BUF_UNLOADING} |->
        core_running_ring_q[c] == NUM_RINGS'(1) << buf_job_q[c][core_running_buf_q[c]].ring)
    else $error("core %0d running ring %b", c, core_running_ring_q[c]);

    limit_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        core_limit_hit[c] |-> !disp_core_start_valid[c])
    else $error("core %0d started in the cycle it reached its fault limit", c);
  end

endmodule

bind crn_disp_cores crn_disp_cores_chk #(
    .NUM_CORES(NUM_CORES)
) u_disp_cores_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .core_faults_q        (core_faults_q),
    .core_limit_next_q    (core_limit_next_q),
    .core_limit_hit       (core_limit_hit),
    .core_kill_wdog       (core_kill_wdog),
    .core_disp_start_ready(core_disp_start_ready),
    .disp_core_start_valid(disp_core_start_valid),
    .regs_disp_fault_limit(regs_disp_fault_limit),
    .buf_state_q          (buf_state_q),
    .buf_job_q            (buf_job_q),
    .core_running_buf_q   (core_running_buf_q),
    .core_running_ring_q  (core_running_ring_q)
);
