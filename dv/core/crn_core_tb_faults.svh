// Decoder core fault tests

int acc_macros  [$];
int msg_macros  [$];
int layer_macros[$];
int chan_macros [$];

function automatic void find_memories();
  int ids[$];
  acc_macros.delete();
  msg_macros.delete();
  layer_macros.delete();
  chan_macros.delete();
  foreach (crn_macro_pkg::macros[i]) begin
    string path;
    string kind;
    path = crn_macro_pkg::macros[i].path;
    kind = crn_macro_pkg::macros[i].kind;
    if (!crn_macro_pkg::contains(path, "u_core")) continue;
    // Keep away from the last column tile, whose top bits may be padding
    if (last_tile(path)) continue;
    if (crn_macro_pkg::contains(path, "acc")) acc_macros.push_back(i);
    else if (crn_macro_pkg::contains(path, "msg") || crn_macro_pkg::contains(path, "message"))
      msg_macros.push_back(i);
    else if (crn_macro_pkg::contains(path, "layer") || crn_macro_pkg::contains(path, "lbuf"))
      layer_macros.push_back(i);
    else if (crn_macro_pkg::contains(path, "chan")) chan_macros.push_back(i);
  end
  $display("  memories found: accumulator %0d, message %0d, layer buffer %0d, channel %0d tiles",
           acc_macros.size(), msg_macros.size(), layer_macros.size(), chan_macros.size());
endfunction

// A tile is the last of its row when no tile with the next column index exists
function automatic bit last_tile(input string path);
  int position;
  int column;
  string next_path;
  string digits;
  position = -1;
  for (int i = 0; i + 6 <= path.len(); i++) begin
    if (path.substr(i, i + 5) == "g_col[") position = i + 6;
  end
  if (position < 0) return 0;
  column = 0;
  for (int i = position; i < path.len() && path[i] != "]"; i++)
  column = column * 10 + int'(path[i]) - int'("0");
  digits = $sformatf("%0d", column);
  next_path = {
    path.substr(0, position - 1),
    $sformatf("%0d", column + 1),
    path.substr(position + digits.len(), path.len() - 1)
  };
  foreach (crn_macro_pkg::macros[i]) begin
    if (crn_macro_pkg::macros[i].path == next_path) return 0;
  end
  return 1;
endfunction

task automatic flip(input int id, input int address, input int bit_index);
  @(negedge clk);
  crn_macro_pkg::flip_id = id;
  crn_macro_pkg::flip_addr = address;
  crn_macro_pkg::flip_bit_index = bit_index;
  @(negedge clk);
  crn_macro_pkg::flip_id = -1;
  crn_macro_pkg::watch_id = id;
  crn_macro_pkg::watch_addr = address;
  crn_macro_pkg::watch_state = 1;
endtask

task automatic flip_random(input int pool[$], input int address_limit, output int id,
                           output int address);
  id = pool[$urandom_range(0, pool.size()-1)];
  address = int'($urandom_range(0, address_limit - 1));
  flip(id, address, int'($urandom_range(0, crn_macro_pkg::macros[id].width - 1)));
endtask

// Decode with one flip at a given cycle after the start. A word read while
// corrupted must give a fault on that memory, during the decode or from the
// unload sweep. Otherwise the decode must match the model.
task automatic fault_run(input string name, input int pool[$], input int address_limit,
                         input mem_id_e mem, input bit during_decode, input longint delay,
                         output int outcome);
  bit timed_out;
  int first_done;
  int first_unld;
  int first_log;
  int id;
  int address;
  int errors_before;
  int state_at_done;
  int mismatches;
  longint limit;
  errors_before = errors;
  outcome = 0;
  if (pool.size() == 0) begin
    check(0, {name, ": no macro of this memory found"});
    return;
  end
  limit = 4000 + longint'(case_max_iter) * longint'(code_count) * 6;
  preloaded = '{0, 0, 0};
  load_frame(next_buffer, 0);
  first_done = done_count;
  first_unld = unld_fault_count;
  first_log = log_count;
  crn_macro_pkg::watch_state = 0;
  start_decode(next_buffer, case_max_iter, case_et[0]);
  if (during_decode) begin
    repeat (int'(delay)) @(negedge clk);
    flip_random(pool, address_limit, id, address);
  end
  wait_done(first_done, limit, timed_out);
  if (timed_out) begin
    check(0, {name, ": no end of decode"});
    return;
  end
  if (!during_decode) flip_random(pool, address_limit, id, address);
  state_at_done = crn_macro_pkg::watch_state;
  if (state_at_done == 2 && mem != MEM_CHAN) begin
    check(done_result.fault && done_result.fault_mem == mem &&
              int'(done_result.fault_addr) == address, $sformatf(
          "%s: corrupted word %0d of macro %0d was read, fault %0d in memory %0d at %0d",
          name,
          address,
          id,
          done_result.fault,
          done_result.fault_mem,
          done_result.fault_addr
          ));
    outcome = 2;
    if (done_result.fault) begin
      repeat (4) @(negedge clk);
      next_buffer = 1 - next_buffer;
      return;
    end
  end else begin
    check(!done_result.fault, $sformatf(
          "%s: fault in memory %0d without a corrupted read", name, done_result.fault_mem));
  end
  if (done_result.fault) return;
  unload_compare((case_iterations - 1) * code_nb, (mem != MEM_CHAN), 1, 4000, timed_out,
                 mismatches);
  check(!timed_out, {name, ": unload did not finish"});
  // Unloaded data may differ only when the corrupted word was read
  check(mismatches == 0 || crn_macro_pkg::watch_state == 2, $sformatf(
        "%s: %0d columns differ without a corrupted read", name, mismatches));
  if (mem == MEM_CHAN) begin
    if (crn_macro_pkg::watch_state == 2) begin
      check(
          log_count > first_log && log_last.kind == FK_CHAN_PARITY && log_last.source == MEM_CHAN,
          {name, ": no channel parity event logged"});
      outcome = 2;
    end
  end else if (state_at_done == 1 && crn_macro_pkg::watch_state == 2) begin
    check(unld_fault_count > first_unld && unld_fault_mem == mem &&
              int'(unld_fault_addr) == address, $sformatf(
          "%s: corrupted word %0d read in the unload, no fault in memory %0d at that address",
          name,
          address,
          mem
          ));
    outcome = 3;
  end else begin
    check(unld_fault_count == first_unld, {name, ": unload fault without a corrupted read"});
    if (outcome == 0) outcome = 1;
  end
  release_core();
  next_buffer = 1 - next_buffer;
  if (errors != errors_before)
    $display("  %s: flip in macro %s word %0d", name, crn_macro_pkg::macros[id].path, address);
endtask

// Repeat a fault run until the flip is seen by a read
task automatic fault_test(input string name, input int pool[$], input int address_limit,
                          input mem_id_e mem, input bit during_decode, input int wanted);
  int errors_before;
  int outcome;
  int tries;
  int seen;
  errors_before = errors;
  seen = 0;
  tries = 0;
  while (seen < wanted && tries < 8 * wanted && errors == errors_before) begin
    longint delay;
    delay = longint'(2 * code_count) + longint'($urandom_range(0, 3 * code_count));
    fault_run(name, pool, address_limit, mem, during_decode, delay, outcome);
    if (outcome >= 2) seen++;
    tries++;
  end
  $display("  %s: %0d tries, %0d flips found by a read", name, tries, seen);
  check(seen >= wanted, {name, ": no flip was read"});
  report(name, errors_before);
endtask

// Kill in a chosen state, check that the core is idle in the next cycle,
// then decode the case again
task automatic kill_state_test(input string which);
  int errors_before;
  int first_done;
  bit timed_out;
  int mismatches;
  int taken;
  longint limit;
  errors_before = errors;
  limit = 4000 + longint'(case_max_iter) * longint'(code_count) * 6;
  preloaded = '{0, 0, 0};
  load_frame(next_buffer, 0);
  first_done = done_count;
  start_decode(next_buffer, case_max_iter, case_et[0]);
  if (which == "kill_start") begin
    check(u_core.state_q == 3'd1, "core not decoding at the kill");
  end else begin
    wait_done(first_done, limit, timed_out);
    check(!timed_out && !done_result.fault, "decode before the kill did not finish cleanly");
    if (which != "kill_done") begin
      unld_core_start = 1'b1;
      @(negedge clk);
      unld_core_start = 1'b0;
      unld_core_ready = 1'b1;
      taken = 0;
      while (taken < ((which == "kill_unload") ? code_nb / 2 : 4)) begin
        @(posedge clk);
        if (core_unld_valid) taken++;
        @(negedge clk);
      end
      unld_core_ready = 1'b0;
      if (which == "kill_unload") check(u_core.state_q == 3'd3, "core not unloading at the kill");
      else check(u_core.u_core_out.sweep_active_q, "message parity sweep not running at the kill");
    end else begin
      repeat (5) @(negedge clk);
      check(u_core.state_q == 3'd2, "core not waiting for the unload at the kill");
    end
  end
  disp_core_kill = 1'b1;
  @(negedge clk);
  disp_core_kill = 1'b0;
  check(core_disp_start_ready, {which, ": core not idle in the cycle after the kill"});
  next_buffer = (next_buffer + 1) % 2;
  decode_run(case_max_iter, case_et[0], case_iterations - 1, case_iterations, case_converged,
             case_unsat, 1);
  report({case_name, "_", which}, errors_before);
endtask

// Load, copy and decode the spare buffer, with copies of buffer 0 read
// while the spare is decoded and unloaded
task automatic spare_test();
  int errors_before;
  int first_done;
  bit timed_out;
  int mismatches;
  longint limit;
  errors_before = errors;
  limit = 4000 + longint'(case_max_iter) * longint'(code_count) * 6;
  load_frame(int'(CHAN_SPARE), 1);
  copy_check(int'(CHAN_SPARE));
  load_frame(0, 0);
  first_done = done_count;
  start_decode(int'(CHAN_SPARE), case_max_iter, case_et[0]);
  fork
    wait_done(first_done, limit, timed_out);
    begin
      repeat (20) @(negedge clk);
      copy_check(0);
    end
  join
  check(!timed_out, "no end of decode from the spare");
  check(!done_result.fault && int'(done_result.iterations) == case_iterations &&
            int'(done_result.converged) == case_converged &&
            int'(done_result.unsat) == case_unsat,
        "spare decode result differs from the model");
  unload_compare((case_iterations - 1) * code_nb, 1, 1, 4000, timed_out, mismatches);
  check(!timed_out && mismatches == 0, "spare decode output differs from the model");
  fork
    copy_check(0);
    begin
      unload_compare((case_iterations - 1) * code_nb, 1, 0, 4000, timed_out, mismatches);
      check(!timed_out && mismatches == 0, "second unload beside a copy differs");
    end
  join
  release_core();
  preloaded = '{0, 0, 0};
  report({case_name, "_spare"}, errors_before);
endtask

// A copy read of a word with a parity error returns its slice erased and
// logs the event
task automatic copy_parity_test();
  int errors_before;
  int ids[$];
  int id;
  int tile;
  int bit_index;
  int column;
  int first_log;
  string path;
  errors_before = errors;
  load_frame(int'(CHAN_SPARE), 0);
  crn_macro_pkg::find_macros("g_chan[2]", ids);
  ids = ids.find(x) with (!last_tile(crn_macro_pkg::macros[x].path));
  if (ids.size() == 0) begin
    check(0, "no spare channel macro found");
  end else begin
    id = ids[$urandom_range(0, ids.size() - 1)];
    path = crn_macro_pkg::macros[id].path;
    tile = 0;
    for (int i = 0; i + 6 <= path.len(); i++) begin
      if (path.substr(i, i + 5) == "g_col[") begin
        tile = 0;
        for (int k = i + 6; k < path.len() && path[k] != "]"; k++)
        tile = tile * 10 + int'(path[k]) - int'("0");
      end
    end
    column = int'($urandom_range(0, code_nb - 1));
    bit_index = int'($urandom_range(0, crn_macro_pkg::macros[id].width - 1));
    flip(id, column, bit_index);
    crn_macro_pkg::watch_state = 0;
    copy_bad_slice[column] = (tile * crn_macro_pkg::macros[id].width + bit_index) / PARITY_SLICE;
    first_log = copy_log_count;
    copy_log_events.delete();
    copy_check(int'(CHAN_SPARE));
    check(copy_log_count == first_log + 1 && copy_log_events.size() == 1 &&
              copy_log_events[0].kind == FK_CHAN_PARITY &&
              copy_log_events[0].source == MEM_CHAN &&
              copy_log_events[0].addr == {7'h00, CHAN_SPARE, COL_W'(column)},
          $sformatf("copy parity event not logged for column %0d", column));
    copy_bad_slice.delete();
  end
  report({case_name, "_copy_parity"}, errors_before);
endtask

// Copy reads that find bad words in consecutive columns give one event each,
// in consecutive cycles
task automatic copy_burst_test();
  int errors_before;
  int ids[$];
  int id;
  int tile;
  int bit_index;
  int first;
  int burst;
  string path;
  errors_before = errors;
  load_frame(int'(CHAN_SPARE), 0);
  crn_macro_pkg::find_macros("g_chan[2]", ids);
  ids = ids.find(x) with (!last_tile(crn_macro_pkg::macros[x].path));
  if (ids.size() == 0) begin
    check(0, "no spare channel macro found");
  end else begin
    id = ids[$urandom_range(0, ids.size() - 1)];
    path = crn_macro_pkg::macros[id].path;
    tile = 0;
    for (int i = 0; i + 6 <= path.len(); i++) begin
      if (path.substr(i, i + 5) == "g_col[") begin
        tile = 0;
        for (int k = i + 6; k < path.len() && path[k] != "]"; k++)
        tile = tile * 10 + int'(path[k]) - int'("0");
      end
    end
    burst = (code_nb < 6) ? code_nb : 6;
    first = int'($urandom_range(0, code_nb - burst));
    for (int column = first; column < first + burst; column++) begin
      bit_index = int'($urandom_range(0, crn_macro_pkg::macros[id].width - 1));
      flip(id, column, bit_index);
      copy_bad_slice[column] = (tile * crn_macro_pkg::macros[id].width + bit_index) /
          PARITY_SLICE;
    end
    crn_macro_pkg::watch_state = 0;
    copy_log_count = 0;
    copy_log_events.delete();
    copy_check(int'(CHAN_SPARE));
    $display("  copy burst: %0d bad columns from %0d, %0d copy events", burst, first,
             copy_log_count);
    check(copy_log_count == burst, $sformatf("%0d copy parity events for %0d bad columns",
                                             copy_log_count, burst));
    foreach (copy_log_events[i]) begin
      check(copy_log_events[i].kind == FK_CHAN_PARITY &&
                copy_log_events[i].addr == {7'h00, CHAN_SPARE, COL_W'(first + i)},
            $sformatf("copy event %0d has address %04h", i, copy_log_events[i].addr));
    end
    copy_bad_slice.delete();
  end
  report({case_name, "_copy_burst"}, errors_before);
endtask

// The whole fault set, or one test of it by name
function automatic bit selected(input string set, input string test);
  return set == "faults" || set == test;
endfunction

task automatic run_faults(input string set);
  int errors_before;
  bit timed_out;
  int first_done;
  find_memories();
  if (selected(set, "fault_acc"))
    fault_test({case_name, "_fault_acc"}, acc_macros, code_nb, MEM_ACC, 1, 3);
  if (selected(set, "fault_msg"))
    fault_test({case_name, "_fault_msg"}, msg_macros, msg_words_used, MEM_MSG, 1, 3);
  if (selected(set, "fault_layer"))
    fault_test({case_name, "_fault_layer"}, layer_macros, LAYER_BUF_DEPTH, MEM_LAYER, 1, 3);
  if (selected(set, "fault_chan"))
    fault_test({case_name, "_fault_chan"}, chan_macros, code_nb, MEM_CHAN, 1, 2);
  if (selected(set, "fault_msg_sweep"))
    fault_test({case_name, "_fault_msg_sweep"}, msg_macros, msg_words_used, MEM_MSG, 0, 2);
  if (selected(set, "fault_acc_sweep"))
    fault_test({case_name, "_fault_acc_sweep"}, acc_macros, code_nb, MEM_ACC, 0, 2);
  if (selected(set, "code_ecc")) code_ecc_test();
  if (selected(set, "kill")) kill_test();
  if (selected(set, "kill_start")) kill_state_test("kill_start");
  if (selected(set, "kill_done")) kill_state_test("kill_done");
  if (selected(set, "kill_unload")) kill_state_test("kill_unload");
  if (selected(set, "kill_sweep")) kill_state_test("kill_sweep");
  if (selected(set, "spare")) spare_test();
  if (selected(set, "copy_parity")) copy_parity_test();
  if (selected(set, "copy_burst")) copy_burst_test();
  if (selected(set, "after_faults")) begin
    errors_before = errors;
    decode_run(case_max_iter, case_et[0], case_iterations - 1, case_iterations, case_converged,
               case_unsat, 1);
    report({case_name, "_after_faults"}, errors_before);
  end
  if (passed + failed == 0) begin
    $display("FAIL %s: no test named %s", case_name, set);
    failed++;
  end
endtask

// Uncorrectable code entry
task automatic code_ecc_test();
  int errors_before;
  bit timed_out;
  int first_done;
  errors_before = errors;
  preloaded = '{0, 0, 0};
  u_store.bad_entry = int'($urandom_range(0, code_count - 1));
  load_frame(next_buffer, 0);
  first_done = done_count;
  start_decode(next_buffer, case_max_iter, case_et[0]);
  wait_done(first_done, 4000 + longint'(case_max_iter) * longint'(code_count) * 6, timed_out);
  check(!timed_out, "no end of decode after an uncorrectable entry");
  check(done_result.fault && done_result.code_ecc && done_result.fault_mem == MEM_CODE &&
            int'(done_result.fault_addr) == u_store.bad_entry,
        "uncorrectable entry not reported with its index");
  u_store.bad_entry = -1;
  next_buffer = 1 - next_buffer;
  repeat (4) @(negedge clk);
  report({case_name, "_code_ecc"}, errors_before);
endtask

// Kill in mid-decode, then decode again
task automatic kill_test();
  int errors_before;
  errors_before = errors;
  preloaded = '{0, 0, 0};
  load_frame(next_buffer, 0);
  start_decode(next_buffer, case_max_iter, case_et[0]);
  repeat ($urandom_range(10, 2 * code_count)) @(negedge clk);
  disp_core_kill = 1'b1;
  @(negedge clk);
  disp_core_kill = 1'b0;
  repeat (20) @(negedge clk);
  check(core_disp_start_ready, "core not idle after a kill");
  decode_run(case_max_iter, case_et[0], case_iterations - 1, case_iterations, case_converged,
             case_unsat, 1);
  report({case_name, "_kill"}, errors_before);
endtask
