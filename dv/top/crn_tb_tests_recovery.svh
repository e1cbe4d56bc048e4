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

// Every channel buffer holds a job, and every job faults once
task automatic test_all_buffers_faulted();
  tb_job job_list[$];
  tb_frame frame_list[$];
  logic [31:0] status;
  int outcomes[4];
  bit faulted[$];
  int missed = 0;
  bring_up();
  classify_macros();
  flip_address_limit = codes[jobs[0].code_id].nb;
  reg_write(REG_FAULT_LIMIT, 32'h0);
  select_group(0, job_list, frame_list);
  defer_jobs(job_list);
  setup_rings_for(job_list, 4, 4);
  start_service();
  post_jobs(job_list);
  wait_cycles(64);
  send_frames(frame_list);
  wait_busy(4, status);
  while (!u_rx.idle() && !job_list[0].done) wait_cycles(1);
  wait_cycles(2 * flip_address_limit + 64);
  $display("[%0d] %s: %0d frames loaded into the %0d channel buffers", cycle, test_name,
           u_rx.frames_sent, 2 * NUM_CORES);

  // Waves of faults on every busy core. A re-decode runs ahead of the frames
  // loaded on its core, so a wave waits until every faulted job has completed,
  // after which a busy core can only hold a job that has not faulted.
  for (int wave = 0; wave < 2 * NUM_CORES; wave++) begin
    int count_before;
    int count_after;
    bit waiting;
    count_before = faulted_count(job_list, faulted);
    if (count_before == job_list.size()) break;
    reg_read(REG_CORE_STATUS, status);
    for (int core = 0; core < NUM_CORES; core++) begin
      bit found;
      if (status[8 + core]) flip_until_fault(core, RAM_ACC, 10, found);
    end
    drain_fault_log();
    count_after = faulted_count(job_list, faulted);
    $display("[%0d] %s: wave %0d, %0d of %0d jobs faulted", cycle, test_name, wave, count_after,
             job_list.size());
    do begin
      waiting = 1'b0;
      foreach (job_list[i]) if (faulted[i] && !job_list[i].done) waiting = 1'b1;
      if (waiting) wait_cycles(POLL_CYCLES * 4);
    end while (waiting);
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
