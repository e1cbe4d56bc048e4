// Commit bound test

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

// One commit as software saw it
typedef struct {
  logic [63:0] write_cycle;
  logic [63:0] clear_cycle;
  int unsigned took;
  int unsigned gap;
  logic [3:0]  result;
  logic [7:0]  generation;
} commit_record_t;

// Commit test state
commit_record_t commits[$];
logic [63:0]    job_post_cycle[int];
bit             feeder_pause = 1'b0;
bit             feeder_busy = 1'b0;
bit             feeder_done = 1'b0;
bit             commits_done = 1'b0;
tb_job          fed_jobs[$];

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
    default: found = 1'b0;
  endcase
endtask
