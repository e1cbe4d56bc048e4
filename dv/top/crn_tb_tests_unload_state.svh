// Line wait and read burst monitors of the unload tests

// Lint sees partly read register words as unused
/* verilator lint_off UNUSEDSIGNAL */

localparam int DESC_WAIT_STEPS = 3;
localparam int DESC_WAIT_LATENCY[DESC_WAIT_STEPS] = '{20, 100, 200};
localparam int DESC_WAIT_TRIALS = 3;
localparam int DESC_WAIT_MEM_JOBS = 3;
localparam int DESC_WAIT_FRAME_BURSTS = 6;
localparam int DESC_WAIT_COPY_BURSTS = 12;
localparam int PROBE_WAIT_LIMIT = 100000;

// Model counts of a job for each channel store slice of one column that the
// unload finds corrupted ("uslice" records): corrected bits and erasures
int          uslice_column[int];
int unsigned uslice_corrected[int][$];
int unsigned uslice_erased[int][$];

// Line frame waits, from the first beat presented to the first beat taken
bit          line_mid_frame = 1'b0;
bit          line_waiting = 1'b0;
logic [63:0] line_presented = '0;
int unsigned line_waits[$];

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    line_mid_frame = 1'b0;
    line_waiting = 1'b0;
  end else begin
    if (rx_tvalid && !line_mid_frame && !line_waiting) begin
      line_waiting = 1'b1;
      line_presented = cycle;
    end
    if (rx_tvalid && rx_tready) begin
      if (!line_mid_frame) begin
        line_waits.push_back(int'(cycle - line_presented));
        line_waiting = 1'b0;
      end
      line_mid_frame = !rx_tlast;
    end
  end
end

// Read bursts on the bus, each with its handshake and data cycles
typedef struct {
  logic [47:0] addr;
  int          beats;
  logic [63:0] ar_cycle;
  logic [63:0] first_cycle;
  logic [63:0] last_cycle;
  int unsigned ahead;
  bit          started;
  bit          done;
} read_burst_t;

bit          read_log_on = 1'b0;
read_burst_t read_log[$];
int          read_open[16][$];

// Data beats of one ID come back in AR order, so each beat belongs to the
// oldest open burst of its ID
always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    for (int id = 0; id < 16; id++) read_open[id].delete();
  end else if (read_log_on) begin
    if (axi_rvalid && axi_rready && read_open[axi_rid].size() > 0) begin
      automatic int index = read_open[axi_rid][0];
      if (!read_log[index].started) begin
        read_log[index].started = 1'b1;
        read_log[index].first_cycle = cycle;
      end
      if (axi_rlast) begin
        read_log[index].done = 1'b1;
        read_log[index].last_cycle = cycle;
        void'(read_open[axi_rid].pop_front());
      end
    end
    if (axi_arvalid && axi_arready) begin
      automatic read_burst_t burst;
      burst.addr = axi_araddr;
      burst.beats = int'(axi_arlen) + 1;
      burst.ar_cycle = cycle;
      burst.first_cycle = '0;
      burst.last_cycle = '0;
      burst.ahead = u_mem.reads_outstanding();
      burst.started = 1'b0;
      burst.done = 1'b0;
      read_open[axi_arid].push_back(read_log.size());
      read_log.push_back(burst);
    end
  end
end
