// DMA engine testbench

module tb_crn_dma;
  import crn_pkg::*;

  localparam int RD_JOBS = 600;
  localparam int WR_JOBS = 300;
  localparam int TIMEOUT = 400000;
  localparam int WATCHDOG_CYCLES = 500_000;
  localparam int BURST_BEATS = AXI_BURST_MAX;
  localparam int COPY_FRAMES = 8;

  // Address map of the test
  localparam logic [AXI_ADDR_W-1:0] RD_REGION = 48'h1234_0000_0000;
  localparam logic [AXI_ADDR_W-1:0] WR_REGION = 48'h0800_0010_0000;
  localparam int REGION_BEATS = 1 << 15;
  localparam logic [AXI_ADDR_W-1:0] RD_SLVERR_BASE = RD_REGION + 48'h4_0000;
  localparam logic [AXI_ADDR_W-1:0] RD_DECERR_BASE = RD_REGION + 48'h5_0000;
  localparam logic [AXI_ADDR_W-1:0] WR_SLVERR_BASE = WR_REGION + 48'h4_0000;
  localparam logic [AXI_ADDR_W-1:0] WR_DECERR_BASE = WR_REGION + 48'h5_0000;
  localparam logic [AXI_ADDR_W-1:0] ERR_SIZE = 48'h100;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = ~clk;

  // End the run when a client waits forever, for example on a request never taken
  int watchdog_cycle = 0;

  always @(posedge clk) begin
    watchdog_cycle <= watchdog_cycle + 1;
    if (watchdog_cycle == WATCHDOG_CYCLES) begin
      $display("FAIL tb_crn_dma: cycle watchdog after %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end
  end

  // Assert reset before the first edge so that flops start in reset
  initial #0.5 rst_n = 1'b0;

  // Client side
  logic         [RD_CLIENTS-1:0]                 cl_dma_rd_req_valid;
  logic         [RD_CLIENTS-1:0]                 dma_cl_rd_req_ready;
  dma_req_t                                      cl_dma_rd_req       [RD_CLIENTS];
  logic         [RD_CLIENTS-1:0]                 dma_cl_rd_valid;
  logic         [RD_CLIENTS-1:0]                 cl_dma_rd_ready;
  dma_rd_data_t                                  dma_cl_rd_data      [RD_CLIENTS];
  logic         [WR_CLIENTS-1:0]                 cl_dma_wr_req_valid;
  logic         [WR_CLIENTS-1:0]                 dma_cl_wr_req_ready;
  dma_req_t                                      cl_dma_wr_req       [WR_CLIENTS];
  logic         [WR_CLIENTS-1:0]                 cl_dma_wr_valid;
  logic         [WR_CLIENTS-1:0]                 dma_cl_wr_ready;
  logic         [WR_CLIENTS-1:0][AXI_DATA_W-1:0] cl_dma_wr_data;
  logic         [WR_CLIENTS-1:0]                 dma_cl_wr_rsp_valid;
  logic         [WR_CLIENTS-1:0]                 dma_cl_wr_rsp_error;
  logic         [WR_CLIENTS-1:0]                 dma_cl_wr_rsp_ecc;
  logic                                          rd_log_valid;
  fault_event_t                                  rd_log_event;
  logic                                          wr_log_valid;
  fault_event_t                                  wr_log_event;
  logic         [           2:0]                 rd_log_lost;
  logic                                          wr_log_lost;

  // AXI4
  logic         [  AXI_ID_W-1:0]                 axi_arid;
  logic         [AXI_ADDR_W-1:0]                 axi_araddr;
  logic         [ AXI_LEN_W-1:0]                 axi_arlen;
  logic         [           2:0]                 axi_arsize;
  logic         [           1:0]                 axi_arburst;
  logic         [           3:0]                 axi_arcache;
  logic         [           2:0]                 axi_arprot;
  logic                                          axi_arvalid;
  logic                                          axi_arready;
  logic         [  AXI_ID_W-1:0]                 axi_rid;
  logic         [AXI_DATA_W-1:0]                 axi_rdata;
  logic         [           1:0]                 axi_rresp;
  logic                                          axi_rlast;
  logic                                          axi_rvalid;
  logic                                          axi_rready;
  logic         [  AXI_ID_W-1:0]                 axi_awid;
  logic         [AXI_ADDR_W-1:0]                 axi_awaddr;
  logic         [ AXI_LEN_W-1:0]                 axi_awlen;
  logic         [           2:0]                 axi_awsize;
  logic         [           1:0]                 axi_awburst;
  logic         [           3:0]                 axi_awcache;
  logic         [           2:0]                 axi_awprot;
  logic                                          axi_awvalid;
  logic                                          axi_awready;
  logic         [AXI_DATA_W-1:0]                 axi_wdata;
  logic         [AXI_STRB_W-1:0]                 axi_wstrb;
  logic                                          axi_wlast;
  logic                                          axi_wvalid;
  logic                                          axi_wready;
  logic         [  AXI_ID_W-1:0]                 axi_bid;
  logic         [           1:0]                 axi_bresp;
  logic                                          axi_bvalid;
  logic                                          axi_bready;

  crn_dma_rd u_rd (
      .clk                (clk),
      .rst_n              (rst_n),
      .cl_dma_rd_req_valid(cl_dma_rd_req_valid),
      .dma_cl_rd_req_ready(dma_cl_rd_req_ready),
      .cl_dma_rd_req      (cl_dma_rd_req),
      .dma_cl_rd_valid    (dma_cl_rd_valid),
      .cl_dma_rd_ready    (cl_dma_rd_ready),
      .dma_cl_rd_data     (dma_cl_rd_data),
      .axi_arid           (axi_arid),
      .axi_araddr         (axi_araddr),
      .axi_arlen          (axi_arlen),
      .axi_arsize         (axi_arsize),
      .axi_arburst        (axi_arburst),
      .axi_arcache        (axi_arcache),
      .axi_arprot         (axi_arprot),
      .axi_arvalid        (axi_arvalid),
      .axi_arready        (axi_arready),
      .axi_rid            (axi_rid),
      .axi_rdata          (axi_rdata),
      .axi_rresp          (axi_rresp),
      .axi_rlast          (axi_rlast),
      .axi_rvalid         (axi_rvalid),
      .axi_rready         (axi_rready),
      .dma_log_valid      (rd_log_valid),
      .dma_log_event      (rd_log_event),
      .log_dma_ready      (1'b1),
      .dma_log_lost       (rd_log_lost)
  );

  crn_dma_wr u_wr (
      .clk                (clk),
      .rst_n              (rst_n),
      .cl_dma_wr_req_valid(cl_dma_wr_req_valid),
      .dma_cl_wr_req_ready(dma_cl_wr_req_ready),
      .cl_dma_wr_req      (cl_dma_wr_req),
      .cl_dma_wr_valid    (cl_dma_wr_valid),
      .dma_cl_wr_ready    (dma_cl_wr_ready),
      .cl_dma_wr_data     (cl_dma_wr_data),
      .dma_cl_wr_rsp_valid(dma_cl_wr_rsp_valid),
      .dma_cl_wr_rsp_error(dma_cl_wr_rsp_error),
      .dma_cl_wr_rsp_ecc  (dma_cl_wr_rsp_ecc),
      .axi_awid           (axi_awid),
      .axi_awaddr         (axi_awaddr),
      .axi_awlen          (axi_awlen),
      .axi_awsize         (axi_awsize),
      .axi_awburst        (axi_awburst),
      .axi_awcache        (axi_awcache),
      .axi_awprot         (axi_awprot),
      .axi_awvalid        (axi_awvalid),
      .axi_awready        (axi_awready),
      .axi_wdata          (axi_wdata),
      .axi_wstrb          (axi_wstrb),
      .axi_wlast          (axi_wlast),
      .axi_wvalid         (axi_wvalid),
      .axi_wready         (axi_wready),
      .axi_bid            (axi_bid),
      .axi_bresp          (axi_bresp),
      .axi_bvalid         (axi_bvalid),
      .axi_bready         (axi_bready),
      .dma_log_valid      (wr_log_valid),
      .dma_log_event      (wr_log_event),
      .log_dma_ready      (1'b1),
      .dma_log_lost       (wr_log_lost)
  );

  crn_axi_mem_model u_mem (
      .clk        (clk),
      .rst_n      (rst_n),
      .axi_arid   (axi_arid),
      .axi_araddr (axi_araddr),
      .axi_arlen  (axi_arlen),
      .axi_arsize (axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arcache(axi_arcache),
      .axi_arprot (axi_arprot),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_rid    (axi_rid),
      .axi_rdata  (axi_rdata),
      .axi_rresp  (axi_rresp),
      .axi_rlast  (axi_rlast),
      .axi_rvalid (axi_rvalid),
      .axi_rready (axi_rready),
      .axi_awid   (axi_awid),
      .axi_awaddr (axi_awaddr),
      .axi_awlen  (axi_awlen),
      .axi_awsize (axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awcache(axi_awcache),
      .axi_awprot (axi_awprot),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata  (axi_wdata),
      .axi_wstrb  (axi_wstrb),
      .axi_wlast  (axi_wlast),
      .axi_wvalid (axi_wvalid),
      .axi_wready (axi_wready),
      .axi_bid    (axi_bid),
      .axi_bresp  (axi_bresp),
      .axi_bvalid (axi_bvalid),
      .axi_bready (axi_bready)
  );


  // Scoreboard state
  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    logic                  last;
    logic                  error;
    logic                  ecc;
  } rd_expect_t;

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int                    beats;
    logic                  error;
    logic                  ecc;
  } wr_expect_t;

  rd_expect_t rd_expect[RD_CLIENTS][$];
  wr_expect_t wr_expect[WR_CLIENTS][$];
  logic [AXI_DATA_W-1:0] wr_data_queue[WR_CLIENTS][$];
  logic [AXI_DATA_W-1:0] written[logic [AXI_ADDR_W-1:0]];

  int rd_beats_checked = 0;
  int rd_data_errors = 0;
  int rd_error_beats = 0;
  int rd_error_mismatch = 0;
  int rd_requests_done[RD_CLIENTS];
  int wr_requests_done = 0;
  int wr_error_responses = 0;
  int wr_rsp_mismatch = 0;
  int wr_data_errors = 0;
  int reset_errors = 0;
  int rd_jobs_per_client = RD_JOBS / RD_CLIENTS;
  int wr_jobs_per_client = WR_JOBS / WR_CLIENTS;
  bit traffic_on = 0;
  bit hold_client0 = 0;
  int log_corrected = 0;
  int log_uncorr = 0;
  int log_other = 0;
  int wr_log_corrected = 0;
  int wr_log_uncorr = 0;
  int wr_log_other = 0;
  int log_lost = 0;
  int wr_requests_posted = WR_JOBS;
  int wr_ecc_responses = 0;
  int wr_ecc_mismatch = 0;
  int passed = 0;
  int failed = 0;

  // Read client modes: 0 random ready, 1 always ready, 2 the line model below
  int ready_mode[RD_CLIENTS] = '{default: 0};
  int beats_taken[RD_CLIENTS] = '{default: 0};

  // Cycle count and bursts in flight of each ARID, from AR handshake to last R beat
  longint cyc = 0;
  int id_in_flight[RD_CLIENTS] = '{default: 0};
  int others_max = 0;
  int total_max = 0;
  int frame_max = 0;
  int frame_over_cap = 0;
  int frame_ar_beside_copy = 0;
  int frame_ar_in_split = 0;
  int other_ar_in_split = 0;
  bit split_watch = 0;
  longint copy_ar_cycles[$];
  longint copy_ar_open[$];
  int copy_latency_worst = 0;
  longint copy_first_ar = -1;
  longint copy_first_r = -1;
  bit copy_in_burst = 0;

  always @(posedge clk) cyc <= cyc + 1;

  // Watch the AXI read channel at the falling edge, where a handshake of the
  // next rising edge is known
  always @(negedge clk) begin
    if (rst_n && traffic_on) begin
      int others;
      if (axi_arvalid && axi_arready && int'(axi_arid) < RD_CLIENTS) begin
        if (int'(axi_arid) == int'(RD_FRAME)) begin
          // A frame burst beside first-copy bursts in flight finds no other frame burst
          if (id_in_flight[RD_ARQ] > 0) begin
            frame_ar_beside_copy++;
            if (id_in_flight[RD_FRAME] >= 1) frame_over_cap++;
          end
          if (split_watch) frame_ar_in_split++;
        end
        if (split_watch && (int'(axi_arid) == int'(RD_DESC) || int'(axi_arid) == int'(RD_PAYLOAD)))
          other_ar_in_split++;
        if (int'(axi_arid) == int'(RD_ARQ)) begin
          copy_ar_cycles.push_back(cyc);
          copy_ar_open.push_back(cyc);
          if (copy_first_ar < 0) copy_first_ar = cyc;
        end
        id_in_flight[axi_arid]++;
      end
      if (axi_rvalid && axi_rready && int'(axi_rid) < RD_CLIENTS) begin
        if (int'(axi_rid) == int'(RD_ARQ)) begin
          if (copy_first_ar >= 0 && copy_first_r < 0) copy_first_r = cyc;
          // The first beat of each burst closes its latency
          if (!copy_in_burst && copy_ar_open.size() > 0) begin
            longint opened;
            opened = copy_ar_open.pop_front();
            if (int'(cyc - opened) > copy_latency_worst) copy_latency_worst = int'(cyc - opened);
          end
          copy_in_burst = !axi_rlast;
        end
        if (axi_rlast) id_in_flight[axi_rid]--;
      end
      others = 0;
      foreach (id_in_flight[c]) if (c != int'(RD_ARQ)) others += id_in_flight[c];
      if (others > others_max) others_max = others;
      if (others + id_in_flight[RD_ARQ] > total_max) total_max = others + id_in_flight[RD_ARQ];
      if (id_in_flight[RD_FRAME] > frame_max) frame_max = id_in_flight[RD_FRAME];
    end
  end

  // Line model of the combiner: a combined frame takes two first-copy beats a
  // column and a column every four cycles from its request on. The frame may
  // stall for the first copy's first latency L plus 16 cycles and until its
  // first beat is taken, and any later stall is counted as late.
  bit line_on = 0;
  int line_cols = 0;
  int line_col = 0;
  int line_half = 0;
  longint line_req = 0;
  longint line_next = 0;
  longint line_col_start = 0;
  longint line_first_taken = -1;
  int line_late = 0;
  int line_early = 0;

  function automatic logic line_want();
    return line_on && cyc >= line_next;
  endfunction

  function automatic longint line_allowed();
    longint allowed;
    if (line_first_taken < 0 || copy_first_r < 0) return -1;
    allowed = line_req + (copy_first_r - copy_first_ar) + 16;
    if (allowed < line_first_taken) allowed = line_first_taken;
    return allowed;
  endfunction

  function automatic void line_step(input logic valid);
    longint allowed;
    if (!line_want()) return;
    if (valid) begin
      if (line_first_taken < 0) line_first_taken = cyc;
      if (line_half == 0) line_col_start = cyc;
      line_half++;
      if (line_half == 2) begin
        line_half = 0;
        line_col++;
        line_next = line_col_start + 4;
        if (line_col == line_cols) line_on = 0;
      end
    end else begin
      allowed = line_allowed();
      if (allowed >= 0 && cyc > allowed) line_late++;
      else line_early++;
    end
  endfunction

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

  // Check returned beats in order per client
  always @(negedge clk) begin
    if (rst_n && traffic_on) begin
      for (int c = 0; c < RD_CLIENTS; c++) begin
        case (ready_mode[c])
          1: cl_dma_rd_ready[c] = 1'b1;
          2: begin
            cl_dma_rd_ready[c] = line_want();
            line_step(dma_cl_rd_valid[c]);
          end
          default: cl_dma_rd_ready[c] = !(hold_client0 && c == 0) && $urandom_range(4) != 0;
        endcase
        if (dma_cl_rd_valid[c] && cl_dma_rd_ready[c]) begin
          beats_taken[c]++;
          if (rd_expect[c].size() == 0) begin
            $display("ERROR client %0d got a beat nobody asked for", c);
            rd_data_errors++;
          end else begin
            rd_expect_t entry;
            entry = rd_expect[c].pop_front();
            rd_beats_checked++;
            if (dma_cl_rd_data[c].error) rd_error_beats++;
            if (dma_cl_rd_data[c].error !== entry.error || dma_cl_rd_data[c].ecc !== entry.ecc)
            begin
              if (rd_error_mismatch < 5)
                $display(
                    "ERROR client %0d addr %h error %0d ecc %0d expected %0d and %0d",
                    c,
                    entry.addr,
                    dma_cl_rd_data[c].error,
                    dma_cl_rd_data[c].ecc,
                    entry.error,
                    entry.ecc
                );
              rd_error_mismatch++;
            end
            if (dma_cl_rd_data[c].last !== entry.last ||
                (!entry.error && dma_cl_rd_data[c].data !== u_mem.read_word(
                    entry.addr
                ))) begin
              if (rd_data_errors < 5)
                $display(
                    "ERROR client %0d addr %h data %h expected %h, last %0d expected %0d",
                    c,
                    entry.addr,
                    dma_cl_rd_data[c].data[31:0],
                    u_mem.read_word(
                        entry.addr
                    ) & 32'hffffffff,
                    dma_cl_rd_data[c].last,
                    entry.last
                );
              rd_data_errors++;
            end
            if (entry.last) rd_requests_done[c]++;
          end
        end
      end
    end
  end

  // Check write responses and the memory image behind them
  always @(negedge clk) begin
    if (rst_n && traffic_on) begin
      for (int c = 0; c < WR_CLIENTS; c++) begin
        if (dma_cl_wr_rsp_valid[c]) begin
          if (wr_expect[c].size() == 0) begin
            $display("ERROR write client %0d got a response nobody asked for", c);
            wr_rsp_mismatch++;
          end else begin
            wr_expect_t entry;
            entry = wr_expect[c].pop_front();
            wr_requests_done++;
            if (dma_cl_wr_rsp_error[c]) wr_error_responses++;
            if (dma_cl_wr_rsp_error[c] !== entry.error) begin
              $display("ERROR write client %0d addr %h error %0d expected %0d", c, entry.addr,
                       dma_cl_wr_rsp_error[c], entry.error);
              wr_rsp_mismatch++;
            end
            if (dma_cl_wr_rsp_ecc[c]) wr_ecc_responses++;
            if (dma_cl_wr_rsp_ecc[c] !== entry.ecc) begin
              $display("ERROR write client %0d addr %h ECC flag %0d expected %0d", c, entry.addr,
                       dma_cl_wr_rsp_ecc[c], entry.ecc);
              wr_ecc_mismatch++;
            end
            if (!entry.error && !entry.ecc) begin
              for (int k = 0; k < entry.beats; k++) begin
                logic [AXI_ADDR_W-1:0] addr;
                addr = entry.addr + AXI_ADDR_W'(k * BEAT_BYTES);
                if (!u_mem.mem.exists(
                        addr
                    ) || !written.exists(
                        addr
                    ) || u_mem.mem[addr] !== written[addr]) begin
                  if (wr_data_errors < 5)
                    $display("ERROR write client %0d addr %h not in memory as written", c, addr);
                  wr_data_errors++;
                end
              end
            end
          end
        end
      end
    end
  end

  // Count return buffer ECC events, one per cycle because the log is always ready.
  // Both engines log their own buffers as the DMA engine (MEM_DMA), so an event
  // with any other source counts as other.
  always @(negedge clk) begin
    if (rst_n && rd_log_valid) begin
      if (rd_log_event.kind == FK_RAM_CORRECTED && rd_log_event.source == MEM_DMA) log_corrected++;
      else if (rd_log_event.kind == FK_RAM_UNCORR && rd_log_event.source == MEM_DMA) log_uncorr++;
      else log_other++;
    end
    if (rst_n && wr_log_valid) begin
      if (wr_log_event.kind == FK_RAM_CORRECTED && wr_log_event.source == MEM_DMA)
        wr_log_corrected++;
      else if (wr_log_event.kind == FK_RAM_UNCORR && wr_log_event.source == MEM_DMA)
        wr_log_uncorr++;
      else wr_log_other++;
    end
    if (rst_n && (rd_log_lost != '0 || wr_log_lost)) log_lost++;
  end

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

  // Nothing moves while reset is asserted
  always @(negedge clk) begin
    if (!rst_n) begin
      if (axi_arvalid || axi_awvalid || axi_wvalid || axi_rready || axi_bready ||
          dma_cl_rd_req_ready != '0 || dma_cl_wr_req_ready != '0 || dma_cl_wr_ready != '0 ||
          dma_cl_rd_valid != '0 || dma_cl_wr_rsp_valid != '0) begin
        if (reset_errors < 5) $display("ERROR a valid or ready is high in reset");
        reset_errors++;
      end
    end
  end

  // Phases picked with +phases=DIGITS, every phase by default
  string phases = "234567";

  function automatic bit run_phase(input int phase);
    for (int i = 0; i < phases.len(); i++) if (phases[i] == 8'("0" + phase)) return 1'b1;
    return 1'b0;
  endfunction

  task automatic report(input string name, input bit ok, input string detail);
    if (ok) begin
      passed++;
      $display("PASS %s: %s", name, detail);
    end else begin
      failed++;
      $display("FAIL %s: %s", name, detail);
    end
  endtask

  initial begin
    int cycles;
    int rd_total;
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    else void'($urandom(32'hd3a0_0001));
    if ($value$plusargs("phases=%s", phases)) $display("Running phases %s only", phases);
    cl_dma_rd_req_valid = '0;
    cl_dma_wr_req_valid = '0;
    cl_dma_wr_valid = '0;
    cl_dma_rd_ready = '0;
    for (int c = 0; c < RD_CLIENTS; c++) begin
      cl_dma_rd_req[c] = '0;
      rd_requests_done[c] = 0;
    end
    for (int c = 0; c < WR_CLIENTS; c++) begin
      cl_dma_wr_req[c]  = '0;
      cl_dma_wr_data[c] = '0;
    end

    // Hold reset with clients asking
    $display("Phase 1: reset with requests pending");
    repeat (2) @(negedge clk);
    cl_dma_rd_req_valid = '1;
    cl_dma_wr_req_valid = '1;
    cl_dma_wr_valid = '1;
    cl_dma_rd_ready = '1;
    repeat (8) @(negedge clk);
    cl_dma_rd_req_valid = '0;
    cl_dma_wr_req_valid = '0;
    cl_dma_wr_valid = '0;
    u_mem.slverr_base = RD_SLVERR_BASE;
    u_mem.slverr_limit = RD_SLVERR_BASE + ERR_SIZE;
    u_mem.decerr_base = RD_DECERR_BASE;
    u_mem.decerr_limit = RD_DECERR_BASE + ERR_SIZE;
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    traffic_on = 1;

    // Reads from every client at once, with long latency so that many are in flight
    if (run_phase(2)) begin
      $display("Phase 2: %0d read requests over %0d clients", RD_JOBS, RD_CLIENTS);
      u_mem.latency_max = 200;
      fork
        read_client(0);
        read_client(1);
        read_client(2);
        read_client(3);
      join
      cycles   = 0;
      rd_total = 0;
      while (cycles < TIMEOUT) begin
        rd_total = 0;
        for (int c = 0; c < RD_CLIENTS; c++) rd_total += rd_requests_done[c];
        if (rd_total == RD_JOBS) break;
        @(negedge clk);
        cycles++;
        if (cycles % 20000 == 0)
          $display("  waiting for reads, %0d of %0d done", rd_total, RD_JOBS);
      end
      $display(
          "  %0d read beats checked, %0d with error, max %0d read bursts in flight, %0d interleaved",
          rd_beats_checked, rd_error_beats, u_mem.reads_in_flight_max, u_mem.interleaved_returns);
    end

    // Writes from both clients, error ranges moved to the write region
    if (run_phase(3)) begin
      $display("Phase 3: %0d write requests over %0d clients", WR_JOBS, WR_CLIENTS);
      u_mem.slverr_base  = WR_SLVERR_BASE;
      u_mem.slverr_limit = WR_SLVERR_BASE + ERR_SIZE;
      u_mem.decerr_base  = WR_DECERR_BASE;
      u_mem.decerr_limit = WR_DECERR_BASE + ERR_SIZE;
      u_mem.latency_max  = 120;
      fork
        write_client(0);
        write_client(1);
      join
      cycles = 0;
      while (wr_requests_done < WR_JOBS && cycles < TIMEOUT) begin
        @(negedge clk);
        cycles++;
      end
      $display("  %0d write requests answered, %0d with error, max %0d write bursts in flight",
               wr_requests_done, wr_error_responses, u_mem.writes_in_flight_max);
    end
    repeat (50) @(negedge clk);

    // Single and double flips in a return buffer held by a stalled client
    if (run_phase(4)) begin
      int base;
      int done_before;
      logic [AXI_ADDR_W-1:0] addr;
      logic [AXI_ADDR_W-1:0] slverr_base;
      logic [AXI_ADDR_W-1:0] slverr_limit;
      $display("Phase 4: return buffer flips");
      u_mem.latency_max = 20;
      hold_client0 = 1;
      base = int'(u_rd.g_client[0].buf_wr_ptr);
      done_before = rd_requests_done[0];
      addr = RD_REGION + 48'h2_0000;
      for (int k = 0; k < BURST_BEATS; k++) begin
        rd_expect_t entry;
        entry.addr  = addr + AXI_ADDR_W'(k * BEAT_BYTES);
        entry.last  = k == BURST_BEATS - 1;
        entry.error = k == 9;
        entry.ecc   = k == 9;
        rd_expect[0].push_back(entry);
      end
      cl_dma_rd_req_valid[0] = 1'b1;
      cl_dma_rd_req[0].addr  = addr;
      cl_dma_rd_req[0].beats = BEATS_W'(BURST_BEATS);
      while (!dma_cl_rd_req_ready[0]) @(negedge clk);
      @(negedge clk);
      cl_dma_rd_req_valid[0] = 1'b0;
      repeat (100) @(negedge clk);
      flip_buffer_bit(0, (base + 8) % 64, 3);
      flip_buffer_bit(0, (base + 9) % 64, 70);
      flip_buffer_bit(0, (base + 9) % 64, 66);
      hold_client0 = 0;
      cycles = 0;
      while (rd_requests_done[0] == done_before && cycles < 1000) begin
        @(negedge clk);
        cycles++;
      end
      repeat (10) @(negedge clk);
      report("buffer_ecc",
             rd_requests_done[0] == done_before + 1 && rd_error_mismatch == 0 &&
             rd_data_errors == 0 && log_corrected == 1 && log_uncorr == 1 && log_other == 0,
             $sformatf(
             "%0d corrected and %0d uncorrectable events logged, %0d other",
             log_corrected,
             log_uncorr,
             log_other
             ));

      // A double flip in a burst that also got SLVERR is a bus error, not a RAM error
      slverr_base = u_mem.slverr_base;
      slverr_limit = u_mem.slverr_limit;
      u_mem.slverr_base = RD_SLVERR_BASE;
      u_mem.slverr_limit = RD_SLVERR_BASE + ERR_SIZE;
      hold_client0 = 1;
      base = int'(u_rd.g_client[0].buf_wr_ptr);
      done_before = rd_requests_done[0];
      for (int k = 0; k < 8; k++) begin
        rd_expect_t entry;
        entry.addr  = RD_SLVERR_BASE + AXI_ADDR_W'(k * BEAT_BYTES);
        entry.last  = k == 7;
        entry.error = 1'b1;
        entry.ecc   = 1'b0;
        rd_expect[0].push_back(entry);
      end
      cl_dma_rd_req_valid[0] = 1'b1;
      cl_dma_rd_req[0].addr  = RD_SLVERR_BASE;
      cl_dma_rd_req[0].beats = BEATS_W'(8);
      while (!dma_cl_rd_req_ready[0]) @(negedge clk);
      @(negedge clk);
      cl_dma_rd_req_valid[0] = 1'b0;
      repeat (100) @(negedge clk);
      flip_buffer_bit(0, (base + 3) % 64, 130);
      flip_buffer_bit(0, (base + 3) % 64, 140);
      hold_client0 = 0;
      cycles = 0;
      while (rd_requests_done[0] == done_before && cycles < 1000) begin
        @(negedge clk);
        cycles++;
      end
      repeat (10) @(negedge clk);
      u_mem.slverr_base = slverr_base;
      u_mem.slverr_limit = slverr_limit;
      report("buffer_ecc_bus_error",
             rd_requests_done[0] == done_before + 1 && rd_error_mismatch == 0 &&
             rd_data_errors == 0 && log_uncorr == 2 && log_other == 0,
             $sformatf("%0d uncorrectable events logged, %0d other", log_uncorr, log_other));
    end

    // Single and double flips in write staging while a burst waits for its last beats
    if (run_phase(5)) begin
      int base_single;
      int base_double;
      int done_before;
      logic [AXI_ADDR_W-1:0] addr_single;
      logic [AXI_ADDR_W-1:0] addr_double;
      logic [AXI_ADDR_W-1:0] addr_clean;
      $display("Phase 5: write staging flips");
      u_mem.latency_max = 20;
      done_before = wr_requests_done;
      wr_requests_posted += 3;
      addr_single = WR_REGION + 48'h6_0000;
      addr_double = WR_REGION + 48'h6_1000;
      addr_clean  = WR_REGION + 48'h6_2000;

      // Client 1 stages six of eight beats for each flipped request, client 0 writes alongside
      stage_write(1, addr_single, 8, 6, 1'b0, base_single);
      repeat (20) @(negedge clk);
      flip_stage_bit(1, (base_single + 2) % 64, 3);
      fork
        send_beats(1, addr_single, 6, 8);
        begin
          int unused_base;
          stage_write(0, addr_clean, 8, 8, 1'b0, unused_base);
        end
      join
      stage_write(1, addr_double, 8, 6, 1'b1, base_double);
      repeat (20) @(negedge clk);
      flip_stage_bit(1, (base_double + 4) % 64, 75);
      flip_stage_bit(1, (base_double + 4) % 64, 80);
      send_beats(1, addr_double, 6, 8);
      cycles = 0;
      while (wr_requests_done < done_before + 3 && cycles < 2000) begin
        @(negedge clk);
        cycles++;
      end
      repeat (10) @(negedge clk);
      report("stage_ecc",
             wr_requests_done == done_before + 3 && wr_rsp_mismatch == 0 &&
             wr_ecc_mismatch == 0 && wr_data_errors == 0 && wr_ecc_responses == 1 &&
             wr_log_corrected == 1 && wr_log_uncorr == 1 && wr_log_other == 0 && log_lost == 0,
             $sformatf(
             "%0d corrected and %0d uncorrectable events logged, %0d other, %0d ECC responses",
             wr_log_corrected,
             wr_log_uncorr,
             wr_log_other,
             wr_ecc_responses
             ));
    end

    // First-copy bursts go first and find their read slots kept for them.
    // Round 0 at a short latency and with short reads, where the other
    // clients keep having a burst ready beside the first copy's; round 1 at
    // L = 200, where they hold every slot they may take when the first copy
    // comes.
    if (run_phase(6)) begin
      bit ok;
      longint req_cycle[2];
      int first_ar[2];
      int last_ar[2];
      int widest_gap[2];
      int ar_count[2];
      int frame_between[2];
      int others_between[2];
      int round_others_max[2];
      int round_total_max[2];
      $display("Phase 6: first-copy priority and reserved read slots");
      u_mem.ready_percent = 100;
      u_mem.valid_percent = 100;
      u_mem.whole_bursts = 1'b1;
      foreach (ready_mode[c]) ready_mode[c] = 1;
      for (int round = 0; round < 2; round++) begin
        u_mem.latency_min = round == 0 ? 20 : 200;
        u_mem.latency_max = u_mem.latency_min;
        others_max = 0;
        total_max = 0;
        frame_ar_in_split = 0;
        other_ar_in_split = 0;
        copy_ar_cycles.delete();
        stream_stop = 0;
        fork
          stream_reads(int'(RD_DESC), RD_REGION + 48'h6_0000, 1, 0);
          stream_reads(int'(RD_FRAME), RD_REGION + 48'h8_0000, round == 0 ? 1 : 128, 0);
          stream_reads(int'(RD_PAYLOAD), RD_REGION + 48'hA_0000, round == 0 ? 1 : 4, 0);
          begin
            repeat (150) @(negedge clk);
            post_read(int'(RD_ARQ), RD_REGION + 48'hC_0000, 256);
            req_cycle[round] = cyc;
            @(negedge clk);
            split_watch = 1'b1;
            cycles = 0;
            while (copy_ar_cycles.size() < 16 && cycles < 400) begin
              @(negedge clk);
              cycles++;
            end
            split_watch = 1'b0;
            stream_stop = 1'b1;
          end
        join
        drain_reads(20000, ok);
        ar_count[round] = copy_ar_cycles.size();
        first_ar[round] = ar_count[round] > 0 ? int'(copy_ar_cycles[0] - req_cycle[round]) : -1;
        last_ar[round] = ar_count[round] > 0 ? int'(copy_ar_cycles[$] - req_cycle[round]) : -1;
        widest_gap[round] = 0;
        for (int k = 1; k < ar_count[round]; k++)
          if (int'(copy_ar_cycles[k] - copy_ar_cycles[k-1]) > widest_gap[round])
            widest_gap[round] = int'(copy_ar_cycles[k] - copy_ar_cycles[k-1]);
        frame_between[round] = frame_ar_in_split;
        others_between[round] = other_ar_in_split;
        round_others_max[round] = others_max;
        round_total_max[round] = total_max;
        if (!ok) $display("ERROR round %0d of phase 6 did not drain", round);
        rd_data_errors += ok ? 0 : 1;
      end
      report("copy_priority",
             ar_count[0] == 16 && first_ar[0] <= 4 && widest_gap[0] == 2 &&
             frame_between[0] == 0 && others_between[0] >= 8,
             $sformatf(
             "%0d first-copy bursts issued %0d to %0d cycles after the request, at most %0d cycles apart, with %0d descriptor and payload bursts and %0d frame bursts between them",
             ar_count[0],
             first_ar[0],
             last_ar[0],
             widest_gap[0],
             others_between[0],
             frame_between[0]
             ));
      report("read_reserve",
             round_others_max[1] == AXI_RD_OUTSTANDING / 2 &&
             round_total_max[1] == AXI_RD_OUTSTANDING && ar_count[1] == 16 && last_ar[1] <= 40 &&
             frame_between[1] == 0,
             $sformatf(
             "at most %0d bursts of the other clients in flight (%0d slots kept for first copies), %0d in all; a first copy beside them issued its %0d bursts %0d to %0d cycles after its request",
             round_others_max[1],
             AXI_RD_OUTSTANDING - round_others_max[1],
             round_total_max[1],
             ar_count[1],
             first_ar[1],
             last_ar[1]
             ));
    end

    // Combined frames at line rate while frame reads stream beside them
    if (run_phase(7)) begin
      bit ok;
      longint start_cycle;
      int frame_beats_before;
      int frame_ar_before;
      real frame_rate;
      $display("Phase 7: first copies at line rate beside frame reads");
      u_mem.latency_min = 200;
      u_mem.latency_max = 200;
      u_mem.ready_percent = 100;
      u_mem.valid_percent = 100;
      u_mem.whole_bursts = 1'b1;
      foreach (ready_mode[c]) ready_mode[c] = 1;
      ready_mode[RD_ARQ] = 2;
      line_late = 0;
      line_early = 0;
      copy_latency_worst = 0;
      frame_max = 0;
      stream_stop = 0;
      fork
        stream_reads(int'(RD_FRAME), RD_REGION + 48'h8_0000, 256, 0);
        stream_reads(int'(RD_DESC), RD_REGION + 48'h6_0000, 2, 150);
        begin
          repeat (400) @(negedge clk);
          start_cycle = cyc;
          frame_beats_before = beats_taken[RD_FRAME];
          frame_ar_before = frame_ar_beside_copy;
          for (int f = 0; f < COPY_FRAMES; f++) begin
            // Back to back: the next frame starts when the line has taken the last column
            while (line_on) @(negedge clk);
            copy_first_ar = -1;
            copy_first_r = -1;
            line_first_taken = -1;
            line_req = cyc;
            line_next = cyc;
            line_cols = 128;
            line_col = 0;
            line_half = 0;
            line_on = 1'b1;
            // Every other first copy starts inside a page, so that it splits into 17 bursts
            post_read(int'(RD_ARQ), RD_REGION + 48'hC_0000 + AXI_ADDR_W'(f * 48'h4000) +
                      AXI_ADDR_W'((f % 2) * 48'h100), 256);
          end
          while (line_on) @(negedge clk);
          stream_stop = 1'b1;
        end
      join
      frame_rate = real'(beats_taken[RD_FRAME] - frame_beats_before) / real'(cyc - start_cycle);
      drain_reads(20000, ok);
      report("copy_line_rate", ok && line_late == 0, $sformatf(
             "%0d combined frames, %0d stall cycles after the first L + 16 (target none), %0d before, worst first-copy burst latency %0d cycles, frame reads %0.2f beats a cycle beside them",
             COPY_FRAMES,
             line_late,
             line_early,
             copy_latency_worst,
             frame_rate
             ));
      report("frame_cap",
             frame_over_cap == 0 && frame_ar_beside_copy > frame_ar_before && frame_max == 8,
             $sformatf(
             "%0d frame bursts issued beside first copies in flight, %0d of them beside another frame burst, at most %0d frame bursts in flight",
             frame_ar_beside_copy,
             frame_over_cap,
             frame_max
             ));
    end

    report("reset_quiet", reset_errors == 0, $sformatf(
           "%0d valid or ready seen in reset", reset_errors));
    if (run_phase(2)) begin
      report("read_data", rd_total == RD_JOBS && rd_data_errors == 0, $sformatf(
             "%0d of %0d requests, %0d beats, %0d data errors",
             rd_total,
             RD_JOBS,
             rd_beats_checked,
             rd_data_errors
             ));
      report("read_errors", rd_error_mismatch == 0 && rd_error_beats > 0, $sformatf(
             "%0d error beats, %0d mismatches", rd_error_beats, rd_error_mismatch));
      report(
          "read_in_flight", u_mem.reads_in_flight_max == AXI_RD_OUTSTANDING, $sformatf(
          "max %0d read bursts in flight, limit %0d", u_mem.reads_in_flight_max, AXI_RD_OUTSTANDING
          ));
      report("read_out_of_order", u_mem.interleaved_returns > 0, $sformatf(
             "%0d returns switched ID inside a burst", u_mem.interleaved_returns));
    end
    if (run_phase(3)) begin
      report("write_data", wr_requests_done == wr_requests_posted && wr_data_errors == 0, $sformatf(
             "%0d of %0d requests, %0d data errors",
             wr_requests_done,
             wr_requests_posted,
             wr_data_errors
             ));
      report("write_errors", wr_rsp_mismatch == 0 && wr_error_responses > 0, $sformatf(
             "%0d error responses, %0d mismatches", wr_error_responses, wr_rsp_mismatch));
      report("write_in_flight",
             u_mem.writes_in_flight_max <= AXI_WR_OUTSTANDING &&
           u_mem.writes_in_flight_max >= AXI_WR_OUTSTANDING / 2,
             $sformatf(
             "max %0d write bursts in flight, limit %0d",
             u_mem.writes_in_flight_max,
             AXI_WR_OUTSTANDING
             ));
    end
    report("axi_rules", u_mem.protocol_errors == 0, $sformatf(
           "%0d protocol errors seen by the memory", u_mem.protocol_errors));

    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) $display("PASS tb_crn_dma");
    else $display("FAIL tb_crn_dma");
    $finish;
  end

endmodule

bind crn_dma_rd crn_dma_rd_chk #(
    .CLIENTS(CLIENTS),
    .OUTSTANDING(OUTSTANDING),
    .CREDIT_W(CREDIT_W)
) u_chk (.*);

bind crn_dma_wr crn_dma_wr_chk #(
    .CLIENTS(CLIENTS),
    .OUTSTANDING(OUTSTANDING)
) u_chk (.*);
