// Code memory tests of ECC, ports and traffic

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
