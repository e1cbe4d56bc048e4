// Unload testbench kill, flip and case tasks

// Pulse the kill at the chosen point, then check that the job ended cleanly
task automatic run_kill(input kill_mode_e mode, inout int passed, inout int failed);
  int waited;
  int owed;
  int kill_pass;
  int kill_column;
  string outcome;
  waited = 0;
  case (mode)
    KILL_RANDOM: repeat ($urandom_range(nb + 10)) @(negedge clk);
    KILL_SWEEP: begin
      while (!(passes >= 1 && !streaming && done_countdown > 2) && !record_seen &&
             waited < CASE_TIMEOUT) begin
        @(negedge clk);
        waited++;
      end
      repeat ($urandom_range(done_countdown - 1)) @(negedge clk);
    end
    KILL_SAVE: begin
      while (!(passes == 2 && streaming) && !record_seen && waited < CASE_TIMEOUT) begin
        @(negedge clk);
        waited++;
      end
      repeat ($urandom_range(nb)) @(negedge clk);
    end
    default: begin
      while (beats_seen.size() < exp_out_beats + exp_save_beats && waited < CASE_TIMEOUT) begin
        @(negedge clk);
        waited++;
      end
    end
  endcase
  kill_pass = passes;
  kill_column = col_next;

  // Name another buffer of the core first, which must not end the job
  disp_unld_kill_core = disp_unld_job.core;
  disp_unld_kill_buffer = disp_unld_job.buffer ^ CHAN_SEL_W'(1);
  disp_unld_kill = 1'b1;
  @(negedge clk);
  if (unld_disp_kill_ready !== 1'b1) begin
    $display("ERROR case %0d kill not taken", case_index);
    case_errors++;
  end
  disp_unld_kill_buffer = disp_unld_job.buffer;
  @(negedge clk);
  disp_unld_kill = 1'b0;

  // Wait for the kill to end the job, or for the record of a job already done
  waited = 0;
  while (!killed_seen && !(record_seen && done_seen) && waited < CASE_TIMEOUT) begin
    @(negedge clk);
    waited++;
  end
  owed = 0;
  foreach (requests[r]) owed += int'(requests[r].beats);
  if (killed_seen) begin
    kills_done++;
    if (record_seen || done_seen) begin
      $display("ERROR case %0d wrote a record after its kill", case_index);
      case_errors++;
    end
    if (!release_seen) begin
      $display("ERROR case %0d kill did not release the core", case_index);
      case_errors++;
    end
    if (beats_seen.size() != owed) begin
      $display("ERROR case %0d kill left %0d beats for %0d requested", case_index,
               beats_seen.size(), owed);
      case_errors++;
    end
  end else if (record_seen && done_seen) begin
    kills_ignored++;
    if (!kill_at_record) begin
      $display("ERROR case %0d kill in pass %0d ignored before the record was taken", case_index,
               kill_pass);
      case_errors++;
    end
    check_memory(disp_unld_job.job.desc.addr_out[AXI_ADDR_W-1:0],
                 disp_unld_job.job.desc.addr_save[AXI_ADDR_W-1:0], -1);
  end else begin
    $display("ERROR case %0d neither killed nor done", case_index);
    case_errors++;
  end

  // The unit takes the next job at once
  repeat (2) @(negedge clk);
  if (!unld_disp_ready) begin
    $display("ERROR case %0d unit not ready after the kill", case_index);
    case_errors++;
  end
  if (case_errors == 0) begin
    passed++;
    outcome = killed_seen ? "job ended" : "record already written";
    $display("PASS case %0d: kill at point %0d (%s) in pass %0d at column %0d of %0d, %s",
             case_index, int'(mode), mode.name(), kill_pass, kill_column, nb, outcome);
  end else begin
    failed++;
    $display("FAIL case %0d: killed at point %0d (%s)", case_index, int'(mode), mode.name());
  end
endtask

// Hold the write client until words wait in the queue RAM, then flip the oldest of them
task automatic flip_queued_word(input flip_mode_e flip, output int beat, output int address);
  int ids[$];
  int waited;
  int slice;
  int bits[2];
  beat = -1;
  address = -1;
  crn_macro_pkg::find_wrappers("u_dut.u_out_ram", ids);
  if (ids.size() != 1) begin
    $display("ERROR case %0d no single queue RAM in the wrapper registry (%0d found)", case_index,
             ids.size());
    case_errors++;
    return;
  end
  hold_write = 1;
  waited = 0;
  while (u_dut.u_queue.ram_count_q < 2 && waited < FLIP_WAIT) begin
    @(negedge clk);
    waited++;
  end
  repeat (2) @(negedge clk);
  if (u_dut.u_queue.ram_count_q < 2) begin
    $display("ERROR case %0d queue RAM never held two words", case_index);
    case_errors++;
    hold_write = 0;
    return;
  end
  address = int'(u_dut.u_queue.rd_ptr_q);
  beat = beats_seen.size() + int'(u_dut.u_queue.stage_count_q);
  slice = $urandom_range(3);
  bits[0] = slice * QUEUE_SLICE_W + $urandom_range(QUEUE_SLICE_W - 1);
  bits[1] = slice * QUEUE_SLICE_W +
      (bits[0] % QUEUE_SLICE_W + 1 + $urandom_range(QUEUE_SLICE_W - 2)) % QUEUE_SLICE_W;
  for (int f = 0; f < ((flip == FLIP_DOUBLE) ? 2 : 1); f++) begin
    bit flops;
    int id;
    int word;
    if (!crn_macro_pkg::request_flip(ids[0], address, bits[f], flops, id, word)) begin
      $display("ERROR case %0d no storage for bit %0d of queue word %0d", case_index, bits[f],
               address);
      case_errors++;
    end
    @(negedge clk);
    crn_macro_pkg::clear_flip();
  end
  hold_write = 0;
endtask

// Run the current case, with a flip of a queued word if asked
task automatic run_case(input flip_mode_e flip, inout int passed, inout int failed);
  int waited;
  int flip_beat;
  int flip_addr;
  logic [AXI_ADDR_W-1:0] addr_out;
  logic [AXI_ADDR_W-1:0] addr_save;

  flip_beat = -1;
  flip_addr = -1;
  status_expected = exp_status;
  // An uncorrectable queue word ends the job ECC_ERROR
  if (flip == FLIP_DOUBLE) exp_status = int'(ST_ECC_ERROR);

  // Start the job
  log_events.delete();
  log_lost = 0;
  requests.delete();
  beats_seen.delete();
  rsp_delay.delete();
  answered = 0;
  responses_sent = 0;
  record_seen = 0;
  release_seen = 0;
  done_seen = 0;
  killed_seen = 0;
  kill_at_record = 0;
  stop_stream = 0;
  case_errors = 0;
  passes = 0;
  streaming = 0;
  done_countdown = -1;
  addr_out = 48'h0010_0000_0000 + AXI_ADDR_W'(case_index) * 48'h1_0000;
  addr_save = 48'h0020_0000_0000 + AXI_ADDR_W'(case_index) * 48'h1_0000;
  disp_unld_job = '0;
  disp_unld_job.core = CORE_W'(core);
  disp_unld_job.buffer = CHAN_SEL_W'(case_index % 3);
  disp_unld_job.rob_index = ROB_ADDR_W'(case_index % ROB_RECORDS);
  disp_unld_job.retried = case_index % 2 != 0;
  disp_unld_job.job.kind = JOB_MEM;
  disp_unld_job.job.ring = RING_W'(case_index % NUM_RINGS);
  disp_unld_job.job.desc_index = RING_IDX_W'(case_index);
  disp_unld_job.job.desc.tag = tag;
  disp_unld_job.job.desc.addr_out = 64'(addr_out);
  disp_unld_job.job.desc.addr_save = 64'(addr_save);
  disp_unld_job.job.desc.ctrl.whole_codeword = whole != 0;
  disp_unld_job.job.desc.ctrl.save_on_fail = save != 0;
  disp_unld_job.code.code_id = CODE_ID_W'(case_index % NUM_CODES);
  disp_unld_job.code.generation = GEN_W'(case_index);
  disp_unld_job.code.z = Z_W'(z);
  disp_unld_job.code.n_b = NB_W'(nb);
  disp_unld_job.code.m_b = MB_W'(mb);
  disp_unld_job.code.shorten = POS_W'(shorten);
  disp_unld_job.code.puncture = POS_W'(puncture);
  disp_unld_job.code.crc_en = crc_en != 0;
  disp_unld_job.result.iterations = ITER_W'(iterations);
  disp_unld_job.result.converged = converged != 0;
  disp_unld_job.result.unsat = UNSAT_W'(unsat);
  full_rate = case_index == 0 && flip == FLIP_NONE;
  slow_write = case_index % 2 == 1;
  write_stall = 0;

  disp_unld_valid = 1'b1;
  waited = 0;
  while (!unld_disp_ready && waited < CASE_TIMEOUT) begin
    @(negedge clk);
    waited++;
  end
  if (!unld_disp_ready) begin
    $display("FAIL case %0d: unload never ready for a job within %0d cycles", case_index,
             CASE_TIMEOUT);
    failed++;
  end
  @(negedge clk);
  disp_unld_valid = 1'b0;

  if (kill_mode != KILL_NONE) begin
    run_kill(kill_mode, passed, failed);
    exp_status = status_expected;
    return;
  end

  if (flip != FLIP_NONE) flip_queued_word(flip, flip_beat, flip_addr);

  // Wait for the record
  waited = 0;
  while (!(record_seen && done_seen) && waited < CASE_TIMEOUT) begin
    @(negedge clk);
    waited++;
  end
  if (!record_seen || !done_seen || !release_seen) begin
    $display("ERROR case %0d timed out (record %0d, release %0d, done %0d)", case_index,
             record_seen, release_seen, done_seen);
    case_errors++;
  end
  check_memory(addr_out, addr_save, flip == FLIP_DOUBLE ? flip_beat : -1);
  check_queue_log(flip, flip_addr);
  // The first case runs with the core and the write path at full rate
  if (case_index == 0 && flip == FLIP_NONE) begin
    if (nb == COL_MAX && z == LANES_MAX && last_beat_cycle - start_cycle <= RATE_LIMIT) begin
      passed++;
      $display(
          "PASS unload_rate: %0d columns at Z=%0d in %0d cycles from start to last output beat, limit %0d",
          nb, z, last_beat_cycle - start_cycle, RATE_LIMIT);
    end else begin
      failed++;
      $display(
          "FAIL unload_rate: %0d columns at Z=%0d in %0d cycles from start to last output beat, limit %0d",
          nb, z, last_beat_cycle - start_cycle, RATE_LIMIT);
    end
  end
  full_rate = 0;

  if (case_errors == 0) begin
    passed++;
    $display(
        "PASS case %0d: Z=%0d n_b=%0d S=%0d P=%0d crc=%0d whole=%0d status=%0d save=%0d beats%s",
        case_index, z, nb, shorten, puncture, crc_en, whole, exp_status, exp_save_beats,
        flip_label(flip, flip_beat, flip_addr));
  end else begin
    failed++;
    $display("FAIL case %0d: Z=%0d n_b=%0d S=%0d P=%0d crc=%0d whole=%0d%s", case_index, z, nb,
             shorten, puncture, crc_en, whole, flip_label(flip, flip_beat, flip_addr));
  end
  exp_status = status_expected;
endtask
