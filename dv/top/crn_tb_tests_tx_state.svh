// Transmit, ARQ and statistics records and state

// Lint sees partly read register words as unused
/* verilator lint_off UNUSEDSIGNAL */

// Records are classes inside an include file
/* verilator lint_off DECLFILENAME */

localparam int TX_KIND = int'(RING_TX);
localparam int TX_RING = 4;
localparam int SCRUB_WAIT_CYCLES = 40000;
localparam int STATS_RINGS = 8;
localparam int STATS_CORES = 4;
localparam int RING_COUNTERS = 8;
localparam logic [47:0] SPARE_POOL_BASE = 48'd8192;

class tb_tx_frame;
  logic [RING_W-1:0] dest;
  int                record;
  logic [63:0]       beats[$];
endclass

class tb_loopback;
  int          rx_job;
  int          ring;
  logic [63:0] flip[$];
  logic [63:0] erase[$];
endclass

// Vector records of this group
tb_tx_frame  tx_expect[int];
tb_tx_frame  tx_expect_alt[int];
tb_loopback  tx_loop[int];
logic [255:0] alt_entry[int];
logic [255:0] alt_mask[int];
logic [255:0] alt_out[int][$];
int          code_alias[int];
string       tx_checker = "";
int          dest_ring[NUM_RINGS];
bit          dest_ring_set = 1'b0;

// Code reload state
logic [7:0]  reload_old_gen = '0;
logic [7:0]  reload_new_gen = '0;
int          reload_code_id = -1;
bit          reload_committed = 1'b0;
bit          ring_saw_new_gen[NUM_RINGS];

// Results and cover counts
string       tx_result_lines[$];
int unsigned tx_frames_checked = 0;
int unsigned tx_cut_frames = 0;
int unsigned tx_silent_ends = 0;
int unsigned tx_error_cut = 0;
int unsigned tx_error_silent = 0;
int unsigned tx_complete_aborted = 0;
int unsigned loop_frames = 0;
int unsigned reload_old_seen = 0;
int unsigned reload_new_seen = 0;

// Statistics

// Jobs of each ring in descriptor order
tb_job ring_jobs[NUM_RINGS][$];
