// Top-level testbench records, software state and results

// Lint sees class members and partly read register words as unused
/* verilator lint_off UNUSEDSIGNAL */

// Records are classes inside an include file
/* verilator lint_off DECLFILENAME */

// Vector records
class tb_code;
  int          id;
  int          z;
  int          nb;
  int          mb;
  int          base;
  int          count;
  int          shorten;
  int          puncture;
  bit          crc;
  logic [31:0] weights;
  logic [25:0] entries[$];
endclass

class tb_job;
  int           id;
  int           ring;
  int           kind;
  int           group;
  int           code_id;
  bit           use_gen;
  bit           whole;
  bit           allow_abort;
  logic [255:0] desc;
  logic [255:0] expect_entry;
  logic [255:0] expect_mask;
  logic [47:0]  out_addr;
  int           out_bytes;
  logic [255:0] out_data[$];
  logic [47:0]  save_addr;
  int           save_bytes;
  logic [255:0] save_data[$];
  int           desc_index;
  logic [7:0]   generation;
  bit           posted;
  bit           done;
  int           status_seen;
  logic [63:0]  done_cycle;
  bit           defer_check;
  logic [255:0] entry_seen;
endclass

class tb_frame;
  int          id;
  int          ring;
  int          group;
  int          job;
  bit          drop;
  logic [63:0] data[$];
  logic [63:0] user[$];
  int unsigned pause[$];
endclass

localparam int LOG_EVERY = 8;
localparam int DROPS_READ_LIMIT = 50000;
localparam int POLL_CYCLES = 8;
localparam logic [47:0] DESC_AREA = 48'h0010_0000_0000;
localparam logic [47:0] CQ_AREA = 48'h0020_0000_0000;
localparam logic [47:0] RING_STRIDE_BYTES = 48'h0000_0010_0000;

string       test_name;
int unsigned tb_errors = 0;
bit          test_ended = 1'b0;

tb_code      codes[int];
tb_job       jobs[$];
tb_frame     frames[$];
logic [7:0]  code_gen[int];

// Ring state as software keeps it
logic [47:0] ring_desc_base[NUM_RINGS];
logic [47:0] ring_cq_base[NUM_RINGS];
int          ring_log2[NUM_RINGS];
int          cq_log2[NUM_RINGS];
int          ring_kind[NUM_RINGS];
bit          ring_on[NUM_RINGS];
int unsigned ring_prod[NUM_RINGS];
int unsigned cq_head[NUM_RINGS];
int unsigned ring_completed[NUM_RINGS];
int unsigned ring_drops_expected[NUM_RINGS];
bit          ring_serviced[NUM_RINGS];
tb_job       ring_pending[NUM_RINGS][$];
bit          service_running = 1'b0;
logic [63:0] cq_entry_cycle[NUM_RINGS][int];

// Cover counts
int unsigned status_count[int];
int unsigned phase_zero_count = 0;
int unsigned syndrome_checks = 0;
int unsigned crc_checks = 0;
bit          service_stop = 1'b0;

// Results
function automatic void fail(input string text);
  tb_errors++;
  $display("[%0d] ERROR %s", cycle, text);
endfunction

function automatic int unsigned total_errors();
  return tb_errors + u_apb.error_count + u_mem.error_count + u_rx.error_count
      + u_tx.error_count;
endfunction

task automatic end_test();
  int unsigned errors;
  if (test_ended) return;
  test_ended = 1'b1;
  errors = total_errors();
  $display("[%0d] %s: apb accesses %0d, axi read bursts %0d, write bursts %0d, line frames %0d",
           cycle, test_name, u_apb.access_count, u_mem.read_bursts, u_mem.write_bursts,
           u_rx.frames_sent);
  if (errors == 0) $display("%s: PASS", test_name);
  else $display("%s: FAIL (%0d errors)", test_name, errors);
  $finish;
endtask

// Register addresses
function automatic logic [15:0] ring_reg(input int ring, input logic [5:0] offset);
  return REG_RING_BASE + 16'(ring) * REG_RING_STRIDE + 16'(offset);
endfunction

// Reset with an APB access in the first cycle after the block leaves reset
logic [63:0] reset_release_cycle = '0;
