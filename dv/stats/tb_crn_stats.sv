// Statistics counter testbench

// Clock and counters start from declared values, and the reference samples the
// reset that the counters use asynchronously
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
module tb_crn_stats;
  import crn_pkg::*;

  localparam int NUM_CORES = 3;
  localparam int COUNT_W = 48;
  localparam int RING_COUNTERS = 8;
  localparam int CORE_COUNTERS = 2;
  localparam int UNITS = NUM_RINGS + NUM_CORES_MAX;
  localparam longint MAX_CYCLES = 400000;

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  logic                     rob_stats_valid = 1'b0;
  logic     [   RING_W-1:0] rob_stats_ring = '0;
  cpl_rec_t                 rob_stats_rec = '0;
  logic     [NUM_RINGS-1:0] ingr_stats_drop = '0;
  logic     [NUM_CORES-1:0] core_stats_done = '0;
  logic     [NUM_CORES-1:0] disp_stats_fault = '0;
  logic                     regs_stats_snap = 1'b0;
  logic     [          7:0] regs_stats_sel = '0;
  logic     [  COUNT_W-1:0] stats_regs_value;

  // Reference counts, live and as of the last snapshot
  logic     [  COUNT_W-1:0] live                   [UNITS][16];
  logic     [  COUNT_W-1:0] snapshot               [UNITS][16];
  longint                   cycle = 0;
  int                       errors = 0;
  int                       passed = 0;
  int                       failed = 0;
  int                       seed = 1;

  always #1 clk = ~clk;

  crn_stats #(
      .NUM_CORES(NUM_CORES)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rob_stats_valid (rob_stats_valid),
      .rob_stats_ring  (rob_stats_ring),
      .rob_stats_rec   (rob_stats_rec),
      .ingr_stats_drop (ingr_stats_drop),
      .core_stats_done (core_stats_done),
      .disp_stats_fault(disp_stats_fault),
      .regs_stats_snap (regs_stats_snap),
      .regs_stats_sel  (regs_stats_sel),
      .stats_regs_value(stats_regs_value)
  );

  // Update the reference at every clock edge from the inputs the edge samples
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      int ring;
      ring = int'(rob_stats_ring);
      if (rob_stats_valid) begin
        live[ring][0] += 1;
        if (rob_stats_rec.status == ST_OK) live[ring][1] += 1;
        if (rob_stats_rec.status == ST_DECODE_FAIL) live[ring][2] += 1;
        if (rob_stats_rec.status == ST_CRC_ERROR) live[ring][3] += 1;
        live[ring][5] += COUNT_W'(rob_stats_rec.iterations);
        live[ring][6] += COUNT_W'(rob_stats_rec.corrected);
        live[ring][7] += COUNT_W'(rob_stats_rec.erasures);
      end
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (ingr_stats_drop[r]) live[r][4] += 1;
      end
      for (int c = 0; c < NUM_CORES; c++) begin
        if (core_stats_done[c]) live[NUM_RINGS+c][0] += 1;
        if (disp_stats_fault[c]) live[NUM_RINGS+c][1] += 1;
      end
      if (regs_stats_snap) snapshot = live;
    end
  end

  // Stop a run that hangs
  always @(posedge clk) begin
    if (cycle > MAX_CYCLES) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // Random events for one cycle
  task automatic drive_random(input int density);
    rob_stats_valid = ($urandom % 100) < density;
    rob_stats_ring = RING_W'($urandom);
    rob_stats_rec = '0;
    rob_stats_rec.status = status_e'($urandom % 4);
    rob_stats_rec.iterations = ITER_W'($urandom);
    rob_stats_rec.corrected = ($urandom % 4 == 0) ? $urandom : $urandom % 200;
    rob_stats_rec.erasures = ($urandom % 4 == 0) ? $urandom : $urandom % 5000;
    rob_stats_rec.tag = $urandom;
    rob_stats_rec.unsat = UNSAT_W'($urandom);
    for (int r = 0; r < NUM_RINGS; r++) ingr_stats_drop[r] = ($urandom % 100) < density;
    for (int c = 0; c < NUM_CORES; c++) begin
      core_stats_done[c]  = ($urandom % 100) < density;
      disp_stats_fault[c] = ($urandom % 100) < density;
    end
  endtask

  task automatic drive_idle();
    rob_stats_valid  = 1'b0;
    ingr_stats_drop  = '0;
    core_stats_done  = '0;
    disp_stats_fault = '0;
  endtask

  // One cycle of traffic, with or without events
  task automatic step(input int density);
    @(negedge clk);
    if (density > 0) drive_random(density);
    else drive_idle();
  endtask

  // Pulse STATS_SNAP in one cycle while traffic runs
  task automatic snap(input int density);
    step(density);
    regs_stats_snap = 1'b1;
    step(density);
    regs_stats_snap = 1'b0;
  endtask

  // Read one counter through the selection and compare with the snapshot
  task automatic check_one(input int unit, input int counter, input int density);
    logic [COUNT_W-1:0] expected;
    step(density);
    regs_stats_sel = {4'(unit), 4'(counter)};
    repeat (2) step(density);
    expected = '0;
    if (unit < NUM_RINGS && counter < RING_COUNTERS) expected = snapshot[unit][counter];
    if (unit >= NUM_RINGS && unit < NUM_RINGS + NUM_CORES && counter < CORE_COUNTERS) begin
      expected = snapshot[unit][counter];
    end
    if (stats_regs_value !== expected) begin
      errors++;
      if (errors < 10) begin
        $display("  error: unit %0d counter %0d read 0x%012h, expected 0x%012h", unit, counter,
                 stats_regs_value, expected);
      end
    end
  endtask

  // Read every selection, valid or not
  task automatic check_all(input int density);
    for (int unit = 0; unit < 16; unit++) begin
      for (int counter = 0; counter < 16; counter++) check_one(unit, counter, density);
    end
  endtask

  task automatic finish_test(input string name);
    if (errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors);
    end
    errors = 0;
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    for (int u = 0; u < UNITS; u++) begin
      for (int k = 0; k < 16; k++) begin
        live[u][k] = '0;
        snapshot[u][k] = '0;
      end
    end
    drive_idle();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Reset values
    $display("stats: reset values");
    check_all(0);
    finish_test("reset_zero");

    // Events and reads in quiet cycles
    $display("stats: sparse events");
    repeat (2000) step(10);
    snap(0);
    repeat (3) step(0);
    check_all(0);
    finish_test("sparse_events");

    // Snapshot and reads under traffic on every source
    $display("stats: snapshots under dense traffic");
    for (int round = 0; round < 20; round++) begin
      repeat (500 + $urandom % 500) step(60);
      snap(60);
      for (int k = 0; k < 40; k++) check_one($urandom % 16, $urandom % 16, 60);
    end
    finish_test("dense_snapshot");

    // Every source at once in every cycle
    $display("stats: all sources every cycle");
    repeat (3000) step(100);
    snap(100);
    check_all(100);
    finish_test("all_sources");

    // A snapshot holds until the next one
    $display("stats: snapshot holds");
    repeat (1000) step(50);
    check_all(50);
    finish_test("snapshot_holds");

    // Drive one sum counter past 48 bits
    $display("stats: 48-bit wrap");
    drive_idle();
    for (int k = 0; k < 65600; k++) begin
      @(negedge clk);
      drive_idle();
      rob_stats_valid = 1'b1;
      rob_stats_ring = RING_W'(5);
      rob_stats_rec = '0;
      rob_stats_rec.status = ST_OK;
      rob_stats_rec.corrected = 32'hFFFF_FFFF;
      rob_stats_rec.erasures = 32'hFFFF_FF00 | 32'(k % 256);
      rob_stats_rec.iterations = 8'hFF;
      if (k == 65536 || k == 65599) regs_stats_snap = 1'b1;
      else regs_stats_snap = 1'b0;
    end
    @(negedge clk);
    drive_idle();
    regs_stats_snap = 1'b0;
    repeat (3) step(0);
    check_all(0);
    finish_test("wrap_48");

    // A counter of single events registers its event and carries into its
    // high half in the same cycle. Start the low halves of a fault counter and
    // a completion counter just below the wrap and take a snapshot at each
    // cycle around the wrap, with events every cycle.
    $display("stats: single-event counter carry");
    for (int at = 0; at < 8; at++) begin
      drive_idle();
      repeat (3) step(0);
      // The counter checkers would see the low halves move without an event
      $assertoff;
      force u_dut.g_core[1].g_present.u_fault.low_q = 24'hFF_FFFC;
      force u_dut.g_ring[2].u_completed.low_q = 24'hFF_FFFB;
      @(posedge clk);
      @(negedge clk);
      release u_dut.g_core[1].g_present.u_fault.low_q;
      release u_dut.g_ring[2].u_completed.low_q;
      $asserton;
      live[NUM_RINGS+1][1] = {live[NUM_RINGS+1][1][47:24], 24'hFF_FFFC};
      live[2][0] = {live[2][0][47:24], 24'hFF_FFFB};
      for (int k = 0; k < 12; k++) begin
        @(negedge clk);
        drive_idle();
        disp_stats_fault[1] = 1'b1;
        core_stats_done[1] = k[0];
        rob_stats_valid = 1'b1;
        rob_stats_ring = RING_W'(2);
        rob_stats_rec = '0;
        rob_stats_rec.status = ST_OK;
        rob_stats_rec.iterations = ITER_W'(k);
        regs_stats_snap = (k == at + 1);
      end
      @(negedge clk);
      drive_idle();
      regs_stats_snap = 1'b0;
      check_one(NUM_RINGS + 1, 1, 0);
      check_one(NUM_RINGS + 1, 0, 0);
      check_one(2, 0, 0);
      check_one(2, 1, 0);
      check_one(2, 5, 0);
    end
    check_all(0);
    finish_test("single_event_carry");

    // Reset clears every counter and snapshot
    $display("stats: reset under traffic");
    repeat (100) step(50);
    @(negedge clk);
    rst_n = 1'b0;
    drive_idle();
    for (int u = 0; u < UNITS; u++) begin
      for (int k = 0; k < 16; k++) begin
        live[u][k] = '0;
        snapshot[u][k] = '0;
      end
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    check_all(0);
    repeat (200) step(30);
    snap(30);
    check_all(30);
    finish_test("reset_traffic");

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
