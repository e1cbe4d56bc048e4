// Dispatcher start record probe

// verilator lint_save
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off BLKSEQ
module crn_tb_start_probe
  import crn_pkg::*;
  import crn_disp_pkg::*;
#(
    parameter int NUM_CORES = 4,
    parameter int SLOTS     = CHAN_BUFS + 1
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input job_t [NUM_CORES-1:0][SLOTS-1:0]         buf_job_q,
    input logic [NUM_CORES-1:0][SLOTS-1:0]         buf_retried_q,
    input logic [NUM_CORES-1:0][SLOTS-1:0]         buf_first_q,
    input logic [NUM_CORES-1:0]                    core_start,
    input logic [NUM_CORES-1:0][CHAN_SEL_W-1:0]    core_start_buffer,
    input logic [NUM_CORES-1:0]                    core_end
);

  // Record every start with the job of its buffer
  always @(posedge clk) begin
    if (rst_n) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        if (core_end[core]) crn_tb_probe_pkg::core_running[core] = 1'b0;
        if (core_start[core]) begin
          automatic crn_tb_probe_pkg::start_record_t record;
          automatic int slot = int'(core_start_buffer[core]);
          record.core = core;
          record.buffer = slot;
          record.ring = int'(buf_job_q[core][slot].ring);
          record.index = int'(buf_job_q[core][slot].desc_index);
          record.retried = buf_retried_q[core][slot];
          record.first = buf_first_q[core][slot];
          record.stamp = longint'($time);
          crn_tb_probe_pkg::starts.push_back(record);
          crn_tb_probe_pkg::core_running[core] = 1'b1;
          crn_tb_probe_pkg::core_ring[core] = record.ring;
          crn_tb_probe_pkg::core_index[core] = record.index;
          crn_tb_probe_pkg::core_buffer[core] = slot;
          crn_tb_probe_pkg::core_retried[core] = record.retried;
        end
      end
    end
  end

endmodule
// verilator lint_restore
