// Fault injection and fault log helpers

// Lint sees partly read register words as unused
/* verilator lint_off UNUSEDSIGNAL */

task automatic reg_server();
  forever begin
    logic [31:0] data;
    wait (reg_issued != reg_served);
    if (reg_write_q[0]) apb_write(reg_addr_q[0], reg_data_q[0], reg_err_q[0]);
    else apb_read(reg_addr_q[0], data, reg_err_q[0]);
    reg_result = data;
    void'(reg_write_q.pop_front());
    void'(reg_addr_q.pop_front());
    void'(reg_data_q.pop_front());
    void'(reg_err_q.pop_front());
    reg_served++;
  end
endtask

task automatic reg_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                          output logic [31:0] rdata, input int expect_err);
  int unsigned ticket;
  if (!reg_server_on) begin
    reg_server_on = 1'b1;
    fork
      reg_server();
    join_none
  end
  ticket = reg_issued;
  reg_write_q.push_back(write);
  reg_addr_q.push_back(addr);
  reg_data_q.push_back(wdata);
  reg_err_q.push_back(expect_err);
  reg_issued++;
  wait (reg_served > ticket);
  rdata = reg_result;
endtask

task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
  reg_access(1'b0, addr, '0, data, 0);
endtask

task automatic reg_write(input logic [15:0] addr, input logic [31:0] data,
                         input int expect_err = 0);
  logic [31:0] unused;
  reg_access(1'b1, addr, data, unused, expect_err);
endtask

task automatic reg_expect(input logic [15:0] addr, input logic [31:0] value,
                          input logic [31:0] mask = '1);
  logic [31:0] data;
  reg_access(1'b0, addr, '0, data, 0);
  if (((data ^ value) & mask) != 0) begin
    fail($sformatf("read 0x%04h = 0x%08h, expected 0x%08h under mask 0x%08h", addr, data, value,
                   mask));
  end
endtask

function automatic string ram_name(input int ram);
  case (ram)
    RAM_CODE: return "code pool";
    RAM_MSG: return "messages";
    RAM_ACC: return "accumulators and decisions";
    RAM_CHAN: return "channel store";
    RAM_LAYER: return "layer buffer";
    RAM_ROB: return "reorder buffer";
    RAM_DMA: return "DMA buffers";
    default: return "other";
  endcase
endfunction

// Path ends with an instance name
function automatic bit ends_with(input string path, input string name);
  if (path.len() < name.len()) return 1'b0;
  return path.substr(path.len() - name.len(), path.len() - 1) == name;
endfunction

// Sort every RAM wrapper by kind and core, from the wrapper instance name in
// its unit
function automatic void classify_macros();
  int counts[RAM_KINDS];
  int flop_counts[RAM_KINDS];
  for (int k = 0; k < RAM_KINDS; k++) ram_wrappers[k].delete();
  foreach (crn_macro_pkg::wrappers[i]) begin
    string path = crn_macro_pkg::wrappers[i].path;
    int ram = RAM_OTHER;
    if (ends_with(path, "u_acc_ram")) ram = RAM_ACC;
    else if (ends_with(path, "u_msg_ram")) ram = RAM_MSG;
    else if (ends_with(path, "u_chan_ram")) ram = RAM_CHAN;
    else if (ends_with(path, "u_lbuf_ram")) ram = RAM_LAYER;
    else if (ends_with(path, "u_code_store.u_pool_ram")) ram = RAM_CODE;
    else if (ends_with(path, "u_rob.u_records")) ram = RAM_ROB;
    else if (ends_with(path, "u_buf") || ends_with(path, "u_stage")) ram = RAM_DMA;
    wrapper_ram[i] = ram;
    wrapper_core[i] = crn_macro_pkg::index_after(path, "g_core");
    wrapper_buffer[i] = crn_macro_pkg::index_after(path, "g_chan");
    counts[ram]++;
    if (crn_macro_pkg::wrappers[i].flops) flop_counts[ram]++;
    ram_wrappers[ram].push_back(i);
  end
  for (int k = 0; k < RAM_KINDS; k++) begin
    $display("[%0d] %s: %-27s %3d wrappers, %3d of them flops%s", cycle, test_name, ram_name(k),
             counts[k], flop_counts[k], ram_wrappers[k].size() > 0 ? $sformatf(" (first %s)",
             crn_macro_pkg::wrappers[ram_wrappers[k][0]].path) : "");
  end
endfunction

// A bit of a wrapper word
function automatic int flip_bit_of(input int wrapper);
  return $urandom_range(crn_macro_pkg::wrappers[wrapper].width - 1);
endfunction

// Invert one bit at the next edge through the wrapper's address map, and arm
// a watch on the word that follows it to the end of the test
task automatic request_flip(input int wrapper, input int address, input int bit_index,
                            output flip_record_t record);
  bit flops;
  int id;
  int word;
  @(negedge clk);
  while (crn_macro_pkg::flip_lock) @(negedge clk);
  crn_macro_pkg::flip_lock = 1'b1;
  record.wrapper = wrapper;
  record.ram = wrapper_ram[wrapper];
  record.core = wrapper_core[wrapper];
  record.buffer = wrapper_buffer[wrapper];
  record.address = address;
  record.bit_index = bit_index;
  record.watch = -1;
  record.fate = FATE_UNTOUCHED;
  if (!crn_macro_pkg::request_flip(wrapper, address, bit_index, flops, id, word)) begin
    crn_macro_pkg::flip_lock = 1'b0;
    fail($sformatf("no storage for bit %0d of word %0d of %s", bit_index, address,
                   crn_macro_pkg::wrappers[wrapper].path));
    return;
  end
  @(negedge clk);
  crn_macro_pkg::clear_flip();
  crn_macro_pkg::flip_lock = 1'b0;
  record.cycle = cycle;
  record.watch = crn_macro_pkg::arm_watch(flops, id, word);
endtask

// Flip and wait until the word is read or written, or the wait ends
task automatic force_flip(input int wrapper, input int address, input int bit_index,
                          input int fate_wait, output flip_record_t record);
  int waited = 0;
  int number;
  request_flip(wrapper, address, bit_index, record);
  flips.push_back(record);
  number = flips.size() - 1;
  if (record.ram == RAM_ACC && record.watch >= 0) acc_watch_flips.push_back(number);
  while (record.watch >= 0 && crn_macro_pkg::watches[record.watch].state == FATE_UNTOUCHED &&
         waited < fate_wait) begin
    @(posedge clk);
    waited++;
  end
  if (record.watch >= 0) record.fate = crn_macro_pkg::watches[record.watch].state;
  flips[number].fate = record.fate;
endtask

// Take every record out of the fault log
task automatic drain_fault_log();
  logic [31:0] status;
  logic [31:0] data[4];
  reg_read(REG_LOG_STATUS, status);
  if (status[8]) begin
    log_overflows++;
    fail("fault log overflowed, so records were lost");
    reg_write(REG_LOG_POP, 32'h2);
  end
  for (int i = 0; i < int'(status[4:0]); i++) begin
    log_record_t record;
    reg_read(REG_LOG_DATA0, data[0]);
    reg_read(REG_LOG_DATA1, data[1]);
    reg_read(REG_LOG_DATA2, data[2]);
    reg_read(REG_LOG_DATA3, data[3]);
    reg_write(REG_LOG_POP, 32'h1);
    record.stamp = {data[2][31:16], data[0]};

    // Stamps count from the end of reset and testbench cycles from time zero,
    // so every comparison with a testbench cycle uses this converted stamp
    record.cycle = longint'(record.stamp) + longint'(reset_release_cycle);
    record.kind = data[1][3:0];
    record.source = data[1][6:4];
    record.core = int'(data[1][9:8]);
    record.ring = int'(data[1][14:12]);
    record.index = int'(data[1][31:16]);
    record.address = int'(data[2][15:0]);
    record.repeat_fault = data[3][0];
    log_records.push_back(record);
    cov_fault(record.kind, record.source, record.repeat_fault);
  end
endtask

task automatic log_loop();
  log_loop_running = 1'b1;
  while (!log_loop_stop) begin
    drain_fault_log();
    wait_cycles(64);
  end
  log_loop_running = 1'b0;
endtask

task automatic start_log_loop();
  log_loop_stop = 1'b0;
  fork
    log_loop();
  join_none
endtask

task automatic stop_log_loop();
  log_loop_stop = 1'b1;
  while (log_loop_running) wait_cycles(1);
  drain_fault_log();
endtask

// Core faults in the order of the specification: their stamps never go back,
// and faults of one cycle come lower core first. Records of other sources pass
// through queues of their own, so only their count is checked.
function automatic void check_log_order(output int same_cycle);
  log_record_t earlier;
  bit seen = 1'b0;
  same_cycle = 0;
  foreach (log_records[i]) begin
    log_record_t later = log_records[i];
    if (later.kind != FK_PARITY && later.kind != FK_WATCHDOG) continue;
    if (seen && later.stamp < earlier.stamp) begin
      fail($sformatf("fault log: core fault stamped %0d after one stamped %0d", later.stamp,
                     earlier.stamp));
    end else if (seen && later.stamp == earlier.stamp) begin
      same_cycle++;
      if (later.core <= earlier.core) begin
        fail($sformatf("fault log: core %0d logged after core %0d in cycle %0d", later.core,
                       earlier.core, later.stamp));
      end
    end
    earlier = later;
    seen = 1'b1;
  end
endfunction

function automatic string log_text(input log_record_t record);
  return $sformatf("stamp %0d (cycle %0d) kind %0d source %0d core %0d ring %0d index %0d address %0d",
                   record.stamp, record.cycle, record.kind, record.source, record.core,
                   record.ring, record.index, record.address);
endfunction

// Core faults (parity and watchdog) logged against a job
function automatic int core_faults_of(input tb_job job);
  int count = 0;
  foreach (log_records[i]) begin
    if ((log_records[i].kind == FK_PARITY || log_records[i].kind == FK_WATCHDOG)
        && log_records[i].ring == job.ring && log_records[i].index == job.desc_index) count++;
  end
  return count;
endfunction

// Channel parity records of a job: those naming its ring and index, which
// include the ones a copy to another core logs against the faulted core, and
// those of its completing core up to its completion
function automatic int channel_errors_of(input tb_job job);
  int count = 0;
  int core = int'(job.entry_seen[84:83]);
  foreach (log_records[i]) begin
    if (log_records[i].kind != FK_CHAN_PARITY) continue;
    if (log_records[i].ring == job.ring && log_records[i].index == job.desc_index) count++;
    else if (log_records[i].core == core && log_records[i].cycle <= longint'(job.done_cycle) &&
             log_records[i].cycle + longint'(job_span) >= longint'(job.done_cycle))
      count++;
  end
  return count;
endfunction

// Check a deferred completion with the faults the log names for its job
function automatic void check_faulted_job(input tb_job job, output int outcome);
  logic [255:0] entry = job.entry_seen;
  logic [255:0] expected = job.expect_entry;
  logic [255:0] mask = job.expect_mask;
  int faults = core_faults_of(job);
  int channel = channel_errors_of(job);
  outcome = 0;
  if (!job.done) begin
    fail($sformatf("job %0d never completed", job.id));
    return;
  end
  expected[79:64] = 16'(job.desc_index);
  expected[82:80] = 3'(job.ring);
  if (job.use_gen) expected[27:20] = job.generation;
  mask[31] = 1'b0;
  if (faults >= 2) begin
    // Second fault: REPEAT_FAULT, nothing decoded, output only from a stopped unload
    outcome = 2;
    expected = '0;
    expected[7:0] = ST_REPEAT_FAULT;
    expected[19:16] = job.expect_entry[19:16];
    expected[63:32] = job.expect_entry[63:32];
    expected[79:64] = 16'(job.desc_index);
    expected[82:80] = 3'(job.ring);
    mask = FULL_ENTRY_MASK;
    mask[31] = 1'b0;
    mask[84:83] = 2'b00;
    mask[191:160] = '0;
    if (u_mem.written(job.out_addr)) begin
      // A fault found by an unload stops it, and the output lines it had
      // written stay, the rest of a write already issued filled with zero
      // bytes (interface specification, Faults and recovery). So a REPEAT_FAULT job may
      // leave output, but every line must have been written no later than
      // REPEAT_WRITE_SLACK cycles after the last core fault logged for the
      // job, and have its B response before the completion.
      longint last_fault = -1;
      int lines = 0;
      int late = 0;
      foreach (log_records[i]) begin
        if ((log_records[i].kind == FK_PARITY || log_records[i].kind == FK_WATCHDOG)
            && log_records[i].ring == job.ring && log_records[i].index == job.desc_index
            && log_records[i].cycle > last_fault)
          last_fault = log_records[i].cycle;
      end
      foreach (job.out_data[w]) begin
        logic [47:0] line = job.out_addr + 48'(w * 32);
        if (!u_mem.written(line)) continue;
        lines++;
        if (last_fault < 0
            || longint'(u_mem.w_cycle(line)) > last_fault + longint'(REPEAT_WRITE_SLACK)
            || !u_mem.has_b(line) || u_mem.b_cycle(line) >= job.done_cycle) begin
          late++;
        end
      end
      if (late > 0) begin
        fail($sformatf("job %0d: REPEAT_FAULT with %0d of %0d output lines written later than %0d cycles after its last core fault or without a B response before the completion",
                       job.id, late, lines, REPEAT_WRITE_SLACK));
      end else begin
        $display("[%0d] %s: job %0d REPEAT_FAULT with %0d output lines left by an unload that a fault stopped",
                 cycle, test_name, job.id, lines);
      end
      // The records of the job and the output's first line
      $display("    job %0d ring %0d index %0d: output line 0 at 0x%012h written at cycle %0d, completion at %0d",
               job.id, job.ring, job.desc_index, job.out_addr, u_mem.w_cycle(job.out_addr),
               job.done_cycle);
      foreach (log_records[i]) begin
        if (log_records[i].ring == job.ring && log_records[i].index == job.desc_index)
          $display("    record %0d: %s repeat %0d", i, log_text(log_records[i]),
                   log_records[i].repeat_fault);
      end
    end
  end else begin
    outcome = faults;
    expected[85] = faults == 1;
  end
  if (channel > 0 && faults < 2) begin
    // Erased lanes can change the outcome, but a good frame must still carry the model's data
    mask[30:0] = '0;
    mask[255:96] = '0;
    outcome = 3;
  end
  if (((entry ^ expected) & mask) != 0) begin
    fail($sformatf("ring %0d job %0d index %0d: %0d core faults logged, completion %s, expected %s",
                   job.ring, job.id, job.desc_index, faults, status_name(entry[7:0]),
                   status_name(expected[7:0])));
    $display("    seen     %064h", entry);
    $display("    expected %064h", expected);
    $display("    mask     %064h", mask);
  end
  if (entry[7:0] <= ST_CRC_ERROR && faults < 2) begin
    if (channel == 0 || (entry[7:0] == ST_OK && job.expect_entry[7:0] == ST_OK)) begin
      check_image("output", job, job.out_addr, job.out_data, job.done_cycle);
    end
    if (channel == 0) check_image("saved copy", job, job.save_addr, job.save_data, job.done_cycle);
  end
endfunction
