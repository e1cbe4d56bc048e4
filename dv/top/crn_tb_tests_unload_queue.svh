// Output queue flip and write back-pressure tests

// Lint sees partly read register words as unused
/* verilator lint_off UNUSEDSIGNAL */

localparam int QUEUE_LINE_RING = 0;
localparam int QUEUE_MEM_RING = 1;
localparam string QUEUE_RAM_PATH = "u_unload.u_out_ram";
localparam int QUEUE_DEPTH = 16;
localparam int QUEUE_WIDTH = 288;
localparam int QUEUE_SLICES = 4;
localparam int QUEUE_SLICE_BITS = 72;
localparam int QUEUE_DATA_BITS = 64;
localparam int QUEUE_SOURCE = 6;
localparam int QUEUE_FLIP_TRIES = 40;
localparam int QUEUE_FATE_WAIT = 200;
localparam int QUEUE_LOG_WAIT = 200;
localparam int QUEUE_LOW_MIN = 100;
localparam int QUEUE_LOW_MAX = 600;
localparam int QUEUE_HIGH_MIN = 20;
localparam int QUEUE_HIGH_MAX = 150;
localparam int QUEUE_B_LATENCY_MIN = 80;
localparam int QUEUE_B_LATENCY_MAX = 400;
localparam int QUEUE_B_GAP_PCT = 50;
localparam int QUEUE_STALL_CYCLES = 24;
localparam int QUEUE_PULSE_CYCLES = 8;
localparam int QUEUE_PHASE_WAIT = 100000;
localparam logic [63:0] QUEUE_NO_RESPONSE = '1;

// Write bursts seen on the bus, each with its address and B response cycles
logic [47:0] queue_burst_addr[$];
int          queue_burst_beats[$];
logic [63:0] queue_burst_aw[$];
logic [63:0] queue_burst_b[$];
int          queue_open[1 << AXI_ID_W][$];
bit          queue_watching = 1'b0;

// Write channel stretches and unload counts
bit          queue_stalling = 1'b0;
bit          queue_hold = 1'b0;
int unsigned queue_low_stretches = 0;
int unsigned queue_low_total = 0;
int unsigned queue_most_waiting = 0;
int unsigned queue_openings = 0;
logic [63:0] queue_decode_ends[$];

// Note every write burst and its B response
task automatic queue_watch_writes();
  queue_watching = 1'b1;
  while (queue_watching) begin
    @(posedge clk);
    if (axi_bvalid && axi_bready) begin
      int id = int'(axi_bid);
      if (queue_open[id].size() == 0) fail($sformatf("B response on ID %0d with no write burst open", id));
      else queue_burst_b[queue_open[id].pop_front()] = cycle;
    end
    if (axi_awvalid && axi_awready) begin
      queue_burst_addr.push_back(axi_awaddr);
      queue_burst_beats.push_back(int'(axi_awlen) + 1);
      queue_burst_aw.push_back(cycle);
      queue_burst_b.push_back(QUEUE_NO_RESPONSE);
      queue_open[int'(axi_awid)].push_back(queue_burst_addr.size() - 1);
    end
  end
endtask

// Hold AWREADY and WREADY low for long random stretches. While a test holds
// the channel itself, the stretches leave it alone.
task automatic queue_stall_writes();
  queue_stalling = 1'b1;
  while (queue_stalling) begin
    int low = $urandom_range(QUEUE_LOW_MAX, QUEUE_LOW_MIN);
    int high = $urandom_range(QUEUE_HIGH_MAX, QUEUE_HIGH_MIN);
    if (queue_hold) begin
      wait_cycles(1);
      continue;
    end
    u_mem.aw_ready_pct = 0;
    u_mem.w_ready_pct = 0;
    queue_low_stretches++;
    for (int k = 0; k < low && !queue_hold && queue_stalling; k++) begin
      wait_cycles(1);
      queue_low_total++;
    end
    if (queue_hold) continue;
    u_mem.aw_ready_pct = 100;
    u_mem.w_ready_pct = 100;
    for (int k = 0; k < high && !queue_hold && queue_stalling; k++) wait_cycles(1);
  end
  u_mem.aw_ready_pct = 100;
  u_mem.w_ready_pct = 100;
endtask

// Hold WREADY low with AWREADY high, so that the write engine takes the
// bursts of several jobs and their beats back up into the unload
function automatic void queue_hold_data();
  queue_hold = 1'b1;
  u_mem.aw_ready_pct = 100;
  u_mem.w_ready_pct = 0;
endfunction

// Count the cycles in which all cores but one at most wait for or run their
// unload, and note each decode end
task automatic queue_watch_cores();
  int ends[4] = '{0, 0, 0, 0};
  while (queue_stalling) begin
    int pending = 0;
    @(posedge clk);
    for (int c = 0; c < NUM_CORES && c < crn_tb_probe_pkg::PROBE_CORES; c++) begin
      if (crn_tb_probe_pkg::done_count[c] > crn_tb_probe_pkg::unload_done_count[c]) pending++;
      if (crn_tb_probe_pkg::done_count[c] != ends[c]) begin
        ends[c] = crn_tb_probe_pkg::done_count[c];
        queue_decode_ends.push_back(cycle);
      end
    end
    if (pending >= NUM_CORES - 1) queue_most_waiting++;
  end
endtask

// Bytes of a job's output area and saved copy area
function automatic int queue_output_span(input tb_job job);
  return int'(job.expect_entry[223:192]);
endfunction

function automatic int queue_save_span(input tb_job job);
  return job.save_addr != 0 && codes.exists(job.code_id) ? codes[job.code_id].nb * 64 : 0;
endfunction

// Job whose output or saved copy area holds an address, null for none
function automatic tb_job queue_area_owner(input logic [47:0] addr, output bit saved);
  saved = 1'b0;
  foreach (jobs[i]) begin
    logic [47:0] output_span = 48'(queue_output_span(jobs[i]));
    logic [47:0] save_span = 48'(queue_save_span(jobs[i]));
    if (addr >= jobs[i].out_addr && addr < jobs[i].out_addr + output_span) return jobs[i];
    if (addr >= jobs[i].save_addr && addr < jobs[i].save_addr + save_span) begin
      saved = 1'b1;
      return jobs[i];
    end
  end
  return null;
endfunction

// Every write burst lands in one job's output or saved copy area or in one
// ring's completion queue, and every burst of a job has its B response before
// the job's completion
function automatic void queue_check_bursts(input tb_job checked[$]);
  int output_beats[int];
  int save_beats[int];
  int outside = 0;
  foreach (queue_burst_addr[i]) begin
    logic [47:0] first = queue_burst_addr[i];
    logic [47:0] last = first + 48'(queue_burst_beats[i] * 32 - 1);
    bit saved;
    tb_job owner = queue_area_owner(first, saved);
    bit queue_slot = 1'b0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      logic [47:0] base = ring_cq_base[r];
      if (base != 0 && first >= base && last < base + 48'((1 << cq_log2[r]) * 32))
        queue_slot = 1'b1;
    end
    if (queue_slot) continue;
    if (owner == null) begin
      if (outside < 4) fail($sformatf("write burst at 0x%012h of %0d beats outside every job area and completion queue",
                                      first, queue_burst_beats[i]));
      outside++;
      continue;
    end
    if (saved) begin
      if (last >= owner.save_addr + 48'(queue_save_span(owner))) begin
        fail($sformatf("job %0d: write burst at 0x%012h of %0d beats runs past its saved copy area",
                       owner.id, first, queue_burst_beats[i]));
      end
      if (save_beats.exists(owner.id)) save_beats[owner.id] += queue_burst_beats[i];
      else save_beats[owner.id] = queue_burst_beats[i];
    end else begin
      if (last >= owner.out_addr + 48'(queue_output_span(owner))) begin
        fail($sformatf("job %0d: write burst at 0x%012h of %0d beats runs past its %0d-byte output area",
                       owner.id, first, queue_burst_beats[i], queue_output_span(owner)));
      end
      if (output_beats.exists(owner.id)) output_beats[owner.id] += queue_burst_beats[i];
      else output_beats[owner.id] = queue_burst_beats[i];
    end
    if (owner.done && (queue_burst_b[i] == QUEUE_NO_RESPONSE || queue_burst_b[i] >= owner.done_cycle))
    begin
      fail($sformatf("job %0d: burst at 0x%012h has no B response before its completion at %0d",
                     owner.id, first, owner.done_cycle));
    end
  end
  if (outside > 0) fail($sformatf("%0d write bursts outside every job area", outside));

  // A job that completes normally writes each beat of its output and saved
  // copy once, and any other job no more than its areas hold
  foreach (checked[i]) begin
    tb_job job = checked[i];
    int output_expected = queue_output_span(job) / 32;
    int save_expected = job.save_data.size();
    int output_seen = output_beats.exists(job.id) ? output_beats[job.id] : 0;
    int save_seen = save_beats.exists(job.id) ? save_beats[job.id] : 0;
    if (!job.done) begin
      if (output_seen + save_seen > 0) fail($sformatf("job %0d: %0d beats written, but it never completed",
                                                      job.id, output_seen + save_seen));
      continue;
    end
    if (job.status_seen <= int'(ST_CRC_ERROR)
        && (output_seen != output_expected || save_seen != save_expected)) begin
      fail($sformatf("job %0d: %0d output and %0d saved copy beats written for %s, expected %0d and %0d",
                     job.id, output_seen, save_seen, status_name(8'(job.status_seen)),
                     output_expected, save_expected));
    end else if (output_seen > output_expected || save_seen > queue_save_span(job) / 32) begin
      fail($sformatf("job %0d: %0d output and %0d saved copy beats written for %s, more than its areas hold",
                     job.id, output_seen, save_seen, status_name(8'(job.status_seen))));
    end
  end
  $display("[%0d] %s: %0d write bursts checked against %0d jobs", cycle, test_name,
           queue_burst_addr.size(), checked.size());
endfunction

// Write bursts of a ring's job areas still waiting for their B response
function automatic int queue_open_writes(input int ring);
  int count = 0;
  foreach (queue_burst_addr[i]) begin
    bit saved;
    tb_job owner = queue_area_owner(queue_burst_addr[i], saved);
    if (owner != null && owner.ring == ring && queue_burst_b[i] == QUEUE_NO_RESPONSE) count++;
  end
  return count;
endfunction

// Bytes of an image that are neither the model's nor zero, and the lines written
function automatic int queue_foreign_bytes(input logic [47:0] addr, input logic [255:0] image[$],
                                           input int lines, output int written);
  int bad = 0;
  written = 0;
  for (int i = 0; i < lines; i++) begin
    logic [47:0] line = addr + 48'(i * 32);
    logic [255:0] seen;
    logic [255:0] model = i < image.size() ? image[i] : '0;
    if (!u_mem.written(line)) continue;
    seen = u_mem.peek(line);
    written++;
    for (int b = 0; b < 32; b++) begin
      if (seen[b*8+:8] != 8'h00 && seen[b*8+:8] != model[b*8+:8]) bad++;
    end
  end
  return bad;
endfunction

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
    $display("[%0d] %s: word %0d read with bit%s %0d%s flipped, core %0d stalled", cycle,
             test_name, address, double_flip ? "s" : "", bits[0],
             double_flip ? $sformatf(" and %0d", bits[1]) : "", core);
    wait_cycles(QUEUE_LOG_WAIT);
    drain_fault_log();
    found = f2_records(kind, -1, -1) > records_before;
  end
  queue_hold = 1'b0;
  u_mem.w_ready_pct = 100;
  $display("[%0d] %s: %s flips of the output queue: %0d words, %0d flipped back unread, %0d overwritten, %0d read, %s record %0s",
           cycle, test_name, double_flip ? "double" : "single", attempt, restored, overwritten,
           read_words.size(), double_flip ? "uncorrectable" : "corrected",
           found ? "made" : "never made");
  if (!found) begin
    fail($sformatf("no %s record of the output queue after %0d flipped words",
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
    fail($sformatf("%0d fault log records in the %s flip phase, expected 1",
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
    if (job_list[i].ring == record.ring && job_list[i].desc_index == record.index)
      return job_list[i];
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
      if (outcomes[0] != clean.size()) fail("a job without the uncorrectable word differs from the model");
      if (named != null) begin
        $display("[%0d] %s: record names job %0d (ring %0d index %0d), completed %s", cycle,
                 test_name, named.id, named.ring, named.desc_index,
                 status_name(8'(named.status_seen)));
      end
    end else if (log_records.size() != first) begin
      fail($sformatf("%0d fault log records in the group after the flips", log_records.size() - first));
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

// Wait with the write data held until an unload of a ring (-1 for any) has
// taken columns and then none for QUEUE_STALL_CYCLES, which means the output
// queue is full. Whenever no unload moves otherwise, the data opens for a few
// cycles to let the held-up one on. Gives -1 when the limit is reached or the
// listed jobs have all completed.
task automatic queue_wait_stall(input int ring, input int limit, input tb_job job_list[$],
                                output int core);
  int taken[4] = '{0, 0, 0, 0};
  int passes[4] = '{0, 0, 0, 0};
  int still[4] = '{0, 0, 0, 0};
  int idle = 0;
  int waited = 0;
  core = -1;
  u_mem.w_ready_pct = 0;
  while (core < 0 && waited < limit && !err_all_done(job_list)) begin
    wait_cycles(1);
    waited++;
    idle++;
    for (int c = 0; c < NUM_CORES && c < crn_tb_probe_pkg::PROBE_CORES; c++) begin
      bit active = crn_tb_probe_pkg::unload_starts[c] > crn_tb_probe_pkg::unload_done_count[c]
          && crn_tb_probe_pkg::columns_taken[c] > 0;
      if (crn_tb_probe_pkg::columns_taken[c] != taken[c]
          || crn_tb_probe_pkg::unload_starts[c] != passes[c]) begin
        still[c] = 0;
        idle = 0;
      end else begin
        still[c]++;
      end
      taken[c] = crn_tb_probe_pkg::columns_taken[c];
      passes[c] = crn_tb_probe_pkg::unload_starts[c];
      if (active && still[c] >= QUEUE_STALL_CYCLES
          && (ring < 0 || crn_tb_probe_pkg::core_ring[c] == ring))
        core = c;
    end

    // Let the held-up unload of another job move on
    if (core < 0 && idle >= QUEUE_STALL_CYCLES) begin
      u_mem.w_ready_pct = 100;
      wait_cycles(QUEUE_PULSE_CYCLES);
      u_mem.w_ready_pct = 0;
      waited += QUEUE_PULSE_CYCLES;
      idle = 0;
      queue_openings++;
    end
  end
endtask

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
  if (open_writes != 0) fail($sformatf("ring %0d reports STOPPED with %0d output writes of its jobs open",
                                       QUEUE_LINE_RING, open_writes));
  if (data[4] || data[13:8] != 0) fail($sformatf("ring %0d STATUS %08h after the abort, expected no DMA error and no job in flight",
                                                 QUEUE_LINE_RING, data));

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
    fail($sformatf("job %0d, aborted in its unload, completed %s, expected ABORTED", target.id,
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
  require_count("cycle with three or more cores waiting for or running their unload",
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
