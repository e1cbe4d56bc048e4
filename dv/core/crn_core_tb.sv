// Decoder core testbench

module crn_core_tb
  import crn_pkg::*;
;

  localparam int LANES = 256;
  localparam int ITER_RUNS_DEFAULT = 12;
  localparam int EXPECT_LINES = 255 * COL_MAX;
  // Use case 1 frame budget: K = 26,624 bits per frame on four cores at 10 Gb/s
  localparam longint UC1_FRAME_CYCLES = 6389;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 0;
    forever #1 clk = ~clk;
  end

  // Core ports
  logic                           load_core_valid;
  load_beat_t                     load_core_beat;
  logic                           copy_core_rd_valid;
  logic         [ CHAN_SEL_W-1:0] copy_core_rd_buffer;
  logic         [      COL_W-1:0] copy_core_rd_col;
  logic                           core_copy_rd_valid;
  col_word_t                      core_copy_rd_word;
  logic                           disp_core_start_valid;
  logic                           core_disp_start_ready;
  core_job_t                      disp_core_job;
  logic                           core_disp_done_valid;
  core_result_t                   core_disp_result;
  logic                           unld_core_start;
  logic                           core_unld_valid;
  logic                           unld_core_ready;
  logic         [      COL_W-1:0] core_unld_col;
  logic         [  LANES_MAX-1:0] core_unld_dec;
  logic         [  LANES_MAX-1:0] core_unld_hard;
  logic         [  LANES_MAX-1:0] core_unld_erase;
  logic                           core_disp_unld_done;
  logic                           core_disp_unld_fault;
  mem_id_e                        core_disp_unld_mem;
  logic         [           15:0] core_disp_unld_addr;
  logic                           unld_core_release;
  logic                           disp_core_kill;
  logic                           seq_code_req_valid;
  logic         [POOL_WORD_W-1:0] seq_code_req_word;
  logic                           code_seq_req_ready;
  logic                           code_seq_rsp_valid;
  code_rsp_t                      code_seq_rsp;
  logic                           core_log_valid;
  fault_event_t                   core_log_event;
  logic                           core_copy_log_valid;
  fault_event_t                   core_copy_log_event;
  logic                           core_perf_stall;
  logic         [            1:0] core_perf_cause;
  logic         [    LAYER_W-1:0] core_perf_distance;

  crn_dec_core #(
      .LANES  (LANES),
      .CORE_ID(0)
  ) u_core (
      .clk                  (clk),
      .rst_n                (rst_n),
      .load_core_valid      (load_core_valid),
      .load_core_beat       (load_core_beat),
      .copy_core_rd_valid   (copy_core_rd_valid),
      .copy_core_rd_buffer  (copy_core_rd_buffer),
      .copy_core_rd_col     (copy_core_rd_col),
      .core_copy_rd_valid   (core_copy_rd_valid),
      .core_copy_rd_word    (core_copy_rd_word),
      .disp_core_start_valid(disp_core_start_valid),
      .core_disp_start_ready(core_disp_start_ready),
      .disp_core_job        (disp_core_job),
      .core_disp_done_valid (core_disp_done_valid),
      .core_disp_result     (core_disp_result),
      .unld_core_start      (unld_core_start),
      .core_unld_valid      (core_unld_valid),
      .unld_core_ready      (unld_core_ready),
      .core_unld_col        (core_unld_col),
      .core_unld_dec        (core_unld_dec),
      .core_unld_hard       (core_unld_hard),
      .core_unld_erase      (core_unld_erase),
      .core_disp_unld_done  (core_disp_unld_done),
      .core_disp_unld_fault (core_disp_unld_fault),
      .core_disp_unld_mem   (core_disp_unld_mem),
      .core_disp_unld_addr  (core_disp_unld_addr),
      .unld_core_release    (unld_core_release),
      .disp_core_kill       (disp_core_kill),
      .seq_code_req_valid   (seq_code_req_valid),
      .seq_code_req_word    (seq_code_req_word),
      .code_seq_req_ready   (code_seq_req_ready),
      .code_seq_rsp_valid   (code_seq_rsp_valid),
      .code_seq_rsp         (code_seq_rsp),
      .core_log_valid       (core_log_valid),
      .core_log_event       (core_log_event),
      .core_copy_log_valid  (core_copy_log_valid),
      .core_copy_log_event  (core_copy_log_event),
      .core_perf_stall      (core_perf_stall),
      .core_perf_cause      (core_perf_cause),
      .core_perf_distance   (core_perf_distance)
  );

  core_code_store_model u_store (
      .clk               (clk),
      .rst_n             (rst_n),
      .seq_code_req_valid(seq_code_req_valid),
      .seq_code_req_word (seq_code_req_word),
      .code_seq_req_ready(code_seq_req_ready),
      .code_seq_rsp_valid(code_seq_rsp_valid),
      .code_seq_rsp      (code_seq_rsp)
  );

  // Case data
  string case_dir;
  string case_name;
  logic [31:0] code_words[8 + CODE_ENTRIES_MAX];
  logic [2*LANES_MAX-1:0] frame_words[COL_MAX];
  logic [LANES_MAX-1:0] expect_words[EXPECT_LINES];
  logic [31:0] result_words[6 + 2 * 255];
  int code_z;
  int code_nb;
  int code_mb;
  int code_count;
  int case_max_iter;
  int case_et;
  int case_iterations;
  int case_converged;
  int case_unsat;
  code_params_t case_params;
  logic [LANES_MAX-1:0] lane_mask;
  int msg_words_used;

  // Monitors
  longint cycle = 0;
  longint stall_count[4];
  longint stall_distance[LAYER_MAX];
  int log_count;
  fault_event_t log_last;
  int copy_log_count;
  fault_event_t copy_log_events[$];
  int unld_fault_count;
  mem_id_e unld_fault_mem;
  logic [15:0] unld_fault_addr;
  int done_count;
  core_result_t done_result;
  int unld_done_count;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && core_perf_stall) begin
      stall_count[core_perf_cause]++;
      if (core_perf_cause == 2'd0) stall_distance[core_perf_distance]++;
    end
    if (rst_n && core_log_valid) begin
      log_count++;
      log_last = core_log_event;
    end
    if (rst_n && core_copy_log_valid) begin
      copy_log_count++;
      copy_log_events.push_back(core_copy_log_event);
    end
    if (rst_n && core_disp_unld_done && core_disp_unld_fault) begin
      unld_fault_count++;
      unld_fault_mem = core_disp_unld_mem;
      unld_fault_addr = core_disp_unld_addr;
    end
    if (rst_n && core_disp_unld_done) unld_done_count++;
    if (rst_n && core_disp_done_valid) begin
      done_count++;
      done_result = core_disp_result;
    end
  end

  int errors = 0;
  int passed = 0;
  int failed = 0;

  // Cycle watchdog over the whole run
  longint max_cycles;

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 20_000_000;
  end

  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      $display("FAIL %s: cycle watchdog at %0d cycles", case_name, cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      if (errors < 20) $display("  error at cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic report(input string name, input int errors_before);
    if (errors == errors_before) begin
      $display("PASS %s", name);
      passed++;
    end else begin
      $display("FAIL %s (%0d errors)", name, errors - errors_before);
      failed++;
    end
  endtask

  // Read the case files
  function automatic bit file_exists(input string path);
    int handle;
    handle = $fopen(path, "r");
    if (handle == 0) return 0;
    $fclose(handle);
    return 1;
  endfunction

  function automatic bit load_case();
    int column_kb;
    int layer;
    int parity_layers[$];
    int parity_shift;
    foreach (code_words[i]) code_words[i] = '0;
    foreach (result_words[i]) result_words[i] = '0;
    foreach (expect_words[i]) expect_words[i] = '0;
    foreach (frame_words[i]) frame_words[i] = '0;
    if (!file_exists(
            {case_dir, "/code.hex"}
        ) || !file_exists(
            {case_dir, "/frame.hex"}
        ) || !file_exists(
            {case_dir, "/expect.hex"}
        ) || !file_exists(
            {case_dir, "/result.hex"}
        ))
      return 0;
    $readmemh({case_dir, "/code.hex"}, code_words);
    $readmemh({case_dir, "/frame.hex"}, frame_words);
    $readmemh({case_dir, "/expect.hex"}, expect_words);
    $readmemh({case_dir, "/result.hex"}, result_words);
    code_z = int'(code_words[0]);
    code_nb = int'(code_words[1]);
    code_mb = int'(code_words[2]);
    code_count = int'(code_words[3]);
    case_max_iter = int'(result_words[0]);
    case_et = int'(result_words[1]);
    case_iterations = int'(result_words[2]);
    case_converged = int'(result_words[3]);
    case_unsat = int'(result_words[4]);
    lane_mask = '0;
    for (int lane = 0; lane < code_z; lane++) lane_mask[lane] = 1'b1;

    // Parity row and shift from the code's first parity column
    column_kb = code_nb - code_mb;
    layer = 0;
    parity_shift = 0;
    msg_words_used = 0;
    begin
      int degree;
      degree = 0;
      for (int i = 0; i < code_count; i++) begin
        code_entry_t entry;
        entry = code_entry_t'(code_words[8+i][ENTRY_DATA_W-1:0]);
        degree++;
        if (int'(entry.col) == column_kb) begin
          parity_layers.push_back(layer);
          if (layer == 0) parity_shift = int'(entry.shift);
        end
        if (entry.eol) begin
          msg_words_used += (degree + EDGES_PER_MSG_WORD - 1) / EDGES_PER_MSG_WORD;
          degree = 0;
          layer++;
        end
      end
    end

    case_params = '0;
    case_params.z = Z_W'(code_z);
    case_params.n_b = NB_W'(code_nb);
    case_params.m_b = MB_W'(code_mb);
    case_params.base = '0;
    case_params.count = ENTRY_CNT_W'(code_count);
    case_params.shorten = POS_W'(code_words[4]);
    case_params.puncture = POS_W'(code_words[5]);
    case_params.crc_en = code_words[6][0];
    case_params.weights = code_words[7];
    case_params.parity_row = (parity_layers.size() == 3) ? LAYER_W'(parity_layers[1]) : '0;
    case_params.parity_shift = SHIFT_W'(parity_shift);

    u_store.clear();
    u_store.entry_count = code_count;
    for (int i = 0; i < code_count; i++) u_store.entries[i] = code_words[8+i][ENTRY_DATA_W-1:0];
    return 1;
  endfunction

  // Load the case's frame into a channel buffer
  task automatic load_frame(input int buffer, input bit gaps);
    for (int column = 0; column < code_nb; column++) begin
      if (gaps) begin
        while ($urandom_range(0, 3) == 0) @(negedge clk);
      end
      load_core_valid = 1'b1;
      load_core_beat.core = '0;
      load_core_beat.buffer = CHAN_SEL_W'(buffer);
      load_core_beat.col = COL_W'(column);
      load_core_beat.last = (column == code_nb - 1);
      load_core_beat.word = col_word_t'(frame_words[column]);
      @(negedge clk);
      load_core_valid = 1'b0;
    end
    repeat (2) @(negedge clk);
  endtask

  // Start a decode and wait for its end
  task automatic start_decode(input int buffer, input int max_iter, input bit early_term);
    core_job_t job;
    job = '0;
    job.rob_index = '0;
    job.buffer = CHAN_SEL_W'(buffer);
    job.max_iter = ITER_W'(max_iter);
    job.early_term = early_term;
    job.code = case_params;
    disp_core_job = job;
    disp_core_start_valid = 1'b1;
    @(posedge clk);
    while (!core_disp_start_ready) @(posedge clk);
    @(negedge clk);
    disp_core_start_valid = 1'b0;
  endtask

  task automatic wait_done(input int first_done, input longint limit, output bit timed_out);
    longint start;
    start = cycle;
    timed_out = 0;
    while (done_count == first_done) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        timed_out = 1;
        return;
      end
    end
    @(negedge clk);
  endtask

  // Take every column, compare with an expected line set
  task automatic unload_compare(input int expect_base, input bit compare, input bit sweep,
                                input longint limit, output bit timed_out, output int mismatches);
    int column;
    int first_unld_done;
    longint start;
    first_unld_done = unld_done_count;
    timed_out = 0;
    mismatches = 0;
    start = cycle;
    unld_core_start = 1'b1;
    @(negedge clk);
    unld_core_start = 1'b0;
    column = 0;
    while (column < code_nb) begin
      unld_core_ready = ($urandom_range(0, 3) != 0);
      @(posedge clk);
      if (core_unld_valid && unld_core_ready) begin
        check(int'(core_unld_col) == column, $sformatf(
              "unload column %0d, expected %0d", core_unld_col, column));
        if (compare) begin
          if ((core_unld_dec & lane_mask) != expect_words[expect_base+column] ||
              (core_unld_hard & lane_mask) != frame_words[column][LANES_MAX-1:0] ||
              (core_unld_erase & lane_mask) != frame_words[column][2*LANES_MAX-1:LANES_MAX]) begin
            mismatches++;
            if (mismatches < 4) $display("  column %0d differs from the model", column);
          end
        end
        column++;
      end
      @(negedge clk);
      if (cycle - start > limit) begin
        timed_out = 1;
        unld_core_ready = 1'b0;
        return;
      end
    end
    unld_core_ready = 1'b0;
    if (sweep) begin
      while (unld_done_count == first_unld_done) begin
        @(negedge clk);
        if (cycle - start > limit) begin
          timed_out = 1;
          return;
        end
      end
    end
  endtask


  task automatic release_core();
    unld_core_release = 1'b1;
    @(negedge clk);
    unld_core_release = 1'b0;
    repeat (2) @(negedge clk);
  endtask

  // Copy port, every column word two cycles after its request
  bit copy_pipe_valid[2];
  logic [COL_W-1:0] copy_pipe_col[2];
  int copy_errors = 0;
  int copy_words = 0;
  // 32-lane slice that a copy must return erased, by column
  int copy_bad_slice[int];

  function automatic col_word_t copy_expected(input int column, input col_word_t seen);
    col_word_t word;
    word = col_word_t'(frame_words[column]);
    if (copy_bad_slice.exists(column)) begin
      for (int lane = copy_bad_slice[column] * 32; lane < copy_bad_slice[column] * 32 + 32;
           lane++) begin
        word.erase[lane] = 1'b1;
        word.hard[lane]  = seen.hard[lane];
      end
    end
    return word;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (core_copy_rd_valid != copy_pipe_valid[1]) copy_errors++;
      else if (copy_pipe_valid[1]) begin
        copy_words++;
        if (core_copy_rd_word != copy_expected(int'(copy_pipe_col[1]), core_copy_rd_word))
          copy_errors++;
      end
    end
    copy_pipe_valid[1] = copy_pipe_valid[0];
    copy_pipe_col[1]   = copy_pipe_col[0];
    copy_pipe_valid[0] = rst_n && copy_core_rd_valid;
    copy_pipe_col[0]   = copy_core_rd_col;
  end

  task automatic copy_check(input int buffer);
    int errors_before;
    errors_before = copy_errors;
    for (int column = 0; column < code_nb; column++) begin
      copy_core_rd_valid = 1'b1;
      copy_core_rd_buffer = CHAN_SEL_W'(buffer);
      copy_core_rd_col = COL_W'(column);
      @(negedge clk);
    end
    copy_core_rd_valid = 1'b0;
    repeat (4) @(negedge clk);
    check(copy_errors == errors_before, "copy port words differ from the loaded frame");
  endtask

  // One decode of the case with a given iteration limit, checked against the
  // model's iteration last_iter. The other buffer is loaded during the decode,
  // and a full run also reads the buffer back through the copy port and takes
  // the columns a second time.
  int next_buffer = 0;
  bit preloaded[3] = '{0, 0, 0};
  longint last_frame_cycles;
  longint last_decode_cycles;

  task automatic decode_run(input int max_iter, input bit early_term, input int last_iter,
                            input int expect_iterations, input int expect_converged,
                            input int expect_unsat, input bit full);
    bit timed_out;
    int first_done;
    int first_unld;
    int mismatches;
    longint start;
    longint limit;
    limit = 4000 + longint'(max_iter) * longint'(code_count) * 6;
    if (!preloaded[next_buffer]) load_frame(next_buffer, 1);
    preloaded[next_buffer] = 0;
    if (full) copy_check(next_buffer);
    first_done = done_count;
    first_unld = unld_fault_count;
    start = cycle;
    start_decode(next_buffer, max_iter, early_term);
    fork
      wait_done(first_done, limit, timed_out);
      begin
        load_frame(1 - next_buffer, 1);
        preloaded[1 - next_buffer] = 1;
      end
    join
    if (timed_out) begin
      check(0, $sformatf("no end of decode within %0d cycles", limit));
      return;
    end
    last_decode_cycles = cycle - start;
    check(!done_result.fault, $sformatf(
          "decode reported a fault in memory %0d at %0d",
          done_result.fault_mem,
          done_result.fault_addr
          ));
    check(int'(done_result.iterations) == expect_iterations, $sformatf(
          "iterations %0d, expected %0d", done_result.iterations, expect_iterations));
    check(int'(done_result.converged) == expect_converged, $sformatf(
          "converged %0d, expected %0d", done_result.converged, expect_converged));
    check(int'(done_result.unsat) == expect_unsat, $sformatf(
          "unsatisfied %0d, expected %0d", done_result.unsat, expect_unsat));
    if (done_result.fault) return;
    unload_compare(last_iter * code_nb, 1, 1, 4000, timed_out, mismatches);
    check(!timed_out, "unload did not finish");
    check(mismatches == 0, $sformatf("%0d unloaded columns differ from the model", mismatches));
    check(unld_fault_count == first_unld, "unload reported a parity fault");
    last_frame_cycles = cycle - start;
    if (full) begin
      unload_compare(last_iter * code_nb, 1, 0, 4000, timed_out, mismatches);
      check(!timed_out && mismatches == 0, "second unload of the columns differs");
    end
    release_core();
    next_buffer = 1 - next_buffer;
  endtask

  // Iteration runs to compare, spread over the executed iterations
  function automatic void pick_iterations(input int count, input int runs, output int picked[$]);
    picked.delete();
    if (count <= runs) begin
      for (int t = 0; t < count; t++) picked.push_back(t);
    end else begin
      for (int k = 0; k < runs; k++) picked.push_back((k * (count - 1)) / (runs - 1));
    end
  endfunction

  task automatic reset_core();
    rst_n = 1'b0;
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
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
  endtask

  // Bit-exact check of one case, per iteration and whole
  task automatic run_case(input int iteration_runs);
    int errors_before;
    int picked[$];
    errors_before = errors;
    pick_iterations(case_iterations, iteration_runs, picked);
    foreach (picked[k]) begin
      int t;
      int unsat_t;
      int changed_t;
      t = picked[k];
      unsat_t = int'(result_words[6+2*t]);
      changed_t = int'(result_words[7+2*t]);
      decode_run(t + 1, case_et[0], t, t + 1, int'(unsat_t == 0 && changed_t == 0), unsat_t, 0);
      $display("  iteration %0d of %0d: %0d errors so far", t, case_iterations,
               errors - errors_before);
    end
    report({case_name, "_iterations"}, errors_before);

    errors_before = errors;
    foreach (stall_count[i]) stall_count[i] = 0;
    foreach (stall_distance[i]) stall_distance[i] = 0;
    decode_run(case_max_iter, case_et[0], case_iterations - 1, case_iterations, case_converged,
               case_unsat, 1);
    $display("  full run: %0d iterations, %0d cycles from start to unload done", case_iterations,
             last_frame_cycles);
    $display("  decode: %0d cycles from start to done", last_decode_cycles);
    $display("  stalls: column %0d, message word %0d, layer buffer %0d, stop decision %0d",
             stall_count[0], stall_count[1], stall_count[2], stall_count[3]);
    for (int d = 0; d < LAYER_MAX; d++) begin
      if (stall_distance[d] != 0)
        $display("  column stalls at layer distance %0d: %0d", d, stall_distance[d]);
    end
    report({case_name, "_full"}, errors_before);

    // Row degrees of 7 and more never stall on the message port or the layer
    // buffer, and use case 1 meets its cycle budget per frame
    errors_before = errors;
    check(stall_count[1] == 0 && stall_count[2] == 0 && stall_count[3] == 0,
          "first phase stalled for a reason other than a column hazard");
    if (code_z == LANES && code_count == 480 && case_iterations == 10) begin
      check(last_frame_cycles <= UC1_FRAME_CYCLES, $sformatf(
            "%0d cycles per frame, budget %0d", last_frame_cycles, UC1_FRAME_CYCLES));
    end
    report({case_name, "_stalls"}, errors_before);
  endtask

  // Fault injection
  `include "crn_core_tb_faults.svh"

  initial begin
    int iteration_runs;
    string mode;
    if (!$value$plusargs("case=%s", case_dir)) case_dir = "";
    if (!$value$plusargs("name=%s", case_name)) case_name = "core";
    if (!$value$plusargs("iteration_runs=%d", iteration_runs)) iteration_runs = ITER_RUNS_DEFAULT;
    if (!$value$plusargs("mode=%s", mode)) mode = "normal";
    reset_core();
    if ($test$plusargs("list_macros")) begin
      foreach (crn_macro_pkg::macros[i])
      $display(
          "  macro %0d %s %s", i, crn_macro_pkg::macros[i].kind, crn_macro_pkg::macros[i].path
      );
    end
    if (!load_case()) begin
      $display("FAIL %s: case files missing in %s", case_name, case_dir);
      $display("0 passed, 1 failed");
      $finish;
    end
    $display("core_tb: case %s, Z %0d, n_b %0d, m_b %0d, %0d entries, %0d iterations", case_name,
             code_z, code_nb, code_mb, code_count, case_iterations);
    if (mode == "normal") run_case(iteration_runs);
    else if (mode == "quick") run_case(1);
    else run_faults(mode);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
