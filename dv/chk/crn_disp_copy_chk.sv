// Copy engine checker

module crn_disp_copy_chk
  import crn_pkg::*;
#(
    parameter  int NUM_CORES    = 4,
    parameter  bit SPARE_BUFFER = 1'b1,
    localparam int SLOTS        = CHAN_BUFS + 1
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [NUM_CORES-1:0][    SLOTS-1:0] buf_copy_wait,
    input logic [NUM_CORES-1:0][    SLOTS-1:0] buf_free,
    input logic [NUM_CORES-1:0]                core_in_service,
    input logic                                busy_q,
    input logic [   CORE_W-1:0]                pick_core,
    input logic                                copy_start,
    input logic                                copy_no_core
);

  logic                 waiting;
  logic [NUM_CORES-1:0] dst_open;
  logic [NUM_CORES-1:0] dst_in_service;

  // Find the cores that can take the picked job
  always_comb begin
    waiting = buf_copy_wait != '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      dst_in_service[c] = core_in_service[c] && pick_core != CORE_W'(c);
      dst_open[c] = dst_in_service[c] &&
          (buf_free[c][0] || buf_free[c][1] || (SPARE_BUFFER && buf_free[c][CHAN_SPARE]));
    end
  end

  // A waiting job leaves in the cycle the engine is free and a target exists
  copy_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting && !busy_q && dst_open != '0 |-> copy_start)
  else $error("copy waits with the engine free and core %0h open", dst_open);

  // With no other core in service it completes NO_CORE at once
  copy_no_core_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting && !busy_q |-> copy_no_core == (dst_in_service == '0))
  else $error("NO_CORE given while another core is in service, or withheld");

  copy_events_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(copy_start && copy_no_core))
  else $error("copy started and given up in one cycle");

endmodule

bind crn_disp_copy crn_disp_copy_chk #(
    .NUM_CORES   (NUM_CORES),
    .SPARE_BUFFER(SPARE_BUFFER)
) u_disp_copy_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .buf_copy_wait  (buf_copy_wait),
    .buf_free       (buf_free),
    .core_in_service(core_in_service),
    .busy_q         (busy_q),
    .pick_core      (pick_core),
    .copy_start     (copy_start),
    .copy_no_core   (copy_no_core)
);
