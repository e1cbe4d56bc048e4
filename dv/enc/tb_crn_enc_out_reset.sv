// Egress outputs after reset from X

module tb_crn_enc_out_reset
  import crn_pkg::*;
  import crn_enc_pkg::*;
#(
    parameter int LANES = 32
);
  localparam int RESET_CYCLES = 3;
  localparam int CHECK_CYCLES = 16;
  localparam int CYCLE_LIMIT = 100;

  // Every register starts unknown, only the reset is applied
  logic                      clk;
  logic                      rst_n;
  int                        cycle;
  int                        errors;

  // Design ports
  logic                      in_out_job_valid;
  logic                      out_in_job_ready;
  enc_job_t                  in_out_job;
  logic                      core_out_valid;
  logic                      out_core_ready;
  logic     [     LANES-1:0] core_out_col;
  logic     [       Z_W-1:0] core_out_keep;
  logic                      core_out_last;
  logic                      core_out_error;
  logic                      core_out_ecc;
  logic     [ NUM_RINGS-1:0] ring_aborting;
  logic                      tx_tvalid;
  logic                      tx_tready;
  logic     [  STREAM_W-1:0] tx_tdata;
  logic                      tx_tuser;
  logic     [    RING_W-1:0] tx_tdest;
  logic                      tx_tlast;
  logic                      out_rob_valid;
  logic                      rob_out_ready;
  logic     [ROB_ADDR_W-1:0] out_rob_index;
  cpl_rec_t                  out_rob_rec;

  crn_enc_out #(
      .LANES(LANES)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_out_job_valid(in_out_job_valid),
      .out_in_job_ready(out_in_job_ready),
      .in_out_job      (in_out_job),
      .core_out_valid  (core_out_valid),
      .out_core_ready  (out_core_ready),
      .core_out_col    (core_out_col),
      .core_out_keep   (core_out_keep),
      .core_out_last   (core_out_last),
      .core_out_error  (core_out_error),
      .core_out_ecc    (core_out_ecc),
      .ring_aborting   (ring_aborting),
      .tx_tvalid       (tx_tvalid),
      .tx_tready       (tx_tready),
      .tx_tdata        (tx_tdata),
      .tx_tuser        (tx_tuser),
      .tx_tdest        (tx_tdest),
      .tx_tlast        (tx_tlast),
      .out_rob_valid   (out_rob_valid),
      .rob_out_ready   (rob_out_ready),
      .out_rob_index   (out_rob_index),
      .out_rob_rec     (out_rob_rec)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Cycle watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= CYCLE_LIMIT) begin
      $display("FAIL tb_crn_enc_out_reset (watchdog at %0d cycles)", cycle);
      $finish;
    end
  end

  // Check the handshakes and every field of the transmit port. The completion
  // record fields are held by an unreset queue and are read only with their valid.
  task automatic check_known(input string phase);
    if ($isunknown(out_in_job_ready)) report(phase, "out_in_job_ready");
    if ($isunknown(out_core_ready)) report(phase, "out_core_ready");
    if ($isunknown(out_rob_valid)) report(phase, "out_rob_valid");
    if ($isunknown(tx_tvalid)) report(phase, "tx_tvalid");
    if ($isunknown(tx_tlast)) report(phase, "tx_tlast");
    if ($isunknown(tx_tuser)) report(phase, "tx_tuser");
    if ($isunknown(tx_tdest)) report(phase, "tx_tdest");
    if ($isunknown(tx_tdata)) report(phase, "tx_tdata");
  endtask

  task automatic report(input string phase, input string name);
    errors = errors + 1;
    if (errors <= 10) $display("[%0d] ERROR %s unknown %s", cycle, name, phase);
  endtask

  initial begin
    cycle = 0;
    errors = 0;

    // Hold every input idle and known
    in_out_job_valid = 1'b0;
    in_out_job = '0;
    core_out_valid = 1'b0;
    core_out_col = '0;
    core_out_keep = '0;
    core_out_last = 1'b0;
    core_out_error = 1'b0;
    core_out_ecc = 1'b0;
    ring_aborting = '0;
    tx_tready = 1'b1;
    rob_out_ready = 1'b1;

    // Apply the reset between clock edges
    $display("enc_out_reset: reset for %0d cycles at %0d lanes", RESET_CYCLES, LANES);
    #2 rst_n = 1'b0;
    #1 check_known("in reset");
    repeat (RESET_CYCLES) @(posedge clk);
    #1 rst_n = 1'b1;

    $display("enc_out_reset: checking %0d cycles after reset", CHECK_CYCLES);
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      check_known("after reset");
    end

    if (tx_tvalid !== 1'b0 || out_rob_valid !== 1'b0 || out_in_job_ready !== 1'b1) begin
      errors = errors + 1;
      $display("[%0d] ERROR idle outputs: tx_tvalid %b out_rob_valid %b out_in_job_ready %b",
               cycle, tx_tvalid, out_rob_valid, out_in_job_ready);
    end

    if (errors == 0) $display("PASS tb_crn_enc_out_reset");
    else $display("FAIL tb_crn_enc_out_reset (%0d errors)", errors);
    $finish;
  end

endmodule
