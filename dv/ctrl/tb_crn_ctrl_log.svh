// Control testbench: interrupts, fault log and abort states

// Coalescing by count and by timer
task automatic test_interrupts();
  logic [31:0] data;
  begin_test("interrupts");
  apb_write(REG_IRQ_ENABLE, 32'h0000_0001);
  setup_ring(0, RING_RX_MEM, 4, 4, 3);
  post_descriptors(0, 4, 0, 16);
  rob_latency = 2;
  apb_write(ring_reg(0, RING_CONTROL), 1);
  apb_write(ring_reg(0, RING_PRODUCER), 2);
  repeat (300) @(posedge clk);
  apb_expect(ring_reg(0, RING_CQ_TAIL), 2);
  apb_expect(REG_IRQ_STATUS, 0, 32'h1);
  check(!irq, "irq before the count is reached");
  apb_write(ring_reg(0, RING_PRODUCER), 3);
  repeat (300) @(posedge clk);
  apb_expect(REG_IRQ_STATUS, 1, 32'h1);
  check(irq, "irq after three completions");
  apb_write(REG_IRQ_STATUS, 1);
  repeat (3) @(posedge clk);
  check(!irq, "irq after clear");
  // Timer: one completion, then 100 cycles
  apb_write(ring_reg(0, RING_CONTROL), 0);
  wait_state(0, RING_STOPPED);
  apb_write(ring_reg(0, RING_COALESCE), (100 << 8) | 8);
  apb_write(ring_reg(0, RING_CONTROL), 1);
  apb_write(ring_reg(0, RING_PRODUCER), 4);
  repeat (60) @(posedge clk);
  apb_expect(ring_reg(0, RING_CQ_TAIL), 4);
  check(!irq, "irq before the timer");
  repeat (150) @(posedge clk);
  check(irq, "irq after the timer");
  apb_write(REG_IRQ_STATUS, 1);
  // Other sources
  apb_write(REG_IRQ_ENABLE, 32'h000F_0000);
  @(posedge clk);
  ingr_regs_drop <= 8'h40;
  disp_regs_core_left <= 1'b1;
  code_regs_done <= 1'b1;
  @(posedge clk);
  ingr_regs_drop <= '0;
  disp_regs_core_left <= 1'b0;
  code_regs_done <= 1'b0;
  apb_expect(REG_IRQ_STATUS, 32'h000E_0000, 32'h000F_0000);
  apb_expect(ring_reg(6, RING_DROPS), 1);
  check(irq, "irq from other sources");
  apb_write(REG_IRQ_STATUS, 32'h000E_0000);
  apb_expect(REG_IRQ_STATUS, 0, 32'h000F_0000);
  rob_latency = 10;
  end_test();
endtask

// Event with its source and number in the descriptor index
function automatic fault_event_t log_event(input int source, input int number);
  fault_event_t fault;
  fault = '0;
  fault.kind = FK_PARITY;
  fault.source = MEM_MSG;
  fault.core = 2'(source);
  fault.addr = 16'hA000 + 16'(number);
  fault.ring = 3'(source + 3);
  fault.desc_index = 16'(source * 256 + number);
  return fault;
endfunction

// Pulse events on one held source in consecutive cycles
task automatic pulse_source(input int hold, input int first, input int count);
  for (int n = 0; n < count; n++) begin
    pulse_valid[hold] <= 1'b1;
    pulse_event[hold] <= log_event(hold + 1, first + n);
    @(posedge clk);
  end
  pulse_valid[hold] <= 1'b0;
endtask

// Pulse events on both inputs of one held source in consecutive cycles, the
// second input numbered from 100
task automatic pulse_pairs(input int hold, input int first, input int count);
  for (int n = 0; n < count; n++) begin
    pulse_valid[hold] <= 1'b1;
    pulse_event[hold] <= log_event(hold + 1, first + n);
    pair_valid[hold]  <= 1'b1;
    pair_event[hold]  <= log_event(hold + 1, 100 + first + n);
    @(posedge clk);
  end
  pulse_valid[hold] <= 1'b0;
  pair_valid[hold]  <= 1'b0;
endtask

// Read and remove the oldest record
task automatic expect_record(input int source, input int number);
  logic [31:0] data;
  apb_read(REG_LOG_DATA1, data);
  check(data[31:16] == 16'(source * 256 + number) && data[9:8] == 2'(source),
        $sformatf("log record %h, expected source %0d event %0d", data, source, number));
  apb_write(REG_LOG_POP, 1);
endtask

task automatic test_fault_log();
  logic [31:0] data;
  begin_test("fault_log");

  // Check one record from every source in one cycle
  @(posedge clk);
  direct_queue[0].push_back(log_event(0, 0));
  direct_queue[1].push_back(log_event(3, 0));
  fork
    pulse_source(0, 0, 1);
    pulse_source(1, 0, 1);
  join
  repeat (8) @(posedge clk);
  apb_expect(REG_LOG_STATUS, 4);
  apb_expect(REG_LOG_DATA2, 32'h0000_A000, 32'h0000_FFFF);
  expect_record(0, 0);
  expect_record(1, 0);
  expect_record(2, 0);
  expect_record(3, 0);
  apb_expect(REG_LOG_STATUS, 0);
  apb_expect(REG_LOG_DATA1, 0);

  // Check back-to-back pulses of two sources while a lower source holds the log
  for (int n = 0; n < 4; n++) direct_queue[0].push_back(log_event(0, n + 1));
  repeat (2) @(posedge clk);
  fork
    pulse_source(0, 1, 4);
    pulse_source(1, 1, 4);
  join
  repeat (16) @(posedge clk);
  apb_expect(REG_LOG_STATUS, 12);
  for (int n = 1; n <= 4; n++) expect_record(0, n);
  for (int n = 1; n <= 4; n++) expect_record(1, n);
  for (int n = 1; n <= 4; n++) expect_record(2, n);
  apb_expect(REG_LOG_STATUS, 0);

  // Count events that a full holding queue and a source report as lost
  for (int n = 0; n < 8; n++) direct_queue[0].push_back(log_event(0, n + 5));
  repeat (2) @(posedge clk);
  fork
    pulse_source(0, 5, 6);
    begin
      direct_lost <= 3'd3;
      @(posedge clk);
      direct_lost <= 3'd0;
    end
  join
  repeat (16) @(posedge clk);
  apb_expect(REG_LOG_STATUS, 32'h0005_010C);
  for (int n = 5; n <= 12; n++) expect_record(0, n);
  for (int n = 5; n <= 8; n++) expect_record(1, n);
  apb_write(REG_LOG_POP, 2);
  apb_expect(REG_LOG_STATUS, 0);

  // Fill past 16 records, then clear the count
  for (int n = 0; n < 20; n++) direct_queue[1].push_back(log_event(3, n + 1));
  repeat (30) @(posedge clk);
  apb_expect(REG_LOG_STATUS, 32'h0004_0110);
  apb_write(REG_LOG_POP, 3);
  apb_expect(REG_LOG_STATUS, 32'h0000_000F);
  expect_record(3, 2);
  apb_expect(REG_IRQ_STATUS, 32'h1_0000, 32'h1_0000);
  end_test();
endtask

// Stamps follow the cycles between events on an idle log
task automatic test_log_stamps();
  logic [31:0] low;
  logic [31:0] high;
  longint stamp[4];
  int sent[4];
  int gaps[3] = '{3, 7, 40};
  begin_test("log_stamps");
  repeat (50) @(posedge clk);

  // Send one event at a time with growing gaps
  for (int n = 0; n < 4; n++) begin
    if (n > 0) repeat (gaps[n-1] - 1) @(posedge clk);
    sent[n] = cycle;
    pulse_source(0, n, 1);
  end
  repeat (16) @(posedge clk);
  apb_expect(REG_LOG_STATUS, 4);

  // Read the stamps oldest first
  for (int n = 0; n < 4; n++) begin
    apb_read(REG_LOG_DATA0, low);
    apb_read(REG_LOG_DATA2, high);
    stamp[n] = longint'({high[31:16], low});
    expect_record(1, n);
  end

  // Check every stamp against the cycles between the sends
  for (int n = 1; n < 4; n++) begin
    check(stamp[n] > stamp[n-1], $sformatf(
          "stamp %0d of record %0d is not above %0d", stamp[n], n, stamp[n-1]));
    check(stamp[n] - stamp[n-1] == longint'(sent[n]) - longint'(sent[n-1]), $sformatf(
          "records %0d and %0d stamped %0d apart, sent %0d cycles apart", n - 1, n,
          stamp[n] - stamp[n-1], sent[n] - sent[n-1]));
  end
  end_test();
endtask

// An abort counts in STOPPING and is ignored in DISABLED and STOPPED
task automatic test_abort_stopping();
  int ring;
  int seen;
  begin_test("abort_stopping");
  ring = 1;
  setup_ring(ring, RING_RX_MEM, 3, 1);

  // Abort a disabled ring
  apb_write(ring_reg(ring, RING_CONTROL), 2);
  repeat (4) @(posedge clk);
  apb_expect(ring_reg(ring, RING_STATUS), 32'(RING_DISABLED), 32'h7);
  check(!ring_aborting[ring], "aborting after an abort in DISABLED");

  // Stop with two jobs waiting for completion queue room
  post_descriptors(ring, 3, 0, 4);
  apb_write(ring_reg(ring, RING_PRODUCER), 4);
  apb_write(ring_reg(ring, RING_CONTROL), 1);
  repeat (600) @(posedge clk);
  apb_expect(ring_reg(ring, RING_CONSUMER), 4);
  apb_expect(ring_reg(ring, RING_CQ_TAIL), 2);
  apb_write(ring_reg(ring, RING_CONTROL), 0);
  repeat (4) @(posedge clk);
  apb_expect(ring_reg(ring, RING_STATUS), 32'(RING_STOPPING), 32'h7);
  check(!ring_aborting[ring], "aborting after a plain disable");

  // Abort the stopping ring
  apb_write(ring_reg(ring, RING_CONTROL), 2);
  repeat (4) @(posedge clk);
  check(ring_aborting[ring], "abort in STOPPING not taken");
  apb_write(ring_reg(ring, RING_CQ_HEAD), 2);
  wait_state(ring, RING_STOPPED);
  apb_expect(ring_reg(ring, RING_CQ_TAIL), 4);

  // Abort the stopped ring, then run it again
  apb_write(ring_reg(ring, RING_CONTROL), 2);
  repeat (4) @(posedge clk);
  apb_expect(ring_reg(ring, RING_STATUS), 32'(RING_STOPPED), 32'h7);
  check(!ring_aborting[ring], "aborting after an abort in STOPPED");
  apb_write(ring_reg(ring, RING_CQ_HEAD), 4);
  post_descriptors(ring, 3, 4, 4);
  apb_write(ring_reg(ring, RING_PRODUCER), 8);
  apb_write(ring_reg(ring, RING_CONTROL), 1);
  apb_expect(ring_reg(ring, RING_STATUS), 32'(RING_RUNNING), 32'h7);
  seen = 0;
  for (int t = 0; t < 600; t++) begin
    @(posedge clk);
    if (ring_aborting[ring]) seen++;
  end
  apb_expect(ring_reg(ring, RING_CONSUMER), 8);
  apb_expect(ring_reg(ring, RING_CQ_TAIL), 6);
  apb_write(ring_reg(ring, RING_CQ_HEAD), 6);

  // Check a plain disable after the restart does not abort
  apb_write(ring_reg(ring, RING_CONTROL), 0);
  for (int t = 0; t < 600; t++) begin
    @(posedge clk);
    if (ring_aborting[ring]) seen++;
  end
  check(seen == 0, $sformatf("aborting for %0d cycles after the restart", seen));
  apb_expect(ring_reg(ring, RING_STATUS), 32'(RING_STOPPED), 32'h7);
  apb_expect(ring_reg(ring, RING_CQ_TAIL), 8);
  check_completions(ring, 3, 1, 0, 8, 0);
  check(popped[ring] == 8 && retired[ring] == 8, $sformatf(
        "%0d popped, %0d retired, 8 expected", popped[ring], retired[ring]));
  end_test();
endtask

// Two events a cycle into a holding queue: every event is logged or counted
task automatic test_log_hold_pairs();
  begin_test("log_hold_pairs");

  // Fill the queue with pairs while a lower source holds the log, then lose one pair
  for (int n = 0; n < 8; n++) direct_queue[0].push_back(log_event(0, n + 1));
  repeat (2) @(posedge clk);
  pulse_pairs(0, 1, 3);
  repeat (16) @(posedge clk);
  apb_expect(REG_LOG_STATUS, 32'h0002_010C);
  for (int n = 1; n <= 8; n++) expect_record(0, n);
  expect_record(1, 1);
  expect_record(1, 101);
  expect_record(1, 2);
  expect_record(1, 102);
  apb_write(REG_LOG_POP, 2);
  apb_expect(REG_LOG_STATUS, 0);

  // Pairs in consecutive cycles with the log free: the queue gains one a
  // cycle, so from the fourth pair on each second event is lost
  pulse_pairs(0, 10, 6);
  repeat (16) @(posedge clk);
  apb_expect(REG_LOG_STATUS, 32'h0003_0109);
  for (int n = 10; n <= 12; n++) begin
    expect_record(1, n);
    expect_record(1, 100 + n);
  end
  for (int n = 13; n <= 15; n++) expect_record(1, n);
  apb_write(REG_LOG_POP, 2);

  // Both inputs of both held sources in one cycle
  fork
    pulse_pairs(0, 20, 1);
    pulse_pairs(1, 20, 1);
  join
  repeat (8) @(posedge clk);
  apb_expect(REG_LOG_STATUS, 32'h0000_0004);
  expect_record(1, 20);
  expect_record(1, 120);
  expect_record(2, 20);
  expect_record(2, 120);
  apb_expect(REG_LOG_STATUS, 0);
  end_test();
endtask
