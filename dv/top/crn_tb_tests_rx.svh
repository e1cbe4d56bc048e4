// Receive robustness and fault recovery tests

// Lint sees partly read register words as unused
/* verilator lint_off UNUSEDSIGNAL */

localparam int RESET_POINT_LIMIT = 200000;
localparam int FIRST_ACCESS_RING = 6;

// Line frames of every team code paused inside and across column words
task automatic test_line_pauses();
  int frames_with_pause = 0;
  bring_up();
  foreach (frames[i]) if (frames[i].pause.size() > 0) frames_with_pause++;
  $display("[%0d] %s: %0d of %0d frames carry pauses", cycle, test_name, frames_with_pause,
           frames.size());
  run_group(0, 4, 4);
  $display("[%0d] %s: %0d pauses taken, %0d cycles with TVALID held low for them", cycle,
           test_name, u_rx.pauses_taken, u_rx.pause_cycles);
  require_count("pause of the line source", u_rx.pauses_taken);
  require_status(ST_OK);
endtask

// Reset the block with a line frame, an APB read and open AXI ready in the
// first cycle after it leaves reset
task automatic reset_with_first_access(input int low_cycles);
  logic [63:0] data[$];
  logic [63:0] user[$];
  int unsigned reads_before;
  int unsigned writes_before;
  tb_code code;
  #0.3 rst_n = 1'b0;
  repeat (low_cycles) @(posedge clk);

  // A frame for a ring that reset left DISABLED, valid from before the release
  code = codes[0];
  for (int i = 0; i < (code.nb * code.z - code.shorten - code.puncture + 63) / 64; i++) begin
    data.push_back({$urandom(), $urandom()});
    user.push_back('0);
  end
  u_rx.gap_pct = 0;
  u_rx.frame_gap_pct = 0;
  #0.4 rst_n = 1'b1;
  u_rx.push_frame(RING_W'(FIRST_ACCESS_RING), data, user);
  reads_before = u_mem.read_bursts;
  writes_before = u_mem.write_bursts;
  repeat (2) @(posedge clk);
  reg_expect(REG_ID, CRN_ID_VALUE);
  while (!u_rx.idle()) wait_cycles(1);
  wait_cycles(20);
  reg_expect(ring_reg(FIRST_ACCESS_RING, RING_DROPS), 32'h1);
  reg_expect(REG_IRQ_STATUS, 32'h0002_0000);
  reg_write(REG_IRQ_STATUS, 32'h0002_0000);
  if (u_mem.read_bursts != reads_before || u_mem.write_bursts != writes_before) begin
    fail($sformatf("%0d reads and %0d writes issued after reset with every ring disabled",
                   u_mem.read_bursts - reads_before, u_mem.write_bursts - writes_before));
  end
  $display("[%0d] %s: first-cycle APB read and line frame after reset handled, frame dropped",
           cycle, test_name);
endtask

// Registers back at their reset values after a reset in mid-traffic
task automatic check_reset_values(input int rings_used);
  reg_expect(REG_CODE_VALID, 32'h0);
  reg_expect(REG_CORE_STATUS, 32'h0000_000F);
  reg_expect(REG_CORE_FAULTS, 32'h0);
  reg_expect(REG_LOG_STATUS, 32'h0);
  for (int r = 0; r < rings_used; r++) begin
    for (int offset = 0; offset <= 'h30; offset += 4) begin
      reg_expect(ring_reg(r, 6'(offset)), 32'h0);
    end
  end
endtask

// Wait for one reset point of the current traffic; 0 when it never came
task automatic wait_reset_point(input string point, input tb_job job_list[$], output bit reached);
  logic [31:0] data;
  int waited = 0;
  reached = 1'b0;
  case (point)
    "line": begin
      while (waited < RESET_POINT_LIMIT && !(u_rx.frames_sent >= 2 && !u_rx.frame_start
                                             && rx_tvalid)) begin
        wait_cycles(1);
        waited++;
      end
      reached = waited < RESET_POINT_LIMIT;
    end
    "axi": begin
      while (waited < RESET_POINT_LIMIT && !(u_mem.reads_outstanding() > 0
                                             && u_mem.writes_outstanding() > 0)) begin
        wait_cycles(1);
        waited++;
      end
      reached = waited < RESET_POINT_LIMIT;
    end
    "decode": begin
      do begin
        reg_read(REG_CORE_STATUS, data);
        waited += 4;
      end while (waited < RESET_POINT_LIMIT && data[11:8] == 0);
      wait_cycles($urandom_range(400, 50));
      reg_read(REG_CORE_STATUS, data);
      reached = data[11:8] != 0;
    end
    "unload": begin
      while (waited < RESET_POINT_LIMIT && !reached) begin
        foreach (job_list[i]) begin
          tb_job job = job_list[i];
          if (!job.done && job.out_bytes > 32 && u_mem.written(job.out_addr)
              && !u_mem.written(job.out_addr + 48'(job.out_bytes - 32))) begin
            reached = 1'b1;
          end
        end
        wait_cycles(1);
        waited++;
      end
    end
    "apb": begin
      // Reset lands in the access phase of a register write
      while (waited < RESET_POINT_LIMIT && ring_completed[0] + ring_completed[1] < 2) begin
        wait_cycles(8);
        waited += 8;
      end

      // The service loop stops first, so that no access of its own spans the reset
      stop_service();
      fork
        apb_write(REG_IRQ_ENABLE, 32'h0000_00FF);
      join_none
      @(posedge apb_penable);
      #0.2;
      reached = apb_psel && apb_penable;
    end
    default: fail($sformatf("unknown reset point %s", point));
  endcase
endtask

// rst_n at several points of traffic, checked traffic in every life
task automatic test_reset_points();
  string points[$] = '{"line", "axi", "apb", "decode", "unload"};
  tb_job job_list[$];
  tb_frame frame_list[$];
  bit reached;
  int completed;
  bring_up();

  // Long memory latency keeps bursts outstanding for the AXI reset point
  u_mem.rd_lat_min = 60;
  u_mem.rd_lat_max = 300;
  u_mem.wr_lat_min = 60;
  u_mem.wr_lat_max = 300;
  foreach (points[p]) begin
    select_group(p, job_list, frame_list);
    setup_rings_for(job_list, 5, 5);
    start_service();
    if (points[p] == "axi") begin
      tb_job line_jobs[$];
      tb_job memory_jobs[$];
      int waited = 0;

      // Post the memory jobs once a write is outstanding, and hold B
      // responses until a read is, because this traffic otherwise reads
      // everything before its first write
      foreach (job_list[i]) begin
        if (job_list[i].kind == int'(RING_RX_MEM)) memory_jobs.push_back(job_list[i]);
        else line_jobs.push_back(job_list[i]);
      end
      u_mem.b_hold_max = 2000;
      post_jobs(line_jobs);
      wait_cycles(64);
      send_frames(frame_list);
      while (u_mem.writes_outstanding() == 0 && waited < RESET_POINT_LIMIT) begin
        wait_cycles(1);
        waited++;
      end
      post_jobs(memory_jobs);
    end else begin
      post_jobs(job_list);
      wait_cycles(64);
      send_frames(frame_list);
    end
    wait_reset_point(points[p], job_list, reached);
    u_mem.b_hold_max = 0;
    stop_service();
    if (!reached) fail($sformatf("reset point %s never reached", points[p]));
    completed = 0;
    foreach (job_list[i]) if (job_list[i].done) completed++;
    $display("[%0d] %s: reset %s: %0d of %0d jobs completed and checked, %0d reads and %0d writes outstanding, line %0s",
             cycle, test_name, points[p], completed, job_list.size(),
             u_mem.reads_outstanding(), u_mem.writes_outstanding(),
             u_rx.frame_start ? "between frames" : "mid-frame");
    reset_with_first_access($urandom_range(12, 3));
    if (points[p] == "apb") begin
      if (u_apb.abandoned_count == 0) fail("no APB access was cut by the reset");
    end
    check_reset_values(4);
    clear_software_state();
    ring_drops_expected[FIRST_ACCESS_RING] = 1;
    program_all_codes();
  end

  // Last life runs to completion
  $display("[%0d] %s: last life, every job must complete and match the model", cycle,
           test_name);
  run_group(points.size(), 5, 5);
  $display("[%0d] %s: B responses held for %0d cycles in all", cycle, test_name, u_mem.b_held);
endtask

// True while some job of the list has the first line of an image written and not the last
function automatic bit image_in_progress(input tb_job job_list[$], input bit saved);
  foreach (job_list[i]) begin
    tb_job job = job_list[i];
    logic [47:0] addr = saved ? job.save_addr : job.out_addr;
    int bytes = saved ? job.save_data.size() * 32 : job.out_bytes;
    if (!job.done && bytes > 32 && u_mem.written(addr) && !u_mem.written(addr + 48'(bytes - 32)))
      return 1'b1;
  end
  return 1'b0;
endfunction

// Abort a ring when an image write is under way, then check and restart it
task automatic abort_during_image(input int ring, input tb_job job_list[$], input int frame_count,
                                  input bit saved);
  logic [31:0] data;
  int consumed;
  int waited = 0;
  string what = saved ? "a saved copy" : "an output";
  while (!image_in_progress(job_list, saved) && waited < RESET_POINT_LIMIT) begin
    wait_cycles(1);
    waited++;
  end
  if (waited >= RESET_POINT_LIMIT) fail($sformatf("ring %0d: no write of %s was seen to abort", ring,
                                                  what));
  reg_write(ring_reg(ring, RING_CONTROL), 32'h2);
  $display("[%0d] %s: ring %0d aborted during the write of %s", cycle, test_name, ring, what);
  wait_ring_state(ring, RING_STOPPED);
  while (!u_rx.idle()) wait_cycles(8);
  wait_cycles(500);

  // Every consumed descriptor completed once, the rest are discarded
  reg_read(ring_reg(ring, RING_CONSUMER), data);
  consumed = int'(data[15:0]);
  if (ring_completed[ring] != consumed) begin
    fail($sformatf("ring %0d: %0d descriptors consumed but %0d completed after abort", ring,
                   consumed, ring_completed[ring]));
  end
  if (frame_count > 0) ring_drops_expected[ring] += frame_count - consumed;
  while (ring_pending[ring].size() > 0) void'(ring_pending[ring].pop_back());
  ring_prod[ring] = consumed;
  reg_write(ring_reg(ring, RING_PRODUCER), 32'(consumed));
  reg_expect(ring_reg(ring, RING_DROPS), 32'(ring_drops_expected[ring]));
  foreach (job_list[i]) begin
    if (job_list[i].done && job_list[i].status_seen == int'(ST_ABORTED)) begin
      $display("[%0d] %s: ring %0d job %0d completed ABORTED", cycle, test_name, ring,
               job_list[i].id);
    end
  end

  // Cores free again, and the ring runs
  reg_read(REG_CORE_STATUS, data);
  if (data[3:0] != 4'hF || data[11:8] != 0) begin
    fail($sformatf("CORE_STATUS %08h after the abort, expected every core in service and idle",
                   data));
  end
  $display("[%0d] %s: ring %0d stopped after %0d jobs, cores idle", cycle, test_name, ring,
           consumed);
  enable_ring(ring);
endtask

// Ring abort during an unload and during a save on failure
task automatic test_abort_unload();
  tb_job job_list[$];
  tb_frame frame_list[$];
  bring_up();
  setup_ring(0, 0, 5, 5);
  setup_ring(1, 1, 5, 5);
  start_service();

  // Line jobs, aborted in an unload
  select_group(0, job_list, frame_list);
  post_jobs(job_list);
  wait_cycles(64);
  send_frames(frame_list);
  abort_during_image(0, job_list, frame_list.size(), 1'b0);

  // Failing memory jobs, aborted while a channel copy is saved
  select_group(1, job_list, frame_list);
  post_jobs(job_list);
  abort_during_image(1, job_list, 0, 1'b1);

  // Traffic after the restart
  select_group(2, job_list, frame_list);
  post_jobs(job_list);
  wait_cycles(64);
  send_frames(frame_list);
  wait_jobs(job_list);
  while (!u_rx.idle()) wait_cycles(8);
  wait_cycles(200);
  stop_service();
  check_ring_counts(0);
  check_ring_counts(1);
  require_status(ST_OK);
  require_status(ST_DECODE_FAIL);
endtask

// Run one test of this group if the name is one of its tests
task automatic run_test_rx(input string name, output bit found);
  found = 1'b1;
  case (name)
    "line_pauses": test_line_pauses();
    "reset_points": test_reset_points();
    "abort_unload": test_abort_unload();
    "uc3_flips": test_uc3_flips();
    "repeat_fault": test_repeat_fault();
    "watchdog_expiry": test_watchdog_expiry();
    "dr3_no_core": test_dr3_no_core();
    "dr2_oldest_fault": test_dr2_oldest_fault();
    "core_remove": test_core_remove();
    "abort_redecode": test_abort_redecode();
    "fault_log_multi": test_fault_log_multi();
    "all_buffers_faulted": test_all_buffers_faulted();
    "redecode_line_rate": test_redecode_line_rate();
    default: found = 1'b0;
  endcase
endtask
