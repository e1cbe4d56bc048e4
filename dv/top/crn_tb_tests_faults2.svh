// Uncorrectable error tests

// Lint sees partly read register words as unused
/* verilator lint_off UNUSEDSIGNAL */

// Count log records of one kind, source and address (-1 for any)
function automatic int f2_records(input logic [3:0] kind, input int source, input int address,
                                  input int first = 0);
  int count = 0;
  for (int i = first; i < log_records.size(); i++) begin
    if (log_records[i].kind == kind && (source < 0 || int'(log_records[i].source) == source)
        && (address < 0 || log_records[i].address == address))
      count++;
  end
  return count;
endfunction

// Count DMA buffer records
function automatic int f2_buffer_records(input logic [3:0] kind);
  return f2_records(kind, int'(MEM_DMA), -1);
endfunction

// Sample a DMA buffer record under the bin of the buffer that the test flipped.
// The record's source names no engine (both log MEM_DMA), so the flip decides.
function automatic void cov_dma_buffer(input bit write_buffer);
  cov_fault_case = write_buffer ? 18 : 17;
  cov_fault_group.sample();
endfunction

// Wait for every core idle
task automatic f2_wait_cores_idle();
  logic [31:0] status;
  int waited = 0;
  do begin
    reg_read(REG_CORE_STATUS, status);
    if (status[11:8] != 0) wait_cycles(16);
    waited += 16;
  end while (status[11:8] != 0 && waited < F2_POINT_LIMIT);
  if (status[11:8] != 0) fail($sformatf("cores still busy after %0d cycles", waited));
endtask

// Check a ring still runs
task automatic f2_expect_running(input int ring);
  logic [31:0] data;
  reg_read(ring_reg(ring, RING_STATUS), data);
  if (data[2:0] != RING_RUNNING || data[4]) begin
    fail($sformatf("ring %0d STATUS %08h, expected RUNNING without the DMA error flag", ring,
                   data));
  end
endtask

// Check a job that was not decoded
function automatic void f2_check_undecoded(input tb_job job, input logic [7:0] status);
  logic [255:0] expected = '0;
  logic [255:0] mask = '1;
  expected[7:0] = status;
  expected[19:16] = job.expect_entry[19:16];
  expected[63:32] = job.expect_entry[63:32];
  expected[79:64] = 16'(job.desc_index);
  expected[82:80] = 3'(job.ring);
  mask[31] = 1'b0;
  if (!job.done) begin
    fail($sformatf("job %0d never completed", job.id));
  end else if (((job.entry_seen ^ expected) & mask) != 0) begin
    fail($sformatf("ring %0d job %0d index %0d: completion %s, expected %s with every decode field 0",
                   job.ring, job.id, job.desc_index, status_name(job.entry_seen[7:0]),
                   status_name(status)));
    $display("    seen     %064h", job.entry_seen);
    $display("    expected %064h", expected);
  end
endfunction

// Double error in a code entry: CODE_ECC_ERROR on every job type
task automatic test_code_ecc_jobs();
  tb_job job_list[$];
  tb_job later_list[$];
  tb_frame frame_list[$];
  tb_frame later_frames[$];
  int ids[$];
  int entry;
  int word;
  int first_after;
  logic [31:0] data;
  bring_up_tx();
  classify_macros();
  crn_macro_pkg::find_wrappers("u_code_store.u_pool_ram", ids);
  if (ids.size() != 1) begin
    fail($sformatf("%0d code pool RAM wrappers in the registry, expected 1", ids.size()));
    return;
  end

  // Corrupt the first entry of code 0
  entry = codes[0].base;
  word = entry / 8;
  flip_only(ids[0], word, (entry % 8) * 32 + 3);
  flip_only(ids[0], word, (entry % 8) * 32 + 9);
  $display("[%0d] %s: two bits of pool entry %0d (word %0d) flipped, the first entry of code 0",
           cycle, test_name, entry, word);

  // Run every job type on it
  select_group(0, job_list, frame_list);
  setup_rings_for(job_list, 4, 4);
  start_service();
  start_log_loop();
  post_jobs(job_list);
  wait_cycles(64);
  send_frames(frame_list);
  finish_group(job_list);
  stop_log_loop();
  foreach (job_list[i]) begin
    if (job_list[i].status_seen != int'(ST_CODE_ECC_ERROR)) begin
      fail($sformatf("job %0d (ring %0d) completed %s, expected CODE_ECC_ERROR", job_list[i].id,
                     job_list[i].ring, status_name(8'(job_list[i].status_seen))));
    end
  end
  if (u_tx.frames.size() != 0 || u_tx.in_frame()) begin
    fail($sformatf("%0d egress frames sent for a TX job that read an uncorrectable code entry",
                   u_tx.frames.size()));
  end

  // Check the log and the cores
  foreach (log_records[i]) $display("[%0d] %s: record %0d %s", cycle, test_name, i,
                                    log_text(log_records[i]));
  if (f2_records(FK_CODE_UNCORR, -1, entry) == 0) begin
    fail($sformatf("no uncorrectable code record names pool entry %0d", entry));
  end
  if (f2_records(FK_CODE_CORRECTED, -1, entry) != 0) begin
    fail($sformatf("pool entry %0d with two flipped bits logged as corrected", entry));
  end
  if (f2_records(FK_PARITY, -1, -1) + f2_records(FK_WATCHDOG, -1, -1) != 0) begin
    fail("a core fault logged for an uncorrectable code entry");
  end
  reg_expect(REG_CORE_FAULTS, 32'h0);
  reg_expect(REG_CORE_STATUS, 32'hF, 32'hF);
  f2_expect_running(F2_LINE_RING);
  f2_expect_running(F2_MEM_RING);
  f2_expect_running(F2_TX_RING);

  // Invalidate code 0, because its region takes no window write while it is
  // current, then write and commit it again
  reg_write(REG_CODE_SEL, 32'h0);
  reg_write(REG_CODE_COMMIT, 32'h2);
  reg_expect(REG_CODE_VALID, 32'h0, 32'h1);
  program_code(codes[0]);

  // Run both codes again
  first_after = log_records.size();
  select_group(1, later_list, later_frames);
  select_group(2, job_list, frame_list);
  foreach (job_list[i]) later_list.push_back(job_list[i]);
  foreach (frame_list[i]) later_frames.push_back(frame_list[i]);
  start_log_loop();
  post_jobs(later_list);
  wait_cycles(64);
  send_frames(later_frames);
  finish_group(later_list);
  stop_log_loop();
  stop_service();
  if (f2_records(FK_CODE_UNCORR, -1, -1, first_after) != 0) begin
    fail("uncorrectable code records after the code was written again");
  end
  check_ring_counts(F2_LINE_RING);
  check_ring_counts(F2_MEM_RING);
  check_ring_counts(F2_TX_RING);
  finish_tx_checks();
  require_status(ST_CODE_ECC_ERROR);
  require_status(ST_OK);
endtask

// Flip one or two bits of a wrapper word
task automatic f2_flip_word(input int wrapper, input int address, input int first_bit,
                            input int second_bit, output flip_record_t first);
  flip_record_t record;
  request_flip(wrapper, address, first_bit, first);
  flips.push_back(first);
  if (second_bit >= 0) begin
    request_flip(wrapper, address, second_bit, record);
    flips.push_back(record);
  end
endtask

// Double errors in held reorder buffer records of line, combined and memory jobs
task automatic test_rob_ecc_jobs();
  tb_job job_list[$];
  tb_frame frame_list[$];
  tb_job line_jobs[$];
  tb_job memory_jobs[$];
  tb_job targets[$];
  int target_address[$];
  flip_record_t flip_watches[$];
  int ids[$];
  int single_address;
  int waited;
  logic [31:0] data[2];
  bring_up();
  axi_fast();
  classify_macros();
  crn_macro_pkg::find_wrappers("u_rob.u_records", ids);
  if (ids.size() != 1) begin
    fail($sformatf("%0d reorder buffer record wrappers in the registry, expected 1", ids.size()));
    return;
  end
  select_group(0, job_list, frame_list);
  foreach (job_list[i]) begin
    if (job_list[i].ring == F2_LINE_RING) line_jobs.push_back(job_list[i]);
    else memory_jobs.push_back(job_list[i]);
  end

  // Pick the double flip targets
  targets.push_back(line_jobs[2]);
  targets.push_back(line_jobs[3]);
  targets.push_back(memory_jobs[2]);
  foreach (targets[i]) targets[i].defer_check = 1'b1;

  // Hold records behind full queues
  setup_ring(F2_LINE_RING, int'(RING_RX_LINE), 6, 1);
  setup_ring(F2_MEM_RING, int'(RING_RX_MEM), 6, 1);
  ring_serviced[F2_LINE_RING] = 1'b0;
  ring_serviced[F2_MEM_RING] = 1'b0;
  start_service();
  post_jobs(job_list);
  wait_cycles(64);
  send_frames(frame_list);
  while (!u_rx.idle()) wait_cycles(8);
  waited = 0;
  do begin
    wait_cycles(64);
    waited += 64;
    reg_read(ring_reg(F2_LINE_RING, RING_STATUS), data[0]);
    reg_read(ring_reg(F2_MEM_RING, RING_STATUS), data[1]);
  end while ((int'(data[0][13:8]) != line_jobs.size() - 2
              || int'(data[1][13:8]) != memory_jobs.size() - 2) && waited < F2_POINT_LIMIT);
  f2_wait_cores_idle();
  wait_cycles(F2_SETTLE_CYCLES);
  $display("[%0d] %s: %0d line and %0d memory jobs in flight behind full completion queues",
           cycle, test_name, data[0][13:8], data[1][13:8]);
  if (int'(data[0][13:8]) != line_jobs.size() - 2 || int'(data[1][13:8]) != memory_jobs.size() - 2)
    fail("jobs in flight differ from the jobs behind the full queues");

  // Records are addressed by ring and slot, and the slots of a ring count from 0 after reset
  foreach (targets[i]) begin
    flip_record_t record;
    int address = ROB_PER_RING * targets[i].ring + targets[i].desc_index;
    f2_flip_word(ids[0], address, 0, 2, record);
    target_address.push_back(address);
    flip_watches.push_back(record);
    $display("[%0d] %s: bits 0 and 2 of record %0d flipped, ring %0d index %0d (%s expected before the flip)",
             cycle, test_name, address, targets[i].ring, targets[i].desc_index,
             status_name(targets[i].expect_entry[7:0]));
  end
  begin
    flip_record_t record;
    single_address = ROB_PER_RING * F2_LINE_RING + line_jobs[4].desc_index;
    f2_flip_word(ids[0], single_address, 1, -1, record);
    flip_watches.push_back(record);
    $display("[%0d] %s: bit 1 of record %0d flipped, ring 0 index %0d", cycle, test_name,
             single_address, line_jobs[4].desc_index);
  end

  // Free the queues
  ring_serviced[F2_LINE_RING] = 1'b1;
  ring_serviced[F2_MEM_RING] = 1'b1;
  wait_jobs(job_list);
  wait_cycles(200);
  stop_service();
  drain_fault_log();
  foreach (log_records[i]) $display("[%0d] %s: record %0d %s", cycle, test_name, i,
                                    log_text(log_records[i]));

  // Check the retired records
  foreach (targets[i]) begin
    tb_job job = targets[i];
    logic [255:0] entry = job.entry_seen;
    if (entry[7:0] != ST_ECC_ERROR || entry[79:64] != 16'(job.desc_index)
        || entry[82:80] != 3'(job.ring)) begin
      fail($sformatf("ring %0d index %0d: completion %s for index %0d ring %0d, expected ECC_ERROR for its own index",
                     job.ring, job.desc_index, status_name(entry[7:0]), entry[79:64],
                     entry[82:80]));
    end
    $display("[%0d] %s: ring %0d index %0d completed %s, tag %08h (descriptor %08h)", cycle,
             test_name, job.ring, job.desc_index, status_name(entry[7:0]), entry[63:32],
             job.expect_entry[63:32]);
    if (f2_records(FK_RAM_UNCORR, int'(MEM_ROB), target_address[i]) != 1) begin
      fail($sformatf("%0d uncorrectable reorder buffer records of record %0d, expected 1",
                     f2_records(FK_RAM_UNCORR, int'(MEM_ROB), target_address[i]),
                     target_address[i]));
    end
  end
  if (f2_records(FK_RAM_CORRECTED, int'(MEM_ROB), single_address) != 1) begin
    fail($sformatf("%0d corrected reorder buffer records of record %0d, expected 1",
                   f2_records(FK_RAM_CORRECTED, int'(MEM_ROB), single_address), single_address));
  end
  if (log_records.size() != targets.size() + 1) begin
    fail($sformatf("%0d fault log records, expected %0d", log_records.size(), targets.size() + 1));
  end
  foreach (flip_watches[i]) begin
    int state = flip_watches[i].watch >= 0 ? crn_macro_pkg::watches[flip_watches[i].watch].state : 0;
    if (state != FATE_READ) fail($sformatf("flipped record %0d not read while corrupted (fate %0d)",
                                           flip_watches[i].address, state));
  end
  check_ring_counts(F2_LINE_RING);
  check_ring_counts(F2_MEM_RING);
  require_status(ST_ECC_ERROR);
  require_status(ST_OK);
endtask

// Find one DMA buffer wrapper
function automatic int f2_dma_wrapper(input string name);
  int found = -1;
  int count = 0;
  foreach (ram_wrappers[RAM_DMA][i]) begin
    int wrapper = ram_wrappers[RAM_DMA][i];
    if (ends_with(crn_macro_pkg::wrappers[wrapper].path, name)) begin
      found = wrapper;
      count++;
    end
  end
  return count == 1 ? found : -1;
endfunction

// Flip random words of a DMA buffer, one or two bits in one 64-bit data slice,
// until the fault log shows a new buffer record of the expected kind
task automatic f2_flip_buffer(input int wrapper, input bit double_flip, input bit write_buffer,
                              output bit found);
  logic [3:0] kind = double_flip ? FK_RAM_UNCORR : FK_RAM_CORRECTED;
  int records_before;
  int depth = crn_macro_pkg::wrappers[wrapper].depth;
  int attempt;
  found = 1'b0;
  drain_fault_log();
  records_before = f2_buffer_records(kind);
  for (attempt = 0; attempt < F2_FLIP_TRIES && !found; attempt++) begin
    flip_record_t record;
    int slice = $urandom_range(3);
    int first_bit = slice * F2_SLICE_BITS + $urandom_range(F2_SLICE_BITS - 1);
    int second_bit = slice * F2_SLICE_BITS + (first_bit % F2_SLICE_BITS + 1
                     + $urandom_range(F2_SLICE_BITS - 2)) % F2_SLICE_BITS;
    f2_flip_word(wrapper, $urandom_range(depth - 1), first_bit, double_flip ? second_bit : -1,
                 record);
    wait_cycles(200);
    drain_fault_log();
    found = f2_buffer_records(kind) > records_before;
  end
  if (found) cov_dma_buffer(write_buffer);
  $display("[%0d] %s: %s flips of %s %0s a %s record after %0d words", cycle, test_name,
           double_flip ? "double" : "single", crn_macro_pkg::wrappers[wrapper].path,
           found ? "made" : "never made", double_flip ? "uncorrectable" : "corrected", attempt);
  if (!found) fail($sformatf("no %s record of %s after %0d flipped words",
                             double_flip ? "uncorrectable" : "corrected",
                             crn_macro_pkg::wrappers[wrapper].path, attempt));
endtask

// Single and double errors in the memory frame return buffer and the data staging buffer
task automatic test_dma_buffer_flips();
  tb_job job_list[$];
  tb_frame frame_list[$];
  int read_buffer;
  int write_buffer;
  int outcomes[4];
  int ecc_jobs = 0;
  int uncorrectable;
  bit found;
  bring_up();
  axi_fast();
  classify_macros();
  read_buffer = f2_dma_wrapper($sformatf("g_client[%0d].u_buf", int'(RD_FRAME)));
  write_buffer = f2_dma_wrapper($sformatf("g_client[%0d].u_stage", int'(WR_DATA)));
  if (read_buffer < 0 || write_buffer < 0) begin
    fail("no single memory frame return buffer or data staging buffer in the wrapper registry");
    return;
  end
  select_group(0, job_list, frame_list);
  defer_jobs(job_list);
  setup_rings_for(job_list, 7, 7);
  start_service();
  post_jobs(job_list);

  // Flip the frame return buffer
  u_mem.r_gap_pct = 90;
  f2_flip_buffer(read_buffer, 1'b0, 1'b0, found);
  if (found) f2_flip_buffer(read_buffer, 1'b1, 1'b0, found);
  u_mem.r_gap_pct = 0;

  // Flip the data staging buffer
  u_mem.w_ready_pct = 1;
  if (found) f2_flip_buffer(write_buffer, 1'b0, 1'b1, found);
  if (found) f2_flip_buffer(write_buffer, 1'b1, 1'b1, found);
  u_mem.w_ready_pct = 100;
  finish_group(job_list);
  stop_service();
  drain_fault_log();
  foreach (log_records[i]) $display("[%0d] %s: record %0d %s", cycle, test_name, i,
                                    log_text(log_records[i]));

  // Check every job
  uncorrectable = f2_buffer_records(FK_RAM_UNCORR);
  begin
    tb_job clean_list[$];
    foreach (job_list[i]) begin
      if (job_list[i].status_seen == int'(ST_ECC_ERROR)) begin
        ecc_jobs++;
        $display("[%0d] %s: job %0d index %0d completed ECC_ERROR", cycle, test_name,
                 job_list[i].id, job_list[i].desc_index);
      end else begin
        clean_list.push_back(job_list[i]);
      end
    end
    check_faulted_jobs(clean_list, outcomes);
    if (outcomes[0] != clean_list.size()) fail("a job without ECC_ERROR differs from the model");
  end
  $display("[%0d] %s: %0d corrected and %0d uncorrectable buffer records, %0d ECC_ERROR completions",
           cycle, test_name, f2_buffer_records(FK_RAM_CORRECTED), uncorrectable, ecc_jobs);
  if (ecc_jobs != uncorrectable) begin
    fail($sformatf("%0d ECC_ERROR completions for %0d uncorrectable buffer records", ecc_jobs,
                   uncorrectable));
  end
  if (f2_records(FK_PARITY, -1, -1) + f2_records(FK_WATCHDOG, -1, -1) != 0)
    fail("a core fault logged for a DMA buffer error");
  check_ring_counts(F2_MEM_RING);
  require_status(ST_ECC_ERROR);
  require_status(ST_OK);
endtask

// Run one test of this group if the name is one of its tests
task automatic run_test_faults2(input string name, output bit found);
  found = 1'b1;
  case (name)
    "code_ecc_jobs": test_code_ecc_jobs();
    "rob_ecc_jobs": test_rob_ecc_jobs();
    "dma_buffer_flips": test_dma_buffer_flips();
    default: found = 1'b0;
  endcase
endtask
