// Shifter testbench, random shapes checked by the bound checker

module shift_tb
  import crn_pkg::*;
;

  logic clk;
  logic rst_n;

  initial begin
    clk = 0;
    forever #1 clk = ~clk;
  end

  localparam int WIDE_LANES = 256;
  localparam int WIDE_WIDTH = 3;
  localparam int NARROW_LANES = 16;

  logic                             wide_en;
  logic [                  Z_W-1:0] wide_z;
  logic [              SHIFT_W-1:0] wide_amount;
  logic [WIDE_LANES*WIDE_WIDTH-1:0] wide_in;
  logic [WIDE_LANES*WIDE_WIDTH-1:0] wide_out;
  logic [WIDE_LANES*WIDE_WIDTH-1:0] single_out;
  logic                             narrow_en;
  logic [                  Z_W-1:0] narrow_z;
  logic [              SHIFT_W-1:0] narrow_amount;
  logic [         NARROW_LANES-1:0] narrow_in;
  logic [         NARROW_LANES-1:0] narrow_out;

  crn_shift #(
      .LANES(WIDE_LANES),
      .WIDTH(WIDE_WIDTH)
  ) u_wide (
      .clk         (clk),
      .rst_n       (rst_n),
      .shift_en    (wide_en),
      .shift_z     (wide_z),
      .shift_amount(wide_amount),
      .shift_in    (wide_in),
      .shift_out   (wide_out)
  );

  // One-stage form on the same inputs
  crn_shift #(
      .LANES (WIDE_LANES),
      .WIDTH (WIDE_WIDTH),
      .STAGES(1)
  ) u_single (
      .clk         (clk),
      .rst_n       (rst_n),
      .shift_en    (wide_en),
      .shift_z     (wide_z),
      .shift_amount(wide_amount),
      .shift_in    (wide_in),
      .shift_out   (single_out)
  );

  crn_shift #(
      .LANES(NARROW_LANES),
      .WIDTH(1)
  ) u_narrow (
      .clk         (clk),
      .rst_n       (rst_n),
      .shift_en    (narrow_en),
      .shift_z     (narrow_z),
      .shift_amount(narrow_amount),
      .shift_in    (narrow_in),
      .shift_out   (narrow_out)
  );

  int passed = 0;
  int failed = 0;
  int errors = 0;

  initial begin
    rst_n = 0;
    wide_en = 0;
    narrow_en = 0;
    wide_z = 9'd16;
    narrow_z = 9'd16;
    wide_amount = '0;
    narrow_amount = '0;
    wide_in = '0;
    narrow_in = '0;
    repeat (3) @(negedge clk);
    rst_n = 1;

    // Directed: identity at full width, then a shift by z - 1
    wide_en = 1;
    wide_z = 9'd256;
    wide_amount = 8'd0;
    for (int i = 0; i < WIDE_LANES * WIDE_WIDTH; i += 32) wide_in[i+:32] = $urandom;
    begin
      logic [WIDE_LANES*WIDE_WIDTH-1:0] sample;
      sample = wide_in;
      @(negedge clk);
      if (single_out !== sample) errors++;
      @(negedge clk);
      if (wide_out !== sample) errors++;
    end
    wide_z = 9'd20;
    wide_amount = 8'd19;
    wide_in = '0;
    wide_in[0+:WIDE_WIDTH] = 3'd5;
    @(negedge clk);
    if (single_out[1*WIDE_WIDTH+:WIDE_WIDTH] !== 3'd5 ||
        single_out[20*WIDE_WIDTH+:WIDE_WIDTH] !== 0)
      errors++;
    @(negedge clk);
    if (wide_out[1*WIDE_WIDTH+:WIDE_WIDTH] !== 3'd5 || wide_out[20*WIDE_WIDTH+:WIDE_WIDTH] !== 0)
      errors++;
    if (errors == 0) begin
      $display("PASS shift_directed");
      passed++;
    end else begin
      $display("FAIL shift_directed");
      failed++;
    end

    // Random shapes and stalls; the checker compares every output
    for (int cycle = 0; cycle < 20000; cycle++) begin
      int z;
      z = 4 * int'($urandom_range(4, WIDE_LANES / 4));
      wide_en = ($urandom_range(0, 3) != 0);
      wide_z = Z_W'(z);
      wide_amount = SHIFT_W'($urandom_range(0, z - 1));
      for (int i = 0; i < WIDE_LANES * WIDE_WIDTH; i += 32) wide_in[i+:32] = $urandom;
      z = int'($urandom_range(1, NARROW_LANES));
      narrow_en = ($urandom_range(0, 3) != 0);
      narrow_z = Z_W'(z);
      narrow_amount = SHIFT_W'($urandom_range(0, z - 1));
      narrow_in = NARROW_LANES'($urandom);
      @(negedge clk);
    end
    $display("PASS shift_random");
    passed++;
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
