// Transmit and memory-frame throughput tests

// Lint sees partly read register words as unused
/* verilator lint_off UNUSEDSIGNAL */

localparam int unsigned PERF_READ_LATENCY = 200;
localparam int PERF_OVERLAP_JOB = 1;
localparam int PERF_ABORT_DELAY_MAX = 300;
localparam int PERF_ABORT_MARGIN = 8;
localparam real PERF_CLOCK_GHZ = 0.6;
localparam real PERF_UC1_TARGET_GBPS = 10.0;

// Payload read of one TX job, seen on the AR channel
logic [47:0] perf_watch_lo = '0;
logic [47:0] perf_watch_hi = '0;
bit          perf_watch_on = 1'b0;
bit          perf_watch_hit = 1'b0;
logic [63:0] perf_watch_cycle = '0;
int          perf_watch_beat = 0;

always @(posedge clk) begin
  if (perf_watch_on && !perf_watch_hit && axi_arvalid && axi_arready
      && axi_araddr >= perf_watch_lo && axi_araddr <= perf_watch_hi) begin
    perf_watch_hit <= 1'b1;
    perf_watch_cycle <= cycle;
    perf_watch_beat <= u_tx.current.data.size();
  end
end

// Read addresses and their cycles, kept while a TX test runs
bit          perf_ar_log = 1'b0;
logic [47:0] perf_ar_addr[$];
logic [63:0] perf_ar_cycle[$];

always @(posedge clk) begin
  if (perf_ar_log && axi_arvalid && axi_arready) begin
    perf_ar_addr.push_back(axi_araddr);
    perf_ar_cycle.push_back(cycle);
  end
end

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

// Idle egress runs inside frames, by frame and the beat they precede
int          perf_idle_frame[$];
int          perf_idle_beat[$];
int unsigned perf_idle_length[$];
int          perf_idle_start_frame = 0;
int          perf_idle_start_beat = 0;
int unsigned perf_idle_run = 0;

always @(posedge clk) begin
  if (u_tx.in_frame() && !tx_tvalid) begin
    if (perf_idle_run == 0) begin
      perf_idle_start_frame = u_tx.frames.size();
      perf_idle_start_beat = u_tx.current.data.size();
    end
    perf_idle_run++;
  end else if (perf_idle_run != 0) begin
    perf_idle_frame.push_back(perf_idle_start_frame);
    perf_idle_beat.push_back(perf_idle_start_beat);
    perf_idle_length.push_back(perf_idle_run);
    perf_idle_run = 0;
  end
end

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
  void'(report_egress_gaps(job_list));
  require_count("TX frame checked", tx_frames_checked);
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
  u_apb.write(ring_reg(TX_RING, RING_CONTROL), 32'h2);
  wait_ring_state(TX_RING, RING_STOPPED);
  wait_cycles(500);
  u_apb.read(ring_reg(TX_RING, RING_CONSUMER), data);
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
  u_apb.write(ring_reg(TX_RING, RING_PRODUCER), 32'(consumed));
  enable_ring(TX_RING);
  perf_watch_on = 1'b0;
  run_more(1);
  end_checks();
  require_status(ST_ABORTED);
  require_count("TX frame checked", tx_frames_checked);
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
    "uc1_mem_throughput": return 64'd600000;
    default: return 64'd300000;
  endcase
endfunction

// Run one test of this group if the name is one of its tests
//
// Each test runs in its own initial block, as the receive group does, to keep
// the test program's coroutine small for the C++ compiler.
int perf_test_go = 0;
bit perf_test_done = 1'b0;

task automatic run_test_perf(input string name, output bit found);
  found = 1'b1;
  case (name)
    "tx_b2b", "tx_b2b_alternate": perf_test_go = 1;
    "tx_abort_overlap": perf_test_go = 2;
    "uc1_mem_throughput": perf_test_go = 3;
    default: found = 1'b0;
  endcase
  if (found) wait (perf_test_done);
endtask

initial begin
  wait (perf_test_go == 1);
  test_tx_b2b();
  perf_test_done = 1'b1;
end

initial begin
  wait (perf_test_go == 2);
  test_tx_abort_overlap();
  perf_test_done = 1'b1;
end

initial begin
  wait (perf_test_go == 3);
  test_uc1_mem_throughput();
  perf_test_done = 1'b1;
end
