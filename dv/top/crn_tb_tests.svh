// Top-level tests

// Lint sees partly read register words as unused
/* verilator lint_off UNUSEDSIGNAL */

function automatic logic [63:0] default_cycle_limit(input string name);
  case (name)
    "reset_regs": return 64'd100000;
    "random_traffic", "dr1_full_cq", "abort_restart", "reset_traffic": return 64'd2000000;
    "uc1_throughput": return 64'd1500000;
    "paused_line", "rob_flip": return 64'd300000;
    // Passes in about 2,800 cycles; a ring that never stops is caught early
    "cq_write_error": return 64'd30000;
    "line_pauses": return 64'd400000;
    "reset_points": return 64'd1000000;
    "abort_unload": return 64'd400000;
    "uc3_flips": return 64'd1500000;
    "repeat_fault", "watchdog_expiry", "dr3_no_core", "dr2_oldest_fault", "core_remove",
        "abort_redecode", "fault_log_multi": return 64'd400000;
    "all_buffers_faulted": return 64'd600000;
    "redecode_line_rate": return 64'd2000000;
    "tx_b2b", "tx_b2b_alternate", "tx_b2b_rotate", "tx_abort_overlap", "uc1_mem_throughput",
        "arq_shared_reads":
      return perf_cycle_limit(name);
    "desc_wait": return 64'd300000;
    "unload_fault", "save_fault": return 64'd200000;
    "tx_abort_held": return 64'd600000;
    "first_copy_flips", "tx_payload_flips", "write_error_bytes", "desc_fetch_consumer":
      return errors_cycle_limit(name);
    "commit_under_traffic": return bounds_cycle_limit(name);
    "tx_abort_discard": return discard_cycle_limit(name);
    "tx_code_mix", "tx_code_reload": return txcodes_cycle_limit(name);
    "unload_queue_flips", "unload_backpressure": return unload_queue_cycle_limit(name);
    "power_up_one_core", "line_wait_commits": return reset_gen_cycle_limit(name);
    "recovery_two_out_pick", "recovery_two_out_spare", "desc_fetch_resume", "cq_error_resume":
      return recovery_errors_cycle_limit(name);
    default: return tx_cycle_limit(name);
  endcase
endfunction

// Bus behaviour presets
function automatic void axi_fast();
  u_mem.aw_ready_pct = 100;
  u_mem.w_ready_pct = 100;
  u_mem.ar_ready_pct = 100;
  u_mem.r_gap_pct = 0;
  u_mem.b_gap_pct = 0;
  u_mem.rd_lat_min = 20;
  u_mem.rd_lat_max = 40;
  u_mem.wr_lat_min = 10;
  u_mem.wr_lat_max = 30;
  u_rx.gap_pct = 0;
  u_tx.ready_pct = 100;
endfunction

function automatic void axi_harsh();
  u_mem.aw_ready_pct = 40;
  u_mem.w_ready_pct = 50;
  u_mem.ar_ready_pct = 40;
  u_mem.r_gap_pct = 30;
  u_mem.b_gap_pct = 30;
  u_mem.rd_lat_min = 1;
  u_mem.rd_lat_max = 200;
  u_mem.wr_lat_min = 1;
  u_mem.wr_lat_max = 150;
  u_rx.gap_pct = 30;
  u_rx.frame_gap_pct = 50;
endfunction

// Reset, codes, rings of group 0, all jobs and frames, then the end checks
task automatic run_group(input int group, input int log2_ring = 7, input int log2_cq = 7);
  tb_job job_list[$];
  tb_frame frame_list[$];
  select_group(group, job_list, frame_list);
  setup_rings_for(job_list, log2_ring, log2_cq);
  start_service();
  fork
    post_jobs(job_list);
    begin
      wait_cycles(64);
      send_frames(frame_list);
    end
  join
  wait_jobs(job_list);
  while (!u_rx.idle()) wait_cycles(8);
  wait_cycles(200);
  stop_service();
  for (int r = 0; r < NUM_RINGS; r++) if (ring_on[r]) check_ring_counts(r);
endtask

task automatic bring_up();
  apply_reset();
  program_all_codes();
endtask

// Reset values and access rules of the register block
task automatic test_reset_regs();
  logic [31:0] data;
  apply_reset();

  // Identification
  apb_expect_read(REG_VERSION, CRN_VERSION_VALUE);
  apb_expect_read(REG_CAPABILITY, CAPABILITY_VALUE);

  // Global reset values
  apb_expect_read(REG_IRQ_STATUS, 32'h0);
  apb_expect_read(REG_IRQ_ENABLE, 32'h0);
  apb_expect_read(REG_CORE_STATUS, 32'h0000_000F);
  apb_expect_read(REG_FAULT_LIMIT, 32'h4);
  apb_expect_read(REG_WATCHDOG, 32'h0004_0000);
  apb_expect_read(REG_CORE_FAULTS, 32'h0);
  apb_expect_read(REG_LOG_STATUS, 32'h0);
  apb_expect_read(REG_LOG_DATA0, 32'h0);
  apb_expect_read(REG_LOG_DATA1, 32'h0);
  apb_expect_read(REG_LOG_DATA2, 32'h0);
  apb_expect_read(REG_LOG_DATA3, 32'h0);
  apb_expect_read(REG_STATS_SEL, 32'h0);
  apb_expect_read(REG_STATS_LO, 32'h0);
  apb_expect_read(REG_STATS_HI, 32'h0);
  apb_expect_read(REG_CODE_SEL, 32'h0);
  apb_expect_read(REG_CODE_GEOM, 32'h0);
  apb_expect_read(REG_CODE_REGION, 32'h0);
  apb_expect_read(REG_CODE_SHORTEN, 32'h0);
  apb_expect_read(REG_CODE_PUNCTURE, 32'h0);
  apb_expect_read(REG_CODE_FLAGS, 32'h0);
  apb_expect_read(REG_CODE_WEIGHTS, 32'h0);
  apb_expect_read(REG_CODE_STATUS, 32'h0);
  apb_expect_read(REG_CODE_VALID, 32'h0);
  apb_expect_read(REG_CODE_INFO, 32'h0);
  apb_expect_read(REG_POOL_ADDR, 32'h0);
  apb_expect_read(REG_POOL_STATUS, 32'h0);

  // Write-only registers read 0
  apb_expect_read(REG_CORE_CMD, 32'h0);
  apb_expect_read(REG_LOG_POP, 32'h0);
  apb_expect_read(REG_STATS_SNAP, 32'h0);
  apb_expect_read(REG_CODE_COMMIT, 32'h0);

  // Ring reset values
  for (int r = 0; r < NUM_RINGS; r++) begin
    for (int offset = 0; offset <= 'h30; offset += 4) begin
      apb_expect_read(ring_reg(r, 6'(offset)), 32'h0);
    end
  end
  $display("[%0d] %s: reset values checked", cycle, test_name);

  // Read-write fields and reserved bits
  apb_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
  apb_expect_read(REG_IRQ_ENABLE, 32'h000F_FFFF);
  apb_write(REG_IRQ_ENABLE, 32'h0);
  apb_write(REG_FAULT_LIMIT, 32'hFFFF_FFFF);
  apb_expect_read(REG_FAULT_LIMIT, 32'h0000_00FF);
  apb_write(REG_FAULT_LIMIT, 32'h4);
  apb_write(REG_WATCHDOG, 32'hFFFF_FFFF);
  apb_expect_read(REG_WATCHDOG, 32'h00FF_FFFF);
  apb_write(REG_WATCHDOG, 32'h0004_0000);
  apb_write(REG_STATS_SEL, 32'hFFFF_FFFF);
  apb_expect_read(REG_STATS_SEL, 32'h0000_00FF);
  apb_write(REG_CODE_SEL, 32'hFFFF_FFFF);
  apb_expect_read(REG_CODE_SEL, 32'h0000_000F);
  apb_write(REG_CODE_GEOM, 32'hFFFF_FFFF);
  apb_expect_read(REG_CODE_GEOM, 32'h3FFF_01FF);
  apb_write(REG_CODE_REGION, 32'hFFFF_FFFF);
  apb_expect_read(REG_CODE_REGION, 32'h03FF_3FFF);
  apb_write(REG_CODE_SHORTEN, 32'hFFFF_FFFF);
  apb_expect_read(REG_CODE_SHORTEN, 32'h0000_FFFF);
  apb_write(REG_CODE_PUNCTURE, 32'hFFFF_FFFF);
  apb_expect_read(REG_CODE_PUNCTURE, 32'h0000_FFFF);
  apb_write(REG_CODE_FLAGS, 32'hFFFF_FFFF);
  apb_expect_read(REG_CODE_FLAGS, 32'h0000_0001);
  apb_write(REG_CODE_WEIGHTS, 32'hA5A5_5A5A);
  apb_expect_read(REG_CODE_WEIGHTS, 32'hA5A5_5A5A);
  apb_write(REG_POOL_ADDR, 32'hFFFF_FFFF);
  apb_expect_read(REG_POOL_ADDR, 32'h8000_3FFF);
  apb_write(REG_POOL_ADDR, 32'h0);
  apb_write(ring_reg(2, RING_DESC_BASE_LO), 32'hFFFF_FFFF);
  apb_expect_read(ring_reg(2, RING_DESC_BASE_LO), 32'hFFFF_FFE0);
  apb_write(ring_reg(2, RING_DESC_BASE_HI), 32'hFFFF_FFFF);
  apb_expect_read(ring_reg(2, RING_DESC_BASE_HI), 32'h0000_FFFF);
  apb_write(ring_reg(2, RING_CQ_BASE_LO), 32'hFFFF_FFFF);
  apb_expect_read(ring_reg(2, RING_CQ_BASE_LO), 32'hFFFF_FFE0, 32'hFFFF_FFE0);
  apb_write(ring_reg(2, RING_CQ_BASE_HI), 32'hFFFF_FFFF);
  apb_expect_read(ring_reg(2, RING_CQ_BASE_HI), 32'h0000_FFFF);
  apb_write(ring_reg(2, RING_CONFIG), 32'hFFFC_FCFD);
  apb_expect_read(ring_reg(2, RING_CONFIG), 32'h000C_0C01);
  apb_write(ring_reg(2, RING_COALESCE), 32'hFFFF_FFFF);
  apb_expect_read(ring_reg(2, RING_COALESCE), 32'hFFFF_FFFF);
  apb_write(ring_reg(2, RING_COALESCE), 32'h0);
  apb_write(ring_reg(2, RING_CQ_HEAD), 32'hFFFF_1234);
  apb_expect_read(ring_reg(2, RING_CQ_HEAD), 32'h0000_1234);
  apb_write(ring_reg(2, RING_CQ_TAIL), 32'h0000_0007);
  apb_expect_read(ring_reg(2, RING_CQ_TAIL), 32'h0000_0007);
  apb_write(ring_reg(2, RING_CQ_TAIL), 32'h0);
  apb_write(ring_reg(2, RING_CQ_HEAD), 32'h0);

  // Producer limit on a four-entry ring
  apb_write(ring_reg(2, RING_CONFIG), 32'h0001_0200);
  apb_write(ring_reg(2, RING_CONSUMER), 32'h0000_FFFE);
  apb_expect_read(ring_reg(2, RING_CONSUMER), 32'h0000_FFFE);
  apb_write(ring_reg(2, RING_PRODUCER), 32'h0000_0002);
  apb_expect_read(ring_reg(2, RING_PRODUCER), 32'h0000_0002);
  apb_write(ring_reg(2, RING_PRODUCER), 32'h0000_0003, 1);
  apb_expect_read(ring_reg(2, RING_PRODUCER), 32'h0000_0002);
  apb_write(ring_reg(2, RING_CONSUMER), 32'h0);
  apb_write(ring_reg(2, RING_PRODUCER), 32'h0);
  $display("[%0d] %s: field masks and producer limit checked", cycle, test_name);

  // Read-only writes are ignored without error
  apb_write(REG_ID, 32'h0);
  apb_expect_read(REG_ID, CRN_ID_VALUE);
  apb_write(REG_CAPABILITY, 32'h0);
  apb_expect_read(REG_CAPABILITY, CAPABILITY_VALUE);
  apb_write(ring_reg(0, RING_STATUS), 32'hFFFF_FFFF);
  apb_expect_read(ring_reg(0, RING_STATUS), 32'h0);

  // Error responses
  apb_expect_read(16'h000C, 32'h0, '1, 1);
  apb_expect_read(16'h0070, 32'h0, '1, 1);
  apb_expect_read(16'h00CC, 32'h0, '1, 1);
  apb_expect_read(16'h0800, 32'h0, '1, 1);
  apb_expect_read(ring_reg(3, 6'h34), 32'h0, '1, 1);
  apb_expect_read(16'h1200, 32'h0, '1, 1);
  apb_expect_read(16'hFFFC, 32'h0, '1, 1);
  apb_write(16'h0018, 32'h1, 1);
  apb_write(REG_IRQ_ENABLE, 32'h0000_FFFF, 1, 4'b0111);
  apb_expect_read(REG_IRQ_ENABLE, 32'h0);
  apb_write(REG_FAULT_LIMIT, 32'h0000_0009, 1, 4'b0000);
  apb_expect_read(REG_FAULT_LIMIT, 32'h4);
  $display("[%0d] %s: PSLVERR cases checked", cycle, test_name);

  // Writes refused while a ring runs
  setup_ring(3, 0, 4, 4);
  apb_write(ring_reg(3, RING_CONFIG), 32'h0004_0401, 1);
  apb_expect_read(ring_reg(3, RING_CONFIG), 32'h0004_0400);
  apb_write(ring_reg(3, RING_DESC_BASE_LO), 32'h0000_1000, 1);
  apb_expect_read(ring_reg(3, RING_DESC_BASE_LO), ring_desc_base[3][31:0]);
  apb_write(ring_reg(3, RING_CQ_BASE_HI), 32'h0000_0001, 1);
  apb_write(ring_reg(3, RING_CONSUMER), 32'h0000_0001, 1);
  apb_write(ring_reg(3, RING_CQ_TAIL), 32'h0000_0001, 1);
  apb_expect_read(ring_reg(3, RING_CONSUMER), 32'h0);
  apb_expect_read(ring_reg(3, RING_CQ_TAIL), 32'h0);
  apb_write(ring_reg(3, RING_CONTROL), 32'h0);
  wait_ring_state(3, RING_STOPPED);
  apb_write(ring_reg(3, RING_CONFIG), 32'h0004_0401);
  apb_expect_read(ring_reg(3, RING_CONFIG), 32'h0004_0401);
  ring_on[3] = 1'b0;
  ring_serviced[3] = 1'b0;
  $display("[%0d] %s: running-ring write refusals checked", cycle, test_name);

  // Failed commit reports the first broken rule and raises commit done
  apb_write(REG_CODE_SEL, 32'h5);
  apb_write(REG_CODE_GEOM, 32'(15) | 32'(10) << 16 | 32'(3) << 24);
  apb_write(REG_CODE_REGION, 32'(0) | 32'(24) << 16);
  apb_write(REG_CODE_COMMIT, 32'h1);
  do apb_read(REG_CODE_STATUS, data); while (data[0]);
  if (data[7:4] != CHK_Z) fail($sformatf("commit with Z 15: result %0d, expected 1", data[7:4]));
  apb_expect_read(REG_CODE_VALID, 32'h0);
  apb_expect_read(REG_IRQ_STATUS, 32'h0008_0000, 32'h0008_0000);
  apb_write(REG_IRQ_STATUS, 32'h0008_0000);
  apb_expect_read(REG_IRQ_STATUS, 32'h0);
endtask

// One frame with the interrupt path
task automatic test_single_line();
  bring_up();
  apb_write(REG_IRQ_ENABLE, 32'h1);
  irq_seen = 1'b0;
  run_group(0);
  if (!irq_seen) fail("irq never rose for the ring 0 completion");
  apb_expect_read(REG_IRQ_STATUS, 32'h1, 32'h1);
  apb_write(REG_IRQ_STATUS, 32'h1);
  wait_cycles(4);
  if (irq !== 1'b0) fail("irq still high after IRQ_STATUS was cleared");
endtask

// Rings 0 and 1 stall behind full completion queues while ring 2 runs
task automatic test_dr1_full_cq();
  tb_job job_list[$];
  tb_frame frame_list[$];
  tb_job ring2[$];
  logic [31:0] data;
  int accepted[2];
  bring_up();
  axi_fast();
  select_group(0, job_list, frame_list);
  setup_ring(0, 0, 6, 1);
  setup_ring(1, 0, 6, 1);
  setup_ring(2, 0, 6, 6);
  ring_serviced[0] = 1'b0;
  ring_serviced[1] = 1'b0;
  foreach (job_list[i]) if (job_list[i].ring == 2) ring2.push_back(job_list[i]);
  start_service();
  post_jobs(job_list);
  wait_cycles(64);
  send_frames(frame_list);
  wait_jobs(ring2);
  while (!u_rx.idle()) wait_cycles(8);
  wait_cycles(500);
  $display("[%0d] %s: ring 2 finished %0d frames", cycle, test_name, ring_completed[2]);
  apb_expect_read(ring_reg(2, RING_DROPS), 32'h0);

  // Every ring 0 and 1 frame past the reorder buffer and queue room is dropped
  for (int r = 0; r < 2; r++) begin
    apb_read(ring_reg(r, RING_CONSUMER), data);
    accepted[r] = int'(data[15:0]);
    $display("[%0d] %s: ring %0d accepted %0d frames", cycle, test_name, r, accepted[r]);
    if (accepted[r] != ROB_PER_RING + 2) begin
      fail($sformatf("ring %0d accepted %0d frames with a full queue, expected %0d", r,
                     accepted[r], ROB_PER_RING + 2));
    end
    ring_drops_expected[r] = 40 - accepted[r];
    while (ring_pending[r].size() > accepted[r]) void'(ring_pending[r].pop_back());
    ring_serviced[r] = 1'b1;
  end
  wait_cycles(20000);
  stop_service();
  for (int r = 0; r < 3; r++) begin
    if (ring_pending[r].size() != 0) fail($sformatf("ring %0d: %0d jobs never completed", r,
                                                    ring_pending[r].size()));
    check_ring_counts(r);
  end
endtask

// rst_n in mid-traffic, then a clean run
task automatic test_reset_traffic();
  tb_job job_list[$];
  tb_frame frame_list[$];
  logic [31:0] data;
  bring_up();
  axi_harsh();
  select_group(0, job_list, frame_list);
  setup_rings_for(job_list, 7, 7);
  start_service();
  post_jobs(job_list);
  send_frames(frame_list);
  while (ring_completed[0] + ring_completed[1] < 4) wait_cycles(8);
  wait_cycles($urandom_range(300, 10));
  stop_service();
  $display("[%0d] %s: reset with %0d line frames left and %0d jobs in flight", cycle, test_name,
           u_rx.frames_queued - u_rx.frames_sent, ring_pending[0].size() + ring_pending[1].size());
  apply_reset(7);

  // Everything back at reset values
  apb_expect_read(REG_CODE_VALID, 32'h0);
  apb_expect_read(REG_IRQ_STATUS, 32'h0);
  for (int r = 0; r < 2; r++) begin
    for (int offset = 0; offset <= 'h30; offset += 4) begin
      apb_expect_read(ring_reg(r, 6'(offset)), 32'h0);
    end
  end
  clear_software_state();
  $display("[%0d] %s: registers back at reset values, running the second group", cycle,
           test_name);
  program_all_codes();
  run_group(1);
endtask

// Ring abort under traffic and restart
task automatic test_abort_restart();
  tb_job job_list[$];
  tb_frame frame_list[$];
  logic [31:0] data;
  int consumed;
  bring_up();
  select_group(0, job_list, frame_list);
  setup_rings_for(job_list, 7, 7);
  start_service();
  post_jobs(job_list);
  send_frames(frame_list);
  while (ring_completed[0] < 2 || ring_completed[1] < 2) wait_cycles(8);
  apb_write(ring_reg(0, RING_CONTROL), 32'h2);
  apb_write(ring_reg(1, RING_CONTROL), 32'h2);
  $display("[%0d] %s: rings 0 and 1 aborted", cycle, test_name);
  wait_ring_state(0, RING_STOPPED);
  wait_ring_state(1, RING_STOPPED);
  while (!u_rx.idle()) wait_cycles(8);
  wait_cycles(500);

  // Every consumed descriptor completed once, the rest are discarded
  for (int r = 0; r < 2; r++) begin
    apb_read(ring_reg(r, RING_CONSUMER), data);
    consumed = int'(data[15:0]);
    if (ring_completed[r] != consumed) begin
      fail($sformatf("ring %0d: %0d descriptors consumed but %0d completed after abort", r,
                     consumed, ring_completed[r]));
    end
    if (r == 0) ring_drops_expected[0] = 12 - consumed;
    while (ring_pending[r].size() > 0) void'(ring_pending[r].pop_back());
    ring_prod[r] = consumed;
    apb_write(ring_reg(r, RING_PRODUCER), 32'(consumed));
    apb_expect_read(ring_reg(r, RING_DROPS), 32'(ring_drops_expected[r]));
    $display("[%0d] %s: ring %0d stopped after %0d jobs", cycle, test_name, r, consumed);
    enable_ring(r);
  end
  stop_service();

  // Second group runs to completion
  select_group(1, job_list, frame_list);
  start_service();
  post_jobs(job_list);
  send_frames(frame_list);
  wait_jobs(job_list);
  while (!u_rx.idle()) wait_cycles(8);
  wait_cycles(200);
  stop_service();
  for (int r = 0; r < 2; r++) check_ring_counts(r);
endtask

// Use case 1, sustained receive at ten iterations
task automatic test_uc1_throughput();
  tb_job job_list[$];
  tb_frame frame_list[$];
  tb_code code;
  real bits;
  real cycles;
  real gbps;
  int first;
  int last;
  bring_up();
  axi_fast();
  run_group(0, 6, 6);
  select_group(0, job_list, frame_list);
  code = codes[job_list[0].code_id];
  first = 3;
  last = job_list.size() - 1;
  bits = real'((code.nb - code.mb) * code.z - code.shorten) * real'(last - first);
  cycles = real'(job_list[last].done_cycle - job_list[first].done_cycle);
  gbps = bits / cycles * 0.6;
  $display("%s: %0d frames in the window, %0.0f information bits in %0.0f cycles, %0.2f Gb/s at 600 MHz (target at least 10)",
           test_name, last - first, bits, cycles, gbps);
  if (gbps < 10.0) fail($sformatf("use case 1 throughput %0.2f Gb/s is below 10 Gb/s", gbps));
endtask

// Use case 2, last input beat to last output beat on an idle core
task automatic test_uc2_latency();
  tb_job job_list[$];
  tb_frame frame_list[$];
  tb_job job;
  logic [63:0] last_write;
  logic [63:0] latency;
  bring_up();
  axi_fast();
  run_group(0, 4, 4);
  select_group(0, job_list, frame_list);
  job = job_list[0];
  last_write = u_mem.w_cycle(job.out_addr + 48'(job.out_bytes - 32));
  latency = last_write - u_rx.last_tlast_cycle;
  $display("%s: %0d cycles from the last input beat to the last output beat (target at most 7500)",
           test_name, latency);
  if (latency > 64'd7500) fail($sformatf("use case 2 latency %0d cycles is above 7500", latency));
endtask

task automatic test_drops();
  bring_up();
  setup_ring(1, 1, 4, 4);
  ring_serviced[1] = 1'b1;
  apb_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  run_group(0);
  apb_expect_read(ring_reg(5, RING_DROPS), 32'h1);
  apb_expect_read(REG_IRQ_STATUS, 32'h0002_0000, 32'h0002_0000);
endtask

task automatic run_test(input string name);
  case (name)
    "reset_regs": test_reset_regs();
    "single_line": test_single_line();
    "paused_line": test_paused_line();
    "cq_write_error": test_cq_write_error();
    "rob_flip": test_rob_flip();
    "small_codes", "decode_fail", "all_erasure", "length_errors", "bad_descriptor",
        "code_invalid", "dma_errors", "rx_mem": begin
      bring_up();
      run_group(0);
    end
    "random_traffic": begin
      bring_up_tx();
      axi_harsh();
      u_rx.pause_pct = 4;
      u_tx.ready_pct = 70;
      run_group(0, 3, 3);
      finish_tx_checks();
    end
    "drops": test_drops();
    "dr1_full_cq": test_dr1_full_cq();
    "reset_traffic": test_reset_traffic();
    "abort_restart": test_abort_restart();
    "uc1_throughput": test_uc1_throughput();
    "uc2_latency": test_uc2_latency();
    default: begin
      bit found;
      found = 1'b0;
      run_test_rx(name, found);
      if (!found) run_test_tx(name, found);
      if (!found) run_test_perf(name, found);
      if (!found) run_test_unload(name, found);
      if (!found) run_test_held(name, found);
      if (!found) run_test_sweep(name, found);
      if (!found) run_test_faults2(name, found);
      if (!found) run_test_status(name, found);
      if (!found) run_test_errors(name, found);
      if (!found) run_test_bounds(name, found);
      if (!found) run_test_txcodes(name, found);
      if (!found) run_test_discard(name, found);
      if (!found) run_test_unload_queue(name, found);
      if (!found) run_test_reset_gen(name, found);
      if (!found) run_test_recovery_errors(name, found);
      if (!found) fail($sformatf("unknown test %s", name));
    end
  endcase
  report_cover();
  check_cover(name);
endtask

task automatic check_cover(input string name);
  case (name)
    "single_line", "rx_mem", "uc1_throughput", "uc2_latency": require_status(ST_OK);
    "small_codes", "random_traffic": begin
      require_status(ST_OK);
      require_status(ST_DECODE_FAIL);
      require_count("syndrome check of a good frame", syndrome_checks);
      require_count("CRC check of a good frame", crc_checks);
      if (name == "random_traffic") begin
        require_count("completion queue wrap", phase_zero_count);
        require_count("read data out of order across IDs", u_mem.reordered_reads);
        require_count("B response out of order across IDs", u_mem.reordered_writes);
        require_count("TX frame checked", tx_frames_checked);
      end
    end
    "decode_fail": begin
      require_status(ST_OK);
      require_status(ST_DECODE_FAIL);
    end
    "all_erasure": require_status(ST_DECODE_FAIL);
    "length_errors": begin
      require_status(ST_OK);
      require_status(ST_LENGTH_ERROR);
    end
    "bad_descriptor": require_status(ST_BAD_DESCRIPTOR);
    "code_invalid": require_status(ST_CODE_INVALID);
    "dma_errors": begin
      require_status(ST_DMA_READ_ERROR);
      require_status(ST_DMA_WRITE_ERROR);
    end
    "dr1_full_cq": require_count("completion queue wrap", phase_zero_count);
    "abort_restart": require_status(ST_ABORTED);
    default: ;
  endcase
endtask
