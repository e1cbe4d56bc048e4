// Output queue flip and write back-pressure tests

// Lint sees partly read register words as unused
/* verilator lint_off UNUSEDSIGNAL */

// Output queue RAM wrapper, -1 when the registry has none
function automatic int queue_ram();
  int found = -1;
  int count = 0;
  foreach (crn_macro_pkg::wrappers[i]) begin
    if (ends_with(crn_macro_pkg::wrappers[i].path, QUEUE_RAM_PATH)) begin
      found = i;
      count++;
    end
  end
  if (count != 1) begin
    fail($sformatf("%0d RAM wrappers at %s among %0d in the registry, expected 1", count,
                   QUEUE_RAM_PATH, crn_macro_pkg::wrappers.size()));
    return -1;
  end
  $display("[%0d] %s: output queue %s, %0d words of %0d bits", cycle, test_name,
           crn_macro_pkg::wrappers[found].path, crn_macro_pkg::wrappers[found].depth,
           crn_macro_pkg::wrappers[found].width);
  if (crn_macro_pkg::wrappers[found].depth != QUEUE_DEPTH
      || crn_macro_pkg::wrappers[found].width != QUEUE_WIDTH) begin
    fail($sformatf("output queue of %0d words of %0d bits, expected %0d of %0d",
                   crn_macro_pkg::wrappers[found].depth, crn_macro_pkg::wrappers[found].width,
                   QUEUE_DEPTH, QUEUE_WIDTH));
    return -1;
  end
  return found;
endfunction

// Flip one word of the output queue at a time, one bit or two data bits of
// one 72-bit slice (64 data bits, then 8 check bits), until the fault log
// holds a new record of the kind that the flip makes, or the jobs have all
// completed. Each word is flipped while the held write data keeps the queue
// full, then the data opens until the word's next access. A word that no
// access reaches is flipped back.
task automatic queue_flip_ram(input int wrapper, input bit double_flip, input tb_job job_list[$],
                              output bit found, output int read_words[$]);
  logic [3:0] kind = double_flip ? FK_RAM_UNCORR : FK_RAM_CORRECTED;
  int records_before;
  int attempt;
  int restored = 0;
  int overwritten = 0;
  found = 1'b0;
  read_words.delete();
  drain_fault_log();
  records_before = f2_records(kind, -1, -1);
  queue_hold_data();
  for (attempt = 0; attempt < QUEUE_FLIP_TRIES && !found && !err_all_done(job_list); attempt++)
      begin
    int address = $urandom_range(QUEUE_DEPTH - 1);
    int base = $urandom_range(QUEUE_SLICES - 1) * QUEUE_SLICE_BITS;
    int bits[$];
    flip_record_t records[$];
    int waited = 0;
    int core;

    // Flip a word of the full queue
    queue_wait_stall(-1, QUEUE_PHASE_WAIT, job_list, core);
    if (core < 0) break;
    bits.push_back(base + $urandom_range(QUEUE_DATA_BITS - 1));
    if (double_flip) begin
      bits.push_back(base + (bits[0] - base + 1 + $urandom_range(QUEUE_DATA_BITS - 2))
                     % QUEUE_DATA_BITS);
    end
    foreach (bits[i]) begin
      flip_record_t record;
      request_flip(wrapper, address, bits[i], record);
      flips.push_back(record);
      records.push_back(record);
    end
    if (records[0].watch < 0) break;

    // Open the data until the word's next access
    u_mem.w_ready_pct = 100;
    while (err_untouched(records) && waited < QUEUE_FATE_WAIT) begin
      wait_cycles(1);
      waited++;
    end
    u_mem.w_ready_pct = 0;

    // Put back the bits of a word nothing reached
    if (err_untouched(records)) begin
      foreach (records[i]) begin
        flip_record_t undo;
        if (records[i].watch < 0
            || crn_macro_pkg::watches[records[i].watch].state != FATE_UNTOUCHED) continue;
        crn_macro_pkg::end_watch(records[i].watch, FATE_DISCARDED);
        request_flip(wrapper, address, bits[i], undo);
        if (undo.watch >= 0) crn_macro_pkg::end_watch(undo.watch, FATE_DISCARDED);
      end
      restored++;
      continue;
    end
    if (crn_macro_pkg::watches[records[0].watch].state == FATE_OVERWRITTEN) begin
      overwritten++;
      continue;
    end

    // Read while corrupted
    read_words.push_back(address);
    $display("[%0d] %s: word %0d read with %0s flipped, core %0d stalled", cycle, test_name,
             address, double_flip ? $sformatf("bits %0d and %0d", bits[0], bits[1])
             : $sformatf("bit %0d", bits[0]), core);
    wait_cycles(QUEUE_LOG_WAIT);
    drain_fault_log();
    found = f2_records(kind, -1, -1) > records_before;
  end
  queue_hold = 1'b0;
  u_mem.w_ready_pct = 100;
  $display("[%0d] %s: %0s flips of the output queue: %0d words, %0d flipped back unread, %0d overwritten, %0d read, %0s record %0s",
           cycle, test_name, double_flip ? "double" : "single", attempt, restored, overwritten,
           read_words.size(), double_flip ? "uncorrectable" : "corrected",
           found ? "made" : "never made");
  if (!found) begin
    fail($sformatf("no %0s record of the output queue after %0d flipped words",
                   double_flip ? "uncorrectable" : "corrected", attempt));
  end
endtask

// The records of a flip phase: exactly one, of the expected kind, from the
// output queue, at a word read while corrupted, naming a job of the group.
// Returns that job, null when the record names none.
function automatic tb_job queue_check_record(input int first, input bit double_flip,
                                             input int read_words[$], input tb_job job_list[$]);
  logic [3:0] kind = double_flip ? FK_RAM_UNCORR : FK_RAM_CORRECTED;
  log_record_t record;
  bit word_read = 1'b0;
  if (log_records.size() - first != 1) begin
    fail($sformatf("%0d fault log records in the %0s flip phase, expected 1",
                   log_records.size() - first, double_flip ? "double" : "single"));
  end
  if (log_records.size() <= first) return null;
  record = log_records[first];
  if (record.kind != kind || int'(record.source) != QUEUE_SOURCE) begin
    fail($sformatf("record kind %0d memory or source %0d, expected kind %0d and %0d (output queue): %s",
                   record.kind, record.source, kind, QUEUE_SOURCE, log_text(record)));
  end
  foreach (read_words[i]) if (read_words[i] == record.address) word_read = 1'b1;
  if (!word_read) begin
    fail($sformatf("record address %0d is no output queue word read while corrupted",
                   record.address));
  end
  foreach (job_list[i]) begin
    tb_job job = job_list[i];
    if (job.ring != record.ring || job.desc_index != record.index) continue;

    // The word was read before the job's last write, so before its completion
    if (job.done && longint'(job.done_cycle) <= record.cycle) begin
      fail($sformatf("record names job %0d, which completed at cycle %0d, before the record",
                     job.id, job.done_cycle));
    end
    return job;
  end
  fail($sformatf("record names ring %0d index %0d, no job of the group", record.ring,
                 record.index));
  return null;
endfunction

// A job whose output met an uncorrectable queue word: ECC_ERROR with the
// decode fields of the model, as after a decode (interface specification,
// Completion entries). Its output is not compared.
function automatic void queue_check_ecc_job(input tb_job job);
  logic [255:0] expected = job.expect_entry;
  logic [255:0] mask = job.expect_mask;
  expected[7:0] = ST_ECC_ERROR;
  expected[79:64] = 16'(job.desc_index);
  expected[82:80] = 3'(job.ring);
  if (job.use_gen) expected[27:20] = job.generation;
  mask[31] = 1'b0;
  if (!job.done) begin
    fail($sformatf("job %0d never completed", job.id));
  end else if (((job.entry_seen ^ expected) & mask) != 0) begin
    fail($sformatf("ring %0d job %0d index %0d: completion %s, expected ECC_ERROR with the model's decode fields",
                   job.ring, job.id, job.desc_index, status_name(job.entry_seen[7:0])));
    $display("    seen     %064h", job.entry_seen);
    $display("    expected %064h", expected);
    $display("    mask     %064h", mask);
  end
endfunction

// Reset and codes, without reading the pool back
task automatic queue_bring_up();
  apply_reset();
  foreach (codes[id]) program_code(codes[id], 1'b0);
endtask

// Single then double flips of the output queue during one group of line and
// RX_MEM jobs each, then a group that runs clean
task automatic test_unload_queue_flips();
  tb_job job_list[$];
  tb_job all_jobs[$];
  tb_frame frame_list[$];
  int wrapper;
  int first;
  int read_words[$];
  bit found;
  queue_bring_up();
  axi_fast();
  classify_macros();
  wrapper = queue_ram();
  if (wrapper < 0) return;
  setup_ring(QUEUE_LINE_RING, int'(RING_RX_LINE), 6, 6);
  setup_ring(QUEUE_MEM_RING, int'(RING_RX_MEM), 6, 6);
  start_service();
  fork
    queue_watch_writes();
  join_none
  for (int group = 0; group < 3; group++) begin
    tb_job named;
    select_group(group, job_list, frame_list);
    foreach (job_list[i]) all_jobs.push_back(job_list[i]);
    if (group < 2) defer_jobs(job_list);
    drain_fault_log();
    first = log_records.size();

    post_jobs(job_list);
    fork
      send_frames(frame_list);
    join_none
    if (group < 2) queue_flip_ram(wrapper, group == 1, job_list, found, read_words);
    finish_group(job_list);
    drain_fault_log();
    for (int i = first; i < log_records.size(); i++) begin
      $display("[%0d] %s: record %0d %s", cycle, test_name, i, log_text(log_records[i]));
    end

    // Check the group
    if (group < 2) begin
      tb_job clean[$];
      int outcomes[4];
      named = queue_check_record(first, group == 1, read_words, job_list);
      foreach (job_list[i]) begin
        if (group == 1 && job_list[i] == named) queue_check_ecc_job(job_list[i]);
        else clean.push_back(job_list[i]);
      end
      check_faulted_jobs(clean, outcomes);
      if (outcomes[0] != clean.size()) fail("a job that met no flipped word differs from the model");
      if (named != null) begin
        $display("[%0d] %s: record names job %0d (ring %0d index %0d), completed %s", cycle,
                 test_name, named.id, named.ring, named.desc_index,
                 status_name(8'(named.status_seen)));
      end
    end else if (log_records.size() != first) begin
      fail($sformatf("%0d fault log records in the group after the flips",
                     log_records.size() - first));
    end
    $display("[%0d] %s: group %0d done, %0d jobs", cycle, test_name, group, job_list.size());
  end
  stop_service();
  queue_watching = 1'b0;
  queue_check_bursts(all_jobs);
  check_ring_counts(QUEUE_LINE_RING);
  check_ring_counts(QUEUE_MEM_RING);
  require_status(ST_ECC_ERROR);
  require_status(ST_OK);
endtask

// A line job of the aborted ring: ABORTED with every decode field 0 and each
// byte it left either the model's or zero, or else the model's entry and
// images
function automatic void queue_check_aborted_job(input tb_job job);
  logic [255:0] entry = job.entry_seen;
  logic [255:0] expected = job.expect_entry;
  logic [255:0] mask = job.expect_mask;
  if (!job.done) return;
  if (entry[7:0] == ST_ABORTED) begin
    int output_lines;
    int save_lines;
    int bad;
    expected = '0;
    expected[7:0] = ST_ABORTED;
    expected[19:16] = job.desc[3:0];
    expected[63:32] = job.desc[63:32];
    mask = '1;
    bad = queue_foreign_bytes(job.out_addr, job.out_data, queue_output_span(job) / 32,
                              output_lines);
    bad += queue_foreign_bytes(job.save_addr, job.save_data, queue_save_span(job) / 32,
                               save_lines);
    $display("[%0d] %s: job %0d ABORTED with %0d output and %0d saved copy lines written",
             cycle, test_name, job.id, output_lines, save_lines);
    if (bad > 0) fail($sformatf("job %0d: %0d bytes it left are neither the model's nor zero",
                                job.id, bad));
  end else begin
    if (job.use_gen) expected[27:20] = job.generation;
    if (entry[7:0] <= ST_CRC_ERROR) begin
      check_image("output", job, job.out_addr, job.out_data, job.done_cycle);
      check_image("saved copy", job, job.save_addr, job.save_data, job.done_cycle);
    end
    $display("[%0d] %s: job %0d of the aborted ring completed %s", cycle, test_name, job.id,
             status_name(entry[7:0]));
  end
  expected[79:64] = 16'(job.desc_index);
  expected[82:80] = 3'(job.ring);
  mask[31] = 1'b0;
  if (((entry ^ expected) & mask) != 0) begin
    fail($sformatf("ring %0d job %0d index %0d: completion %s differs, expected %s", job.ring,
                   job.id, job.desc_index, status_name(entry[7:0]), status_name(expected[7:0])));
    $display("    seen     %064h", entry);
    $display("    expected %064h", expected);
    $display("    mask     %064h", mask);
  end
endfunction

// Hold the write data until an unload of one of a ring's jobs stalls, and
// abort the ring there
task automatic queue_abort_in_unload(input int ring, input tb_job job_list[$],
                                     output tb_job target);
  int core;
  target = null;
  queue_hold_data();
  queue_wait_stall(ring, QUEUE_PHASE_WAIT, job_list, core);
  if (core < 0) begin
    queue_hold = 1'b0;
    fail($sformatf("no stalled unload of ring %0d to abort", ring));
    return;
  end
  foreach (job_list[i]) begin
    if (job_list[i].ring == ring && job_list[i].desc_index == crn_tb_probe_pkg::core_index[core])
      target = job_list[i];
  end
  if (target == null) begin
    queue_hold = 1'b0;
    fail($sformatf("core %0d unloads ring %0d index %0d, no job of the group", core, ring,
                   crn_tb_probe_pkg::core_index[core]));
    return;
  end

  // Abort while the unload stays stalled
  reg_write(ring_reg(ring, RING_CONTROL), 32'h2);
  $display("[%0d] %s: ring %0d aborted while core %0d unloads job %0d (index %0d), stalled after %0d columns, %0d openings before",
           cycle, test_name, ring, core, target.id, target.desc_index,
           crn_tb_probe_pkg::columns_taken[core], queue_openings);
  if (crn_tb_probe_pkg::unload_starts[core] <= crn_tb_probe_pkg::unload_done_count[core]) begin
    fail("the stalled unload ended before the abort was written");
  end
  wait_cycles(QUEUE_STALL_CYCLES);
  queue_hold = 1'b0;
endtask

// Line and RX_MEM jobs that every core finishes together, under write
// channel stretches and late B responses, then an abort of the line ring in a
// stalled unload, then both rings again
task automatic test_unload_backpressure();
  tb_job job_list[$];
  tb_job all_jobs[$];
  tb_job line_jobs[$];
  tb_job mem_jobs[$];
  tb_frame frame_list[$];
  tb_job target;
  logic [31:0] data;
  int first_index;
  int consumed;
  int open_writes;
  int waited;
  int finished;
  int waiting;
  int marks[4];
  queue_bring_up();
  axi_fast();
  u_mem.wr_lat_min = QUEUE_B_LATENCY_MIN;
  u_mem.wr_lat_max = QUEUE_B_LATENCY_MAX;
  u_mem.b_gap_pct = QUEUE_B_GAP_PCT;
  setup_ring(QUEUE_LINE_RING, int'(RING_RX_LINE), 5, 5);
  setup_ring(QUEUE_MEM_RING, int'(RING_RX_MEM), 5, 5);
  start_service();
  queue_stalling = 1'b1;
  fork
    queue_watch_writes();
    queue_stall_writes();
    queue_watch_cores();
  join_none

  // Every core finishes together, with the write channel held until each one
  // has ended a decode
  select_group(0, job_list, frame_list);
  foreach (job_list[i]) all_jobs.push_back(job_list[i]);
  foreach (marks[c]) marks[c] = c < NUM_CORES ? crn_tb_probe_pkg::done_count[c] : 0;
  queue_hold_data();
  post_jobs(job_list);
  send_frames(frame_list);
  waited = 0;
  do begin
    wait_cycles(1);
    waited++;
    finished = 0;
    waiting = 0;
    for (int c = 0; c < NUM_CORES && c < crn_tb_probe_pkg::PROBE_CORES; c++) begin
      if (crn_tb_probe_pkg::done_count[c] > marks[c]) finished++;
      if (crn_tb_probe_pkg::done_count[c] > crn_tb_probe_pkg::unload_done_count[c]) waiting++;
    end
  end while (finished < NUM_CORES && waited < QUEUE_PHASE_WAIT);
  $display("[%0d] %s: write data held %0d cycles, until %0d cores ended a decode, %0d of them waiting for or in their unload",
           cycle, test_name, waited, finished, waiting);
  if (finished < NUM_CORES) fail("not every core ended a decode while the write data was held");
  queue_hold = 1'b0;
  wait_jobs(job_list);
  if (queue_decode_ends.size() >= NUM_CORES) begin
    $display("[%0d] %s: the first %0d decodes ended within %0d cycles", cycle, test_name,
             NUM_CORES, queue_decode_ends[NUM_CORES-1] - queue_decode_ends[0]);
  end

  // Abort the line ring in a stalled unload
  select_group(1, job_list, frame_list);
  foreach (job_list[i]) begin
    all_jobs.push_back(job_list[i]);
    if (job_list[i].ring == QUEUE_LINE_RING) line_jobs.push_back(job_list[i]);
    else mem_jobs.push_back(job_list[i]);
  end
  defer_jobs(line_jobs);
  first_index = int'(ring_completed[QUEUE_LINE_RING]);
  post_jobs(job_list);
  fork
    send_frames(frame_list);
  join_none
  queue_abort_in_unload(QUEUE_LINE_RING, line_jobs, target);
  wait_ring_state(QUEUE_LINE_RING, RING_STOPPED, QUEUE_PHASE_WAIT);
  open_writes = queue_open_writes(QUEUE_LINE_RING);
  reg_read(ring_reg(QUEUE_LINE_RING, RING_STATUS), data);
  $display("[%0d] %s: ring %0d STOPPED, STATUS %08h, %0d output writes of its jobs open", cycle,
           test_name, QUEUE_LINE_RING, data, open_writes);
  if (open_writes != 0) begin
    fail($sformatf("ring %0d reports STOPPED with %0d writes of its jobs open", QUEUE_LINE_RING,
                   open_writes));
  end
  if (data[4] || data[13:8] != 0) begin
    fail($sformatf("ring %0d STATUS %08h after the abort, expected no DMA error and no job in flight",
                   QUEUE_LINE_RING, data));
  end

  // Every consumed descriptor completed once, the rest are taken back
  while (!u_rx.idle()) wait_cycles(8);
  wait_cycles(500);
  reg_read(ring_reg(QUEUE_LINE_RING, RING_CONSUMER), data);
  consumed = int'(data[15:0]);
  if (int'(ring_completed[QUEUE_LINE_RING]) != consumed) begin
    fail($sformatf("ring %0d: %0d descriptors consumed but %0d completed after the abort",
                   QUEUE_LINE_RING, consumed, ring_completed[QUEUE_LINE_RING]));
  end
  ring_drops_expected[QUEUE_LINE_RING] += line_jobs.size() - (consumed - first_index);
  while (ring_pending[QUEUE_LINE_RING].size() > 0)
    void'(ring_pending[QUEUE_LINE_RING].pop_back());
  ring_prod[QUEUE_LINE_RING] = consumed;
  reg_write(ring_reg(QUEUE_LINE_RING, RING_PRODUCER), 32'(consumed));
  reg_expect(ring_reg(QUEUE_LINE_RING, RING_DROPS), ring_drops_expected[QUEUE_LINE_RING]);
  $display("[%0d] %s: ring %0d stopped with %0d of %0d jobs consumed, enabling", cycle, test_name,
           QUEUE_LINE_RING, consumed - first_index, line_jobs.size());
  foreach (line_jobs[i]) queue_check_aborted_job(line_jobs[i]);
  if (target != null && (!target.done || target.status_seen != int'(ST_ABORTED))) begin
    fail($sformatf("job %0d, aborted in its unload, completed %0s, expected ABORTED", target.id,
                   target.done ? status_name(8'(target.status_seen)) : "never"));
  end
  enable_ring(QUEUE_LINE_RING);
  wait_jobs(mem_jobs);

  // Both rings after the restart
  select_group(2, job_list, frame_list);
  foreach (job_list[i]) all_jobs.push_back(job_list[i]);
  post_jobs(job_list);
  send_frames(frame_list);
  wait_jobs(job_list);
  queue_stalling = 1'b0;
  while (!u_rx.idle()) wait_cycles(8);
  wait_cycles(200);
  stop_service();
  queue_watching = 1'b0;
  $display("[%0d] %s: write channel held low in %0d stretches, %0d cycles in all", cycle,
           test_name, queue_low_stretches, queue_low_total);
  queue_check_bursts(all_jobs);
  check_ring_counts(QUEUE_LINE_RING);
  check_ring_counts(QUEUE_MEM_RING);
  require_status(ST_OK);
  require_status(ST_ABORTED);
  require_count("cycle with all cores but one at most waiting for or running their unload",
                queue_most_waiting);
endtask

// Cycle limits of this group
function automatic logic [63:0] unload_queue_cycle_limit(input string name);
  case (name)
    "unload_queue_flips", "unload_backpressure": return 64'd200000;
    default: return 64'd300000;
  endcase
endfunction

// Run one test of this group if the name is one of its tests
task automatic run_test_unload_queue(input string name, output bit found);
  found = 1'b1;
  case (name)
    "unload_queue_flips": test_unload_queue_flips();
    "unload_backpressure": test_unload_backpressure();
    default: found = 1'b0;
  endcase
endtask
