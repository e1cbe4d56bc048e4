// Abort sweeps of the transmit path testbench

// Abort one ring at a beat inside a frame, then restart it
task automatic abort_at(input int ring, input int beat);
  while (!(current.data.size() >= beat && current.dest >= 4 == (ring == 5)) &&
         cycle < CYCLE_LIMIT)
    @(posedge clk);
  $display("[%0d] %s: aborting ring %0d at beat %0d", cycle, test_name, ring, current.data.size());
  abort_ring = ring;
  abort_done = 1'b1;
  ring_aborting[ring] <= 1'b1;
  ring_accepting[ring] <= 1'b0;
  repeat (3000) @(posedge clk);
  ring_aborting[ring] <= 1'b0;
  ring_accepting[ring] <= 1'b1;
endtask

// Abort ring 4 around the last beat of job A, with job B of ring 4 taken
// behind A and job C of ring 5 behind B. A round holds beats of A's frame
// and raises the abort a set number of cycles after the last held beat is
// first offered. Long holds give B time to be encoded and queued.
localparam int HOLD_LONG = 200;
localparam int HELD_MODE_LAST = 0;
localparam int HELD_MODE_SHORT = 1;
localparam int HELD_MODE_BEFORE = 2;

typedef struct {
  int mode;
  int short_hold;
  int after;
} held_plan_t;

held_plan_t held_plans[$];

function automatic void plan_held_rounds();
  int last_after[] = '{1, 100, HOLD_LONG - 1, HOLD_LONG, HOLD_LONG + 1, HOLD_LONG + 2};
  int before_after[] = '{HOLD_LONG - 1, HOLD_LONG, HOLD_LONG + 1, HOLD_LONG + 2, HOLD_LONG + 3};
  foreach (last_after[i]) held_plans.push_back('{HELD_MODE_LAST, 0, last_after[i]});
  for (int after = 1; after <= 4; after++) held_plans.push_back('{HELD_MODE_SHORT, 2, after});
  for (int after = 1; after <= 3; after++) held_plans.push_back('{HELD_MODE_SHORT, 1, after});
  foreach (before_after[i]) held_plans.push_back('{HELD_MODE_BEFORE, 0, before_after[i]});
endfunction

task automatic abort_held_rounds();
  int held_at_abort = 0;
  int taken_at_abort = 0;
  int b_silent = 0;
  int b_cut = 0;
  int rounds;
  plan_held_rounds();
  rounds = jobs.size() / 3;
  if (rounds != held_plans.size())
    fail($sformatf("vectors hold %0d rounds, the sweep has %0d", rounds, held_plans.size()));
  abort_ring = FIRST_RING;
  abort_done = 1'b1;
  for (int round = 0; round < rounds && round < held_plans.size(); round++) begin
    automatic held_plan_t plan = held_plans[round];
    automatic int a = 3 * round;
    automatic int b = a + 1;
    automatic int c = a + 2;
    automatic int a_beats = jobs[a].beats.size();
    automatic bit a_last_held;
    automatic longint a_last;
    automatic longint a_taken;

    // Hold A's beats as planned
    hold_frame = frames_seen;
    hold_offer = -1;
    last_hold_offer = -1;
    abort_cycle = -1;
    abort_after = plan.after;
    hold_index.delete();
    hold_length.delete();
    if (plan.mode == HELD_MODE_LAST) begin
      hold_index.push_back(a_beats - 1);
      hold_length.push_back(HOLD_LONG);
    end else begin
      hold_index.push_back(a_beats - 2);
      hold_length.push_back(HOLD_LONG);
      if (plan.mode == HELD_MODE_SHORT) begin
        hold_index.push_back(a_beats - 1);
        hold_length.push_back(plan.short_hold);
      end
    end
    a_last_held = plan.mode != HELD_MODE_BEFORE;

    // Post A and B, then C once B is taken
    hold_from = b + 1;
    while (taken.size() < b + 1 && cycle < CYCLE_LIMIT) @(posedge clk);
    hold_from = c + 1;
    while (records < c + 1 && cycle < CYCLE_LIMIT) @(posedge clk);
    if (cycle >= CYCLE_LIMIT) break;

    // Judge the round from the port cycles
    a_last = job_frame.exists(a) && !job_frame[a].cut ? job_frame[a].last_offer : -1;
    a_taken = job_frame.exists(a) && !job_frame[a].cut ? job_frame[a].last_cycle : -1;
    $display("[%0d] %s: round %0d mode %0d (%0d, %0d): abort at %0d, A's last beat offered at %0d and taken at %0d, A %0d, B %0d with %0s, C %0d",
             cycle, test_name, round, plan.mode, plan.short_hold, plan.after, abort_cycle, a_last,
             a_taken, job_status[a], job_status[b],
             job_frame.exists(b) ? $sformatf("%0d beats first offered at %0d",
                                            job_frame[b].data.size(), job_frame[b].first_offer)
                                 : "no beat", job_status[c]);
    if (abort_cycle < 0) begin
      fail($sformatf("round %0d: the abort was never raised", round));
      continue;
    end
    if ((a_last_held || (a_last >= 0 && a_last <= abort_cycle)) && job_status[a] != int'(ST_OK))
      fail($sformatf("round %0d: job %0d, its last beat offered before the abort, completed %0d",
                     round, a, job_status[a]));
    if (a_last >= 0 && a_last <= abort_cycle && a_taken >= abort_cycle) held_at_abort++;
    if (a_taken == abort_cycle) taken_at_abort++;
    if (job_frame.exists(b) && job_frame[b].cut) begin
      b_cut++;
      if (job_frame[b].first_offer > abort_cycle)
        fail($sformatf("round %0d: job %0d sent %0d beats, the first offered at cycle %0d, after the abort at %0d",
                       round, b, job_frame[b].data.size(), job_frame[b].first_offer,
                       abort_cycle));
    end else if (!job_frame.exists(b)) begin
      b_silent++;
      if (job_status[b] != int'(ST_ABORTED))
        fail($sformatf("round %0d: job %0d sent no beat and completed %0d", round, b,
                       job_status[b]));
    end

    // End the abort once the ring's jobs are done
    ring_aborting[abort_ring] <= 1'b0;
    ring_accepting[abort_ring] <= 1'b1;
    hold_frame = -1;
    abort_after = -1;
    repeat (20) @(posedge clk);
  end
  hold_from = -1;
  $display("%s: %0d rounds, %0d with A's last beat offered and not yet taken at the abort or taken in its cycle, %0d taken in its cycle, job B silent in %0d and cut after its first beat in %0d",
           test_name, rounds, held_at_abort, taken_at_abort, b_silent, b_cut);
  if (held_at_abort == 0 || taken_at_abort == 0 || b_cut == 0 || b_silent == 0)
    fail("the sweep missed an abort alignment around A's last beat");
endtask

// Abort ring 4 inside the frame of job A, with job B of ring 4 taken behind
// A and job C of ring 5 behind B. A round either keeps the port ready and
// raises the abort once A has taken a set number of beats, or holds one beat
// of A and raises the abort a set number of cycles after it is first offered.
// A short hold fills the queue, and its abort lands as the held beat is taken
// or one cycle later, with the port ready again.
localparam int MID_HOLD = 40;
localparam int MID_SHORT = 4;

typedef struct {
  int beat;
  int hold;
  int after;
} mid_plan_t;

mid_plan_t mid_plans[$];

function automatic void plan_mid_rounds();
  for (int beat = 1; beat <= 6; beat++) mid_plans.push_back('{beat, 0, 0});
  mid_plans.push_back('{1, MID_HOLD, 1});
  mid_plans.push_back('{2, MID_HOLD, 2});
  mid_plans.push_back('{4, MID_HOLD, 1});
  mid_plans.push_back('{4, MID_HOLD, 10});
  mid_plans.push_back('{6, MID_HOLD, 3});
  mid_plans.push_back('{3, MID_SHORT, MID_SHORT});
  mid_plans.push_back('{3, MID_SHORT, MID_SHORT + 1});
endfunction

task automatic abort_mid_rounds();
  int rounds;
  int late_total = 0;
  plan_mid_rounds();
  rounds = jobs.size() / 3;
  if (rounds != mid_plans.size())
    fail($sformatf("vectors hold %0d rounds, the sweep has %0d", rounds, mid_plans.size()));
  abort_ring = FIRST_RING;
  abort_done = 1'b1;
  for (int round = 0; round < rounds && round < mid_plans.size(); round++) begin
    automatic mid_plan_t plan = mid_plans[round];
    automatic int a = 3 * round;
    automatic int b = a + 1;
    automatic int c = a + 2;
    automatic int a_data;
    automatic int a_expected;

    // Arm the abort for A's frame
    hold_frame = frames_seen;
    hold_offer = -1;
    last_hold_offer = -1;
    abort_cycle = -1;
    hold_index.delete();
    hold_length.delete();
    if (plan.hold > 0) begin
      hold_index.push_back(plan.beat);
      hold_length.push_back(plan.hold);
      abort_after = plan.after;
    end else begin
      abort_beat = plan.beat;
    end

    // Post A and B, then C once B is taken
    hold_from = b + 1;
    while (taken.size() < b + 1 && cycle < CYCLE_LIMIT) @(posedge clk);
    hold_from = c + 1;
    while (records < c + 1 && cycle < CYCLE_LIMIT) @(posedge clk);
    if (cycle >= CYCLE_LIMIT) break;

    // A is cut with the beats the port had taken or held, B sends nothing
    a_data = job_frame.exists(a) ? job_frame[a].data.size() - 1 : 0;
    a_expected = frame_beats_at_abort + int'(waiting_at_abort);
    $display("[%0d] %s: round %0d beat %0d hold %0d after %0d: abort at %0d, A %0d with %0d data beats (%0d by the abort, %0d held), B %0d, C %0d",
             cycle, test_name, round, plan.beat, plan.hold, plan.after, abort_cycle,
             job_status[a], a_data, frame_beats_at_abort, waiting_at_abort, job_status[b],
             job_status[c]);
    if (abort_cycle < 0) begin
      fail($sformatf("round %0d: the abort was never raised", round));
      continue;
    end
    if (waiting_frame != hold_frame)
      fail($sformatf("round %0d: the abort landed outside A's frame", round));
    if (job_status[a] != int'(ST_ABORTED) || !job_frame.exists(a) || !job_frame[a].cut)
      fail($sformatf("round %0d: job %0d completed %0d, not cut", round, a, job_status[a]));
    else if (a_data != a_expected)
      fail($sformatf("round %0d: job %0d sent %0d data beats, %0d taken or held by the abort",
                     round, a, a_data, a_expected));
    else if (plan.hold > plan.after && a_data != plan.beat + 1)
      fail($sformatf("round %0d: job %0d sent %0d data beats around its held beat %0d", round,
                     a, a_data, plan.beat));
    if (job_frame.exists(a)) late_total += a_data - frame_beats_at_abort;
    if (job_frame.exists(b) || job_status[b] != int'(ST_ABORTED))
      fail($sformatf("round %0d: job %0d behind the cut frame completed %0d%0s", round, b,
                     job_status[b], job_frame.exists(b) ? " with beats" : ""));
    if (job_status[c] != int'(ST_OK))
      fail($sformatf("round %0d: job %0d of the other ring completed %0d", round, c,
                     job_status[c]));

    // End the abort once the ring's jobs are done
    ring_aborting[abort_ring] <= 1'b0;
    ring_accepting[abort_ring] <= 1'b1;
    hold_frame = -1;
    abort_after = -1;
    abort_beat = -1;
    repeat (20) @(posedge clk);
  end
  hold_from = -1;
  $display("%s: %0d rounds, %0d data beats of cut frames after their abort cycle", test_name,
           rounds, late_total);
endtask
