// DMA testbench clients and stimulus

// Post one read request and queue its expected beats
task automatic post_read(input int c, input logic [AXI_ADDR_W-1:0] addr, input int beats);
  int bursts[$];
  int beat;
  split_request(addr, beats, bursts);
  beat = 0;
  foreach (bursts[b]) begin
    for (int k = 0; k < bursts[b]; k++) begin
      rd_expect_t entry;
      entry.addr  = addr + AXI_ADDR_W'((beat + k) * BEAT_BYTES);
      entry.last  = (beat + k == beats - 1);
      entry.error = 1'b0;
      entry.ecc   = 1'b0;
      rd_expect[c].push_back(entry);
    end
    beat += bursts[b];
  end
  cl_dma_rd_req_valid[c] = 1'b1;
  cl_dma_rd_req[c].addr  = addr;
  cl_dma_rd_req[c].beats = BEATS_W'(beats);
  while (!dma_cl_rd_req_ready[c]) @(negedge clk);
  @(negedge clk);
  cl_dma_rd_req_valid[c] = 1'b0;
endtask

// Keep a client busy with requests of a given size until stop is set
bit stream_stop = 0;

task automatic stream_reads(input int c, input logic [AXI_ADDR_W-1:0] base, input int beats,
                            input int gap);
  int n = 0;
  while (!stream_stop) begin
    post_read(c, base + AXI_ADDR_W'((n % 64) * beats * BEAT_BYTES), beats);
    n++;
    if (gap > 0) repeat (gap) @(negedge clk);
  end
endtask

// Wait until every read client has had every expected beat
task automatic drain_reads(input int limit, output bit ok);
  int cycles = 0;
  ok = 1'b0;
  while (cycles < limit) begin
    int left = 0;
    foreach (rd_expect[c]) left += rd_expect[c].size();
    if (left == 0 && cl_dma_rd_req_valid == '0) begin
      ok = 1'b1;
      return;
    end
    @(negedge clk);
    cycles++;
  end
endtask

// Error address ranges
function automatic logic [1:0] addr_resp(input logic [AXI_ADDR_W-1:0] addr);
  if (addr >= RD_SLVERR_BASE && addr < RD_SLVERR_BASE + ERR_SIZE) return AXI_RESP_SLVERR;
  if (addr >= RD_DECERR_BASE && addr < RD_DECERR_BASE + ERR_SIZE) return AXI_RESP_DECERR;
  if (addr >= WR_SLVERR_BASE && addr < WR_SLVERR_BASE + ERR_SIZE) return AXI_RESP_SLVERR;
  if (addr >= WR_DECERR_BASE && addr < WR_DECERR_BASE + ERR_SIZE) return AXI_RESP_DECERR;
  return AXI_RESP_OKAY;
endfunction

// Bursts of a request by the rule: at most 16 beats, never across 4 KB
function automatic void split_request(input logic [AXI_ADDR_W-1:0] addr, input int beats,
                                      output int burst_beats[$]);
  int room;
  int take;
  burst_beats.delete();
  while (beats > 0) begin
    room = (4096 - int'(addr[11:0])) / BEAT_BYTES;
    take = (beats < BURST_BEATS) ? beats : BURST_BEATS;
    if (room < take) take = room;
    burst_beats.push_back(take);
    addr = addr + AXI_ADDR_W'(take * BEAT_BYTES);
    beats -= take;
  end
endfunction

// Random request somewhere in a region, sometimes on an error range or a 4 KB edge
function automatic void pick_request(input logic [AXI_ADDR_W-1:0] region,
                                     input logic [AXI_ADDR_W-1:0] slverr,
                                     input logic [AXI_ADDR_W-1:0] decerr, input int max_beats,
                                     output logic [AXI_ADDR_W-1:0] addr, output int beats);
  int kind;
  kind = $urandom_range(19);
  if (kind < 10) beats = $urandom_range(4, 1);
  else if (kind < 17) beats = $urandom_range(40, 1);
  else beats = $urandom_range(max_beats, 1);
  case ($urandom_range(
      9
  ))
    0: addr = slverr + AXI_ADDR_W'(BEAT_BYTES * $urandom_range(12)) - AXI_ADDR_W'(BEAT_BYTES * 4);
    1: addr = decerr + AXI_ADDR_W'(BEAT_BYTES * $urandom_range(12)) - AXI_ADDR_W'(BEAT_BYTES * 4);
    2:
    addr = region + AXI_ADDR_W'(4096 * $urandom_range(60)) -
        AXI_ADDR_W'(BEAT_BYTES * $urandom_range(20, 1));
    default: addr = region + AXI_ADDR_W'(BEAT_BYTES * $urandom_range(REGION_BEATS / 2));
  endcase
endfunction

// Inputs change and outputs are sampled at the falling edge, so a ready seen
// there is the one the next rising edge uses

// Read client: post requests, expected beats go to the scoreboard
task automatic read_client(input int c);
  logic [AXI_ADDR_W-1:0] addr;
  int beats;
  int bursts[$];
  int beat;
  for (int job = 0; job < rd_jobs_per_client; job++) begin
    pick_request(RD_REGION, RD_SLVERR_BASE, RD_DECERR_BASE, 300, addr, beats);
    split_request(addr, beats, bursts);
    beat = 0;
    foreach (bursts[b]) begin
      logic error;
      error = 1'b0;
      for (int k = 0; k < bursts[b]; k++)
      if (addr_resp(addr + AXI_ADDR_W'((beat + k) * BEAT_BYTES)) != AXI_RESP_OKAY) error = 1'b1;
      for (int k = 0; k < bursts[b]; k++) begin
        rd_expect_t entry;
        entry.addr  = addr + AXI_ADDR_W'((beat + k) * BEAT_BYTES);
        entry.last  = (beat + k == beats - 1);
        entry.error = error;
        entry.ecc   = 1'b0;
        rd_expect[c].push_back(entry);
      end
      beat += bursts[b];
    end
    cl_dma_rd_req_valid[c] = 1'b1;
    cl_dma_rd_req[c].addr  = addr;
    cl_dma_rd_req[c].beats = BEATS_W'(beats);
    while (!dma_cl_rd_req_ready[c]) @(negedge clk);
    @(negedge clk);
    cl_dma_rd_req_valid[c] = 1'b0;
    if ($urandom_range(3) == 0) repeat ($urandom_range(20)) @(negedge clk);
  end
endtask

// Write client: request, then its beats, expected response queued
task automatic write_client(input int c);
  logic [AXI_ADDR_W-1:0] addr;
  logic [AXI_ADDR_W-1:0] next_free;
  int beats;
  int bursts[$];
  int beat;
  next_free = WR_REGION + AXI_ADDR_W'(c * REGION_BEATS / 2 * BEAT_BYTES);
  for (int job = 0; job < wr_jobs_per_client; job++) begin
    wr_expect_t entry;
    // Fresh addresses so that no two writes in flight overlap
    beats = $urandom_range(20) == 0 ? $urandom_range(300, 1) : $urandom_range(24, 1);
    addr  = next_free + AXI_ADDR_W'(BEAT_BYTES * $urandom_range(3));
    // Error requests stay inside an error range, so that no two writes overlap
    if ($urandom_range(9) == 0) begin
      beats = $urandom_range(4, 1);
      addr  = (c == 0 ? WR_SLVERR_BASE : WR_DECERR_BASE) + AXI_ADDR_W'(BEAT_BYTES * (job % 4));
    end else begin
      next_free = addr + AXI_ADDR_W'((beats + 1) * BEAT_BYTES);
    end
    split_request(addr, beats, bursts);
    entry.addr  = addr;
    entry.beats = beats;
    entry.error = 1'b0;
    entry.ecc   = 1'b0;
    for (int k = 0; k < beats; k++)
    if (addr_resp(addr + AXI_ADDR_W'(k * BEAT_BYTES)) != AXI_RESP_OKAY) entry.error = 1'b1;
    wr_expect[c].push_back(entry);

    cl_dma_wr_req_valid[c] = 1'b1;
    cl_dma_wr_req[c].addr  = addr;
    cl_dma_wr_req[c].beats = BEATS_W'(beats);
    while (!dma_cl_wr_req_ready[c]) @(negedge clk);
    @(negedge clk);
    cl_dma_wr_req_valid[c] = 1'b0;

    for (int k = 0; k < beats; k++) begin
      logic [AXI_DATA_W-1:0] data;
      for (int w = 0; w < AXI_DATA_W / 32; w++) data[32*w+:32] = $urandom;
      while ($urandom_range(4) == 0) @(negedge clk);
      cl_dma_wr_valid[c] = 1'b1;
      cl_dma_wr_data[c]  = data;
      while (!dma_cl_wr_ready[c]) @(negedge clk);
      @(negedge clk);
      cl_dma_wr_valid[c] = 1'b0;
      if (!entry.error) written[addr+AXI_ADDR_W'(k*BEAT_BYTES)] = data;
    end
  end
endtask

// Invert one bit of a return buffer word through the macro model
task automatic flip_buffer_bit(input int client, input int address, input int bit_index);
  int ids[$];
  string tile;
  tile =
      $sformatf("u_rd.g_client[%0d].u_buf.g_macros.g_row[0].g_col[%0d]", client, bit_index / 64);
  crn_macro_pkg::find_macros(tile, ids);
  if (ids.size() != 1) begin
    $display("ERROR no single macro for %s (%0d found)", tile, ids.size());
    return;
  end
  crn_macro_pkg::flip_id = ids[0];
  crn_macro_pkg::flip_addr = address;
  crn_macro_pkg::flip_bit_index = bit_index % 64;
  @(negedge clk);
  crn_macro_pkg::flip_id = -1;
endtask

// Invert one bit of a write staging word through the macro model
task automatic flip_stage_bit(input int client, input int address, input int bit_index);
  int ids[$];
  string tile;
  tile = $sformatf("u_wr.g_client[%0d].u_stage.g_macros.g_row[0].g_col[%0d]", client,
                   bit_index / 64);
  crn_macro_pkg::find_macros(tile, ids);
  if (ids.size() != 1) begin
    $display("ERROR no single macro for %s (%0d found)", tile, ids.size());
    return;
  end
  crn_macro_pkg::flip_id = ids[0];
  crn_macro_pkg::flip_addr = address;
  crn_macro_pkg::flip_bit_index = bit_index % 64;
  @(negedge clk);
  crn_macro_pkg::flip_id = -1;
endtask

// Post one write request and the first part of its beats, so that the burst waits in staging
task automatic stage_write(input int c, input logic [AXI_ADDR_W-1:0] addr, input int beats,
                           input int send, input logic ecc, output int stage_base);
  wr_expect_t entry;
  entry.addr  = addr;
  entry.beats = beats;
  entry.error = 1'b0;
  entry.ecc   = ecc;
  wr_expect[c].push_back(entry);
  stage_base = int'(c == 0 ? u_wr.g_client[0].stage_wr_ptr : u_wr.g_client[1].stage_wr_ptr);
  cl_dma_wr_req_valid[c] = 1'b1;
  cl_dma_wr_req[c].addr = addr;
  cl_dma_wr_req[c].beats = BEATS_W'(beats);
  while (!dma_cl_wr_req_ready[c]) @(negedge clk);
  @(negedge clk);
  cl_dma_wr_req_valid[c] = 1'b0;
  send_beats(c, addr, 0, send);
endtask

// Send beats first to last of a request, remembering what memory should hold
task automatic send_beats(input int c, input logic [AXI_ADDR_W-1:0] addr, input int first,
                          input int last);
  for (int k = first; k < last; k++) begin
    logic [AXI_DATA_W-1:0] data;
    for (int w = 0; w < AXI_DATA_W / 32; w++) data[32*w+:32] = $urandom;
    cl_dma_wr_valid[c] = 1'b1;
    cl_dma_wr_data[c]  = data;
    while (!dma_cl_wr_ready[c]) @(negedge clk);
    @(negedge clk);
    cl_dma_wr_valid[c] = 1'b0;
    written[addr+AXI_ADDR_W'(k*BEAT_BYTES)] = data;
  end
endtask
