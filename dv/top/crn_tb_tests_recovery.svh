// Fault recovery tests under full load

// Lint sees partly read register words as unused
/* verilator lint_off UNUSEDSIGNAL */

// Jobs of a list that the fault log names in a parity record
function automatic int faulted_count(input tb_job job_list[$], output bit faulted[$]);
  int count = 0;
  faulted.delete();
  foreach (job_list[i]) begin
    faulted.push_back(core_faults_of(job_list[i]) > 0);
    if (faulted[i]) count++;
  end
  return count;
endfunction

// Job of a list by ring and descriptor index, -1 when absent
function automatic int job_at(input tb_job job_list[$], input int ring, input int index);
  foreach (job_list[i]) begin
    if (job_list[i].posted && job_list[i].ring == ring && job_list[i].desc_index == index)
      return i;
  end
  return -1;
endfunction

// Flip a core's accumulators while the probe shows it decoding the same first run of a job
task automatic flip_running_job(input int core, input tb_job job, output bit found);
  found = 1'b0;
  for (int attempt = 0; attempt < 10 && !found; attempt++) begin
    flip_record_t record;
    int macro;
    int depth;
    if (!crn_tb_probe_pkg::core_running[core] || crn_tb_probe_pkg::core_retried[core]
        || crn_tb_probe_pkg::core_ring[core] != job.ring
        || crn_tb_probe_pkg::core_index[core] != job.desc_index) break;
    macro = choose_macro(RAM_ACC, core);
    if (macro < 0) begin
      fail($sformatf("no accumulator macro of core %0d to flip", core));
      return;
    end
    depth = crn_macro_pkg::wrappers[macro].depth;
    if (flip_address_limit > 0 && flip_address_limit < depth) depth = flip_address_limit;
    force_flip(macro, $urandom_range(depth - 1), flip_bit_of(macro), FATE_WAIT, record);
    wait_cycles(40);
    drain_fault_log();
    found = core_faults_of(job) > 0;
  end
endtask

// Every channel buffer holds a job, and every job faults once
//
// The probe on the dispatcher's start record names the job each core starts.
// A job is faulted on its first run, from the buffer it was loaded into, and
// never on its re-decode. Flips start once all eight frames are loaded.
task automatic test_all_buffers_faulted();
  tb_job job_list[$];
  tb_frame frame_list[$];
  int outcomes[4];
  bit faulted[$];
  bit buffer_hit[int];
  int missed = 0;
  int handled = 0;
  bring_up();
  classify_macros();
  flip_address_limit = codes[jobs[0].code_id].nb;
  reg_write(REG_FAULT_LIMIT, 32'h0);
  select_group(0, job_list, frame_list);
  defer_jobs(job_list);
  setup_rings_for(job_list, 4, 4);
  crn_tb_probe_pkg::clear();
  start_service();
  post_jobs(job_list);
  wait_cycles(64);
  send_frames(frame_list);

  // Fill every channel buffer before the first fault, because admission
  // places no new frame while a faulted job waits for its copy
  while (!u_rx.idle()) wait_cycles(1);
  wait_cycles(2 * flip_address_limit + 64);
  $display("[%0d] %s: %0d frames loaded into the %0d channel buffers, %0d decodes started",
           cycle, test_name, u_rx.frames_sent, 2 * NUM_CORES, crn_tb_probe_pkg::starts.size());

  // Fault each job when a core starts its first run
  while (faulted_count(job_list, faulted) < job_list.size()) begin
    int waiting = 0;
    foreach (job_list[i]) if (!job_list[i].done) waiting++;
    if (waiting == 0) break;
    while (handled < crn_tb_probe_pkg::starts.size()) begin
      crn_tb_probe_pkg::start_record_t record = crn_tb_probe_pkg::starts[handled];
      int which = job_at(job_list, record.ring, record.index);
      bit found;
      handled++;
      if (which < 0 || record.retried || record.first) continue;
      if (core_faults_of(job_list[which]) > 0) continue;
      flip_running_job(record.core, job_list[which], found);
      $display("[%0d] %s: job %0d started on core %0d buffer %0d, %s", cycle, test_name,
               job_list[which].id, record.core, record.buffer,
               found ? "faulted" : "no fault before it ended");
      if (found) buffer_hit[record.core * 4 + record.buffer] = 1'b1;
    end
    wait_cycles(POLL_CYCLES);
  end
  finish_group(job_list);
  drain_fault_log();
  void'(faulted_count(job_list, faulted));
  foreach (job_list[i]) begin
    if (!faulted[i]) begin
      missed++;
      $display("[%0d] %s: job %0d completed before a fault reached it", cycle, test_name,
               job_list[i].id);
    end
  end
  $display("[%0d] %s: %0d of %0d channel buffers held a job when it faulted, %0d decode starts seen",
           cycle, test_name, buffer_hit.num(), 2 * NUM_CORES, crn_tb_probe_pkg::starts.size());
  if (buffer_hit.num() != 2 * NUM_CORES) begin
    fail($sformatf("faults reached jobs in %0d of the %0d channel buffers", buffer_hit.num(),
                   2 * NUM_CORES));
  end
  check_faulted_jobs(job_list, outcomes);
  if (outcomes[1] != job_list.size()) begin
    fail($sformatf("%0d of %0d jobs re-decoded once (%0d never faulted, %0d REPEAT_FAULT)",
                   outcomes[1], job_list.size(), missed, outcomes[2]));
  end

  // Rings keep running
  select_group(1, job_list, frame_list);
  post_jobs(job_list);
  wait_cycles(64);
  send_frames(frame_list);
  finish_group(job_list);
  stop_service();
  check_ring_counts(0);
  require_status(ST_OK);
endtask

// One RX_LINE ring at full rate with one re-decode in the middle
task automatic test_redecode_line_rate();
  tb_job job_list[$];
  tb_frame frame_list[$];
  logic [31:0] status;
  int outcomes[4];
  bit found = 1'b0;
  bring_up();
  axi_fast();
  classify_macros();
  flip_address_limit = codes[jobs[0].code_id].nb;
  reg_write(REG_FAULT_LIMIT, 32'h0);
  select_group(0, job_list, frame_list);
  defer_jobs(job_list);
  setup_rings_for(job_list, 6, 6);
  start_service();
  fork
    post_jobs(job_list);
    begin
      wait_cycles(64);
      send_frames(frame_list);
    end
    begin
      wait_busy(4, status);
      while (ring_completed[0] < job_list.size() / 3) wait_cycles(POLL_CYCLES);
      reg_read(REG_CORE_STATUS, status);
      for (int core = 0; core < NUM_CORES && !found; core++) begin
        if (status[8 + core]) flip_until_fault(core, RAM_ACC, 40, found);
      end
      if (!found) fail("no flip raised a core fault in the middle of the stream");
    end
  join
  finish_group(job_list);
  stop_service();
  drain_fault_log();
  check_faulted_jobs(job_list, outcomes);
  if (outcomes[1] != 1) fail($sformatf("%0d jobs re-decoded, expected 1", outcomes[1]));
  check_ring_counts(0);
  check_all_drops();
endtask
