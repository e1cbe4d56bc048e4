// Subsystem gate-level memory, AXI4 subordinate and egress sink

// Memory and AXI4 subordinate
logic [AXI_DATA_W-1:0] mem            [0:MEM_WORDS-1];
logic [AXI_ADDR_W-1:0] read_addr      [0:QUEUE_DEPTH-1];
logic [ AXI_LEN_W-1:0] read_len       [0:QUEUE_DEPTH-1];
logic [  AXI_ID_W-1:0] read_id        [0:QUEUE_DEPTH-1];
logic [AXI_ADDR_W-1:0] write_addr     [0:QUEUE_DEPTH-1];
logic [ AXI_LEN_W-1:0] write_len      [0:QUEUE_DEPTH-1];
logic [  AXI_ID_W-1:0] write_id       [0:QUEUE_DEPTH-1];
logic [  AXI_ID_W-1:0] response_id    [0:QUEUE_DEPTH-1];
logic [   QUEUE_W-1:0] read_head;
logic [   QUEUE_W-1:0] read_tail;
int                    read_count;
logic [ AXI_LEN_W-1:0] read_beat;
logic [   QUEUE_W-1:0] write_head;
logic [   QUEUE_W-1:0] write_tail;
int                    write_count;
logic [ AXI_LEN_W-1:0] write_beat;
logic [   QUEUE_W-1:0] response_head;
logic [   QUEUE_W-1:0] response_tail;
int                    response_count;
bit                    ar_fire;
bit                    r_fire;
bit                    aw_fire;
bit                    w_fire;
bit                    b_fire;
logic [AXI_ADDR_W-1:0] sampled_araddr;
logic [ AXI_LEN_W-1:0] sampled_arlen;
logic [  AXI_ID_W-1:0] sampled_arid;
logic [AXI_ADDR_W-1:0] sampled_awaddr;
logic [ AXI_LEN_W-1:0] sampled_awlen;
logic [  AXI_ID_W-1:0] sampled_awid;
logic [AXI_DATA_W-1:0] sampled_wdata;
logic                  sampled_wlast;
int                    mem_errors = 0;

function automatic logic [MEM_INDEX_W-1:0] mem_index(input logic [AXI_ADDR_W-1:0] addr);
  return addr[BEAT_BYTES_LOG2+:MEM_INDEX_W];
endfunction

function automatic bit in_window(input logic [AXI_ADDR_W-1:0] addr);
  return addr[AXI_ADDR_W-1:BEAT_BYTES_LOG2+MEM_INDEX_W] ==
      WINDOW[AXI_ADDR_W-1:BEAT_BYTES_LOG2+MEM_INDEX_W];
endfunction

task automatic mem_error(input string what);
  mem_errors++;
  $display("  memory error at cycle %0d: %s", cycle, what);
endtask

// Drive the subordinate outputs from the queue heads
task automatic drive_axi();
  logic [AXI_ADDR_W-1:0] addr;
  axi_arready = read_count < QUEUE_DEPTH;
  axi_awready = write_count < QUEUE_DEPTH;
  axi_rvalid = read_count > 0;
  axi_rid = read_id[read_head];
  axi_rresp = 2'b00;
  axi_rlast = read_count > 0 && read_beat == read_len[read_head];
  addr = read_addr[read_head] + (AXI_ADDR_W'(read_beat) << BEAT_BYTES_LOG2);
  axi_rdata = read_count > 0 ? mem[mem_index(addr)] : '0;
  axi_wready = write_count > 0;
  axi_bvalid = response_count > 0;
  axi_bid = response_id[response_head];
  axi_bresp = 2'b00;
endtask

task automatic reset_axi();
  read_head = '0;
  read_tail = '0;
  read_count = 0;
  read_beat = '0;
  write_head = '0;
  write_tail = '0;
  write_count = 0;
  write_beat = '0;
  response_head = '0;
  response_tail = '0;
  response_count = 0;
  ar_fire = 1'b0;
  r_fire = 1'b0;
  aw_fire = 1'b0;
  w_fire = 1'b0;
  b_fire = 1'b0;
  for (int index = 0; index < QUEUE_DEPTH; index++) begin
    read_addr[index] = '0;
    read_len[index] = '0;
    read_id[index] = '0;
    write_addr[index] = '0;
    write_len[index] = '0;
    write_id[index] = '0;
    response_id[index] = '0;
  end
endtask

// Apply the handshakes sampled in the last low phase, then drive anew
always @(negedge clk) begin
  logic [AXI_ADDR_W-1:0] addr;
  if (rst_n !== 1'b1) begin
    reset_axi();
  end else begin
    if (r_fire) begin
      if (read_beat == read_len[read_head]) begin
        read_head = read_head + 1'b1;
        read_count = read_count - 1;
        read_beat = '0;
      end else begin
        read_beat = read_beat + 1'b1;
      end
    end
    if (w_fire) begin
      addr = write_addr[write_head] + (AXI_ADDR_W'(write_beat) << BEAT_BYTES_LOG2);
      mem[mem_index(addr)] = sampled_wdata;
      if (sampled_wlast !== (write_beat == write_len[write_head]))
        mem_error($sformatf("WLAST %b on beat %0d of %0d", sampled_wlast, write_beat,
                            write_len[write_head] + 1));
      if (sampled_wlast === 1'b1) begin
        response_id[response_tail] = write_id[write_head];
        response_tail = response_tail + 1'b1;
        response_count = response_count + 1;
        write_head = write_head + 1'b1;
        write_count = write_count - 1;
        write_beat = '0;
      end else begin
        write_beat = write_beat + 1'b1;
      end
    end
    if (b_fire) begin
      response_head = response_head + 1'b1;
      response_count = response_count - 1;
    end
    if (ar_fire) begin
      read_addr[read_tail] = sampled_araddr;
      read_len[read_tail] = sampled_arlen;
      read_id[read_tail] = sampled_arid;
      read_tail = read_tail + 1'b1;
      read_count = read_count + 1;
    end
    if (aw_fire) begin
      write_addr[write_tail] = sampled_awaddr;
      write_len[write_tail] = sampled_awlen;
      write_id[write_tail] = sampled_awid;
      write_tail = write_tail + 1'b1;
      write_count = write_count + 1;
    end
  end
  drive_axi();

  // Sample the handshakes of the coming rising edge
  #0.5;
  ar_fire = rst_n === 1'b1 && axi_arvalid === 1'b1 && axi_arready;
  r_fire = rst_n === 1'b1 && axi_rvalid && axi_rready === 1'b1;
  aw_fire = rst_n === 1'b1 && axi_awvalid === 1'b1 && axi_awready;
  w_fire = rst_n === 1'b1 && axi_wvalid === 1'b1 && axi_wready;
  b_fire = rst_n === 1'b1 && axi_bvalid && axi_bready === 1'b1;
  sampled_araddr = axi_araddr;
  sampled_arlen = axi_arlen;
  sampled_arid = axi_arid;
  sampled_awaddr = axi_awaddr;
  sampled_awlen = axi_awlen;
  sampled_awid = axi_awid;
  sampled_wdata = axi_wdata;
  sampled_wlast = axi_wlast;
  if (ar_fire) begin
    if (!in_window(axi_araddr) || axi_arsize !== 3'd5 || axi_arburst !== 2'b01)
      mem_error($sformatf("read of %h, size %0d, burst %0d", axi_araddr, axi_arsize,
                          axi_arburst));
  end
  if (aw_fire) begin
    if (!in_window(axi_awaddr) || axi_awsize !== 3'd5 || axi_awburst !== 2'b01)
      mem_error($sformatf("write of %h, size %0d, burst %0d", axi_awaddr, axi_awsize,
                          axi_awburst));
  end
  if (w_fire && axi_wstrb !== '1) mem_error($sformatf("write strobes %h", axi_wstrb));
end

// Egress sink, always ready once out of reset
logic [STREAM_W-1:0] tx_seen_data[0:BEATS_MAX-1];
logic                tx_seen_last[0:BEATS_MAX-1];
logic                tx_seen_user[0:BEATS_MAX-1];
logic [  RING_W-1:0] tx_seen_dest[0:BEATS_MAX-1];
int                  tx_seen = 0;
int                  tx_frames = 0;

always @(negedge clk) begin
  tx_tready = rst_n === 1'b1;
  #0.5;
  if (rst_n === 1'b1 && tx_tvalid === 1'b1 && tx_seen < BEATS_MAX) begin
    tx_seen_data[tx_seen] = tx_tdata;
    tx_seen_last[tx_seen] = tx_tlast;
    tx_seen_user[tx_seen] = tx_tuser;
    tx_seen_dest[tx_seen] = tx_tdest;
    tx_seen = tx_seen + 1;
    if (tx_tlast === 1'b1) tx_frames = tx_frames + 1;
  end
end
