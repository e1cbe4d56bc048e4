// TX abort while the last beat of a frame waits on the egress

// Lint sees partly read register words as unused
/* verilator lint_off UNUSEDSIGNAL */

function automatic string held_cycle_text(input logic [63:0] value);
  return value == HELD_NONE ? "never" : $sformatf("%0d", value);
endfunction

// Abort ring 4 with one APB write; the monitor takes the cycle it completes
task automatic held_abort();
  apb_write(ring_reg(HELD_TX_RING, RING_CONTROL), 32'h2);
endtask

// One round: A and B on ring 4, C on ring 5, the abort at the mode's point
task automatic held_round(input int round);
  tb_job job_list[$];
  tb_frame frame_list[$];
  tb_job a;
  tb_job b;
  tb_job c;
  tb_job pair[$];
  tb_job single[$];
  int mode = round % HELD_MODES;
  int variant = round / HELD_MODES;
  int a_beats;
  int hold;
  int delay = 0;
  int waited = 0;
  int frames_before;
  int unsigned beats_before;
  int new_frames;
  int a_index;
  int b_frames = 0;
  int b_beats = 0;
  int b_index = -1;
  int c_index = -1;
  int unsigned beats_in_frames = 0;
  bit a_must_ok;
  bit b_may_cut;
  bit round_ok = 1'b1;
  string text;

  select_group(round, job_list, frame_list);
  if (job_list.size() != 3 || job_list[0].ring != HELD_TX_RING || job_list[1].ring != HELD_TX_RING
      || job_list[2].ring != HELD_OTHER_RING) begin
    fail($sformatf("round %0d: vectors hold %0d jobs, expected A and B on ring %0d and C on ring %0d",
                   round, job_list.size(), HELD_TX_RING, HELD_OTHER_RING));
    return;
  end
  a = job_list[0];
  b = job_list[1];
  c = job_list[2];
  a_beats = tx_expect[a.id].beats.size();

  // Arm the monitors
  held_lasts = 0;
  held_dest = tx_expect[a.id].dest;
  held_abort_cycle = HELD_NONE;
  held_offer_cycle = HELD_NONE;
  held_b_offer_cycle = HELD_NONE;
  held_b_lo = b.desc[175:128];
  held_b_hi = held_b_lo + 48'(payload_bytes(codes[b.code_id]) - 1);
  held_c_lo = c.desc[175:128];
  held_c_hi = held_c_lo + 48'(payload_bytes(codes[c.code_id]) - 1);
  held_b_read_first = HELD_NONE;
  held_b_read_last = HELD_NONE;
  held_b_read_bytes = 0;
  held_c_read_first = HELD_NONE;
  frames_before = u_tx.frames.size();
  beats_before = u_tx.beats_seen;
  u_tx.ready_pct = 100;
  hold = (mode == 1 || mode == 3) ? a_beats - 2 : a_beats - 1;
  u_tx.hold_at_beat = hold;
  held_on = 1'b1;

  // A on the egress up to the held beat, and B taken behind it
  pair.push_back(a);
  pair.push_back(b);
  post_jobs(pair);
  while (!(u_tx.current.data.size() == hold && tx_tvalid && held_b_read_first != HELD_NONE)
         && waited < HELD_WAIT_LIMIT) begin
    wait_cycles(1);
    waited++;
  end
  if (waited >= HELD_WAIT_LIMIT) begin
    fail($sformatf("round %0d: after %0d cycles job A has %0d of %0d beats taken (hold at %0d) and job B's payload read was %s seen, so B is not taken behind A's held beat",
                   round, waited, u_tx.current.data.size(), a_beats, hold,
                   held_b_read_first == HELD_NONE ? "not" : ""));
  end

  // Odd variants give B's payload read and encode time to end
  if (variant % 2 == 1) wait_cycles(HELD_ENCODE_WAIT);

  // C on the other TX ring, behind B in the job order
  single.push_back(c);
  post_jobs(single);
  waited = 0;
  while (held_c_read_first == HELD_NONE && waited < HELD_C_READ_WAIT) begin
    wait_cycles(1);
    waited++;
  end
  wait_cycles(20);

  // The abort at the mode's point. In modes 1 and 2 the held beat is let go
  // while the abort write is on the APB bus, so that the write's own wait
  // states count in the timing.
  case (mode)
    1, 2: begin
      delay = 2 * variant + (mode == 2 ? 1 : 0);
      @(posedge clk);
      fork
        held_abort();
        begin
          repeat (delay) @(posedge clk);
          u_tx.hold_at_beat = mode == 1 ? a_beats - 1 : 0;
        end
      join
    end
    default: held_abort();
  endcase
  wait_cycles(HELD_AFTER_ABORT);

  // A beat offered before the abort is still held, and A has not completed
  if (held_offer_cycle != HELD_NONE && held_offer_cycle <= held_abort_cycle && mode != 2) begin
    held_rounds_waiting++;
    if (!(tx_tvalid && tx_tlast && !tx_tuser && !tx_tready) || a.done) begin
      fail($sformatf("round %0d: job A's last beat not held across the abort (valid %0d, last %0d, user %0d, done %0d)",
                     round, tx_tvalid, tx_tlast, tx_tuser, a.done));
      round_ok = 1'b0;
    end
  end

  // Let the held beat go, wait for the ring to stop and restart it
  u_tx.hold_at_beat = 0;
  restart_after_abort(HELD_TX_RING, 0);
  pair.push_back(c);
  wait_jobs(pair);
  wait_cycles(100);
  held_on = 1'b0;
  held_rounds_run++;

  // Judge the round from the cycles measured
  a_must_ok = held_offer_cycle != HELD_NONE && held_offer_cycle <= held_abort_cycle;
  b_may_cut = held_b_offer_cycle != HELD_NONE && held_b_offer_cycle <= held_abort_cycle;
  new_frames = u_tx.frames.size() - frames_before;
  a_index = frames_before;
  for (int i = frames_before; i < u_tx.frames.size(); i++) begin
    beats_in_frames += u_tx.frames[i].data.size();
    if (i == a_index) continue;
    if (u_tx.frames[i].dest == held_dest) begin
      if (b_frames == 0) b_index = i;
      b_frames++;
      b_beats += u_tx.frames[i].data.size();
    end else if (c_index < 0) begin
      c_index = i;
    end
  end
  text = $sformatf("round %0d mode %0d (A %0d beats, B code %0d, C code %0d, held beat let go %0d cycles after the abort write began): A's last beat offered at cycle %s and taken at %s, abort written at %s, B's payload read from %s to %s (%0d bytes of %0d), C's payload read at %s, B first offered at %s; A %s, B %s with %0d frames and %0d beats, C %s",
                   round, mode, a_beats, b.code_id, c.code_id, delay,
                   held_cycle_text(held_offer_cycle),
                   held_cycle_text(new_frames > 0 && !u_tx.frames[a_index].cut
                                   ? u_tx.frames[a_index].last_cycle : HELD_NONE),
                   held_cycle_text(held_abort_cycle),
                   held_cycle_text(held_b_read_first), held_cycle_text(held_b_read_last),
                   held_b_read_bytes, payload_bytes(codes[b.code_id]),
                   held_cycle_text(held_c_read_first), held_cycle_text(held_b_offer_cycle),
                   status_name(8'(a.status_seen)), status_name(8'(b.status_seen)), b_frames,
                   b_beats, status_name(8'(c.status_seen)));
  $display("[%0d] %s: %s", cycle, test_name, text);

  if (held_abort_cycle == HELD_NONE) begin
    fail($sformatf("round %0d: abort write not seen on the APB bus", round));
    round_ok = 1'b0;
  end

  // A: OK with its whole frame, or cut and ABORTED when the abort came first
  if (new_frames < 1 || u_tx.frames[a_index].dest != held_dest) begin
    fail($sformatf("round %0d: job A's frame is not the first egress frame of the round", round));
    round_ok = 1'b0;
  end else if (a.status_seen == int'(ST_OK)) begin
    if (u_tx.frames[a_index].cut || u_tx.frames[a_index].data.size() != a_beats) begin
      fail($sformatf("round %0d: job A completed OK with %0d beats, cut %0d, expected its whole frame of %0d",
                     round, u_tx.frames[a_index].data.size(), u_tx.frames[a_index].cut, a_beats));
      round_ok = 1'b0;
    end
  end else if (a.status_seen == int'(ST_ABORTED) && !a_must_ok) begin
    if (!u_tx.frames[a_index].cut || u_tx.frames[a_index].data.size() < 2
        || u_tx.frames[a_index].data[$] != '0) begin
      fail($sformatf("round %0d: job A completed ABORTED, its frame has %0d beats, cut %0d, last TDATA %016h; expected a cut frame ended by a zero discard beat",
                     round, u_tx.frames[a_index].data.size(), u_tx.frames[a_index].cut,
                     u_tx.frames[a_index].data[$]));
      round_ok = 1'b0;
    end
  end else begin
    fail($sformatf("round %0d: job A completed %s, expected OK with its whole frame (last beat offered at cycle %s, abort at %s)",
                   round, status_name(8'(a.status_seen)), held_cycle_text(held_offer_cycle),
                   held_cycle_text(held_abort_cycle)));
    round_ok = 1'b0;
  end

  // B: ABORTED, the generation of its code, no beat unless it was offered first
  if (b.status_seen != int'(ST_ABORTED)) begin
    fail($sformatf("round %0d: job B completed %s, expected ABORTED", round,
                   status_name(8'(b.status_seen))));
    round_ok = 1'b0;
  end
  if (b.entry_seen[27:20] != code_gen[b.code_id]) begin
    fail($sformatf("round %0d: ABORTED job B reports generation %0d, its code has %0d", round,
                   b.entry_seen[27:20], code_gen[b.code_id]));
    round_ok = 1'b0;
  end
  if ((b.entry_seen[255:85] | 171'(b.entry_seen[30:28]) | 171'(b.entry_seen[15:8])) != '0) begin
    fail($sformatf("round %0d: ABORTED TX job B has a nonzero field that a TX entry keeps 0: %064h",
                   round, b.entry_seen));
    round_ok = 1'b0;
  end
  if (b_frames > 0 && !b_may_cut) begin
    held_b_sent++;
    fail($sformatf("round %0d: job B sent a frame of %0d beats (TUSER on its last %0d, last TDATA %016h, first beat at cycle %0d), expected none: the abort was written at cycle %s, A's last beat offered from cycle %s, and B's first beat offered only at %s",
                   round, u_tx.frames[b_index].data.size(), u_tx.frames[b_index].cut,
                   u_tx.frames[b_index].data[$], u_tx.frames[b_index].first_cycle,
                   held_cycle_text(held_abort_cycle), held_cycle_text(held_offer_cycle),
                   held_cycle_text(held_b_offer_cycle)));
    held_cases.push_back(text);
    round_ok = 1'b0;
  end else if (b_frames == 0) begin
    held_b_silent++;
  end
  if (b_frames > 1) begin
    fail($sformatf("round %0d: job B sent %0d frames", round, b_frames));
    round_ok = 1'b0;
  end
  if (held_b_read_bytes < payload_bytes(codes[b.code_id])) begin
    fail($sformatf("round %0d: job B's payload read %0d of %0d bytes, the specification reads it in full",
                   round, held_b_read_bytes, payload_bytes(codes[b.code_id])));
    round_ok = 1'b0;
  end else if (b.done && b.done_cycle <= held_b_read_last) begin
    fail($sformatf("round %0d: job B completed at cycle %0d, before its last payload read at %0d",
                   round, b.done_cycle, held_b_read_last));
    round_ok = 1'b0;
  end

  // C: OK with its whole frame, the last of the round
  if (c.status_seen != int'(ST_OK)) begin
    fail($sformatf("round %0d: job C of ring %0d completed %s, expected OK as if no abort had happened",
                   round, HELD_OTHER_RING, status_name(8'(c.status_seen))));
    round_ok = 1'b0;
  end
  if (c_index < 0 || c_index != u_tx.frames.size() - 1) begin
    fail($sformatf("round %0d: job C's frame is %s", round,
                   c_index < 0 ? "missing" : "not the last egress frame of the round"));
    round_ok = 1'b0;
  end
  if (u_tx.beats_seen - beats_before != beats_in_frames || u_tx.in_frame()) begin
    fail($sformatf("round %0d: %0d beats taken but %0d in closed frames, a frame left open %0d",
                   round, u_tx.beats_seen - beats_before, beats_in_frames, u_tx.in_frame()));
    round_ok = 1'b0;
  end
  if (!round_ok && held_cases.size() == 0) held_cases.push_back(text);
endtask

task automatic test_tx_abort_held();
  int rounds = 0;
  bring_up_tx();
  axi_fast();
  u_tx.ready_pct = 100;
  foreach (jobs[i]) if (jobs[i].group + 1 > rounds) rounds = jobs[i].group + 1;
  setup_ring(HELD_TX_RING, TX_KIND, 4, 4);
  setup_ring(HELD_OTHER_RING, TX_KIND, 4, 4);
  start_service();
  for (int round = 0; round < rounds; round++) held_round(round);
  end_checks();
  $display("%s: figure: %0d rounds, %0d with A's last beat waiting at the abort, job B silent in %0d and sending beats against the specification in %0d",
           test_name, held_rounds_run, held_rounds_waiting, held_b_silent, held_b_sent);
  foreach (held_cases[i]) $display("%s: failing case: %s", test_name, held_cases[i]);
  require_count("abort while A's last beat waited", held_rounds_waiting);
  require_status(ST_ABORTED);
  require_count("TX frame checked", tx_frames_checked);
endtask

// Run one test of this group if the name is one of its tests
task automatic run_test_held(input string name, output bit found);
  found = 1'b1;
  case (name)
    "tx_abort_held": test_tx_abort_held();
    default: found = 1'b0;
  endcase
endtask
