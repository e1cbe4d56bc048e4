// Control block testbench

module tb_crn_ctrl;
  import crn_pkg::*;

  localparam int NUM_LOG_SOURCES = 4;
  localparam int HOLD_SOURCES = 2;
  localparam int DIRECT_SOURCES = 2;
  localparam int NUM_CORES = 4;
  localparam int LANES = 256;
  localparam int TIMEOUT = 200000;

  logic                                     clk;
  logic                                     rst_n;
  logic                                     irq;

  // APB
  logic                                     apb_psel;
  logic                                     apb_penable;
  logic                                     apb_pwrite;
  logic          [     APB_ADDR_W-1:0]      apb_paddr;
  logic          [                2:0]      apb_pprot;
  logic          [     APB_DATA_W-1:0]      apb_pwdata;
  logic          [                3:0]      apb_pstrb;
  logic                                     apb_pready;
  logic                                     apb_pslverr;
  logic          [     APB_DATA_W-1:0]      apb_prdata;

  // Rings and reorder buffer
  logic          [      NUM_RINGS-1:0]      ring_desc_valid;
  job_t          [      NUM_RINGS-1:0]      ring_desc_job;
  logic          [      NUM_RINGS-1:0]      desc_ring_pop;
  ring_type_e    [      NUM_RINGS-1:0]      ring_type;
  logic          [      NUM_RINGS-1:0]      ring_accepting;
  logic          [      NUM_RINGS-1:0]      ring_aborting;
  logic          [      NUM_RINGS-1:0]      ring_desc_posted;
  ring_state_e   [      NUM_RINGS-1:0]      ring_state;
  logic          [      NUM_RINGS-1:0]      rob_ring_empty;
  logic          [      NUM_RINGS-1:0][5:0] rob_ring_count;
  logic                                     rob_cq_valid;
  logic          [         RING_W-1:0]      rob_cq_ring;
  cpl_rec_t                                 rob_cq_rec;
  logic                                     rob_cq_discard;
  logic                                     cq_rob_ready;
  logic          [      NUM_RINGS-1:0]      cq_rob_room;

  // DMA clients
  logic                                     cl_dma_rd_req_valid;
  logic                                     dma_cl_rd_req_ready;
  dma_req_t                                 cl_dma_rd_req;
  logic                                     dma_cl_rd_valid;
  logic                                     cl_dma_rd_ready;
  dma_rd_data_t                             dma_cl_rd_data;
  logic                                     cl_dma_wr_req_valid;
  logic                                     dma_cl_wr_req_ready;
  dma_req_t                                 cl_dma_wr_req;
  logic                                     cl_dma_wr_valid;
  logic                                     dma_cl_wr_ready;
  logic          [     AXI_DATA_W-1:0]      cl_dma_wr_data;
  logic                                     dma_cl_wr_rsp_valid;
  logic                                     dma_cl_wr_rsp_error;

  // Code, pool and cores
  logic          [      CODE_ID_W-1:0]      regs_code_sel;
  code_params_t                             regs_code_stage;
  logic                                     regs_code_commit;
  logic                                     regs_code_invalidate;
  logic                                     code_regs_busy;
  check_result_e                            code_regs_result;
  logic          [    ENTRY_CNT_W-1:0]      code_regs_entry;
  logic                                     code_regs_done;
  logic          [      NUM_CODES-1:0]      code_regs_valid;
  logic          [     APB_DATA_W-1:0]      code_regs_info;
  logic                                     regs_pool_req_valid;
  logic                                     regs_pool_req_write;
  logic          [   POOL_ENTRY_W-1:0]      regs_pool_req_addr;
  logic          [   ENTRY_DATA_W-1:0]      regs_pool_req_wdata;
  logic                                     pool_regs_rsp_valid;
  logic          [   ENTRY_DATA_W-1:0]      pool_regs_rsp_rdata;
  logic                                     pool_regs_rsp_refused;
  logic                                     pool_regs_rsp_corrected;
  logic                                     pool_regs_rsp_uncorrectable;
  logic          [               15:0]      pool_regs_corrected_count;
  logic          [                3:0]      regs_disp_core_return;
  logic          [                3:0]      regs_disp_core_remove;
  logic          [                3:0]      disp_regs_in_service;
  logic          [                3:0]      disp_regs_busy;
  logic          [     APB_DATA_W-1:0]      disp_regs_fault_counts;
  logic                                     disp_regs_core_left;
  logic          [                7:0]      regs_disp_fault_limit;
  logic          [               23:0]      regs_disp_watchdog;
  logic          [      NUM_RINGS-1:0]      ingr_regs_drop;
  logic                                     regs_stats_snap;
  logic          [                7:0]      regs_stats_sel;
  logic          [               47:0]      stats_regs_value;

  logic          [NUM_LOG_SOURCES-1:0]      log_src_valid;
  fault_event_t  [NUM_LOG_SOURCES-1:0]      log_src_event;
  logic          [NUM_LOG_SOURCES-1:0]      log_src_ready;
  logic          [NUM_LOG_SOURCES-1:0][2:0] log_src_lost;

  // Fault sources: 0 and 3 hold their event until taken, 1 and 2 are pulsed
  // like a core and pass through the holding queue used at the top level
  logic          [ DIRECT_SOURCES-1:0]      direct_valid;
  fault_event_t  [ DIRECT_SOURCES-1:0]      direct_event;
  logic          [ DIRECT_SOURCES-1:0]      direct_ready;
  logic          [                2:0]      direct_lost;
  fault_event_t                             direct_queue    [DIRECT_SOURCES][$];
  logic          [   HOLD_SOURCES-1:0]      pulse_valid;
  fault_event_t  [   HOLD_SOURCES-1:0]      pulse_event;
  logic          [   HOLD_SOURCES-1:0]      pair_valid;
  fault_event_t  [   HOLD_SOURCES-1:0]      pair_event;
  logic          [   HOLD_SOURCES-1:0][1:0] hold_lost;

  // Each held source has a second input, like a core's copy events
  for (genvar h = 0; h < HOLD_SOURCES; h++) begin : g_hold
    crn_log_hold #(
        .DEPTH (4),
        .INPUTS(2)
    ) u_hold (
        .clk           (clk),
        .rst_n         (rst_n),
        .src_hold_valid({pair_valid[h], pulse_valid[h]}),
        .src_hold_event({pair_event[h], pulse_event[h]}),
        .hold_log_valid(log_src_valid[h+1]),
        .hold_log_event(log_src_event[h+1]),
        .log_hold_ready(log_src_ready[h+1]),
        .hold_log_lost (hold_lost[h])
    );

    assign log_src_lost[h+1] = 3'(hold_lost[h]);
  end

  assign log_src_valid[0] = direct_valid[0];
  assign log_src_event[0] = direct_event[0];
  assign log_src_valid[3] = direct_valid[1];
  assign log_src_event[3] = direct_event[1];
  assign direct_ready = {log_src_ready[3], log_src_ready[0]};
  assign log_src_lost[0] = '0;
  assign log_src_lost[3] = direct_lost;

  // Present queued events on the direct sources, each held until taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      direct_valid <= '0;
      direct_event <= '0;
    end else begin
      for (int d = 0; d < DIRECT_SOURCES; d++) begin
        if (direct_valid[d] && direct_ready[d]) void'(direct_queue[d].pop_front());
        direct_valid[d] <= direct_queue[d].size() > 0;
        if (direct_queue[d].size() > 0) direct_event[d] <= direct_queue[d][0];
      end
    end
  end

  crn_ctrl #(
      .NUM_CORES(NUM_CORES),
      .LANES(LANES),
      .ENABLE_ENCODER(1'b1),
      .ENABLE_ARQ(1'b0),
      .ENABLE_STATS(1'b1),
      .NUM_LOG_SOURCES(NUM_LOG_SOURCES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .irq(irq),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pprot(apb_pprot),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .apb_prdata(apb_prdata),
      .ring_desc_valid(ring_desc_valid),
      .ring_desc_job(ring_desc_job),
      .desc_ring_pop(desc_ring_pop),
      .ring_type(ring_type),
      .ring_accepting(ring_accepting),
      .ring_aborting(ring_aborting),
      .ring_desc_posted(ring_desc_posted),
      .ring_state(ring_state),
      .rob_ring_empty(rob_ring_empty),
      .rob_ring_count(rob_ring_count),
      .rob_cq_valid(rob_cq_valid),
      .rob_cq_ring(rob_cq_ring),
      .rob_cq_rec(rob_cq_rec),
      .rob_cq_discard(rob_cq_discard),
      .cq_rob_ready(cq_rob_ready),
      .cq_rob_room(cq_rob_room),
      .cl_dma_rd_req_valid(cl_dma_rd_req_valid),
      .dma_cl_rd_req_ready(dma_cl_rd_req_ready),
      .cl_dma_rd_req(cl_dma_rd_req),
      .dma_cl_rd_valid(dma_cl_rd_valid),
      .cl_dma_rd_ready(cl_dma_rd_ready),
      .dma_cl_rd_data(dma_cl_rd_data),
      .cl_dma_wr_req_valid(cl_dma_wr_req_valid),
      .dma_cl_wr_req_ready(dma_cl_wr_req_ready),
      .cl_dma_wr_req(cl_dma_wr_req),
      .cl_dma_wr_valid(cl_dma_wr_valid),
      .dma_cl_wr_ready(dma_cl_wr_ready),
      .cl_dma_wr_data(cl_dma_wr_data),
      .dma_cl_wr_rsp_valid(dma_cl_wr_rsp_valid),
      .dma_cl_wr_rsp_error(dma_cl_wr_rsp_error),
      .regs_code_sel(regs_code_sel),
      .regs_code_stage(regs_code_stage),
      .regs_code_commit(regs_code_commit),
      .regs_code_invalidate(regs_code_invalidate),
      .code_regs_busy(code_regs_busy),
      .code_regs_result(code_regs_result),
      .code_regs_entry(code_regs_entry),
      .code_regs_done(code_regs_done),
      .code_regs_valid(code_regs_valid),
      .code_regs_info(code_regs_info),
      .regs_pool_req_valid(regs_pool_req_valid),
      .regs_pool_req_write(regs_pool_req_write),
      .regs_pool_req_addr(regs_pool_req_addr),
      .regs_pool_req_wdata(regs_pool_req_wdata),
      .pool_regs_rsp_valid(pool_regs_rsp_valid),
      .pool_regs_rsp_rdata(pool_regs_rsp_rdata),
      .pool_regs_rsp_refused(pool_regs_rsp_refused),
      .pool_regs_rsp_corrected(pool_regs_rsp_corrected),
      .pool_regs_rsp_uncorrectable(pool_regs_rsp_uncorrectable),
      .pool_regs_corrected_count(pool_regs_corrected_count),
      .regs_disp_core_return(regs_disp_core_return),
      .regs_disp_core_remove(regs_disp_core_remove),
      .disp_regs_in_service(disp_regs_in_service),
      .disp_regs_busy(disp_regs_busy),
      .disp_regs_fault_counts(disp_regs_fault_counts),
      .disp_regs_core_left(disp_regs_core_left),
      .regs_disp_fault_limit(regs_disp_fault_limit),
      .regs_disp_watchdog(regs_disp_watchdog),
      .ingr_regs_drop(ingr_regs_drop),
      .log_src_valid(log_src_valid),
      .log_src_event(log_src_event),
      .log_src_ready(log_src_ready),
      .log_src_lost(log_src_lost),
      .regs_stats_snap(regs_stats_snap),
      .regs_stats_sel(regs_stats_sel),
      .stats_regs_value(stats_regs_value)
  );

  // Statistics stand-in, the selection in every byte of the value
  assign stats_regs_value = {6{regs_stats_sel}};

  // Clock
  initial clk = 1'b0;
  always #1 clk = !clk;

  // Test bookkeeping
  int    test_errors;
  int    tests_passed;
  int    tests_failed;
  string test_name;
  int    cycle;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      test_errors++;
      if (test_errors <= 10) $display("  error at cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic begin_test(input string name);
    test_name   = name;
    test_errors = 0;
    $display("test %s: start", name);
  endtask

  task automatic end_test();
    if (test_errors == 0) begin
      tests_passed++;
      $display("PASS %s", test_name);
    end else begin
      tests_failed++;
      $display("FAIL %s (%0d errors)", test_name, test_errors);
    end
  endtask

  // Check that an abort is in force in the cycle its CONTROL write completes.
  // The ring's state is taken in the setup phase, and an abort counts in
  // RUNNING and STOPPING. Sampled at the rising edge, as the design samples.
  int          abort_writes_seen;
  int          abort_ring_seen;
  ring_state_e abort_state_seen;
  always @(posedge clk) begin
    if (rst_n && apb_psel && apb_pwrite && apb_paddr[15:9] == REG_RING_BASE[15:9]
        && apb_paddr[5:0] == RING_CONTROL && apb_pwdata[1]) begin
      if (!apb_penable) begin
        abort_ring_seen = int'(apb_paddr[8:6]);
        abort_state_seen = ring_state[abort_ring_seen];
      end else if (apb_pready && (abort_state_seen == RING_RUNNING
                                  || abort_state_seen == RING_STOPPING)) begin
        abort_writes_seen++;
        check(ring_aborting[abort_ring_seen], $sformatf(
              "ring %0d not aborting in the cycle its abort write completes", abort_ring_seen));
      end
    end
  end

  // Drive on the falling edge so the subordinate samples settled values
  time apb_end_time = -1;

  task automatic apb_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int wait_cycles;
    // Start back to back with the previous transfer half of the time
    if ($time != apb_end_time || $urandom_range(1) == 0) @(negedge clk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = wdata;
    apb_pstrb = write ? strb : 4'h0;
    @(negedge clk);
    apb_penable = 1'b1;
    wait_cycles = 0;
    do begin
      @(posedge clk);
      wait_cycles++;
    end while (!apb_pready && wait_cycles < 1000);
    check(apb_pready, $sformatf("APB access to %h timed out", addr));
    rdata = apb_prdata;
    err   = apb_pslverr;
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_end_time = $time;
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data,
                           input bit expect_err = 0);
    logic [31:0] rdata;
    bit err;
    apb_access(1'b1, addr, data, 4'hF, rdata, err);
    check(err == expect_err, $sformatf(
          "write %h = %h: PSLVERR %0d, expected %0d", addr, data, err, expect_err));
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data,
                          input bit expect_err = 0);
    bit err;
    apb_access(1'b0, addr, '0, 4'h0, data, err);
    check(err == expect_err, $sformatf("read %h: PSLVERR %0d, expected %0d", addr, err, expect_err
          ));
  endtask

  task automatic apb_expect(input logic [15:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask = '1);
    logic [31:0] data;
    apb_read(addr, data);
    check((data & mask) == (expected & mask), $sformatf(
          "read %h = %h, expected %h (mask %h)", addr, data, expected, mask));
  endtask

  function automatic logic [15:0] ring_reg(input int ring, input logic [5:0] offset);
    return REG_RING_BASE + 16'(ring) * REG_RING_STRIDE + 16'(offset);
  endfunction

  // Memory behind both DMA clients, one 32-byte line per entry

  logic [AXI_DATA_W-1:0] mem          [logic [AXI_ADDR_W-1:0]];
  logic [AXI_ADDR_W-1:0] rd_error_lo;
  logic [AXI_ADDR_W-1:0] rd_error_hi;
  logic [AXI_ADDR_W-1:0] wr_error_lo;
  logic [AXI_ADDR_W-1:0] wr_error_hi;
  int                    rd_ready_pct;
  int                    rd_beat_pct;
  int                    wr_ready_pct;
  int                    wr_rsp_delay;

  function automatic logic [AXI_DATA_W-1:0] mem_read(input logic [AXI_ADDR_W-1:0] addr);
    if (mem.exists(addr >> 5)) return mem[addr>>5];
    return '0;
  endfunction

  // Read client model, in order, beats with random gaps
  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int                    beats;
  } rd_req_t;
  rd_req_t rd_queue    [$];
  int      rd_beat;
  int      rd_requests;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_cl_rd_req_ready <= 1'b0;
      dma_cl_rd_valid <= 1'b0;
      dma_cl_rd_data <= '0;
      rd_queue.delete();
      rd_beat = 0;
    end else begin
      if (cl_dma_rd_req_valid && dma_cl_rd_req_ready) begin
        rd_req_t request;
        request.addr  = cl_dma_rd_req.addr;
        request.beats = int'(cl_dma_rd_req.beats);
        rd_queue.push_back(request);
        rd_requests++;
      end
      dma_cl_rd_req_ready <= ($urandom_range(99) < rd_ready_pct);

      if (dma_cl_rd_valid && cl_dma_rd_ready) begin
        rd_beat++;
        if (rd_beat == rd_queue[0].beats) begin
          void'(rd_queue.pop_front());
          rd_beat = 0;
        end
        dma_cl_rd_valid <= 1'b0;
      end
      if ((!dma_cl_rd_valid || cl_dma_rd_ready) && rd_queue.size() != 0 && $urandom_range(
              99
          ) < rd_beat_pct) begin
        logic [AXI_ADDR_W-1:0] addr;
        addr = rd_queue[0].addr + AXI_ADDR_W'(rd_beat * BEAT_BYTES);
        dma_cl_rd_valid <= 1'b1;
        dma_cl_rd_data.data <= mem_read(addr);
        dma_cl_rd_data.last <= (rd_beat + 1 == rd_queue[0].beats);
        dma_cl_rd_data.error <= (addr >= rd_error_lo) && (addr < rd_error_hi);
      end
    end
  end

  // Write client model, responses in request order after a delay
  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int                    due;
    bit                    error;
  } wr_rsp_t;
  rd_req_t wr_queue[$];
  wr_rsp_t wr_rsp_queue[$];

  // Completion writes seen, per ring
  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_DATA_W-1:0] data;
  } cpl_write_t;
  cpl_write_t cpl_writes[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_cl_wr_req_ready <= 1'b0;
      dma_cl_wr_ready <= 1'b0;
      dma_cl_wr_rsp_valid <= 1'b0;
      dma_cl_wr_rsp_error <= 1'b0;
      wr_queue.delete();
      wr_rsp_queue.delete();
    end else begin
      if (cl_dma_wr_req_valid && dma_cl_wr_req_ready) begin
        rd_req_t request;
        request.addr  = cl_dma_wr_req.addr;
        request.beats = int'(cl_dma_wr_req.beats);
        check(request.beats == 1, "completion write of more than one beat");
        wr_queue.push_back(request);
      end
      if (cl_dma_wr_valid && dma_cl_wr_ready) begin
        wr_rsp_t response;
        cpl_write_t write;
        check(wr_queue.size() != 0, "completion data beat before its request");
        if (wr_queue.size() != 0) begin
          response.addr = wr_queue[0].addr;
          void'(wr_queue.pop_front());
          response.due   = cycle + wr_rsp_delay + $urandom_range(3);
          response.error = (response.addr >= wr_error_lo) && (response.addr < wr_error_hi);
          if (!response.error) mem[response.addr>>5] = cl_dma_wr_data;
          write.addr = response.addr;
          write.data = cl_dma_wr_data;
          cpl_writes.push_back(write);
          wr_rsp_queue.push_back(response);
        end
      end
      dma_cl_wr_req_ready <= ($urandom_range(99) < wr_ready_pct);
      dma_cl_wr_ready <= ($urandom_range(99) < wr_ready_pct);
      dma_cl_wr_rsp_valid <= 1'b0;
      dma_cl_wr_rsp_error <= 1'b0;
      if (wr_rsp_queue.size() != 0 && wr_rsp_queue[0].due <= cycle) begin
        dma_cl_wr_rsp_valid <= 1'b1;
        dma_cl_wr_rsp_error <= wr_rsp_queue[0].error;
        void'(wr_rsp_queue.pop_front());
      end
    end
  end

  // Reorder buffer model: pops descriptors, retires them in order per ring

  job_t robq[NUM_RINGS][$];
  int rob_due[NUM_RINGS][$];
  int rob_count[NUM_RINGS];
  int pop_pct;
  int rob_latency;
  logic [NUM_RINGS-1:0] pop_enable;
  logic [NUM_RINGS-1:0] rob_hold;
  int rr_ring;
  int popped[NUM_RINGS];
  int retired[NUM_RINGS];
  int discarded[NUM_RINGS];

  assign desc_ring_pop = ring_desc_valid & pop_enable & ~rob_hold;

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      rob_ring_empty[r] = (rob_count[r] == 0);
      rob_ring_count[r] = 6'(rob_count[r]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_cq_valid <= 1'b0;
      rob_cq_ring <= '0;
      rob_cq_rec <= '0;
      rob_cq_discard <= 1'b0;
      pop_enable <= '0;
      for (int r = 0; r < NUM_RINGS; r++) begin
        robq[r].delete();
        rob_due[r].delete();
        rob_count[r] = 0;
      end
    end else begin
      // Take popped descriptors
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (desc_ring_pop[r]) begin
          robq[r].push_back(ring_desc_job[r]);
          rob_due[r].push_back(cycle + rob_latency + $urandom_range(rob_latency));
          popped[r]++;
        end
        pop_enable[r] <= ($urandom_range(99) < pop_pct) && (rob_count[r] + 1 < ROB_PER_RING);
      end

      // Retire the offered record
      if (rob_cq_valid && cq_rob_ready) begin
        void'(robq[rob_cq_ring].pop_front());
        void'(rob_due[rob_cq_ring].pop_front());
        if (rob_cq_discard) discarded[rob_cq_ring]++;
        else retired[rob_cq_ring]++;
        rob_cq_valid <= 1'b0;
      end else if (!rob_cq_valid) begin
        for (int k = 0; k < NUM_RINGS; k++) begin
          int r;
          r = (rr_ring + k) % NUM_RINGS;
          if (!rob_cq_valid && robq[r].size() != 0 && rob_due[r][0] <= cycle
              && (cq_rob_room[r] || ring_state[r] == RING_ERROR)) begin
            job_t job;
            cpl_rec_t rec;
            job = robq[r][0];
            rec = '0;
            rec.status = status_e'(job.desc.tag[3:0]);
            rec.iterations = job.desc.tag[15:8];
            rec.code_id = job.desc.ctrl.code_id;
            rec.tag = job.desc.tag;
            rec.desc_index = job.desc_index;
            rec.ring = job.ring;
            rec.unsat = 16'(job.desc_index * 3);
            rec.bytes_out = job.desc.addr_out[31:0];
            rob_cq_valid <= 1'b1;
            rob_cq_ring <= RING_W'(r);
            rob_cq_rec <= rec;
            rob_cq_discard <= (ring_state[r] == RING_ERROR);
            rr_ring = (r + 1) % NUM_RINGS;
            break;
          end
        end
      end
      for (int r = 0; r < NUM_RINGS; r++) rob_count[r] = robq[r].size();
    end
  end

  // Pool window model

  logic [ENTRY_DATA_W-1:0] pool             [POOL_ENTRIES];
  int                      pool_refuse_addr;

  initial begin
    pool_regs_rsp_valid = 1'b0;
    pool_regs_rsp_rdata = '0;
    pool_regs_rsp_refused = 1'b0;
    pool_regs_rsp_corrected = 1'b0;
    pool_regs_rsp_uncorrectable = 1'b0;
    forever begin
      @(posedge clk);
      pool_regs_rsp_valid <= 1'b0;
      // Answer only requests made out of reset
      if (rst_n === 1'b1 && regs_pool_req_valid && !pool_regs_rsp_valid) begin
        repeat ($urandom_range(1, 6)) @(posedge clk);
        pool_regs_rsp_valid <= 1'b1;
        pool_regs_rsp_refused <= regs_pool_req_write && (int'(regs_pool_req_addr) == pool_refuse_addr);
        pool_regs_rsp_corrected <= !regs_pool_req_write && regs_pool_req_addr[0];
        pool_regs_rsp_uncorrectable <= !regs_pool_req_write && regs_pool_req_addr[1];
        if (regs_pool_req_write && int'(regs_pool_req_addr) != pool_refuse_addr) begin
          pool[regs_pool_req_addr] = regs_pool_req_wdata;
        end
        pool_regs_rsp_rdata <= pool[regs_pool_req_addr];
      end
    end
  end

  // Reset and configuration helpers

  task automatic do_reset();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    for (int r = 0; r < NUM_RINGS; r++) begin
      popped[r] = 0;
      retired[r] = 0;
      discarded[r] = 0;
    end
    cpl_writes.delete();
    mem.delete();
    rst_n <= 1'b1;
  endtask

  task automatic idle_inputs();
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pprot = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    code_regs_busy = 1'b0;
    code_regs_result = CHK_OK;
    code_regs_entry = '0;
    code_regs_done = 1'b0;
    code_regs_valid = 16'h00A5;
    code_regs_info = 32'h0001_0203;
    pool_regs_corrected_count = 16'd7;
    disp_regs_in_service = 4'hF;
    disp_regs_busy = 4'h0;
    disp_regs_fault_counts = 32'h0403_0201;
    disp_regs_core_left = 1'b0;
    ingr_regs_drop = '0;
    for (int d = 0; d < DIRECT_SOURCES; d++) direct_queue[d].delete();
    pulse_valid = '0;
    pulse_event = '0;
    pair_valid = '0;
    pair_event = '0;
    direct_lost = '0;
    rd_error_lo = '0;
    rd_error_hi = '0;
    wr_error_lo = '0;
    wr_error_hi = '0;
    rd_ready_pct = 70;
    rd_beat_pct = 70;
    wr_ready_pct = 70;
    wr_rsp_delay = 4;
    pop_pct = 30;
    rob_latency = 10;
    rob_hold = '0;
    pool_refuse_addr = -1;
  endtask

  // Ring memory layout: descriptors and completion queues never overlap
  function automatic logic [AXI_ADDR_W-1:0] desc_base(input int ring);
    return 48'h1234_0000_0000 + 48'(ring) * 48'h10_0000 + 48'h20;
  endfunction

  // Ring 7's queue sits just below a boundary where the carry out of the
  // low address flips the 16 ones above it
  function automatic logic [AXI_ADDR_W-1:0] cq_base(input int ring);
    if (ring == 7) return 48'h00AB_FFFF_FFE0;
    return 48'h00AB_0000_0000 + 48'(ring) * 48'h10_0000 + 48'hFFE0;
  endfunction

  function automatic descriptor_t make_desc(input int ring, input int index);
    descriptor_t desc;
    desc = '0;
    desc.ctrl.code_id = 4'(index);
    desc.ctrl.max_iter = 8'd10;
    desc.tag = {8'(ring), 8'(index >> 8), 8'(index), 8'(index % 13)};
    desc.addr_out = 64'(48'h5500_0000_0000 + 48'(ring * 65536 + index) * 48'h40);
    return desc;
  endfunction

  // Write descriptors index first to first + count - 1 into a ring of 2^log2 slots
  task automatic post_descriptors(input int ring, input int log2, input int first, input int count);
    for (int i = first; i < first + count; i++) begin
      logic [AXI_ADDR_W-1:0] addr;
      int offset;
      offset = (i & ((1 << log2) - 1)) * DESC_BYTES;
      addr = desc_base(ring) + AXI_ADDR_W'(offset);
      mem[addr>>5] = make_desc(ring, i & 32'hFFFF);
    end
  endtask

  task automatic setup_ring(input int ring, input ring_type_e kind, input int log2,
                            input int cq_log2, input int coalesce = 0);
    logic [AXI_ADDR_W-1:0] base;
    base = desc_base(ring);
    apb_write(ring_reg(ring, RING_DESC_BASE_LO), base[31:0]);
    apb_write(ring_reg(ring, RING_DESC_BASE_HI), 32'(base[47:32]));
    base = cq_base(ring);
    apb_write(ring_reg(ring, RING_CQ_BASE_LO), base[31:0]);
    apb_write(ring_reg(ring, RING_CQ_BASE_HI), 32'(base[47:32]));
    apb_write(ring_reg(ring, RING_CONFIG), 32'(kind) | (32'(log2) << 8) | (32'(cq_log2) << 16));
    apb_write(ring_reg(ring, RING_COALESCE), 32'(coalesce));
  endtask

  task automatic wait_state(input int ring, input ring_state_e state, input int limit = 20000);
    logic [31:0] data;
    int tries;
    tries = 0;
    do begin
      repeat (20) @(posedge clk);
      apb_read(ring_reg(ring, RING_STATUS), data);
      tries++;
    end while (data[2:0] != 3'(state) && tries * 30 < limit);
    check(data[2:0] == 3'(state), $sformatf(
          "ring %0d state %0d, expected %0d", ring, data[2:0], state));
  endtask

  // Check every completion written for a ring against an independent model
  task automatic check_completions(input int ring, input int log2, input int cq_log2,
                                   input int first_tail, input int count, input int first_index);
    int n;
    n = 0;
    foreach (cpl_writes[i]) begin
      logic [AXI_ADDR_W-1:0] offset;
      logic [AXI_DATA_W-1:0] entry;
      int index;
      int desc_index;
      int slot_offset;
      descriptor_t desc;
      offset = cpl_writes[i].addr - cq_base(ring);
      if (cpl_writes[i].addr < cq_base(ring) || offset >= AXI_ADDR_W'(CPL_BYTES << cq_log2))
        continue;
      index = first_tail + n;
      desc_index = (first_index + n) & 32'hFFFF;
      desc = make_desc(ring, desc_index);
      entry = cpl_writes[i].data;
      slot_offset = (index & ((1 << cq_log2) - 1)) * CPL_BYTES;
      check(offset == AXI_ADDR_W'(slot_offset), $sformatf(
            "ring %0d completion %0d at offset %h", ring, n, offset));
      check(entry[31] == (((index >> cq_log2) & 1) == 0), $sformatf(
            "ring %0d completion %0d phase", ring, n));
      check(entry[7:0] == 8'(desc.tag[3:0]), $sformatf("ring %0d completion %0d status", ring, n));
      check(entry[63:32] == desc.tag, $sformatf(
            "ring %0d completion %0d tag %h, expected %h", ring, n, entry[63:32], desc.tag));
      check(entry[79:64] == 16'(desc_index), $sformatf(
            "ring %0d completion %0d index %0d, expected %0d", ring, n, entry[79:64], desc_index));
      check(entry[82:80] == 3'(ring), $sformatf("ring %0d completion %0d ring field", ring, n));
      check(entry[223:192] == desc.addr_out[31:0], $sformatf(
            "ring %0d completion %0d bytes", ring, n));
      check(entry[255:224] == '0, "reserved completion bytes");
      n++;
    end
    check(n == count, $sformatf("ring %0d: %0d completions written, expected %0d", ring, n, count));
  endtask

  // Tests

  task automatic test_reset_values();
    logic [31:0] data;
    begin_test("reset_values");
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    // Drive an access while in reset, it must not complete
    apb_psel   <= 1'b1;
    apb_paddr  <= REG_ID;
    apb_pwrite <= 1'b0;
    @(posedge clk);
    apb_penable <= 1'b1;
    repeat (4) begin
      @(posedge clk);
      check(!apb_pready, "PREADY high in reset");
      check(!cl_dma_rd_req_valid && !cl_dma_wr_req_valid && !cl_dma_wr_valid, "DMA valid in reset");
      check(!irq, "irq high in reset");
    end
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
    rst_n <= 1'b1;
    // Access in the first cycle after reset
    apb_expect(REG_ID, CRN_ID_VALUE);
    apb_expect(REG_VERSION, CRN_VERSION_VALUE);
    apb_expect(REG_CAPABILITY, 32'h0005_1004);
    apb_expect(REG_IRQ_STATUS, 0);
    apb_expect(REG_IRQ_ENABLE, 0);
    apb_expect(REG_CORE_STATUS, 32'h0000_000F);
    apb_expect(REG_FAULT_LIMIT, 4);
    apb_expect(REG_WATCHDOG, 32'h0004_0000);
    apb_expect(REG_CORE_FAULTS, 32'h0403_0201);
    apb_expect(REG_LOG_STATUS, 0);
    apb_expect(REG_STATS_LO, 0);
    apb_expect(REG_CODE_VALID, 32'h00A5);
    apb_expect(REG_CODE_INFO, 32'h0001_0203);
    apb_expect(REG_POOL_STATUS, 32'd7);
    for (int r = 0; r < NUM_RINGS; r++) begin
      for (int o = 0; o <= 'h30; o += 4) apb_expect(ring_reg(r, 6'(o)), 0);
    end
    check(ring_state == '0 && ring_desc_valid == '0 && ring_accepting == '0,
          "ring outputs after reset");
    end_test();
  endtask

  task automatic test_register_access();
    logic [31:0] data;
    bit err;
    begin_test("register_access");
    // Read-write registers keep only their fields
    apb_write(REG_IRQ_ENABLE, '1);
    apb_expect(REG_IRQ_ENABLE, 32'h000F_FFFF);
    apb_write(REG_FAULT_LIMIT, 32'hFFFF_FF09);
    apb_expect(REG_FAULT_LIMIT, 32'h09);
    check(regs_disp_fault_limit == 8'h09, "fault limit output");
    apb_write(REG_WATCHDOG, 32'hAB12_3456);
    apb_expect(REG_WATCHDOG, 32'h0012_3456);
    apb_write(REG_STATS_SEL, 32'h1234_5678);
    apb_expect(REG_STATS_SEL, 32'h78);
    check(regs_stats_sel == 8'h78, "statistics selection output");
    apb_expect(REG_STATS_LO, 32'h7878_7878);
    apb_expect(REG_STATS_HI, 32'h0000_7878);
    apb_write(REG_CODE_GEOM, '1);
    apb_expect(REG_CODE_GEOM, 32'h3FFF_01FF);
    apb_write(REG_CODE_REGION, '1);
    apb_expect(REG_CODE_REGION, 32'h03FF_3FFF);
    apb_write(REG_CODE_WEIGHTS, 32'hDEAD_BEEF);
    apb_expect(REG_CODE_WEIGHTS, 32'hDEAD_BEEF);
    apb_write(REG_CODE_SEL, 32'h1F);
    apb_expect(REG_CODE_SEL, 32'hF);
    check(
        regs_code_stage.code_id == 4'hF && regs_code_stage.z == 9'h1FF
          && regs_code_stage.weights == 32'hDEAD_BEEF,
        "code staging outputs");
    apb_write(ring_reg(3, RING_DESC_BASE_LO), '1);
    apb_expect(ring_reg(3, RING_DESC_BASE_LO), 32'hFFFF_FFE0);
    apb_write(ring_reg(3, RING_DESC_BASE_HI), '1);
    apb_expect(ring_reg(3, RING_DESC_BASE_HI), 32'h0000_FFFF);
    apb_write(ring_reg(3, RING_CONFIG), '1);
    apb_expect(ring_reg(3, RING_CONFIG), 32'h000F_0F03);
    // Enabling a ring with a reserved type or size is refused
    apb_write(ring_reg(3, RING_CONTROL), 32'h1, 1);
    apb_expect(ring_reg(3, RING_STATUS), 0);
    apb_write(ring_reg(3, RING_CONFIG), 32'h000D_0D01);
    apb_write(ring_reg(3, RING_CONTROL), 32'h1, 1);
    apb_write(ring_reg(3, RING_CONFIG), 32'h000F_0F03);
    apb_write(ring_reg(3, RING_COALESCE), 32'h1234_5678);
    apb_expect(ring_reg(3, RING_COALESCE), 32'h1234_5678);
    // Read-only registers ignore writes without error
    apb_write(REG_ID, 32'h0);
    apb_expect(REG_ID, CRN_ID_VALUE);
    apb_write(ring_reg(3, RING_STATUS), '1);
    apb_expect(ring_reg(3, RING_STATUS), 0);
    // Write-only registers read zero
    apb_expect(REG_LOG_POP, 0);
    apb_expect(REG_CORE_CMD, 0);
    // Partial strobes are refused and change nothing
    apb_access(1'b1, REG_FAULT_LIMIT, 32'h33, 4'h1, data, err);
    check(err, "partial strobe write without PSLVERR");
    apb_expect(REG_FAULT_LIMIT, 32'h09);
    // Addresses with no register
    apb_read(16'h000C, data, 1);
    check(data == 0, "unmapped read data");
    apb_read(16'h0FFC, data, 1);
    apb_read(16'h1034, data, 1);
    apb_read(16'h1200, data, 1);
    apb_read(16'h0002, data, 1);
    apb_write(16'h0100, 32'h1, 1);
    // Command pulses
    fork
      apb_write(REG_CORE_CMD, 32'h0000_0A05);
      begin
        @(posedge regs_disp_core_return[0]);
        check(regs_disp_core_return == 4'h5 && regs_disp_core_remove == 4'hA, "CORE_CMD pulse");
      end
    join
    fork
      apb_write(REG_STATS_SNAP, 32'h1);
      begin
        @(posedge regs_stats_snap);
        repeat (2) @(negedge clk);
        check(!regs_stats_snap, "STATS_SNAP pulse of one cycle");
      end
    join
    fork
      apb_write(REG_CODE_COMMIT, 32'h1);
      begin
        @(posedge regs_code_commit);
        check(!regs_code_invalidate, "commit pulse");
      end
    join
    code_regs_busy = 1'b1;
    apb_write(REG_CODE_COMMIT, 32'h1, 1);
    apb_expect(REG_CODE_STATUS, 32'h1);
    code_regs_busy   = 1'b0;
    code_regs_result = CHK_ROW_DEG;
    code_regs_entry  = 10'h123;
    apb_expect(REG_CODE_STATUS, 32'h0123_0060);
    end_test();
  endtask

  task automatic test_pool_window();
    logic [31:0] data;
    begin_test("pool_window");
    apb_write(REG_POOL_ADDR, 32'h8000_0010);
    apb_write(REG_POOL_DATA, 32'hFFAB_CDEF);
    apb_write(REG_POOL_DATA, 32'h0000_0001);
    apb_expect(REG_POOL_ADDR, 32'h8000_0012);
    check(pool[16] == 26'h3AB_CDEF && pool[17] == 26'h1, "pool writes");
    apb_write(REG_POOL_ADDR, 32'h0000_0010);
    apb_expect(REG_POOL_DATA, 32'h03AB_CDEF);
    apb_expect(REG_POOL_ADDR, 32'h0000_0010);
    apb_expect(REG_POOL_STATUS, 32'h0000_0007);
    apb_write(REG_POOL_ADDR, 32'h0000_0013);
    apb_read(REG_POOL_DATA, data);
    apb_expect(REG_POOL_STATUS, 32'h0003_0007);
    pool_refuse_addr = 19;
    apb_write(REG_POOL_DATA, 32'h55, 1);
    pool_refuse_addr = -1;
    end_test();
  endtask

  // One ring through posting, fetching, completion and queue wrap
  task automatic test_ring_basic();
    logic [31:0] data;
    int ring;
    begin_test("ring_basic");
    ring = 2;
    setup_ring(ring, RING_RX_MEM, 3, 2);
    post_descriptors(ring, 3, 0, 8);
    apb_write(ring_reg(ring, RING_PRODUCER), 9, 1);
    // A refused PRODUCER write leaves the index
    apb_expect(ring_reg(ring, RING_PRODUCER), 0);
    apb_write(ring_reg(ring, RING_PRODUCER), 6);
    apb_write(ring_reg(ring, RING_CONTROL), 1);
    apb_expect(ring_reg(ring, RING_STATUS), 32'(RING_RUNNING), 32'h7);
    check(ring_type[ring] == RING_RX_MEM && ring_accepting[ring], "ring outputs while running");
    // Configuration and index writes are refused while running
    apb_write(ring_reg(ring, RING_CONFIG), 32'h0002_0301, 1);
    apb_write(ring_reg(ring, RING_CONSUMER), 0, 1);
    apb_write(ring_reg(ring, RING_CQ_TAIL), 0, 1);
    apb_write(ring_reg(ring, RING_DESC_BASE_LO), 0, 1);
    apb_expect(ring_reg(ring, RING_CONFIG), 32'h0002_0301);
    // Four entries fill the queue, the last two wait for room
    repeat (600) @(posedge clk);
    apb_expect(ring_reg(ring, RING_CONSUMER), 6);
    apb_expect(ring_reg(ring, RING_CQ_TAIL), 4);
    check(!cq_rob_room[ring], "room with a full completion queue");
    apb_write(ring_reg(ring, RING_CQ_HEAD), 3);
    repeat (300) @(posedge clk);
    apb_expect(ring_reg(ring, RING_CQ_TAIL), 6);
    // Post across the ring end
    post_descriptors(ring, 3, 6, 8);
    apb_write(ring_reg(ring, RING_PRODUCER), 14);
    apb_write(ring_reg(ring, RING_CQ_HEAD), 6);
    repeat (800) @(posedge clk);
    apb_expect(ring_reg(ring, RING_CONSUMER), 14);
    apb_expect(ring_reg(ring, RING_CQ_TAIL), 10);
    apb_write(ring_reg(ring, RING_CQ_HEAD), 10);
    repeat (300) @(posedge clk);
    apb_expect(ring_reg(ring, RING_CQ_TAIL), 14);
    check_completions(ring, 3, 2, 0, 14, 0);
    check(popped[ring] == 14 && retired[ring] == 14, "jobs popped and retired");
    // Plain disable stops the ring
    apb_write(ring_reg(ring, RING_CONTROL), 0);
    wait_state(ring, RING_STOPPED);
    apb_write(ring_reg(ring, RING_CONSUMER), 32'hFFFE);
    apb_write(ring_reg(ring, RING_PRODUCER), 32'hFFFE);
    end_test();
  endtask

  // Abort drops prefetched descriptors without consuming them
  // A descriptor counts as posted from the PRODUCER write, before its fetch returns
  task automatic test_desc_posted();
    int ring;
    int early;
    begin_test("desc_posted");
    ring = 3;
    setup_ring(ring, RING_RX_LINE, 3, 3);
    post_descriptors(ring, 3, 0, 4);
    rob_hold[ring] <= 1'b1;
    apb_write(ring_reg(ring, RING_CONTROL), 1);
    repeat (20) @(posedge clk);
    check(!ring_desc_posted[ring] && !ring_desc_valid[ring], "posted with PRODUCER at CONSUMER");

    // Check the posted output ahead of the fetch
    apb_write(ring_reg(ring, RING_PRODUCER), 3);
    early = 0;
    for (int t = 0; t < 500 && !ring_desc_valid[ring]; t++) begin
      @(posedge clk);
      if (ring_desc_posted[ring] && !ring_desc_valid[ring]) early++;
    end
    check(ring_desc_valid[ring] && ring_desc_posted[ring], "descriptor fetched and posted");
    check(early > 0, "no cycle with the descriptor posted and not yet fetched");

    // Check that it falls with the last pop
    rob_hold[ring] <= 1'b0;
    for (int t = 0; t < 2000 && popped[ring] < 3; t++) @(posedge clk);
    repeat (2) @(posedge clk);
    check(popped[ring] == 3 && !ring_desc_posted[ring] && !ring_desc_valid[ring],
          $sformatf("posted after %0d of 3 descriptors were taken", popped[ring]));

    // Check that an abort clears it
    rob_hold[ring] <= 1'b1;
    apb_write(ring_reg(ring, RING_PRODUCER), 4);
    repeat (2) @(posedge clk);
    check(ring_desc_posted[ring], "posted after the fourth PRODUCER write");
    apb_write(ring_reg(ring, RING_CONTROL), 2);
    @(posedge clk);
    check(!ring_desc_posted[ring], "posted while the ring aborts");
    rob_hold[ring] <= 1'b0;
    wait_state(ring, RING_STOPPED);
    end_test();
  endtask

  task automatic test_abort();
    logic [31:0] data;
    int ring;
    begin_test("abort");
    ring = 5;
    setup_ring(ring, RING_TX, 4, 4);
    post_descriptors(ring, 4, 0, 16);
    apb_write(ring_reg(ring, RING_PRODUCER), 16);
    rob_hold[ring] <= 1'b1;
    apb_write(ring_reg(ring, RING_CONTROL), 1);
    repeat (100) @(posedge clk);
    check(ring_desc_valid[ring], "descriptor offered");
    rob_hold[ring] <= 1'b0;
    repeat (40) @(posedge clk);
    rob_hold[ring] <= 1'b1;
    apb_write(ring_reg(ring, RING_CONTROL), 2);
    check(abort_writes_seen > 0, "abort write not seen by the completion monitor");
    @(posedge clk);
    check(ring_aborting[ring] || ring_state[ring] == RING_STOPPED, "aborting output");
    check(!ring_desc_valid[ring] && !ring_accepting[ring], "no offers after abort");
    rob_hold[ring] <= 1'b0;
    wait_state(ring, RING_STOPPED);
    apb_read(ring_reg(ring, RING_CONSUMER), data);
    check(data == 32'(popped[ring]), $sformatf(
          "consumer %0d after abort, %0d popped", data, popped[ring]));
    check(retired[ring] == popped[ring], "every popped job retired");
    repeat (50) @(posedge clk);
    apb_expect(ring_reg(ring, RING_CQ_TAIL), 32'(popped[ring]));
    check_completions(ring, 4, 4, 0, popped[ring], 0);
    // Restart from where it stopped
    apb_write(ring_reg(ring, RING_CONTROL), 1);
    repeat (1500) @(posedge clk);
    apb_expect(ring_reg(ring, RING_CONSUMER), 16);
    apb_expect(ring_reg(ring, RING_CQ_TAIL), 16);
    check_completions(ring, 4, 4, 0, 16, 0);
    end_test();
  endtask

  // Fetch and completion write errors put the ring in ERROR
  task automatic test_dma_errors();
    logic [31:0] data;
    begin_test("dma_errors");
    apb_write(REG_IRQ_ENABLE, 32'h0000_FF00);
    setup_ring(1, RING_RX_LINE, 4, 4);
    post_descriptors(1, 4, 0, 16);
    rd_error_lo = desc_base(1) + 48'(5 * DESC_BYTES);
    rd_error_hi = desc_base(1) + 48'(6 * DESC_BYTES);
    apb_write(ring_reg(1, RING_PRODUCER), 10);
    apb_write(ring_reg(1, RING_CONTROL), 1);
    wait_state(1, RING_STOPPED);
    apb_expect(ring_reg(1, RING_STATUS), 32'h13, 32'h17);
    apb_read(ring_reg(1, RING_CONSUMER), data);
    check(data <= 5, $sformatf("consumer %0d passed the failed descriptor", data));
    apb_expect(REG_IRQ_STATUS, 32'h0000_0200, 32'h0000_FF00);
    check(irq, "irq for ring error");
    apb_write(REG_IRQ_STATUS, 32'h0000_0200);
    apb_expect(REG_IRQ_STATUS, 0, 32'h0000_FF00);
    rd_error_lo = '0;
    rd_error_hi = '0;

    // Completion write error on the third entry
    setup_ring(4, RING_RX_MEM, 4, 4);
    post_descriptors(4, 4, 0, 16);
    wr_error_lo = cq_base(4) + 48'(2 * CPL_BYTES);
    wr_error_hi = cq_base(4) + 48'(3 * CPL_BYTES);
    apb_write(ring_reg(4, RING_PRODUCER), 12);
    apb_write(ring_reg(4, RING_CONTROL), 1);
    wait_state(4, RING_STOPPED);
    apb_expect(ring_reg(4, RING_STATUS), 32'h13, 32'h17);
    apb_read(ring_reg(4, RING_CQ_TAIL), data);
    check(data == 2, $sformatf("tail %0d after a failed completion write", data));
    check(popped[4] == retired[4] + discarded[4], "every popped job retired");
    check(irq, "irq for completion error");
    wr_error_lo = '0;
    wr_error_hi = '0;
    // The ring restarts after software resets its indices
    apb_read(ring_reg(4, RING_CONSUMER), data);
    apb_write(ring_reg(4, RING_CQ_TAIL), data);
    apb_write(ring_reg(4, RING_CQ_HEAD), data);
    apb_write(ring_reg(4, RING_CONTROL), 1);
    repeat (1200) @(posedge clk);
    apb_expect(ring_reg(4, RING_STATUS), 32'h01, 32'h17);
    apb_expect(ring_reg(4, RING_CONSUMER), 12);
    apb_expect(ring_reg(4, RING_CQ_TAIL), 12);
    end_test();
  endtask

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

  // Every ring at once with random sizes and back pressure
  task automatic test_all_rings();
    int log2[NUM_RINGS];
    int cq_log2[NUM_RINGS];
    int total[NUM_RINGS];
    int posted[NUM_RINGS];
    int head[NUM_RINGS];
    int start;
    logic [31:0] data;
    begin_test("all_rings");
    pop_pct = 50;
    rob_latency = 20;
    for (int r = 0; r < NUM_RINGS; r++) begin
      log2[r] = $urandom_range(1, 5);
      cq_log2[r] = $urandom_range(1, 4);
      total[r] = $urandom_range(20, 60);
      posted[r] = 0;
      head[r] = 0;
      setup_ring(r, ring_type_e'(r % 3), log2[r], cq_log2[r]);
      apb_write(ring_reg(r, RING_CONTROL), 1);
    end
    start = cycle;
    while (cycle - start < 60000) begin
      bit busy;
      busy = 0;
      for (int r = 0; r < NUM_RINGS; r++) begin
        int consumer;
        int tail;
        apb_read(ring_reg(r, RING_CONSUMER), data);
        consumer = int'(data);
        apb_read(ring_reg(r, RING_CQ_TAIL), data);
        tail = int'(data);
        // Software consumes completions and posts into free slots
        if (tail != head[r]) begin
          head[r] = tail;
          apb_write(ring_reg(r, RING_CQ_HEAD), 32'(head[r]));
        end
        if (posted[r] < total[r] && posted[r] - consumer < (1 << log2[r])) begin
          int count;
          count = (1 << log2[r]) - (posted[r] - consumer);
          if (count > total[r] - posted[r]) count = total[r] - posted[r];
          count = $urandom_range(1, count);
          post_descriptors(r, log2[r], posted[r], count);
          posted[r] += count;
          apb_write(ring_reg(r, RING_PRODUCER), 32'(posted[r]));
        end
        if (tail != total[r]) busy = 1;
      end
      if (!busy) break;
    end
    for (int r = 0; r < NUM_RINGS; r++) begin
      check(head[r] == total[r], $sformatf("ring %0d: %0d of %0d completions", r, head[r], total[r]
            ));
      check_completions(r, log2[r], cq_log2[r], 0, total[r], 0);
      check(popped[r] == total[r] && retired[r] == total[r], $sformatf("ring %0d job count", r));
    end
    pop_pct = 30;
    rob_latency = 10;
    end_test();
  endtask

  // Abort and restart rings at random under traffic, every descriptor completes once in order
  task automatic test_abort_restart();
    int log2[NUM_RINGS];
    int cq_log2[NUM_RINGS];
    int total[NUM_RINGS];
    int posted[NUM_RINGS];
    int head[NUM_RINGS];
    int aborts;
    int start;
    logic [31:0] data;
    begin_test("abort_restart");
    pop_pct = 40;
    rob_latency = 30;
    rd_beat_pct = 40;
    aborts = 0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      log2[r] = $urandom_range(1, 4);
      cq_log2[r] = $urandom_range(2, 5);
      total[r] = $urandom_range(30, 80);
      posted[r] = 0;
      head[r] = 0;
      setup_ring(r, ring_type_e'(r % 3), log2[r], cq_log2[r]);
      apb_write(ring_reg(r, RING_CONTROL), 1);
    end
    start = cycle;
    while (cycle - start < 150000) begin
      bit busy;
      busy = 0;
      for (int r = 0; r < NUM_RINGS; r++) begin
        int consumer;
        int tail;
        apb_read(ring_reg(r, RING_STATUS), data);
        // Restart a stopped ring where it left off
        if (data[2:0] == 3'(RING_STOPPED)) apb_write(ring_reg(r, RING_CONTROL), 1);
        else if (data[2:0] == 3'(RING_RUNNING) && $urandom_range(99) < 3) begin
          apb_write(ring_reg(r, RING_CONTROL), ($urandom_range(1) == 1) ? 2 : 0);
          aborts++;
        end
        apb_read(ring_reg(r, RING_CONSUMER), data);
        consumer = int'(data);
        apb_read(ring_reg(r, RING_CQ_TAIL), data);
        tail = int'(data);
        if (tail != head[r]) begin
          head[r] = tail;
          apb_write(ring_reg(r, RING_CQ_HEAD), 32'(head[r]));
        end
        if (posted[r] < total[r] && posted[r] - consumer < (1 << log2[r])) begin
          int count;
          count = (1 << log2[r]) - (posted[r] - consumer);
          if (count > total[r] - posted[r]) count = total[r] - posted[r];
          count = $urandom_range(1, count);
          post_descriptors(r, log2[r], posted[r], count);
          posted[r] += count;
          apb_write(ring_reg(r, RING_PRODUCER), 32'(posted[r]));
        end
        if (tail != total[r]) busy = 1;
      end
      if (!busy) break;
    end
    $display("  %0d aborts and disables in %0d cycles", aborts, cycle - start);
    check(aborts > 0, "no ring was aborted");
    for (int r = 0; r < NUM_RINGS; r++) begin
      check(head[r] == total[r], $sformatf("ring %0d: %0d of %0d completions", r, head[r], total[r]
            ));
      check_completions(r, log2[r], cq_log2[r], 0, total[r], 0);
      check(popped[r] == total[r] && retired[r] == total[r], $sformatf(
            "ring %0d: %0d popped, %0d retired, %0d expected", r, popped[r], retired[r], total[r]));
    end
    pop_pct = 30;
    rob_latency = 10;
    rd_beat_pct = 70;
    end_test();
  endtask

  // Indices wrap at 2^16 with the largest ring and queue
  task automatic test_index_wrap();
    int start_index;
    int total;
    int posted;
    int done;
    int log2;
    int cq_log2;
    logic [31:0] data;
    begin_test("index_wrap");
    for (int pass = 0; pass < 2; pass++) begin
      log2 = (pass == 0) ? 3 : 12;
      cq_log2 = (pass == 0) ? 2 : 12;
      start_index = 65535 - 5 - pass * 20;
      total = 40 + pass * 20;
      if (pass == 1) begin
        apb_write(ring_reg(6, RING_CONTROL), 0);
        wait_state(6, RING_STOPPED);
        cpl_writes.delete();
      end
      setup_ring(6, RING_RX_MEM, log2, cq_log2);
      apb_write(ring_reg(6, RING_CONSUMER), 32'(start_index));
      apb_write(ring_reg(6, RING_PRODUCER), 32'(start_index));
      apb_write(ring_reg(6, RING_CQ_TAIL), 32'(start_index));
      apb_write(ring_reg(6, RING_CQ_HEAD), 32'(start_index));
      apb_write(ring_reg(6, RING_CONTROL), 1);
      // Count posted, consumed and completed descriptors from the start index
      posted = 0;
      done   = 0;
      for (int step = 0; step < 400 && done != total; step++) begin
        int consumed;
        int tail;
        apb_read(ring_reg(6, RING_CONSUMER), data);
        consumed = int'((data - 32'(start_index)) & 32'hFFFF);
        apb_read(ring_reg(6, RING_CQ_TAIL), data);
        tail = int'((data - 32'(start_index)) & 32'hFFFF);
        if (tail != done) begin
          done = tail;
          apb_write(ring_reg(6, RING_CQ_HEAD), 32'((start_index + done) & 32'hFFFF));
        end
        if (posted < total && posted - consumed < (1 << log2)) begin
          int count;
          count = (1 << log2) - (posted - consumed);
          if (count > total - posted) count = total - posted;
          post_descriptors(6, log2, start_index + posted, count);
          posted += count;
          apb_write(ring_reg(6, RING_PRODUCER), 32'((start_index + posted) & 32'hFFFF));
        end
        repeat (30) @(posedge clk);
      end
      check(done == total, $sformatf("pass %0d: %0d of %0d completions", pass, done, total));
      check_completions(6, log2, cq_log2, start_index, total, start_index);
    end
    end_test();
  endtask

  // Reset in mid-traffic, then an access in the first cycle after it
  task automatic test_reset_traffic();
    begin_test("reset_in_traffic");
    setup_ring(7, RING_RX_MEM, 5, 5);
    post_descriptors(7, 5, 0, 32);
    apb_write(ring_reg(7, RING_PRODUCER), 32);
    apb_write(ring_reg(7, RING_CONTROL), 1);
    repeat (137) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    check(!apb_pready && !cl_dma_rd_req_valid && !cl_dma_wr_req_valid && !irq, "outputs in reset");
    rst_n <= 1'b1;
    for (int r = 0; r < NUM_RINGS; r++) begin
      popped[r] = 0;
      retired[r] = 0;
      discarded[r] = 0;
    end
    cpl_writes.delete();
    apb_expect(ring_reg(7, RING_STATUS), 0);
    apb_expect(ring_reg(7, RING_CONSUMER), 0);
    apb_expect(ring_reg(7, RING_CQ_TAIL), 0);
    check(ring_desc_valid == '0, "offers after reset");
    end_test();
  endtask

  initial begin
    int seed;
    string only_test;
    tests_passed = 0;
    tests_failed = 0;
    cycle = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    idle_inputs();
    if (!$value$plusargs("test=%s", only_test)) only_test = "";
    if (only_test == "" || only_test == "reset_values") begin
      do_reset();
      test_reset_values();
    end
    if (only_test == "" || only_test == "register_access") begin
      do_reset();
      test_register_access();
    end
    if (only_test == "" || only_test == "pool_window") begin
      do_reset();
      test_pool_window();
    end
    if (only_test == "" || only_test == "ring_basic") begin
      do_reset();
      test_ring_basic();
    end
    if (only_test == "" || only_test == "desc_posted") begin
      do_reset();
      test_desc_posted();
    end
    if (only_test == "" || only_test == "abort") begin
      do_reset();
      test_abort();
    end
    if (only_test == "" || only_test == "dma_errors") begin
      do_reset();
      test_dma_errors();
    end
    if (only_test == "" || only_test == "interrupts") begin
      do_reset();
      test_interrupts();
    end
    if (only_test == "" || only_test == "fault_log") begin
      do_reset();
      test_fault_log();
    end
    if (only_test == "" || only_test == "log_stamps") begin
      do_reset();
      test_log_stamps();
    end
    if (only_test == "" || only_test == "abort_stopping") begin
      do_reset();
      test_abort_stopping();
    end
    if (only_test == "" || only_test == "log_hold_pairs") begin
      do_reset();
      test_log_hold_pairs();
    end
    if (only_test == "" || only_test == "all_rings") begin
      do_reset();
      test_all_rings();
    end
    if (only_test == "" || only_test == "index_wrap") begin
      do_reset();
      test_index_wrap();
    end
    if (only_test == "" || only_test == "abort_restart") begin
      do_reset();
      test_abort_restart();
    end
    if (only_test == "" || only_test == "reset_traffic") begin
      do_reset();
      test_reset_traffic();
    end
    if (tests_passed + tests_failed == 0) begin
      $display("FAIL no test named %s", only_test);
      tests_failed++;
    end
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    $finish;
  end

  initial begin
    #(2 * TIMEOUT * 10);
    $display("FAIL timeout");
    $display("%0d passed, %0d failed", tests_passed, tests_failed + 1);
    $finish;
  end

endmodule
