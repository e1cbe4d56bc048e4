// Fault recovery tests

// Lint sees partly read register words as unused
/* verilator lint_off UNUSEDSIGNAL */

// Classes of a flip at the end of use case 3
localparam int CLASS_CORRECTED = 0;
localparam int CLASS_REDECODED = 1;
localparam int CLASS_REPEAT = 2;
localparam int CLASS_ERASED = 3;
localparam int CLASS_OVERWRITTEN = 4;
localparam int CLASS_UNREAD = 5;
localparam int CLASS_UNEXPLAINED = 6;
localparam int CLASSES = 7;

// Tie one log record to exactly one flipped word
//
// The record names a word by its fields and is stamped at or after the flip
// (record_names_flip). Several flips of one word are one flipped word. When
// the record names several words, the flip times, the first corrupted read of
// each word and the record's stamp, all in testbench cycles, decide:
//   1. the words read while corrupted at or before the stamp stay candidates;
//      if one remains, it is the record's word;
//   2. among several, the record takes the word with the earliest such read
//      that no earlier record took, because the log takes events in order;
//      when every one was taken already, the word with the latest read;
//   3. when no word was read before the stamp, the word flipped last before
//      it.
// A tie at the deciding step leaves the record tied to more than one word.
localparam int TIE_NONE = 0;
localparam int TIE_ONE = 1;
localparam int TIE_RESOLVED = 2;
localparam int TIE_AMBIGUOUS = 3;

bit tie_claimed[string];

// Flip one bit without waiting for the word's fate
task automatic flip_only(input int wrapper, input int address, input int bit_index);
  flip_record_t record;
  force_flip(wrapper, address, bit_index, 0, record);
endtask

// A random wrapper of a RAM kind, of one core when core is not -1
function automatic int choose_macro(input int ram, input int core);
  int choices[$];
  foreach (ram_wrappers[ram][i]) begin
    if (core < 0 || wrapper_core[ram_wrappers[ram][i]] == core) choices.push_back(ram_wrappers[ram][i]);
  end
  if (choices.size() == 0) return -1;
  return choices[$urandom_range(choices.size() - 1)];
endfunction

// Flip words of a core RAM until the fault log shows a new core fault of that core
task automatic flip_until_fault(input int core, input int ram, input int tries, output bit found);
  int faults_before = 0;
  int faults_after;
  found = 1'b0;
  drain_fault_log();
  foreach (log_records[i]) if (log_records[i].kind == FK_PARITY && log_records[i].core == core)
    faults_before++;
  for (int attempt = 0; attempt < tries && !found; attempt++) begin
    flip_record_t record;
    int macro = choose_macro(ram, core);
    int depth;
    if (macro < 0) begin
      fail($sformatf("no %s wrapper of core %0d to flip", ram_name(ram), core));
      return;
    end
    depth = crn_macro_pkg::wrappers[macro].depth;
    if (flip_address_limit > 0 && flip_address_limit < depth) depth = flip_address_limit;
    force_flip(macro, $urandom_range(depth - 1),
               flip_bit_of(macro), FATE_WAIT, record);
    wait_cycles(40);
    drain_fault_log();
    faults_after = 0;
    foreach (log_records[i]) if (log_records[i].kind == FK_PARITY && log_records[i].core == core)
      faults_after++;
    found = faults_after > faults_before;
  end
  $display("[%0d] %s: core %0d %s flips %0s a fault", cycle, test_name, core, ram_name(ram),
           found ? "raised" : "never raised");
endtask

// Wait for a number of busy cores, polling CORE_STATUS
task automatic wait_busy(input int count, output logic [31:0] status);
  int waited = 0;
  do begin
    reg_read(REG_CORE_STATUS, status);
    waited += 8;
  end while ($countones(status[11:8]) < count && waited < RESET_POINT_LIMIT);
  if ($countones(status[11:8]) < count) fail($sformatf("never %0d cores busy", count));
endtask

function automatic void defer_jobs(input tb_job job_list[$]);
  foreach (job_list[i]) job_list[i].defer_check = 1'b1;
endfunction

// Check every deferred job and return the counts of each outcome
function automatic void check_faulted_jobs(input tb_job job_list[$], output int outcomes[4]);
  foreach (outcomes[i]) outcomes[i] = 0;
  foreach (job_list[i]) begin
    int outcome;
    check_faulted_job(job_list[i], outcome);
    outcomes[outcome]++;
  end
  $display("[%0d] %s: %0d jobs clean, %0d re-decoded once, %0d REPEAT_FAULT, %0d with erased channel lanes",
           cycle, test_name, outcomes[0], outcomes[1], outcomes[2], outcomes[3]);
endfunction

// Post a group, send its frames and wait for the end checks
task automatic finish_group(input tb_job job_list[$]);
  wait_jobs(job_list);
  while (!u_rx.idle()) wait_cycles(8);
  wait_cycles(200);
endtask

function automatic string class_name(input int class_id);
  case (class_id)
    CLASS_CORRECTED: return "corrected";
    CLASS_REDECODED: return "re-decoded";
    CLASS_REPEAT: return "repeat";
    CLASS_ERASED: return "erased";
    CLASS_OVERWRITTEN: return "overwritten";
    CLASS_UNREAD: return "unread";
    default: return "unexplained";
  endcase
endfunction

// A log record names a flipped word
function automatic bit record_names_flip(input log_record_t r, input flip_record_t flip);
  if (r.cycle < longint'(flip.cycle)) return 1'b0;
  case (flip.ram)
    RAM_CODE:
    return (r.kind == FK_CODE_CORRECTED || r.kind == FK_CODE_UNCORR) &&
        r.address == flip.address * 8 + flip.bit_index / 32;
    RAM_ACC, RAM_MSG, RAM_LAYER:
    return r.kind == FK_PARITY && r.core == flip.core && r.address == flip.address &&
        int'(r.source) == ((flip.ram == RAM_ACC) ? int'(MEM_ACC) :
                           (flip.ram == RAM_MSG) ? int'(MEM_MSG) : int'(MEM_LAYER));
    RAM_CHAN:
    return r.kind == FK_CHAN_PARITY && r.core == flip.core && r.address % 128 == flip.address &&
        (r.address / 128) % 4 == flip.buffer;
    RAM_ROB:
    return (r.kind == FK_RAM_CORRECTED || r.kind == FK_RAM_UNCORR) && r.source == MEM_ROB &&
        r.address == flip.address;
    RAM_DMA:
    return (r.kind == FK_RAM_CORRECTED || r.kind == FK_RAM_UNCORR) &&
        (r.source == MEM_DMA || r.source == MEM_STAGE) &&
        r.address % crn_macro_pkg::wrappers[flip.wrapper].depth == flip.address;
    default: return 1'b0;
  endcase
endfunction

// Log record that reports a flipped word read at a cycle, -1 for none
function automatic int record_of_flip(input flip_record_t flip, input longint read_cycle);
  foreach (log_records[i]) if (record_names_flip(log_records[i], flip)) return i;

  // A core stops at its first fault, so a word read by the same decode just
  // before or after it is explained by that fault
  if (flip.ram == RAM_ACC || flip.ram == RAM_MSG || flip.ram == RAM_LAYER) begin
    foreach (log_records[i]) begin
      log_record_t r = log_records[i];
      if ((r.kind == FK_PARITY || r.kind == FK_WATCHDOG) && r.core == flip.core &&
          r.cycle + 64 >= read_cycle && r.cycle <= read_cycle + 400)
        return i;
    end
  end
  return -1;
endfunction

function automatic string flip_word(input int f);
  return $sformatf("%0d:%0d", flips[f].wrapper, flips[f].address);
endfunction

function automatic int tie_record(input int index);
  log_record_t r = log_records[index];
  string words[$];
  longint read_at[string];
  longint flipped_at[string];
  string pool[$];
  string chosen = "";
  longint best;
  int ties = 0;
  string text = "";
  foreach (flips[f]) begin
    if (!record_names_flip(r, flips[f])) continue;
    begin
      string word = flip_word(f);
      longint read_cycle = -1;
      if (flips[f].watch >= 0 && crn_macro_pkg::watches[flips[f].watch].state == FATE_READ)
        read_cycle = crn_macro_pkg::watches[flips[f].watch].cycle;
      if (!flipped_at.exists(word)) begin
        words.push_back(word);
        flipped_at[word] = longint'(flips[f].cycle);
        read_at[word] = read_cycle;
      end else begin
        if (longint'(flips[f].cycle) > flipped_at[word]) flipped_at[word] = longint'(flips[f].cycle);
        if (read_cycle >= 0 && (read_at[word] < 0 || read_cycle < read_at[word]))
          read_at[word] = read_cycle;
      end
    end
  end
  if (words.size() == 0) return TIE_NONE;
  if (words.size() == 1) begin
    tie_claimed[words[0]] = 1'b1;
    return TIE_ONE;
  end

  // Step 1: words read while corrupted at or before the stamp
  foreach (words[w]) if (read_at[words[w]] >= 0 && read_at[words[w]] <= r.cycle)
    pool.push_back(words[w]);
  if (pool.size() == 1) begin
    chosen = pool[0];
  end else if (pool.size() > 1) begin
    // Step 2: the earliest read no earlier record took, else the latest read
    string open[$];
    foreach (pool[w]) if (!tie_claimed.exists(pool[w])) open.push_back(pool[w]);
    if (open.size() > 0) begin
      best = -1;
      foreach (open[w]) begin
        if (best < 0 || read_at[open[w]] < best) begin
          best = read_at[open[w]];
          chosen = open[w];
          ties = 0;
        end else if (read_at[open[w]] == best) ties++;
      end
    end else begin
      best = -1;
      foreach (pool[w]) begin
        if (read_at[pool[w]] > best) begin
          best = read_at[pool[w]];
          chosen = pool[w];
          ties = 0;
        end else if (read_at[pool[w]] == best) ties++;
      end
    end
  end else begin
    // Step 3: the word flipped last before the stamp
    best = -1;
    foreach (words[w]) begin
      if (flipped_at[words[w]] > best) begin
        best = flipped_at[words[w]];
        chosen = words[w];
        ties = 0;
      end else if (flipped_at[words[w]] == best) ties++;
    end
  end
  foreach (words[w]) begin
    text = {text, $sformatf(" [wrapper:word %s %s, flipped last at %0d, first read %s]", words[w],
                            ram_name(wrapper_ram[words[w].atoi()]), flipped_at[words[w]],
                            read_at[words[w]] < 0 ? "never" : $sformatf("at %0d", read_at[words[w]]))};
  end
  $display("%s: log record %0d (%s) names %0d flipped words:%s -> %s", test_name, index,
           log_text(r), words.size(), text,
           ties == 0 ? $sformatf("tied to %s", chosen) : "not resolved");
  if (ties != 0) return TIE_AMBIGUOUS;
  tie_claimed[chosen] = 1'b1;
  return TIE_RESOLVED;
endfunction

// Use case 3: single-bit flips across the RAMs under a back-to-back stream
task automatic test_uc3_flips();
  tb_job job_list[$];
  tb_frame frame_list[$];
  int target;
  int tally[RAM_KINDS][CLASSES];
  int forced[RAM_KINDS];
  int outcomes[4];
  int same_cycle;
  int total_unexplained = 0;
  int wrong_good = 0;
  int fault_without_record = 0;
  int weights[RAM_KINDS] = '{12, 24, 24, 10, 10, 8, 12, 0};
  int pool_words = 0;
  int unnamed_records = 0;
  int ambiguous_records = 0;
  int resolved_records = 0;
  logic [31:0] status;
  if (!$value$plusargs("flips=%d", target)) target = 400;
  bring_up();
  axi_fast();
  reg_write(REG_FAULT_LIMIT, 32'h0);
  classify_macros();
  foreach (codes[id]) if ((codes[id].base + codes[id].count + 7) / 8 > pool_words)
    pool_words = (codes[id].base + codes[id].count + 7) / 8;
  select_group(0, job_list, frame_list);
  defer_jobs(job_list);
  setup_rings_for(job_list, 6, 6);
  start_service();
  start_log_loop();
  fork
    post_jobs(job_list);
    begin
      wait_cycles(64);
      send_frames(frame_list);
    end
    begin
      wait_busy(4, status);
      while (flips.size() < target && ring_completed[0] + ring_completed[1] + 8 < job_list.size())
          begin
        int ram;
        int pick = $urandom_range(99);
        int core = -1;
        int wrapper;
        int address;
        flip_record_t record;
        wait_cycles($urandom_range(120, 10));
        for (ram = 0; ram < RAM_KINDS - 1 && pick >= weights[ram]; ram++) pick -= weights[ram];
        if (ram_wrappers[ram].size() == 0) continue;
        if (ram == RAM_MSG || ram == RAM_ACC || ram == RAM_CHAN || ram == RAM_LAYER) begin
          int busy[$];
          reg_read(REG_CORE_STATUS, status);
          for (int c = 0; c < NUM_CORES; c++) if (status[8 + c]) busy.push_back(c);
          if (busy.size() == 0) continue;
          core = busy[$urandom_range(busy.size() - 1)];
        end
        wrapper = choose_macro(ram, core);
        if (wrapper < 0) continue;
        address = $urandom_range(crn_macro_pkg::wrappers[wrapper].depth - 1);
        if (ram == RAM_CODE && pool_words > 0) address = $urandom_range(pool_words - 1);
        force_flip(wrapper, address, flip_bit_of(wrapper), 0, record);
        if (flips.size() % 50 == 0) begin
          $display("[%0d] %s: %0d flips forced, %0d log records, %0d jobs completed", cycle,
                   test_name, flips.size(), log_records.size(),
                   ring_completed[0] + ring_completed[1]);
        end
      end
      $display("[%0d] %s: flipping done after %0d flips", cycle, test_name, flips.size());
    end
  join
  finish_group(job_list);
  stop_service();
  stop_log_loop();
  for (int r = 0; r < 2; r++) if (ring_on[r]) check_ring_counts(r);

  // Completions against the model and the log
  check_faulted_jobs(job_list, outcomes);
  foreach (job_list[i]) begin
    if (job_list[i].status_seen == int'(ST_CORE_FAULT) && core_faults_of(job_list[i]) == 0) begin
      fault_without_record++;
      fail($sformatf("job %0d completed CORE_FAULT without a core fault logged for it",
                     job_list[i].id));
    end
    if (job_list[i].status_seen == int'(ST_OK) && job_list[i].expect_entry[7:0] == ST_OK) begin
      foreach (job_list[i].out_data[w]) begin
        if (u_mem.peek(job_list[i].out_addr + 48'(w * 32)) !== job_list[i].out_data[w]) begin
          wrong_good++;
          break;
        end
      end
    end
  end

  // Every flip in exactly one class, by its watch and the log
  foreach (flips[i]) begin
    int class_id = CLASS_UNEXPLAINED;
    int state = (flips[i].watch >= 0) ? crn_macro_pkg::watches[flips[i].watch].state : 0;
    longint event_cycle = (flips[i].watch >= 0) ? crn_macro_pkg::watches[flips[i].watch].cycle : 0;
    forced[flips[i].ram]++;
    if (state == FATE_OVERWRITTEN || state == FATE_DISCARDED) begin
      class_id = CLASS_OVERWRITTEN;
    end else if (state == FATE_UNTOUCHED) begin
      class_id = CLASS_UNREAD;
    end else if (state == FATE_READ) begin
      int record = record_of_flip(flips[i], event_cycle);
      if (record >= 0) begin
        case (flips[i].ram)
          RAM_CODE, RAM_ROB, RAM_DMA: class_id = CLASS_CORRECTED;
          RAM_CHAN: class_id = CLASS_ERASED;
          default: class_id = log_records[record].repeat_fault ? CLASS_REPEAT : CLASS_REDECODED;
        endcase
      end
    end
    tally[flips[i].ram][class_id]++;
    if (class_id == CLASS_UNEXPLAINED) begin
      total_unexplained++;
      $display("%s: unexplained flip %0d: %s word %0d bit %0d core %0d buffer %0d at cycle %0d, read at %0d",
               test_name, i, ram_name(flips[i].ram), flips[i].address, flips[i].bit_index,
               flips[i].core, flips[i].buffer, flips[i].cycle, event_cycle);
    end else if (class_id == CLASS_OVERWRITTEN && total_unexplained == 0 && i < 3) begin
      $display("%s: flip %0d of %s word %0d %s at cycle %0d", test_name, i, ram_name(flips[i].ram),
               flips[i].address, state == FATE_DISCARDED ? "in a fresh column, replaced at its first read"
               : "overwritten by a write", event_cycle);
    end
  end
  foreach (log_records[i]) begin
    if (log_records[i].kind == FK_WATCHDOG) continue;
    case (tie_record(i))
      TIE_NONE: begin
        unnamed_records++;
        fail($sformatf("log record without a flipped word: %s", log_text(log_records[i])));
      end
      TIE_AMBIGUOUS: begin
        ambiguous_records++;
        fail($sformatf("log record tied to more than one flipped word: %s",
                       log_text(log_records[i])));
      end
      TIE_RESOLVED: resolved_records++;
      default: ;
    endcase
  end
  $display("%s: %0d log records tied to one flipped word each, %0d of them after resolving several words by time, %0d tied to none, %0d to more than one",
           test_name, log_records.size() - unnamed_records - ambiguous_records, resolved_records,
           unnamed_records, ambiguous_records);
  foreach (log_records[i]) begin
    if (log_records[i].kind == FK_CODE_UNCORR || log_records[i].kind == FK_RAM_UNCORR) begin
      fail($sformatf("uncorrectable error logged after single flips: %s",
                     log_text(log_records[i])));
    end
  end
  $display("%s: %-27s %6s %9s %10s %6s %6s %11s %6s %11s", test_name, "RAM", "forced",
           "corrected", "re-decoded", "repeat", "erased", "overwritten", "unread", "unexplained");
  for (int k = 0; k < RAM_KINDS; k++) begin
    if (forced[k] > 0) begin
      $display("%s: %-27s %6d %9d %10d %6d %6d %11d %6d %11d", test_name, ram_name(k), forced[k],
               tally[k][CLASS_CORRECTED], tally[k][CLASS_REDECODED], tally[k][CLASS_REPEAT],
               tally[k][CLASS_ERASED], tally[k][CLASS_OVERWRITTEN], tally[k][CLASS_UNREAD],
               tally[k][CLASS_UNEXPLAINED]);
    end
  end
  check_log_order(same_cycle);
  $display("uc3_flips figure: %0d flips forced, %0d logged, %0d re-decoded once, %0d repeat faults, %0d unexplained, %0d CORE_FAULT without a logged fault, %0d frames marked good with wrong data",
           flips.size(), log_records.size(), outcomes[1], outcomes[2], total_unexplained,
           fault_without_record, wrong_good);
  if (flips.size() < target) fail($sformatf("only %0d of %0d flips forced before the stream ended",
                                            flips.size(), target));
  if (total_unexplained > 0) fail($sformatf("%0d flips not explained", total_unexplained));
  if (wrong_good > 0) fail($sformatf("%0d frames marked good with wrong data", wrong_good));
  require_count("core fault re-decoded", outcomes[1]);
endtask
