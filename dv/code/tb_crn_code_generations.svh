// Code memory tests of windows, rules and generations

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
