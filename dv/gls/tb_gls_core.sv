// Gate-level test of the decoder core

`timescale 1ns / 1ps

module tb_gls_core;
  import crn_pkg::*;

  parameter int LANES = 32;
  localparam int ENTRY_WORDS = 8 + CODE_ENTRIES_MAX;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Ports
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
  logic                           core_perf_stall;
  logic         [            1:0] core_perf_cause;
  logic         [    LAYER_W-1:0] core_perf_distance;

  crn_dec_core u_dut (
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
      .core_perf_stall      (core_perf_stall),
      .core_perf_cause      (core_perf_cause),
      .core_perf_distance   (core_perf_distance)
  );

  // Case data from the reference model
  logic [31:0] code_words[ENTRY_WORDS];
  logic [2*LANES_MAX-1:0] frame_words[COL_MAX];
  logic [LANES_MAX-1:0] expect_words[255*COL_MAX];
  logic [31:0] result_words[6+2*255];
  logic [LANES_MAX-1:0] lane_mask;
  int code_nb;
  int code_count;

  // Code store, every request granted and answered two cycles later
  logic [1:0] rsp_due_q;
  logic [POOL_WORD_W-1:0] rsp_word_q[2];
  logic [$bits(code_rsp_t)-1:0] rsp_next;

  assign code_seq_req_ready = 1'b1;

  always_comb begin
    rsp_next = '0;
    for (int slot = 0; slot < ENTRIES_PER_WORD; slot++) begin
      int index;
      index = int'(rsp_word_q[1]) * ENTRIES_PER_WORD + slot;
      if (index < code_count)
        rsp_next[slot*ENTRY_DATA_W+:ENTRY_DATA_W] = code_words[8+index][ENTRY_DATA_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_due_q <= '0;
      code_seq_rsp_valid <= 1'b0;
      code_seq_rsp <= '0;
    end else begin
      rsp_due_q <= {rsp_due_q[0], seq_code_req_valid === 1'b1};
      rsp_word_q[0] <= seq_code_req_word;
      rsp_word_q[1] <= rsp_word_q[0];
      code_seq_rsp_valid <= rsp_due_q[1];
      code_seq_rsp <= code_rsp_t'(rsp_next);
    end
  end

  int passed = 0;
  int failed = 0;
  int errors = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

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

  // Every control output must be known once reset has been applied
  task automatic check_known();
    check(!$isunknown(core_copy_rd_valid), "core_copy_rd_valid unknown");
    check(!$isunknown(core_disp_start_ready), "core_disp_start_ready unknown");
    check(!$isunknown(core_disp_done_valid), "core_disp_done_valid unknown");
    check(!$isunknown(core_unld_valid), "core_unld_valid unknown");
    check(!$isunknown(core_disp_unld_done), "core_disp_unld_done unknown");
    check(!$isunknown(seq_code_req_valid), "seq_code_req_valid unknown");
    check(!$isunknown(core_log_valid), "core_log_valid unknown");
    check(!$isunknown(core_perf_stall), "core_perf_stall unknown");
  endtask

  // Job from the case's code, as the code table would give it
  function automatic core_job_t case_job(input int max_iter, input bit early_term);
    core_job_t job;
    code_entry_t entry;
    int layer;
    int parity_count;
    int parity_row;
    int parity_shift;
    int first_parity;
    first_parity = int'(code_words[1]) - int'(code_words[2]);
    layer = 0;
    parity_count = 0;
    parity_row = 0;
    parity_shift = 0;
    for (int i = 0; i < code_count; i++) begin
      entry = code_entry_t'(code_words[8+i][ENTRY_DATA_W-1:0]);
      if (int'(entry.col) == first_parity) begin
        if (layer == 0) parity_shift = int'(entry.shift);
        if (parity_count == 1) parity_row = layer;
        parity_count++;
      end
      if (entry.eol) layer++;
    end
    job = '0;
    job.buffer = '0;
    job.max_iter = ITER_W'(max_iter);
    job.early_term = early_term;
    job.code.z = Z_W'(code_words[0]);
    job.code.n_b = NB_W'(code_words[1]);
    job.code.m_b = MB_W'(code_words[2]);
    job.code.count = ENTRY_CNT_W'(code_count);
    job.code.shorten = POS_W'(code_words[4]);
    job.code.puncture = POS_W'(code_words[5]);
    job.code.crc_en = code_words[6][0];
    job.code.weights = code_words[7];
    job.code.parity_row = (parity_count == 3) ? LAYER_W'(parity_row) : '0;
    job.code.parity_shift = SHIFT_W'(parity_shift);
    return job;
  endfunction

  initial begin
    string case_dir;
    int start;
    int waited;
    int column;
    int mismatches;
    int iterations;
    core_result_t result;

    if (!$value$plusargs("case=%s", case_dir)) begin
      $display("FAIL core: no +case given");
      $display("0 passed, 1 failed");
      $finish;
    end
    $readmemh({case_dir, "/code.hex"}, code_words);
    $readmemh({case_dir, "/frame.hex"}, frame_words);
    $readmemh({case_dir, "/expect.hex"}, expect_words);
    $readmemh({case_dir, "/result.hex"}, result_words);
    code_nb = int'(code_words[1]);
    code_count = int'(code_words[3]);
    iterations = int'(result_words[2]);
    lane_mask = '0;
    for (int lane = 0; lane < int'(code_words[0]); lane++) lane_mask[lane] = 1'b1;

    // Reset from unknown state, with known inputs
    $display("gls core: reset, case %s", case_dir);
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
    start = errors;
    check_known();
    report("core_known_in_reset", start);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    start = errors;
    check_known();
    check(core_disp_start_ready === 1'b1, "core not ready after reset");
    check(core_disp_done_valid === 1'b0, "done after reset");
    report("core_known_after_reset", start);

    // Load the frame into buffer 0
    $display("gls core: load %0d columns", code_nb);
    for (int col = 0; col < code_nb; col++) begin
      load_core_valid = 1'b1;
      load_core_beat = '0;
      load_core_beat.buffer = '0;
      load_core_beat.col = COL_W'(col);
      load_core_beat.last = (col == code_nb - 1);
      load_core_beat.word = col_word_t'(frame_words[col]);
      @(negedge clk);
    end
    load_core_valid = 1'b0;
    repeat (2) @(negedge clk);

    // Decode with the case's iteration limit and stop rule
    $display("gls core: decode");
    start = errors;
    disp_core_job = case_job(int'(result_words[0]), result_words[1][0]);
    disp_core_start_valid = 1'b1;
    @(posedge clk);
    while (core_disp_start_ready !== 1'b1) @(posedge clk);
    @(negedge clk);
    disp_core_start_valid = 1'b0;
    waited = 0;
    while (core_disp_done_valid !== 1'b1 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    result = core_disp_result;
    check(core_disp_done_valid === 1'b1, "no end of decode");
    check(result.fault === 1'b0, "decode reported a fault");
    check(int'(result.iterations) == iterations, $sformatf(
          "iterations %0d, expected %0d", result.iterations, iterations));
    check(int'(result.converged) == int'(result_words[3]), "converged flag differs");
    check(int'(result.unsat) == int'(result_words[4]), $sformatf(
          "unsatisfied %0d, expected %0d", result.unsat, result_words[4]));
    @(negedge clk);
    check_known();
    report("core_decode", start);

    // Unload and compare the decisions of the last iteration
    $display("gls core: unload");
    start = errors;
    unld_core_start = 1'b1;
    @(negedge clk);
    unld_core_start = 1'b0;
    unld_core_ready = 1'b1;
    column = 0;
    mismatches = 0;
    waited = 0;
    while (column < code_nb && waited < 2000) begin
      @(posedge clk);
      if (core_unld_valid === 1'b1) begin
        if (int'(core_unld_col) != column ||
            (core_unld_dec & lane_mask) !== expect_words[(iterations-1)*code_nb+column] ||
            (core_unld_hard & lane_mask) !== frame_words[column][LANES_MAX-1:0] ||
            (core_unld_erase & lane_mask) !== frame_words[column][2*LANES_MAX-1:LANES_MAX])
          mismatches++;
        column++;
      end
      waited++;
    end
    check(column == code_nb, $sformatf("%0d of %0d columns unloaded", column, code_nb));
    check(mismatches == 0, $sformatf("%0d columns differ from the model", mismatches));
    unld_core_ready = 1'b0;
    waited = 0;
    while (core_disp_unld_done !== 1'b1 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    check(core_disp_unld_done === 1'b1, "no unload done");
    check(core_disp_unld_fault === 1'b0, "unload reported a parity fault");
    @(negedge clk);
    unld_core_release = 1'b1;
    @(negedge clk);
    unld_core_release = 1'b0;
    repeat (2) @(negedge clk);
    check(core_disp_start_ready === 1'b1, "core not idle after release");
    check_known();
    report("core_unload", start);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > 100000) begin
      $display("FAIL core: cycle watchdog");
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

endmodule
