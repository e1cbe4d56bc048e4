// Layer sequencer testbench

module layer_seq_tb
  import crn_pkg::*;
;

  localparam int LATENCY_MAX = 8;

  logic                           clk;
  logic                           rst_n;
  logic                           seq_start;
  logic        [POOL_ENTRY_W-1:0] seq_base;
  logic        [ ENTRY_CNT_W-1:0] seq_count;
  logic                           seq_stop;
  logic                           seq_code_req_valid;
  logic        [ POOL_WORD_W-1:0] seq_code_req_word;
  logic                           code_seq_req_ready;
  logic                           code_seq_rsp_valid;
  code_rsp_t                      code_seq_rsp;
  logic                           seq_pipe_valid;
  code_entry_t                    seq_pipe_entry;
  logic        [ ENTRY_CNT_W-1:0] seq_pipe_index;
  logic                           seq_pipe_first;
  logic                           seq_pipe_uncorrectable;
  logic                           pipe_seq_ready;

  crn_layer_seq u_seq (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .seq_start             (seq_start),
      .seq_base              (seq_base),
      .seq_count             (seq_count),
      .seq_stop              (seq_stop),
      .seq_code_req_valid    (seq_code_req_valid),
      .seq_code_req_word     (seq_code_req_word),
      .code_seq_req_ready    (code_seq_req_ready),
      .code_seq_rsp_valid    (code_seq_rsp_valid),
      .code_seq_rsp          (code_seq_rsp),
      .seq_pipe_valid        (seq_pipe_valid),
      .seq_pipe_entry        (seq_pipe_entry),
      .seq_pipe_index        (seq_pipe_index),
      .seq_pipe_first        (seq_pipe_first),
      .seq_pipe_uncorrectable(seq_pipe_uncorrectable),
      .pipe_seq_ready        (pipe_seq_ready)
  );


  // Pool contents, entry data and uncorrectable flag
  logic [ENTRY_DATA_W-1:0] pool_entry[POOL_ENTRIES];
  bit pool_bad[POOL_ENTRIES];

  // Code store model: answers in grant order after 1 to 8 cycles
  int store_ready_pct = 100;
  int store_latency_min = 1;
  int store_latency_max = LATENCY_MAX;
  longint cycle = 0;
  longint due_time[$];
  int due_word[$];
  longint last_due = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    code_seq_req_ready <= ($urandom_range(1, 100) <= store_ready_pct);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      due_time.delete();
      due_word.delete();
      code_seq_rsp_valid <= 1'b0;
    end else begin
      longint when;
      code_seq_rsp_valid <= 1'b0;
      if (due_time.size() != 0 && due_time[0] <= cycle + 1) begin
        int word;
        word = due_word.pop_front();
        void'(due_time.pop_front());
        code_seq_rsp_valid <= 1'b1;
        for (int slot = 0; slot < ENTRIES_PER_WORD; slot++) begin
          code_seq_rsp.entry[slot] <= code_entry_t'(pool_entry[word*ENTRIES_PER_WORD+slot]);
          code_seq_rsp.uncorrectable[slot] <= pool_bad[word*ENTRIES_PER_WORD+slot];
        end
      end
      if (seq_code_req_valid && code_seq_req_ready) begin
        when = cycle + longint'($urandom_range(store_latency_min, store_latency_max));
        if (when <= last_due) when = last_due + 1;
        last_due = when;
        due_time.push_back(when);
        due_word.push_back(int'(seq_code_req_word));
      end
    end
  end

  // Stream checker
  int pipe_ready_pct = 100;
  int job_base = 0;
  int job_count = 1;
  bit job_active = 0;
  int expect_index = 0;
  longint transfers = 0;
  int errors = 0;
  longint bubbles = 0;

  always @(negedge clk) begin
    pipe_seq_ready <= ($urandom_range(1, 100) <= pipe_ready_pct);
  end

  always @(posedge clk) begin
    if (rst_n && seq_pipe_valid && pipe_seq_ready && !seq_start && !seq_stop) begin
      int entry;
      entry = job_base + expect_index;
      if (!job_active || seq_pipe_index != ENTRY_CNT_W'(expect_index) ||
          seq_pipe_entry != code_entry_t'(pool_entry[entry]) ||
          seq_pipe_uncorrectable != pool_bad[entry] || seq_pipe_first != (expect_index == 0)) begin
        errors++;
        if (errors < 10)
          $display(
              "  mismatch at cycle %0d: index %0d expected %0d", cycle, seq_pipe_index, expect_index
          );
      end
      expect_index = (expect_index + 1 == job_count) ? 0 : expect_index + 1;
      transfers++;
    end else if (rst_n && job_active && !seq_pipe_valid && pipe_seq_ready) begin
      bubbles++;
    end
  end

  initial begin
    clk = 0;
    forever #5 clk = ~clk;
  end

  task automatic start_job(input int base, input int count);
    @(negedge clk);
    seq_start = 1;
    seq_base  = POOL_ENTRY_W'(base);
    seq_count = ENTRY_CNT_W'(count);
    @(posedge clk);
    job_base = base;
    job_count = count;
    job_active = 1;
    expect_index = 0;
    @(negedge clk);
    seq_start = 0;
  endtask

  task automatic stop_job();
    @(negedge clk);
    seq_stop = 1;
    @(posedge clk);
    job_active = 0;
    @(negedge clk);
    seq_stop = 0;
  endtask

  // Run until a number of entries were taken
  task automatic run_entries(input longint entries);
    longint target;
    target = transfers + entries;
    while (transfers < target) @(posedge clk);
  endtask

  int passed = 0;
  int failed = 0;

  task automatic report(input string name, input int errors_before, input bit extra_ok);
    if (errors == errors_before && extra_ok) begin
      $display("PASS %s", name);
      passed++;
    end else begin
      $display("FAIL %s (%0d mismatches)", name, errors - errors_before);
      failed++;
    end
  endtask

  initial begin
    int errors_before;
    longint bubbles_before;
    longint start_cycle;
    rst_n = 0;
    seq_start = 0;
    seq_stop = 0;
    seq_base = '0;
    seq_count = '0;
    for (int i = 0; i < POOL_ENTRIES; i++) begin
      pool_entry[i] = ENTRY_DATA_W'($urandom);
      pool_bad[i]   = ($urandom_range(0, 63) == 0);
    end
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1;

    // Full rate: no bubble after the first entry with an always-ready store
    $display("layer_seq: full rate, 480 entries, latency 8");
    errors_before = errors;
    store_latency_min = LATENCY_MAX;
    start_job(8 * 100, 480);
    wait (seq_pipe_valid);
    @(posedge clk);
    bubbles_before = bubbles;
    start_cycle = cycle;
    run_entries(480 * 3);
    $display("  %0d entries in %0d cycles, %0d bubbles", 480 * 3, cycle - start_cycle,
             bubbles - bubbles_before);
    report("layer_seq_full_rate", errors_before, bubbles == bubbles_before);
    stop_job();

    // Smallest legal layer count at full rate
    $display("layer_seq: full rate, 21 entries");
    errors_before = errors;
    start_job(8 * 7, 21);
    wait (seq_pipe_valid);
    @(posedge clk);
    bubbles_before = bubbles;
    run_entries(21 * 20);
    $display("  %0d bubbles", bubbles - bubbles_before);
    report("layer_seq_short_code", errors_before, bubbles == bubbles_before);
    stop_job();
    store_latency_min = 1;

    // Random back-pressure, store stalls, stops with responses in flight
    $display("layer_seq: random jobs");
    errors_before   = errors;
    pipe_ready_pct  = 70;
    store_ready_pct = 60;
    for (int job = 0; job < 300; job++) begin
      int count;
      int base;
      case ($urandom_range(
          0, 5
      ))
        0: count = 1;
        1: count = int'($urandom_range(1, 17));
        2: count = CODE_ENTRIES_MAX;
        default: count = int'($urandom_range(1, CODE_ENTRIES_MAX));
      endcase
      base = 8 * int'($urandom_range(0, (POOL_ENTRIES - count) / 8));
      start_job(base, count);
      if (job % 50 == 0) $display("  job %0d, count %0d, cycle %0d", job, count, cycle);
      if ($urandom_range(0, 3) == 0) repeat ($urandom_range(0, 12)) @(posedge clk);
      else run_entries(longint'($urandom_range(1, 3 * count)));
      // Restart without a stop now and then
      if ($urandom_range(0, 4) != 0) stop_job();
      if ($urandom_range(0, 1) == 0) repeat ($urandom_range(0, 10)) @(posedge clk);
    end
    stop_job();
    repeat (20) @(posedge clk);
    report("layer_seq_random_jobs", errors_before, 1);

    // Idle after the last stop
    errors_before = errors;
    report("layer_seq_idle_after_stop", errors_before,
           !seq_pipe_valid && !seq_code_req_valid && due_time.size() == 0);

    $display("layer_seq: %0d entries checked", transfers);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #50ms;
    $display("FAIL layer_seq timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
