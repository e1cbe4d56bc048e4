// Fault status, reset point, bus load and small code tests

// Lint sees partly read register words as unused
/* verilator lint_off UNUSEDSIGNAL */

// Wait for a CONSUMER count
task automatic f2_wait_consumer(input int ring, input int count);
  logic [31:0] data;
  int waited = 0;
  do begin
    reg_read(ring_reg(ring, RING_CONSUMER), data);
    if (int'(data[15:0]) < count) wait_cycles(16);
    waited += 16;
  end while (int'(data[15:0]) < count && waited < F2_POINT_LIMIT);
  if (int'(data[15:0]) < count) fail($sformatf("ring %0d consumed %0d descriptors, expected %0d",
                                               ring, data[15:0], count));
endtask

// REPEAT_FAULT of a combined job, NO_CORE of a combined and a memory job
task automatic test_fault_status_types();
  tb_job job_list[$];
  tb_frame frame_list[$];
  logic [31:0] status;
  int outcomes[4];
  bit found;
  int first_core;
  int faults_before;
  bring_up();
  classify_macros();
  flip_address_limit = codes[jobs[0].code_id].nb;
  setup_ring(F2_LINE_RING, int'(RING_RX_LINE), 4, 4);
  setup_ring(F2_MEM_RING, int'(RING_RX_MEM), 4, 4);
  start_service();

  // Fault a combined job twice
  reg_write(REG_FAULT_LIMIT, 32'h0);
  reg_write(REG_CORE_CMD, 32'h0000_0C00);
  reg_expect(REG_CORE_STATUS, 32'h3, 32'hF);
  select_group(0, job_list, frame_list);
  defer_jobs(job_list);
  post_jobs(job_list);
  wait_cycles(64);
  send_frames(frame_list);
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
  if (job_list[0].status_seen != int'(ST_REPEAT_FAULT)) begin
    fail($sformatf("combined job completed %s, expected REPEAT_FAULT",
                   status_name(8'(job_list[0].status_seen))));
  end

  // Leave core 2 alone in service
  reg_write(REG_CORE_CMD, 32'h0000_0004);
  reg_write(REG_CORE_CMD, 32'h0000_0300);
  reg_expect(REG_CORE_STATUS, 32'h4, 32'hF);
  reg_write(REG_FAULT_LIMIT, 32'h1);
  reg_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  select_group(1, job_list, frame_list);
  defer_jobs(job_list);
  post_jobs(job_list);
  wait_cycles(64);
  send_frames(frame_list);
  f2_wait_consumer(F2_LINE_RING, int'(ring_prod[F2_LINE_RING]));
  f2_wait_consumer(F2_MEM_RING, int'(ring_prod[F2_MEM_RING]));
  while (!u_rx.idle()) wait_cycles(8);
  wait_cycles(200);
  reg_read(REG_CORE_STATUS, status);
  $display("[%0d] %s: both jobs taken by core 2, CORE_STATUS %08h", cycle, test_name, status);
  faults_before = f2_records(FK_PARITY, -1, -1);
  flip_until_fault(2, RAM_ACC, 40, found);
  finish_group(job_list);
  drain_fault_log();
  reg_expect(REG_CORE_STATUS, 32'h0, 32'hF);
  reg_expect(REG_IRQ_STATUS, 32'h0004_0000, 32'h0004_0000);
  foreach (job_list[i]) f2_check_undecoded(job_list[i], ST_NO_CORE);
  begin
    int named = 0;
    for (int i = 0; i < log_records.size(); i++) begin
      if (log_records[i].kind != FK_PARITY || log_records[i].core != 2) continue;
      foreach (job_list[j]) begin
        if (log_records[i].ring == job_list[j].ring && log_records[i].index == job_list[j].desc_index)
          named++;
      end
    end
    if (f2_records(FK_PARITY, -1, -1) != faults_before + 1 || named != 1) begin
      fail($sformatf("%0d new core faults logged, %0d of core 2 naming a loaded job, expected 1 and 1",
                     f2_records(FK_PARITY, -1, -1) - faults_before, named));
    end
  end

  // Return the cores
  reg_write(REG_CORE_CMD, 32'h0000_000F);
  reg_write(REG_FAULT_LIMIT, 32'h4);
  reg_expect(REG_CORE_STATUS, 32'hF, 32'hF);
  select_group(2, job_list, frame_list);
  post_jobs(job_list);
  wait_cycles(64);
  send_frames(frame_list);
  finish_group(job_list);
  stop_service();
  check_ring_counts(F2_LINE_RING);
  check_ring_counts(F2_MEM_RING);
  require_status(ST_REPEAT_FAULT);
  require_status(ST_NO_CORE);
  require_status(ST_OK);
endtask

// Check for a running unload
function automatic bit f2_unload_running();
  for (int c = 0; c < NUM_CORES && c < crn_tb_probe_pkg::PROBE_CORES; c++) begin
    if (crn_tb_probe_pkg::unload_starts[c] > crn_tb_probe_pkg::unload_done_count[c]) return 1'b1;
  end
  return 1'b0;
endfunction

// Wait for one reset point of the current traffic; 0 when it never came
task automatic f2_wait_reset_point(input string point, input tb_job job_list[$],
                                   input tb_frame frame_list[$], output bit reached);
  int waited = 0;
  reached = 1'b0;
  case (point)
    "idle": begin
      // Let every job complete
      wait_jobs(job_list);
      while (!u_rx.idle()) wait_cycles(8);
      wait_cycles(200);
      stop_service();
      for (int r = 0; r < NUM_RINGS; r++) if (ring_on[r]) check_ring_counts(r);
      f2_wait_cores_idle();
      wait_cycles(100);
      reached = cov_reads_in_flight == 0 && cov_writes_in_flight == 0 && !u_tx.in_frame()
          && u_rx.idle() && !f2_unload_running();
    end
    "unload": begin
      // An unload of these codes lasts tens of cycles, so the point is taken
      // a few cycles into one, and again at the next if that one has ended
      stop_service();
      while (waited < F2_POINT_LIMIT && !reached) begin
        while (waited < F2_POINT_LIMIT && !f2_unload_running()) begin
          wait_cycles(1);
          waited++;
        end
        wait_cycles($urandom_range(3, 0));
        reached = f2_unload_running();
      end
    end
    "egress": begin
      stop_service();
      while (waited < F2_POINT_LIMIT && !u_tx.in_frame()) begin
        wait_cycles(1);
        waited++;
      end
      wait_cycles($urandom_range(60, 4));
      reached = u_tx.in_frame();
    end
    default: fail($sformatf("unknown reset point %s", point));
  endcase
endtask

// rst_n while idle after traffic, in an unload and with a TX frame on the egress
task automatic test_reset_tx_points();
  string points[$] = '{"idle", "unload", "egress"};
  tb_job job_list[$];
  tb_frame frame_list[$];
  bit reached;
  int completed;
  bring_up_tx();
  u_tx.ready_pct = 40;
  foreach (points[p]) begin
    select_group(p, job_list, frame_list);
    setup_rings_for(job_list, 5, 5);
    start_service();
    post_jobs(job_list);
    wait_cycles(64);
    send_frames(frame_list);
    f2_wait_reset_point(points[p], job_list, frame_list, reached);
    stop_service();
    if (!reached) fail($sformatf("reset point %s never reached", points[p]));
    completed = 0;
    foreach (job_list[i]) if (job_list[i].done) completed++;
    $display("[%0d] %s: reset %s: %0d of %0d jobs completed and checked, %0d reads and %0d writes in flight, unload %0s, egress %0s",
             cycle, test_name, points[p], completed, job_list.size(), cov_reads_in_flight,
             cov_writes_in_flight, f2_unload_running() ? "running" : "idle",
             u_tx.in_frame() ? "inside a frame" : "between frames");
    reset_with_first_access($urandom_range(12, 3));
    if (u_tx.in_frame()) fail("egress frame still open in the sink after reset");

    // Drop the sink's frames with the block's reset
    u_tx.frames.delete();
    check_reset_values(F2_TX_RING + 1);
    clear_software_state();
    ring_drops_expected[FIRST_ACCESS_RING] = 1;
    program_codes_tx();
  end

  // Run the last life to completion
  $display("[%0d] %s: last life, every job must complete and match the model", cycle, test_name);
  run_group(points.size(), 5, 5);
  finish_tx_checks();
  require_status(ST_OK);
endtask

// 32 read and 16 write bursts in flight under a slow memory
task automatic test_bursts_in_flight();
  tb_job job_list[$];
  tb_frame frame_list[$];
  bring_up_tx();
  axi_fast();
  u_mem.rd_lat_min = 1500;
  u_mem.rd_lat_max = 1800;
  u_mem.wr_lat_min = 2500;
  u_mem.wr_lat_max = 3000;
  f2_reads_max = 0;
  f2_writes_max = 0;
  select_group(0, job_list, frame_list);
  setup_rings_for(job_list, 4, 4);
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

  // Wait out the write latency, because CQ_TAIL moves only at the last entry's B response
  wait_cycles(int'(u_mem.wr_lat_max) + 500);
  stop_service();
  for (int r = 0; r < NUM_RINGS; r++) if (ring_on[r]) check_ring_counts(r);
  finish_tx_checks();
  $display("[%0d] %s: at most %0d read and %0d write bursts in flight (limits %0d and %0d), reads by ID at the most: descriptor %0d, frame %0d, first copy %0d, payload %0d",
           cycle, test_name, f2_reads_max, f2_writes_max, AXI_RD_OUTSTANDING,
           AXI_WR_OUTSTANDING, f2_reads_by_id_at_max[int'(RD_DESC)], f2_reads_by_id_at_max[int'(RD_FRAME)],
           f2_reads_by_id_at_max[int'(RD_ARQ)], f2_reads_by_id_at_max[int'(RD_PAYLOAD)]);
  if (f2_reads_max > AXI_RD_OUTSTANDING || f2_writes_max > AXI_WR_OUTSTANDING)
    fail("more bursts in flight than the manager may issue");

  // Report the most bursts reached, which the coverage report judges against the limits
  $display("%s: figure: %0d of %0d read bursts and %0d of %0d write bursts in flight at most",
           test_name, f2_reads_max, AXI_RD_OUTSTANDING, f2_writes_max, AXI_WR_OUTSTANDING);
  require_status(ST_OK);
endtask

// Code with the fewest information columns on every job type
task automatic test_kb5_code();
  bring_up_tx();
  if (codes[0].nb - codes[0].mb != 5) fail("the code of this test must have n_b = m_b + 5");
  run_group(0, 4, 4);
  finish_tx_checks();
  require_status(ST_OK);
endtask

// Run one test of this group if the name is one of its tests
task automatic run_test_status(input string name, output bit found);
  found = 1'b1;
  case (name)
    "fault_status_types": test_fault_status_types();
    "reset_tx_points": test_reset_tx_points();
    "bursts_in_flight": test_bursts_in_flight();
    "kb5_code": test_kb5_code();
    default: found = 1'b0;
  endcase
endtask
