// Commit bound and TX abort discard tests

// Lint sees partly read register words as unused
/* verilator lint_off UNUSEDSIGNAL */

localparam int COMMIT_EXTRA_LIMIT = 16;
localparam int COMMIT_POLL_LIMIT = 3000;
localparam int COMMIT_HUNG_LIMIT = 200000;
localparam int COMMIT_DRAIN_LIMIT = 100000;
localparam int COMMIT_ROUNDS = 8;
localparam int COMMIT_RX_PENDING = 12;
localparam int COMMIT_TX_PENDING = 64;
localparam int COMMIT_CHUNK = 8;
localparam int COMMIT_WARM_UP = 1000;
localparam int COMMIT_DELAY_MIN = 100;
localparam int COMMIT_DELAY_MAX = 700;
localparam int MARK_CODE = 15;
localparam int DISCARD_RING = 4;
localparam int DISCARD_OTHER_RING = 5;
localparam int DISCARD_MODES = 3;
localparam int DISCARD_BEAT_LIMIT = 8;
localparam int DISCARD_HOLD_CYCLES = 40;
localparam int DISCARD_AFTER_ABORT = 100;
localparam int DISCARD_WAIT_LIMIT = 40000;
localparam int DISCARD_TAIL_MIN = 24;
localparam logic [63:0] BOUND_NONE = '1;

// One commit as software saw it
typedef struct {
  logic [63:0] write_cycle;
  logic [63:0] clear_cycle;
  int unsigned took;
  int unsigned gap;
  logic [3:0]  result;
  logic [7:0]  generation;
} commit_record_t;

// One beat taken on the egress
typedef struct {
  logic [63:0]         cycle;
  logic [STREAM_W-1:0] data;
  logic [RING_W-1:0]   dest;
  bit                  last;
  bit                  user;
} egress_beat_t;

// Commit test state
commit_record_t commits[$];
logic [63:0]    job_post_cycle[int];
bit             feeder_pause = 1'b0;
bit             feeder_busy = 1'b0;
bit             feeder_done = 1'b0;
bit             commits_done = 1'b0;
tb_job          fed_jobs[$];

// Egress and abort monitor state
bit             egress_watch = 1'b0;
egress_beat_t   egress_beats[$];
logic [63:0]    abort_cycle = BOUND_NONE;
bit             abort_offered = 1'b0;
egress_beat_t   abort_offer;
string          discard_cases[$];

// Commit timing

// Staging registers of a code, written before the timed part of a commit
task automatic stage_code(input tb_code code);
  apb_write(REG_CODE_SEL, 32'(code.id));
  apb_write(REG_CODE_GEOM, 32'(code.z) | 32'(code.nb) << 16 | 32'(code.mb) << 24);
  apb_write(REG_CODE_REGION, 32'(code.base) | 32'(code.count) << 16);
  apb_write(REG_CODE_SHORTEN, 32'(code.shorten));
  apb_write(REG_CODE_PUNCTURE, 32'(code.puncture));
  apb_write(REG_CODE_FLAGS, 32'(code.crc));
  apb_write(REG_CODE_WEIGHTS, code.weights);
endtask

// Leave a nonzero result in CODE_STATUS with a commit that breaks rule 1
//
// The commit under test must then write its own result, so a path that takes
// a commit without reporting it cannot pass on a stale 0.
task automatic mark_result();
  logic [31:0] data;
  int polls = 0;
  apb_write(REG_CODE_SEL, 32'(MARK_CODE));
  apb_write(REG_CODE_GEOM, 32'h0);
  apb_write(REG_CODE_COMMIT, 32'h1);
  do begin
    apb_read(REG_CODE_STATUS, data);
    polls++;
  end while (data[0] && polls < COMMIT_POLL_LIMIT);
  if (data[0] || data[7:4] != CHK_Z) begin
    fail($sformatf("commit of code %0d with Z = 0: CODE_STATUS %08h, expected result %0d",
                   MARK_CODE, data, CHK_Z));
  end
endtask

// Commit the staged code and poll CODE_STATUS back to back until bit 0 clears
//
// Cycles are those of the rising edge that samples PREADY, which is one less
// than the count read once an APB task has returned. The gap is that between
// the read that saw bit 0 clear and the access before it.
task automatic timed_commit(input tb_code code, output commit_record_t record);
  logic [31:0] data;
  logic [63:0] last;
  logic [63:0] now;
  int polls = 0;
  apb_write(REG_CODE_COMMIT, 32'h1);
  record.write_cycle = cycle - 64'd1;
  last = record.write_cycle;
  do begin
    apb_read(REG_CODE_STATUS, data);
    now = cycle - 64'd1;
    record.gap = int'(now - last);
    last = now;
    polls++;
  end while (data[0] && polls < COMMIT_POLL_LIMIT);
  record.clear_cycle = last;
  record.took = int'(last - record.write_cycle);

  // Wait out a commit that never ends under traffic, so that later commits are not refused
  if (data[0]) begin
    fail($sformatf("code %0d: CODE_STATUS[0] still set %0d cycles after the commit write",
                   code.id, record.took));
    polls = 0;
    do begin
      wait_cycles(64);
      apb_read(REG_CODE_STATUS, data);
      polls += 64;
    end while (data[0] && polls < COMMIT_HUNG_LIMIT);
    record.clear_cycle = cycle - 64'd1;
    $display("[%0d] %s: the commit written at cycle %0d ended by cycle %0d", cycle, test_name,
             record.write_cycle, record.clear_cycle);
  end
  record.result = data[7:4];
  apb_read(REG_CODE_INFO, data);
  record.generation = data[7:0];
endtask

// Idle commit, the reference of the bound
task automatic idle_commit(input tb_code code, input string when, output commit_record_t record);
  mark_result();
  stage_code(code);
  timed_commit(code, record);
  if (record.result != 0) begin
    fail($sformatf("idle commit %s: result %0d, expected 0", when, record.result));
  end
  if (commits.size() > 0 && record.generation == commits[$].generation) begin
    fail($sformatf("idle commit %s: generation %0d unchanged", when, record.generation));
  end
  commits.push_back(record);
  $display("[%0d] %s: idle commit %s took %0d cycles from the write to the poll that saw CODE_STATUS[0] clear, last poll gap %0d cycles, generation %0d",
           cycle, test_name, when, record.took, record.gap, record.generation);
endtask

// Copy of a TX job under a new id, which sends the same frame again
function automatic tb_job repeat_tx(input tb_job model);
  tb_job copy = new();
  copy.id = jobs.size();
  copy.ring = model.ring;
  copy.kind = model.kind;
  copy.group = model.group;
  copy.code_id = model.code_id;
  copy.use_gen = model.use_gen;
  copy.whole = model.whole;
  copy.allow_abort = model.allow_abort;
  copy.desc = model.desc;
  copy.expect_entry = model.expect_entry;
  copy.expect_mask = model.expect_mask;
  copy.out_addr = model.out_addr;
  copy.out_bytes = model.out_bytes;
  jobs.push_back(copy);
  tx_expect[copy.id] = tx_expect[model.id];
  return copy;
endfunction

// Keep every ring fed, a chunk at a time, and the TX rings full until the last commit
//
// TX jobs carry no output, so they are sent again as long as commits remain,
// which keeps the egress busy with jobs of the code whenever a commit runs.
task automatic commit_feeder();
  tb_job pending_jobs[NUM_RINGS][$];
  tb_job models[NUM_RINGS][$];
  int next_model[NUM_RINGS];
  tb_frame frame_of[int];
  bit left;
  foreach (jobs[i]) begin
    pending_jobs[jobs[i].ring].push_back(jobs[i]);
    if (jobs[i].kind == TX_KIND) models[jobs[i].ring].push_back(jobs[i]);
  end
  foreach (frames[i]) if (frames[i].job >= 0) frame_of[frames[i].job] = frames[i];
  foreach (next_model[r]) next_model[r] = 0;
  do begin
    left = 1'b0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      tb_job chunk[$];
      tb_frame chunk_frames[$];
      int limit = ring_kind[r] == TX_KIND ? COMMIT_TX_PENDING : COMMIT_RX_PENDING;
      if (!ring_on[r]) continue;
      if (pending_jobs[r].size() > 0 || (models[r].size() > 0 && !commits_done)) left = 1'b1;
      if (feeder_pause || ring_pending[r].size() + COMMIT_CHUNK > limit) continue;
      while (chunk.size() < COMMIT_CHUNK) begin
        if (pending_jobs[r].size() > 0) begin
          chunk.push_back(pending_jobs[r].pop_front());
        end else if (models[r].size() > 0 && !commits_done) begin
          chunk.push_back(repeat_tx(models[r][next_model[r] % models[r].size()]));
          next_model[r]++;
        end else begin
          break;
        end
      end
      if (chunk.size() == 0) continue;
      feeder_busy = 1'b1;
      foreach (chunk[i]) begin
        job_post_cycle[chunk[i].id] = cycle;
        fed_jobs.push_back(chunk[i]);
        if (frame_of.exists(chunk[i].id)) chunk_frames.push_back(frame_of[chunk[i].id]);
      end
      post_jobs(chunk);
      feeder_busy = 1'b0;
      send_frames(chunk_frames);
    end
    wait_cycles(4);
  end while (left);
  feeder_done = 1'b1;
endtask

// Hold every other APB user, so that the polls of the commit run back to back
task automatic quiet_bus();
  feeder_pause = 1'b1;
  while (feeder_busy) wait_cycles(1);
  stop_service();
endtask

task automatic release_bus();
  start_service();
  feeder_pause = 1'b0;
endtask

// One commit under traffic, retried once the previous generation has drained
//
// A commit counts as taken when CODE_INFO shows a new generation after it,
// whatever CODE_STATUS reports, so that the generation checks stay right
// when the result field is wrong.
task automatic traffic_commit(input tb_code code, input int round, input commit_record_t idle,
                              inout int unsigned worst_extra, inout int refused,
                              inout int loaded);
  commit_record_t record;
  logic [31:0] info;
  int waited;
  int refusals = 0;
  bit taken;
  forever begin
    quiet_bus();
    apb_write(REG_CODE_SEL, 32'(code.id));
    apb_read(REG_CODE_INFO, info);

    // A retry keeps the busy result of the refusal in place instead
    if (refusals == 0) mark_result();
    stage_code(code);
    timed_commit(code, record);
    taken = record.generation != commits[$].generation;
    if (taken || record.result != CHK_BUSY) break;

    // The previous generation can only shrink, so a refusal needs it nonempty before the write
    refused++;
    refusals++;
    $display("[%0d] %s: commit %0d refused busy with %0d jobs of the previous generation before the write",
             cycle, test_name, round, info[23:16]);
    if (info[23:16] == 0) begin
      fail($sformatf("commit %0d refused busy, but CODE_INFO read just before the write showed no job of the previous generation",
                     round));
    end
    release_bus();
    waited = 0;
    do begin
      wait_cycles(16);
      waited += 16;
      apb_read(REG_CODE_INFO, info);
    end while (info[23:16] != 0 && waited < COMMIT_DRAIN_LIMIT);
    if (info[23:16] != 0) begin
      fail($sformatf("previous generation of code %0d still has %0d jobs after %0d cycles",
                     code.id, info[23:16], waited));
      return;
    end
  end
  release_bus();

  if (!taken) begin
    fail($sformatf("commit %0d under traffic: result %0d and generation %0d unchanged, expected result 0 and a new generation",
                   round, record.result, record.generation));
    return;
  end
  if (record.result != 0) begin
    fail($sformatf("commit %0d under traffic took effect (generation %0d to %0d) but CODE_STATUS reports result %0d, expected 0 (%0d busy refusals of this commit before it)",
                   round, commits[$].generation, record.generation, record.result, refusals));
  end
  commits.push_back(record);
  if (info[15:8] != 0) loaded++;
  if (record.took > idle.took && record.took - idle.took > worst_extra) begin
    worst_extra = record.took - idle.took;
  end
  $display("[%0d] %s: commit %0d under traffic (%0d jobs of the code in flight before the write) took %0d cycles, %0d more than idle, last poll gap %0d cycles, generation %0d",
           cycle, test_name, round, info[15:8], record.took, int'(record.took) - int'(idle.took),
           record.gap, record.generation);
  if (record.took > idle.took + COMMIT_EXTRA_LIMIT + record.gap) begin
    fail($sformatf("commit %0d under traffic: CODE_STATUS[0] cleared %0d cycles after the write (write at cycle %0d, %0d jobs of the code in flight), idle %0d, bound %0d plus %0d of polling",
                   round, record.took, record.write_cycle, info[15:8], idle.took,
                   idle.took + COMMIT_EXTRA_LIMIT, record.gap));
  end
endtask

// Commit that a generation belongs to, -1 for none
function automatic int commit_of(input logic [7:0] generation);
  foreach (commits[i]) if (commits[i].generation == generation) return i;
  return -1;
endfunction

// Generation of every job against the commit times
function automatic void check_generations(input tb_job job_list[$], output int after_commit);
  int last_commit[NUM_RINGS];
  foreach (last_commit[r]) last_commit[r] = 0;
  after_commit = 0;
  foreach (job_list[i]) begin
    tb_job job = job_list[i];
    int seen = commit_of(job.entry_seen[27:20]);
    int floor = 0;
    if (!job.done) continue;
    foreach (commits[c]) if (commits[c].clear_cycle < job_post_cycle[job.id]) floor = c;
    if (seen < 0) begin
      fail($sformatf("job %0d reports generation %0d, which no commit gave", job.id,
                     job.entry_seen[27:20]));
      continue;
    end
    if (seen < floor) begin
      fail($sformatf("job %0d posted at cycle %0d reports generation %0d, but the commit of generation %0d had taken effect by cycle %0d",
                     job.id, job_post_cycle[job.id], commits[seen].generation,
                     commits[floor].generation, commits[floor].clear_cycle));
    end
    if (commits[seen].write_cycle >= job.done_cycle) begin
      fail($sformatf("job %0d completed at cycle %0d with generation %0d, whose commit was written at %0d",
                     job.id, job.done_cycle, commits[seen].generation, commits[seen].write_cycle));
    end
    if (seen < last_commit[job.ring]) begin
      fail($sformatf("ring %0d job %0d reports generation %0d after a job of generation %0d",
                     job.ring, job.id, commits[seen].generation,
                     commits[last_commit[job.ring]].generation));
    end
    if (seen > last_commit[job.ring]) last_commit[job.ring] = seen;
    if (floor > 1) after_commit++;
  end
endfunction

// Traffic inside each commit window under traffic
function automatic int window_traffic();
  int completions = 0;
  for (int c = 2; c + 1 < commits.size(); c++) begin
    int entries = 0;
    int tx_frames = 0;
    foreach (fed_jobs[i]) begin
      if (fed_jobs[i].done_cycle >= commits[c].write_cycle
          && fed_jobs[i].done_cycle <= commits[c].clear_cycle)
        entries++;
    end
    foreach (u_tx.frames[f]) begin
      if (u_tx.frames[f].last_cycle >= commits[c].write_cycle
          && u_tx.frames[f].last_cycle <= commits[c].clear_cycle)
        tx_frames++;
    end
    completions += entries;
    $display("%s: commit written at cycle %0d took %0d cycles, %0d completion entries and %0d TX frames ended inside it",
             test_name, commits[c].write_cycle, commits[c].took, entries, tx_frames);
  end
  return completions;
endfunction

task automatic test_commit_under_traffic();
  tb_code code;
  commit_record_t idle;
  commit_record_t final_idle;
  commit_record_t first;
  int unsigned worst_extra = 0;
  int refused = 0;
  int loaded = 0;
  int after_commit = 0;
  int completions;
  bring_up_tx();
  axi_fast();
  u_tx.ready_pct = 100;
  if (codes.num() != 1) begin
    fail($sformatf("vectors hold %0d codes, expected one", codes.num()));
    return;
  end
  foreach (codes[id]) code = codes[id];

  // Generation of the bring-up commit
  first.write_cycle = '0;
  first.clear_cycle = '0;
  first.generation = code_gen[code.id];
  commits.push_back(first);

  // Reference commit on the idle block
  idle_commit(code, "before the traffic", idle);

  // Jobs of the code on five rings, the code committed again at random points
  setup_rings_for(jobs, 7, 7);
  start_service();
  fork
    commit_feeder();
  join_none
  wait_cycles(COMMIT_WARM_UP);
  for (int round = 0; round < COMMIT_ROUNDS; round++) begin
    wait_cycles($urandom_range(COMMIT_DELAY_MAX, COMMIT_DELAY_MIN));
    traffic_commit(code, round, idle, worst_extra, refused, loaded);

    // Commit again at once, while the generation just replaced still has jobs
    if (round == COMMIT_ROUNDS / 2) begin
      traffic_commit(code, round, idle, worst_extra, refused, loaded);
    end
  end
  commits_done = 1'b1;
  while (!feeder_done) wait_cycles(8);
  wait_jobs(fed_jobs);
  while (!u_rx.idle()) wait_cycles(8);
  end_checks();

  // The idle commit again, after the traffic
  idle_commit(code, "after the traffic", final_idle);
  if (final_idle.took > idle.took + final_idle.gap) begin
    fail($sformatf("idle commit after the traffic took %0d cycles, before it %0d", final_idle.took,
                   idle.took));
  end

  check_generations(fed_jobs, after_commit);
  completions = window_traffic();
  $display("%s: figure: worst extra wait of a commit under traffic %0d cycles over the idle %0d (limit %0d plus the poll period), %0d commits under traffic with jobs of the code in flight, %0d refused busy and retried, %0d completions inside commit windows, %0d jobs, %0d of them posted after a commit under traffic had taken effect",
           test_name, worst_extra, idle.took, COMMIT_EXTRA_LIMIT, loaded, refused, completions,
           fed_jobs.size(), after_commit);
  require_count("commit with jobs of the code in flight", loaded);
  require_count("commit refused busy and retried", refused);
  require_count("job posted after a commit under traffic had taken effect", after_commit);
  require_count("TX frame checked", tx_frames_checked);
  require_status(ST_OK);
endtask

// Egress and abort monitor
//
// Samples at the falling edge, where the values are those that the next
// rising edge takes, and stamps them with the count of that edge as the sink does.
task automatic egress_monitor();
  forever begin
    @(negedge clk);
    if (egress_watch) begin
      if (tx_tvalid && tx_tready) begin
        egress_beat_t beat;
        beat.cycle = cycle;
        beat.data = tx_tdata;
        beat.dest = tx_tdest;
        beat.last = tx_tlast;
        beat.user = tx_tuser;
        egress_beats.push_back(beat);
      end
      if (apb_psel && apb_penable && apb_pready && apb_pwrite
          && apb_paddr == ring_reg(DISCARD_RING, RING_CONTROL) && apb_pwdata[1]
          && abort_cycle == BOUND_NONE) begin
        abort_cycle = cycle;
        abort_offered = tx_tvalid && !tx_tready;
        abort_offer.cycle = cycle;
        abort_offer.data = tx_tdata;
        abort_offer.dest = tx_tdest;
        abort_offer.last = tx_tlast;
        abort_offer.user = tx_tuser;
      end
    end
  end
endtask

function automatic string discard_mode_name(input int mode);
  case (mode)
    0: return "tx_tready high";
    1: return "tx_tready low across the abort";
    default: return "random tx_tready";
  endcase
endfunction

// One round: A cut on the egress, B behind it on the same ring, C on another ring
task automatic discard_round(input int round);
  tb_job job_list[$];
  tb_frame frame_list[$];
  tb_job a;
  tb_job b;
  tb_job c;
  tb_job pair[$];
  tb_job single[$];
  tb_job all_three[$];
  tb_tx_frame expected_a;
  int mode = round % DISCARD_MODES;
  int a_beats;
  int cut;
  int waited = 0;
  int a_first = -1;
  int a_end = -1;
  int c_count = 0;
  int b_count = 0;
  int after = 0;
  int taken_before = 0;
  int offered_first = -1;
  bit ok = 1'b1;
  string offer_text;
  string end_text;
  string text;

  select_group(round, job_list, frame_list);
  if (job_list.size() != 3 || job_list[0].ring != DISCARD_RING || job_list[1].ring != DISCARD_RING
      || job_list[2].ring != DISCARD_OTHER_RING) begin
    fail($sformatf("round %0d: vectors hold %0d jobs, expected A and B on ring %0d and C on ring %0d",
                   round, job_list.size(), DISCARD_RING, DISCARD_OTHER_RING));
    return;
  end
  a = job_list[0];
  b = job_list[1];
  c = job_list[2];
  expected_a = tx_expect[a.id];
  a_beats = expected_a.beats.size();
  cut = $urandom_range(a_beats - DISCARD_TAIL_MIN, 4);

  // Arm the monitor and start A and B
  egress_beats.delete();
  abort_cycle = BOUND_NONE;
  abort_offered = 1'b0;
  egress_watch = 1'b1;
  u_tx.ready_pct = mode == 2 ? 50 : 100;
  pair.push_back(a);
  pair.push_back(b);
  post_jobs(pair);

  // C on the other ring once A is on the egress
  while (!(u_tx.in_frame() && u_tx.current.dest == expected_a.dest) && waited < DISCARD_WAIT_LIMIT)
      begin
    wait_cycles(1);
    waited++;
  end
  single.push_back(c);
  post_jobs(single);

  // The abort at the round's beat of A
  while (!(u_tx.in_frame() && u_tx.current.data.size() >= cut) && waited < DISCARD_WAIT_LIMIT)
      begin
    wait_cycles(1);
    waited++;
  end
  if (waited >= DISCARD_WAIT_LIMIT) begin
    fail($sformatf("round %0d: job A reached only %0d beats in %0d cycles", round,
                   u_tx.current.data.size(), waited));
  end
  if (mode == 1) begin
    u_tx.ready_pct = 0;
    wait_cycles($urandom_range(DISCARD_HOLD_CYCLES, 2));
  end
  apb_write(ring_reg(DISCARD_RING, RING_CONTROL), 32'h2);
  $display("[%0d] %s: round %0d (%s) ring %0d aborted with %0d of %0d beats of job %0d taken",
           cycle, test_name, round, discard_mode_name(mode), DISCARD_RING,
           u_tx.current.data.size(), a_beats, a.id);
  if (mode == 1) begin
    wait_cycles(DISCARD_AFTER_ABORT);
    u_tx.ready_pct = 100;
  end
  restart_after_abort(DISCARD_RING, 0);
  all_three.push_back(a);
  all_three.push_back(b);
  all_three.push_back(c);
  wait_jobs(all_three);
  wait_cycles(100);
  egress_watch = 1'b0;

  // A's beats, B's beats and C's beats in egress order
  foreach (egress_beats[i]) begin
    if (egress_beats[i].dest == expected_a.dest) begin
      if (a_end < 0) begin
        if (a_first < 0) a_first = i;
        if (egress_beats[i].last) a_end = i;
      end else begin
        b_count++;
      end
    end else if (egress_beats[i].dest == tx_expect[c.id].dest) begin
      c_count++;
    end
  end
  if (a_first < 0) begin
    fail($sformatf("round %0d: job A sent no beat", round));
    return;
  end
  if (a_end < 0) begin
    fail($sformatf("round %0d: job A's frame has no TLAST", round));
    return;
  end

  // A: the expected prefix, at most the bound of data beats after the abort, then its discard beat
  for (int i = a_first; i < a_end; i++) begin
    int index = i - a_first;
    if (egress_beats[i].dest != expected_a.dest) begin
      fail($sformatf("round %0d: a beat of TDEST %0d at cycle %0d between job A's beats",
                     round, egress_beats[i].dest, egress_beats[i].cycle));
      ok = 1'b0;
      continue;
    end
    if (egress_beats[i].last || egress_beats[i].user || index >= a_beats
        || egress_beats[i].data !== expected_a.beats[index]) begin
      fail($sformatf("round %0d: job A's beat %0d at cycle %0d is %016h (last %0d, user %0d), expected %016h of the reference frame",
                     round, index, egress_beats[i].cycle, egress_beats[i].data,
                     egress_beats[i].last, egress_beats[i].user,
                     index < a_beats ? expected_a.beats[index] : 64'h0));
      ok = 1'b0;
    end
    if (egress_beats[i].cycle > abort_cycle) begin
      after++;
      if (offered_first < 0) offered_first = i;
    end else begin
      taken_before++;
    end
  end
  if (!egress_beats[a_end].user || egress_beats[a_end].data != '0) begin
    fail($sformatf("round %0d: job A's frame ends at beat %0d, cycle %0d, with TUSER %0d and TDATA %016h, expected its discard beat",
                   round, a_end - a_first, egress_beats[a_end].cycle, egress_beats[a_end].user,
                   egress_beats[a_end].data));
    ok = 1'b0;
  end
  if (after > DISCARD_BEAT_LIMIT) begin
    fail($sformatf("round %0d (%s): %0d data beats of job A left after the abort write completed at cycle %0d, at most %0d allowed; its frame ended at beat %0d of %0d",
                   round, discard_mode_name(mode), after, abort_cycle, DISCARD_BEAT_LIMIT,
                   a_end - a_first, a_beats));
    ok = 1'b0;
  end

  // With tx_tready low across the abort, only the offered beat may still leave
  if (mode == 1) begin
    if (abort_offered && abort_offer.dest == expected_a.dest) begin
      if (after != 1 || egress_beats[offered_first].data !== abort_offer.data) begin
        fail($sformatf("round %0d: job A's beat %016h was offered at the abort, then %0d data beats left before the discard beat, expected exactly that beat",
                       round, abort_offer.data, after));
        ok = 1'b0;
      end
    end else if (after != 0) begin
      fail($sformatf("round %0d: no beat of job A was offered at the abort, but %0d data beats left before the discard beat",
                     round, after));
      ok = 1'b0;
    end
  end

  // A and B ABORTED, B silent, C whole and OK
  if (a.status_seen != int'(ST_ABORTED)) begin
    fail($sformatf("round %0d: job A completed %s, expected ABORTED", round,
                   status_name(8'(a.status_seen))));
    ok = 1'b0;
  end
  if (b.status_seen != int'(ST_ABORTED) || b_count != 0) begin
    fail($sformatf("round %0d: job B behind A completed %s with %0d beats, expected ABORTED with none",
                   round, status_name(8'(b.status_seen)), b_count));
    ok = 1'b0;
  end
  if (c.status_seen != int'(ST_OK) || c_count != tx_expect[c.id].beats.size()) begin
    fail($sformatf("round %0d: job C of ring %0d completed %s with %0d beats, expected OK with %0d",
                   round, DISCARD_OTHER_RING, status_name(8'(c.status_seen)), c_count,
                   tx_expect[c.id].beats.size()));
    ok = 1'b0;
  end

  offer_text = "not offered";
  if (abort_offered) offer_text = "offered";
  end_text = "closing data";
  if (egress_beats[a_end].user) end_text = "discard";
  text = $sformatf("round %0d (%s): abort written at cycle %0d with %0d of %0d beats of job A taken, a beat %s at the abort, %0d data beats after it, then a %s beat; A %s, B %s with %0d beats, C %s with %0d beats",
                   round, discard_mode_name(mode), abort_cycle, taken_before, a_beats, offer_text,
                   after, end_text, status_name(8'(a.status_seen)), status_name(8'(b.status_seen)),
                   b_count, status_name(8'(c.status_seen)), c_count);
  $display("[%0d] %s: %s", cycle, test_name, text);
  if (!ok) discard_cases.push_back(text);
endtask

task automatic test_tx_abort_discard();
  int rounds = 0;
  bring_up_tx();
  axi_fast();
  foreach (jobs[i]) if (jobs[i].group + 1 > rounds) rounds = jobs[i].group + 1;
  setup_ring(DISCARD_RING, TX_KIND, 4, 4);
  setup_ring(DISCARD_OTHER_RING, TX_KIND, 4, 4);
  start_service();
  fork
    egress_monitor();
  join_none
  for (int round = 0; round < rounds; round++) discard_round(round);
  end_checks();
  foreach (discard_cases[i]) $display("%s: failing case: %s", test_name, discard_cases[i]);
  require_status(ST_ABORTED);
  require_count("TX frame checked", tx_frames_checked);
  require_count("frame cut by abort", tx_cut_frames);
endtask

// Cycle limits of this group
function automatic logic [63:0] bounds_cycle_limit(input string name);
  case (name)
    "commit_under_traffic": return 64'd600000;
    default: return 64'd400000;
  endcase
endfunction

// Run one test of this group if the name is one of its tests
task automatic run_test_bounds(input string name, output bit found);
  found = 1'b1;
  case (name)
    "commit_under_traffic": test_commit_under_traffic();
    "tx_abort_discard": test_tx_abort_discard();
    default: found = 1'b0;
  endcase
endtask
