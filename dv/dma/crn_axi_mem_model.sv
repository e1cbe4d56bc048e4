// AXI4 memory model for the DMA testbench

module crn_axi_mem_model
  import crn_pkg::*;
#(
    parameter int LATENCY_MIN   = 4,
    parameter int LATENCY_MAX   = 120,
    parameter int READY_PERCENT = 70,
    parameter int VALID_PERCENT = 85
) (
    input logic clk,
    input logic rst_n,

    input  logic [  AXI_ID_W-1:0] axi_arid,
    input  logic [AXI_ADDR_W-1:0] axi_araddr,
    input  logic [ AXI_LEN_W-1:0] axi_arlen,
    input  logic [           2:0] axi_arsize,
    input  logic [           1:0] axi_arburst,
    input  logic [           3:0] axi_arcache,
    input  logic [           2:0] axi_arprot,
    input  logic                  axi_arvalid,
    output logic                  axi_arready,
    output logic [  AXI_ID_W-1:0] axi_rid,
    output logic [AXI_DATA_W-1:0] axi_rdata,
    output logic [           1:0] axi_rresp,
    output logic                  axi_rlast,
    output logic                  axi_rvalid,
    input  logic                  axi_rready,

    input  logic [  AXI_ID_W-1:0] axi_awid,
    input  logic [AXI_ADDR_W-1:0] axi_awaddr,
    input  logic [ AXI_LEN_W-1:0] axi_awlen,
    input  logic [           2:0] axi_awsize,
    input  logic [           1:0] axi_awburst,
    input  logic [           3:0] axi_awcache,
    input  logic [           2:0] axi_awprot,
    input  logic                  axi_awvalid,
    output logic                  axi_awready,
    input  logic [AXI_DATA_W-1:0] axi_wdata,
    input  logic [AXI_STRB_W-1:0] axi_wstrb,
    input  logic                  axi_wlast,
    input  logic                  axi_wvalid,
    output logic                  axi_wready,
    output logic [  AXI_ID_W-1:0] axi_bid,
    output logic [           1:0] axi_bresp,
    output logic                  axi_bvalid,
    input  logic                  axi_bready
);

  localparam int IDS = 1 << AXI_ID_W;

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int                    beats;
    int                    sent;
    longint                due;
  } burst_t;

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int                    beats;
  } write_burst_t;

  typedef struct {
    logic [1:0] resp;
    longint     due;
  } bresp_t;

  // Memory contents, by beat address
  logic [AXI_DATA_W-1:0] mem[logic [AXI_ADDR_W-1:0]];

  // Error ranges, beat-aligned, set by the testbench
  logic [AXI_ADDR_W-1:0] slverr_base = '1;
  logic [AXI_ADDR_W-1:0] slverr_limit = '0;
  logic [AXI_ADDR_W-1:0] decerr_base = '1;
  logic [AXI_ADDR_W-1:0] decerr_limit = '0;

  // Throttle knobs the testbench can change
  int ready_percent = READY_PERCENT;
  int valid_percent = VALID_PERCENT;
  int latency_min = LATENCY_MIN;
  int latency_max = LATENCY_MAX;
  // Finish every read burst before the next, as an interconnect that does not
  // interleave; the pick among IDs with a burst due stays random
  bit whole_bursts = 1'b0;

  // Results
  int protocol_errors = 0;
  int reads_in_flight = 0;
  int reads_in_flight_max = 0;
  int writes_in_flight = 0;
  int writes_in_flight_max = 0;
  int read_bursts = 0;
  int write_bursts = 0;
  int interleaved_returns = 0;

  longint now = 0;
  burst_t read_queue[IDS][$];
  write_burst_t aw_queue[$];
  logic [AXI_DATA_W:0] w_queue[$];
  bresp_t b_queue[IDS][$];
  int w_beat = 0;
  int r_current_id = -1;
  int b_current_id = -1;

  // Reference contents of an address never written
  function automatic logic [AXI_DATA_W-1:0] pattern(input logic [AXI_ADDR_W-1:0] addr);
    logic [AXI_DATA_W-1:0] word;
    logic [31:0] seed;
    seed = addr[36:5] ^ 32'h9e37_79b9;
    for (int k = 0; k < AXI_DATA_W / 32; k++) begin
      seed = seed * 32'h0019_660d + 32'h3c6e_f35f;
      word[32*k+:32] = seed ^ {addr[AXI_ADDR_W-1:AXI_ADDR_W-16], 16'(k)};
    end
    return word;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] read_word(input logic [AXI_ADDR_W-1:0] addr);
    logic [AXI_ADDR_W-1:0] beat_addr;
    beat_addr = {addr[AXI_ADDR_W-1:5], 5'b0};
    if (mem.exists(beat_addr)) return mem[beat_addr];
    return pattern(beat_addr);
  endfunction

  function automatic logic [1:0] addr_resp(input logic [AXI_ADDR_W-1:0] addr);
    if (addr >= slverr_base && addr < slverr_limit) return AXI_RESP_SLVERR;
    if (addr >= decerr_base && addr < decerr_limit) return AXI_RESP_DECERR;
    return AXI_RESP_OKAY;
  endfunction

  function automatic int chance(input int percent);
    return int'($urandom_range(99) < percent);
  endfunction

  // Check one address beat against the rules the DMA must follow
  function automatic void check_burst(input string channel, input logic [AXI_ADDR_W-1:0] addr,
                                      input logic [AXI_LEN_W-1:0] len, input logic [2:0] size,
                                      input logic [1:0] burst, input logic [3:0] cache,
                                      input logic [2:0] prot);
    logic [AXI_ADDR_W-1:0] last;
    last = addr + AXI_ADDR_W'((int'(len) + 1) * BEAT_BYTES) - 1'b1;
    if (len > 8'd15 || size != 3'd5 || burst != 2'b01 || cache != 4'b0011 || prot != 3'b000 ||
        addr[4:0] != 5'd0 || last[AXI_ADDR_W-1:12] != addr[AXI_ADDR_W-1:12]) begin
      $display(
          "ERROR %s burst addr %h len %0d size %0d burst %0d cache %h prot %0d breaks the rules",
          channel, addr, len, size, burst, cache, prot);
      protocol_errors++;
    end
  endfunction

  // Address and data handshakes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_arready <= 1'b0;
      axi_awready <= 1'b0;
      axi_wready  <= 1'b0;
      axi_rvalid  <= 1'b0;
      axi_bvalid  <= 1'b0;
      axi_rid     <= '0;
      axi_rdata   <= '0;
      axi_rresp   <= '0;
      axi_rlast   <= 1'b0;
      axi_bid     <= '0;
      axi_bresp   <= '0;
      for (int i = 0; i < IDS; i++) begin
        read_queue[i].delete();
        b_queue[i].delete();
      end
      aw_queue.delete();
      w_queue.delete();
      w_beat = 0;
      r_current_id = -1;
      b_current_id = -1;
      reads_in_flight = 0;
      writes_in_flight = 0;
    end else begin
      now++;

      // Read address
      if (axi_arvalid && axi_arready) begin
        burst_t entry;
        check_burst("read", axi_araddr, axi_arlen, axi_arsize, axi_arburst, axi_arcache,
                    axi_arprot);
        entry.addr  = axi_araddr;
        entry.beats = int'(axi_arlen) + 1;
        entry.sent  = 0;
        entry.due   = now + longint'($urandom_range(latency_max, latency_min));
        read_queue[axi_arid].push_back(entry);
        read_bursts++;
        reads_in_flight++;
        if (reads_in_flight > reads_in_flight_max) reads_in_flight_max = reads_in_flight;
      end
      axi_arready <= chance(ready_percent) != 0;

      // Write address and data
      if (axi_awvalid && axi_awready) begin
        write_burst_t entry;
        check_burst("write", axi_awaddr, axi_awlen, axi_awsize, axi_awburst, axi_awcache,
                    axi_awprot);
        entry.id    = axi_awid;
        entry.addr  = axi_awaddr;
        entry.beats = int'(axi_awlen) + 1;
        aw_queue.push_back(entry);
        write_bursts++;
        writes_in_flight++;
        if (writes_in_flight > writes_in_flight_max) writes_in_flight_max = writes_in_flight;
      end
      axi_awready <= chance(ready_percent) != 0;

      if (axi_wvalid && axi_wready) begin
        if (axi_wstrb != '1) begin
          $display("ERROR write strobes %h are not all ones", axi_wstrb);
          protocol_errors++;
        end
        w_queue.push_back({axi_wlast, axi_wdata});
      end
      axi_wready <= chance(ready_percent) != 0;

      // Match W beats to bursts in AW order
      while (aw_queue.size() > 0 && w_queue.size() > 0) begin
        logic [AXI_DATA_W:0] beat;
        logic [AXI_ADDR_W-1:0] addr;
        logic [1:0] resp;
        bresp_t answer;
        beat = w_queue.pop_front();
        addr = aw_queue[0].addr + AXI_ADDR_W'(w_beat * BEAT_BYTES);
        if (beat[AXI_DATA_W] != (w_beat == aw_queue[0].beats - 1)) begin
          $display("ERROR WLAST %0d on beat %0d of %0d", beat[AXI_DATA_W], w_beat,
                   aw_queue[0].beats);
          protocol_errors++;
        end
        if (addr_resp(addr) == AXI_RESP_OKAY) mem[addr] = beat[AXI_DATA_W-1:0];
        w_beat++;
        if (w_beat == aw_queue[0].beats) begin
          resp = AXI_RESP_OKAY;
          for (int k = 0; k < aw_queue[0].beats; k++) begin
            logic [1:0] beat_resp;
            beat_resp = addr_resp(aw_queue[0].addr + AXI_ADDR_W'(k * BEAT_BYTES));
            if (beat_resp != AXI_RESP_OKAY) resp = beat_resp;
          end
          answer.resp = resp;
          answer.due  = now + longint'($urandom_range(latency_max / 2, 1));
          b_queue[aw_queue[0].id].push_back(answer);
          void'(aw_queue.pop_front());
          w_beat = 0;
        end
      end

      // Read data, any ID with a burst due, beats of different IDs interleaved
      if (!axi_rvalid || axi_rready) begin
        int candidates[$];
        int pick;
        candidates.delete();
        if (axi_rvalid) begin
          read_queue[axi_rid][0].sent++;
          if (read_queue[axi_rid][0].sent == read_queue[axi_rid][0].beats) begin
            void'(read_queue[axi_rid].pop_front());
            reads_in_flight--;
          end
        end
        axi_rvalid <= 1'b0;
        for (int i = 0; i < IDS; i++) begin
          if (read_queue[i].size() > 0 && read_queue[i][0].due <= now) candidates.push_back(i);
        end
        if (candidates.size() > 0 && chance(valid_percent) != 0) begin
          logic [AXI_ADDR_W-1:0] addr;
          pick = candidates[$urandom_range(candidates.size()-1)];
          // Mostly finish the burst in progress, sometimes switch ID mid-burst
          foreach (candidates[k]) begin
            if (candidates[k] == r_current_id &&
                (whole_bursts ? read_queue[r_current_id][0].sent != 0 : $urandom_range(3) != 0))
              pick = r_current_id;
          end
          if (r_current_id >= 0 && pick != r_current_id && read_queue[r_current_id].size() > 0 &&
              read_queue[r_current_id][0].sent != 0)
            interleaved_returns++;
          r_current_id = pick;
          addr = read_queue[pick][0].addr + AXI_ADDR_W'(read_queue[pick][0].sent * BEAT_BYTES);
          axi_rvalid <= 1'b1;
          axi_rid    <= AXI_ID_W'(pick);
          axi_rdata  <= read_word(addr);
          axi_rresp  <= addr_resp(addr);
          axi_rlast  <= read_queue[pick][0].sent == read_queue[pick][0].beats - 1;
        end
      end

      // Write responses, any ID with a response due
      if (!axi_bvalid || axi_bready) begin
        int candidates[$];
        int pick;
        candidates.delete();
        if (axi_bvalid) begin
          void'(b_queue[axi_bid].pop_front());
          writes_in_flight--;
        end
        axi_bvalid <= 1'b0;
        for (int i = 0; i < IDS; i++) begin
          if (b_queue[i].size() > 0 && b_queue[i][0].due <= now) candidates.push_back(i);
        end
        if (candidates.size() > 0 && chance(valid_percent) != 0) begin
          pick = candidates[$urandom_range(candidates.size()-1)];
          axi_bvalid <= 1'b1;
          axi_bid    <= AXI_ID_W'(pick);
          axi_bresp  <= b_queue[pick][0].resp;
        end
      end
    end
  end

endmodule
