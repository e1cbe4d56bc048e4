// Descriptor wait and unload fault tests

// Lint sees partly read register words as unused
/* verilator lint_off UNUSEDSIGNAL */

task automatic load_record_unload(input string key, input int fd, output bit handled);
  int got;
  int job;
  int column;
  int count;
  int unsigned corrected;
  int unsigned erased;
  int unsigned corrected_list[$];
  int unsigned erased_list[$];
  handled = 1'b1;
  case (key)
    "uslice": begin
      // Read into locals, because associative array elements do not take
      // $fscanf results
      got = $fscanf(fd, "%d %d %d", job, column, count);
      for (int i = 0; i < count; i++) begin
        got = $fscanf(fd, "%d %d", corrected, erased);
        corrected_list.push_back(corrected);
        erased_list.push_back(erased);
      end
      uslice_column[job] = column;
      uslice_corrected[job] = corrected_list;
      uslice_erased[job] = erased_list;
    end
    default: handled = 1'b0;
  endcase
endtask

// Bursts on the bus that touch an address range and have not ended
function automatic int open_reads_in(input logic [47:0] lo, input logic [47:0] hi);
  int count = 0;
  for (int id = 0; id < 16; id++) begin
    foreach (read_open[id][i]) begin
      read_burst_t burst = read_log[read_open[id][i]];
      if (burst.addr <= hi && burst.addr + 48'(burst.beats * 32) > lo) count++;
    end
  end
  return count;
endfunction

// Latest burst that reads an address, -1 for none
function automatic int read_at(input logic [47:0] addr);
  for (int i = read_log.size() - 1; i >= 0; i--) begin
    if (read_log[i].addr <= addr && read_log[i].addr + 48'(read_log[i].beats * 32) > addr) return i;
  end
  return -1;
endfunction

// Memory frame bytes of an RX_MEM job
function automatic int frame_bytes(input tb_job job);
  return codes[job.code_id].nb * 64;
endfunction

// Line frame descriptor wait against 2L + 80 at three read latencies
//
// Each frame is presented right after its descriptor is posted, so it waits
// for the descriptor read. Frames go one at a time, so no frame waits for a
// core buffer. L is the longest time from AR handshake to RLAST handshake
// over every read burst of the latency step, its worst-case trials included,
// as the memory model measures it at its port.
task automatic test_desc_wait();
  tb_job job_list[$];
  tb_frame frame_list[$];
  int unsigned run_longest = 0;
  bring_up();
  axi_fast();
  u_mem.rd_lat_min = DESC_WAIT_LATENCY[0];
  u_mem.rd_lat_max = DESC_WAIT_LATENCY[0];
  u_rx.frame_gap_pct = 0;
  select_group(0, job_list, frame_list);
  setup_rings_for(job_list, 4, 4);
  setup_ring(1, int'(RING_RX_MEM), 4, 4);
  setup_ring(2, int'(RING_RX_LINE), 4, 4);
  start_service();
  for (int step = 0; step < DESC_WAIT_STEPS; step++) begin
    int latency = DESC_WAIT_LATENCY[step];
    int single_longest = 0;
    int worst_longest;
    int unloaded;
    int bound;
    int unsigned bursts_before = u_mem.read_bursts;
    select_group(step, job_list, frame_list);
    u_mem.rd_lat_min = latency;
    u_mem.rd_lat_max = latency;
    u_mem.longest_read = 0;
    line_waits.delete();

    // Single frames at offsets from their PRODUCER write
    for (int i = 0; i < job_list.size() - 2; i++) begin
      tb_job single[$];
      tb_frame frame[$];
      int offsets[4] = '{0, 1, latency / 2, latency};
      single.push_back(job_list[i]);
      frame.push_back(frame_list[i]);
      post_jobs(single);
      wait_cycles(offsets[i % 4]);
      send_frames(frame);
      wait_jobs(single);
    end

    // Two descriptors in one PRODUCER write, their frames back to back
    begin
      tb_job pair[$];
      tb_frame frames_of_pair[$];
      for (int i = job_list.size() - 2; i < job_list.size(); i++) begin
        pair.push_back(job_list[i]);
        frames_of_pair.push_back(frame_list[i]);
      end
      post_jobs(pair);
      send_frames(frames_of_pair);
      wait_jobs(pair);
    end
    while (!u_rx.idle()) wait_cycles(8);
    foreach (line_waits[i]) if (line_waits[i] > single_longest) single_longest = line_waits[i];
    unloaded = int'(u_mem.longest_read);
    $display("[%0d] %s: read latency %0d set: longest descriptor wait %0d cycles over %0d single frames, unloaded latency %0d cycles (AR to last beat)",
             cycle, test_name, latency, single_longest, line_waits.size(), unloaded);
    if (line_waits.size() != job_list.size()) begin
      fail($sformatf("%0d frame waits measured at latency %0d, expected %0d", line_waits.size(),
                     latency, job_list.size()));
    end

    // Worst case, then the bound with L over every read burst of the step
    desc_wait_worst(step, worst_longest);
    if (u_mem.reads_outstanding() != 0) begin
      fail($sformatf("%0d read bursts still open when L was taken at latency %0d",
                     u_mem.reads_outstanding(), latency));
    end
    bound = 2 * int'(u_mem.longest_read) + 80;
    if (u_mem.longest_read > run_longest) run_longest = u_mem.longest_read;
    $display("[%0d] %s: figure: read latency %0d set: L %0d over the step's %0d read bursts, bound 2L + 80 = %0d; longest descriptor wait %0d cycles (%0d for single frames, %0d in the worst case); unloaded latency %0d cycles, figure only",
             cycle, test_name, latency, u_mem.longest_read, u_mem.read_bursts - bursts_before,
             bound, single_longest > worst_longest ? single_longest : worst_longest,
             single_longest, worst_longest, unloaded);
    if (single_longest > bound || worst_longest > bound) begin
      fail($sformatf("a line frame waited %0d cycles for its descriptor at read latency %0d, L %0d, bound %0d",
                     single_longest > worst_longest ? single_longest : worst_longest, latency,
                     u_mem.longest_read, bound));
    end
  end
  $display("[%0d] %s: L over every read burst of the run %0d cycles, each step checked with its own",
           cycle, test_name, run_longest);
  stop_service();
  for (int r = 0; r < 3; r++) check_ring_counts(r);
  require_status(ST_OK);
  require_status(ST_LENGTH_ERROR);
endtask

// Worst case of the bound: the descriptor read queued behind a full read
// channel of memory frame and first-copy reads
//
// Each trial waits for frame reads on the bus, sends a two-beat combined frame
// whose first copy is read in full and discarded, and posts the next line
// descriptor only once the first-copy reads are out. Memory serves bursts
// oldest first, so the descriptor's data comes after all of them.
task automatic desc_wait_worst(input int step, output int longest_wait);
  tb_job job_list[$];
  tb_frame frame_list[$];
  tb_job memory_jobs[$];
  tb_job copy_jobs[$];
  tb_job line_jobs[$];
  tb_frame copy_frames[$];
  tb_frame line_frames[$];
  int latency = DESC_WAIT_LATENCY[step];
  longest_wait = 0;
  select_group(DESC_WAIT_STEPS + step, job_list, frame_list);
  foreach (job_list[i]) begin
    if (job_list[i].kind == int'(RING_RX_MEM)) memory_jobs.push_back(job_list[i]);
    else if (job_list[i].ring == 2) copy_jobs.push_back(job_list[i]);
    else line_jobs.push_back(job_list[i]);
  end
  foreach (frame_list[i]) begin
    if (frame_list[i].ring == 2) copy_frames.push_back(frame_list[i]);
    else line_frames.push_back(frame_list[i]);
  end
  if (copy_jobs.size() != DESC_WAIT_TRIALS || line_jobs.size() != DESC_WAIT_TRIALS
      || memory_jobs.size() != DESC_WAIT_TRIALS * DESC_WAIT_MEM_JOBS) begin
    fail($sformatf("worst case vectors of step %0d: %0d line, %0d combined, %0d memory jobs", step,
                   line_jobs.size(), copy_jobs.size(), memory_jobs.size()));
    return;
  end
  u_mem.r_oldest_first = 1'b1;
  read_log.delete();
  read_log_on = 1'b1;

  for (int trial = 0; trial < DESC_WAIT_TRIALS; trial++) begin
    tb_job batch[$];
    tb_job single[$];
    tb_frame frame[$];
    tb_job line_job = line_jobs[trial];
    tb_job copy_job = copy_jobs[trial];
    logic [47:0] copy_lo = copy_job.desc[175:128];
    logic [47:0] copy_hi = copy_lo + 48'(codes[copy_job.code_id].nb * 64 - 1);
    logic [47:0] slot;
    int slot_offset;
    int frame_reads = 0;
    int copy_reads = 0;
    int waited = 0;
    int descriptor;
    int frame_wait;

    // Memory frames reading and the combined job's descriptor fetched
    for (int i = 0; i < DESC_WAIT_MEM_JOBS; i++) batch.push_back(memory_jobs[trial * DESC_WAIT_MEM_JOBS + i]);
    batch.push_back(copy_job);
    post_jobs(batch);
    while (frame_reads < DESC_WAIT_FRAME_BURSTS && waited < PROBE_WAIT_LIMIT) begin
      frame_reads = 0;
      for (int i = 0; i < DESC_WAIT_MEM_JOBS; i++) begin
        tb_job job = batch[i];
        frame_reads += open_reads_in(job.desc[175:128], job.desc[175:128] + 48'(frame_bytes(job) - 1));
      end
      wait_cycles(1);
      waited++;
    end

    // Short combined frame, then the line descriptor behind its first-copy reads
    frame.push_back(copy_frames[trial]);
    send_frames(frame);
    waited = 0;
    while (open_reads_in(copy_lo, copy_hi) < DESC_WAIT_COPY_BURSTS && waited < PROBE_WAIT_LIMIT) begin
      wait_cycles(1);
      waited++;
    end
    copy_reads = open_reads_in(copy_lo, copy_hi);
    frame_reads = 0;
    for (int i = 0; i < DESC_WAIT_MEM_JOBS; i++) begin
      tb_job job = batch[i];
      frame_reads += open_reads_in(job.desc[175:128], job.desc[175:128] + 48'(frame_bytes(job) - 1));
    end
    single.push_back(line_job);
    frame.delete();
    frame.push_back(line_frames[trial]);
    post_jobs(single);
    send_frames(frame);
    wait_jobs(single);
    wait_jobs(batch);
    while (!u_rx.idle()) wait_cycles(8);
    wait_cycles(64);

    // The line frame is the last one sent, so its wait is the last measured
    frame_wait = int'(line_waits[$]);
    if (frame_wait > longest_wait) longest_wait = frame_wait;
    slot_offset = line_job.desc_index % (1 << ring_log2[0]) * 32;
    slot = ring_desc_base[0] + 48'(slot_offset);
    descriptor = read_at(slot);
    if (descriptor < 0 || !read_log[descriptor].done) begin
      fail($sformatf("no descriptor read of job %0d seen", line_job.id));
    end else begin
      $display("[%0d] %s: worst case at read latency %0d, trial %0d: %0d frame and %0d first-copy bursts open when the descriptor was posted, its read had %0d bursts ahead on the bus and took %0d cycles from AR to last beat, frame wait %0d cycles",
               cycle, test_name, latency, trial, frame_reads, copy_reads,
               read_log[descriptor].ahead,
               read_log[descriptor].last_cycle - read_log[descriptor].ar_cycle, frame_wait);
    end
    if (copy_reads < DESC_WAIT_COPY_BURSTS) begin
      fail($sformatf("only %0d first-copy bursts open at the descriptor post, expected %0d", copy_reads,
                     DESC_WAIT_COPY_BURSTS));
    end
    if (frame_reads == 0) fail("no memory frame burst open at the descriptor post");
  end
  read_log_on = 1'b0;
  u_mem.r_oldest_first = 1'b0;
  $display("[%0d] %s: worst case at read latency %0d: longest descriptor wait %0d cycles over %0d trials",
           cycle, test_name, latency, longest_wait, DESC_WAIT_TRIALS);
endtask

// Channel store wrapper of one buffer of a core. Each buffer is a wrapper of
// its own, addressed by column.
function automatic int chan_wrapper(input int core, input int buffer);
  foreach (ram_wrappers[RAM_CHAN][i]) begin
    int wrapper = ram_wrappers[RAM_CHAN][i];
    if (wrapper_core[wrapper] == core && wrapper_buffer[wrapper] == buffer) return wrapper;
  end
  return -1;
endfunction

// Start record of a job, waiting for it
task automatic wait_start(input tb_job job, output int core, output int buffer);
  int waited = 0;
  core = -1;
  buffer = -1;
  while (core < 0 && waited < PROBE_WAIT_LIMIT) begin
    foreach (crn_tb_probe_pkg::starts[i]) begin
      if (crn_tb_probe_pkg::starts[i].ring == job.ring
          && crn_tb_probe_pkg::starts[i].index == job.desc_index) begin
        core = crn_tb_probe_pkg::starts[i].core;
        buffer = crn_tb_probe_pkg::starts[i].buffer;
      end
    end
    @(posedge clk);
    waited++;
  end
  if (core < 0) fail($sformatf("job %0d never started on a core", job.id));
endtask

// Fault log records of a job by kind
function automatic int records_of(input tb_job job, input fault_kind_e kind);
  int count = 0;
  foreach (log_records[i]) begin
    if (log_records[i].kind == kind && log_records[i].ring == job.ring
        && log_records[i].index == job.desc_index) count++;
  end
  return count;
endfunction

// Flip a bit of the last column word of a job's channel buffer at a stream event
//
// save 0 flips once the decode has ended, before the unload reads the column.
// save 1 flips once the unload's first pass has taken every column, before
// the save pass reads it again.
task automatic flip_for_unload(input tb_job job, input bit save, output flip_record_t record);
  int core;
  int buffer;
  int column = codes[job.code_id].nb - 1;
  int address;
  int wrapper;
  int decodes_before;
  int passes_before;
  bit reached = 1'b0;
  wait_start(job, core, buffer);
  if (core < 0) return;
  decodes_before = crn_tb_probe_pkg::done_count[core];
  passes_before = crn_tb_probe_pkg::unload_starts[core];
  wrapper = chan_wrapper(core, buffer);
  if (wrapper < 0) begin
    fail($sformatf("no channel store wrapper of core %0d buffer %0d", core, buffer));
    return;
  end
  address = column;
  $display("[%0d] %s: core %0d channel store %s, %0d x %0d", cycle, test_name, core,
           crn_macro_pkg::wrappers[wrapper].path, crn_macro_pkg::wrappers[wrapper].depth,
           crn_macro_pkg::wrappers[wrapper].width);

  // Wait for the stream event, one cycle at a time
  for (int waited = 0; waited < PROBE_WAIT_LIMIT && !reached; waited++) begin
    @(posedge clk);
    if (!save) reached = crn_tb_probe_pkg::done_count[core] > decodes_before;
    else reached = crn_tb_probe_pkg::unload_starts[core] == passes_before + 1
        && crn_tb_probe_pkg::columns_taken[core] >= column + 1;
  end
  if (!reached) begin
    fail($sformatf("job %0d: core %0d never reached the %s", job.id, core,
                   save ? "end of the unload's first pass" : "end of the decode"));
    return;
  end
  $display("[%0d] %s: job %0d on core %0d buffer %0d, unload passes %0d, columns taken %0d, flipping column %0d at address %0d of %s",
           cycle, test_name, job.id, core, buffer, crn_tb_probe_pkg::unload_starts[core],
           crn_tb_probe_pkg::columns_taken[core], column, address,
           crn_macro_pkg::wrappers[wrapper].path);
  if (crn_tb_probe_pkg::unload_starts[core] - passes_before != (save ? 1 : 0)) begin
    fail($sformatf("job %0d: %0d unload passes started before the flip, expected %0d", job.id,
                   crn_tb_probe_pkg::unload_starts[core] - passes_before, save ? 1 : 0));
  end
  force_flip(wrapper, address, flip_bit_of(wrapper), 20000, record);
  $display("[%0d] %s: flipped word %s, unload passes %0d", cycle, test_name,
           record.fate == FATE_READ ? "read" : record.fate == FATE_OVERWRITTEN ? "overwritten"
                                                                             : "never read",
           crn_tb_probe_pkg::unload_starts[core] - passes_before);
  if (record.fate != FATE_READ) begin
    fail($sformatf("job %0d: flipped channel word not read (fate %0d)", job.id, record.fate));
  end
endtask

// One faulted job and a clean one after it, checked against the model and the log
task automatic test_unload_fault(input bit save);
  tb_job job_list[$];
  tb_frame frame_list[$];
  tb_job job;
  flip_record_t record;
  logic [255:0] expected;
  logic [255:0] mask;
  logic [31:0] data;
  bring_up();
  axi_fast();
  classify_macros();
  crn_tb_probe_pkg::clear();
  select_group(0, job_list, frame_list);
  job = job_list[job_list.size() - 1];
  job.defer_check = 1'b1;
  setup_ring(1, int'(RING_RX_MEM), 4, 4);
  start_service();
  post_jobs(job_list);
  flip_for_unload(job, save, record);
  wait_jobs(job_list);
  drain_fault_log();
  foreach (log_records[i]) $display("[%0d] %s: log %s", cycle, test_name, log_text(log_records[i]));

  // Completion as the model gives it; a read after the decode changes no decision
  expected = job.expect_entry;
  mask = job.expect_mask;
  expected[79:64] = 16'(job.desc_index);
  expected[82:80] = 3'(job.ring);
  expected[27:20] = job.generation;
  mask[31] = 1'b0;
  if (!save) begin
    // The unload erases the lanes of the flipped slice for the counts
    // (interface specification, Faults and recovery): the entry must carry the model's
    // corrected and erased counts of one slice of the flipped column. The
    // slice that a bit of the wrapper word belongs to is not specified, so
    // every slice of the column is a candidate.
    int hits = 0;
    string slices = "";
    string model_pairs = "";
    logic [31:0] corrected = job.entry_seen[159:128];
    logic [31:0] erased = job.entry_seen[191:160];
    $display("[%0d] %s: corrected bits %0d, erasures %0d; the model without the error gives %0d and %0d",
             cycle, test_name, corrected, erased, expected[159:128], expected[191:160]);
    if (!uslice_column.exists(job.id) || uslice_column[job.id] != codes[job.code_id].nb - 1) begin
      fail($sformatf("job %0d: no model counts for the slices of column %0d in the vectors",
                     job.id, codes[job.code_id].nb - 1));
    end else begin
      foreach (uslice_corrected[job.id][s]) begin
        model_pairs = {model_pairs, $sformatf(" %0d:%0d/%0d", s, uslice_corrected[job.id][s],
                                              uslice_erased[job.id][s])};
        if (corrected == uslice_corrected[job.id][s] && erased == uslice_erased[job.id][s]) begin
          hits++;
          slices = {slices, $sformatf(" %0d", s)};
        end
      end
      $display("[%0d] %s: model corrected/erased with slice S of column %0d erased by the unload (S:corrected/erased):%s; flipped bit %0d of the %0d-bit word; the entry matches slice%s",
               cycle, test_name, uslice_column[job.id], model_pairs, record.bit_index,
               crn_macro_pkg::wrappers[record.wrapper].width, hits == 0 ? "s: none" : slices);
      if (hits == 0) begin
        fail($sformatf("job %0d: channel parity error found by the unload, completion has corrected bits %0d and erasures %0d, the model gives one of (slice:corrected/erased)%s",
                       job.id, corrected, erased, model_pairs));
      end
    end
    mask[191:128] = '0;
  end
  if (((job.entry_seen ^ expected) & mask) != 0) begin
    fail($sformatf("job %0d: completion %s differs from the model's %s", job.id,
                   status_name(job.entry_seen[7:0]), status_name(expected[7:0])));
    $display("    seen     %064h", job.entry_seen);
    $display("    expected %064h", expected);
    $display("    mask     %064h", mask);
  end
  check_image("output", job, job.out_addr, job.out_data, job.done_cycle);

  // The log names the job once, as a channel parity event, and no core fault
  if (records_of(job, FK_CHAN_PARITY) != 1) begin
    fail($sformatf("ring %0d job %0d index %0d: %0d channel parity records name the job, expected 1",
                   job.ring, job.id, job.desc_index, records_of(job, FK_CHAN_PARITY)));
    foreach (log_records[i]) begin
      if (log_records[i].kind == FK_CHAN_PARITY) begin
        $display("    channel parity record: ring %0d index %0d core %0d address %0d",
                 log_records[i].ring, log_records[i].index, log_records[i].core,
                 log_records[i].address);
      end
    end
  end
  if (records_of(job, FK_PARITY) + records_of(job, FK_WATCHDOG) != 0) begin
    fail($sformatf("job %0d: core fault logged for a channel store error", job.id));
  end
  reg_read(REG_CORE_FAULTS, data);
  if (data != 0) fail($sformatf("CORE_FAULTS 0x%08h after a channel parity error", data));
  if (save) check_saved_copy(job);

  // The ring keeps running
  select_group(1, job_list, frame_list);
  post_jobs(job_list);
  wait_jobs(job_list);
  stop_service();
  check_ring_counts(1);
endtask

// Saved copy: the model's copy with the lanes of the flipped slice erased
function automatic void check_saved_copy(input tb_job job);
  tb_code code = codes[job.code_id];
  int column = code.nb - 1;
  int changed = 0;
  int first = -1;
  int last = -1;
  int erased = 0;
  for (int c = 0; c < code.nb; c++) begin
    logic [255:0] hard = u_mem.peek(job.save_addr + 48'(c * 64));
    logic [255:0] erase = u_mem.peek(job.save_addr + 48'(c * 64 + 32));
    logic [255:0] model_hard = job.save_data[2 * c];
    logic [255:0] model_erase = job.save_data[2 * c + 1];
    for (int lane = 0; lane < code.z; lane++) begin
      if (hard[lane] !== model_hard[lane] || erase[lane] !== model_erase[lane]) begin
        if (c != column) begin
          fail($sformatf("job %0d saved copy: column %0d lane %0d differs from the model", job.id,
                         c, lane));
          return;
        end
        changed++;
        if (first < 0) first = lane;
        last = lane;
      end
    end
  end
  if (changed == 0) begin
    fail($sformatf("job %0d saved copy equals the model, the flipped slice is not erased", job.id));
    return;
  end

  // Every lane of one aligned group of 32 erased
  if (first / 32 != last / 32) begin
    fail($sformatf("job %0d saved copy: lanes %0d to %0d differ, more than one 64-bit slice",
                   job.id, first, last));
    return;
  end
  begin
    logic [255:0] erase = u_mem.peek(job.save_addr + 48'(column * 64 + 32));
    for (int lane = first / 32 * 32; lane < first / 32 * 32 + 32 && lane < code.z; lane++) begin
      if (erase[lane]) erased++;
    end
    $display("[%0d] %s: saved column %0d: %0d lanes differ from the model in lanes %0d to %0d, %0d of that slice's lanes erased",
             cycle, test_name, column, changed, first / 32 * 32, first / 32 * 32 + 31, erased);
    if (erased != 32) fail($sformatf("job %0d saved copy: %0d of 32 lanes of the flipped slice erased",
                                     job.id, erased));
  end
endfunction

// Run one test of this group if the name is one of its tests
task automatic run_test_unload(input string name, output bit found);
  found = 1'b1;
  case (name)
    "desc_wait": test_desc_wait();
    "unload_fault": test_unload_fault(1'b0);
    "save_fault": test_unload_fault(1'b1);
    default: found = 1'b0;
  endcase
endtask
