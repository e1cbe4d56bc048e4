// Core starts, faults and service state

module crn_disp_cores
  import crn_pkg::*;
  import crn_disp_pkg::*;
#(
    parameter  int NUM_CORES = 4,
    localparam int SLOTS     = CHAN_BUFS + 1
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_RINGS-1:0] ring_aborting,

    // Buffer table
    input buf_state_e   [NUM_CORES-1:0][SLOTS-1:0]                 buf_state_q,
    input job_t         [NUM_CORES-1:0][SLOTS-1:0]                 buf_job_q,
    input code_params_t [NUM_CORES-1:0][SLOTS-1:0]                 buf_code_q,
    input logic         [NUM_CORES-1:0][SLOTS-1:0][ROB_ADDR_W-1:0] buf_rob_index_q,
    input logic         [NUM_CORES-1:0][SLOTS-1:0]                 buf_retried_q,
    input logic         [NUM_CORES-1:0][SLOTS-1:0]                 buf_first_q,
    input logic         [NUM_CORES-1:0]                            core_older_q,

    // Cores
    output logic         [NUM_CORES-1:0]       disp_core_start_valid,
    input  logic         [NUM_CORES-1:0]       core_disp_start_ready,
    output core_job_t    [NUM_CORES-1:0]       disp_core_job,
    input  logic         [NUM_CORES-1:0]       core_disp_done_valid,
    input  core_result_t [NUM_CORES-1:0]       core_disp_result,
    input  logic         [NUM_CORES-1:0]       core_disp_unld_done,
    input  logic         [NUM_CORES-1:0]       core_disp_unld_fault,
    input  mem_id_e      [NUM_CORES-1:0]       core_disp_unld_mem,
    input  logic         [NUM_CORES-1:0][15:0] core_disp_unld_addr,
    output logic         [NUM_CORES-1:0]       disp_core_kill,

    // Decode ends for the buffer table
    output logic [NUM_CORES-1:0]                 core_start,
    output logic [NUM_CORES-1:0][CHAN_SEL_W-1:0] core_start_buffer,
    output logic [NUM_CORES-1:0]                 core_end,
    output logic [NUM_CORES-1:0]                 core_end_unload,
    output logic [NUM_CORES-1:0]                 core_end_fault,
    output logic [NUM_CORES-1:0]                 core_end_code_ecc,
    output logic [NUM_CORES-1:0]                 core_end_abort,
    output logic [NUM_CORES-1:0]                 core_in_service_q,

    // Line frame admission
    output logic disp_ingr_in_service,

    // Unload kill
    output logic                  disp_unld_kill,
    input  logic                  unld_disp_kill_ready,
    output logic [    CORE_W-1:0] disp_unld_kill_core,
    output logic [CHAN_SEL_W-1:0] disp_unld_kill_buffer,
    input  logic                  unld_disp_killed,
    input  logic [    CORE_W-1:0] unld_disp_killed_core,
    input  logic [CHAN_SEL_W-1:0] unld_disp_killed_buffer,
    output logic                  unld_killed,
    output logic                  unld_killed_fault,
    output logic [    CORE_W-1:0] unld_killed_core,
    output logic [CHAN_SEL_W-1:0] unld_killed_buffer,

    // Register side
    input  logic [NUM_CORES_MAX-1:0] regs_disp_core_return,
    input  logic [NUM_CORES_MAX-1:0] regs_disp_core_remove,
    output logic [NUM_CORES_MAX-1:0] disp_regs_in_service,
    output logic [NUM_CORES_MAX-1:0] disp_regs_busy,
    output logic [             31:0] disp_regs_fault_counts,
    output logic                     disp_regs_core_left,
    output logic [    NUM_CORES-1:0] disp_stats_fault,
    input  logic [              7:0] regs_disp_fault_limit,
    input  logic [             23:0] regs_disp_watchdog,

    // Fault log
    output logic         disp_log_valid,
    output fault_event_t disp_log_event,
    input  logic         log_disp_ready
);

  logic         [NUM_CORES-1:0][           7:0] core_faults_q;
  logic         [NUM_CORES-1:0]                 core_kill_abort;
  logic         [NUM_CORES-1:0]                 core_kill_wdog;
  logic         [NUM_CORES-1:0]                 core_wdog_expired;
  logic         [NUM_CORES-1:0]                 core_fault_event;
  logic         [NUM_CORES-1:0]                 core_unld_fault;
  logic         [NUM_CORES-1:0]                 core_done_fault;
  logic         [NUM_CORES-1:0]                 core_start_hold;
  logic         [NUM_CORES-1:0]                 core_limit_hit;
  logic         [NUM_CORES-1:0][           7:0] core_faults_next;
  logic         [NUM_CORES-1:0]                 core_limit_next;
  logic         [NUM_CORES-1:0]                 core_limit_next_q;
  logic         [NUM_CORES-1:0]                 core_leaving;
  logic         [NUM_CORES-1:0]                 log_pending_q;
  fault_event_t [NUM_CORES-1:0]                 log_event_q;
  logic         [NUM_CORES-1:0]                 log_pick;
  logic         [NUM_CORES-1:0][CHAN_SEL_W-1:0] core_running_buf_q;
  logic         [NUM_CORES-1:0][ NUM_RINGS-1:0] core_running_ring_q;
  logic         [NUM_CORES-1:0]                 core_running_abort;

  // Unload kills, one entry per core
  kill_state_e  [NUM_CORES-1:0]                 kill_state_q;
  logic         [NUM_CORES-1:0]                 kill_fault_q;
  logic         [NUM_CORES-1:0][CHAN_SEL_W-1:0] kill_buffer_q;
  logic         [NUM_CORES-1:0]                 kill_need;
  logic         [NUM_CORES-1:0]                 kill_load;
  logic         [NUM_CORES-1:0]                 kill_asking;
  logic         [NUM_CORES-1:0][CHAN_SEL_W-1:0] kill_buffer;
  logic         [NUM_CORES-1:0]                 kill_over;
  logic         [NUM_CORES-1:0]                 kill_pick;
  logic         [NUM_CORES-1:0]                 kill_shown_q;
  logic                                         kill_take;

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    logic [SLOTS-1:0] startable;
    logic [SLOTS-1:0] first;
    logic [CHAN_SEL_W-1:0] run;

    // Start a loaded frame on an idle core, copies first, then the older frame.
    // The choice reads registers only, because the job goes straight to a
    // port. A frame can therefore start in the first cycle of its ring's abort,
    // or in the cycle it turns loaded while the ring aborts, and the abort kill
    // below ends that decode in the next cycle with ABORTED.
    for (genvar s = 0; s < SLOTS; s++) begin : g_startable
      assign startable[s] = buf_state_q[c][s] == BUF_LOADED && core_in_service_q[c];
      assign first[s] = startable[s] && buf_first_q[c][s];
    end

    always_comb begin
      if (first[CHAN_SPARE]) core_start_buffer[c] = CHAN_SPARE;
      else if (first[0]) core_start_buffer[c] = CHAN_SEL_W'(0);
      else if (first[1]) core_start_buffer[c] = CHAN_SEL_W'(1);
      else if (startable[1:0] == 2'b11) core_start_buffer[c] = CHAN_SEL_W'(core_older_q[c]);
      else if (startable[0]) core_start_buffer[c] = CHAN_SEL_W'(0);
      else core_start_buffer[c] = CHAN_SEL_W'(1);
    end

    // Hold the start of a core that leaves service now, because its faulted
    // decode ends in the same cycle that it turns idle. The watchdog kills
    // only a running core, which is never ready for a start, so the hold
    // leaves that kill out and ring_aborting stays off the start path.
    assign core_start_hold[c] = regs_disp_core_remove[c] || (core_limit_next_q[c] &&
        (core_done_fault[c] || core_unld_fault[c]));
    assign core_start[c] = core_disp_start_ready[c] && startable != '0 && !core_start_hold[c];
    assign disp_core_start_valid[c] = core_start[c];

    always_comb begin
      disp_core_job[c]            = '0;
      disp_core_job[c].rob_index  = buf_rob_index_q[c][core_start_buffer[c]];
      disp_core_job[c].buffer     = core_start_buffer[c];
      disp_core_job[c].max_iter   = buf_job_q[c][core_start_buffer[c]].desc.ctrl.max_iter;
      disp_core_job[c].early_term = buf_job_q[c][core_start_buffer[c]].desc.ctrl.early_term;
      disp_core_job[c].code       = buf_code_q[c][core_start_buffer[c]];
    end

    // Keep the ring of the running buffer one-hot, so that an abort reaches
    // the kills through an AND-OR rather than a select of the buffer's job
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        core_running_buf_q[c]  <= '0;
        core_running_ring_q[c] <= '0;
      end else if (core_start[c]) begin
        core_running_buf_q[c]  <= core_start_buffer[c];
        core_running_ring_q[c] <= NUM_RINGS'(1) << buf_job_q[c][core_start_buffer[c]].ring;
      end
    end

    assign core_running_abort[c] = (ring_aborting & core_running_ring_q[c]) != '0;

    // Stop a decode on abort or watchdog expiry, unless it finishes now
    assign run = core_running_buf_q[c];
    assign core_kill_abort[c] = buf_state_q[c][run] == BUF_DECODING &&
        core_running_abort[c] && !core_disp_done_valid[c];
    assign core_kill_wdog[c] = core_wdog_expired[c] && !core_disp_done_valid[c] &&
        !core_kill_abort[c];
    assign disp_core_kill[c] = core_kill_abort[c] || core_kill_wdog[c];

    crn_watchdog u_watchdog (
        .clk              (clk),
        .rst_n            (rst_n),
        .disp_wdog_start  (core_start[c]),
        .disp_wdog_stop   (core_disp_done_valid[c] || core_kill_abort[c]),
        .regs_wdog_limit  (regs_disp_watchdog),
        .wdog_disp_expired(core_wdog_expired[c])
    );

    // Report how the decode ended
    assign core_end[c] = core_disp_done_valid[c] || disp_core_kill[c];
    assign core_end_abort[c] = core_kill_abort[c];
    assign core_end_fault[c] = core_kill_wdog[c] ||
        (core_disp_done_valid[c] && core_disp_result[c].fault);
    assign core_end_code_ecc[c] = core_disp_done_valid[c] && core_disp_result[c].fault &&
        core_disp_result[c].code_ecc;
    assign core_end_unload[c] = core_disp_done_valid[c] && !core_disp_result[c].fault;

    // Count faults of the core itself
    assign core_unld_fault[c] = core_disp_unld_done[c] && core_disp_unld_fault[c];
    assign core_done_fault[c] = core_disp_done_valid[c] && core_disp_result[c].fault &&
        !core_disp_result[c].code_ecc;
    assign core_fault_event[c] = core_kill_wdog[c] || core_done_fault[c] || core_unld_fault[c];
    assign core_faults_next[c] = core_faults_q[c] +
        8'(core_fault_event[c] && core_faults_q[c] != 8'hFF);

    // Decide one cycle ahead whether the next fault reaches the limit, so that
    // the start hold sees a flop and the fault event only. A write of
    // FAULT_LIMIT therefore reaches the compare one cycle after the register.
    assign core_limit_next[c] = regs_disp_fault_limit != '0 &&
        core_faults_next[c] != 8'hFF && core_faults_next[c] + 1'b1 >= regs_disp_fault_limit;
    assign core_limit_hit[c] = core_fault_event[c] && core_limit_next_q[c];
    assign core_leaving[c] = core_limit_hit[c] || regs_disp_core_remove[c];
  end

  // Service state and fault counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_in_service_q <= '1;
      core_faults_q     <= '0;
      core_limit_next_q <= '0;
    end else begin
      core_faults_q     <= core_faults_next;
      core_limit_next_q <= core_limit_next;
      for (int c = 0; c < NUM_CORES; c++) begin
        if (regs_disp_core_remove[c] || core_limit_hit[c]) begin
          core_in_service_q[c] <= 1'b0;
        end else if (regs_disp_core_return[c]) begin
          core_in_service_q[c] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    disp_regs_in_service   = '0;
    disp_regs_busy         = '0;
    disp_regs_fault_counts = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      disp_regs_in_service[c] = core_in_service_q[c];
      disp_regs_busy[c] = !core_disp_start_ready[c];
      disp_regs_fault_counts[8*c+:8] = core_faults_q[c];
    end
  end

  assign disp_regs_core_left = (core_leaving & core_in_service_q) != '0;
  assign disp_ingr_in_service = core_in_service_q != '0;
  assign disp_stats_fault = core_fault_event;

  // Ask for a kill of an unload that faults or whose ring aborts, in the cycle of the fault
  // pulse so that the kill comes before the record. A core asks again for a new unload while
  // an older kill still waits for its buffer to leave BUF_UNLOADING.
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_kill
    logic [CHAN_SEL_W-1:0] run;

    assign run = core_running_buf_q[c];
    assign kill_need[c] = buf_state_q[c][run] == BUF_UNLOADING &&
        (core_unld_fault[c] || core_running_abort[c]);
    assign kill_load[c] = kill_need[c] && (kill_state_q[c] == KILL_IDLE ||
        (kill_state_q[c] == KILL_SENT && run != kill_buffer_q[c]));
    assign kill_asking[c] = kill_load[c] || kill_state_q[c] == KILL_ASK;

    // Offer the running buffer unless an older kill waits, which equals the
    // loaded buffer whenever the core asks and keeps the abort off this port
    assign kill_buffer[c] = kill_state_q[c] == KILL_ASK ? kill_buffer_q[c] : run;

    assign kill_over[c] = (unld_disp_killed && unld_disp_killed_core == CORE_W'(c)) ||
        buf_state_q[c][kill_buffer_q[c]] != BUF_UNLOADING;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        kill_state_q[c] <= KILL_IDLE;
      end else if (kill_load[c]) begin
        kill_state_q[c] <= (kill_take && kill_pick[c]) ? KILL_SENT : KILL_ASK;
      end else begin
        case (kill_state_q[c])
          KILL_ASK:  if (kill_take && kill_pick[c]) kill_state_q[c] <= KILL_SENT;
          KILL_SENT: if (kill_over[c]) kill_state_q[c] <= KILL_IDLE;
          default:   kill_state_q[c] <= KILL_IDLE;
        endcase
      end
    end

    always_ff @(posedge clk) begin
      if (kill_load[c]) begin
        kill_fault_q[c]  <= core_unld_fault[c];
        kill_buffer_q[c] <= run;
      end else if (kill_state_q[c] == KILL_ASK && core_unld_fault[c]) begin
        kill_fault_q[c] <= 1'b1;
      end
    end
  end

  // Offer the lowest asking core, and hold the offer until the unload takes it
  always_comb begin
    kill_pick = kill_shown_q;
    if (kill_shown_q == '0) begin
      for (int c = NUM_CORES - 1; c >= 0; c--) begin
        if (kill_asking[c]) kill_pick = NUM_CORES'(1) << c;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) kill_shown_q <= '0;
    else if (disp_unld_kill && !unld_disp_kill_ready) kill_shown_q <= kill_pick;
    else kill_shown_q <= '0;
  end

  always_comb begin
    disp_unld_kill_core   = '0;
    disp_unld_kill_buffer = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (kill_pick[c]) begin
        disp_unld_kill_core   = CORE_W'(c);
        disp_unld_kill_buffer = kill_buffer[c];
      end
    end
  end

  assign disp_unld_kill = kill_pick != '0;
  assign kill_take = disp_unld_kill && unld_disp_kill_ready;

  // Pass the end of a killed unload to the buffer table
  always_comb begin
    unld_killed       = 1'b0;
    unld_killed_fault = 1'b0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (unld_disp_killed_core == CORE_W'(c) && kill_state_q[c] == KILL_SENT &&
          kill_buffer_q[c] == unld_disp_killed_buffer) begin
        unld_killed       = unld_disp_killed;
        unld_killed_fault = kill_fault_q[c];
      end
    end
  end

  assign unld_killed_core   = unld_disp_killed_core;
  assign unld_killed_buffer = unld_disp_killed_buffer;

  // Log core faults, lower core first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_pending_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (core_fault_event[c]) log_pending_q[c] <= 1'b1;
        else if (log_pick[c] && log_disp_ready) log_pending_q[c] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (core_fault_event[c]) begin
        log_event_q[c].core         <= CORE_W'(c);
        log_event_q[c].ring         <= buf_job_q[c][core_running_buf_q[c]].ring;
        log_event_q[c].desc_index   <= buf_job_q[c][core_running_buf_q[c]].desc_index;
        log_event_q[c].repeat_fault <= buf_retried_q[c][core_running_buf_q[c]];
        if (core_kill_wdog[c]) begin
          log_event_q[c].kind   <= FK_WATCHDOG;
          log_event_q[c].source <= MEM_ACC;
          log_event_q[c].addr   <= '0;
        end else if (core_disp_done_valid[c]) begin
          log_event_q[c].kind   <= FK_PARITY;
          log_event_q[c].source <= core_disp_result[c].fault_mem;
          log_event_q[c].addr   <= core_disp_result[c].fault_addr;
        end else begin
          log_event_q[c].kind   <= FK_PARITY;
          log_event_q[c].source <= core_disp_unld_mem[c];
          log_event_q[c].addr   <= core_disp_unld_addr[c];
        end
      end
    end
  end

  always_comb begin
    log_pick = '0;
    for (int c = NUM_CORES - 1; c >= 0; c--) begin
      if (log_pending_q[c]) log_pick = NUM_CORES'(1) << c;
    end
    disp_log_event = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (log_pick[c]) disp_log_event = log_event_q[c];
    end
  end

  assign disp_log_valid = log_pending_q != '0;

endmodule
