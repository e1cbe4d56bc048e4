// Transmit, ARQ and statistics tests

// Lint sees partly read register words as unused
/* verilator lint_off UNUSEDSIGNAL */

// Vector records: egress frames, loopback channels, alternatives and settings
task automatic load_record_tx(input string key, input int fd, output bit handled);
  int got;
  int job;
  int count;
  string tag;
  logic [63:0] data;
  logic [63:0] user;
  logic [47:0] lo;
  logic [47:0] hi;
  logic [255:0] word;
  logic [255:0] second;
  int values[4];
  handled = 1'b1;
  case (key)
    "t", "talt": begin
      tb_tx_frame frame = new();
      got = $fscanf(fd, "%d %d %d %d", job, values[0], count, frame.record);
      frame.dest = RING_W'(values[0]);
      for (int i = 0; i < count; i++) begin
        got = $fscanf(fd, "%s %h %h", tag, data, user);
        frame.beats.push_back(data);
      end
      if (key == "t") tx_expect[job] = frame;
      else tx_expect_alt[job] = frame;
    end
    "l": begin
      tb_loopback loop = new();
      got = $fscanf(fd, "%d %d %d %d", job, loop.rx_job, loop.ring, count);
      for (int i = 0; i < count; i++) begin
        got = $fscanf(fd, "%s %h %h", tag, data, user);
        loop.flip.push_back(data);
        loop.erase.push_back(user);
      end
      tx_loop[job] = loop;
    end
    "alt": begin
      // Read into locals, because associative array elements do not take
      // $fscanf results
      got = $fscanf(fd, "%d", job);
      got = $fscanf(fd, "%s %h %h", tag, word, second);
      alt_entry[job] = word;
      alt_mask[job] = second;
      got = $fscanf(fd, "%s %h %d", tag, lo, count);
      alt_out[job] = {};
      for (int i = 0; i < count / 32; i++) begin
        got = $fscanf(fd, "%s %h", tag, word);
        alt_out[job].push_back(word);
      end
    end
    "rdelay": begin
      got = $fscanf(fd, "%h %h %d", lo, hi, values[0]);
      u_mem.add_read_delay(lo, hi, values[0]);
    end
    "txcheck": got = $fscanf(fd, "%s", tx_checker);
    "alias": begin
      got = $fscanf(fd, "%d %d", values[0], values[1]);
      code_alias[values[0]] = values[1];
    end
    "stats", "reload": ;
    default: handled = 1'b0;
  endcase
endtask

// Ring of each egress TDEST, from the TX jobs of the vectors
function automatic void map_dest_rings();
  foreach (dest_ring[d]) dest_ring[d] = -1;
  foreach (jobs[i]) begin
    if (jobs[i].kind == TX_KIND) begin
      int dest = int'(jobs[i].desc[18:16]);
      if (dest_ring[dest] >= 0 && dest_ring[dest] != jobs[i].ring) begin
        fail($sformatf("vectors: TDEST %0d used by TX rings %0d and %0d", dest, dest_ring[dest],
                       jobs[i].ring));
      end
      dest_ring[dest] = jobs[i].ring;
    end
  end
  dest_ring_set = 1'b1;
endfunction

// Codes committed under their own id; aliased records wait for their test
task automatic program_codes_tx();
  foreach (codes[id]) if (!code_alias.exists(id)) program_code(codes[id]);
endtask

task automatic program_alias(input int record);
  tb_code copy = new();
  copy.id = code_alias[record];
  copy.z = codes[record].z;
  copy.nb = codes[record].nb;
  copy.mb = codes[record].mb;
  copy.base = codes[record].base;
  copy.count = codes[record].count;
  copy.shorten = codes[record].shorten;
  copy.puncture = codes[record].puncture;
  copy.crc = codes[record].crc;
  copy.weights = codes[record].weights;
  copy.entries = codes[record].entries;
  program_code(copy);
endtask

task automatic bring_up_tx();
  apply_reset();
  program_codes_tx();
  map_dest_rings();
endtask

// Pick the expectation of the code version that the completion reports
function automatic void choose_expectation(input int ring, input tb_job job,
                                           input logic [255:0] entry);
  logic [7:0] generation = entry[27:20];
  if (!alt_entry.exists(job.id) && !tx_expect_alt.exists(job.id)) return;
  if (reload_committed && generation == reload_new_gen) begin
    if (alt_entry.exists(job.id)) begin
      job.expect_entry = alt_entry[job.id];
      job.expect_mask = alt_mask[job.id];
      job.out_data = alt_out[job.id];
    end
    if (tx_expect_alt.exists(job.id)) tx_expect[job.id] = tx_expect_alt[job.id];
    job.generation = reload_new_gen;
    ring_saw_new_gen[ring] = 1'b1;
    reload_new_seen++;
  end else begin
    job.generation = reload_old_gen;
    if (ring_saw_new_gen[ring]) begin
      fail($sformatf("ring %0d job %0d: generation %0d reported after a job of the new generation %0d",
                     ring, job.id, generation, reload_new_gen));
    end
    reload_old_seen++;
  end
endfunction

// First unclaimed egress frame of a ring
function automatic int next_frame(input int ring);
  foreach (u_tx.frames[i]) begin
    if (!u_tx.frames[i].claimed && dest_ring[u_tx.frames[i].dest] == ring) return i;
  end
  return -1;
endfunction

function automatic bit beats_match(input int index, input tb_tx_frame expected, input int count);
  for (int b = 0; b < count; b++) begin
    if (u_tx.frames[index].data[b] !== expected.beats[b]) return 1'b0;
  end
  return 1'b1;
endfunction

function automatic void record_frame(input int job, input int index, input int record);
  tx_result_lines.push_back($sformatf("frame %0d %0d %0d %0d", job, record,
                                      u_tx.frames[index].cut, u_tx.frames[index].data.size()));
  foreach (u_tx.frames[index].data[b]) begin
    tx_result_lines.push_back($sformatf("b %016h", u_tx.frames[index].data[b]));
  end
endfunction

// Egress frame of a completed TX job
//
// The completion follows the frame's last beat, so the frame, if the job sent
// one, is already in the sink. A job that ends without OK may have sent
// nothing, and then the next frame of the ring belongs to a later job.
task automatic check_tx_completion(input int ring, input tb_job job, input logic [255:0] entry,
                                   input logic [63:0] entry_cycle);
  tb_tx_frame expected;
  int index;
  int size;
  logic [7:0] status = entry[7:0];
  if (!tx_expect.exists(job.id)) begin
    if (status == ST_OK) fail($sformatf("TX job %0d: no expected frame in the vectors", job.id));
    return;
  end
  expected = tx_expect[job.id];
  index = next_frame(ring);
  size = index >= 0 ? u_tx.frames[index].data.size() : 0;

  if (status == ST_OK) begin
    if (index < 0) begin
      fail($sformatf("TX job %0d completed OK with no egress frame", job.id));
      return;
    end
    u_tx.frames[index].claimed = 1'b1;
    if (u_tx.frames[index].cut) fail($sformatf("TX job %0d completed OK but its frame has TUSER", job.id));
    if (u_tx.frames[index].dest != expected.dest) begin
      fail($sformatf("TX job %0d: TDEST %0d, expected %0d", job.id, u_tx.frames[index].dest,
                     expected.dest));
    end
    if (size != expected.beats.size()) begin
      fail($sformatf("TX job %0d: %0d beats with TLAST on the last, expected %0d", job.id, size,
                     expected.beats.size()));
    end else if (!beats_match(index, expected, size)) begin
      foreach (expected.beats[b]) begin
        if (u_tx.frames[index].data[b] !== expected.beats[b]) begin
          fail($sformatf("TX job %0d beat %0d of %0d differs", job.id, b, size));
          $display("    seen     %016h", u_tx.frames[index].data[b]);
          $display("    expected %016h", expected.beats[b]);
          break;
        end
      end
    end
    if (u_tx.frames[index].last_cycle >= entry_cycle) begin
      fail($sformatf("TX job %0d: completion written at cycle %0d, last beat at %0d", job.id,
                     entry_cycle, u_tx.frames[index].last_cycle));
    end
    record_frame(job.id, index, expected.record);
    tx_frames_checked++;
    if (tx_loop.exists(job.id)) send_loopback(job, index);
    return;
  end

  // Cut frame: every beat before the ending one is the expected prefix
  if (index >= 0 && u_tx.frames[index].cut && size >= 2 && size <= expected.beats.size()
      && beats_match(index, expected, size - 1)) begin
    u_tx.frames[index].claimed = 1'b1;
    if (u_tx.frames[index].last_cycle >= entry_cycle) begin
      fail($sformatf("TX job %0d: %s written at cycle %0d before the cut frame ended at %0d",
                     job.id, status_name(status), entry_cycle, u_tx.frames[index].last_cycle));
    end
    tx_cut_frames++;
    if (status == ST_DMA_READ_ERROR) tx_error_cut++;
    $display("[%0d] %s: TX job %0d %s, frame cut after %0d of %0d beats", cycle, test_name,
             job.id, status_name(status), size, expected.beats.size());
  end else if (index >= 0 && !u_tx.frames[index].cut && size == expected.beats.size()
               && beats_match(index, expected, size)) begin
    // The whole frame left before the abort reached the job
    u_tx.frames[index].claimed = 1'b1;
    tx_complete_aborted++;
    record_frame(job.id, index, expected.record);
    $display("[%0d] %s: TX job %0d %s after its whole frame was sent", cycle, test_name, job.id,
             status_name(status));
  end else begin
    tx_silent_ends++;
    if (status == ST_DMA_READ_ERROR) tx_error_silent++;
  end
endtask

// Egress frame back on the line with the channel of the vectors
task automatic send_loopback(input tb_job job, input int index);
  tb_loopback loop = tx_loop[job.id];
  logic [63:0] data[$];
  logic [63:0] user[$];
  foreach (u_tx.frames[index].data[b]) begin
    data.push_back(u_tx.frames[index].data[b] ^ loop.flip[b]);
    user.push_back(loop.erase[b]);
  end
  u_rx.push_frame(RING_W'(loop.ring), data, user);
  loop_frames++;
endtask

// Nothing left in the sink, then the galois and zlib check of every frame
task automatic finish_tx_checks();
  string vec_path;
  string result_path;
  int fd;
  int status;
  int unclaimed = 0;
  foreach (u_tx.frames[i]) if (!u_tx.frames[i].claimed) unclaimed++;
  if (unclaimed > 0) fail($sformatf("%0d egress frames belong to no completed TX job", unclaimed));
  if (u_tx.in_frame()) fail("egress frame without TLAST at the end of the test");
  $display("[%0d] %s: %0d egress frames checked, %0d cut, %0d jobs ended without a beat, %0d loopback frames",
           cycle, test_name, tx_frames_checked, tx_cut_frames, tx_silent_ends, loop_frames);
  if (tx_checker == "") return;
  if (!$value$plusargs("vec=%s", vec_path)) begin
    fail("no vector file path for the egress frame check");
    return;
  end
  result_path = {vec_path, ".frames"};
  fd = $fopen(result_path, "w");
  foreach (tx_result_lines[i]) $fdisplay(fd, "%s", tx_result_lines[i]);
  $fclose(fd);
  status = $system($sformatf("python3 %s %s %s", tx_checker, vec_path, result_path));
  if (status != 0) fail($sformatf("egress frame check against H and CRC failed (status %0d)", status));
endtask

// Jobs and frames of a group on rings already running
task automatic run_more(input int group);
  tb_job job_list[$];
  tb_frame frame_list[$];
  select_group(group, job_list, frame_list);
  fork
    post_jobs(job_list);
    begin
      wait_cycles(64);
      send_frames(frame_list);
    end
  join
  wait_jobs(job_list);
  while (!u_rx.idle()) wait_cycles(8);
endtask

task automatic end_checks();
  wait_cycles(200);
  stop_service();
  for (int r = 0; r < NUM_RINGS; r++) if (ring_on[r]) check_ring_counts(r);
  finish_tx_checks();
endtask

// Abort a ring, check that it stopped with every consumed job completed, restart it
task automatic abort_and_restart(input int ring, input int frames_offered);
  apb_write(ring_reg(ring, RING_CONTROL), 32'h2);
  $display("[%0d] %s: ring %0d aborted", cycle, test_name, ring);
  restart_after_abort(ring, frames_offered);
endtask

// Wait for STOPPED after an abort already written, check and restart
task automatic restart_after_abort(input int ring, input int frames_offered);
  logic [31:0] data;
  int consumed;
  wait_ring_state(ring, RING_STOPPED);
  while (!u_rx.idle()) wait_cycles(8);
  wait_cycles(500);
  apb_read(ring_reg(ring, RING_CONSUMER), data);
  consumed = int'(data[15:0]);
  if (ring_completed[ring] != consumed) begin
    fail($sformatf("ring %0d: %0d descriptors consumed but %0d completed after abort", ring,
                   consumed, ring_completed[ring]));
  end
  if (frames_offered > 0) ring_drops_expected[ring] += frames_offered - consumed;
  while (ring_pending[ring].size() > 0) void'(ring_pending[ring].pop_back());
  ring_prod[ring] = consumed;
  apb_write(ring_reg(ring, RING_PRODUCER), 32'(consumed));
  apb_expect_read(ring_reg(ring, RING_DROPS), 32'(ring_drops_expected[ring]));
  $display("[%0d] %s: ring %0d stopped after %0d jobs, restarting", cycle, test_name, ring,
           consumed);
  enable_ring(ring);
endtask

// Transmit tests

task automatic test_tx_traffic(input int ready_pct);
  bring_up_tx();
  u_tx.ready_pct = ready_pct;
  run_group(0);
  finish_tx_checks();
  require_count("TX frame checked", tx_frames_checked);
endtask

task automatic test_tx_uc1_cycles();
  tb_job job_list[$];
  tb_frame frame_list[$];
  logic [63:0] start;
  logic [63:0] worst = '0;
  bring_up_tx();
  axi_fast();
  u_tx.ready_pct = 100;
  select_group(0, job_list, frame_list);
  setup_rings_for(job_list, 4, 4);
  start_service();
  foreach (job_list[i]) begin
    tb_job single[$];
    int frames_before = u_tx.frames.size();
    single.push_back(job_list[i]);
    start = cycle;
    post_jobs(single);
    while (u_tx.frames.size() == frames_before && cycle < start + 64'd100000) wait_cycles(1);
    if (u_tx.frames.size() == frames_before) begin
      fail($sformatf("TX job %0d sent no frame in 100000 cycles", job_list[i].id));
      break;
    end
    $display("[%0d] %s: use case 1 TX frame %0d took %0d cycles from the PRODUCER write to the last egress beat",
             cycle, test_name, i, u_tx.frames[frames_before].last_cycle - start);
    if (u_tx.frames[frames_before].last_cycle - start > worst) begin
      worst = u_tx.frames[frames_before].last_cycle - start;
    end
    wait_jobs(single);
  end
  $display("[%0d] %s: figure: %0d cycles per use case 1 frame from descriptor to last egress beat (worst of %0d)",
           cycle, test_name, worst, job_list.size());
  end_checks();
  require_count("TX frame checked", tx_frames_checked);
endtask

task automatic test_tx_rx_rate();
  bring_up_tx();
  axi_harsh();
  u_tx.ready_pct = 60;
  run_group(0, 3, 3);
  finish_tx_checks();
  require_count("TX frame checked", tx_frames_checked);
  require_count("loopback frame", loop_frames);
endtask

task automatic test_tx_abort();
  tb_job job_list[$];
  tb_frame frame_list[$];
  tb_job again[$];
  tb_job last_list[$];
  tb_job first;
  tb_job held;
  tb_job behind;
  int frames_before;
  logic [47:0] payload;
  int cut_beat;
  int silent_before;
  int hold_beats;
  int waited = 0;
  bring_up_tx();
  u_tx.ready_pct = 10;
  select_group(0, job_list, frame_list);
  setup_rings_for(job_list, 4, 4);
  start_service();

  // Abort while the first job's payload read is outstanding. The long read
  // latency keeps it outstanding, so the job has sent no beat.
  u_mem.rd_lat_min = 1500;
  u_mem.rd_lat_max = 1500;
  u_mem.ar_ready_pct = 100;
  first = job_list[0];
  payload = first.desc[175:128];
  post_jobs(job_list);
  while (!u_mem.read_outstanding_at(payload, payload + 48'd31) && waited < 20000) begin
    wait_cycles(1);
    waited++;
  end
  wait_cycles(100);
  $display("[%0d] %s: aborting TX ring with the payload read of job %0d outstanding, %0d beats sent",
           cycle, test_name, first.id, u_tx.frames.size() + (u_tx.in_frame() ? 1 : 0));
  if (waited >= 20000) fail($sformatf("TX job %0d: no payload read in 20000 cycles", first.id));
  silent_before = tx_silent_ends;
  abort_and_restart(TX_RING, 0);
  if (!first.done || first.status_seen != int'(ST_ABORTED) || tx_silent_ends == silent_before) begin
    fail($sformatf("TX job %0d aborted during its payload read: done %0d, status %s, expected ABORTED with no beat sent",
                   first.id, first.done, status_name(8'(first.status_seen))));
  end
  u_mem.rd_lat_min = 4;
  u_mem.rd_lat_max = 60;
  u_mem.ar_ready_pct = 70;

  // Abort at a random beat of a frame of the jobs posted again
  foreach (job_list[i]) if (!job_list[i].done) again.push_back(job_list[i]);
  post_jobs(again);
  cut_beat = $urandom_range(20, 1);
  while (u_tx.frames.size() < 1 && cycle < 64'd400000) wait_cycles(1);
  while (!(u_tx.in_frame() && u_tx.current.data.size() >= cut_beat) && cycle < 64'd400000) begin
    wait_cycles(1);
  end
  $display("[%0d] %s: aborting TX ring at beat %0d of the current frame", cycle, test_name,
           u_tx.current.data.size());
  u_tx.ready_pct = 70;
  abort_and_restart(TX_RING, 0);
  require_status(ST_ABORTED);
  require_count("frame cut by abort", tx_cut_frames);
  require_count("aborted job with no beat sent", tx_silent_ends);

  // Hold the last beat of a frame offered, abort, then let the beat go
  select_group(2, last_list, frame_list);
  held = last_list[0];
  behind = last_list[1];
  hold_beats = tx_expect[held.id].beats.size();
  u_tx.hold_at_beat = hold_beats - 1;
  frames_before = u_tx.frames.size();
  post_jobs(last_list);
  waited = 0;
  while (!(tx_tvalid && tx_tlast && !tx_tuser && u_tx.current.data.size() == hold_beats - 1)
         && waited < 100000) begin
    wait_cycles(1);
    waited++;
  end
  if (waited >= 100000) fail($sformatf("TX job %0d never offered its last beat", held.id));
  apb_write(ring_reg(TX_RING, RING_CONTROL), 32'h2);
  $display("[%0d] %s: ring %0d aborted while beat %0d of %0d of job %0d is offered and held",
           cycle, test_name, TX_RING, hold_beats, hold_beats, held.id);
  wait_cycles(200);
  if (!(tx_tvalid && tx_tlast && !tx_tready) || held.done) begin
    fail($sformatf("TX job %0d: last beat not held across the abort (valid %0d, last %0d, done %0d)",
                   held.id, tx_tvalid, tx_tlast, held.done));
  end
  u_tx.hold_at_beat = 0;
  restart_after_abort(TX_RING, 0);
  if (!held.done || held.status_seen != int'(ST_OK)) begin
    fail($sformatf("TX job %0d, aborted with its last beat offered, completed %s, expected OK",
                   held.id, status_name(8'(held.status_seen))));
  end else begin
    $display("[%0d] %s: TX job %0d completed OK after the abort that met its offered last beat",
             cycle, test_name, held.id);
  end

  // The job taken behind the held beat sends no beat and completes ABORTED
  // (the interface specification, Transmit jobs)
  if (!behind.done || behind.status_seen != int'(ST_ABORTED)
      || u_tx.frames.size() - frames_before != 1) begin
    fail($sformatf("TX job %0d, taken behind the held last beat: done %0d, status %s, %0d egress frames after the held job's, expected ABORTED and none",
                   behind.id, behind.done, status_name(8'(behind.status_seen)),
                   u_tx.frames.size() - frames_before - 1));
  end else begin
    $display("[%0d] %s: TX job %0d behind the held last beat completed ABORTED without a beat",
             cycle, test_name, behind.id);
  end

  // A job whose last beat was offered completes OK, also when the abort follows it
  if (tx_complete_aborted > 0) begin
    fail($sformatf("%0d TX jobs sent their whole frame and completed ABORTED, expected OK",
                   tx_complete_aborted));
  end

  // The restarted ring runs the second group to completion
  run_more(1);
  end_checks();
endtask

task automatic test_tx_read_errors();
  bring_up_tx();
  axi_fast();
  u_tx.ready_pct = 100;
  run_group(0);
  finish_tx_checks();
  require_status(ST_DMA_READ_ERROR);
  require_count("read error before the first beat", tx_error_silent);
  require_count("read error after the first beat (frame cut)", tx_error_cut);
endtask

task automatic test_tx_reload();
  bring_up_tx();
  u_tx.ready_pct = 80;
  run_group(0);
  foreach (code_alias[record]) begin
    $display("[%0d] %s: recommitting code %0d with the content of record %0d", cycle, test_name,
             code_alias[record], record);
    program_alias(record);
  end
  start_service();
  run_more(1);
  end_checks();
  require_count("TX frame checked", tx_frames_checked);
endtask

// Cycle limits of this group
function automatic logic [63:0] tx_cycle_limit(input string name);
  case (name)
    "tx_rx_rate", "code_reload", "stats_mixed": return 64'd1500000;
    "tx_codes", "tx_read_errors", "tx_abort", "arq_abort": return 64'd800000;
    default: return 64'd600000;
  endcase
endfunction

// Run one test of this group if the name is one of its tests
task automatic run_test_tx(input string name, output bit found);
  found = 1'b1;
  case (name)
    "tx_codes": test_tx_traffic(70);
    "tx_loopback": test_tx_traffic(80);
    "tx_uc1_cycles": test_tx_uc1_cycles();
    "tx_rx_rate": test_tx_rx_rate();
    "tx_abort": test_tx_abort();
    "tx_read_errors": test_tx_read_errors();
    "tx_reload": test_tx_reload();
    "arq_uc4": test_arq_uc4();
    "arq_abort": test_arq_abort();
    "arq_merge", "arq_read_errors": begin
      bring_up_tx();
      run_group(0);
      require_status(ST_OK);
      if (name == "arq_read_errors") require_status(ST_DMA_READ_ERROR);
    end
    "stats_mixed": test_stats_mixed();
    "code_reload": test_code_reload();
    "scrub_flip": test_scrub_flip();
    "tx_unsupported": test_tx_unsupported();
    "arq_unsupported": test_arq_unsupported();
    "stats_absent": test_stats_absent();
    default: found = 1'b0;
  endcase
endtask
