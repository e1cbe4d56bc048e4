// Write burst monitor and write channel holds of the output queue tests

// Lint sees partly read register words as unused
/* verilator lint_off UNUSEDSIGNAL */

localparam int QUEUE_LINE_RING = 0;
localparam int QUEUE_MEM_RING = 1;
localparam string QUEUE_RAM_PATH = "u_unload.u_out_ram";
localparam int QUEUE_DEPTH = 16;
localparam int QUEUE_WIDTH = 288;
localparam int QUEUE_SLICES = 4;
localparam int QUEUE_SLICE_BITS = 72;
localparam int QUEUE_DATA_BITS = 64;
localparam int QUEUE_SOURCE = 6;
localparam int QUEUE_FLIP_TRIES = 40;
localparam int QUEUE_FATE_WAIT = 200;
localparam int QUEUE_LOG_WAIT = 200;
localparam int QUEUE_LOW_MIN = 100;
localparam int QUEUE_LOW_MAX = 600;
localparam int QUEUE_HIGH_MIN = 20;
localparam int QUEUE_HIGH_MAX = 150;
localparam int QUEUE_B_LATENCY_MIN = 80;
localparam int QUEUE_B_LATENCY_MAX = 400;
localparam int QUEUE_B_GAP_PCT = 50;
localparam int QUEUE_STALL_CYCLES = 24;
localparam int QUEUE_PULSE_CYCLES = 8;
localparam int QUEUE_PHASE_WAIT = 100000;
localparam logic [63:0] QUEUE_NO_RESPONSE = '1;

// Write bursts seen on the bus, each with its address and B response cycles
logic [47:0] queue_burst_addr[$];
int          queue_burst_beats[$];
logic [63:0] queue_burst_aw[$];
logic [63:0] queue_burst_b[$];
int          queue_open[1 << AXI_ID_W][$];
bit          queue_watching = 1'b0;

// Write channel stretches and unload counts
bit          queue_stalling = 1'b0;
bit          queue_hold = 1'b0;
int unsigned queue_low_stretches = 0;
int unsigned queue_low_total = 0;
int unsigned queue_most_waiting = 0;
int unsigned queue_openings = 0;
logic [63:0] queue_decode_ends[$];

// Note every write burst and its B response
task automatic queue_watch_writes();
  queue_watching = 1'b1;
  while (queue_watching) begin
    @(posedge clk);
    if (axi_bvalid && axi_bready) begin
      int id = int'(axi_bid);
      if (queue_open[id].size() == 0) begin
        fail($sformatf("B response on ID %0d with no write burst open", id));
      end else begin
        queue_burst_b[queue_open[id].pop_front()] = cycle;
      end
    end
    if (axi_awvalid && axi_awready) begin
      queue_burst_addr.push_back(axi_awaddr);
      queue_burst_beats.push_back(int'(axi_awlen) + 1);
      queue_burst_aw.push_back(cycle);
      queue_burst_b.push_back(QUEUE_NO_RESPONSE);
      queue_open[int'(axi_awid)].push_back(queue_burst_addr.size() - 1);
    end
  end
endtask

// Hold AWREADY and WREADY low for long random stretches. While a test holds
// the channel itself, the stretches leave it alone.
task automatic queue_stall_writes();
  queue_stalling = 1'b1;
  while (queue_stalling) begin
    int low = $urandom_range(QUEUE_LOW_MAX, QUEUE_LOW_MIN);
    int high = $urandom_range(QUEUE_HIGH_MAX, QUEUE_HIGH_MIN);
    if (queue_hold) begin
      wait_cycles(1);
      continue;
    end
    u_mem.aw_ready_pct = 0;
    u_mem.w_ready_pct = 0;
    queue_low_stretches++;
    for (int k = 0; k < low && !queue_hold && queue_stalling; k++) begin
      wait_cycles(1);
      queue_low_total++;
    end
    if (queue_hold) continue;
    u_mem.aw_ready_pct = 100;
    u_mem.w_ready_pct = 100;
    for (int k = 0; k < high && !queue_hold && queue_stalling; k++) wait_cycles(1);
  end
  u_mem.aw_ready_pct = 100;
  u_mem.w_ready_pct = 100;
endtask

// Hold WREADY low with AWREADY high, so that the write engine takes the
// bursts of several jobs and their beats back up into the unload
function automatic void queue_hold_data();
  queue_hold = 1'b1;
  u_mem.aw_ready_pct = 100;
  u_mem.w_ready_pct = 0;
endfunction

// Count the cycles in which all cores but one at most wait for or run their
// unload, and note each decode end
task automatic queue_watch_cores();
  int ends[4] = '{0, 0, 0, 0};
  while (queue_stalling) begin
    int pending = 0;
    @(posedge clk);
    for (int c = 0; c < NUM_CORES && c < crn_tb_probe_pkg::PROBE_CORES; c++) begin
      if (crn_tb_probe_pkg::done_count[c] > crn_tb_probe_pkg::unload_done_count[c]) pending++;
      if (crn_tb_probe_pkg::done_count[c] != ends[c]) begin
        ends[c] = crn_tb_probe_pkg::done_count[c];
        queue_decode_ends.push_back(cycle);
      end
    end
    if (pending >= NUM_CORES - 1) queue_most_waiting++;
  end
endtask

// Bytes of a job's output area and saved copy area
function automatic int queue_output_span(input tb_job job);
  return int'(job.expect_entry[223:192]);
endfunction

function automatic int queue_save_span(input tb_job job);
  return job.save_addr != 0 && codes.exists(job.code_id) ? codes[job.code_id].nb * 64 : 0;
endfunction

// Job whose output or saved copy area holds an address, null for none
function automatic tb_job queue_area_owner(input logic [47:0] addr, output bit saved);
  saved = 1'b0;
  foreach (jobs[i]) begin
    logic [47:0] output_span = 48'(queue_output_span(jobs[i]));
    logic [47:0] save_span = 48'(queue_save_span(jobs[i]));
    if (addr >= jobs[i].out_addr && addr < jobs[i].out_addr + output_span) return jobs[i];
    if (addr >= jobs[i].save_addr && addr < jobs[i].save_addr + save_span) begin
      saved = 1'b1;
      return jobs[i];
    end
  end
  return null;
endfunction

// Every write burst lands in one job's output or saved copy area or in one
// ring's completion queue, and every burst of a job has its B response before
// the job's completion
function automatic void queue_check_bursts(input tb_job checked[$]);
  int output_beats[int];
  int save_beats[int];
  int outside = 0;
  foreach (queue_burst_addr[i]) begin
    logic [47:0] first = queue_burst_addr[i];
    logic [47:0] last = first + 48'(queue_burst_beats[i] * 32 - 1);
    bit saved;
    tb_job owner = queue_area_owner(first, saved);
    bit queue_slot = 1'b0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      logic [47:0] base = ring_cq_base[r];
      if (base != 0 && first >= base && last < base + 48'((1 << cq_log2[r]) * 32))
        queue_slot = 1'b1;
    end
    if (queue_slot) continue;
    if (owner == null) begin
      if (outside < 4) fail($sformatf("write burst at 0x%012h of %0d beats outside every job area and completion queue",
                                      first, queue_burst_beats[i]));
      outside++;
      continue;
    end
    if (saved) begin
      if (last >= owner.save_addr + 48'(queue_save_span(owner))) begin
        fail($sformatf("job %0d: write burst at 0x%012h of %0d beats runs past its saved copy area",
                       owner.id, first, queue_burst_beats[i]));
      end
      if (save_beats.exists(owner.id)) save_beats[owner.id] += queue_burst_beats[i];
      else save_beats[owner.id] = queue_burst_beats[i];
    end else begin
      if (last >= owner.out_addr + 48'(queue_output_span(owner))) begin
        fail($sformatf("job %0d: write burst at 0x%012h of %0d beats runs past its %0d-byte output area",
                       owner.id, first, queue_burst_beats[i], queue_output_span(owner)));
      end
      if (output_beats.exists(owner.id)) output_beats[owner.id] += queue_burst_beats[i];
      else output_beats[owner.id] = queue_burst_beats[i];
    end
    if (owner.done
        && (queue_burst_b[i] == QUEUE_NO_RESPONSE || queue_burst_b[i] >= owner.done_cycle)) begin
      fail($sformatf("job %0d: burst at 0x%012h has no B response before its completion at %0d",
                     owner.id, first, owner.done_cycle));
    end
  end
  if (outside > 0) fail($sformatf("%0d write bursts outside every job area", outside));

  // A job that completes normally writes each beat of its output and saved
  // copy once, and any other job no more than its areas hold
  foreach (checked[i]) begin
    tb_job job = checked[i];
    int output_expected = queue_output_span(job) / 32;
    int save_expected = job.save_data.size();
    int output_seen = output_beats.exists(job.id) ? output_beats[job.id] : 0;
    int save_seen = save_beats.exists(job.id) ? save_beats[job.id] : 0;
    if (!job.done) begin
      if (output_seen + save_seen > 0) begin
        fail($sformatf("job %0d: %0d beats written, but it never completed", job.id,
                       output_seen + save_seen));
      end
      continue;
    end
    if (job.status_seen <= int'(ST_CRC_ERROR)
        && (output_seen != output_expected || save_seen != save_expected)) begin
      fail($sformatf("job %0d: %0d output and %0d saved copy beats written for %s, expected %0d and %0d",
                     job.id, output_seen, save_seen, status_name(8'(job.status_seen)),
                     output_expected, save_expected));
    end else if (output_seen > output_expected || save_seen > queue_save_span(job) / 32) begin
      fail($sformatf("job %0d: %0d output and %0d saved copy beats written for %s, more than its areas hold",
                     job.id, output_seen, save_seen, status_name(8'(job.status_seen))));
    end
  end
  $display("[%0d] %s: %0d write bursts checked against %0d jobs", cycle, test_name,
           queue_burst_addr.size(), checked.size());
endfunction

// Write bursts of a ring's job areas still waiting for their B response
function automatic int queue_open_writes(input int ring);
  int count = 0;
  foreach (queue_burst_addr[i]) begin
    bit saved;
    tb_job owner = queue_area_owner(queue_burst_addr[i], saved);
    if (owner != null && owner.ring == ring && queue_burst_b[i] == QUEUE_NO_RESPONSE) count++;
  end
  return count;
endfunction

// Bytes of an image that are neither the model's nor zero, and the lines written
function automatic int queue_foreign_bytes(input logic [47:0] addr, input logic [255:0] image[$],
                                           input int lines, output int written);
  int bad = 0;
  written = 0;
  for (int i = 0; i < lines; i++) begin
    logic [47:0] line = addr + 48'(i * 32);
    logic [255:0] seen;
    logic [255:0] model = i < image.size() ? image[i] : '0;
    if (!u_mem.written(line)) continue;
    seen = u_mem.peek(line);
    written++;
    for (int b = 0; b < 32; b++) begin
      if (seen[b*8+:8] != 8'h00 && seen[b*8+:8] != model[b*8+:8]) bad++;
    end
  end
  return bad;
endfunction

// Wait with the write data held until an unload of a ring (-1 for any) has
// taken columns and then none for QUEUE_STALL_CYCLES, which means the output
// queue is full. Whenever no unload moves otherwise, the data opens for a few
// cycles to let the held-up one on. Gives -1 when the limit is reached or the
// listed jobs have all completed.
task automatic queue_wait_stall(input int ring, input int limit, input tb_job job_list[$],
                                output int core);
  int taken[4] = '{0, 0, 0, 0};
  int passes[4] = '{0, 0, 0, 0};
  int still[4] = '{0, 0, 0, 0};
  int idle = 0;
  int waited = 0;
  core = -1;
  u_mem.w_ready_pct = 0;
  while (core < 0 && waited < limit && !err_all_done(job_list)) begin
    wait_cycles(1);
    waited++;
    idle++;
    for (int c = 0; c < NUM_CORES && c < crn_tb_probe_pkg::PROBE_CORES; c++) begin
      bit active = crn_tb_probe_pkg::unload_starts[c] > crn_tb_probe_pkg::unload_done_count[c]
          && crn_tb_probe_pkg::columns_taken[c] > 0;
      if (crn_tb_probe_pkg::columns_taken[c] != taken[c]
          || crn_tb_probe_pkg::unload_starts[c] != passes[c]) begin
        still[c] = 0;
        idle = 0;
      end else begin
        still[c]++;
      end
      taken[c] = crn_tb_probe_pkg::columns_taken[c];
      passes[c] = crn_tb_probe_pkg::unload_starts[c];
      if (active && still[c] >= QUEUE_STALL_CYCLES
          && (ring < 0 || crn_tb_probe_pkg::core_ring[c] == ring))
        core = c;
    end

    // Let the held-up unload of another job move on
    if (core < 0 && idle >= QUEUE_STALL_CYCLES) begin
      u_mem.w_ready_pct = 100;
      wait_cycles(QUEUE_PULSE_CYCLES);
      u_mem.w_ready_pct = 0;
      waited += QUEUE_PULSE_CYCLES;
      idle = 0;
      queue_openings++;
    end
  end
endtask
