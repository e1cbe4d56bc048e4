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
  int acc_macros  [$];
  int msg_macros  [$];
  int layer_macros[$];
  int chan_macros [$];

  function automatic void find_memories();
    int ids[$];
    acc_macros.delete();
    msg_macros.delete();
    layer_macros.delete();
    chan_macros.delete();
    foreach (crn_macro_pkg::macros[i]) begin
      string path;
      string kind;
      path = crn_macro_pkg::macros[i].path;
      kind = crn_macro_pkg::macros[i].kind;
      if (!crn_macro_pkg::contains(path, "u_core")) continue;
      // Keep away from the last column tile, whose top bits may be padding
      if (last_tile(path)) continue;
      if (crn_macro_pkg::contains(path, "acc")) acc_macros.push_back(i);
      else if (crn_macro_pkg::contains(path, "msg") || crn_macro_pkg::contains(path, "message"))
        msg_macros.push_back(i);
      else if (crn_macro_pkg::contains(path, "layer") || crn_macro_pkg::contains(path, "lbuf"))
        layer_macros.push_back(i);
      else if (crn_macro_pkg::contains(path, "chan")) chan_macros.push_back(i);
    end
    $display("  memories found: accumulator %0d, message %0d, layer buffer %0d, channel %0d tiles",
             acc_macros.size(), msg_macros.size(), layer_macros.size(), chan_macros.size());
  endfunction

  // A tile is the last of its row when no tile with the next column index exists
  function automatic bit last_tile(input string path);
    int position;
    int column;
    string next_path;
    string digits;
    position = -1;
    for (int i = 0; i + 6 <= path.len(); i++) begin
      if (path.substr(i, i + 5) == "g_col[") position = i + 6;
    end
    if (position < 0) return 0;
    column = 0;
    for (int i = position; i < path.len() && path[i] != "]"; i++)
    column = column * 10 + int'(path[i]) - int'("0");
    digits = $sformatf("%0d", column);
    next_path = {
      path.substr(0, position - 1),
      $sformatf("%0d", column + 1),
      path.substr(position + digits.len(), path.len() - 1)
    };
    foreach (crn_macro_pkg::macros[i]) begin
      if (crn_macro_pkg::macros[i].path == next_path) return 0;
    end
    return 1;
  endfunction

  task automatic flip(input int id, input int address, input int bit_index);
    @(negedge clk);
    crn_macro_pkg::flip_id = id;
    crn_macro_pkg::flip_addr = address;
    crn_macro_pkg::flip_bit_index = bit_index;
    @(negedge clk);
    crn_macro_pkg::flip_id = -1;
    crn_macro_pkg::watch_id = id;
    crn_macro_pkg::watch_addr = address;
    crn_macro_pkg::watch_state = 1;
  endtask

  task automatic flip_random(input int pool[$], input int address_limit, output int id,
                             output int address);
    id = pool[$urandom_range(0, pool.size()-1)];
    address = int'($urandom_range(0, address_limit - 1));
    flip(id, address, int'($urandom_range(0, crn_macro_pkg::macros[id].width - 1)));
  endtask

  // Decode with one flip at a given cycle after the start. A word read while
  // corrupted must give a fault on that memory, during the decode or from the
  // unload sweep. Otherwise the decode must match the model.
  task automatic fault_run(input string name, input int pool[$], input int address_limit,
                           input mem_id_e mem, input bit during_decode, input longint delay,
                           output int outcome);
    bit timed_out;
    int first_done;
    int first_unld;
    int first_log;
    int id;
    int address;
    int errors_before;
    int state_at_done;
    int mismatches;
    longint limit;
    errors_before = errors;
    outcome = 0;
    if (pool.size() == 0) begin
      check(0, {name, ": no macro of this memory found"});
      return;
    end
    limit = 4000 + longint'(case_max_iter) * longint'(code_count) * 6;
    preloaded = '{0, 0, 0};
    load_frame(next_buffer, 0);
    first_done = done_count;
    first_unld = unld_fault_count;
    first_log = log_count;
    crn_macro_pkg::watch_state = 0;
    start_decode(next_buffer, case_max_iter, case_et[0]);
    if (during_decode) begin
      repeat (int'(delay)) @(negedge clk);
      flip_random(pool, address_limit, id, address);
    end
    wait_done(first_done, limit, timed_out);
    if (timed_out) begin
      check(0, {name, ": no end of decode"});
      return;
    end
    if (!during_decode) flip_random(pool, address_limit, id, address);
    state_at_done = crn_macro_pkg::watch_state;
    if (state_at_done == 2 && mem != MEM_CHAN) begin
      check(done_result.fault && done_result.fault_mem == mem &&
                int'(done_result.fault_addr) == address, $sformatf(
            "%s: corrupted word %0d of macro %0d was read, fault %0d in memory %0d at %0d",
            name,
            address,
            id,
            done_result.fault,
            done_result.fault_mem,
            done_result.fault_addr
            ));
      outcome = 2;
      if (done_result.fault) begin
        repeat (4) @(negedge clk);
        next_buffer = 1 - next_buffer;
        return;
      end
    end else begin
      check(!done_result.fault, $sformatf(
            "%s: fault in memory %0d without a corrupted read", name, done_result.fault_mem));
    end
    if (done_result.fault) return;
    unload_compare((case_iterations - 1) * code_nb, (mem != MEM_CHAN), 1, 4000, timed_out,
                   mismatches);
    check(!timed_out, {name, ": unload did not finish"});
    // Unloaded data may differ only when the corrupted word was read
    check(mismatches == 0 || crn_macro_pkg::watch_state == 2, $sformatf(
          "%s: %0d columns differ without a corrupted read", name, mismatches));
    if (mem == MEM_CHAN) begin
      if (crn_macro_pkg::watch_state == 2) begin
        check(
            log_count > first_log && log_last.kind == FK_CHAN_PARITY && log_last.source == MEM_CHAN,
            {name, ": no channel parity event logged"});
        outcome = 2;
      end
    end else if (state_at_done == 1 && crn_macro_pkg::watch_state == 2) begin
      check(unld_fault_count > first_unld && unld_fault_mem == mem &&
                int'(unld_fault_addr) == address, $sformatf(
            "%s: corrupted word %0d read in the unload, no fault in memory %0d at that address",
            name,
            address,
            mem
            ));
      outcome = 3;
    end else begin
      check(unld_fault_count == first_unld, {name, ": unload fault without a corrupted read"});
      if (outcome == 0) outcome = 1;
    end
    release_core();
    next_buffer = 1 - next_buffer;
    if (errors != errors_before)
      $display("  %s: flip in macro %s word %0d", name, crn_macro_pkg::macros[id].path, address);
  endtask

  // Repeat a fault run until the flip is seen by a read
  task automatic fault_test(input string name, input int pool[$], input int address_limit,
                            input mem_id_e mem, input bit during_decode, input int wanted);
    int errors_before;
    int outcome;
    int tries;
    int seen;
    errors_before = errors;
    seen = 0;
    tries = 0;
    while (seen < wanted && tries < 8 * wanted && errors == errors_before) begin
      longint delay;
      delay = longint'(2 * code_count) + longint'($urandom_range(0, 3 * code_count));
      fault_run(name, pool, address_limit, mem, during_decode, delay, outcome);
      if (outcome >= 2) seen++;
      tries++;
    end
    $display("  %s: %0d tries, %0d flips found by a read", name, tries, seen);
    check(seen >= wanted, {name, ": no flip was read"});
    report(name, errors_before);
  endtask

  // Kill in a chosen state, check that the core is idle in the next cycle,
  // then decode the case again
  task automatic kill_state_test(input string which);
    int errors_before;
    int first_done;
    bit timed_out;
    int mismatches;
    int taken;
    longint limit;
    errors_before = errors;
    limit = 4000 + longint'(case_max_iter) * longint'(code_count) * 6;
    preloaded = '{0, 0, 0};
    load_frame(next_buffer, 0);
    first_done = done_count;
    start_decode(next_buffer, case_max_iter, case_et[0]);
    if (which == "kill_start") begin
      check(u_core.state_q == 3'd1, "core not decoding at the kill");
    end else begin
      wait_done(first_done, limit, timed_out);
      check(!timed_out && !done_result.fault, "decode before the kill did not finish cleanly");
      if (which != "kill_done") begin
        unld_core_start = 1'b1;
        @(negedge clk);
        unld_core_start = 1'b0;
        unld_core_ready = 1'b1;
        taken = 0;
        while (taken < ((which == "kill_unload") ? code_nb / 2 : 4)) begin
          @(posedge clk);
          if (core_unld_valid) taken++;
          @(negedge clk);
        end
        unld_core_ready = 1'b0;
        if (which == "kill_unload") check(u_core.state_q == 3'd3, "core not unloading at the kill");
        else check(u_core.u_core_out.sweep_active_q, "message parity sweep not running at the kill");
      end else begin
        repeat (5) @(negedge clk);
        check(u_core.state_q == 3'd2, "core not waiting for the unload at the kill");
      end
    end
    disp_core_kill = 1'b1;
    @(negedge clk);
    disp_core_kill = 1'b0;
    check(core_disp_start_ready, {which, ": core not idle in the cycle after the kill"});
    next_buffer = (next_buffer + 1) % 2;
    decode_run(case_max_iter, case_et[0], case_iterations - 1, case_iterations, case_converged,
               case_unsat, 1);
    report({case_name, "_", which}, errors_before);
  endtask

  // Load, copy and decode the spare buffer, with copies of buffer 0 read
  // while the spare is decoded and unloaded
  task automatic spare_test();
    int errors_before;
    int first_done;
    bit timed_out;
    int mismatches;
    longint limit;
    errors_before = errors;
    limit = 4000 + longint'(case_max_iter) * longint'(code_count) * 6;
    load_frame(int'(CHAN_SPARE), 1);
    copy_check(int'(CHAN_SPARE));
    load_frame(0, 0);
    first_done = done_count;
    start_decode(int'(CHAN_SPARE), case_max_iter, case_et[0]);
    fork
      wait_done(first_done, limit, timed_out);
      begin
        repeat (20) @(negedge clk);
        copy_check(0);
      end
    join
    check(!timed_out, "no end of decode from the spare");
    check(!done_result.fault && int'(done_result.iterations) == case_iterations &&
              int'(done_result.converged) == case_converged &&
              int'(done_result.unsat) == case_unsat,
          "spare decode result differs from the model");
    unload_compare((case_iterations - 1) * code_nb, 1, 1, 4000, timed_out, mismatches);
    check(!timed_out && mismatches == 0, "spare decode output differs from the model");
    fork
      copy_check(0);
      begin
        unload_compare((case_iterations - 1) * code_nb, 1, 0, 4000, timed_out, mismatches);
        check(!timed_out && mismatches == 0, "second unload beside a copy differs");
      end
    join
    release_core();
    preloaded = '{0, 0, 0};
    report({case_name, "_spare"}, errors_before);
  endtask

  // A copy read of a word with a parity error returns its slice erased and
  // logs the event
  task automatic copy_parity_test();
    int errors_before;
    int ids[$];
    int id;
    int tile;
    int bit_index;
    int column;
    int first_log;
    string path;
    errors_before = errors;
    load_frame(int'(CHAN_SPARE), 0);
    crn_macro_pkg::find_macros("g_chan[2]", ids);
    ids = ids.find(x) with (!last_tile(crn_macro_pkg::macros[x].path));
    if (ids.size() == 0) begin
      check(0, "no spare channel macro found");
    end else begin
      id = ids[$urandom_range(0, ids.size() - 1)];
      path = crn_macro_pkg::macros[id].path;
      tile = 0;
      for (int i = 0; i + 6 <= path.len(); i++) begin
        if (path.substr(i, i + 5) == "g_col[") begin
          tile = 0;
          for (int k = i + 6; k < path.len() && path[k] != "]"; k++)
          tile = tile * 10 + int'(path[k]) - int'("0");
        end
      end
      column = int'($urandom_range(0, code_nb - 1));
      bit_index = int'($urandom_range(0, crn_macro_pkg::macros[id].width - 1));
      flip(id, column, bit_index);
      crn_macro_pkg::watch_state = 0;
      copy_bad_slice[column] = (tile * crn_macro_pkg::macros[id].width + bit_index) / PARITY_SLICE;
      first_log = copy_log_count;
      copy_log_events.delete();
      copy_check(int'(CHAN_SPARE));
      check(copy_log_count == first_log + 1 && copy_log_events.size() == 1 &&
                copy_log_events[0].kind == FK_CHAN_PARITY &&
                copy_log_events[0].source == MEM_CHAN &&
                copy_log_events[0].addr == {7'h00, CHAN_SPARE, COL_W'(column)},
            $sformatf("copy parity event not logged for column %0d", column));
      copy_bad_slice.delete();
    end
    report({case_name, "_copy_parity"}, errors_before);
  endtask

  // Copy reads that find bad words in consecutive columns give one event each,
  // in consecutive cycles
  task automatic copy_burst_test();
    int errors_before;
    int ids[$];
    int id;
    int tile;
    int bit_index;
    int first;
    int burst;
    string path;
    errors_before = errors;
    load_frame(int'(CHAN_SPARE), 0);
    crn_macro_pkg::find_macros("g_chan[2]", ids);
    ids = ids.find(x) with (!last_tile(crn_macro_pkg::macros[x].path));
    if (ids.size() == 0) begin
      check(0, "no spare channel macro found");
    end else begin
      id = ids[$urandom_range(0, ids.size() - 1)];
      path = crn_macro_pkg::macros[id].path;
      tile = 0;
      for (int i = 0; i + 6 <= path.len(); i++) begin
        if (path.substr(i, i + 5) == "g_col[") begin
          tile = 0;
          for (int k = i + 6; k < path.len() && path[k] != "]"; k++)
          tile = tile * 10 + int'(path[k]) - int'("0");
        end
      end
      burst = (code_nb < 6) ? code_nb : 6;
      first = int'($urandom_range(0, code_nb - burst));
      for (int column = first; column < first + burst; column++) begin
        bit_index = int'($urandom_range(0, crn_macro_pkg::macros[id].width - 1));
        flip(id, column, bit_index);
        copy_bad_slice[column] = (tile * crn_macro_pkg::macros[id].width + bit_index) /
            PARITY_SLICE;
      end
      crn_macro_pkg::watch_state = 0;
      copy_log_count = 0;
      copy_log_events.delete();
      copy_check(int'(CHAN_SPARE));
      $display("  copy burst: %0d bad columns from %0d, %0d copy events", burst, first,
               copy_log_count);
      check(copy_log_count == burst, $sformatf("%0d copy parity events for %0d bad columns",
                                               copy_log_count, burst));
      foreach (copy_log_events[i]) begin
        check(copy_log_events[i].kind == FK_CHAN_PARITY &&
                  copy_log_events[i].addr == {7'h00, CHAN_SPARE, COL_W'(first + i)},
              $sformatf("copy event %0d has address %04h", i, copy_log_events[i].addr));
      end
      copy_bad_slice.delete();
    end
    report({case_name, "_copy_burst"}, errors_before);
  endtask

  // The whole fault set, or one test of it by name
  function automatic bit selected(input string set, input string test);
    return set == "faults" || set == test;
  endfunction

  task automatic run_faults(input string set);
    int errors_before;
    bit timed_out;
    int first_done;
    find_memories();
    if (selected(set, "fault_acc"))
      fault_test({case_name, "_fault_acc"}, acc_macros, code_nb, MEM_ACC, 1, 3);
    if (selected(set, "fault_msg"))
      fault_test({case_name, "_fault_msg"}, msg_macros, msg_words_used, MEM_MSG, 1, 3);
    if (selected(set, "fault_layer"))
      fault_test({case_name, "_fault_layer"}, layer_macros, LAYER_BUF_DEPTH, MEM_LAYER, 1, 3);
    if (selected(set, "fault_chan"))
      fault_test({case_name, "_fault_chan"}, chan_macros, code_nb, MEM_CHAN, 1, 2);
    if (selected(set, "fault_msg_sweep"))
      fault_test({case_name, "_fault_msg_sweep"}, msg_macros, msg_words_used, MEM_MSG, 0, 2);
    if (selected(set, "fault_acc_sweep"))
      fault_test({case_name, "_fault_acc_sweep"}, acc_macros, code_nb, MEM_ACC, 0, 2);
    if (selected(set, "code_ecc")) code_ecc_test();
    if (selected(set, "kill")) kill_test();
    if (selected(set, "kill_start")) kill_state_test("kill_start");
    if (selected(set, "kill_done")) kill_state_test("kill_done");
    if (selected(set, "kill_unload")) kill_state_test("kill_unload");
    if (selected(set, "kill_sweep")) kill_state_test("kill_sweep");
    if (selected(set, "spare")) spare_test();
    if (selected(set, "copy_parity")) copy_parity_test();
    if (selected(set, "copy_burst")) copy_burst_test();
    if (selected(set, "after_faults")) begin
      errors_before = errors;
      decode_run(case_max_iter, case_et[0], case_iterations - 1, case_iterations, case_converged,
                 case_unsat, 1);
      report({case_name, "_after_faults"}, errors_before);
    end
    if (passed + failed == 0) begin
      $display("FAIL %s: no test named %s", case_name, set);
      failed++;
    end
  endtask

  // Uncorrectable code entry
  task automatic code_ecc_test();
    int errors_before;
    bit timed_out;
    int first_done;
    errors_before = errors;
    preloaded = '{0, 0, 0};
    u_store.bad_entry = int'($urandom_range(0, code_count - 1));
    load_frame(next_buffer, 0);
    first_done = done_count;
    start_decode(next_buffer, case_max_iter, case_et[0]);
    wait_done(first_done, 4000 + longint'(case_max_iter) * longint'(code_count) * 6, timed_out);
    check(!timed_out, "no end of decode after an uncorrectable entry");
    check(done_result.fault && done_result.code_ecc && done_result.fault_mem == MEM_CODE &&
              int'(done_result.fault_addr) == u_store.bad_entry,
          "uncorrectable entry not reported with its index");
    u_store.bad_entry = -1;
    next_buffer = 1 - next_buffer;
    repeat (4) @(negedge clk);
    report({case_name, "_code_ecc"}, errors_before);
  endtask

  // Kill in mid-decode, then decode again
  task automatic kill_test();
    int errors_before;
    errors_before = errors;
    preloaded = '{0, 0, 0};
    load_frame(next_buffer, 0);
    start_decode(next_buffer, case_max_iter, case_et[0]);
    repeat ($urandom_range(10, 2 * code_count)) @(negedge clk);
    disp_core_kill = 1'b1;
    @(negedge clk);
    disp_core_kill = 1'b0;
    repeat (20) @(negedge clk);
    check(core_disp_start_ready, "core not idle after a kill");
    decode_run(case_max_iter, case_et[0], case_iterations - 1, case_iterations, case_converged,
               case_unsat, 1);
    report({case_name, "_kill"}, errors_before);
  endtask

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
