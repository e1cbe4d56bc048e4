// RAM wrapper and reset synchronizer testbench

module crn_ram_tb;

  localparam int CHECKS = 9;

  logic clk;
  logic [CHECKS-1:0] done;
  int errors[CHECKS];

  initial begin
    clk = 0;
    forever #1 clk = ~clk;
  end

  // Flop arrays
  ram_1p_check #(
      .DEPTH(64),
      .WIDTH(64),
      .NAME ("1p flops 64x64")
  ) u_1p_flops (
      .clk(clk),
      .done(done[0]),
      .errors(errors[0])
  );
  ram_1r1w_check #(
      .DEPTH(32),
      .WIDTH(100),
      .NAME ("1r1w flops 32x100")
  ) u_1r1w_flops (
      .clk(clk),
      .done(done[1]),
      .errors(errors[1])
  );

  // Macro arrays, one row and several rows, padded widths
  ram_1p_check #(
      .DEPTH(184),
      .WIDTH(2080),
      .OPS  (2000),
      .NAME ("1p macro 184x2080")
  ) u_1p_message (
      .clk(clk),
      .done(done[2]),
      .errors(errors[2])
  );
  ram_1p_check #(
      .DEPTH(600),
      .WIDTH(260),
      .OPS  (3000),
      .NAME ("1p macro 600x260")
  ) u_1p_rows (
      .clk(clk),
      .done(done[3]),
      .errors(errors[3])
  );
  ram_1p_check #(
      .DEPTH(128),
      .WIDTH(520),
      .NAME ("1p macro 128x520")
  ) u_1p_channel (
      .clk(clk),
      .done(done[4]),
      .errors(errors[4])
  );
  ram_1p_check #(
      .DEPTH(4096),
      .WIDTH(30),
      .OPS  (12000),
      .NAME ("1p macro 4096x30")
  ) u_1p_deep (
      .clk(clk),
      .done(done[5]),
      .errors(errors[5])
  );
  ram_1r1w_check #(
      .DEPTH(128),
      .WIDTH(1560),
      .NAME ("1r1w macro 128x1560")
  ) u_1r1w_acc (
      .clk(clk),
      .done(done[6]),
      .errors(errors[6])
  );
  ram_1r1w_check #(
      .DEPTH(300),
      .WIDTH(70),
      .NAME ("1r1w macro 300x70")
  ) u_1r1w_rows (
      .clk(clk),
      .done(done[7]),
      .errors(errors[7])
  );

  // Reset synchronizer
  logic rst_n;
  logic sync_rst_n;

  crn_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .sync_rst_n(sync_rst_n)
  );

  initial begin
    int bad;
    int edges;
    bad = 0;
    done[8] = 0;
    rst_n = 1;
    repeat (3) @(posedge clk);
    for (int trial = 0; trial < 20; trial++) begin
      // Assert in mid-cycle, output falls at once
      #0.3 rst_n = 0;
      #0.1;
      if (sync_rst_n !== 1'b0) bad++;
      repeat ($urandom_range(1, 4)) @(posedge clk);
      #0.4 rst_n = 1;
      edges = 0;
      while (sync_rst_n !== 1'b1 && edges < 5) begin
        @(posedge clk);
        #0.1;
        edges++;
      end
      if (edges != 2) begin
        bad++;
        $display("rst_sync: released after %0d edges", edges);
      end
      repeat ($urandom_range(0, 3)) @(posedge clk);
    end
    errors[8] = bad;
    $display("rst_sync: 20 trials, %0d errors", bad);
    done[8] = 1;
  end

  string names[CHECKS] = '{
      "ram_1p_flops",
      "ram_1r1w_flops",
      "ram_1p_message_shape",
      "ram_1p_rows",
      "ram_1p_channel_shape",
      "ram_1p_deep",
      "ram_1r1w_accumulator_shape",
      "ram_1r1w_rows",
      "rst_sync"
  };

  initial begin
    int passed;
    int failed;
    #1;
    $display("macros instantiated: %0d", crn_macro_pkg::macros.size());
    foreach (crn_macro_pkg::macros[i]) begin
      if (i < 40) $display("  %s %s", crn_macro_pkg::macros[i].kind, crn_macro_pkg::macros[i].path);
    end
    wait (&done);
    passed = 0;
    failed = 0;
    for (int i = 0; i < CHECKS; i++) begin
      if (errors[i] == 0) begin
        $display("PASS %s", names[i]);
        passed++;
      end else begin
        $display("FAIL %s (%0d errors)", names[i], errors[i]);
        failed++;
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL timeout");
    $display("0 passed, 1 failed");
    $finish;
  end

endmodule
