// TX abort discard test

// Lint sees partly read register words as unused
/* verilator lint_off UNUSEDSIGNAL */

localparam int DISCARD_RING = 4;
localparam int DISCARD_OTHER_RING = 5;
localparam int DISCARD_MODES = 3;
localparam int DISCARD_BEAT_LIMIT = 8;
localparam int DISCARD_HOLD_CYCLES = 40;
localparam int DISCARD_AFTER_ABORT = 100;
localparam int DISCARD_WAIT_LIMIT = 40000;
localparam int DISCARD_TAIL_MIN = 24;
localparam logic [63:0] BOUND_NONE = '1;

// One beat taken on the egress
typedef struct {
  logic [63:0]         cycle;
  logic [STREAM_W-1:0] data;
  logic [RING_W-1:0]   dest;
  bit                  last;
  bit                  user;
} egress_beat_t;

// Egress and abort monitor state
bit             egress_watch = 1'b0;
egress_beat_t   egress_beats[$];
logic [63:0]    abort_cycle = BOUND_NONE;
bit             abort_offered = 1'b0;
egress_beat_t   abort_offer;
string          discard_cases[$];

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

// Cycle limit of this group
function automatic logic [63:0] discard_cycle_limit(input string name);
  return 64'd400000;
endfunction

// Run one test of this group if the name is one of its tests
task automatic run_test_discard(input string name, output bit found);
  found = 1'b1;
  case (name)
    "tx_abort_discard": test_tx_abort_discard();
    default: found = 1'b0;
  endcase
endtask
