// Transmit and memory-frame throughput tests

// Lint sees partly read register words as unused
/* verilator lint_off UNUSEDSIGNAL */

// Payload bytes that a TX job reads
function automatic int payload_bytes(input tb_code code);
  return ((code.nb - code.mb) * code.z - code.shorten - 32 * int'(code.crc) + 255) / 256 * 32;
endfunction

// First payload read of a TX job, all ones when none was seen
function automatic logic [63:0] payload_read_cycle(input tb_job job);
  logic [47:0] lo = job.desc[175:128];
  logic [47:0] hi = lo + 48'(payload_bytes(codes[job.code_id]) - 1);
  foreach (perf_ar_addr[i]) begin
    if (perf_ar_addr[i] >= lo && perf_ar_addr[i] <= hi) return perf_ar_cycle[i];
  end
  return '1;
endfunction

// Memory with one fixed read latency and every other channel at full rate
function automatic void axi_fixed_read_latency(input int unsigned latency);
  axi_fast();
  u_mem.rd_lat_min = latency;
  u_mem.rd_lat_max = latency;
endfunction

// Idle egress cycles inside and between frames, tx_tready being always high
function automatic int unsigned report_egress_gaps(input tb_job job_list[$]);
  int unsigned gaps = 0;
  int unsigned idle_inside = 0;
  int unsigned worst = 0;
  int unsigned beats = 0;
  logic [63:0] span;
  if (u_tx.frames.size() != job_list.size()) begin
    fail($sformatf("%0d egress frames for %0d TX jobs", u_tx.frames.size(), job_list.size()));
    return 0;
  end
  foreach (u_tx.frames[i]) begin
    tb_code code = codes[job_list[i].code_id];
    int unsigned size = u_tx.frames[i].data.size();
    int unsigned idle = int'(u_tx.frames[i].last_cycle - u_tx.frames[i].first_cycle) + 1 - size;
    string after = "";
    string runs = "";
    foreach (perf_idle_frame[r]) begin
      if (perf_idle_frame[r] == i) begin
        runs = {runs, $sformatf(" %0d before beat %0d,", perf_idle_length[r], perf_idle_beat[r])};
      end
    end
    if (runs != "") runs = {" (", runs.substr(1, runs.len() - 2), ")"};
    beats += size;
    idle_inside += idle;
    if (i + 1 < u_tx.frames.size()) begin
      int unsigned gap = int'(u_tx.frames[i + 1].first_cycle - u_tx.frames[i].last_cycle) - 1;
      tb_code next = codes[job_list[i + 1].code_id];
      logic [63:0] read = payload_read_cycle(job_list[i + 1]);
      string when;
      gaps += gap;
      if (gap > worst) worst = gap;
      if (read == '1) when = "no payload read seen";
      else if (read <= u_tx.frames[i].last_cycle) begin
        when = $sformatf("its payload read issued %0d cycles before this frame's last beat",
                         u_tx.frames[i].last_cycle - read);
      end else begin
        when = $sformatf("its payload read issued %0d cycles after this frame's last beat",
                         read - u_tx.frames[i].last_cycle);
      end
      after = $sformatf(", then %0d idle cycles before frame %0d (code %0d, Z %0d, %s)", gap,
                        i + 1, next.id, next.z, when);
    end
    $display("[%0d] %s: frame %0d (code %0d, Z %0d): %0d beats in cycles %0d to %0d, %0d idle inside%s%s",
             cycle, test_name, i, code.id, code.z, size, u_tx.frames[i].first_cycle,
             u_tx.frames[i].last_cycle, idle, runs, after);
  end
  span = u_tx.frames[$].last_cycle - u_tx.frames[0].first_cycle + 1;
  $display("%s: figure: %0d idle egress cycles between %0d frames (worst gap %0d), %0d idle inside frames, %0d beats in %0d cycles from the first beat to the last (target: no idle cycle)",
           test_name, gaps, u_tx.frames.size(), worst, idle_inside, beats, span);
  if (gaps != 0 || idle_inside != 0) begin
    fail($sformatf("egress idle for %0d cycles between frames and %0d inside frames, target none",
                   gaps, idle_inside));
  end
  return gaps + idle_inside;
endfunction

// Idle egress cycles from the last beat of the first frame on
//
// The egress may idle inside a frame whose Z is below 64, so those cycles are
// printed on their own and left out of the target.
function automatic void report_rotation_gaps(input tb_job job_list[$]);
  int unsigned gaps = 0;
  int unsigned idle_wide = 0;
  int unsigned idle_narrow = 0;
  int unsigned worst = 0;
  if (u_tx.frames.size() != job_list.size()) begin
    fail($sformatf("%0d egress frames for %0d TX jobs", u_tx.frames.size(), job_list.size()));
    return;
  end
  foreach (u_tx.frames[i]) begin
    tb_code code = codes[job_list[i].code_id];
    int unsigned size = u_tx.frames[i].data.size();
    int unsigned idle = int'(u_tx.frames[i].last_cycle - u_tx.frames[i].first_cycle) + 1 - size;
    int unsigned gap = 0;
    string read_text = "";
    if (i > 0) begin
      logic [63:0] read = payload_read_cycle(job_list[i]);
      gap = int'(u_tx.frames[i].first_cycle - u_tx.frames[i - 1].last_cycle) - 1;
      gaps += gap;
      if (gap > worst) worst = gap;
      if (code.z >= 64) idle_wide += idle;
      else idle_narrow += idle;
      if (read == '1) read_text = ", no payload read seen";
      else begin
        read_text = $sformatf(", payload read issued at cycle %0d, %0d cycles before the previous last beat",
                              read, longint'(u_tx.frames[i - 1].last_cycle) - longint'(read));
      end
    end
    $display("[%0d] %s: frame %0d (code %0d, Z %0d, %0d entries): %0d idle cycles before it, %0d beats in cycles %0d to %0d, %0d idle inside%s",
             cycle, test_name, i, code.id, code.z, code.count, gap, size,
             u_tx.frames[i].first_cycle, u_tx.frames[i].last_cycle, idle, read_text);
  end
  $display("%s: figure: %0d idle egress cycles between %0d frames (worst gap %0d), %0d idle inside frames of Z 64 and above, after the first frame (target: none); %0d idle inside frames of Z below 64, which the egress may take",
           test_name, gaps, u_tx.frames.size(), worst, idle_wide, idle_narrow);
  if (gaps != 0 || idle_wide != 0) begin
    fail($sformatf("egress idle for %0d cycles between frames and %0d inside frames of Z 64 and above after the first frame, target none",
                   gaps, idle_wide));
  end
endfunction

// Back-to-back TX frames with every descriptor posted ahead
task automatic test_tx_b2b();
  tb_job job_list[$];
  tb_frame frame_list[$];
  bring_up_tx();
  axi_fixed_read_latency(PERF_READ_LATENCY);
  select_group(0, job_list, frame_list);
  setup_rings_for(job_list, 4, 4);
  start_service();
  perf_ar_log = 1'b1;
  post_jobs(job_list);
  $display("[%0d] %s: %0d TX jobs posted, read latency %0d cycles", cycle, test_name,
           job_list.size(), PERF_READ_LATENCY);
  wait_jobs(job_list);
  end_checks();
  if (test_name == "tx_b2b_rotate") report_rotation_gaps(job_list);
  else void'(report_egress_gaps(job_list));
  require_count("TX frame checked", tx_frames_checked);
  if (tx_frames_checked != job_list.size()) begin
    fail($sformatf("%0d of %0d TX frames checked against the model", tx_frames_checked,
                   job_list.size()));
  end
endtask

// Abort of the TX ring while job n is on the egress and job n+1 is read or encoded
task automatic test_tx_abort_overlap();
  tb_job job_list[$];
  tb_frame frame_list[$];
  tb_job next_job;
  logic [63:0] abort_cycle;
  logic [31:0] data;
  int consumed;
  int delay;
  int last_safe;
  bring_up_tx();
  axi_fixed_read_latency(PERF_READ_LATENCY);
  u_tx.ready_pct = 50;
  select_group(0, job_list, frame_list);
  setup_rings_for(job_list, 4, 4);
  start_service();

  // Watch the payload read of job n+1
  next_job = job_list[PERF_OVERLAP_JOB + 1];
  perf_watch_lo = next_job.desc[175:128];
  perf_watch_hi = perf_watch_lo + 48'(payload_bytes(codes[next_job.code_id]) - 1);
  perf_watch_on = 1'b1;
  post_jobs(job_list);

  // Job n on the egress
  while (!(u_tx.frames.size() == PERF_OVERLAP_JOB && u_tx.in_frame())) wait_cycles(1);
  $display("[%0d] %s: frame of job %0d started on the egress", cycle, test_name,
           PERF_OVERLAP_JOB);

  // Job n+1 read or in the core, else frame n near its end
  last_safe = tx_expect[job_list[PERF_OVERLAP_JOB].id].beats.size() - PERF_ABORT_MARGIN;
  while (!perf_watch_hit && u_tx.frames.size() == PERF_OVERLAP_JOB
         && u_tx.current.data.size() < last_safe) begin
    wait_cycles(1);
  end
  if (perf_watch_hit && u_tx.frames.size() == PERF_OVERLAP_JOB) begin
    $display("[%0d] %s: payload read of job %0d issued at cycle %0d, beat %0d of frame %0d",
             cycle, test_name, PERF_OVERLAP_JOB + 1, perf_watch_cycle, perf_watch_beat,
             PERF_OVERLAP_JOB);
    delay = $urandom_range(PERF_ABORT_DELAY_MAX, 0);
    for (int i = 0; i < delay && u_tx.frames.size() == PERF_OVERLAP_JOB
         && u_tx.current.data.size() < last_safe; i++) begin
      wait_cycles(1);
    end
  end else begin
    fail($sformatf("no payload read of job %0d while job %0d was on the egress with %0d beats to go, so job n+1 is never read or encoded during frame n",
                   PERF_OVERLAP_JOB + 1, PERF_OVERLAP_JOB, PERF_ABORT_MARGIN));
  end
  $display("[%0d] %s: aborting TX ring at beat %0d of frame %0d", cycle, test_name,
           u_tx.current.data.size(), PERF_OVERLAP_JOB);
  abort_cycle = cycle;
  apb_write(ring_reg(TX_RING, RING_CONTROL), 32'h2);
  wait_ring_state(TX_RING, RING_STOPPED);
  wait_cycles(500);
  apb_read(ring_reg(TX_RING, RING_CONSUMER), data);
  consumed = int'(data[15:0]);
  $display("[%0d] %s: ring stopped with %0d descriptors consumed of %0d posted", cycle, test_name,
           consumed, job_list.size());

  // Frame n ends, cut or whole, and nothing else leaves
  if (u_tx.in_frame()) fail("egress frame still open after the ring stopped");
  if (u_tx.frames.size() != PERF_OVERLAP_JOB + 1) begin
    fail($sformatf("%0d egress frames after the abort, expected %0d", u_tx.frames.size(),
                   PERF_OVERLAP_JOB + 1));
  end else if (u_tx.frames[PERF_OVERLAP_JOB].cut) begin
    if (u_tx.frames[PERF_OVERLAP_JOB].data[$] != '0) begin
      fail($sformatf("discard beat of the cut frame carries TDATA %016h",
                     u_tx.frames[PERF_OVERLAP_JOB].data[$]));
    end
    $display("[%0d] %s: frame %0d cut after %0d beats, discard beat %0d cycles after the abort write began",
             cycle, test_name, PERF_OVERLAP_JOB, u_tx.frames[PERF_OVERLAP_JOB].data.size(),
             u_tx.frames[PERF_OVERLAP_JOB].last_cycle - abort_cycle);
  end

  // Completions: every consumed job once, the overlap jobs among them
  for (int i = 0; i < job_list.size(); i++) begin
    tb_job job = job_list[i];
    if (i < consumed && !job.done) fail($sformatf("consumed TX job %0d never completed", i));
    if (i >= consumed && job.done) fail($sformatf("TX job %0d completed but was never consumed", i));
    if (!job.done) continue;
    $display("[%0d] %s: job %0d completed %s, generation %0d", cycle, test_name, i,
             status_name(8'(job.status_seen)), job.entry_seen[27:20]);
    if (i > PERF_OVERLAP_JOB && job.status_seen != int'(ST_ABORTED)) begin
      fail($sformatf("TX job %0d after the frame on the egress completed %s, expected ABORTED", i,
                     status_name(8'(job.status_seen))));
    end
    if (job.status_seen == int'(ST_ABORTED) && job.entry_seen[27:20] != code_gen[job.code_id]) begin
      fail($sformatf("ABORTED TX job %0d reports generation %0d, the code used has %0d", i,
                     job.entry_seen[27:20], code_gen[job.code_id]));
    end
  end
  if (consumed < PERF_OVERLAP_JOB + 1) fail("job n not consumed at the abort");
  if (perf_watch_hit && perf_watch_cycle < abort_cycle && consumed < PERF_OVERLAP_JOB + 2) begin
    fail($sformatf("job %0d payload was read before the abort but the job was not consumed",
                   PERF_OVERLAP_JOB + 1));
  end
  if (tx_complete_aborted != 0) begin
    fail($sformatf("%0d TX jobs completed ABORTED after their whole frame was sent",
                   tx_complete_aborted));
  end

  // Restart on the remaining descriptors set back, then the second group
  while (ring_pending[TX_RING].size() > 0) void'(ring_pending[TX_RING].pop_back());
  ring_prod[TX_RING] = consumed;
  apb_write(ring_reg(TX_RING, RING_PRODUCER), 32'(consumed));
  enable_ring(TX_RING);
  perf_watch_on = 1'b0;
  run_more(1);
  end_checks();
  require_status(ST_ABORTED);
  require_count("TX frame checked", tx_frames_checked);
endtask

// Combined line frames while memory frames share the read channel
//
// A stall counts once the frame has had its first L + 16 cycles, L being the
// first-copy latency from the AR handshake of its first burst to that burst's
// first beat, and once its first beat has been taken, so that a wait for a
// core buffer before the frame starts is not counted.
task automatic test_arq_shared_reads();
  tb_job job_list[$];
  tb_frame frame_list[$];
  tb_job combined[$];
  tb_job memory[$];
  tb_code code;
  logic [63:0] post_cycle;
  int unsigned late_total = 0;
  int unsigned early_total = 0;
  int unsigned worst_copy_latency = 0;
  int unsigned shared_bursts = 0;
  real bits;
  real gbps;
  bring_up();
  axi_fixed_read_latency(PERF_READ_LATENCY);
  u_rx.frame_gap_pct = 0;
  select_group(0, job_list, frame_list);
  foreach (job_list[i]) begin
    if (job_list[i].kind == int'(RING_RX_MEM)) memory.push_back(job_list[i]);
    else combined.push_back(job_list[i]);
  end
  setup_rings_for(job_list, 4, 4);
  start_service();
  read_log.delete();
  read_log_on = 1'b1;
  shared_watch_on = 1'b1;
  post_cycle = cycle;
  fork
    post_jobs(job_list);
    begin
      wait_cycles(64);
      send_frames(frame_list);
    end
  join
  $display("[%0d] %s: %0d combined line frames and %0d memory frames posted, read latency %0d cycles",
           cycle, test_name, combined.size(), memory.size(), PERF_READ_LATENCY);
  wait_jobs(job_list);
  while (!u_rx.idle()) wait_cycles(8);
  shared_watch_on = 1'b0;
  read_log_on = 1'b0;
  wait_cycles(200);
  stop_service();
  for (int r = 0; r < 2; r++) check_ring_counts(r);

  // Stalls of each combined frame after its first L + 16 cycles
  if (shared_presented.size() != combined.size() || shared_last_taken.size() != combined.size()) begin
    fail($sformatf("%0d line frames seen for %0d combined jobs", shared_presented.size(),
                   combined.size()));
  end else begin
    foreach (combined[i]) begin
      logic [47:0] lo = combined[i].desc[175:128];
      logic [47:0] hi = lo + 48'(codes[combined[i].code_id].nb * 64 - 1);
      int first = -1;
      int unsigned latency = 0;
      int unsigned worst = 0;
      int unsigned early = 0;
      int unsigned late = 0;
      int unsigned overlap = 0;
      logic [63:0] allowed;
      logic [63:0] first_late = '0;
      int unsigned taken_stalls = 0;
      logic [63:0] last_stall = '0;
      foreach (read_log[b]) begin
        if (read_log[b].addr >= lo && read_log[b].addr <= hi) begin
          if (first < 0) first = b;
          if (read_log[b].started && read_log[b].first_cycle - read_log[b].ar_cycle > 64'(worst))
            worst = int'(read_log[b].first_cycle - read_log[b].ar_cycle);
        end else if (read_log[b].ar_cycle >= shared_presented[i]
                     && read_log[b].ar_cycle <= shared_last_taken[i]) begin
          foreach (memory[m]) begin
            logic [47:0] frame_lo = memory[m].desc[175:128];
            if (read_log[b].addr >= frame_lo && read_log[b].addr < frame_lo + 48'(frame_bytes(memory[m])))
              overlap++;
          end
        end
      end
      if (first < 0 || !read_log[first].started) begin
        fail($sformatf("combined job %0d: no first-copy read seen", combined[i].id));
        continue;
      end
      latency = int'(read_log[first].first_cycle - read_log[first].ar_cycle);
      allowed = shared_presented[i] + 64'(latency) + 64'd16;
      if (allowed < shared_first_taken[i]) allowed = shared_first_taken[i];
      foreach (shared_stall_frame[s]) begin
        if (shared_stall_frame[s] != i) continue;
        if (shared_stall_cycle[s] > shared_first_taken[i]) begin
          taken_stalls++;
          last_stall = shared_stall_cycle[s];
        end
        if (shared_stall_cycle[s] > allowed) begin
          late++;
          if (first_late == 0) first_late = shared_stall_cycle[s];
        end else early++;
      end
      if (worst > worst_copy_latency) worst_copy_latency = worst;
      late_total += late;
      early_total += early;
      shared_bursts += overlap;
      $display("[%0d] %s: combined frame %0d (job %0d): presented at %0d, first beat taken %0d cycles later, first-copy AR %0d cycles after presented, L %0d, worst first-beat latency of its first copy %0d, %0d stall cycles in its start, %0d after it%s, %0d memory frame bursts issued while it was on the line; %0d stall cycles after its first beat was taken (L + %0d), the last %0d cycles after that beat",
               cycle, test_name, i, combined[i].id, shared_presented[i],
               shared_first_taken[i] - shared_presented[i],
               longint'(read_log[first].ar_cycle) - longint'(shared_presented[i]), latency, worst,
               early, late,
               first_late == 0 ? "" : $sformatf(" (first at %0d cycles)", first_late - shared_presented[i]),
               overlap, taken_stalls, int'(taken_stalls) - int'(latency),
               last_stall == 0 ? 0 : last_stall - shared_first_taken[i]);
    end
  end

  // Memory frames in descriptor order, and their throughput
  for (int i = 1; i < memory.size(); i++) begin
    if (memory[i].done_cycle < memory[i - 1].done_cycle) begin
      fail($sformatf("memory job %0d completed before job %0d", memory[i].id, memory[i - 1].id));
    end
  end
  code = codes[memory[0].code_id];
  bits = real'((code.nb - code.mb) * code.z - code.shorten) * real'(memory.size());
  gbps = bits / real'(memory[$].done_cycle - post_cycle) * PERF_CLOCK_GHZ;
  $display("%s: figure: %0d stall cycles after the first L + 16 cycles of %0d combined frames (target: none), %0d in their starts, worst first-beat latency of a first-copy burst %0d cycles, %0d memory frame bursts shared the read channel with them; RX_MEM %0d frames in order, %0.2f Gb/s at 600 MHz from the PRODUCER write to the last completion",
           test_name, late_total, combined.size(), early_total, worst_copy_latency, shared_bursts,
           memory.size(), gbps);
  if (shared_bursts == 0) fail("no memory frame read shared the read channel with a combined frame");
  if (late_total != 0) begin
    fail($sformatf("rx_tready low for %0d cycles after the first L + 16 cycles of the combined frames",
                   late_total));
  end
  require_status(ST_OK);
endtask

// Use case 1 from memory at a fixed read latency
task automatic test_uc1_mem_throughput();
  tb_job job_list[$];
  tb_frame frame_list[$];
  tb_code code;
  real bits;
  real cycles;
  real gbps;
  int first;
  int last;
  bring_up();
  axi_fixed_read_latency(PERF_READ_LATENCY);
  run_group(0, 6, 6);
  select_group(0, job_list, frame_list);
  code = codes[job_list[0].code_id];
  first = 3;
  last = job_list.size() - 1;
  bits = real'((code.nb - code.mb) * code.z - code.shorten) * real'(last - first);
  cycles = real'(job_list[last].done_cycle - job_list[first].done_cycle);
  gbps = bits / cycles * PERF_CLOCK_GHZ;
  $display("%s: figure: %0d frames in the window, %0.0f information bits in %0.0f cycles, %0.2f Gb/s at 600 MHz, read latency %0d cycles (target at least 10)",
           test_name, last - first, bits, cycles, gbps, PERF_READ_LATENCY);
  if (gbps < PERF_UC1_TARGET_GBPS) begin
    fail($sformatf("use case 1 memory-fed throughput %0.2f Gb/s is below 10 Gb/s", gbps));
  end
  require_status(ST_OK);
endtask

// Cycle limits of this group
function automatic logic [63:0] perf_cycle_limit(input string name);
  case (name)
    "uc1_mem_throughput", "arq_shared_reads": return 64'd600000;
    default: return 64'd300000;
  endcase
endfunction

// Run one test of this group if the name is one of its tests
task automatic run_test_perf(input string name, output bit found);
  found = 1'b1;
  case (name)
    "tx_b2b", "tx_b2b_alternate", "tx_b2b_rotate": test_tx_b2b();
    "tx_abort_overlap": test_tx_abort_overlap();
    "uc1_mem_throughput": test_uc1_mem_throughput();
    "arq_shared_reads": test_arq_shared_reads();
    default: found = 1'b0;
  endcase
endtask
