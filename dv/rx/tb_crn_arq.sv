// ARQ combiner testbench

module tb_crn_arq;
  import crn_pkg::*;

  localparam int WATCHDOG_CYCLES = 50_000;
  localparam logic [CORE_W-1:0] TEST_CORE = CORE_W'(2);
  localparam logic [CHAN_SEL_W-1:0] TEST_BUFFER = 2'd1;
  localparam logic [AXI_ADDR_W-1:0] COPY_BASE = 48'h0000_0010_0000;
  localparam logic [AXI_ADDR_W-1:0] COPY_STRIDE = 48'h0000_0001_0000;
  localparam int RATE_LATENCIES[3] = '{20, 100, 200};
  localparam int START_SLACK = 16;
  localparam int ABORT_ROUNDS = 16;
  localparam int HOLD_CYCLES = 300;
  localparam int ARQ_CLIENT = int'(RD_ARQ);
  localparam int COPY_BUF_BEATS = 256;
  localparam int MACRO_DEPTH = 128;
  localparam int MACRO_WIDTH = 64;
  localparam int BEAT_STEP = 32;
  localparam int PAGE_BYTES = 4096;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Give reset a falling edge so that the asynchronous reset takes effect
  initial begin
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
  end

  // Frame control, as the ingress drives it
  logic                           tb_start;
  logic                           tb_combine;
  logic         [ AXI_ADDR_W-1:0] tb_addr;
  code_params_t                   tb_code;
  logic                           tb_flush;
  logic                           derate_tb_setup_done;
  logic         [    BEATS_W-1:0] derate_tb_beats;
  logic                           derate_tb_idle;
  logic                           arq_tb_idle;
  logic                           arq_tb_error;
  logic                           arq_tb_ecc;

  // Line beats into the gearbox
  logic                           tb_line_valid;
  logic                           derate_tb_ready;
  logic         [   STREAM_W-1:0] tb_line_hard;
  logic         [   STREAM_W-1:0] tb_line_erase;

  // Gearbox to combiner, combiner to load bus
  logic                           derate_arq_valid;
  logic                           arq_derate_ready;
  load_beat_t                     derate_arq_beat;
  logic                           arq_tb_valid;
  logic                           tb_arq_ready;
  load_beat_t                     arq_tb_beat;

  // DMA read clients
  logic         [ RD_CLIENTS-1:0] cl_dma_rd_req_valid;
  logic         [ RD_CLIENTS-1:0] dma_cl_rd_req_ready;
  dma_req_t                       cl_dma_rd_req        [RD_CLIENTS];
  logic         [ RD_CLIENTS-1:0] dma_cl_rd_valid;
  logic         [ RD_CLIENTS-1:0] cl_dma_rd_ready;
  dma_rd_data_t                   dma_cl_rd_data       [RD_CLIENTS];
  logic                           dma_log_valid;
  fault_event_t                   dma_log_event;
  logic         [            2:0] dma_log_lost;

  // AXI4 read and idle write channels
  logic         [   AXI_ID_W-1:0] axi_arid;
  logic         [ AXI_ADDR_W-1:0] axi_araddr;
  logic         [  AXI_LEN_W-1:0] axi_arlen;
  logic         [            2:0] axi_arsize;
  logic         [            1:0] axi_arburst;
  logic         [            3:0] axi_arcache;
  logic         [            2:0] axi_arprot;
  logic                           axi_arvalid;
  logic                           axi_arready;
  logic         [   AXI_ID_W-1:0] axi_rid;
  logic         [ AXI_DATA_W-1:0] axi_rdata;
  logic         [            1:0] axi_rresp;
  logic                           axi_rlast;
  logic                           axi_rvalid;
  logic                           axi_rready;
  logic                           axi_awready;
  logic                           axi_wready;
  logic         [   AXI_ID_W-1:0] axi_bid;
  logic         [            1:0] axi_bresp;
  logic                           axi_bvalid;

  crn_derate u_derate (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ingr_derate_start     (tb_start),
      .ingr_derate_flush     (tb_flush),
      .ingr_derate_code      (tb_code),
      .ingr_derate_core      (TEST_CORE),
      .ingr_derate_buffer    (TEST_BUFFER),
      .derate_ingr_setup_done(derate_tb_setup_done),
      .derate_ingr_beats     (derate_tb_beats),
      .derate_ingr_idle      (derate_tb_idle),
      .ingr_derate_valid     (tb_line_valid),
      .derate_ingr_ready     (derate_tb_ready),
      .ingr_derate_hard      (tb_line_hard),
      .ingr_derate_erase     (tb_line_erase),
      .derate_load_valid     (derate_arq_valid),
      .load_derate_ready     (arq_derate_ready),
      .derate_load_beat      (derate_arq_beat)
  );

  crn_arq_combine u_arq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ingr_arq_start      (tb_start),
      .ingr_arq_combine    (tb_combine),
      .ingr_arq_addr       (tb_addr),
      .ingr_arq_code       (tb_code),
      .ingr_arq_flush      (tb_flush),
      .arq_ingr_idle       (arq_tb_idle),
      .arq_ingr_error      (arq_tb_error),
      .arq_ingr_ecc        (arq_tb_ecc),
      .derate_arq_valid    (derate_arq_valid),
      .arq_derate_ready    (arq_derate_ready),
      .derate_arq_beat     (derate_arq_beat),
      .arq_load_valid      (arq_tb_valid),
      .load_arq_ready      (tb_arq_ready),
      .arq_load_beat       (arq_tb_beat),
      .arq_dma_rd_req_valid(cl_dma_rd_req_valid[RD_ARQ]),
      .dma_arq_rd_req_ready(dma_cl_rd_req_ready[RD_ARQ]),
      .arq_dma_rd_req      (cl_dma_rd_req[RD_ARQ]),
      .dma_arq_rd_valid    (dma_cl_rd_valid[RD_ARQ]),
      .arq_dma_rd_ready    (cl_dma_rd_ready[RD_ARQ]),
      .dma_arq_rd_data     (dma_cl_rd_data[RD_ARQ])
  );

  // Other read clients stay idle
  for (genvar c = 0; c < RD_CLIENTS; c++) begin : g_idle_client
    if (c != int'(RD_ARQ)) begin : g_tie
      assign cl_dma_rd_req_valid[c] = 1'b0;
      assign cl_dma_rd_req[c]       = '0;
      assign cl_dma_rd_ready[c]     = 1'b1;
    end
  end

  crn_dma_rd u_dma_rd (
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
      .dma_log_valid      (dma_log_valid),
      .dma_log_event      (dma_log_event),
      .dma_log_lost       (dma_log_lost),
      .log_dma_ready      (1'b1)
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
      .axi_awid   ('0),
      .axi_awaddr ('0),
      .axi_awlen  ('0),
      .axi_awsize ('0),
      .axi_awburst('0),
      .axi_awcache('0),
      .axi_awprot ('0),
      .axi_awvalid(1'b0),
      .axi_awready(axi_awready),
      .axi_wdata  ('0),
      .axi_wstrb  ('0),
      .axi_wlast  (1'b0),
      .axi_wvalid (1'b0),
      .axi_wready (axi_wready),
      .axi_bid    (axi_bid),
      .axi_bresp  (axi_bresp),
      .axi_bvalid (axi_bvalid),
      .axi_bready (1'b1)
  );

  // Case from the vector file
  typedef struct {
    int z;
    int n_b;
    int m_b;
    int shorten;
    int puncture;
    int beats;
    bit combine;
    logic [STREAM_W-1:0] line_hard[$];
    logic [STREAM_W-1:0] line_erase[$];
    logic [LANES_MAX-1:0] first_hard[$];
    logic [LANES_MAX-1:0] first_erase[$];
    logic [LANES_MAX-1:0] want_hard[$];
    logic [LANES_MAX-1:0] want_erase[$];
  } arq_case_t;

  arq_case_t cases[$];
  string test_name;
  int errors;
  int checks;
  longint cycle;

  // Line source and load sink knobs
  int line_gap_percent;
  int load_stall_percent;

  // Start-of-frame measurement
  longint first_ar_cycle;
  longint first_r_cycle;
  longint first_merge_cycle;
  int stall_before;
  int stall_after;
  bit measuring;
  int rate_latencies[$];
  int queued_cycles;

  // Return buffer events of the read engine, and the counts already checked
  int log_corrected;
  int log_uncorr;
  int log_other;
  int seen_corrected;
  int seen_uncorr;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG_CYCLES)) begin
      $display("FAIL %s: cycle watchdog after %0d cycles", test_name, cycle);
      $finish;
    end
  end

  // Watch the read channel and the gearbox ready while a frame is measured
  always @(posedge clk) begin
    if (u_arq.queued_q.valid) queued_cycles <= queued_cycles + 1;
    if (measuring) begin
      if (axi_arvalid && axi_arready && axi_arid == AXI_ID_W'(RD_ARQ) && first_ar_cycle < 0)
        first_ar_cycle <= cycle;
      if (axi_rvalid && axi_rready && axi_rid == AXI_ID_W'(RD_ARQ) && first_r_cycle < 0)
        first_r_cycle <= cycle;
      if (derate_arq_valid && arq_derate_ready && first_merge_cycle < 0)
        first_merge_cycle <= cycle;
      if (tb_line_valid && !derate_tb_ready && derate_tb_setup_done) begin
        if (first_merge_cycle < 0) stall_before <= stall_before + 1;
        else stall_after <= stall_after + 1;
      end
    end
  end

  // Count the read engine's buffer events, one a cycle because the log is always ready
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_corrected <= 0;
      log_uncorr    <= 0;
      log_other     <= 0;
    end else if (dma_log_valid) begin
      if (dma_log_event.kind == FK_RAM_CORRECTED && dma_log_event.source == MEM_DMA)
        log_corrected <= log_corrected + 1;
      else if (dma_log_event.kind == FK_RAM_UNCORR && dma_log_event.source == MEM_DMA)
        log_uncorr <= log_uncorr + 1;
      else log_other <= log_other + 1;
    end
  end

  function automatic void error(input string text);
    errors++;
    $display("ERROR %s: %s", test_name, text);
  endfunction

  // Read every case, stop on a malformed line
  function automatic void read_cases(input string path);
    int fd;
    string tag;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL %s: cannot open %s", test_name, path);
      $finish;
    end
    forever begin
      arq_case_t c;
      int column;
      logic [STREAM_W-1:0] hard64;
      logic [STREAM_W-1:0] erase64;
      logic [LANES_MAX-1:0] hard;
      logic [LANES_MAX-1:0] erase;
      int combine;
      if ($fscanf(fd, "%s", tag) != 1) begin
        $display("FAIL %s: vector file ends without its end marker", test_name);
        $finish;
      end
      if (tag == "E") break;
      if (tag != "C" || $fscanf(
              fd, "%d %d %d %d %d %d %d", c.z, c.n_b, c.m_b, c.shorten, c.puncture, c.beats, combine
          ) != 7) begin
        $display("FAIL %s: unparsed case header after case %0d", test_name, cases.size());
        $finish;
      end
      c.combine = combine != 0;
      for (int i = 0; i < c.beats; i++) begin
        if ($fscanf(fd, "%s %h %h", tag, hard64, erase64) != 3 || tag != "B") begin
          $display("FAIL %s: unparsed beat line in case %0d", test_name, cases.size());
          $finish;
        end
        c.line_hard.push_back(hard64);
        c.line_erase.push_back(erase64);
      end
      if (c.combine) begin
        for (int col = 0; col < c.n_b; col++) begin
          if ($fscanf(fd, "%s %d %h %h", tag, column, hard, erase) != 4 || tag != "F" ||
              column != col) begin
            $display("FAIL %s: unparsed first-copy line in case %0d", test_name, cases.size());
            $finish;
          end
          c.first_hard.push_back(hard);
          c.first_erase.push_back(erase);
        end
      end
      for (int col = 0; col < c.n_b; col++) begin
        if ($fscanf(fd, "%s %d %h %h", tag, column, hard, erase) != 4 || tag != "W" ||
            column != col) begin
          $display("FAIL %s: unparsed column line in case %0d", test_name, cases.size());
          $finish;
        end
        c.want_hard.push_back(hard);
        c.want_erase.push_back(erase);
      end
      cases.push_back(c);
    end
    $fclose(fd);
    $display("%s: read %0d cases from %s", test_name, cases.size(), path);
  endfunction

  // Inputs change just after the rising edge and are sampled at the falling edge
  task automatic drive_edge();
    @(posedge clk);
    #0.1;
  endtask

  // Place a first copy in memory in column-word format
  function automatic void place_copy(input arq_case_t c, input logic [AXI_ADDR_W-1:0] addr);
    for (int col = 0; col < c.n_b; col++) begin
      u_mem.mem[addr+AXI_ADDR_W'(64*col)]      = c.first_hard[col];
      u_mem.mem[addr+AXI_ADDR_W'(64*col+32)] = c.first_erase[col];
    end
  endfunction

  // Start a frame the way the ingress does
  task automatic start_frame(input arq_case_t c, input bit combine,
                             input logic [AXI_ADDR_W-1:0] addr);
    tb_code          = '0;
    tb_code.z        = Z_W'(c.z);
    tb_code.n_b      = NB_W'(c.n_b);
    tb_code.m_b      = MB_W'(c.m_b);
    tb_code.shorten  = POS_W'(c.shorten);
    tb_code.puncture = POS_W'(c.puncture);
    tb_combine       = combine;
    tb_addr          = addr;
    tb_start         = 1'b1;
    drive_edge();
    tb_start   = 1'b0;
    tb_combine = 1'b0;
    @(negedge clk);
    while (!derate_tb_setup_done) @(negedge clk);
    drive_edge();
  endtask

  // Send line beats, stopping after beat count beats
  task automatic send_beats(input arq_case_t c, input int count);
    for (int i = 0; i < count; i++) begin
      tb_line_valid = 1'b0;
      while ($urandom_range(99) < line_gap_percent) drive_edge();
      tb_line_valid = 1'b1;
      tb_line_hard  = c.line_hard[i];
      tb_line_erase = c.line_erase[i];
      @(negedge clk);
      while (!derate_tb_ready) @(negedge clk);
      drive_edge();
    end
    tb_line_valid = 1'b0;
  endtask

  // Take every column, compare unless told not to
  task automatic take_columns(input arq_case_t c, input bit compare, input int case_index);
    for (int col = 0; col < c.n_b; col++) begin
      do begin
        tb_arq_ready = $urandom_range(99) >= load_stall_percent;
        @(negedge clk);
        if (!(arq_tb_valid && tb_arq_ready)) drive_edge();
      end while (!(arq_tb_valid && tb_arq_ready));
      checks++;
      if (arq_tb_beat.col != COL_W'(col) || arq_tb_beat.last != (col == c.n_b - 1) ||
          arq_tb_beat.core != TEST_CORE || arq_tb_beat.buffer != TEST_BUFFER) begin
        error($sformatf("case %0d column %0d: got column %0d last %0d core %0d buffer %0d",
                        case_index, col, arq_tb_beat.col, arq_tb_beat.last, arq_tb_beat.core,
                        arq_tb_beat.buffer));
      end else if (compare && (arq_tb_beat.word.hard != c.want_hard[col] ||
                               arq_tb_beat.word.erase != c.want_erase[col])) begin
        error($sformatf("case %0d column %0d differs from the model", case_index, col));
        $display("  hard  %h\n  want  %h", arq_tb_beat.word.hard, c.want_hard[col]);
        $display("  erase %h\n  want  %h", arq_tb_beat.word.erase, c.want_erase[col]);
      end
      drive_edge();
    end
    tb_arq_ready = 1'b0;
  endtask

  // Place a frame's first copy and start it
  task automatic begin_frame(input int index, input logic [AXI_ADDR_W-1:0] addr);
    arq_case_t c;
    c = cases[index];
    if (c.combine) place_copy(c, addr);
    start_frame(c, c.combine, addr);
    if (derate_tb_beats != BEATS_W'(c.beats)) begin
      error($sformatf("case %0d: %0d beats, expected %0d", index, derate_tb_beats, c.beats));
    end
  endtask

  // Run one whole frame and check it
  task automatic run_frame(input int index, input logic [AXI_ADDR_W-1:0] addr, input bit compare,
                           input bit want_error, input bit want_ecc = 1'b0);
    begin_frame(index, addr);
    finish_frame(index, compare, want_error, want_ecc);
  endtask

  // Send and take the rest of a started frame, then check its flags
  task automatic finish_frame(input int index, input bit compare, input bit want_error,
                              input bit want_ecc);
    arq_case_t c;
    c = cases[index];
    fork
      send_beats(c, c.beats);
      take_columns(c, compare, index);
    join
    repeat (3) @(posedge clk);
    if (!arq_tb_idle || !derate_tb_idle) error($sformatf("case %0d: not idle after the frame", index));
    if (arq_tb_error != want_error || arq_tb_ecc != want_ecc) begin
      error($sformatf("case %0d: read error flag %0d and ecc flag %0d, expected %0d and %0d",
                      index, arq_tb_error, arq_tb_ecc, want_error, want_ecc));
    end
    $display("%s: case %0d z=%0d n_b=%0d combine=%0d done at cycle %0d", test_name, index, c.z,
             c.n_b, c.combine, cycle);
    drive_edge();
  endtask

  // Wait until every first-copy read has drained
  task automatic wait_reads_drained();
    int waited;
    waited = 0;
    while ((u_arq.discard_left_q != '0 || u_arq.offer_q.valid || u_mem.reads_in_flight != 0 ||
            dma_cl_rd_valid[RD_ARQ]) && waited < 20000) begin
      drive_edge();
      waited++;
    end
    if (waited == 20000) error("first-copy reads did not drain");
  endtask

  function automatic int find_case(input int z, input int n_b, input bit combine);
    foreach (cases[i]) begin
      if (cases[i].z == z && cases[i].n_b == n_b && cases[i].combine == combine) return i;
    end
    return -1;
  endfunction

  `include "tb_crn_arq_tests.svh"

  initial begin
    string path;
    int seed;
    int one_latency;
    if (!$value$plusargs("test=%s", test_name)) test_name = "merge";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("vectors=%s", path)) path = "arq.txt";
    // Sweep the read latencies, or run three rounds at one given latency
    if ($value$plusargs("latency=%d", one_latency)) begin
      rate_latencies = '{one_latency, one_latency, one_latency};
    end else begin
      foreach (RATE_LATENCIES[i]) rate_latencies.push_back(RATE_LATENCIES[i]);
    end
    queued_cycles = 0;
    seen_corrected = 0;
    seen_uncorr = 0;
    tb_start           = 1'b0;
    tb_combine         = 1'b0;
    tb_addr            = '0;
    tb_code            = '0;
    tb_flush           = 1'b0;
    tb_line_valid      = 1'b0;
    tb_line_hard       = '0;
    tb_line_erase      = '0;
    tb_arq_ready       = 1'b0;
    errors             = 0;
    checks             = 0;
    cycle              = 0;
    measuring          = 1'b0;
    line_gap_percent   = 0;
    load_stall_percent = 0;
    read_cases(path);
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    drive_edge();

    $display("%s: running, seed %0d", test_name, seed);
    case (test_name)
      "merge": test_merge();
      "rate": test_rate();
      "abort": test_abort();
      "race": test_race();
      "error": test_error();
      "ecc": test_ecc();
      default: error("unknown test");
    endcase
    wait_reads_drained();
    if (u_mem.protocol_errors != 0) error($sformatf("%0d AXI rule errors", u_mem.protocol_errors));

    $display("%s: %0d checks, %0d errors, %0d cycles", test_name, checks, errors, cycle);
    if (errors == 0 && checks > 0) $display("PASS %s", test_name);
    else $display("FAIL %s", test_name);
    $finish;
  end

endmodule

bind crn_dma_rd crn_dma_rd_chk #(
    .CLIENTS(CLIENTS),
    .OUTSTANDING(OUTSTANDING),
    .CREDIT_W(CREDIT_W)
) u_dma_rd_chk (.*);
