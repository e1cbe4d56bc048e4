// Iteration control testbench, stop rule and results against the specification

module iter_ctrl_tb
  import crn_pkg::*;
;

  localparam int LANES = 32;
  localparam int LAYERS = 3;
  localparam int ENTRIES = 4;
  localparam int FRAMES = 400;
  localparam int CYCLE_LIMIT = 400000;

  logic               clk;
  logic               rst_n;
  logic               core_iter_start;
  logic               core_iter_early_term;
  logic [ ITER_W-1:0] core_iter_max_iter;
  logic               pipe_iter_unsat_valid;
  logic [  LANES-1:0] pipe_iter_unsat_lanes;
  logic [ ITER_W-1:0] pipe_iter_unsat_iter;
  logic               pipe_iter_unsat_first;
  logic               pipe_iter_change_valid;
  logic [  LANES-1:0] pipe_iter_change_lanes;
  logic [ ITER_W-1:0] pipe_iter_change_iter;
  logic               pipe_iter_change_first;
  logic               pipe_iter_change_last;
  logic [ ITER_W-1:0] iter_pipe_commit;
  logic               iter_pipe_stop;
  logic               iter_core_busy;
  logic [ ITER_W-1:0] iter_core_iterations;
  logic               iter_core_converged;
  logic [UNSAT_W-1:0] iter_core_unsat;

  initial begin
    clk = 0;
    forever #1 clk = ~clk;
  end

  crn_iter_ctrl #(
      .LANES(LANES)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .core_iter_start       (core_iter_start),
      .core_iter_early_term  (core_iter_early_term),
      .core_iter_max_iter    (core_iter_max_iter),
      .pipe_iter_unsat_valid (pipe_iter_unsat_valid),
      .pipe_iter_unsat_lanes (pipe_iter_unsat_lanes),
      .pipe_iter_unsat_iter  (pipe_iter_unsat_iter),
      .pipe_iter_unsat_first (pipe_iter_unsat_first),
      .pipe_iter_change_valid(pipe_iter_change_valid),
      .pipe_iter_change_lanes(pipe_iter_change_lanes),
      .pipe_iter_change_iter (pipe_iter_change_iter),
      .pipe_iter_change_first(pipe_iter_change_first),
      .pipe_iter_change_last (pipe_iter_change_last),
      .iter_pipe_commit      (iter_pipe_commit),
      .iter_pipe_stop        (iter_pipe_stop),
      .iter_core_busy        (iter_core_busy),
      .iter_core_iterations  (iter_core_iterations),
      .iter_core_converged   (iter_core_converged),
      .iter_core_unsat       (iter_core_unsat)
  );

  int passed = 0;
  int failed = 0;
  int errors = 0;
  int cycles = 0;

  // Cycle watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == CYCLE_LIMIT) begin
      $display("FAIL iter_ctrl: cycle watchdog after %0d cycles", CYCLE_LIMIT);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // Draw a lane mask that is often empty
  function automatic logic [LANES-1:0] sparse_lanes(input int empty_percent);
    logic [LANES-1:0] lanes;
    if ($urandom_range(0, 99) < empty_percent) return '0;
    lanes = '0;
    repeat ($urandom_range(1, 3)) lanes[$urandom_range(0, LANES - 1)] = 1'b1;
    return lanes;
  endfunction

  task automatic idle_cycles();
    repeat ($urandom_range(0, 2)) @(negedge clk);
  endtask

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (errors <= 10) $display("  error: %s", what);
    end
  endtask

  // Run one frame and check it against the specification's stop rule
  task automatic run_frame(input int frame);
    int max_iter;
    int iteration;
    int unsat_total;
    bit changed;
    bit clean;
    bit stop;

    max_iter = $urandom_range(1, 8);
    core_iter_early_term = $urandom_range(0, 3) != 0;
    core_iter_max_iter = ITER_W'(max_iter);
    core_iter_start = 1'b1;
    @(negedge clk);
    core_iter_start = 1'b0;

    iteration = 0;
    stop = 1'b0;
    while (!stop) begin
      bit quiet;
      unsat_total = 0;
      changed = 1'b0;

      // Report each layer's decision changes, with the layer's checks just
      // before its last entry, so that the last count is still in flight when
      // the stop decision is made
      quiet = $urandom_range(0, 1) == 1;
      for (int layer = 0; layer < LAYERS; layer++) begin
        logic [LANES-1:0] lanes;
        for (int entry = 0; entry < ENTRIES; entry++) begin
          if (entry == ENTRIES - 1) begin
            lanes = quiet ? '0 : sparse_lanes(60);
            unsat_total += $countones(lanes);
            pipe_iter_unsat_valid = 1'b1;
            pipe_iter_unsat_lanes = lanes;
            pipe_iter_unsat_iter  = ITER_W'(iteration);
            pipe_iter_unsat_first = layer == 0;
            @(negedge clk);
            pipe_iter_unsat_valid = 1'b0;
            if (layer != LAYERS - 1) idle_cycles();
          end
          lanes = sparse_lanes(80);
          changed |= lanes != '0;
          pipe_iter_change_valid = 1'b1;
          pipe_iter_change_lanes = lanes;
          pipe_iter_change_iter  = ITER_W'(iteration);
          pipe_iter_change_first = layer == 0 && entry == 0;
          pipe_iter_change_last  = layer == LAYERS - 1 && entry == ENTRIES - 1;
          @(negedge clk);
          pipe_iter_change_valid = 1'b0;
          pipe_iter_change_first = 1'b0;
          pipe_iter_change_last  = 1'b0;
          if (!(layer == LAYERS - 1 && entry == ENTRIES - 1)) idle_cycles();
        end
      end

      // Stop after the limit, or early on an iteration without unsatisfied checks or changes
      clean = unsat_total == 0 && !changed;
      stop  = iteration + 1 >= max_iter || (core_iter_early_term && clean);
      check(iter_pipe_stop == stop, $sformatf(
            "frame %0d iteration %0d: stop %0b, expected %0b (unsat %0d, changed %0b)",
            frame, iteration, iter_pipe_stop, stop, unsat_total, changed));
      if (!stop) begin
        check(iter_pipe_commit == ITER_W'(iteration + 1), $sformatf(
              "frame %0d iteration %0d: commit %0d", frame, iteration, iter_pipe_commit));
      end
      if (iter_pipe_stop != stop) stop = 1'b1;
      iteration++;
    end

    // Results are final once the control is no longer busy
    while (iter_core_busy) @(negedge clk);
    check(iter_core_iterations == ITER_W'(iteration), $sformatf(
          "frame %0d: %0d iterations, expected %0d", frame, iter_core_iterations, iteration));
    check(iter_core_converged == clean, $sformatf(
          "frame %0d: converged %0b, expected %0b", frame, iter_core_converged, clean));
    check(iter_core_unsat == UNSAT_W'(unsat_total), $sformatf(
          "frame %0d: unsatisfied count %0d, expected %0d", frame, iter_core_unsat, unsat_total));
    idle_cycles();
  endtask

  initial begin
    rst_n = 0;
    core_iter_start = 0;
    core_iter_early_term = 0;
    core_iter_max_iter = '0;
    pipe_iter_unsat_valid = 0;
    pipe_iter_unsat_lanes = '0;
    pipe_iter_unsat_iter = '0;
    pipe_iter_unsat_first = 0;
    pipe_iter_change_valid = 0;
    pipe_iter_change_lanes = '0;
    pipe_iter_change_iter = '0;
    pipe_iter_change_first = 0;
    pipe_iter_change_last = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;
    @(negedge clk);

    // Random frames, each from its own start
    for (int frame = 0; frame < FRAMES; frame++) run_frame(frame);
    if (errors == 0) begin
      $display("PASS iter_ctrl_frames");
      passed++;
    end else begin
      $display("FAIL iter_ctrl_frames (%0d errors)", errors);
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
