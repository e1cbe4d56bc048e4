// Monitors of the throughput tests

// Lint sees partly read register words as unused
/* verilator lint_off UNUSEDSIGNAL */

localparam int unsigned PERF_READ_LATENCY = 200;
localparam int PERF_OVERLAP_JOB = 1;
localparam int PERF_ABORT_DELAY_MAX = 300;
localparam int PERF_ABORT_MARGIN = 8;
localparam real PERF_CLOCK_GHZ = 0.6;
localparam real PERF_UC1_TARGET_GBPS = 10.0;

// Payload read of one TX job, seen on the AR channel
logic [47:0] perf_watch_lo = '0;
logic [47:0] perf_watch_hi = '0;
bit          perf_watch_on = 1'b0;
bit          perf_watch_hit = 1'b0;
logic [63:0] perf_watch_cycle = '0;
int          perf_watch_beat = 0;

always @(posedge clk) begin
  if (perf_watch_on && !perf_watch_hit && axi_arvalid && axi_arready
      && axi_araddr >= perf_watch_lo && axi_araddr <= perf_watch_hi) begin
    perf_watch_hit <= 1'b1;
    perf_watch_cycle <= cycle;
    perf_watch_beat <= u_tx.current.data.size();
  end
end

// Read addresses and their cycles, kept while a TX test runs
bit          perf_ar_log = 1'b0;
logic [47:0] perf_ar_addr[$];
logic [63:0] perf_ar_cycle[$];

always @(posedge clk) begin
  if (perf_ar_log && axi_arvalid && axi_arready) begin
    perf_ar_addr.push_back(axi_araddr);
    perf_ar_cycle.push_back(cycle);
  end
end

// Idle egress runs inside frames, by frame and the beat they precede
int          perf_idle_frame[$];
int          perf_idle_beat[$];
int unsigned perf_idle_length[$];
int          perf_idle_start_frame = 0;
int          perf_idle_start_beat = 0;
int unsigned perf_idle_run = 0;

always @(posedge clk) begin
  if (u_tx.in_frame() && !tx_tvalid) begin
    if (perf_idle_run == 0) begin
      perf_idle_start_frame = u_tx.frames.size();
      perf_idle_start_beat = u_tx.current.data.size();
    end
    perf_idle_run++;
  end else if (perf_idle_run != 0) begin
    perf_idle_frame.push_back(perf_idle_start_frame);
    perf_idle_beat.push_back(perf_idle_start_beat);
    perf_idle_length.push_back(perf_idle_run);
    perf_idle_run = 0;
  end
end

// Line frames with the cycles their first beat was presented and taken, and
// each beat taken with the cycle it was first presented and its cycles of
// TVALID without TREADY
bit          shared_watch_on = 1'b0;
bit          shared_in_frame = 1'b0;
bit          shared_taken = 1'b0;
bit          shared_beat_open = 1'b0;
int          shared_beat_count = 0;
logic [63:0] shared_beat_start = '0;
int unsigned shared_beat_low = 0;
logic [63:0] shared_presented[$];
logic [63:0] shared_first_taken[$];
logic [63:0] shared_last_taken[$];
int          shared_beat_frame[$];
int          shared_beat_index[$];
logic [63:0] shared_beat_presented[$];
int unsigned shared_beat_stalls[$];

always @(posedge clk) begin
  if (shared_watch_on && rx_tvalid) begin
    if (!shared_in_frame) begin
      shared_in_frame = 1'b1;
      shared_taken = 1'b0;
      shared_beat_count = 0;
      shared_presented.push_back(cycle);
    end
    if (!shared_beat_open) begin
      shared_beat_open = 1'b1;
      shared_beat_start = cycle;
      shared_beat_low = 0;
    end
    if (!rx_tready) begin
      shared_beat_low++;
    end else begin
      if (!shared_taken) shared_first_taken.push_back(cycle);
      shared_taken = 1'b1;
      shared_beat_frame.push_back(shared_presented.size() - 1);
      shared_beat_index.push_back(shared_beat_count);
      shared_beat_presented.push_back(shared_beat_start);
      shared_beat_stalls.push_back(shared_beat_low);
      shared_beat_count++;
      shared_beat_open = 1'b0;
      if (rx_tlast) begin
        shared_last_taken.push_back(cycle);
        shared_in_frame = 1'b0;
      end
    end
  end
end

// Forget the line frames seen so far
function automatic void shared_clear();
  shared_presented.delete();
  shared_first_taken.delete();
  shared_last_taken.delete();
  shared_beat_frame.delete();
  shared_beat_index.delete();
  shared_beat_presented.delete();
  shared_beat_stalls.delete();
endfunction
