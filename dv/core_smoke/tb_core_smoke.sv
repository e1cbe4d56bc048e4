// Decoder core smoke testbench

module tb_core_smoke;
  import crn_pkg::*;

  parameter int LANES = 256;
  localparam int MAX_ITER_LINES = 255 * COL_MAX;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Core ports
  logic load_core_valid;
  load_beat_t load_core_beat;
  logic copy_core_rd_valid;
  logic [CHAN_SEL_W-1:0] copy_core_rd_buffer;
  logic [COL_W-1:0] copy_core_rd_col;
  logic core_copy_rd_valid;
  col_word_t core_copy_rd_word;
  logic disp_core_start_valid;
  logic core_disp_start_ready;
  core_job_t disp_core_job;
  logic core_disp_done_valid;
  core_result_t core_disp_result;
  logic unld_core_start;
  logic core_unld_valid;
  logic unld_core_ready;
  logic [COL_W-1:0] core_unld_col;
  logic [LANES_MAX-1:0] core_unld_dec;
  logic [LANES_MAX-1:0] core_unld_hard;
  logic [LANES_MAX-1:0] core_unld_erase;
  logic core_disp_unld_done;
  logic core_disp_unld_fault;
  mem_id_e core_disp_unld_mem;
  logic [15:0] core_disp_unld_addr;
  logic unld_core_release;
  logic disp_core_kill;
  logic seq_code_req_valid;
  logic [POOL_WORD_W-1:0] seq_code_req_word;
  logic code_seq_req_ready;
  logic code_seq_rsp_valid;
  code_rsp_t code_seq_rsp;
  logic core_log_valid;
  fault_event_t core_log_event;
  logic core_perf_stall;
  logic [1:0] core_perf_cause;
  logic [LAYER_W-1:0] core_perf_distance;

  crn_dec_core #(
      .LANES  (LANES),
      .CORE_ID(0)
  ) dut (
      .*
  );

  // Code store model, fixed latency
  localparam int CODE_LATENCY = 3;
  logic [25:0] pool[POOL_ENTRIES];
  logic [CODE_LATENCY-1:0] rsp_valid_pipe;
  logic [POOL_WORD_W-1:0] rsp_word_pipe[CODE_LATENCY];

  assign code_seq_req_ready = 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_pipe <= '0;
    end else begin
      rsp_valid_pipe   <= {rsp_valid_pipe[CODE_LATENCY-2:0], seq_code_req_valid};
      rsp_word_pipe[0] <= seq_code_req_word;
      for (int stage = 1; stage < CODE_LATENCY; stage++)
      rsp_word_pipe[stage] <= rsp_word_pipe[stage-1];
    end
  end

  always_comb begin
    code_seq_rsp_valid = rsp_valid_pipe[CODE_LATENCY-1];
    code_seq_rsp = '0;
    for (int slot = 0; slot < ENTRIES_PER_WORD; slot++) begin
      code_seq_rsp.entry[slot] = code_entry_t'(pool[rsp_word_pipe[CODE_LATENCY-1]*8+slot]);
    end
  end

  // Performance counters
  int stall_cycles  [ 4];
  int stall_distance[33];
  always_ff @(posedge clk) begin
    if (core_perf_stall) begin
      stall_cycles[core_perf_cause]++;
      if (core_perf_cause == 2'd0) stall_distance[core_perf_distance]++;
    end
  end

  // Case data
  logic [31:0] code_words[8+CODE_ENTRIES_MAX];
  logic [511:0] frame_words[COL_MAX];
  logic [255:0] expect_words[MAX_ITER_LINES];
  logic [31:0] result_words[6+2*255];

  function automatic int read_hex32(input string path, output logic [31:0] words[], input int max);
    int fd;
    int count;
    logic [31:0] value;
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    count = 0;
    while (count < max && $fscanf(
        fd, "%h", value
    ) == 1) begin
      words[count] = value;
      count++;
    end
    $fclose(fd);
    return count;
  endfunction

  int failures = 0;
  int cases_run = 0;

  task automatic run_case(input string dir, input string name, input logic buffer);
    int fd;
    int count;
    int z, nb, mb, entries, iterations_expected;
    logic [ 31:0] value;
    logic [255:0] dec_value;
    logic [511:0] frame_value;
    int start_cycle, done_cycle, unload_cycle;
    int errors;
    int taken;
    string path;

    errors = 0;
    // Read the case
    path = {dir, "/", name, "/code.hex"};
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL: %s cannot open %s", name, path);
      failures++;
      return;
    end
    count = 0;
    while ($fscanf(
        fd, "%h", value
    ) == 1) begin
      code_words[count] = value;
      count++;
    end
    $fclose(fd);
    z = code_words[0];
    nb = code_words[1];
    mb = code_words[2];
    entries = code_words[3];
    if (z > LANES) begin
      $display("SKIP: %s needs Z=%0d above LANES=%0d", name, z, LANES);
      return;
    end
    for (int index = 0; index < entries; index++) pool[index] = code_words[8+index][25:0];

    path = {dir, "/", name, "/frame.hex"};
    fd   = $fopen(path, "r");
    for (int col = 0; col < nb; col++) begin
      void'($fscanf(fd, "%h", frame_value));
      frame_words[col] = frame_value;
    end
    $fclose(fd);

    path = {dir, "/", name, "/result.hex"};
    fd = $fopen(path, "r");
    count = 0;
    while ($fscanf(
        fd, "%h", value
    ) == 1) begin
      result_words[count] = value;
      count++;
    end
    $fclose(fd);
    iterations_expected = result_words[2];

    path = {dir, "/", name, "/expect.hex"};
    fd = $fopen(path, "r");
    count = 0;
    while ($fscanf(
        fd, "%h", dec_value
    ) == 1) begin
      expect_words[count] = dec_value;
      count++;
    end
    $fclose(fd);

    // Load the channel buffer
    for (int col = 0; col < nb; col++) begin
      @(negedge clk);
      load_core_valid = 1'b1;
      load_core_beat = '0;
      load_core_beat.buffer = CHAN_SEL_W'(buffer);
      load_core_beat.col = COL_W'(col);
      load_core_beat.word.hard = frame_words[col][255:0];
      load_core_beat.word.erase = frame_words[col][511:256];
    end
    @(negedge clk);
    load_core_valid = 1'b0;

    // Start the decode
    disp_core_job = '0;
    disp_core_job.buffer = CHAN_SEL_W'(buffer);
    disp_core_job.max_iter = ITER_W'(result_words[0]);
    disp_core_job.early_term = result_words[1][0];
    disp_core_job.code.z = Z_W'(z);
    disp_core_job.code.n_b = NB_W'(nb);
    disp_core_job.code.m_b = MB_W'(mb);
    disp_core_job.code.base = '0;
    disp_core_job.code.count = ENTRY_CNT_W'(entries);
    disp_core_job.code.weights = code_words[7];
    disp_core_start_valid = 1'b1;
    do @(posedge clk); while (!core_disp_start_ready);
    start_cycle = $time / 2;
    @(negedge clk);
    disp_core_start_valid = 1'b0;
    for (int cause = 0; cause < 4; cause++) stall_cycles[cause] = 0;
    for (int distance = 0; distance < 33; distance++) stall_distance[distance] = 0;

    fork
      begin
        do @(posedge clk); while (!core_disp_done_valid);
      end
      begin
        repeat (200000) @(posedge clk);
        $display("FAIL: %s decode timed out", name);
        errors++;
      end
    join_any
    disable fork;
    done_cycle = $time / 2;

    if (core_disp_result.fault) begin
      $display("FAIL: %s fault mem %0d addr %0d", name, core_disp_result.fault_mem,
               core_disp_result.fault_addr);
      errors++;
    end
    if (int'(core_disp_result.iterations) != iterations_expected ||
        core_disp_result.converged != result_words[3][0] ||
        int'(core_disp_result.unsat) != int'(result_words[4])) begin
      $display("FAIL: %s result iterations %0d/%0d converged %0d/%0d unsat %0d/%0d", name,
               core_disp_result.iterations, iterations_expected, core_disp_result.converged,
               result_words[3][0], core_disp_result.unsat, result_words[4]);
      errors++;
    end

    // Unload with backpressure
    @(negedge clk);
    unld_core_start = 1'b1;
    @(negedge clk);
    unld_core_start = 1'b0;
    taken = 0;
    fork
      begin
        while (taken < nb || !core_disp_unld_done) begin
          @(negedge clk);
          unld_core_ready = ($urandom % 4) != 0;
          @(posedge clk);
          if (core_unld_valid && unld_core_ready) begin
            dec_value = expect_words[(iterations_expected-1)*nb+taken];
            if (int'(core_unld_col) != taken) begin
              $display("FAIL: %s unload column %0d expected %0d", name, core_unld_col, taken);
              errors++;
            end
            for (int lane = 0; lane < z; lane++) begin
              if (core_unld_dec[lane] !== dec_value[lane]) begin
                if (errors < 8) begin
                  $display("FAIL: %s column %0d lane %0d decision %b expected %b", name, taken,
                           lane, core_unld_dec[lane], dec_value[lane]);
                end
                errors++;
              end
            end
            if (core_unld_hard !== frame_words[taken][255:0] ||
                core_unld_erase !== frame_words[taken][511:256]) begin
              $display("FAIL: %s column %0d channel bits differ", name, taken);
              errors++;
            end
            taken++;
          end
          if (core_disp_unld_done && core_disp_unld_fault) begin
            $display("FAIL: %s unload fault mem %0d addr %0d", name, core_disp_unld_mem,
                     core_disp_unld_addr);
            errors++;
          end
        end
      end
      begin
        repeat (20000) @(posedge clk);
        $display("FAIL: %s unload timed out", name);
        errors++;
      end
    join_any
    disable fork;
    unload_cycle = $time / 2;
    @(negedge clk);
    unld_core_ready   = 1'b0;
    unld_core_release = 1'b1;
    @(negedge clk);
    unld_core_release = 1'b0;

    cases_run++;
    if (errors == 0) begin
      $display(
          "PASS: %s iterations %0d decode %0d cycles unload %0d stalls col %0d msg %0d buf %0d dec %0d",
          name, iterations_expected, done_cycle - start_cycle, unload_cycle - done_cycle,
          stall_cycles[0], stall_cycles[1], stall_cycles[2], stall_cycles[3]);
      for (int distance = 0; distance < 33; distance++) begin
        if (stall_distance[distance] != 0)
          $display("  stalls at layer distance %0d: %0d", distance, stall_distance[distance]);
      end
    end else begin
      failures++;
    end
  endtask

  initial begin
    string dir;
    string list_path;
    string name;
    int fd;
    logic buffer;
    load_core_valid = 1'b0;
    load_core_beat = '0;
    copy_core_rd_valid = 1'b0;
    copy_core_rd_buffer = '0;
    copy_core_rd_col = '0;
    disp_core_start_valid = 1'b0;
    disp_core_job = '0;
    unld_core_start = 1'b0;
    unld_core_ready = 1'b0;
    unld_core_release = 1'b0;
    disp_core_kill = 1'b0;
    if (!$value$plusargs("vectors=%s", dir)) dir = "build/coreA/vectors";
    if (!$value$plusargs("cases=%s", list_path)) list_path = {dir, "/cases.txt"};
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    fd = $fopen(list_path, "r");
    if (fd == 0) begin
      $display("FAIL: cannot open %s", list_path);
      $finish;
    end
    buffer = 1'b0;
    while ($fscanf(
        fd, "%s", name
    ) == 1) begin
      $display("case %s", name);
      run_case(dir, name, buffer);
      buffer = !buffer;
    end
    $fclose(fd);
    if (failures == 0 && cases_run > 0) $display("PASS: core smoke, %0d cases", cases_run);
    else $display("FAIL: core smoke, %0d of %0d cases failed", failures, cases_run);
    $finish;
  end

endmodule
