// Transmit code mix and code reload tests

// Lint sees partly read register words as unused
/* verilator lint_off UNUSEDSIGNAL */

// TX jobs of one code id in a list
function automatic int jobs_of_code(input tb_job job_list[$], input int code_id);
  int count = 0;
  foreach (job_list[i]) if (job_list[i].code_id == code_id) count++;
  return count;
endfunction

// Every code of the vectors on two TX rings, back to back
task automatic test_tx_code_mix();
  tb_job first[$];
  tb_job second[$];
  tb_job third[$];
  tb_frame unused[$];
  tb_job all_jobs[$];
  bring_up_tx();
  select_group(0, first, unused);
  select_group(1, second, unused);
  select_group(2, third, unused);
  foreach (first[i]) all_jobs.push_back(first[i]);
  foreach (second[i]) all_jobs.push_back(second[i]);
  foreach (third[i]) all_jobs.push_back(third[i]);
  setup_rings_for(all_jobs, 6, 6);
  u_tx.ready_pct = 85;
  start_service();

  // Post the whole sequence at once, so that table builds overlap the egress
  $display("[%0d] %s: posting %0d TX jobs over %0d codes on rings 4 and 5", cycle, test_name,
           first.size(), codes.num());
  post_jobs(first);
  wait_jobs(first);

  // Post again on the idle encoder, with the tables of the last codes still built
  $display("[%0d] %s: posting %0d TX jobs on the idle encoder", cycle, test_name,
           second.size());
  u_tx.ready_pct = 100;
  post_jobs(second);
  wait_jobs(second);

  // Hold the egress while jobs of six codes fill the encoder, with slow reads
  $display("[%0d] %s: posting %0d TX jobs of different codes behind a held egress", cycle,
           test_name, third.size());
  axi_harsh();
  u_tx.ready_pct = 0;
  post_jobs(third);
  wait_cycles(3000);
  u_tx.ready_pct = 70;
  wait_jobs(third);
  end_checks();

  foreach (codes[id]) begin
    if (jobs_of_code(all_jobs, id) == 0) fail($sformatf("vectors: no TX job on code %0d", id));
  end
  if (tx_frames_checked != all_jobs.size()) begin
    fail($sformatf("%0d egress frames checked, expected %0d", tx_frames_checked,
                   all_jobs.size()));
  end
  require_status(ST_OK);
endtask

// Count the completed jobs of a list
function automatic int jobs_done(input tb_job job_list[$]);
  int count = 0;
  foreach (job_list[i]) if (job_list[i].done) count++;
  return count;
endfunction

// Invalidate a code with no job in flight and check that it took
task automatic invalidate_code(input int id);
  logic [31:0] data;
  int polls = 0;
  apb_write(REG_CODE_SEL, 32'(id));
  apb_write(REG_CODE_COMMIT, 32'h2);
  do begin
    apb_read(REG_CODE_STATUS, data);
    polls++;
  end while (data[0] && polls < 2000);
  if (data[0] || data[7:4] != 0) begin
    fail($sformatf("code %0d: invalidation result %0d (running %0d), expected 0", id, data[7:4],
                   data[0]));
  end
  apb_read(REG_CODE_VALID, data);
  if (data[id]) fail($sformatf("code %0d: CODE_VALID bit still set after invalidation", id));
  $display("[%0d] %s: code %0d invalidated", cycle, test_name, id);
endtask

// Jobs of the reloaded code queued and on the egress across its commit
task automatic test_tx_code_reload();
  tb_job warm[$];
  tb_job held[$];
  tb_job after[$];
  tb_job again[$];
  tb_job stalled[$];
  tb_job last[$];
  tb_frame unused[$];
  tb_job all_jobs[$];
  int records[$];
  int invalid_id;
  int waited = 0;
  int unsigned old_before;
  int unsigned new_before;
  logic [31:0] info;
  bring_up_tx();
  foreach (code_alias[record]) records.push_back(record);
  if (records.size() != 3) begin
    fail($sformatf("vectors: %0d aliased code records, expected 3", records.size()));
    return;
  end
  reload_code_id = code_alias[records[0]];
  invalid_id = code_alias[records[1]];
  reload_old_gen = code_gen[reload_code_id];
  select_group(0, warm, unused);
  select_group(1, held, unused);
  select_group(2, after, unused);
  select_group(3, again, unused);
  select_group(4, stalled, unused);
  select_group(5, last, unused);
  foreach (warm[i]) all_jobs.push_back(warm[i]);
  foreach (held[i]) all_jobs.push_back(held[i]);
  foreach (after[i]) all_jobs.push_back(after[i]);
  foreach (again[i]) all_jobs.push_back(again[i]);
  foreach (stalled[i]) all_jobs.push_back(stalled[i]);
  foreach (last[i]) all_jobs.push_back(last[i]);
  setup_rings_for(all_jobs, 6, 6);
  u_tx.ready_pct = 70;
  start_service();

  // Build the tables of every code
  post_jobs(warm);
  wait_jobs(warm);
  $display("[%0d] %s: %0d jobs on every code done, code %0d at generation %0d", cycle,
           test_name, warm.size(), reload_code_id, reload_old_gen);

  // Hold the egress once the first jobs of the reloaded code have left
  u_tx.ready_pct = 30;
  fork
    post_jobs(held);
  join_none
  while (jobs_done(held) < 2 && waited < 100000) begin
    wait_cycles(8);
    waited += 8;
  end
  if (waited >= 100000) fail("no two jobs of the reloaded code completed in 100000 cycles");
  u_tx.ready_pct = 0;
  wait_cycles(50);

  // Commit the new version with jobs of the old one taken and queued
  apb_write(REG_CODE_SEL, 32'(reload_code_id));
  apb_read(REG_CODE_INFO, info);
  $display("[%0d] %s: %0d of %0d jobs done, generation %0d has %0d jobs in flight", cycle,
           test_name, jobs_done(held), held.size(), info[7:0], info[15:8]);
  program_alias(records[0]);
  reload_new_gen = code_gen[reload_code_id];
  reload_committed = 1'b1;
  apb_write(REG_CODE_SEL, 32'(reload_code_id));
  apb_read(REG_CODE_INFO, info);
  $display("[%0d] %s: generation %0d committed, %0d current and %0d old jobs in flight", cycle,
           test_name, info[7:0], info[15:8], info[23:16]);
  if (info[7:0] != reload_new_gen) fail("CODE_INFO generation differs from the commit");
  if (info[23:16] == 0) fail("no job of the old generation in flight at the commit");

  // Invalidate a code that has no job, its table built earlier
  invalidate_code(invalid_id);

  // Release the egress and drain both generations
  u_tx.ready_pct = 60;
  wait_jobs(held);
  apb_write(REG_CODE_SEL, 32'(reload_code_id));
  apb_read(REG_CODE_INFO, info);
  if (info[15:8] != 0 || info[23:16] != 0) begin
    fail($sformatf("CODE_INFO jobs in flight %0d and %0d after every job completed", info[15:8],
                   info[23:16]));
  end
  $display("[%0d] %s: jobs across the commit done, %0d on the old generation, %0d on the new",
           cycle, test_name, reload_old_seen, reload_new_seen);

  // Jobs posted after the commit take the new version, the invalidated code none
  post_jobs(after);
  wait_jobs(after);
  check_new_generation(after);

  // Commit the invalidated code again with other shifts
  program_alias(records[1]);
  post_jobs(again);
  wait_jobs(again);
  require_count("old-generation completion across the first commit", reload_old_seen);
  require_count("new-generation completion across the first commit", reload_new_seen);

  // Start the second reload from the version now in use
  reload_old_gen = code_gen[reload_code_id];
  reload_committed = 1'b0;
  foreach (ring_saw_new_gen[r]) ring_saw_new_gen[r] = 1'b0;
  old_before = reload_old_seen;
  new_before = reload_new_seen;

  // Four other codes take every bank and wait for their late payloads, so
  // that the jobs of the reloaded code behind them wait for a table build
  u_tx.ready_pct = 0;
  post_jobs(stalled);
  waited = 0;
  apb_write(REG_CODE_SEL, 32'(reload_code_id));
  do begin
    wait_cycles(64);
    waited += 64;
    apb_read(REG_CODE_INFO, info);
  end while (info[15:8] == 0 && waited < 4000);
  $display("[%0d] %s: generation %0d has %0d jobs in flight behind four other codes", cycle,
           test_name, info[7:0], info[15:8]);
  if (info[15:8] == 0) fail("no job of the reloaded code taken behind the four other codes");
  program_alias(records[2]);
  reload_new_gen = code_gen[reload_code_id];
  reload_committed = 1'b1;
  apb_write(REG_CODE_SEL, 32'(reload_code_id));
  apb_read(REG_CODE_INFO, info);
  $display("[%0d] %s: generation %0d committed, %0d current and %0d old jobs in flight", cycle,
           test_name, info[7:0], info[15:8], info[23:16]);
  if (info[23:16] == 0) fail("no job of the old generation in flight at the second commit");
  u_tx.ready_pct = 70;
  wait_jobs(stalled);
  $display("[%0d] %s: jobs across the second commit done, %0d on the old generation, %0d on the new",
           cycle, test_name, reload_old_seen - old_before, reload_new_seen - new_before);
  if (reload_old_seen == old_before) begin
    fail("cover: no old-generation completion across the second commit");
  end
  post_jobs(last);
  wait_jobs(last);
  check_new_generation(last);

  end_checks();
  if (tx_frames_checked + 1 != all_jobs.size()) begin
    fail($sformatf("%0d egress frames checked, expected %0d", tx_frames_checked,
                   all_jobs.size() - 1));
  end
  require_status(ST_CODE_INVALID);
endtask

// Jobs of the reloaded code posted after its commit report the new generation
function automatic void check_new_generation(input tb_job job_list[$]);
  foreach (job_list[i]) begin
    if (job_list[i].code_id == reload_code_id && job_list[i].entry_seen[27:20] != reload_new_gen)
        begin
      fail($sformatf("job %0d posted after the commit reported generation %0d, expected %0d",
                     job_list[i].id, job_list[i].entry_seen[27:20], reload_new_gen));
    end
  end
endfunction

// Cycle limits of this group
function automatic logic [63:0] txcodes_cycle_limit(input string name);
  case (name)
    "tx_code_mix": return 64'd200000;
    default: return 64'd300000;
  endcase
endfunction

// Run one test of this group if the name is one of its tests
task automatic run_test_txcodes(input string name, output bit found);
  found = 1'b1;
  case (name)
    "tx_code_mix": test_tx_code_mix();
    "tx_code_reload": test_tx_code_reload();
    default: found = 1'b0;
  endcase
endtask
