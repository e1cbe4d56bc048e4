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

// One pass of a group's line and memory jobs, line frames back to back,
// until every job is done and the ingress is idle
task automatic shared_pass(input int group, output tb_job line_jobs[$], output tb_job memory[$],
                           output logic [63:0] post_cycle);
  tb_job job_list[$];
  tb_frame frame_list[$];
  select_group(group, job_list, frame_list);
  line_jobs.delete();
  memory.delete();
  foreach (job_list[i]) begin
    if (job_list[i].kind == int'(RING_RX_MEM)) memory.push_back(job_list[i]);
    else line_jobs.push_back(job_list[i]);
  end
  shared_clear();
  read_log.delete();
  for (int id = 0; id < 16; id++) read_open[id].delete();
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
  $display("[%0d] %s: group %0d: %0d line frames and %0d memory frames posted, read latency %0d cycles",
           cycle, test_name, group, line_jobs.size(), memory.size(), PERF_READ_LATENCY);
  wait_jobs(job_list);
  while (!u_rx.idle()) wait_cycles(8);
  shared_watch_on = 1'b0;
  read_log_on = 1'b0;
  if (shared_presented.size() != line_jobs.size() || shared_last_taken.size() != line_jobs.size()) begin
    fail($sformatf("group %0d: %0d line frames seen for %0d line jobs", group,
                   shared_presented.size(), line_jobs.size()));
  end
endtask

// Stall cycles of each beat of one line frame and the cycle each beat was first presented
function automatic void frame_beats(input int frame, input int beat_frame[$],
                                    input int unsigned beat_stalls[$],
                                    input logic [63:0] beat_presented[$],
                                    output int unsigned stalls[$], output logic [63:0] presented[$]);
  stalls.delete();
  presented.delete();
  foreach (beat_frame[b]) begin
    if (beat_frame[b] == frame) begin
      stalls.push_back(beat_stalls[b]);
      presented.push_back(beat_presented[b]);
    end
  end
endfunction

// Memory frames in descriptor order, and their throughput from the PRODUCER write
function automatic real memory_gbps(input string what, input tb_job memory[$],
                                    input logic [63:0] post_cycle);
  tb_code code = codes[memory[0].code_id];
  real bits = real'((code.nb - code.mb) * code.z - code.shorten) * real'(memory.size());
  for (int i = 1; i < memory.size(); i++) begin
    if (memory[i].done_cycle < memory[i - 1].done_cycle) begin
      fail($sformatf("%s: memory job %0d completed before job %0d", what, memory[i].id,
                     memory[i - 1].id));
    end
  end
  return bits / real'(memory[$].done_cycle - post_cycle) * PERF_CLOCK_GHZ;
endfunction

// Combined line frames while memory frames share the read channel, against
// the same traffic without combine
//
// The same line frames and memory frames run twice: group 0 with the line
// frames combined, group 1 with their descriptors cleared of combine. A
// combined frame may have rx_tready low for at most L + 16 cycles more than
// its twin, L being the cycles from the AR handshake of its first first-copy
// burst to that burst's first beat. Its start is its first W + L + 16 cycles
// from the first beat presented, W being the twin's wait for its first beat,
// and a beat first presented after the start must stall no longer than the
// same beat of the twin.
task automatic test_arq_shared_reads();
  tb_job job_list[$];
  tb_frame frame_list[$];
  tb_job combined[$];
  tb_job memory[$];
  tb_job twins[$];
  tb_job twin_memory[$];
  logic [63:0] post_cycle;
  logic [63:0] twin_post_cycle;
  logic [63:0] combined_presented[$];
  int          combined_beat_frame[$];
  int unsigned combined_beat_stalls[$];
  logic [63:0] combined_beat_presented[$];
  int unsigned latency[$];
  int unsigned over_total = 0;
  int unsigned late_total = 0;
  int          worst_margin = 0;
  bit          margin_set = 1'b0;
  int unsigned worst_copy_latency = 0;
  int unsigned shared_bursts = 0;
  real gbps;
  real twin_gbps;
  bring_up();
  axi_fixed_read_latency(PERF_READ_LATENCY);
  u_rx.frame_gap_pct = 0;
  select_group(0, job_list, frame_list);
  setup_rings_for(job_list, 4, 4);
  start_service();

  // Combined pass, with the first-copy bursts of each frame
  shared_pass(0, combined, memory, post_cycle);
  foreach (combined[i]) begin
    logic [47:0] lo = combined[i].desc[175:128];
    logic [47:0] hi = lo + 48'(codes[combined[i].code_id].nb * 64 - 1);
    int first = -1;
    int unsigned worst = 0;
    int unsigned overlap = 0;
    latency.push_back(0);
    if (i >= shared_presented.size() || i >= shared_last_taken.size()) continue;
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
    latency[i] = int'(read_log[first].first_cycle - read_log[first].ar_cycle);
    if (worst > worst_copy_latency) worst_copy_latency = worst;
    shared_bursts += overlap;
    $display("[%0d] %s: combined frame %0d (job %0d): first-copy AR %0d cycles after its first beat was presented, L %0d, worst first-beat latency of its first-copy bursts %0d, %0d memory frame bursts issued while it was on the line",
             cycle, test_name, i, combined[i].id,
             longint'(read_log[first].ar_cycle) - longint'(shared_presented[i]), latency[i], worst,
             overlap);
  end
  gbps = memory_gbps("combined pass", memory, post_cycle);
  combined_presented = shared_presented;
  combined_beat_frame = shared_beat_frame;
  combined_beat_stalls = shared_beat_stalls;
  combined_beat_presented = shared_beat_presented;

  // Twin pass without combine
  wait_cycles(200);
  shared_pass(1, twins, twin_memory, twin_post_cycle);
  twin_gbps = memory_gbps("pass without combine", twin_memory, twin_post_cycle);
  wait_cycles(200);
  stop_service();
  for (int r = 0; r < 2; r++) check_ring_counts(r);
  if (twins.size() != combined.size()) begin
    fail($sformatf("%0d line jobs without combine for %0d combined", twins.size(), combined.size()));
  end

  // Each combined frame against its twin
  for (int i = 0; i < combined.size() && i < twins.size(); i++) begin
    int unsigned stalls[$];
    int unsigned twin_stalls[$];
    logic [63:0] presented[$];
    logic [63:0] twin_presented[$];
    int unsigned low = 0;
    int unsigned twin_low = 0;
    int unsigned late = 0;
    int first_late = -1;
    int extra;
    int bound = int'(latency[i]) + 16;
    logic [63:0] start_end;
    frame_beats(i, combined_beat_frame, combined_beat_stalls, combined_beat_presented, stalls,
                presented);
    frame_beats(i, shared_beat_frame, shared_beat_stalls, shared_beat_presented, twin_stalls,
                twin_presented);
    if (stalls.size() == 0 || stalls.size() != twin_stalls.size() || latency[i] == 0) begin
      fail($sformatf("line frame %0d: %0d beats combined, %0d without combine, L %0d", i,
                     stalls.size(), twin_stalls.size(), latency[i]));
      continue;
    end
    start_end = combined_presented[i] + 64'(twin_stalls[0]) + 64'(bound);
    foreach (stalls[k]) begin
      low += stalls[k];
      twin_low += twin_stalls[k];
      if (stalls[k] > twin_stalls[k] && presented[k] >= start_end) begin
        late += stalls[k] - twin_stalls[k];
        if (first_late < 0) first_late = k;
      end
    end
    extra = int'(low) - int'(twin_low);
    if (!margin_set || bound - extra < worst_margin) worst_margin = bound - extra;
    margin_set = 1'b1;
    if (extra > bound) over_total++;
    late_total += late;
    $display("[%0d] %s: line frame %0d (job %0d combined, job %0d without): rx_tready low %0d cycles combined (%0d before its first beat was taken), %0d without combine (%0d before), extra %0d against L + 16 = %0d; %0d extra stall cycles on beats presented after its first W + L + 16 = %0d cycles%s",
             cycle, test_name, i, combined[i].id, twins[i].id, low, stalls[0], twin_low,
             twin_stalls[0], extra, bound, late, twin_stalls[0] + bound,
             first_late < 0 ? "" : $sformatf(" (first on beat %0d)", first_late));
    if (extra > bound) begin
      fail($sformatf("line frame %0d: rx_tready low %0d cycles more combined than without combine, bound L + 16 = %0d",
                     i, extra, bound));
    end
    if (late != 0) begin
      fail($sformatf("line frame %0d: %0d extra stall cycles after its first W + L + 16 cycles, from beat %0d",
                     i, late, first_late));
    end
  end
  $display("%s: figure: %0d of %0d combined frames over L + 16 extra rx_tready low cycles against the same frame without combine (smallest margin %0d), %0d extra stall cycles after the start (target: none), worst first-beat latency of a first-copy burst %0d cycles, %0d memory frame bursts shared the read channel with them; RX_MEM %0d frames in order, %0.2f Gb/s at 600 MHz from the PRODUCER write to the last completion (%0.2f Gb/s without combine)",
           test_name, over_total, combined.size(), worst_margin, late_total, worst_copy_latency,
           shared_bursts, memory.size(), gbps, twin_gbps);
  if (shared_bursts == 0) fail("no memory frame read shared the read channel with a combined frame");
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
