// CRC-32 unit testbench

module tb_crn_crc32;
  import crn_pkg::*;

  localparam int DATA_W = AXI_DATA_W;
  localparam int BYTES = DATA_W / 8;
  localparam int BYTES_W = $clog2(BYTES + 1);
  localparam int TIMEOUT = 200000;

  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  logic               src_crc_valid;
  logic               src_crc_first;
  logic               src_crc_last;
  logic [BYTES_W-1:0] src_crc_bytes;
  logic [ DATA_W-1:0] src_crc_data;
  logic               crc_src_done;
  logic [       31:0] crc_src_value;

  logic [       31:0] expected      [$];
  int                 checked = 0;
  int                 errors = 0;
  int                 vectors = 0;

  always #1 clk = ~clk;

  crn_crc32 u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .src_crc_valid(src_crc_valid),
      .src_crc_first(src_crc_first),
      .src_crc_last (src_crc_last),
      .src_crc_bytes(src_crc_bytes),
      .src_crc_data (src_crc_data),
      .crc_src_done (crc_src_done),
      .crc_src_value(crc_src_value)
  );

  // Compare results in order
  always @(posedge clk) begin
    if (rst_n && crc_src_done) begin
      if (expected.size() == 0) begin
        $display("ERROR unexpected CRC result %08x", crc_src_value);
        errors++;
      end else begin
        logic [31:0] want;
        want = expected.pop_front();
        if (want !== crc_src_value) begin
          if (errors < 10)
            $display("ERROR vector %0d crc %08x expected %08x", checked, crc_src_value, want);
          errors++;
        end
        checked++;
      end
    end
  end

  initial begin
    string path;
    int file;
    int count;
    int length;
    logic [31:0] crc;
    logic [DATA_W-1:0] word;
    int words;
    int cycles;

    void'($urandom(32'hc4c3));
    src_crc_valid = 1'b0;
    src_crc_first = 1'b0;
    src_crc_last  = 1'b0;
    src_crc_bytes = '0;
    src_crc_data  = '0;
    if (!$value$plusargs("vectors=%s", path)) path = "crc_vectors.txt";
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("FAIL tb_crn_crc32: cannot open %s", path);
      $finish;
    end
    void'($fscanf(file, "%d\n", count));
    $display("Running %0d CRC-32 vectors from %s", count, path);

    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // Feed every vector, with random idle cycles between words
    for (int v = 0; v < count; v++) begin
      if ($fscanf(file, "%d %h\n", length, crc) != 2) begin
        $display("ERROR vector file ends early at %0d", v);
        errors++;
        break;
      end
      expected.push_back(crc);
      words = (length + BYTES - 1) / BYTES;
      for (int w = 0; w < words; w++) begin
        void'($fscanf(file, "%h\n", word));
        while ($urandom_range(
            3
        ) == 0) begin
          src_crc_valid <= 1'b0;
          src_crc_data  <= {DATA_W / 32{$urandom}};
          @(posedge clk);
        end
        src_crc_valid <= 1'b1;
        src_crc_first <= (w == 0);
        src_crc_last <= (w == words - 1);
        src_crc_bytes <= BYTES_W'((w == words - 1) ? length - w * BYTES : BYTES);
        // Garbage past the count must be ignored
        src_crc_data  <= (w == words - 1) ? word | ~((DATA_W'(1) << (8 * (length - w * BYTES))) - 1) & {DATA_W / 32{$urandom}} : word;
        if ((w == words - 1) && (length - w * BYTES == BYTES)) src_crc_data <= word;
        @(posedge clk);
      end
      vectors++;
      if (vectors % 100 == 0) $display("  fed %0d vectors", vectors);
    end
    src_crc_valid <= 1'b0;

    cycles = 0;
    while (checked < vectors && cycles < TIMEOUT) begin
      @(posedge clk);
      cycles++;
    end
    if (checked < vectors) begin
      $display("ERROR timeout with %0d of %0d results", checked, vectors);
      errors++;
    end

    $display("checked %0d CRC values, %0d mismatches", checked, errors);
    if (errors == 0 && checked == count) begin
      $display("1 passed, 0 failed");
      $display("PASS tb_crn_crc32");
    end else begin
      $display("0 passed, 1 failed");
      $display("FAIL tb_crn_crc32");
    end
    $finish;
  end

endmodule
