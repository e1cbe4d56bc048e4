// Return buffer, write error and descriptor fetch tests

// Lint sees partly read register words as unused
/* verilator lint_off UNUSEDSIGNAL */

localparam int ERR_LINE_RING = 0;
localparam int ERR_MEM_RING = 1;
localparam int ERR_TX_RING = 4;
localparam int ERR_HOLD_RING = 2;
localparam int ERR_SLICES = 4;
localparam int ERR_FLIP_TRIES = 150;
localparam int ERR_FATE_WAIT = 400;
localparam int ERR_LOG_WAIT = 200;
localparam int ERR_FAIL_INDEX = 3;
localparam int ERR_FETCH_DELAY = 4000;
localparam int ERR_STOP_LIMIT = 100000;
localparam int ERR_STEADY_CYCLES = 2000;
localparam int ERR_FETCH_SETTLE = 500;

// Every listed job has completed
function automatic bit err_all_done(input tb_job job_list[$]);
  foreach (job_list[i]) if (!job_list[i].done) return 1'b0;
  return 1'b1;
endfunction

// A flipped word that no access has reached yet
function automatic bit err_untouched(input flip_record_t records[$]);
  foreach (records[i]) begin
    if (records[i].watch >= 0 && crn_macro_pkg::watches[records[i].watch].state == FATE_UNTOUCHED)
      return 1'b1;
  end
  return 1'b0;
endfunction

// Find the read engine's return buffer of one client
function automatic int err_read_buffer(input rd_client_e client);
  int wrapper = f2_dma_wrapper($sformatf("u_dma_rd.g_client[%0d].u_buf", int'(client)));
  if (wrapper < 0) begin
    fail($sformatf("no single return buffer of read client %0d in the wrapper registry",
                   int'(client)));
  end else begin
    $display("[%0d] %s: return buffer %s, %0d words of %0d bits", cycle, test_name,
             crn_macro_pkg::wrappers[wrapper].path, crn_macro_pkg::wrappers[wrapper].depth,
             crn_macro_pkg::wrappers[wrapper].width);
  end
  return wrapper;
endfunction

// Flip one word of a buffer at a time, one bit or two bits of one 64-bit
// slice, until the fault log holds a new record of the kind that the flip
// makes, or the jobs have all completed.
//
// A word that no access reaches within ERR_FATE_WAIT cycles is flipped back,
// so that no corrupted word is left behind once the record has appeared. The
// test then knows that exactly one flipped word was read. A word that was
// overwritten has just taken a new beat, so it is flipped once more at once,
// because that beat is usually still waiting to be read.
task automatic err_flip_buffer(input int wrapper, input bit double_flip, input tb_job job_list[$],
                               output bit found);
  logic [3:0] kind = double_flip ? FK_RAM_UNCORR : FK_RAM_CORRECTED;
  int depth = crn_macro_pkg::wrappers[wrapper].depth;
  int records_before;
  int attempt;
  int restored = 0;
  int overwritten = 0;
  int again = -1;
  found = 1'b0;
  drain_fault_log();
  records_before = f2_records(kind, -1, -1);
  for (attempt = 0; attempt < ERR_FLIP_TRIES && !found && !err_all_done(job_list); attempt++)
      begin
    int address = again >= 0 ? again : $urandom_range(depth - 1);
    int slice = $urandom_range(ERR_SLICES - 1);
    int bits[$];
    flip_record_t records[$];
    int waited = 0;
    bits.push_back(slice * F2_SLICE_BITS + $urandom_range(F2_SLICE_BITS - 1));
    if (double_flip) begin
      bits.push_back(slice * F2_SLICE_BITS
                     + (bits[0] % F2_SLICE_BITS + 1 + $urandom_range(F2_SLICE_BITS - 2))
                     % F2_SLICE_BITS);
    end
    foreach (bits[i]) begin
      flip_record_t record;
      request_flip(wrapper, address, bits[i], record);
      flips.push_back(record);
      records.push_back(record);
    end
    if (records[0].watch < 0) break;

    // Wait for the word's next access
    while (err_untouched(records) && waited < ERR_FATE_WAIT) begin
      wait_cycles(1);
      waited++;
    end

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
      again = -1;
      continue;
    end

    // Only a word read while corrupted can make a record
    if (crn_macro_pkg::watches[records[0].watch].state == FATE_OVERWRITTEN) begin
      overwritten++;
      again = again < 0 ? address : -1;
      continue;
    end
    again = -1;
    wait_cycles(ERR_LOG_WAIT);
    drain_fault_log();
    found = f2_records(kind, -1, -1) > records_before;
  end
  $display("[%0d] %s: %s flips of %s: %0d words, %0d flipped back unread, %0d overwritten, %s record %0s",
           cycle, test_name, double_flip ? "double" : "single",
           crn_macro_pkg::wrappers[wrapper].path, attempt, restored, overwritten,
           double_flip ? "uncorrectable" : "corrected", found ? "made" : "never made");
  if (!found) begin
    fail($sformatf("no %s record of %s after %0d flipped words",
                   double_flip ? "uncorrectable" : "corrected",
                   crn_macro_pkg::wrappers[wrapper].path, attempt));
  end
endtask

// Check the shared RAM records logged from a record index on: the expected
// number of uncorrectable ones, at least one corrected one when asked, and
// every one with source MEM_DMA
function automatic void err_check_records(input int first, input int uncorrectable,
                                          input bit corrected);
  int seen[2] = '{0, 0};
  for (int i = first; i < log_records.size(); i++) begin
    log_record_t record = log_records[i];
    if (record.kind == FK_PARITY || record.kind == FK_WATCHDOG || record.kind == FK_CHAN_PARITY)
    begin
      fail($sformatf("core fault logged for a DMA buffer flip: %s", log_text(record)));
      continue;
    end
    if (record.kind != FK_RAM_CORRECTED && record.kind != FK_RAM_UNCORR) begin
      fail($sformatf("unexpected record: %s", log_text(record)));
      continue;
    end
    seen[record.kind == FK_RAM_UNCORR]++;
    if (record.source != MEM_DMA) begin
      fail($sformatf("buffer record with memory or source %0d, expected %0d (MEM_DMA): %s",
                     record.source, int'(MEM_DMA), log_text(record)));
    end
  end
  $display("[%0d] %s: %0d corrected and %0d uncorrectable buffer records", cycle, test_name,
           seen[0], seen[1]);
  if (seen[1] != uncorrectable) begin
    fail($sformatf("%0d uncorrectable buffer records, expected %0d", seen[1], uncorrectable));
  end
  if (corrected && seen[0] == 0) fail("no corrected buffer record");
endfunction

// Check the deferred jobs of a double flip phase: exactly one completes with
// ECC_ERROR, and every other one matches the model
task automatic err_check_flipped(input tb_job job_list[$], input bit transmit);
  tb_job clean[$];
  int outcomes[4];
  int hit = 0;
  foreach (job_list[i]) begin
    tb_job job = job_list[i];
    if (!job.done || job.status_seen != int'(ST_ECC_ERROR)) begin
      clean.push_back(job);
      continue;
    end
    hit++;
    $display("[%0d] %s: job %0d index %0d completed ECC_ERROR", cycle, test_name, job.id,
             job.desc_index);
    if (transmit) begin
      // A TX job keeps the generation of the code it took
      logic [255:0] expected = job.expect_entry;
      logic [255:0] mask = job.expect_mask;
      expected[7:0] = ST_ECC_ERROR;
      expected[27:20] = job.generation;
      expected[79:64] = 16'(job.desc_index);
      expected[82:80] = 3'(job.ring);
      mask[31] = 1'b0;
      if (((job.entry_seen ^ expected) & mask) != 0) begin
        fail($sformatf("TX job %0d: ECC_ERROR entry differs", job.id));
        $display("    seen     %064h", job.entry_seen);
        $display("    expected %064h", expected);
      end
    end else begin
      f2_check_undecoded(job, ST_ECC_ERROR);
      if (u_mem.written(job.out_addr)) fail($sformatf("job %0d: output written for ECC_ERROR",
                                                      job.id));
    end
  end
  check_faulted_jobs(clean, outcomes);
  if (outcomes[0] != clean.size()) fail("a job without ECC_ERROR differs from the model");
  if (hit != 1) fail($sformatf("%0d jobs completed ECC_ERROR, expected 1", hit));
endtask

// Single then double flips of one read client's return buffer during one
// group of jobs each, then a group that runs clean
task automatic err_buffer_phases(input rd_client_e client, input bit transmit);
  tb_job job_list[$];
  tb_frame frame_list[$];
  int buffer;
  int first;
  bit found;
  classify_macros();
  buffer = err_read_buffer(client);
  if (buffer < 0) return;
  start_service();
  for (int group = 0; group < 3; group++) begin
    select_group(group, job_list, frame_list);
    if (group == 1) defer_jobs(job_list);
    drain_fault_log();
    first = log_records.size();

    // Read data with long gaps keeps each burst's beats in the buffer longer
    u_mem.r_gap_pct = group < 2 ? 90 : 0;
    post_jobs(job_list);
    fork
      send_frames(frame_list);
    join_none
    if (group < 2) err_flip_buffer(buffer, group == 1, job_list, found);
    finish_group(job_list);
    drain_fault_log();
    for (int i = first; i < log_records.size(); i++) begin
      $display("[%0d] %s: record %0d %s", cycle, test_name, i, log_text(log_records[i]));
    end
    case (group)
      0: err_check_records(first, 0, 1'b1);
      1: begin
        err_check_records(first, 1, 1'b0);
        err_check_flipped(job_list, transmit);
      end
      default: err_check_records(first, 0, 1'b0);
    endcase
    $display("[%0d] %s: group %0d done, %0d jobs", cycle, test_name, group, job_list.size());
  end
  stop_service();
endtask

// Uncorrectable and corrected words in the first-copy return buffer
task automatic test_first_copy_flips();
  bring_up();
  axi_fast();
  setup_ring(ERR_LINE_RING, int'(RING_RX_LINE), 6, 6);
  err_buffer_phases(RD_ARQ, 1'b0);
  while (!u_rx.idle()) wait_cycles(8);
  check_ring_counts(ERR_LINE_RING);
  require_status(ST_ECC_ERROR);
  require_status(ST_OK);
endtask

// Uncorrectable and corrected words in the payload return buffer
task automatic test_tx_payload_flips();
  bring_up_tx();
  axi_fast();
  setup_ring(ERR_TX_RING, TX_KIND, 6, 6);
  err_buffer_phases(RD_PAYLOAD, 1'b1);
  check_ring_counts(ERR_TX_RING);
  finish_tx_checks();
  $display("[%0d] %s: %0d TX frames cut, %0d TX jobs ended without a beat", cycle, test_name,
           tx_cut_frames, tx_silent_ends);
  require_status(ST_ECC_ERROR);
  require_status(ST_OK);
endtask

// Output writes answered SLVERR or DECERR on line and RX_MEM jobs
task automatic test_write_error_bytes();
  tb_job job_list[$];
  tb_frame frame_list[$];
  int failed = 0;
  int saved = 0;
  bring_up();
  select_group(0, job_list, frame_list);
  setup_rings_for(job_list, 5, 5);
  start_service();
  fork
    post_jobs(job_list);
    begin
      wait_cycles(64);
      send_frames(frame_list);
    end
  join
  finish_group(job_list);
  stop_service();

  // The entries were compared with the model as they came; check the order of
  // each failed job's B response and its saved copy here
  foreach (job_list[i]) begin
    tb_job job = job_list[i];
    if (job.expect_entry[7:0] != ST_DMA_WRITE_ERROR) continue;
    failed++;
    $display("[%0d] %s: ring %0d index %0d %s, %0d iterations, %0d bytes", cycle, test_name,
             job.ring, job.desc_index, status_name(job.entry_seen[7:0]), job.entry_seen[15:8],
             job.entry_seen[223:192]);
    if (!u_mem.has_b(job.out_addr + 48'(job.expect_entry[223:192] - 1))) begin
      fail($sformatf("job %0d: no B response of its last output line", job.id));
    end else if (u_mem.b_cycle(job.out_addr + 48'(job.expect_entry[223:192] - 1))
                 >= job.done_cycle) begin
      fail($sformatf("job %0d: completion written before the B response of its output", job.id));
    end
    if (job.save_bytes > 0) begin
      check_image("saved copy", job, job.save_addr, job.save_data, job.done_cycle);
      saved++;
    end
  end
  for (int r = 0; r < NUM_RINGS; r++) if (ring_on[r]) check_ring_counts(r);

  // Report the write error records; their number per burst is not specified
  drain_fault_log();
  foreach (log_records[i]) begin
    $display("[%0d] %s: record %0d %s", cycle, test_name, i, log_text(log_records[i]));
  end
  $display("[%0d] %s: %0d failed output writes, %0d DMA write error records", cycle, test_name,
           failed, f2_records(FK_DMA_WRITE, -1, -1));
  require_count("job with a failed output write", failed);
  require_count("saved copy of a job with a failed output write", saved);
  require_status(ST_DMA_WRITE_ERROR);
  require_status(ST_OK);
endtask

// Print every descriptor read of a ring until the flag drops, and count the
// reads of slots ahead of the failing one that leave the failing one out
bit err_noting = 1'b0;
int err_waiting = 0;

task automatic err_note_fetches(input int ring, input int from, input int failing);
  logic [47:0] base = ring_desc_base[ring];
  logic [47:0] last = base + 48'((1 << ring_log2[ring]) * 32 - 1);
  err_noting = 1'b1;
  while (err_noting) begin
    @(posedge clk);
    if (axi_arvalid && axi_arready && axi_araddr >= base && axi_araddr <= last) begin
      int slot = int'((axi_araddr - base) / 32);
      int end_slot = slot + int'(axi_arlen);
      $display("[%0d] %s: ring %0d descriptor read of slots %0d to %0d", cycle, test_name, ring,
               slot, end_slot);
      if (slot >= from && slot < failing && end_slot < failing) err_waiting++;
    end
  end
endtask

// One ring's descriptor fetch answered SLVERR, some cycles late. The jobs
// of the group ahead of the consumed count are posted and consumed, those up to
// the failing one are posted and fetched, then the rest are posted. CONSUMER
// must stop at the first job that was not consumed.
task automatic err_fetch_case(input int ring, input int group, input int consumed,
                              input int failing, input int delay);
  tb_job job_list[$];
  tb_job early[$];
  tb_job middle[$];
  tb_job late[$];
  tb_job waiting[$];
  tb_frame frame_list[$];
  logic [31:0] status;
  logic [31:0] data;
  logic [47:0] slot;
  int first_index = int'(ring_prod[ring]);
  int consumer;
  int offset;
  int waited = 0;
  select_group(group, job_list, frame_list);
  foreach (job_list[i]) begin
    if (i < consumed) early.push_back(job_list[i]);
    else if (i < failing) middle.push_back(job_list[i]);
    else late.push_back(job_list[i]);
    if (i >= consumed) waiting.push_back(job_list[i]);
  end
  fork
    err_note_fetches(ring, (first_index + consumed) % (1 << ring_log2[ring]),
                     (first_index + failing) % (1 << ring_log2[ring]));
  join_none

  // Post the early jobs and let the ring consume them
  if (early.size() > 0) begin
    post_jobs(early);
    f2_wait_consumer(ring, first_index + consumed);
  end

  // Post the jobs ahead of the failing one and let the ring fetch them
  if (middle.size() > 0) begin
    post_jobs(middle);
    wait_cycles(ERR_FETCH_SETTLE);
  end

  // Fail one slot
  offset = (first_index + failing) % (1 << ring_log2[ring]) * 32;
  slot = ring_desc_base[ring] + 48'(offset);
  u_mem.add_error_range(slot, slot + 48'd31, AXI_RESP_SLVERR, 1'b0);
  if (delay > 0) u_mem.add_read_delay(slot, slot + 48'd31, delay);
  post_jobs(late);
  $display("[%0d] %s: ring %0d: index %0d to %0d posted, the fetch of index %0d answers SLVERR after %0d more cycles",
           cycle, test_name, ring, first_index, first_index + job_list.size() - 1,
           first_index + failing, delay);

  // Wait for STOPPED with the DMA error flag
  do begin
    reg_read(ring_reg(ring, RING_STATUS), status);
    if (status[2:0] != RING_STOPPED) wait_cycles(16);
    waited += 16;
  end while (status[2:0] != RING_STOPPED && waited < ERR_STOP_LIMIT);
  if (status[2:0] != RING_STOPPED || !status[4] || status[13:8] != 0) begin
    fail($sformatf("ring %0d STATUS %08h, expected STOPPED with the DMA error flag and no job in flight",
                   ring, status));
  end

  err_noting = 1'b0;

  // Let the service loop take every entry written, then read CONSUMER
  wait_cycles(300);
  reg_read(ring_reg(ring, RING_CONSUMER), data);
  consumer = int'(data[15:0]);
  $display("[%0d] %s: ring %0d stopped, STATUS %08h, CONSUMER %0d, %0d completions", cycle,
           test_name, ring, status, consumer, ring_completed[ring]);
  if (consumer != int'(ring_completed[ring]) || consumer != first_index + consumed) begin
    fail($sformatf("ring %0d CONSUMER %0d after the failed fetch, expected %0d, the oldest descriptor not consumed (%0d completions written)",
                   ring, consumer, first_index + consumed, ring_completed[ring]));
  end
  foreach (early[i]) begin
    if (!early[i].done) fail($sformatf("ring %0d index %0d consumed before the failed fetch but not completed",
                                       ring, early[i].desc_index));
  end
  foreach (waiting[i]) begin
    if (waiting[i].done) begin
      fail($sformatf("ring %0d index %0d completed before the ring was enabled again", ring,
                     waiting[i].desc_index));
    end
  end
  reg_expect(ring_reg(ring, RING_CQ_TAIL), cq_head[ring] & 32'hFFFF, 32'h0000_FFFF);

  // Answer OKAY and enable the ring again without writing CONSUMER
  u_mem.err_ranges.delete();
  u_mem.delay_ranges.delete();
  u_mem.delay_cycles.delete();
  reg_write(ring_reg(ring, RING_CONTROL), 32'h1);
  reg_expect(ring_reg(ring, RING_STATUS), 32'(RING_RUNNING), 32'h0000_0017);
  wait_jobs(job_list);
  $display("[%0d] %s: ring %0d ran its remaining %0d jobs after the restart", cycle, test_name,
           ring, waiting.size());
endtask

// Wait until a ring's CONSUMER has not moved for ERR_STEADY_CYCLES
task automatic err_wait_steady(input int ring, output int consumer);
  logic [31:0] data;
  int steady = 0;
  int waited = 0;
  consumer = -1;
  while (steady < ERR_STEADY_CYCLES && waited < ERR_STOP_LIMIT) begin
    reg_read(ring_reg(ring, RING_CONSUMER), data);
    if (int'(data[15:0]) == consumer) steady += 100;
    else steady = 0;
    consumer = int'(data[15:0]);
    wait_cycles(100);
    waited += 100;
  end
endtask

// Descriptor fetch errors on an RX_MEM ring and a TX ring
task automatic test_desc_fetch_consumer();
  tb_job hold[$];
  tb_frame frame_list[$];
  int consumer;
  bring_up_tx();
  setup_ring(ERR_MEM_RING, int'(RING_RX_MEM), 4, 4);
  setup_ring(ERR_TX_RING, TX_KIND, 4, 4);
  start_service();
  err_fetch_case(ERR_MEM_RING, 0, ERR_FAIL_INDEX, ERR_FAIL_INDEX, ERR_FETCH_DELAY);
  err_fetch_case(ERR_TX_RING, 1, ERR_FAIL_INDEX, ERR_FAIL_INDEX, ERR_FETCH_DELAY);

  // Take every core buffer with long decodes of another ring, so that a
  // descriptor is fetched but not consumed when the next fetch fails
  select_group(2, hold, frame_list);
  setup_ring(ERR_HOLD_RING, int'(RING_RX_MEM), 4, 4);
  post_jobs(hold);
  err_wait_steady(ERR_HOLD_RING, consumer);
  $display("[%0d] %s: ring %0d holds %0d jobs in the core buffers, %0d wait", cycle, test_name,
           ERR_HOLD_RING, consumer, hold.size() - consumer);
  if (consumer >= hold.size()) fail("every long decode was consumed, so no core buffer wait");
  err_fetch_case(ERR_MEM_RING, 3, 0, 1, 0);
  require_count("descriptor fetched but not consumed when the next fetch failed", err_waiting);
  wait_jobs(hold);
  wait_cycles(200);
  stop_service();
  check_ring_counts(ERR_MEM_RING);
  check_ring_counts(ERR_TX_RING);
  check_ring_counts(ERR_HOLD_RING);
  finish_tx_checks();
  require_status(ST_OK);
endtask

// Cycle limits of this group
function automatic logic [63:0] errors_cycle_limit(input string name);
  case (name)
    "first_copy_flips", "tx_payload_flips": return 64'd800000;
    default: return 64'd300000;
  endcase
endfunction

// Run one test of this group if the name is one of its tests
task automatic run_test_errors(input string name, output bit found);
  found = 1'b1;
  case (name)
    "first_copy_flips": test_first_copy_flips();
    "tx_payload_flips": test_tx_payload_flips();
    "write_error_bytes": test_write_error_bytes();
    "desc_fetch_consumer": test_desc_fetch_consumer();
    default: found = 1'b0;
  endcase
endtask
