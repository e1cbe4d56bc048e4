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

  // Clients and stimulus
  `include "tb_crn_dma_clients.svh"

  // Scoreboard checks
  `include "tb_crn_dma_checks.svh"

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

  // ECC and first-copy phases
  `include "tb_crn_dma_phases.svh"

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
    if (run_phase(4)) phase_buffer_flips();

    // Single and double flips in write staging while a burst waits for its last beats
    if (run_phase(5)) phase_stage_flips();

    // First-copy bursts go first and find their read slots kept for them.
    // Round 0 at a short latency and with short reads, where the other
    // clients keep having a burst ready beside the first copy's; round 1 at
    // L = 200, where they hold every slot they may take when the first copy
    // comes.
    if (run_phase(6)) phase_copy_priority();

    // Combined frames at line rate while frame reads stream beside them
    if (run_phase(7)) phase_copy_line_rate();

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
