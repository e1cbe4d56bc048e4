// Gate-level test of the subsystem

`timescale 1ns / 1ps

module tb_gls_top;
  import crn_pkg::*;

  localparam int MEM_WORDS = 1024;
  localparam int MEM_INDEX_W = 10;
  localparam int BEAT_BYTES_LOG2 = 5;
  localparam int QUEUE_DEPTH = 8;
  localparam int QUEUE_W = 3;
  localparam int PARAM_COUNT = 22;
  localparam int ENTRIES_MAX = 640;
  localparam int BEATS_MAX = 512;
  localparam int OUTPUT_WORDS_MAX = 128;
  localparam int CYCLE_LIMIT = 400000;
  localparam int WAIT_LIMIT = 100000;

  // Memory map, every buffer inside one 32 KB window
  localparam logic [AXI_ADDR_W-1:0] WINDOW = 48'h0012_3400_0000;
  localparam logic [AXI_ADDR_W-1:0] RX_DESC = WINDOW + 48'h1000;
  localparam logic [AXI_ADDR_W-1:0] RX_CQ = WINDOW + 48'h1400;
  localparam logic [AXI_ADDR_W-1:0] TX_DESC = WINDOW + 48'h1800;
  localparam logic [AXI_ADDR_W-1:0] TX_CQ = WINDOW + 48'h1C00;
  localparam logic [AXI_ADDR_W-1:0] RX_OUTPUT = WINDOW + 48'h2000;
  localparam logic [AXI_ADDR_W-1:0] TX_PAYLOAD = WINDOW + 48'h4000;

  // Registers
  localparam logic [APB_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] REG_CAPABILITY = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] REG_CODE_SEL = 16'h0080;
  localparam logic [APB_ADDR_W-1:0] REG_CODE_GEOM = 16'h0084;
  localparam logic [APB_ADDR_W-1:0] REG_CODE_REGION = 16'h0088;
  localparam logic [APB_ADDR_W-1:0] REG_CODE_SHORTEN = 16'h008C;
  localparam logic [APB_ADDR_W-1:0] REG_CODE_PUNCTURE = 16'h0090;
  localparam logic [APB_ADDR_W-1:0] REG_CODE_FLAGS = 16'h0094;
  localparam logic [APB_ADDR_W-1:0] REG_CODE_WEIGHTS = 16'h0098;
  localparam logic [APB_ADDR_W-1:0] REG_CODE_COMMIT = 16'h009C;
  localparam logic [APB_ADDR_W-1:0] REG_CODE_STATUS = 16'h00A0;
  localparam logic [APB_ADDR_W-1:0] REG_CODE_VALID = 16'h00A4;
  localparam logic [APB_ADDR_W-1:0] REG_CODE_INFO = 16'h00A8;
  localparam logic [APB_ADDR_W-1:0] REG_POOL_ADDR = 16'h00C0;
  localparam logic [APB_ADDR_W-1:0] REG_POOL_DATA = 16'h00C4;
  localparam logic [APB_ADDR_W-1:0] RING_BLOCK = 16'h1000;
  localparam logic [APB_ADDR_W-1:0] RING_STRIDE = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] RING_DESC_BASE_LO = 16'h00;
  localparam logic [APB_ADDR_W-1:0] RING_DESC_BASE_HI = 16'h04;
  localparam logic [APB_ADDR_W-1:0] RING_CONFIG = 16'h08;
  localparam logic [APB_ADDR_W-1:0] RING_CONTROL = 16'h0C;
  localparam logic [APB_ADDR_W-1:0] RING_PRODUCER = 16'h10;
  localparam logic [APB_ADDR_W-1:0] RING_CQ_BASE_LO = 16'h18;
  localparam logic [APB_ADDR_W-1:0] RING_CQ_BASE_HI = 16'h1C;
  localparam logic [APB_ADDR_W-1:0] RING_CQ_TAIL = 16'h24;
  localparam logic [APB_ADDR_W-1:0] RING_STATUS = 16'h28;

  localparam int RX_RING = 0;
  localparam int TX_RING = 1;
  localparam logic [1:0] TYPE_RX_LINE = 2'd0;
  localparam logic [1:0] TYPE_TX = 2'd2;
  localparam int RING_SIZE_LOG2 = 2;
  localparam int CQ_SIZE_LOG2 = 2;

  // Vector parameters, in the order gen_top_vector.py writes them
  localparam int P_Z = 0;
  localparam int P_NB = 1;
  localparam int P_MB = 2;
  localparam int P_BASE = 3;
  localparam int P_COUNT = 4;
  localparam int P_SHORTEN = 5;
  localparam int P_PUNCTURE = 6;
  localparam int P_CRC = 7;
  localparam int P_WEIGHTS = 8;
  localparam int P_RX_BEATS = 9;
  localparam int P_TX_BEATS = 10;
  localparam int P_MAX_ITER = 11;
  localparam int P_RX_TAG = 12;
  localparam int P_RX_WORD0 = 13;
  localparam int P_UNSATISFIED = 14;
  localparam int P_CORRECTED = 15;
  localparam int P_ERASURES = 16;
  localparam int P_OUTPUT_BYTES = 17;
  localparam int P_OUTPUT_WORDS = 18;
  localparam int P_TX_TAG = 19;
  localparam int P_TX_DEST = 20;
  localparam int P_TX_PAYLOAD_WORDS = 21;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Ports
  logic                  irq;
  logic                  apb_psel;
  logic                  apb_penable;
  logic                  apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [           2:0] apb_pprot;
  logic [APB_DATA_W-1:0] apb_pwdata;
  logic [           3:0] apb_pstrb;
  logic                  apb_pready;
  logic                  apb_pslverr;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic [  AXI_ID_W-1:0] axi_awid;
  logic [AXI_ADDR_W-1:0] axi_awaddr;
  logic [ AXI_LEN_W-1:0] axi_awlen;
  logic [           2:0] axi_awsize;
  logic [           1:0] axi_awburst;
  logic [           3:0] axi_awcache;
  logic [           2:0] axi_awprot;
  logic                  axi_awvalid;
  logic                  axi_awready;
  logic [AXI_DATA_W-1:0] axi_wdata;
  logic [AXI_STRB_W-1:0] axi_wstrb;
  logic                  axi_wlast;
  logic                  axi_wvalid;
  logic                  axi_wready;
  logic [  AXI_ID_W-1:0] axi_bid;
  logic [           1:0] axi_bresp;
  logic                  axi_bvalid;
  logic                  axi_bready;
  logic [  AXI_ID_W-1:0] axi_arid;
  logic [AXI_ADDR_W-1:0] axi_araddr;
  logic [ AXI_LEN_W-1:0] axi_arlen;
  logic [           2:0] axi_arsize;
  logic [           1:0] axi_arburst;
  logic [           3:0] axi_arcache;
  logic [           2:0] axi_arprot;
  logic                  axi_arvalid;
  logic                  axi_arready;
  logic [  AXI_ID_W-1:0] axi_rid;
  logic [AXI_DATA_W-1:0] axi_rdata;
  logic [           1:0] axi_rresp;
  logic                  axi_rlast;
  logic                  axi_rvalid;
  logic                  axi_rready;
  logic                  rx_tvalid;
  logic                  rx_tready;
  logic [  STREAM_W-1:0] rx_tdata;
  logic [  STREAM_W-1:0] rx_tuser;
  logic [    RING_W-1:0] rx_tdest;
  logic                  rx_tlast;
  logic                  tx_tvalid;
  logic                  tx_tready;
  logic [  STREAM_W-1:0] tx_tdata;
  logic                  tx_tuser;
  logic [    RING_W-1:0] tx_tdest;
  logic                  tx_tlast;

  // The netlist has its parameters built in, the RTL takes them here
  crn_top
`ifdef GLS_TOP_RTL
  #(
      .NUM_CORES(1),
      .LANES    (32)
  )
`endif
  u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .irq        (irq),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pprot  (apb_pprot),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .apb_prdata (apb_prdata),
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
      .axi_bready (axi_bready),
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
      .rx_tvalid  (rx_tvalid),
      .rx_tready  (rx_tready),
      .rx_tdata   (rx_tdata),
      .rx_tuser   (rx_tuser),
      .rx_tdest   (rx_tdest),
      .rx_tlast   (rx_tlast),
      .tx_tvalid  (tx_tvalid),
      .tx_tready  (tx_tready),
      .tx_tdata   (tx_tdata),
      .tx_tuser   (tx_tuser),
      .tx_tdest   (tx_tdest),
      .tx_tlast   (tx_tlast)
  );

  // Vectors
  logic [          31:0] params          [0:PARAM_COUNT-1];
  logic [          31:0] entries         [0:ENTRIES_MAX-1];
  logic [  STREAM_W-1:0] rx_data         [   0:BEATS_MAX-1];
  logic [  STREAM_W-1:0] rx_user         [   0:BEATS_MAX-1];
  logic [AXI_DATA_W-1:0] rx_output       [0:OUTPUT_WORDS_MAX-1];
  logic [AXI_DATA_W-1:0] tx_payload      [0:OUTPUT_WORDS_MAX-1];
  logic [  STREAM_W-1:0] tx_beats        [   0:BEATS_MAX-1];

  // Results
  int                    passed = 0;
  int                    failed = 0;
  int                    errors = 0;
  int                    cycle = 0;

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $display("  error at cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic report(input string name, input int errors_before);
    if (errors == errors_before) begin
      $display("PASS %s", name);
      passed++;
    end else begin
      $display("FAIL %s (%0d errors)", name, errors - errors_before);
      failed++;
    end
  endtask

  // Every input is changed on the falling edge and every output is sampled
  // half way through the low phase, so the zero-delay netlist never races the
  // testbench at the rising edge.
  task automatic sample_point();
    @(negedge clk);
    #0.5;
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Memory, AXI4 subordinate and egress sink
  `include "tb_gls_top_axi.svh"

  // Known outputs
  `include "tb_gls_top_known.svh"

  // Give up on a hung run
  always @(posedge clk) begin
    if (cycle >= CYCLE_LIMIT) begin
      $display("FAIL top_watchdog: %0d cycles", CYCLE_LIMIT);
      failed++;
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end
  end

  // Drive every input to a known idle value
  task automatic idle_inputs();
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pprot = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    rx_tvalid = 1'b0;
    rx_tdata = '0;
    rx_tuser = '0;
    rx_tdest = '0;
    rx_tlast = 1'b0;
    tx_tready = 1'b0;
    reset_axi();
    drive_axi();
  endtask

  // APB4 transfers
  task automatic apb_access(input bit write, input logic [APB_ADDR_W-1:0] addr,
                            input logic [31:0] wdata, output logic [31:0] rdata,
                            output bit error);
    int waited;
    @(negedge clk);
    apb_psel = 1'b1;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = write ? wdata : '0;
    apb_pstrb = write ? 4'hF : 4'h0;
    @(negedge clk);
    apb_penable = 1'b1;
    #0.5;
    waited = 0;
    while (apb_pready !== 1'b1 && waited < 64) begin
      sample_point();
      waited++;
    end
    rdata = apb_prdata;
    error = apb_pready !== 1'b1 || apb_pslverr !== 1'b0;
    if (apb_pready !== 1'b1) $display("  error at cycle %0d: no PREADY for %h", cycle, addr);
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
  endtask

  task automatic expect_write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                              input string name);
    logic [31:0] unused;
    bit error;
    apb_access(1'b1, addr, data, unused, error);
    check(!error, $sformatf("%s write of 0x%08h refused", name, data));
  endtask

  task automatic read_reg(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    bit error;
    apb_access(1'b0, addr, '0, data, error);
    check(!error, $sformatf("read of 0x%04h refused", addr));
  endtask

  task automatic expect_read(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] expected,
                             input string name);
    logic [31:0] data;
    read_reg(addr, data);
    check(data === expected, $sformatf("%s read 0x%08h, expected 0x%08h", name, data, expected));
  endtask

  function automatic logic [APB_ADDR_W-1:0] ring_reg(input int ring,
                                                      input logic [APB_ADDR_W-1:0] offset);
    return RING_BLOCK + APB_ADDR_W'(ring) * RING_STRIDE + offset;
  endfunction

  // Set up a ring of four descriptors and four completion entries
  task automatic ring_setup(input int ring, input logic [1:0] ring_type,
                            input logic [AXI_ADDR_W-1:0] desc_base,
                            input logic [AXI_ADDR_W-1:0] cq_base);
    logic [31:0] config_word;
    config_word = 32'(ring_type) | 32'(RING_SIZE_LOG2) << 8 | 32'(CQ_SIZE_LOG2) << 16;
    expect_write(ring_reg(ring, RING_DESC_BASE_LO), desc_base[31:0], "DESC_BASE_LO");
    expect_write(ring_reg(ring, RING_DESC_BASE_HI), 32'(desc_base[47:32]), "DESC_BASE_HI");
    expect_write(ring_reg(ring, RING_CQ_BASE_LO), cq_base[31:0], "CQ_BASE_LO");
    expect_write(ring_reg(ring, RING_CQ_BASE_HI), 32'(cq_base[47:32]), "CQ_BASE_HI");
    expect_write(ring_reg(ring, RING_CONFIG), config_word, "CONFIG");
    expect_write(ring_reg(ring, RING_CONTROL), 32'h1, "CONTROL");
    expect_read(ring_reg(ring, RING_STATUS), 32'h1, "STATUS");
  endtask

  // Poll CQ_TAIL until it reaches a count
  task automatic wait_tail(input int ring, input int count, output bit reached);
    logic [31:0] tail;
    int start;
    start = cycle;
    reached = 1'b0;
    while (!reached && cycle - start < WAIT_LIMIT) begin
      repeat (16) @(negedge clk);
      read_reg(ring_reg(ring, RING_CQ_TAIL), tail);
      reached = tail === 32'(count);
    end
    check(reached, $sformatf("ring %0d CQ_TAIL %h after %0d cycles, expected %0d", ring, tail,
                             cycle - start, count));
  endtask

  // Compare one 32-bit field of a completion entry
  task automatic expect_field(input logic [AXI_DATA_W-1:0] entry, input int word,
                              input logic [31:0] mask, input logic [31:0] expected,
                              input string name);
    logic [31:0] value;
    value = entry[32*word+:32];
    check((value & mask) === (expected & mask), $sformatf(
          "completion %s 0x%08h, expected 0x%08h under mask 0x%08h", name, value, expected, mask));
  endtask

  initial begin
    int start;
    int waited;
    bit reached;
    logic [31:0] data;
    logic [31:0] generation;
    logic [AXI_DATA_W-1:0] descriptor;
    logic [AXI_DATA_W-1:0] entry;
    string vector;

    if (!$value$plusargs("vector=%s", vector)) begin
      $display("FAIL top_vector: no +vector=DIR");
      $display("0 passed, 1 failed");
      $finish;
    end
    $readmemh({vector, "/params.hex"}, params);
    $readmemh({vector, "/entries.hex"}, entries);
    $readmemh({vector, "/rx_data.hex"}, rx_data);
    $readmemh({vector, "/rx_user.hex"}, rx_user);
    $readmemh({vector, "/rx_output.hex"}, rx_output);
    $readmemh({vector, "/tx_payload.hex"}, tx_payload);
    $readmemh({vector, "/tx_beats.hex"}, tx_beats);
    if ($isunknown(params[PARAM_COUNT-1])) begin
      $display("FAIL top_vector: %s/params.hex incomplete", vector);
      $display("0 passed, 1 failed");
      $finish;
    end
    for (int index = 0; index < MEM_WORDS; index++) mem[index] = '0;

    // Reset from an unknown state, with known inputs
    $display("gls top: reset");
    idle_inputs();
    rst_n = 1'b0;
    repeat (8) @(negedge clk);
    #0.5;
    start = errors;
    check(control_known(), {"control output unknown in reset:", unknown_outputs()});
    check(apb_pready === 1'b0 && rx_tready === 1'b0 && tx_tvalid === 1'b0 && irq === 1'b0,
          "PREADY, TREADY, TVALID or irq high in reset");
    check(axi_awvalid === 1'b0 && axi_wvalid === 1'b0 && axi_arvalid === 1'b0,
          "AXI valid high in reset");
    check(axi_bready === 1'b0 && axi_rready === 1'b0, "AXI ready high in reset");
    report("top_known_in_reset", start);
    @(negedge clk);
    rst_n = 1'b1;
    output_watch = 1'b1;
    repeat (3) @(negedge clk);
    #0.5;
    start = errors;
    check(control_known(), {"control output unknown after reset:", unknown_outputs()});
    check(axi_awvalid === 1'b0 && axi_arvalid === 1'b0 && tx_tvalid === 1'b0 && irq === 1'b0,
          "request or interrupt after reset");
    control_watch = 1'b1;
    report("top_known_after_reset", start);

    // Identity and build
    $display("gls top: register reads");
    start = errors;
    expect_read(REG_ID, 32'h43524E4C, "ID");
    expect_read(REG_CAPABILITY, 32'h0007_0201, "CAPABILITY");
    report("top_reset_values", start);

    // Load the code into the pool and commit it as code 0
    $display("gls top: code load, %0d entries", params[P_COUNT]);
    start = errors;
    expect_write(REG_POOL_ADDR, params[P_BASE] | 32'h8000_0000, "POOL_ADDR");
    for (int index = 0; index < params[P_COUNT]; index++)
      expect_write(REG_POOL_DATA, entries[index], "POOL_DATA");
    expect_write(REG_CODE_SEL, 32'h0, "CODE_SEL");
    expect_write(REG_CODE_GEOM, params[P_Z] | params[P_NB] << 16 | params[P_MB] << 24,
                 "CODE_GEOM");
    expect_write(REG_CODE_REGION, params[P_BASE] | params[P_COUNT] << 16, "CODE_REGION");
    expect_write(REG_CODE_SHORTEN, params[P_SHORTEN], "CODE_SHORTEN");
    expect_write(REG_CODE_PUNCTURE, params[P_PUNCTURE], "CODE_PUNCTURE");
    expect_write(REG_CODE_FLAGS, params[P_CRC], "CODE_FLAGS");
    expect_write(REG_CODE_WEIGHTS, params[P_WEIGHTS], "CODE_WEIGHTS");
    expect_write(REG_CODE_COMMIT, 32'h1, "CODE_COMMIT");
    waited = 0;
    data = 32'h1;
    while (data[0] !== 1'b0 && waited < 200) begin
      read_reg(REG_CODE_STATUS, data);
      waited++;
    end
    check(data[0] === 1'b0, "validation still running");
    check(data[7:4] === 4'd0, $sformatf("commit result %0d", data[7:4]));
    expect_read(REG_CODE_VALID, 32'h1, "CODE_VALID");
    read_reg(REG_CODE_INFO, generation);
    generation = generation & 32'hFF;
    check(generation !== 0 && !$isunknown(generation), "code generation 0 after commit");
    report("top_code_load", start);

    // One TX job on ring 1
    $display("gls top: TX job, %0d beats expected", params[P_TX_BEATS]);
    start = errors;
    for (int index = 0; index < params[P_TX_PAYLOAD_WORDS]; index++)
      mem[mem_index(TX_PAYLOAD)+index] = tx_payload[index];
    descriptor = '0;
    descriptor[18:16] = params[P_TX_DEST][2:0];
    descriptor[63:32] = params[P_TX_TAG];
    descriptor[175:128] = TX_PAYLOAD;
    mem[mem_index(TX_DESC)] = descriptor;
    ring_setup(TX_RING, TYPE_TX, TX_DESC, TX_CQ);
    expect_write(ring_reg(TX_RING, RING_PRODUCER), 32'h1, "PRODUCER");
    wait_tail(TX_RING, 1, reached);
    check(tx_frames == 1 && tx_seen == params[P_TX_BEATS], $sformatf(
          "%0d frames in %0d beats on the egress, expected 1 in %0d", tx_frames, tx_seen,
          params[P_TX_BEATS]));
    for (int index = 0; index < tx_seen && index < params[P_TX_BEATS]; index++) begin
      check(tx_seen_data[index] === tx_beats[index], $sformatf(
            "egress beat %0d 0x%016h, expected 0x%016h", index, tx_seen_data[index],
            tx_beats[index]));
      check(tx_seen_last[index] === (index == params[P_TX_BEATS] - 1), $sformatf(
            "egress beat %0d TLAST %b", index, tx_seen_last[index]));
      check(tx_seen_user[index] === 1'b0, $sformatf("egress beat %0d TUSER set", index));
      check(tx_seen_dest[index] === params[P_TX_DEST][2:0], $sformatf(
            "egress beat %0d TDEST %0d", index, tx_seen_dest[index]));
    end
    entry = mem[mem_index(TX_CQ)];
    expect_field(entry, 0, 32'hFFFF_FFFF, 32'h8000_0000 | generation << 20, "status word");
    expect_field(entry, 1, 32'hFFFF_FFFF, params[P_TX_TAG], "tag");
    expect_field(entry, 2, 32'hFFFF_FFFF, 32'(TX_RING) << 16, "index and ring");
    for (int word = 3; word < 8; word++) expect_field(entry, word, 32'hFFFF_FFFF, 32'h0, "count");
    report("top_tx_job", start);

    // One line frame on ring 0
    $display("gls top: line frame, %0d beats", params[P_RX_BEATS]);
    start = errors;
    descriptor = '0;
    descriptor[11:4] = params[P_MAX_ITER][7:0];
    descriptor[12] = 1'b1;
    descriptor[63:32] = params[P_RX_TAG];
    descriptor[111:64] = RX_OUTPUT;
    mem[mem_index(RX_DESC)] = descriptor;
    ring_setup(RX_RING, TYPE_RX_LINE, RX_DESC, RX_CQ);
    expect_write(ring_reg(RX_RING, RING_PRODUCER), 32'h1, "PRODUCER");
    for (int beat = 0; beat < params[P_RX_BEATS]; beat++) begin
      @(negedge clk);
      rx_tvalid = 1'b1;
      rx_tdata = rx_data[beat];
      rx_tuser = rx_user[beat];
      rx_tdest = RING_W'(RX_RING);
      rx_tlast = beat == params[P_RX_BEATS] - 1;
      #0.5;
      waited = 0;
      while (rx_tready !== 1'b1 && waited < WAIT_LIMIT) begin
        sample_point();
        waited++;
      end
      check(rx_tready === 1'b1, $sformatf("line beat %0d not taken", beat));
    end
    @(negedge clk);
    rx_tvalid = 1'b0;
    rx_tlast = 1'b0;
    wait_tail(RX_RING, 1, reached);
    entry = mem[mem_index(RX_CQ)];
    expect_field(entry, 0, 32'hFFFF_FFFF, params[P_RX_WORD0] | generation << 20 | 32'h8000_0000,
                 "status word");
    expect_field(entry, 1, 32'hFFFF_FFFF, params[P_RX_TAG], "tag");
    expect_field(entry, 2, 32'hFFFF_FFFF, 32'(RX_RING) << 16, "index, ring and core");
    expect_field(entry, 3, 32'hFFFF_FFFF, params[P_UNSATISFIED], "unsatisfied checks");
    expect_field(entry, 4, 32'hFFFF_FFFF, params[P_CORRECTED], "corrected bits");
    expect_field(entry, 5, 32'hFFFF_FFFF, params[P_ERASURES], "erasures");
    expect_field(entry, 6, 32'hFFFF_FFFF, params[P_OUTPUT_BYTES], "bytes written");
    expect_field(entry, 7, 32'hFFFF_FFFF, 32'h0, "reserved");
    for (int index = 0; index < params[P_OUTPUT_WORDS]; index++)
      check(mem[mem_index(RX_OUTPUT)+index] === rx_output[index], $sformatf(
            "output word %0d %h, expected %h", index, mem[mem_index(RX_OUTPUT)+index],
            rx_output[index]));
    report("top_line_decode", start);

    // Bus and control state at the end
    start = errors;
    check(control_unknown == 0, $sformatf("a control output was unknown in %0d cycles",
                                          control_unknown));
    check(mem_errors == 0, $sformatf("%0d memory errors", mem_errors));
    report("top_control_known", start);
    start = errors;
    check(output_unknown == 0, $sformatf("an output was unknown in %0d cycles", output_unknown));
    report("top_outputs_known", start);

    $display("gls top: %0d cycles", cycle);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
