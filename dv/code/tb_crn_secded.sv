// SECDED encoder and decoder testbench

module tb_crn_secded;

  localparam int WORDS = 200;

  int passed = 0;
  int failed = 0;

  // Run one data width through every single and double flip
  task automatic report(input string name, input int errors);
    if (errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d mismatches)", name, errors);
    end
  endtask

  crn_secded_tb_width #(.DATA_W(26)) u_width_26 ();
  crn_secded_tb_width #(.DATA_W(64)) u_width_64 ();

  initial begin
    int errors;
    void'($urandom(32'h5ecded));
    $display("Running SECDED widths 26 and 64");

    u_width_26.run_zero(errors);
    report("secded26 zero codeword", errors);
    u_width_26.run_single(WORDS, errors);
    report("secded26 single flips corrected", errors);
    u_width_26.run_double(WORDS, errors);
    report("secded26 double flips detected", errors);

    u_width_64.run_zero(errors);
    report("secded64 zero codeword", errors);
    u_width_64.run_single(WORDS, errors);
    report("secded64 single flips corrected", errors);
    u_width_64.run_double(WORDS / 4, errors);
    report("secded64 double flips detected", errors);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) $display("PASS tb_crn_secded");
    else $display("FAIL tb_crn_secded");
    $finish;
  end

endmodule
