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
  task automatic test_window();
    begin_test("window write and read back");
    for (int i = 0; i < 64; i++) pool_write(11000 + i, int'($urandom & 32'h3ffffff), 1'b0);
    for (int i = 0; i < 64; i++) pool_read_check(11000 + i);
    pool_write(POOL_ENTRIES + 5, 1, 1'b1);
    end_test();
  endtask

  task automatic test_rules();
    foreach (cases[i]) begin
      check_result_e result;
      int entry;
      begin_test($sformatf("validate %s", cases[i].name));
      load_case(cases[i]);
      commit(cases[i].code_id, stage_of(cases[i]), result, entry);
      if (int'(result) != cases[i].rule) begin
        error($sformatf("result %0d, expected rule %0d", int'(result), cases[i].rule));
      end
      if (cases[i].entry >= 0 && entry != cases[i].entry) begin
        error($sformatf("entry %0d, expected %0d", entry, cases[i].entry));
      end
      if (cases[i].rule == 0) begin
        bit valid;
        code_params_t params;
        lookup(cases[i].code_id, valid, params);
        if (!valid) error("code not valid after commit");
        if (int'(params.parity_row) != cases[i].row || int'(params.parity_shift) != cases[i].shift)
          error($sformatf(
                "parity row %0d shift %0d, expected %0d %0d",
                params.parity_row,
                params.parity_shift,
                cases[i].row,
                cases[i].shift
                ));
        if (int'(params.code_id) != cases[i].code_id || params.generation != GEN_W'(1))
          error($sformatf("id %0d generation %0d", params.code_id, params.generation));
        if (int'(params.base) != cases[i].base || int'(params.count) != cases[i].count ||
            int'(params.z) != cases[i].z)
          error("parameters not kept");
        foreach (cases[i].words[w]) seq_words.push_back((cases[i].base + w) / 8);
      end
      end_test();
    end
  endtask

  task automatic test_generations();
    int index;
    check_result_e result;
    int entry;
    int info;
    bit valid;
    code_params_t params;
    int generation;
    begin_test("generation increments and wraps past zero");
    index = find_case("valid_z16_mb3");
    read_info(1, info);
    if (info[7:0] != 1) error($sformatf("generation %0d, expected 1", info[7:0]));
    generation = 1;
    for (int i = 0; i < 256; i++) begin
      commit(1, stage_of(cases[index]), result, entry);
      generation = (generation == 255) ? 1 : generation + 1;
      if (result != CHK_OK) error($sformatf("recommit %0d result %0d", i, result));
    end
    lookup(1, valid, params);
    read_info(1, info);
    if (!valid || int'(params.generation) != generation || info[7:0] != generation[7:0]) begin
      error($sformatf(
            "generation %0d info %0d, expected %0d", params.generation, info[7:0], generation));
    end
    if (generation != 2) error("wrap arithmetic");
    end_test();
  endtask

  task automatic test_live_regions();
    int index;
    check_result_e result;
    int entry;
    int info;
    int generation;
    code_params_t params;
    bit valid;
    begin_test("window writes into live regions refused");
    index = find_case("valid_z32_short_crc");
    pool_write(cases[index].base + 3, 5, 1'b1);
    pool_write(cases[index].base + cases[index].count - 1, 5, 1'b1);
    pool_write(cases[index].base + cases[index].count, 5, 1'b0);
    pool_write(cases[index].base + cases[index].count + 1, 5, 1'b0);
    lookup(5, valid, params);
    generation = int'(params.generation);

    // Invalidate with a job in flight, the region drains
    job_start(5, generation);
    invalidate(5, result);
    if (result != CHK_OK || code_regs_valid[5]) error("invalidate");
    read_info(5, info);
    if (info[23:16] != 1) error($sformatf("draining jobs %0d, expected 1", info[23:16]));
    pool_write(cases[index].base + 3, 5, 1'b1);
    commit(5, stage_of(cases[index]), result, entry);
    if (result != CHK_BUSY) error($sformatf("commit while draining gave %0d", result));
    job_done(5, generation);
    wait_cycles(3);
    pool_write(cases[index].base + 3, cases[index].words[3], 1'b0);
    commit(5, stage_of(cases[index]), result, entry);
    if (result != CHK_OK) error($sformatf("commit after drain gave %0d", result));
    lookup(5, valid, params);
    if (!valid || int'(params.generation) != generation + 1) error("generation after drain");
    end_test();

    begin_test("commit refused while the previous generation runs");
    job_start(5, generation + 1);
    job_start(5, generation + 1);
    commit(5, stage_of(cases[index]), result, entry);
    if (result != CHK_OK) error($sformatf("first recommit gave %0d", result));
    read_info(5, info);
    if (info[7:0] != 8'(generation + 2) || info[15:8] != 0 || info[23:16] != 2) begin
      error($sformatf("info %h", info));
    end
    commit(5, stage_of(cases[index]), result, entry);
    if (result != CHK_BUSY) error($sformatf("second recommit gave %0d", result));
    job_done(5, generation + 1);
    commit(5, stage_of(cases[index]), result, entry);
    if (result != CHK_BUSY) error($sformatf("recommit with one job left gave %0d", result));
    pool_write(cases[index].base, 0, 1'b1);
    job_done(5, generation + 1);
    commit(5, stage_of(cases[index]), result, entry);
    if (result != CHK_OK) error($sformatf("recommit after drain gave %0d", result));
    end_test();
  endtask

  // Jobs start on both generations after a recommit
  task automatic test_generation_starts();
    int index;
    check_result_e result;
    int entry;
    int info;
    int old_generation;
    int new_generation;
    code_params_t params;
    bit valid;
    begin_test("job starts counted against their own generation");
    index = find_case("valid_z16_mb3");
    lookup(1, valid, params);
    if (!valid) error("code 1 not valid");
    old_generation = int'(params.generation);
    new_generation = (old_generation == 255) ? 1 : old_generation + 1;

    // Recommit with one job of the old snapshot running
    job_start(1, old_generation);
    commit(1, stage_of(cases[index]), result, entry);
    if (result != CHK_OK) error($sformatf("recommit gave %0d", result));
    lookup(1, valid, params);
    if (!valid || int'(params.generation) != new_generation) error("generation after recommit");

    // Start a late job of the old snapshot and one of the new
    job_start(1, old_generation);
    job_start(1, new_generation);
    read_info(1, info);
    if (info[7:0] != 8'(new_generation) || info[15:8] != 1 || info[23:16] != 2) begin
      error($sformatf("info %h with two old and one new job", info));
    end

    // Check the old snapshot is held until its last job is done
    job_done(1, old_generation);
    commit(1, stage_of(cases[index]), result, entry);
    if (result != CHK_BUSY) error($sformatf("recommit with one old job left gave %0d", result));
    read_info(1, info);
    if (info[15:8] != 1 || info[23:16] != 1) error($sformatf("info %h with one old job", info));
    job_done(1, old_generation);
    wait_cycles(3);
    read_info(1, info);
    if (info[23:16] != 0) error($sformatf("info %h after the old jobs", info));

    // Check the new generation drains the same way
    commit(1, stage_of(cases[index]), result, entry);
    if (result != CHK_OK) error($sformatf("recommit after drain gave %0d", result));
    read_info(1, info);
    if (info[15:8] != 0 || info[23:16] != 1)
      error($sformatf("info %h after the second recommit", info));
    job_done(1, new_generation);
    wait_cycles(3);
    read_info(1, info);
    if (info[23:16] != 0) error($sformatf("info %h after the last job", info));
    end_test();
  endtask

  // Refusals while the previous generation still has jobs
  task automatic test_drain_refusals();
    int index;
    int old_generation;
    check_result_e result;
    int entry;
    int info;
    int generation;
    code_params_t params;
    bit valid;
    begin_test("invalidate refused while the previous generation drains");
    index = find_case("valid_z16_mb3");
    lookup(1, valid, params);
    if (!valid) error("code 1 not valid");
    generation = int'(params.generation);

    // Recommit with a job of the current generation running, which then drains
    job_start(1, generation);
    commit(1, stage_of(cases[index]), result, entry);
    if (result != CHK_OK) error($sformatf("recommit gave %0d", result));
    generation = (generation == 255) ? 1 : generation + 1;

    // The invalidate is refused and changes nothing
    invalidate(1, result);
    if (result != CHK_BUSY) error($sformatf("invalidate while draining gave %0d", result));
    lookup(1, valid, params);
    read_info(1, info);
    if (!valid || !code_regs_valid[1] || int'(params.generation) != generation) begin
      error("code changed by a refused invalidate");
    end
    if (info[7:0] != 8'(generation) || info[23:16] != 1) error($sformatf("info %h", info));

    // Once drained, the invalidate is taken
    job_done(1, (generation == 1) ? 255 : generation - 1);
    wait_cycles(3);
    invalidate(1, result);
    if (result != CHK_OK || code_regs_valid[1]) error($sformatf("invalidate gave %0d", result));
    commit(1, stage_of(cases[index]), result, entry);
    if (result != CHK_OK) error($sformatf("commit after the invalidate gave %0d", result));
    end_test();

    begin_test("install refused after a late start of the previous generation");
    lookup(1, valid, params);
    generation = int'(params.generation);
    old_generation = (generation == 1) ? 255 : generation - 1;
    read_info(1, info);
    if (!valid || info[23:16] != 0) error($sformatf("code 1 not idle, info %h", info));

    // A job of the generation before the current one starts while the
    // validation runs, so the previous generation is not drained at install
    fork
      commit(1, stage_of(cases[index]), result, entry);
      begin
        wait_cycles(3);
        if (!code_regs_busy) error("validation already over");
        job_start(1, old_generation);
      end
    join
    if (result != CHK_BUSY) error($sformatf("install with the old job running gave %0d", result));
    lookup(1, valid, params);
    read_info(1, info);
    if (!valid || int'(params.generation) != generation || info[7:0] != 8'(generation) ||
        info[23:16] != 1) begin
      error($sformatf("code changed by a refused install, info %h", info));
    end

    // Once drained, the recommit installs
    job_done(1, old_generation);
    wait_cycles(3);
    commit(1, stage_of(cases[index]), result, entry);
    if (result != CHK_OK) error($sformatf("recommit after the drain gave %0d", result));
    lookup(1, valid, params);
    if (!valid || int'(params.generation) != ((generation == 255) ? 1 : generation + 1)) begin
      error("generation after the drain");
    end
    end_test();
  endtask

  // Commit and count the cycles from the commit pulse to the answer
  task automatic timed_commit(input int code_id, input code_params_t params,
                              output check_result_e result, output int waited);
    @(negedge clk);
    regs_code_sel = CODE_ID_W'(code_id);
    regs_code_stage = params;
    regs_code_commit = 1'b1;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      regs_code_commit = 1'b0;
    end while (!code_regs_done && waited < 5000);
    if (!code_regs_done) error("commit not finished");
    result = code_regs_result;
  endtask

  // Model of the jobs of one code by generation
  int model_jobs  [int];
  int model_flight[$];

  function automatic int model_count(input int generation);
    return model_jobs.exists(generation) ? model_jobs[generation] : 0;
  endfunction

  function automatic int previous_generation(input int generation);
    return (generation == 1) ? 255 : generation - 1;
  endfunction

  function automatic int following_generation(input int generation);
    return (generation == 255) ? 1 : generation + 1;
  endfunction

  // Recommit code 1 while a job of it starts and one completes in every cycle
  task automatic test_commit_traffic();
    localparam int FILL_CYCLES = 8;
    localparam int TAIL_CYCLES = 24;
    localparam int COMMIT_BOUND = 16;
    int index;
    int info;
    int idle_wait;
    int busy_wait;
    int old_generation;
    int new_generation;
    int done_cycle;
    int traffic_cycle;
    int commit_over;
    int checked;
    int history[$][2];
    check_result_e result;
    code_params_t params;
    bit valid;
    begin_test("commit takes effect within 16 cycles under job traffic of its code");
    index = find_case("valid_z16_mb3");
    read_info(1, info);
    if (info[15:8] != 0 || info[23:16] != 0) error($sformatf("code 1 not idle, info %h", info));
    model_jobs.delete();
    model_flight.delete();

    // Time the same commit on an idle table
    timed_commit(1, stage_of(cases[index]), result, idle_wait);
    if (result != CHK_OK) error($sformatf("idle commit gave %0d", result));
    lookup(1, valid, params);
    old_generation = int'(params.generation);
    new_generation = following_generation(old_generation);

    // Start a job in every cycle with the generation the lookup answers, and
    // complete a random job in flight in every cycle once some are running
    disp_code_lookup_id = CODE_ID_W'(1);
    regs_code_sel = CODE_ID_W'(1);
    done_cycle = -1;
    commit_over = 0;
    checked = 0;
    fork
      begin
        wait_cycles(FILL_CYCLES + 4);
        timed_commit(1, stage_of(cases[index]), result, busy_wait);
        commit_over = 1;
      end
      begin
        traffic_cycle = 0;
        while (commit_over == 0 || traffic_cycle <= done_cycle + TAIL_CYCLES ||
               model_flight.size() != 0) begin
          bit starting;
          @(negedge clk);

          // Compare CODE_INFO with the model two cycles back
          if (history.size() == 2) begin
            int generation;
            int expect_current;
            int expect_previous;
            generation = int'(code_regs_info[7:0]);
            if (generation == new_generation) begin
              expect_current  = history[0][1];
              expect_previous = history[0][0];
            end else begin
              if (generation != old_generation)
                error($sformatf("cycle %0d: generation %0d", traffic_cycle, generation));
              expect_current  = history[0][0];
              expect_previous = 0;
            end
            if (int'(code_regs_info[15:8]) != expect_current ||
                int'(code_regs_info[23:16]) != expect_previous) begin
              error($sformatf(
                    "cycle %0d: info %h, expected %0d and %0d jobs",
                    traffic_cycle,
                    code_regs_info,
                    expect_current,
                    expect_previous
                    ));
            end
            checked++;
          end
          if (code_regs_done && done_cycle < 0) done_cycle = traffic_cycle;

          // Start a job, with the generation a lookup gives in this cycle
          starting = commit_over == 0 || traffic_cycle <= done_cycle + TAIL_CYCLES;
          disp_code_job_start = starting;
          disp_code_job_id = CODE_ID_W'(1);
          disp_code_job_gen = code_disp_params.generation;
          if (starting) begin
            int generation;
            generation = int'(code_disp_params.generation);
            if (done_cycle >= 0 && traffic_cycle > done_cycle && generation != new_generation)
              error($sformatf(
                    "start %0d cycles after the answer saw generation %0d",
                    traffic_cycle - done_cycle,
                    generation
                    ));
            if (done_cycle < 0 && generation != old_generation)
              error($sformatf("start before the answer saw generation %0d", generation));
          end

          // Complete a random job in flight
          rob_code_job_done = traffic_cycle >= FILL_CYCLES && model_flight.size() != 0;
          rob_code_job_id   = CODE_ID_W'(1);
          if (rob_code_job_done) begin
            int pick;
            pick = $urandom_range(model_flight.size() - 1);
            rob_code_job_gen = GEN_W'(model_flight[pick]);
            model_jobs[model_flight[pick]] = model_count(model_flight[pick]) - 1;
            model_flight.delete(pick);
          end
          if (starting) begin
            model_flight.push_back(int'(disp_code_job_gen));
            model_jobs[int'(disp_code_job_gen)] = model_count(int'(disp_code_job_gen)) + 1;
          end
          history.push_back('{model_count(old_generation), model_count(new_generation)});
          if (history.size() > 2) history.pop_front();
          traffic_cycle++;
          if (traffic_cycle > 5000) begin
            error("traffic did not end");
            break;
          end
        end
        @(negedge clk);
        disp_code_job_start = 1'b0;
        rob_code_job_done   = 1'b0;
      end
    join
    $display("  commit answered %0d cycles after its pulse under traffic, %0d on an idle table",
             busy_wait, idle_wait);
    $display("  %0d cycles of CODE_INFO compared with the model", checked);

    // Check the bound, the result and the drained counts
    if (result != CHK_OK) error($sformatf("commit under traffic gave %0d", result));
    if (busy_wait > idle_wait + COMMIT_BOUND)
      error($sformatf("commit waited %0d cycles longer than idle", busy_wait - idle_wait));
    if (checked < 3 * TAIL_CYCLES) error("too few cycles compared");
    if (model_count(old_generation) != 0 || model_count(new_generation) != 0)
      error("model not drained");
    wait_cycles(3);
    read_info(1, info);
    if (info[7:0] != 8'(new_generation) || info[15:8] != 0 || info[23:16] != 0)
      error($sformatf("info %h after the traffic", info));
    end_test();

    // A late start of the previous generation in the install cycle, or just
    // before it, leaves that generation with a job, so the commit is refused
    begin_test("late start of the previous generation refuses the install in its cycle");
    for (int lead = 0; lead < 3; lead++) begin
      int start_cycle;
      int answer_cycle;
      fork
        begin
          timed_commit(1, stage_of(cases[index]), result, busy_wait);
          answer_cycle = cycle;
        end
        begin
          @(negedge clk);
          repeat (idle_wait - 1 - lead) @(negedge clk);
          disp_code_job_start = 1'b1;
          disp_code_job_id = CODE_ID_W'(1);
          disp_code_job_gen = GEN_W'(old_generation);
          start_cycle = cycle;
          @(negedge clk);
          disp_code_job_start = 1'b0;
        end
      join
      if (busy_wait != idle_wait) error($sformatf("validation took %0d cycles", busy_wait));
      if (lead == 0 && answer_cycle != start_cycle + 1)
        error($sformatf("late start %0d cycles before the answer", answer_cycle - start_cycle));
      if (result != CHK_BUSY) error($sformatf("lead %0d: install gave %0d", lead, result));
      lookup(1, valid, params);
      read_info(1, info);
      if (!valid || int'(params.generation) != new_generation ||
          info[7:0] != 8'(new_generation) || info[15:8] != 0 || info[23:16] != 1)
        error($sformatf("lead %0d: code changed by a refused install, info %h", lead, info));
      job_done(1, old_generation);
      wait_cycles(3);
    end

    // Once drained, the recommit installs
    timed_commit(1, stage_of(cases[index]), result, busy_wait);
    if (result != CHK_OK) error($sformatf("recommit after the drain gave %0d", result));
    lookup(1, valid, params);
    if (!valid || int'(params.generation) != following_generation(new_generation))
      error("generation after the drain");
    end_test();
  endtask

  task automatic test_corrected_read();
    int index;
    int entry;
    int count_before;
    code_rsp_t rsp;
    begin_test("single error corrected on a sequencer read and written back");
    index = find_case("valid_z64_crc");
    entry = cases[index].base + 13;
    count_before = int'(pool_regs_corrected_count);
    log_seen.delete();
    flip_pool_bit(entry, 7);
    seq_read(0, entry / 8, rsp);
    if (rsp.entry[entry%8] != shadow[entry] || rsp.uncorrectable != '0) error("response data");
    wait_cycles(20);
    seq_read(1, entry / 8, rsp);
    wait_cycles(20);
    if (count_log(FK_CODE_CORRECTED, entry) != 1) begin
      error($sformatf(
            "%0d corrected events for entry %0d", count_log(FK_CODE_CORRECTED, entry), entry));
    end
    if (int'(pool_regs_corrected_count) != count_before + 1) error("corrected count");
    end_test();

    begin_test("single error in a check bit corrected");
    entry = cases[index].base + 22;
    log_seen.delete();
    flip_pool_bit(entry, ENTRY_DATA_W + 2);
    seq_read(1, entry / 8, rsp);
    wait_cycles(20);
    if (rsp.entry[entry%8] != shadow[entry] || rsp.uncorrectable != '0) error("response data");
    if (count_log(FK_CODE_CORRECTED, entry) != 1) error("corrected event");
    end_test();
  endtask

  task automatic test_uncorrectable();
    int entry;
    code_rsp_t rsp;
    int rdata;
    bit refused;
    bit corrected;
    bit uncorrectable;
    begin_test("double error reported uncorrectable to the sequencer");
    entry = 11000 + 17;
    seq_skip_entry = entry;
    log_seen.delete();
    flip_pool_bit(entry, 3);
    flip_pool_bit(entry, 20);
    seq_read(0, entry / 8, rsp);
    if (rsp.uncorrectable != 8'(1 << (entry % 8))) begin
      error($sformatf("uncorrectable mask %b", rsp.uncorrectable));
    end
    for (int lane = 0; lane < 8; lane++) begin
      if (lane != entry % 8 && rsp.entry[lane] != shadow[(entry/8)*8+lane]) error("other lanes");
    end
    wait_cycles(20);
    if (count_log(FK_CODE_UNCORR, entry) != 1) error("uncorrectable event");
    pool_access(1'b0, entry, 0, rdata, refused, corrected, uncorrectable);
    if (!uncorrectable) error("window read not flagged");
    pool_write(entry, int'(shadow[entry]), 1'b0);
    pool_read_check(entry);
    seq_skip_entry = -1;
    end_test();
  endtask

  task automatic test_scrubber();
    int entry;
    int waited;
    int rdata;
    bit refused;
    bit corrected;
    bit uncorrectable;
    begin_test("scrubber corrects an unused region");
    entry = 11000 + 42;
    log_seen.delete();
    flip_pool_bit(entry, 11);
    waited = 0;
    while (count_log(
        FK_CODE_CORRECTED, entry
    ) == 0 && waited < 4 * POOL_WORDS) begin
      @(negedge clk);
      waited++;
    end
    if (count_log(FK_CODE_CORRECTED, entry) != 1) error("scrubber did not log the correction");
    wait_cycles(20);
    pool_access(1'b0, entry, 0, rdata, refused, corrected, uncorrectable);
    if (corrected || uncorrectable || ENTRY_DATA_W'(rdata) != shadow[entry]) begin
      error("entry not written back");
    end
    $display("  scrubber found the flip after %0d cycles", waited);
    end_test();
  endtask

  task automatic test_check_ecc();
    int index;
    check_result_e result;
    int entry;
    check_case_t c;
    begin_test("validation stops on an uncorrectable entry");
    index = find_case("rule3_count0");
    c = cases[find_case("valid_z16_mb3")];
    c.base = cases[index].base + 800;
    load_case(c);
    flip_pool_bit(c.base + 9, 1);
    flip_pool_bit(c.base + 9, 2);
    commit(SCRATCH_CODE, stage_of(c), result, entry);
    if (result != CHK_ECC || entry != 9) error($sformatf("result %0d entry %0d", result, entry));
    end_test();
  endtask

  task automatic test_encoder_port();
    int word;
    int waited;
    begin_test("encoder table-build port reads a word");
    word = cases[find_case("valid_z16_mb3")].base / 8 + 1;
    @(negedge clk);
    enc_code_req_valid = 1'b1;
    enc_code_req_word  = POOL_WORD_W'(word);
    do @(posedge clk); while (!code_enc_req_ready);
    @(negedge clk);
    enc_code_req_valid = 1'b0;
    waited = 0;
    while (!code_enc_rsp_valid && waited < 20) begin
      @(negedge clk);
      waited++;
    end
    if (!code_enc_rsp_valid || waited > RSP_LATENCY_MAX) error("no answer in time");
    for (int lane = 0; lane < ENTRIES_PER_WORD; lane++) begin
      if (code_enc_rsp.entry[lane] != shadow[word*8+lane] || code_enc_rsp.uncorrectable[lane])
        error($sformatf(
              "lane %0d: %h, expected %h", lane, code_enc_rsp.entry[lane], shadow[word*8+lane]));
    end
    end_test();
  endtask

  task automatic test_traffic();
    int start;
    int count_start;
    int flipped[$];
    begin_test("two sequencers with window and scrub traffic");
    start = seq_responses;
    count_start = int'(pool_regs_corrected_count);
    log_seen.delete();
    log_ready_random = 1'b1;
    seq_random_on = 1;
    for (int i = 0; i < 200; i++) begin
      int addr;

      // Flip a bit of a live entry now and then
      if (i % 10 == 5) begin
        int entry;
        do begin
          entry = seq_words[$urandom_range(seq_words.size()-1)] * 8 + $urandom_range(7);
        end while (entry inside {flipped} || !word_written[entry/8]);
        flipped.push_back(entry);
        flip_pool_bit(entry, $urandom_range(ENTRY_W - 1));
        seq_hot_word = entry / 8;
      end

      addr = 11000 + $urandom_range(199);
      if ($urandom_range(1) == 0 || !word_written[addr/8])
        pool_write(addr, int'($urandom & 32'h3ffffff), 1'b0);
      else pool_read_check(addr);
    end
    seq_random_on = 2;
    wait_cycles(30);
    seq_random_on = 0;
    seq_hot_word  = -1;
    foreach (seq_expect[core]) begin
      if (seq_expect[core].size() != 0) error($sformatf("core %0d responses missing", core));
    end
    wait_cycles(4 * POOL_WORDS);
    foreach (flipped[i]) begin
      if (count_log(FK_CODE_CORRECTED, flipped[i]) != 1) begin
        error($sformatf(
              "entry %0d logged %0d times", flipped[i], count_log(FK_CODE_CORRECTED, flipped[i])));
      end
    end
    if (int'(pool_regs_corrected_count) - count_start != flipped.size()) begin
      error($sformatf(
            "corrected count moved by %0d for %0d flips",
            int'(pool_regs_corrected_count) - count_start,
            flipped.size()
            ));
    end
    if (log_seen.size() != flipped.size()) begin
      error($sformatf("%0d log events for %0d flips", log_seen.size(), flipped.size()));
    end
    $display("  %0d sequencer responses checked, %0d flips corrected once each",
             seq_responses - start, flipped.size());
    if (seq_responses - start < 200) error("too little sequencer traffic");
    end_test();
  endtask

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
