// Fault injection and fault log helpers

// Lint sees partly read register words as unused
/* verilator lint_off UNUSEDSIGNAL */

// Register accesses of these tests go through one server process, so that
// the APB task is expanded once instead of at every call site. Verilator
// inlines tasks, and the expanded copies made the testbench C++ too large.
int unsigned reg_issued = 0;
int unsigned reg_served = 0;
bit          reg_server_on = 1'b0;
bit          reg_write_q[$];
logic [15:0] reg_addr_q[$];
logic [31:0] reg_data_q[$];
int          reg_err_q[$];
logic [31:0] reg_result;

task automatic reg_server();
  forever begin
    logic [31:0] data;
    wait (reg_issued != reg_served);
    if (reg_write_q[0]) u_apb.write(reg_addr_q[0], reg_data_q[0], reg_err_q[0]);
    else u_apb.read(reg_addr_q[0], data, reg_err_q[0]);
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

// RAM kinds for fault injection
localparam int RAM_CODE = 0;
localparam int RAM_MSG = 1;
localparam int RAM_ACC = 2;
localparam int RAM_CHAN = 3;
localparam int RAM_LAYER = 4;
localparam int RAM_ROB = 5;
localparam int RAM_DMA = 6;
localparam int RAM_OTHER = 7;
localparam int RAM_KINDS = 8;
localparam int FATE_WAIT = 1500;
localparam int FATE_UNTOUCHED = 1;
localparam int FATE_READ = 2;
localparam int FATE_OVERWRITTEN = 3;
localparam logic [255:0] FULL_ENTRY_MASK = '1;

typedef struct {
  logic [47:0] stamp;
  logic [3:0]  kind;
  logic [2:0]  source;
  int          core;
  int          ring;
  int          index;
  int          address;
} log_record_t;

typedef struct {
  int          macro;
  int          ram;
  int          core;
  int          address;
  int          bit_index;
  int          fate;
  logic [63:0] cycle;
} flip_record_t;

int           macro_ram[int];
int           macro_core[int];
bit           macro_last[int];
int           ram_macros[RAM_KINDS][$];
log_record_t  log_records[$];
flip_record_t flips[$];
bit           log_loop_stop = 1'b0;
bit           log_loop_running = 1'b0;
int unsigned  log_overflows = 0;
int           flip_address_limit = 0;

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

// Number inside the brackets that follow a word of a path, -1 when absent
function automatic int index_after(input string path, input string word);
  int value = -1;
  for (int i = 0; i + word.len() < path.len(); i++) begin
    if (path.substr(i, i + word.len() - 1) == word && path[i + word.len()] == "[") begin
      value = 0;
      for (int j = i + word.len() + 1; j < path.len() && path[j] != "]"; j++) begin
        value = value * 10 + int'(path[j]) - int'("0");
      end
      return value;
    end
  end
  return value;
endfunction

// A tile is the last of its row when no tile with the next column index exists.
// Its top bits can be padding, which no check covers, so no flip goes there.
function automatic bit last_column_tile(input string path);
  int column = index_after(path, "g_col");
  string digits;
  string next_path;
  int position = -1;
  if (column < 0) return 1'b0;
  for (int i = 0; i + 6 <= path.len(); i++) if (path.substr(i, i + 5) == "g_col[") position = i + 6;
  digits = $sformatf("%0d", column);
  next_path = {path.substr(0, position - 1), $sformatf("%0d", column + 1),
               path.substr(position + digits.len(), path.len() - 1)};
  foreach (crn_macro_pkg::macros[i]) if (crn_macro_pkg::macros[i].path == next_path) return 1'b0;
  return 1'b1;
endfunction

// Sort every RAM macro by kind and core
function automatic void classify_macros();
  int counts[RAM_KINDS];
  for (int k = 0; k < RAM_KINDS; k++) ram_macros[k].delete();
  foreach (crn_macro_pkg::macros[i]) begin
    string path = crn_macro_pkg::macros[i].path;
    int ram = RAM_OTHER;
    int core = -1;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (crn_macro_pkg::contains(path, $sformatf("core[%0d]", c))) core = c;
    end
    if (crn_macro_pkg::contains(path, "u_core") || core >= 0) begin
      if (crn_macro_pkg::contains(path, "acc")) ram = RAM_ACC;
      else if (crn_macro_pkg::contains(path, "msg") || crn_macro_pkg::contains(path, "message"))
        ram = RAM_MSG;
      else if (crn_macro_pkg::contains(path, "layer") || crn_macro_pkg::contains(path, "lbuf"))
        ram = RAM_LAYER;
      else if (crn_macro_pkg::contains(path, "chan")) ram = RAM_CHAN;
    end else if (crn_macro_pkg::contains(path, "code") || crn_macro_pkg::contains(path, "pool")) begin
      ram = RAM_CODE;
    end else if (crn_macro_pkg::contains(path, "u_rob")) begin
      ram = RAM_ROB;
    end else if (crn_macro_pkg::contains(path, "dma")) begin
      ram = RAM_DMA;
    end
    macro_ram[i] = ram;
    macro_core[i] = core;
    macro_last[i] = last_column_tile(path);
    counts[ram]++;

    // Core RAMs keep parity per 64-bit slice up to the used width only, so
    // their last tiles are left out. ECC RAMs take flips in every tile, in
    // the low half of a last tile's bits.
    if (!macro_last[i] || ram == RAM_CODE || ram == RAM_ROB || ram == RAM_DMA)
      ram_macros[ram].push_back(i);
  end
  for (int k = 0; k < RAM_KINDS; k++) begin
    $display("[%0d] %s: %-27s %3d macros, %3d open to flips%s", cycle, test_name, ram_name(k),
             counts[k], ram_macros[k].size(),
             ram_macros[k].size() > 0 ? $sformatf(" (first %s)",
                                                   crn_macro_pkg::macros[ram_macros[k][0]].path)
                                      : "");
  end
endfunction

// A bit of a macro open to flips
function automatic int flip_bit_of(input int macro);
  int width = crn_macro_pkg::macros[macro].width;
  if (macro_last[macro]) width = width / 2;
  return $urandom_range(width - 1);
endfunction

// Invert one bit at the next edge and follow the word until it is read or written
task automatic force_flip(input int macro, input int address, input int bit_index,
                          input int fate_wait, output flip_record_t record);
  int waited = 0;
  @(negedge clk);
  crn_macro_pkg::flip_id = macro;
  crn_macro_pkg::flip_addr = address;
  crn_macro_pkg::flip_bit_index = bit_index;
  @(negedge clk);
  crn_macro_pkg::flip_id = -1;
  crn_macro_pkg::watch_id = macro;
  crn_macro_pkg::watch_addr = address;
  crn_macro_pkg::watch_state = FATE_UNTOUCHED;
  record.macro = macro;
  record.ram = macro_ram[macro];
  record.core = macro_core[macro];
  record.address = address;
  record.bit_index = bit_index;
  record.cycle = cycle;
  while (crn_macro_pkg::watch_state == FATE_UNTOUCHED && waited < fate_wait) begin
    @(posedge clk);
    waited++;
  end
  record.fate = crn_macro_pkg::watch_state;
  crn_macro_pkg::watch_id = -1;
  flips.push_back(record);
endtask

// Take every record out of the fault log
task automatic drain_fault_log();
  logic [31:0] status;
  logic [31:0] data[3];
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
    reg_write(REG_LOG_POP, 32'h1);
    record.stamp = {data[2][31:16], data[0]};
    record.kind = data[1][3:0];
    record.source = data[1][6:4];
    record.core = int'(data[1][9:8]);
    record.ring = int'(data[1][14:12]);
    record.index = int'(data[1][31:16]);
    record.address = int'(data[2][15:0]);
    log_records.push_back(record);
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
  return $sformatf("stamp %0d kind %0d source %0d core %0d ring %0d index %0d address %0d",
                   record.stamp, record.kind, record.source, record.core, record.ring,
                   record.index, record.address);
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

function automatic int channel_errors_of(input tb_job job);
  int count = 0;
  foreach (log_records[i]) begin
    if (log_records[i].kind == FK_CHAN_PARITY && log_records[i].ring == job.ring
        && log_records[i].index == job.desc_index) count++;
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
    // Second fault: REPEAT_FAULT, nothing decoded, nothing written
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
    if (u_mem.written(job.out_addr)) fail($sformatf("job %0d: REPEAT_FAULT but output written",
                                                    job.id));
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
