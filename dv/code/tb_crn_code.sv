// Code memory testbench

module tb_crn_code;
  import crn_pkg::*;

  localparam int NUM_CORES = 2;
  localparam int LANES = LANES_MAX;
  localparam int LIVE_REGIONS = 2 * NUM_CODES + 1;
  localparam int RSP_LATENCY_MAX = 8;
  localparam int MACRO_DEPTH = 256;
  localparam int SCRATCH_CODE = 15;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // Sequencer ports
  logic          [   NUM_CORES-1:0]                   seq_code_req_valid;
  logic          [   NUM_CORES-1:0][ POOL_WORD_W-1:0] seq_code_req_word;
  logic          [   NUM_CORES-1:0]                   code_seq_req_ready;
  logic          [   NUM_CORES-1:0]                   code_seq_rsp_valid;
  code_rsp_t     [   NUM_CORES-1:0]                   code_seq_rsp;

  // Validator and encoder ports
  logic                                               chk_code_req_valid;
  logic          [ POOL_WORD_W-1:0]                   chk_code_req_word;
  logic                                               code_chk_req_ready;
  logic                                               code_chk_rsp_valid;
  code_rsp_t                                          code_chk_rsp;
  logic                                               enc_code_req_valid;
  logic          [ POOL_WORD_W-1:0]                   enc_code_req_word;
  logic                                               code_enc_req_ready;
  logic                                               code_enc_rsp_valid;
  code_rsp_t                                          code_enc_rsp;

  // Register side
  logic                                               regs_pool_req_valid;
  logic                                               regs_pool_req_write;
  logic          [POOL_ENTRY_W-1:0]                   regs_pool_req_addr;
  logic          [ENTRY_DATA_W-1:0]                   regs_pool_req_wdata;
  logic                                               pool_regs_rsp_valid;
  logic          [ENTRY_DATA_W-1:0]                   pool_regs_rsp_rdata;
  logic                                               pool_regs_rsp_refused;
  logic                                               pool_regs_rsp_corrected;
  logic                                               pool_regs_rsp_uncorrectable;
  logic          [            15:0]                   pool_regs_corrected_count;
  code_params_t                                       regs_code_stage;
  logic                                               regs_code_commit;
  logic                                               regs_code_invalidate;
  logic          [   CODE_ID_W-1:0]                   regs_code_sel;
  logic                                               code_regs_busy;
  check_result_e                                      code_regs_result;
  logic          [ ENTRY_CNT_W-1:0]                   code_regs_entry;
  logic                                               code_regs_done;
  logic          [   NUM_CODES-1:0]                   code_regs_valid;
  logic          [            31:0]                   code_regs_info;

  // Dispatcher side
  logic          [   CODE_ID_W-1:0]                   disp_code_lookup_id;
  logic                                               code_disp_valid;
  code_params_t                                       code_disp_params;
  logic                                               code_enc_valid;
  code_params_t                                       code_enc_params;
  logic                                               disp_code_job_start;
  logic          [   CODE_ID_W-1:0]                   disp_code_job_id;
  logic          [       GEN_W-1:0]                   disp_code_job_gen;
  logic                                               rob_code_job_done;
  logic          [   CODE_ID_W-1:0]                   rob_code_job_id;
  logic          [       GEN_W-1:0]                   rob_code_job_gen;

  // Table to store
  logic          [LIVE_REGIONS-1:0]                   table_store_live_valid;
  logic          [LIVE_REGIONS-1:0][POOL_ENTRY_W-1:0] table_store_live_base;
  logic          [LIVE_REGIONS-1:0][  POOL_ENTRY_W:0] table_store_live_end;

  // Fault log
  logic                                               code_log_valid;
  fault_event_t                                       code_log_event;
  logic                                               log_code_ready;
  logic          [             3:0]                   code_log_lost;

  crn_code_store #(
      .NUM_CORES(NUM_CORES)
  ) u_store (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .seq_code_req_valid         (seq_code_req_valid),
      .seq_code_req_word          (seq_code_req_word),
      .code_seq_req_ready         (code_seq_req_ready),
      .code_seq_rsp_valid         (code_seq_rsp_valid),
      .code_seq_rsp               (code_seq_rsp),
      .chk_code_req_valid         (chk_code_req_valid),
      .chk_code_req_word          (chk_code_req_word),
      .code_chk_req_ready         (code_chk_req_ready),
      .code_chk_rsp_valid         (code_chk_rsp_valid),
      .code_chk_rsp               (code_chk_rsp),
      .enc_code_req_valid         (enc_code_req_valid),
      .enc_code_req_word          (enc_code_req_word),
      .code_enc_req_ready         (code_enc_req_ready),
      .code_enc_rsp_valid         (code_enc_rsp_valid),
      .code_enc_rsp               (code_enc_rsp),
      .regs_pool_req_valid        (regs_pool_req_valid),
      .regs_pool_req_write        (regs_pool_req_write),
      .regs_pool_req_addr         (regs_pool_req_addr),
      .regs_pool_req_wdata        (regs_pool_req_wdata),
      .pool_regs_rsp_valid        (pool_regs_rsp_valid),
      .pool_regs_rsp_rdata        (pool_regs_rsp_rdata),
      .pool_regs_rsp_refused      (pool_regs_rsp_refused),
      .pool_regs_rsp_corrected    (pool_regs_rsp_corrected),
      .pool_regs_rsp_uncorrectable(pool_regs_rsp_uncorrectable),
      .pool_regs_corrected_count  (pool_regs_corrected_count),
      .table_store_live_valid     (table_store_live_valid),
      .table_store_live_base      (table_store_live_base),
      .table_store_live_end       (table_store_live_end),
      .code_log_valid             (code_log_valid),
      .code_log_event             (code_log_event),
      .log_code_ready             (log_code_ready),
      .code_log_lost              (code_log_lost)
  );

  crn_code_table #(
      .LANES(LANES)
  ) u_table (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_code_stage       (regs_code_stage),
      .regs_code_commit      (regs_code_commit),
      .regs_code_invalidate  (regs_code_invalidate),
      .regs_code_sel         (regs_code_sel),
      .code_regs_busy        (code_regs_busy),
      .code_regs_result      (code_regs_result),
      .code_regs_entry       (code_regs_entry),
      .code_regs_done        (code_regs_done),
      .code_regs_valid       (code_regs_valid),
      .code_regs_info        (code_regs_info),
      .disp_code_lookup_id   (disp_code_lookup_id),
      .code_disp_valid       (code_disp_valid),
      .code_disp_params      (code_disp_params),
      .disp_code_job_start   (disp_code_job_start),
      .disp_code_job_id      (disp_code_job_id),
      .disp_code_job_gen     (disp_code_job_gen),
      .enc_code_lookup_id    ('0),
      .code_enc_valid        (code_enc_valid),
      .code_enc_params       (code_enc_params),
      .enc_code_job_start    (1'b0),
      .enc_code_job_id       ('0),
      .enc_code_job_gen      ('0),
      .rob_code_job_done     (rob_code_job_done),
      .rob_code_job_id       (rob_code_job_id),
      .rob_code_job_gen      (rob_code_job_gen),
      .chk_code_req_valid    (chk_code_req_valid),
      .chk_code_req_word     (chk_code_req_word),
      .code_chk_req_ready    (code_chk_req_ready),
      .code_chk_rsp_valid    (code_chk_rsp_valid),
      .code_chk_rsp          (code_chk_rsp),
      .table_store_live_valid(table_store_live_valid),
      .table_store_live_base (table_store_live_base),
      .table_store_live_end  (table_store_live_end)
  );

  // Bookkeeping
  int passed = 0;
  int failed = 0;
  int errors = 0;
  string test_name;

  // Reference contents of written words
  logic [ENTRY_DATA_W-1:0] shadow[POOL_ENTRIES];
  bit word_written[POOL_WORDS];

  fault_event_t log_seen[$];
  bit log_ready_random = 1'b1;

  // Validation cases from the model
  typedef struct {
    string name;
    int code_id;
    int z;
    int nb;
    int mb;
    int count;
    int shorten;
    int puncture;
    int crc;
    int base;
    int weights;
    int rule;
    int entry;
    int row;
    int shift;
    int words[$];
  } check_case_t;

  check_case_t cases[$];

  // Sequencer traffic
  int seq_expect[NUM_CORES][$];
  int seq_grant_time[NUM_CORES][$];
  int cycle = 0;
  int seq_responses = 0;
  int seq_random_on = 0;
  int seq_words[$];
  int seq_skip_entry = -1;
  int seq_hot_word = -1;

  always @(posedge clk) cycle <= cycle + 1;

  // Collect log events, sampling count_before the edge and driving after it
  always @(posedge clk) begin
    if (code_log_valid && log_code_ready) log_seen.push_back(code_log_event);
  end

  always @(negedge clk) begin
    log_code_ready <= log_ready_random ? ($urandom_range(3) != 0) : 1'b1;
  end

  // Check sequencer responses against the reference
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_seq_mon
    always @(posedge clk) begin
      if (rst_n && seq_code_req_valid[core] && code_seq_req_ready[core]) begin
        seq_expect[core].push_back(int'(seq_code_req_word[core]));
        seq_grant_time[core].push_back(cycle);
      end
      if (rst_n && code_seq_rsp_valid[core]) begin
        if (seq_expect[core].size() == 0) begin
          error($sformatf("core %0d response without request", core));
        end else begin
          int word;
          int granted;
          word = seq_expect[core].pop_front();
          granted = seq_grant_time[core].pop_front();
          seq_responses++;
          if (cycle - granted > RSP_LATENCY_MAX) begin
            error($sformatf(
                  "core %0d word %0d answered after %0d cycles", core, word, cycle - granted));
          end
          if (word_written[word]) begin
            for (int lane = 0; lane < ENTRIES_PER_WORD; lane++) begin
              if (word * 8 + lane == seq_skip_entry) continue;
              if (code_seq_rsp[core].entry[lane] != shadow[word*8+lane] ||
                  code_seq_rsp[core].uncorrectable[lane]) begin
                error($sformatf(
                      "core %0d word %0d lane %0d: got %h u%0b, expected %h",
                      core,
                      word,
                      lane,
                      code_seq_rsp[core].entry[lane],
                      code_seq_rsp[core].uncorrectable[lane],
                      shadow[word*8+lane]
                      ));
              end
            end
          end
        end
      end
    end
  end

  // Random sequencer requests over live words
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_seq_drv
    bit taken;
    always @(posedge clk) taken <= seq_code_req_valid[core] && code_seq_req_ready[core];
    always @(negedge clk) begin
      if (seq_random_on == 1 && seq_words.size() != 0) begin
        if (!seq_code_req_valid[core] || taken) begin
          seq_code_req_valid[core] <= ($urandom_range(3) == 0);
          if (seq_hot_word >= 0 && $urandom_range(1) == 0)
            seq_code_req_word[core] <= POOL_WORD_W'(seq_hot_word);
          else
            seq_code_req_word[core] <= POOL_WORD_W'(seq_words[$urandom_range(seq_words.size()-1)]);
        end
      end else if (seq_random_on == 2) begin
        if (!seq_code_req_valid[core] || taken) seq_code_req_valid[core] <= 1'b0;
      end
    end
  end

  task automatic error(input string text);
    errors++;
    if (errors < 20) $display("  ERROR %s: %s", test_name, text);
  endtask

  task automatic begin_test(input string name);
    test_name = name;
    errors = 0;
    $display("RUN  %s", name);
  endtask

  task automatic end_test();
    if (errors == 0) begin
      passed++;
      $display("PASS %s", test_name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", test_name, errors);
    end
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  // One pool window access, held until answered
  task automatic pool_access(input bit write, input int addr, input int wdata, output int rdata,
                             output bit refused, output bit corrected, output bit uncorrectable);
    int waited;
    @(negedge clk);
    regs_pool_req_valid = 1'b1;
    regs_pool_req_write = write;
    regs_pool_req_addr = POOL_ENTRY_W'(addr);
    regs_pool_req_wdata = ENTRY_DATA_W'(wdata);
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!pool_regs_rsp_valid && waited < 100);
    if (!pool_regs_rsp_valid) error($sformatf("window access to %0d not answered", addr));
    rdata = int'(pool_regs_rsp_rdata);
    refused = pool_regs_rsp_refused;
    corrected = pool_regs_rsp_corrected;
    uncorrectable = pool_regs_rsp_uncorrectable;
    regs_pool_req_valid = 1'b0;
    @(negedge clk);
    if (write && !refused) begin
      if (!word_written[addr/8]) begin
        for (int lane = 0; lane < 8; lane++) shadow[(addr/8)*8+lane] = '0;
      end
      word_written[addr/8] = 1'b1;
      shadow[addr] = ENTRY_DATA_W'(wdata);
    end
  endtask

  task automatic pool_write(input int addr, input int wdata, input bit expect_refused);
    int rdata;
    bit refused;
    bit corrected;
    bit uncorrectable;
    pool_access(1'b1, addr, wdata, rdata, refused, corrected, uncorrectable);
    if (refused != expect_refused) begin
      error($sformatf("write to %0d refused %0b, expected %0b", addr, refused, expect_refused));
    end
  endtask

  task automatic pool_read_check(input int addr);
    int rdata;
    bit refused;
    bit corrected;
    bit uncorrectable;
    pool_access(1'b0, addr, 0, rdata, refused, corrected, uncorrectable);
    if (refused || uncorrectable || ENTRY_DATA_W'(rdata) != shadow[addr]) begin
      error($sformatf(
            "read of %0d: %h refused %0b u%0b, expected %h",
            addr,
            rdata,
            refused,
            uncorrectable,
            shadow[addr]
            ));
    end
  endtask

  // Staging registers of a case
  function automatic code_params_t stage_of(input check_case_t c);
    code_params_t params;
    params = '0;
    params.z = Z_W'(c.z);
    params.n_b = NB_W'(c.nb);
    params.m_b = MB_W'(c.mb);
    params.base = POOL_ENTRY_W'(c.base);
    params.count = ENTRY_CNT_W'(c.count);
    params.shorten = POS_W'(c.shorten);
    params.puncture = POS_W'(c.puncture);
    params.crc_en = (c.crc != 0);
    params.weights = 32'(c.weights);
    return params;
  endfunction

  // Commit the staging registers and wait for the result
  task automatic commit(input int code_id, input code_params_t params, output check_result_e result,
                        output int entry);
    int waited;
    @(negedge clk);
    regs_code_sel = CODE_ID_W'(code_id);
    regs_code_stage = params;
    regs_code_commit = 1'b1;
    @(negedge clk);
    regs_code_commit = 1'b0;
    waited = 0;
    while (!code_regs_done && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    if (!code_regs_done) error("commit not finished");
    result = code_regs_result;
    entry  = int'(code_regs_entry);
    @(negedge clk);
  endtask

  task automatic invalidate(input int code_id, output check_result_e result);
    @(negedge clk);
    regs_code_sel = CODE_ID_W'(code_id);
    regs_code_invalidate = 1'b1;
    @(negedge clk);
    regs_code_invalidate = 1'b0;
    if (!code_regs_done) error("invalidate not answered");
    result = code_regs_result;
    @(negedge clk);
  endtask

  task automatic job_start(input int code_id, input int generation);
    @(negedge clk);
    disp_code_job_start = 1'b1;
    disp_code_job_id = CODE_ID_W'(code_id);
    disp_code_job_gen = GEN_W'(generation);
    @(negedge clk);
    disp_code_job_start = 1'b0;
  endtask

  task automatic job_done(input int code_id, input int generation);
    @(negedge clk);
    rob_code_job_done = 1'b1;
    rob_code_job_id   = CODE_ID_W'(code_id);
    rob_code_job_gen  = GEN_W'(generation);
    @(negedge clk);
    rob_code_job_done = 1'b0;
  endtask

  task automatic lookup(input int code_id, output bit valid, output code_params_t params);
    @(negedge clk);
    disp_code_lookup_id = CODE_ID_W'(code_id);
    @(negedge clk);
    valid  = code_disp_valid;
    params = code_disp_params;
  endtask

  task automatic read_info(input int code_id, output int info);
    @(negedge clk);
    regs_code_sel = CODE_ID_W'(code_id);
    @(negedge clk);
    info = int'(code_regs_info);
  endtask

  // Write a case's words through the window
  task automatic load_case(input check_case_t c);
    foreach (c.words[i]) pool_write(c.base + i, c.words[i], 1'b0);
  endtask

  // Invert one stored bit of the pool macros
  task automatic flip_pool_bit(input int entry, input int bit_index);
    int ids[$];
    int word;
    int row;
    string row_name;
    word = entry / 8;
    row = word / MACRO_DEPTH;
    row_name = $sformatf("g_row[%0d]", row);
    crn_macro_pkg::find_macros("u_pool_ram", ids);
    foreach (ids[i]) begin
      if (crn_macro_pkg::contains(crn_macro_pkg::macros[ids[i]].path, row_name)) begin
        @(negedge clk);
        crn_macro_pkg::flip_addr = word % MACRO_DEPTH;
        crn_macro_pkg::flip_bit_index = (entry % 8) * ENTRY_W + bit_index;
        crn_macro_pkg::flip_id = ids[i];
        @(negedge clk);
        crn_macro_pkg::flip_id = -1;
        return;
      end
    end
    error($sformatf("no macro found for pool word %0d", word));
  endtask

  // One blocking sequencer read
  task automatic seq_read(input int core, input int word, output code_rsp_t rsp);
    int waited;
    @(negedge clk);
    seq_code_req_valid[core] = 1'b1;
    seq_code_req_word[core]  = POOL_WORD_W'(word);
    do @(posedge clk); while (!code_seq_req_ready[core]);
    @(negedge clk);
    seq_code_req_valid[core] = 1'b0;
    waited = 0;
    while (!code_seq_rsp_valid[core] && waited < 20) begin
      @(negedge clk);
      waited++;
    end
    rsp = code_seq_rsp[core];
  endtask

  function automatic int count_log(input fault_kind_e kind, input int addr);
    int hits = 0;
    foreach (log_seen[i]) begin
      if (log_seen[i].kind == kind && int'(log_seen[i].addr) == addr &&
          log_seen[i].source == MEM_CODE)
        hits++;
    end
    return hits;
  endfunction

  // Read the case file
  task automatic read_cases(input string path);
    int file;
    int got;
    string keyword;
    string line;
    file = $fopen(path, "r");
    if (file == 0) begin
      error($sformatf("cannot open %s", path));
      return;
    end
    while (!$feof(
        file
    )) begin
      check_case_t c;
      int nwords;
      if ($fgets(line, file) == 0) break;
      if (line.len() == 0 || line.substr(0, 0) == "#") continue;
      got = $sscanf(
          line,
          "%s %s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          keyword,
          c.name,
          c.code_id,
          c.z,
          c.nb,
          c.mb,
          c.count,
          c.shorten,
          c.puncture,
          c.crc,
          c.base,
          c.weights,
          c.rule,
          c.entry,
          c.row,
          c.shift,
          nwords
      );
      if (got != 17 || keyword != "case") begin
        error($sformatf("unparsed case line: %s", line));
        break;
      end
      for (int i = 0; i < nwords; i++) begin
        int word;
        if ($fgets(line, file) == 0 || $sscanf(line, "%h", word) != 1) begin
          error($sformatf("case %s: word %0d missing", c.name, i));
          break;
        end
        c.words.push_back(word);
      end
      cases.push_back(c);
    end
    $fclose(file);
  endtask

  function automatic int find_case(input string name);
    foreach (cases[i]) if (cases[i].name == name) return i;
    return -1;
  endfunction

  // Tests
  `include "tb_crn_code_generations.svh"
  `include "tb_crn_code_ecc.svh"

  initial begin
    string case_file;
    string only_test;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 2718;
    void'($urandom(seed));
    $display("Seed %0d", seed);
    seq_code_req_valid = '0;
    seq_code_req_word = '0;
    enc_code_req_valid = 1'b0;
    enc_code_req_word = '0;
    regs_pool_req_valid = 1'b0;
    regs_pool_req_write = 1'b0;
    regs_pool_req_addr = '0;
    regs_pool_req_wdata = '0;
    regs_code_stage = '0;
    regs_code_commit = 1'b0;
    regs_code_invalidate = 1'b0;
    regs_code_sel = '0;
    disp_code_lookup_id = '0;
    disp_code_job_start = 1'b0;
    disp_code_job_id = '0;
    disp_code_job_gen = '0;
    rob_code_job_done = 1'b0;
    rob_code_job_id = '0;
    rob_code_job_gen = '0;
    foreach (word_written[i]) word_written[i] = 1'b0;

    if (!$value$plusargs("cases=%s", case_file)) case_file = "check_cases.txt";
    test_name = "read cases";
    read_cases(case_file);
    $display("Read %0d validation cases from %s", cases.size(), case_file);
    if (cases.size() == 0) begin
      $display("FAIL read cases");
      failed++;
    end

    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(5);

    // Run the validation cases ahead of a single named test
    if ($value$plusargs("test=%s", only_test)) begin
      test_rules();
      if (only_test == "generation_starts") test_generation_starts();
      else if (only_test == "commit_traffic") test_commit_traffic();
      else if (only_test == "drain_refusals") test_drain_refusals();
      else begin
        $display("FAIL no test named %s", only_test);
        failed++;
      end
    end else begin
      test_window();
      test_rules();
      test_generations();
      test_live_regions();
      test_generation_starts();
      test_drain_refusals();
      test_commit_traffic();
      test_corrected_read();
      test_uncorrectable();
      test_scrubber();
      test_check_ecc();
      test_encoder_port();
      test_traffic();
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) $display("PASS tb_crn_code");
    else $display("FAIL tb_crn_code");
    $finish;
  end

  // Stop a hung run
  initial begin
    #4000000;
    $display("FAIL tb_crn_code: time-out");
    $finish;
  end

endmodule
