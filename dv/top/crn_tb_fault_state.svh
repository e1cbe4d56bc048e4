// Fault injection state and monitors

// Lint sees partly read register words as unused
/* verilator lint_off UNUSEDSIGNAL */

// Register accesses of these tests go through one server process, one at a
// time and in the order they were issued
int unsigned reg_issued = 0;
int unsigned reg_served = 0;
bit          reg_server_on = 1'b0;
bit          reg_write_q[$];
logic [15:0] reg_addr_q[$];
logic [31:0] reg_data_q[$];
int          reg_err_q[$];
logic [31:0] reg_result;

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
localparam int FATE_DISCARDED = 4;
localparam logic [255:0] FULL_ENTRY_MASK = '1;

typedef struct {
  logic [47:0] stamp;
  longint      cycle;
  logic [3:0]  kind;
  logic [2:0]  source;
  int          core;
  int          ring;
  int          index;
  int          address;
  bit          repeat_fault;
} log_record_t;

// A flip names a wrapper word and bit. The watch follows the word in the
// flop array or in the macro tile that holds the bit.
typedef struct {
  int          wrapper;
  int          ram;
  int          core;
  int          buffer;
  int          address;
  int          bit_index;
  int          watch;
  int          fate;
  logic [63:0] cycle;
} flip_record_t;

int           wrapper_ram[int];
int           wrapper_core[int];
int           wrapper_buffer[int];
int           ram_wrappers[RAM_KINDS][$];
log_record_t  log_records[$];
flip_record_t flips[$];
bit           log_loop_stop = 1'b0;
bit           log_loop_running = 1'b0;
int unsigned  log_overflows = 0;
int           flip_address_limit = 0;
int           job_span = 20000;

// Cycles after a core fault is logged in which the rest of an output write
// already issued by the stopped unload may still land
localparam int REPEAT_WRITE_SLACK = 200;
int           acc_watch_flips[$];

// Cycle stamp of watch events
always @(posedge clk) crn_macro_pkg::cycle_now = longint'(cycle);

// An accumulator word whose column is fresh is replaced at its next read and
// then written, so a flip in it is discarded before any checked read
task automatic fresh_watch(input int core, input logic [COL_MAX-1:0] fresh);
  for (int n = acc_watch_flips.size() - 1; n >= 0; n--) begin
    int i = acc_watch_flips[n];
    int watch = flips[i].watch;
    if (crn_macro_pkg::watches[watch].state != FATE_UNTOUCHED) begin
      acc_watch_flips.delete(n);
    end else if (flips[i].core == core && flips[i].address < COL_MAX &&
                 fresh[flips[i].address]) begin
      crn_macro_pkg::end_watch(watch, FATE_DISCARDED);
      acc_watch_flips.delete(n);
    end
  end
endtask

for (genvar c = 0; c < NUM_CORES; c++) begin : g_fresh_watch
  always @(posedge clk) begin
    if (acc_watch_flips.size() != 0)
      fresh_watch(c, u_dut.g_core[c].u_core.u_check_pipe.u_issue.fresh_q);
  end
end
