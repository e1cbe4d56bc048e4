// Repeat fault, watchdog expiry and core recovery tests

// Lint sees partly read register words as unused
/* verilator lint_off UNUSEDSIGNAL */

// A job re-decoded after one fault, and a second fault that ends it REPEAT_FAULT
task automatic test_repeat_fault();
  tb_job job_list[$];
  tb_frame frame_list[$];
  logic [31:0] status;
  int outcomes[4];
  bit found;
  int first_core;
  bring_up();
  classify_macros();
  flip_address_limit = codes[jobs[0].code_id].nb;
  reg_write(REG_FAULT_LIMIT, 32'h0);
  reg_write(REG_CORE_CMD, 32'h0000_0C00);
  reg_expect(REG_CORE_STATUS, 32'h3, 32'hF);
  select_group(0, job_list, frame_list);
  defer_jobs(job_list);
  setup_rings_for(job_list, 4, 4);
  start_service();
  post_jobs(job_list);
  wait_cycles(64);
  send_frames(frame_list);

  // First fault on the core that decodes, second on the core that takes the re-decode
  wait_busy(1, status);
  first_core = status[8] ? 0 : 1;
  flip_until_fault(first_core, RAM_ACC, 40, found);
  if (found) begin
    wait_cycles(100);
    flip_until_fault(1 - first_core, RAM_ACC, 40, found);
  end
  finish_group(job_list);
  drain_fault_log();
  check_faulted_jobs(job_list, outcomes);
  if (outcomes[2] != 1) fail($sformatf("%0d REPEAT_FAULT completions, expected 1", outcomes[2]));
  reg_read(REG_CORE_FAULTS, status);
  if (status[7:0] + status[15:8] != 2 || status[31:16] != 0) begin
    fail($sformatf("CORE_FAULTS %08h, expected one fault on each of cores 0 and 1", status));
  end

  // Cores back, and the ring keeps running
  reg_write(REG_CORE_CMD, 32'h0000_000C);
  reg_expect(REG_CORE_STATUS, 32'hF, 32'hF);
  select_group(1, job_list, frame_list);
  post_jobs(job_list);
  wait_cycles(64);
  send_frames(frame_list);
  finish_group(job_list);
  stop_service();
  check_ring_counts(0);
  require_status(ST_REPEAT_FAULT);
  require_status(ST_OK);
endtask

// Watchdog expiry with a short limit: long decodes end REPEAT_FAULT, short ones pass
task automatic test_watchdog_expiry();
  tb_job job_list[$];
  tb_frame frame_list[$];
  int outcomes[4];
  int expiries = 0;
  bring_up();
  reg_write(REG_FAULT_LIMIT, 32'h0);
  reg_write(REG_WATCHDOG, 32'd800);
  select_group(0, job_list, frame_list);
  defer_jobs(job_list);
  setup_rings_for(job_list, 4, 4);
  start_service();
  start_log_loop();
  post_jobs(job_list);
  wait_cycles(64);
  send_frames(frame_list);
  finish_group(job_list);
  stop_service();
  stop_log_loop();
  foreach (log_records[i]) if (log_records[i].kind == FK_WATCHDOG) expiries++;
  $display("[%0d] %s: %0d watchdog expiries logged", cycle, test_name, expiries);
  check_faulted_jobs(job_list, outcomes);
  foreach (job_list[i]) begin
    int wanted = job_list[i].expect_entry[15:8] > 20 ? int'(ST_REPEAT_FAULT) : int'(ST_OK);
    if (job_list[i].status_seen != wanted) begin
      fail($sformatf("job %0d (%0d iterations in the model) completed %s, expected %s",
                     job_list[i].id, job_list[i].expect_entry[15:8],
                     status_name(8'(job_list[i].status_seen)), status_name(8'(wanted))));
    end
  end
  check_ring_counts(0);
  require_status(ST_REPEAT_FAULT);
  require_status(ST_OK);
endtask

// DR-3: the last core in service reaches its fault limit with a loaded job and a waiting frame
task automatic test_dr3_no_core();
  tb_job job_list[$];
  tb_frame frame_list[$];
  logic [31:0] status;
  bit found;
  int waited = 0;
  bring_up();
  classify_macros();
  flip_address_limit = codes[jobs[0].code_id].nb;
  reg_write(REG_FAULT_LIMIT, 32'h1);
  reg_write(REG_CORE_CMD, 32'h0000_0E00);
  reg_expect(REG_CORE_STATUS, 32'h1, 32'hF);
  reg_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  select_group(0, job_list, frame_list);
  defer_jobs(job_list);
  setup_rings_for(job_list, 4, 4);
  start_service();
  post_jobs(job_list);
  wait_cycles(64);
  send_frames(frame_list);

  // Third frame held with TREADY low while core 0 holds the first two
  while (waited < RESET_POINT_LIMIT && !(u_rx.frames_sent == 2 && rx_tvalid && !rx_tready)) begin
    wait_cycles(1);
    waited++;
  end
  wait_cycles(50);
  $display("[%0d] %s: two frames in core 0, the third waiting with TREADY low", cycle, test_name);
  flip_until_fault(0, RAM_ACC, 40, found);
  finish_group(job_list);
  reg_expect(REG_CORE_STATUS, 32'h0, 32'hF);
  reg_expect(REG_IRQ_STATUS, 32'h0004_0000, 32'h0004_0000);
  foreach (job_list[i]) begin
    if (job_list[i].status_seen != int'(ST_NO_CORE)) begin
      fail($sformatf("job %0d completed %s, expected NO_CORE", job_list[i].id,
                     status_name(8'(job_list[i].status_seen))));
    end
  end

  // Cores returned by software, and traffic resumes
  reg_write(REG_CORE_CMD, 32'h0000_000F);
  reg_expect(REG_CORE_STATUS, 32'hF, 32'hF);
  select_group(1, job_list, frame_list);
  post_jobs(job_list);
  wait_cycles(64);
  send_frames(frame_list);
  finish_group(job_list);
  stop_service();
  check_ring_counts(0);
  require_status(ST_NO_CORE);
  require_status(ST_OK);
endtask

// DR-2: every channel buffer full and the oldest job faults
task automatic test_dr2_oldest_fault();
  tb_job job_list[$];
  tb_frame frame_list[$];
  logic [31:0] status;
  int outcomes[4];
  bit oldest_hit = 1'b0;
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
  while (!(u_rx.frames_sent >= 8 && rx_tvalid && !rx_tready) && !job_list[0].done) wait_cycles(1);
  $display("[%0d] %s: every buffer full, frame %0d waiting", cycle, test_name, u_rx.frames_sent);

  // Fault cores in turn until the log names the oldest job
  for (int round = 0; round < 3 && !oldest_hit && !job_list[0].done; round++) begin
    for (int core = 0; core < NUM_CORES && !oldest_hit; core++) begin
      bit found;
      flip_until_fault(core, RAM_ACC, 10, found);
      foreach (log_records[i]) if (log_records[i].kind == FK_PARITY && log_records[i].index == 0)
        oldest_hit = 1'b1;
    end
  end
  if (!oldest_hit) fail("the oldest job was never faulted");
  finish_group(job_list);
  stop_service();
  drain_fault_log();
  check_faulted_jobs(job_list, outcomes);
  check_ring_counts(0);
endtask

// A core taken out of service by CORE_CMD while it holds jobs, then returned
task automatic test_core_remove();
  tb_job job_list[$];
  tb_frame frame_list[$];
  logic [31:0] status;
  bring_up();
  reg_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  select_group(0, job_list, frame_list);
  foreach (job_list[i]) job_list[i].expect_mask[85] = 1'b0;
  setup_rings_for(job_list, 4, 4);
  start_service();
  post_jobs(job_list);
  wait_cycles(64);
  send_frames(frame_list);
  wait_busy(4, status);
  while (!(u_rx.frames_sent >= 8) && !job_list[0].done) wait_cycles(1);
  reg_write(REG_CORE_CMD, 32'h0000_0200);
  $display("[%0d] %s: core 1 taken out of service with its buffers full", cycle, test_name);
  reg_expect(REG_CORE_STATUS, 32'hD, 32'hF);
  reg_expect(REG_IRQ_STATUS, 32'h0004_0000, 32'h0004_0000);
  finish_group(job_list);
  reg_read(REG_CORE_STATUS, status);
  if (status[9]) fail("core 1 busy after it left service and the ring drained");
  reg_write(REG_CORE_CMD, 32'h0000_0002);
  reg_expect(REG_CORE_STATUS, 32'hF, 32'hF);
  select_group(1, job_list, frame_list);
  post_jobs(job_list);
  wait_cycles(64);
  send_frames(frame_list);
  finish_group(job_list);
  stop_service();
  check_ring_counts(0);
  require_status(ST_OK);
endtask

// Abort while a faulted job is copied for its re-decode
task automatic test_abort_redecode();
  tb_job job_list[$];
  tb_frame frame_list[$];
  logic [31:0] status;
  logic [31:0] data;
  bit found;
  int consumed;
  bring_up();
  classify_macros();
  flip_address_limit = codes[jobs[0].code_id].nb;
  reg_write(REG_FAULT_LIMIT, 32'h0);
  select_group(0, job_list, frame_list);
  foreach (job_list[i]) job_list[i].expect_mask[85] = 1'b0;
  setup_rings_for(job_list, 4, 4);
  start_service();
  post_jobs(job_list);
  wait_cycles(64);
  send_frames(frame_list);
  wait_busy(4, status);
  flip_until_fault(0, RAM_ACC, 40, found);
  reg_write(ring_reg(0, RING_CONTROL), 32'h2);
  $display("[%0d] %s: ring 0 aborted right after the fault", cycle, test_name);
  wait_ring_state(0, RING_STOPPED);
  while (!u_rx.idle()) wait_cycles(8);
  wait_cycles(500);
  reg_read(ring_reg(0, RING_CONSUMER), data);
  consumed = int'(data[15:0]);
  if (ring_completed[0] != consumed) begin
    fail($sformatf("%0d descriptors consumed but %0d completed after abort", consumed,
                   ring_completed[0]));
  end
  ring_drops_expected[0] = frame_list.size() - consumed;
  while (ring_pending[0].size() > 0) void'(ring_pending[0].pop_back());
  ring_prod[0] = consumed;
  reg_write(ring_reg(0, RING_PRODUCER), 32'(consumed));
  reg_read(REG_CORE_STATUS, status);
  if (status[11:8] != 0) fail($sformatf("CORE_STATUS %08h, cores still busy after the abort", status));
  enable_ring(0);
  select_group(1, job_list, frame_list);
  post_jobs(job_list);
  wait_cycles(64);
  send_frames(frame_list);
  finish_group(job_list);
  stop_service();
  check_ring_counts(0);
  require_status(ST_ABORTED);
endtask

// Fault events from several sources close together, read back in order, and overflow
task automatic test_fault_log_multi();
  tb_job job_list[$];
  tb_frame frame_list[$];
  logic [31:0] status;
  int outcomes[4];
  int same_cycle;
  int pool_words = 0;
  bring_up();
  classify_macros();
  flip_address_limit = codes[jobs[0].code_id].nb;
  reg_write(REG_FAULT_LIMIT, 32'h0);
  reg_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  foreach (codes[id]) if ((codes[id].base + codes[id].count + 7) / 8 > pool_words)
    pool_words = (codes[id].base + codes[id].count + 7) / 8;
  select_group(0, job_list, frame_list);
  defer_jobs(job_list);
  setup_rings_for(job_list, 5, 5);
  start_service();
  post_jobs(job_list);
  wait_cycles(64);
  send_frames(frame_list);
  start_log_loop();
  wait_busy(4, status);

  // Rounds of flips on consecutive edges: every core's accumulators and the code pool
  for (int round = 0; round < 6; round++) begin
    for (int core = 0; core < NUM_CORES; core++) begin
      int macro = choose_macro(RAM_ACC, core);
      if (macro >= 0) flip_only(macro, $urandom_range(crn_macro_pkg::wrappers[macro].depth - 1),
                                flip_bit_of(macro));
    end
    begin
      int macro = choose_macro(RAM_CODE, -1);
      if (macro >= 0 && pool_words > 0) begin
        flip_only(macro, $urandom_range(pool_words - 1), flip_bit_of(macro));
      end
    end
    wait_cycles($urandom_range(600, 200));
  end
  finish_group(job_list);
  stop_service();
  stop_log_loop();

  // Log read back: count, order and fields
  reg_expect(REG_LOG_DATA3, 32'h0);
  foreach (log_records[i]) $display("[%0d] %s: record %0d %s", cycle, test_name, i,
                                    log_text(log_records[i]));
  check_log_order(same_cycle);
  $display("[%0d] %s: %0d records, %0d pairs stamped in the same cycle", cycle, test_name,
           log_records.size(), same_cycle);
  if (log_records.size() > 0) reg_expect(REG_IRQ_STATUS, 32'h0001_0000, 32'h0001_0000);
  require_count("fault log record", log_records.size());
  if (log_overflows == 0) check_faulted_jobs(job_list, outcomes);
  check_ring_counts(0);
endtask
