// De-rate-matching gearbox testbench

module tb_crn_derate;
  import crn_pkg::*;

  localparam int TIMEOUT_NS = 2_000_000;
  localparam logic [CORE_W-1:0] TEST_CORE = CORE_W'(1);
  localparam logic [CHAN_SEL_W-1:0] TEST_BUFFER = 2'd1;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Gearbox ports
  logic                        tb_derate_start;
  logic                        tb_derate_flush;
  code_params_t                tb_derate_code;
  logic                        derate_tb_setup_done;
  logic         [ BEATS_W-1:0] derate_tb_beats;
  logic                        derate_tb_idle;
  logic                        tb_derate_valid;
  logic                        derate_tb_ready;
  logic         [STREAM_W-1:0] tb_derate_hard;
  logic         [STREAM_W-1:0] tb_derate_erase;
  logic                        derate_tb_valid;
  logic                        tb_derate_ready;
  load_beat_t                  derate_tb_beat;

  crn_derate u_derate (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ingr_derate_start     (tb_derate_start),
      .ingr_derate_flush     (tb_derate_flush),
      .ingr_derate_code      (tb_derate_code),
      .ingr_derate_core      (TEST_CORE),
      .ingr_derate_buffer    (TEST_BUFFER),
      .derate_ingr_setup_done(derate_tb_setup_done),
      .derate_ingr_beats     (derate_tb_beats),
      .derate_ingr_idle      (derate_tb_idle),
      .ingr_derate_valid     (tb_derate_valid),
      .derate_ingr_ready     (derate_tb_ready),
      .ingr_derate_hard      (tb_derate_hard),
      .ingr_derate_erase     (tb_derate_erase),
      .derate_load_valid     (derate_tb_valid),
      .load_derate_ready     (tb_derate_ready),
      .derate_load_beat      (derate_tb_beat)
  );

  // Case being run
  int                   errors;
  int                   cases;
  int                   z;
  int                   n_b;
  logic [     MB_W-1:0] m_b;
  int                   shorten;
  int                   puncture;
  int                   beats;
  logic [ STREAM_W-1:0] beat_hard [$];
  logic [ STREAM_W-1:0] beat_erase[$];
  logic [LANES_MAX-1:0] word_hard [$];
  logic [LANES_MAX-1:0] word_erase[$];

  // Read one case, return 0 at the end marker
  function automatic int read_case(int fd);
    string tag;
    int column;
    logic [STREAM_W-1:0] hard;
    logic [STREAM_W-1:0] erase;
    logic [LANES_MAX-1:0] column_hard;
    logic [LANES_MAX-1:0] column_erase;
    if ($fscanf(fd, "%s", tag) != 1) begin
      $display("FAIL derate: vector file ends without its end marker");
      $finish;
    end
    if (tag == "E") return 0;
    if (tag != "C" || $fscanf(
            fd, "%d %d %d %d %d %d", z, n_b, m_b, shorten, puncture, beats
        ) != 6) begin
      $display("FAIL derate: unparsed case header after case %0d", cases);
      $finish;
    end
    beat_hard  = {};
    beat_erase = {};
    word_hard  = {};
    word_erase = {};
    for (int i = 0; i < beats; i++) begin
      if ($fscanf(fd, "%s %h %h", tag, hard, erase) != 3 || tag != "B") begin
        $display("FAIL derate: unparsed beat line in case %0d", cases);
        $finish;
      end
      beat_hard.push_back(hard);
      beat_erase.push_back(erase);
    end
    for (int col = 0; col < n_b; col++) begin
      if ($fscanf(
              fd, "%s %d %h %h", tag, column, column_hard, column_erase
          ) != 4 || tag != "W" || column != col) begin
        $display("FAIL derate: unparsed column line in case %0d", cases);
        $finish;
      end
      word_hard.push_back(column_hard);
      word_erase.push_back(column_erase);
    end
    return 1;
  endfunction

  // Feed the line beats with random gaps
  task automatic send_beats();
    for (int i = 0; i < beats; i++) begin
      tb_derate_valid = 1'b0;
      while ($urandom_range(3) == 0) drive_edge();
      tb_derate_valid = 1'b1;
      tb_derate_hard  = beat_hard[i];
      tb_derate_erase = beat_erase[i];
      wait_handshake_ready();
    end
    tb_derate_valid = 1'b0;
  endtask

  // Take the column words with random back-pressure and compare them
  task automatic take_columns();
    for (int col = 0; col < n_b; col++) begin
      do begin
        tb_derate_ready = 1'($urandom_range(1));
        @(negedge clk);
        if (!(derate_tb_valid && tb_derate_ready)) drive_edge();
      end while (!(derate_tb_valid && tb_derate_ready));
      if (derate_tb_beat.col != COL_W'(col) || derate_tb_beat.word.hard != word_hard[col] ||
          derate_tb_beat.word.erase != word_erase[col] || derate_tb_beat.last != (col == n_b - 1) ||
          derate_tb_beat.core != TEST_CORE || derate_tb_beat.buffer != TEST_BUFFER) begin
        errors++;
        $display("case %0d column %0d of %0d: got column %0d last %0d", cases, col, n_b,
                 derate_tb_beat.col, derate_tb_beat.last);
        $display("  hard  %h\n  exp   %h", derate_tb_beat.word.hard, word_hard[col]);
        $display("  erase %h\n  exp   %h", derate_tb_beat.word.erase, word_erase[col]);
      end
      drive_edge();
    end
    tb_derate_ready = 1'b0;
  endtask

  // Inputs change just after the rising edge and are sampled at the falling edge,
  // so the testbench never reads a ready that the edge has already updated
  task automatic drive_edge();
    @(posedge clk);
    #0.1;
  endtask

  task automatic wait_handshake_ready();
    @(negedge clk);
    while (!derate_tb_ready) @(negedge clk);
    drive_edge();
  endtask

  initial begin
    int fd;
    int seed;
    string path;
    if (!$value$plusargs("seed=%d", seed)) seed = 11;
    void'($urandom(seed));
    if (!$value$plusargs("vectors=%s", path)) path = "derate.txt";
    rst_n = 1'b0;
    tb_derate_start = 1'b0;
    tb_derate_flush = 1'b0;
    tb_derate_valid = 1'b0;
    tb_derate_ready = 1'b0;
    tb_derate_hard = '0;
    tb_derate_erase = '0;
    tb_derate_code = '0;
    errors = 0;
    cases = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL derate: cannot open %s", path);
      $finish;
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    drive_edge();

    while (read_case(
        fd
    ) != 0) begin
      // Start the frame with the case geometry
      tb_derate_code          = '0;
      tb_derate_code.z        = Z_W'(z);
      tb_derate_code.n_b      = NB_W'(n_b);
      tb_derate_code.m_b      = m_b;
      tb_derate_code.shorten  = POS_W'(shorten);
      tb_derate_code.puncture = POS_W'(puncture);
      tb_derate_start         = 1'b1;
      drive_edge();
      tb_derate_start = 1'b0;
      @(negedge clk);
      while (!derate_tb_setup_done) @(negedge clk);
      if (derate_tb_beats != BEATS_W'(beats)) begin
        errors++;
        $display("case %0d: %0d beats expected %0d", cases, derate_tb_beats, beats);
      end
      drive_edge();

      // Stream the beats and drain the columns together
      fork
        send_beats();
        take_columns();
      join

      repeat (4) @(posedge clk);
      if (!derate_tb_idle) begin
        errors++;
        $display("case %0d: gearbox not idle after the frame", cases);
      end
      $display("case %0d z=%0d n_b=%0d shorten=%0d puncture=%0d beats=%0d done", cases, z, n_b,
               shorten, puncture, beats);
      cases++;
      drive_edge();
    end
    $fclose(fd);

    $display("%0d cases, %0d errors", cases, errors);
    if (errors == 0 && cases > 0) $display("PASS derate");
    else $display("FAIL derate");
    $finish;
  end

  // Stop a hung gearbox
  initial begin
    #(TIMEOUT_NS);
    $display("FAIL derate: time-out after %0d cases", cases);
    $finish;
  end

endmodule
