// Encoder core unit testbench

module tb_crn_enc_core;
  import crn_pkg::*;
  import crn_enc_pkg::*;

  localparam int LANES = LANES_MAX;
  localparam int WATCHDOG = 2_000_000;
  localparam int STALL_LIMIT = 5_000;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      in_core_valid;
  logic                      core_in_ready;
  enc_geom_t                 in_core_geom;
  logic                      in_core_error;
  logic                      in_core_ecc;
  logic      [    LANES-1:0] in_core_col;
  logic                      core_tbl_rd_en;
  logic      [    COL_W-1:0] core_tbl_rd_col;
  enc_slot_t [ENC_SLOTS-1:0] tbl_core_slots;
  logic                      core_out_valid;
  logic                      out_core_ready;
  logic      [    LANES-1:0] core_out_col;
  logic      [      Z_W-1:0] core_out_keep;
  logic                      core_out_last;
  logic                      core_out_error;
  logic                      core_out_ecc;

  // Expected output columns with their flags
  typedef struct {
    logic [LANES-1:0] col;
    logic             last;
    logic             error;
    logic             ecc;
  } expect_t;

  enc_slot_t [ENC_SLOTS-1:0] table_q             [COL_MAX];
  expect_t                   expected            [      $];
  int                        errors = 0;
  int                        checked = 0;
  int                        cycle = 0;
  int                        last_progress = 0;
  int                        ready_percent = 100;
  int                        seed = 1;

  always #1 clk = ~clk;

  crn_enc_core #(
      .LANES(LANES)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_core_valid  (in_core_valid),
      .core_in_ready  (core_in_ready),
      .in_core_geom   (in_core_geom),
      .in_core_error  (in_core_error),
      .in_core_ecc    (in_core_ecc),
      .in_core_col    (in_core_col),
      .core_tbl_rd_en (core_tbl_rd_en),
      .core_tbl_rd_col(core_tbl_rd_col),
      .tbl_core_slots (tbl_core_slots),
      .core_out_valid (core_out_valid),
      .out_core_ready (out_core_ready),
      .core_out_col   (core_out_col),
      .core_out_keep  (core_out_keep),
      .core_out_last  (core_out_last),
      .core_out_error (core_out_error),
      .core_out_ecc   (core_out_ecc)
  );

  // Column table with one cycle of read latency
  always_ff @(posedge clk) begin
    if (core_tbl_rd_en) tbl_core_slots <= table_q[core_tbl_rd_col];
    else tbl_core_slots <= 'x;
  end

  // Watchdogs
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG || cycle - last_progress > STALL_LIMIT) begin
      $display("ERROR cycle watchdog at cycle %0d, %0d columns checked", cycle, checked);
      $display("FAIL tb_crn_enc_core");
      $finish;
    end
  end

  // Random output backpressure
  always @(posedge clk) begin
    out_core_ready <= ($urandom_range(99) < ready_percent);
  end

  // Check every codeword column in order
  always @(posedge clk) begin
    if (rst_n && core_out_valid && out_core_ready) begin
      last_progress = cycle;
      if (expected.size() == 0) begin
        $display("ERROR unexpected output column");
        errors++;
      end else begin
        expect_t want;
        want = expected.pop_front();
        if (want.col !== core_out_col || want.last !== core_out_last ||
            want.error !== core_out_error || want.ecc !== core_out_ecc) begin
          if (errors < 10) begin
            $display("ERROR column %0d: got last %0b error %0b ecc %0b %h", checked, core_out_last,
                     core_out_error, core_out_ecc, core_out_col);
            $display("      expected last %0b error %0b ecc %0b %h", want.last, want.error,
                     want.ecc, want.col);
          end
          errors++;
        end
        checked++;
      end
    end
  end

  // Offer one column and wait until it is taken
  task automatic send_column(input logic [LANES-1:0] col, input logic error, input logic ecc,
                             input int gap);
    repeat (gap) begin
      in_core_valid <= 1'b0;
      @(posedge clk);
    end
    in_core_valid <= 1'b1;
    in_core_col   <= col;
    in_core_error <= error;
    in_core_ecc   <= ecc;
    // Ready is settled at the falling edge before the edge that takes the column
    do @(negedge clk); while (!core_in_ready);
    @(posedge clk);
  endtask

  task automatic end_columns();
    in_core_valid <= 1'b0;
    in_core_col   <= 'x;
    in_core_error <= 1'bx;
    in_core_ecc   <= 1'bx;
    @(posedge clk);
  endtask

  // Run one code: random gaps and backpressure, then an unthrottled frame
  task automatic run_code(input int fd);
    string name;
    int z, k_b, m_b, r, x, frames, timed;
    int                    count;
    int                    slot_row;
    int                    slot_shift;
    logic      [LANES-1:0] info       [][];
    logic      [LANES-1:0] word       [][];
    logic      [LANES-1:0] value;
    enc_geom_t             geom;

    void'($fscanf(fd, " code %s %d %d %d %d %d %d %d", name, z, k_b, m_b, r, x, frames, timed));
    for (int column = 0; column < k_b; column++) begin
      void'($fscanf(fd, " slots %d", count));
      for (int k = 0; k < ENC_SLOTS; k++) begin
        void'($fscanf(fd, " %d %d", slot_row, slot_shift));
        table_q[column][k].valid = k < count;
        table_q[column][k].row   = LAYER_W'(slot_row);
        table_q[column][k].shift = SHIFT_W'(slot_shift);
      end
    end
    info = new[frames];
    word = new[frames];
    for (int frame = 0; frame < frames; frame++) begin
      info[frame] = new[k_b];
      word[frame] = new[k_b + m_b];
      for (int column = 0; column < k_b; column++) begin
        void'($fscanf(fd, " %h", value));
        info[frame][column] = value;
      end
      for (int column = 0; column < k_b + m_b; column++) begin
        void'($fscanf(fd, " %h", value));
        word[frame][column] = value;
      end
    end
    $display("code %s: z %0d k_b %0d m_b %0d r %0d x %0d, %0d frames", name, z, k_b, m_b, r, x,
             frames);

    geom.z = Z_W'(z);
    geom.k_b = COL_W'(k_b);
    geom.m_b = MB_W'(m_b);
    geom.parity_row = LAYER_W'(r);
    geom.parity_shift = SHIFT_W'(x);
    geom.info_limit = LEN_W'(k_b * z);
    geom.parity_limit = LEN_W'((k_b + m_b) * z);
    geom.parity_sent = 1'b1;
    in_core_geom <= geom;

    // Frames with random gaps and backpressure. Frame 1 has a return buffer
    // error where k_b allows and a bus error after it, frame 2 a return buffer
    // error alone. Columns from the first error on carry the error, and
    // report it as a return buffer error until the bus error.
    ready_percent = 60;
    for (int frame = 0; frame < frames; frame++) begin
      int bus_column;
      int ecc_column;
      bus_column = (frame == 1) ? k_b / 2 : k_b + m_b;
      ecc_column = (frame == 1 && k_b / 4 < k_b / 2) ? k_b / 4 : (frame == 2) ? k_b / 2 : k_b + m_b;
      for (int column = 0; column < k_b + m_b; column++) begin
        expect_t want;
        want.col   = word[frame][column];
        want.last  = column == k_b + m_b - 1;
        want.error = column >= bus_column || column >= ecc_column;
        want.ecc   = column >= ecc_column && column < bus_column;
        expected.push_back(want);
      end
      for (int column = 0; column < k_b; column++) begin
        send_column(info[frame][column], column == bus_column || column == ecc_column,
                    column == ecc_column, $urandom_range(3) == 0 ? 1 : 0);
      end
      end_columns();
    end
    wait (expected.size() == 0);

    // Unthrottled frame measures columns per cycle
    ready_percent = 100;
    repeat (4) @(posedge clk);
    begin
      int start;
      int info_done;
      for (int column = 0; column < k_b + m_b; column++) begin
        expect_t want;
        want.col   = word[0][column];
        want.last  = column == k_b + m_b - 1;
        want.error = 1'b0;
        want.ecc   = 1'b0;
        expected.push_back(want);
      end
      start = cycle;
      for (int column = 0; column < k_b; column++) send_column(info[0][column], 1'b0, 1'b0, 0);
      info_done = cycle;
      end_columns();
      wait (expected.size() == 0);
      $display("code %s: %0d information columns in %0d cycles, frame of %0d columns in %0d cycles",
               name, k_b, info_done - start, k_b + m_b, cycle - start);
      if (info_done - start != k_b) begin
        $display("ERROR code %s: information columns not taken one per cycle", name);
        errors++;
      end
      if (timed != 0) begin
        $display("code %s: %0d bits per cycle while information columns stream", name,
                 z * k_b / (info_done - start));
      end
    end
  endtask

  initial begin
    string path;
    int    fd;
    int    codes;

    in_core_valid = 1'b0;
    in_core_error = 1'b0;
    in_core_ecc   = 1'b0;
    in_core_col   = '0;
    in_core_geom  = '0;
    if (!$value$plusargs("vectors=%s", path)) begin
      $display("FAIL tb_crn_enc_core: no +vectors");
      $finish;
    end
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL tb_crn_enc_core: cannot open %s", path);
      $finish;
    end
    void'($fscanf(fd, " %d", codes));

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    for (int code = 0; code < codes; code++) run_code(fd);
    $fclose(fd);
    repeat (10) @(posedge clk);

    if (expected.size() != 0) begin
      $display("ERROR %0d expected columns never came", expected.size());
      errors++;
    end
    $display("%0d columns checked, %0d errors", checked, errors);
    if (errors == 0 && checked > 0) $display("PASS tb_crn_enc_core");
    else $display("FAIL tb_crn_enc_core");
    $finish;
  end

endmodule
