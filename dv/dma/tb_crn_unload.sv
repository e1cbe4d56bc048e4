// Unload unit testbench

module tb_crn_unload;
  import crn_pkg::*;

  localparam int NUM_CORES = NUM_CORES_MAX;
  localparam int CASE_TIMEOUT = 20000;
  localparam int MAX_BEATS = 512;
  localparam int RATE_LIMIT = 140;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = ~clk;

  // Assert reset before the first edge so that flops start in reset
  initial #0.5 rst_n = 1'b0;

  logic                                         disp_unld_valid;
  logic                                         unld_disp_ready;
  unld_job_t                                    disp_unld_job;
  logic                                         disp_unld_kill;
  logic                                         unld_disp_kill_ready;
  logic         [    CORE_W-1:0]                disp_unld_kill_core;
  logic         [CHAN_SEL_W-1:0]                disp_unld_kill_buffer;
  logic                                         unld_disp_killed;
  logic         [    CORE_W-1:0]                unld_disp_killed_core;
  logic         [CHAN_SEL_W-1:0]                unld_disp_killed_buffer;
  logic         [ NUM_CORES-1:0]                unld_core_start;
  logic         [ NUM_CORES-1:0]                core_unld_valid;
  logic         [ NUM_CORES-1:0]                unld_core_ready;
  logic         [ NUM_CORES-1:0][    COL_W-1:0] core_unld_col;
  logic         [ NUM_CORES-1:0][LANES_MAX-1:0] core_unld_dec;
  logic         [ NUM_CORES-1:0][LANES_MAX-1:0] core_unld_hard;
  logic         [ NUM_CORES-1:0][LANES_MAX-1:0] core_unld_erase;
  logic         [ NUM_CORES-1:0]                core_disp_unld_done;
  logic         [ NUM_CORES-1:0]                core_disp_unld_fault;
  mem_id_e                                      core_disp_unld_mem      [NUM_CORES];
  logic         [ NUM_CORES-1:0][         15:0] core_disp_unld_addr;
  logic         [ NUM_CORES-1:0]                unld_core_release;
  logic                                         unld_dma_wr_req_valid;
  logic                                         dma_unld_wr_req_ready;
  dma_req_t                                     unld_dma_wr_req;
  logic                                         unld_dma_wr_valid;
  logic                                         dma_unld_wr_ready;
  logic         [AXI_DATA_W-1:0]                unld_dma_wr_data;
  logic                                         dma_unld_wr_rsp_valid;
  logic                                         dma_unld_wr_rsp_error;
  logic                                         unld_rob_valid;
  logic         [ROB_ADDR_W-1:0]                unld_rob_index;
  cpl_rec_t                                     unld_rob_rec;
  logic                                         rob_unld_ready;
  logic                                         unld_disp_done;
  logic         [    CORE_W-1:0]                unld_disp_core;
  logic                                         unld_log_valid;
  fault_event_t                                 unld_log_event;
  logic                                         log_unld_ready;
  logic                                         unld_log_lost;

  crn_unload #(
      .NUM_CORES(NUM_CORES)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .disp_unld_valid        (disp_unld_valid),
      .unld_disp_ready        (unld_disp_ready),
      .disp_unld_job          (disp_unld_job),
      .disp_unld_kill         (disp_unld_kill),
      .unld_disp_kill_ready   (unld_disp_kill_ready),
      .disp_unld_kill_core    (disp_unld_kill_core),
      .disp_unld_kill_buffer  (disp_unld_kill_buffer),
      .unld_disp_killed       (unld_disp_killed),
      .unld_disp_killed_core  (unld_disp_killed_core),
      .unld_disp_killed_buffer(unld_disp_killed_buffer),
      .unld_core_start        (unld_core_start),
      .core_unld_valid        (core_unld_valid),
      .unld_core_ready        (unld_core_ready),
      .core_unld_col          (core_unld_col),
      .core_unld_dec          (core_unld_dec),
      .core_unld_hard         (core_unld_hard),
      .core_unld_erase        (core_unld_erase),
      .core_disp_unld_done    (core_disp_unld_done),
      .core_disp_unld_fault   (core_disp_unld_fault),
      .core_disp_unld_mem     (core_disp_unld_mem),
      .core_disp_unld_addr    (core_disp_unld_addr),
      .unld_core_release      (unld_core_release),
      .unld_dma_wr_req_valid  (unld_dma_wr_req_valid),
      .dma_unld_wr_req_ready  (dma_unld_wr_req_ready),
      .unld_dma_wr_req        (unld_dma_wr_req),
      .unld_dma_wr_valid      (unld_dma_wr_valid),
      .dma_unld_wr_ready      (dma_unld_wr_ready),
      .unld_dma_wr_data       (unld_dma_wr_data),
      .dma_unld_wr_rsp_valid  (dma_unld_wr_rsp_valid),
      .dma_unld_wr_rsp_error  (dma_unld_wr_rsp_error),
      .dma_unld_wr_rsp_ecc    (1'b0),
      .unld_rob_valid         (unld_rob_valid),
      .unld_rob_index         (unld_rob_index),
      .unld_rob_rec           (unld_rob_rec),
      .rob_unld_ready         (rob_unld_ready),
      .unld_disp_done         (unld_disp_done),
      .unld_disp_core         (unld_disp_core),
      .unld_log_valid         (unld_log_valid),
      .unld_log_event         (unld_log_event),
      .log_unld_ready         (log_unld_ready),
      .unld_log_lost          (unld_log_lost)
  );

  // Current case
  int z, nb, mb, shorten, puncture, crc_en, whole, save, converged, iterations, unsat;
  int fault, wr_error, core, exp_status, exp_crc_present, exp_crc_match;
  int exp_corrected, exp_erasures, exp_bytes, exp_out_beats, exp_save_beats;
  logic [31:0] tag;
  logic [LANES_MAX-1:0] col_dec[COL_MAX];
  logic [LANES_MAX-1:0] col_hard[COL_MAX];
  logic [LANES_MAX-1:0] col_erase[COL_MAX];
  logic [AXI_DATA_W-1:0] exp_out[MAX_BEATS];
  logic [AXI_DATA_W-1:0] exp_save[MAX_BEATS];

  // What the memory side saw
  dma_req_t requests[$];
  logic [AXI_DATA_W-1:0] beats_seen[$];
  int rsp_delay[$];
  int beats_owed = 0;
  int responses_sent = 0;
  bit record_seen = 0;
  bit release_seen = 0;
  bit done_seen = 0;
  int case_errors = 0;
  int passes = 0;
  int start_cycle = 0;
  int last_beat_cycle = 0;
  int cycle = 0;
  int case_index = 0;
  bit full_rate = 0;
  // Odd cases stall the write path in runs of cycles, so that the output queue fills while the
  // packing pipeline still holds columns and the save pass owes the erase beat of a column
  bit slow_write = 0;
  int write_stall = 0;

  // Kill points: none, a random cycle, the parity sweep, the save pass, the write answers
  typedef enum int {
    KILL_NONE,
    KILL_RANDOM,
    KILL_SWEEP,
    KILL_SAVE,
    KILL_ANSWERS
  } kill_mode_e;

  kill_mode_e kill_mode = KILL_NONE;

  // Output queue flips: none, one bit, or two bits of one slice of a queued word
  typedef enum int {
    FLIP_NONE,
    FLIP_SINGLE,
    FLIP_DOUBLE
  } flip_mode_e;

  localparam int QUEUE_SLICE_W = 72;
  localparam int FLIP_WAIT = 2000;

  fault_event_t log_events[$];
  int status_expected = 0;
  int log_lost = 0;
  bit hold_write = 0;
  bit flips_done = 0;
  bit killed_seen = 0;
  bit kill_at_record = 0;
  bit stop_stream = 0;
  int kills_done = 0;
  int kills_ignored = 0;
  int kill_filter = -1;
  int only_case = -1;

  // Handshakes are sampled at the rising edge, and the testbench drives its
  // inputs at the falling edge
  int col_next = 0;
  bit streaming = 0;
  int done_countdown = -1;
  bit col_taken = 0;
  bit start_seen = 0;
  int answered = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      col_taken  = core_unld_valid[core] && unld_core_ready[core];
      start_seen = unld_core_start[core] != 1'b0;
      if (unld_dma_wr_req_valid && dma_unld_wr_req_ready) begin
        requests.push_back(unld_dma_wr_req);
        beats_owed += int'(unld_dma_wr_req.beats);
      end
      if (unld_dma_wr_valid && dma_unld_wr_ready) begin
        beats_seen.push_back(unld_dma_wr_data);
        if (beats_seen.size() == exp_out_beats) last_beat_cycle = cycle;
      end
      if (unld_rob_valid && rob_unld_ready) begin
        record_seen = 1;
        if (rsp_delay.size() != 0 || answered != requests.size()) begin
          $display("ERROR record written before every write was answered");
          case_errors++;
        end
        check_record();
      end
      // A kill is ignored only from the cycle the record is taken
      if (disp_unld_kill && unld_rob_valid && rob_unld_ready) kill_at_record = 1;
      if (unld_disp_killed) begin
        killed_seen = 1;
        if (rsp_delay.size() != 0 || answered != requests.size()) begin
          $display("ERROR kill ended before every write was answered");
          case_errors++;
        end
      end
      if (unld_core_release != '0) begin
        release_seen = 1;
        stop_stream  = 1;
        // A core holds an offered column until it is taken
        if (core_unld_valid[core] && !unld_core_ready[core]) begin
          $display("ERROR case %0d core released with column %0d offered and not taken",
                   case_index, core_unld_col[core]);
          case_errors++;
        end
        if (streaming || done_countdown >= 0) begin
          $display("ERROR case %0d core released before the done pulse of pass %0d", case_index,
                   passes);
          case_errors++;
        end
        if (unld_core_release != NUM_CORES'(1 << core)) begin
          $display("ERROR release %b for core %0d", unld_core_release, core);
          case_errors++;
        end
      end
      if (unld_log_valid && log_unld_ready) log_events.push_back(unld_log_event);
      if (unld_log_lost) log_lost++;
      if (unld_disp_done) begin
        done_seen = 1;
        if (int'(unld_disp_core) != core) begin
          $display("ERROR done for core %0d, expected %0d", unld_disp_core, core);
          case_errors++;
        end
      end
    end
  end

  // Core model: stream the columns after every start pulse, hold an offered column until it is
  // taken, and pulse done after the last column of each pass
  bit col_held = 0;

  always @(negedge clk) begin
    core_disp_unld_done  = '0;
    core_disp_unld_fault = '0;
    if (rst_n) begin
      col_held = core_unld_valid[core] && !col_taken;
      if (streaming && col_taken) begin
        col_next++;
        if (col_next == nb) begin
          streaming = 0;
          // A long sweep leaves room to kill inside it
          if (passes == 1) done_countdown = (kill_mode == KILL_SWEEP) ? 40 : $urandom_range(6);
          else done_countdown = $urandom_range(3);
        end
      end
      // A released core stops its unload
      if (stop_stream) begin
        streaming = 0;
        done_countdown = -1;
        stop_stream = 0;
      end
      col_taken = 0;
      if (start_seen) begin
        if (streaming) begin
          $display("ERROR start pulse while columns are streaming");
          case_errors++;
        end
        passes++;
        streaming = 1;
        col_next  = 0;
        if (passes == 1) start_cycle = cycle;
      end
      start_seen = 0;
      if (done_countdown == 0) begin
        core_disp_unld_done[core]  = 1'b1;
        core_disp_unld_fault[core] = fault != 0;
      end
      if (done_countdown >= 0) done_countdown--;
      if (!(col_held && streaming)) core_unld_valid = '0;
      if (streaming && !col_held && (full_rate || $urandom_range(9) != 0)) begin
        core_unld_valid[core] = 1'b1;
        core_unld_col[core]   = COL_W'(col_next);
        core_unld_dec[core]   = col_dec[col_next];
        core_unld_hard[core]  = col_hard[col_next];
        core_unld_erase[core] = col_erase[col_next];
      end
    end
  end

  // Write client model: delayed answers and random readies
  always @(negedge clk) begin
    if (rst_n) begin
      // Queue an answer when a request's last beat is in
      if (answered < requests.size()) begin
        int need;
        need = 0;
        for (int r = 0; r <= answered; r++) need += int'(requests[r].beats);
        if (beats_seen.size() >= need) begin
          rsp_delay.push_back($urandom_range(60, 5));
          answered++;
        end
      end
      dma_unld_wr_rsp_valid = 1'b0;
      dma_unld_wr_rsp_error = 1'b0;
      if (rsp_delay.size() > 0) begin
        if (rsp_delay[0] == 0) begin
          void'(rsp_delay.pop_front());
          dma_unld_wr_rsp_valid = 1'b1;
          dma_unld_wr_rsp_error = (wr_error != 0) && (responses_sent == 0);
          responses_sent++;
        end else begin
          rsp_delay[0]--;
        end
      end
      dma_unld_wr_req_ready = $urandom_range(3) != 0;
      if (hold_write) begin
        dma_unld_wr_ready = 1'b0;
      end else if (slow_write) begin
        if (write_stall > 0) begin
          dma_unld_wr_ready = 1'b0;
          write_stall--;
        end else if ($urandom_range(3) == 0) begin
          dma_unld_wr_ready = 1'b0;
          write_stall = $urandom_range(24, 4);
        end else begin
          dma_unld_wr_ready = 1'b1;
        end
      end else begin
        dma_unld_wr_ready = full_rate || $urandom_range(5) != 0;
      end
      rob_unld_ready = $urandom_range(2) != 0;
      log_unld_ready = $urandom_range(1) != 0;
    end
  end

  function automatic void expect_field(input string name, input longint got, input longint want);
    if (got != want) begin
      $display("ERROR case %0d %s %0d expected %0d", case_index, name, got, want);
      case_errors++;
    end
  endfunction

  function automatic void check_record();
    expect_field("status", longint'(unld_rob_rec.status), exp_status);
    expect_field("crc_present", longint'(unld_rob_rec.crc_present), exp_crc_present);
    expect_field("crc_match", longint'(unld_rob_rec.crc_match), exp_crc_match);
    expect_field("corrected", longint'(unld_rob_rec.corrected), exp_corrected);
    expect_field("erasures", longint'(unld_rob_rec.erasures), exp_erasures);
    expect_field("bytes_out", longint'(unld_rob_rec.bytes_out), exp_bytes);
    expect_field("iterations", longint'(unld_rob_rec.iterations), iterations);
    expect_field("unsat", longint'(unld_rob_rec.unsat), unsat);
    expect_field("converged", longint'(unld_rob_rec.converged), converged);
    expect_field("tag", longint'(unld_rob_rec.tag), longint'(tag));
    expect_field("core", longint'(unld_rob_rec.core), core);
    expect_field("desc_index", longint'(unld_rob_rec.desc_index), case_index);
    expect_field("ring", longint'(unld_rob_rec.ring), case_index % NUM_RINGS);
    expect_field("rob_index", longint'(unld_rob_index), case_index % ROB_RECORDS);
    expect_field("retried", longint'(unld_rob_rec.retried), case_index % 2);
    expect_field("code_id", longint'(unld_rob_rec.code_id), case_index % NUM_CODES);
  endfunction

  // Compare what reached memory with the expected images
  task automatic check_memory(input logic [AXI_ADDR_W-1:0] addr_out,
                              input logic [AXI_ADDR_W-1:0] addr_save, input int untrusted);
    int want_requests;
    int errors;
    int save_request;
    // An empty output is not requested
    want_requests = int'(exp_out_beats > 0) + int'(exp_save_beats > 0);
    save_request  = int'(exp_out_beats > 0);
    if (requests.size() != want_requests) begin
      $display("ERROR case %0d made %0d write requests, expected %0d", case_index, requests.size(),
               want_requests);
      case_errors++;
      return;
    end
    if (exp_out_beats > 0) begin
      expect_field("output address", longint'(requests[0].addr), longint'(addr_out));
      expect_field("output beats", longint'(requests[0].beats), exp_out_beats);
    end
    if (exp_save_beats > 0) begin
      expect_field("save address", longint'(requests[save_request].addr), longint'(addr_save));
      expect_field("save beats", longint'(requests[save_request].beats), exp_save_beats);
    end
    expect_field("beats written", beats_seen.size(), exp_out_beats + exp_save_beats);
    errors = 0;
    for (int b = 0; b < beats_seen.size(); b++) begin
      logic [AXI_DATA_W-1:0] want;
      want = (b < exp_out_beats) ? exp_out[b] : exp_save[b-exp_out_beats];
      if (b != untrusted && beats_seen[b] !== want) begin
        if (errors < 3)
          $display(
              "ERROR case %0d beat %0d\n  got  %h\n  want %h", case_index, b, beats_seen[b], want
          );
        errors++;
      end
    end
    if (errors != 0) case_errors++;
  endtask

  // Pulse the kill at the chosen point, then check that the job ended cleanly
  task automatic run_kill(input kill_mode_e mode, inout int passed, inout int failed);
    int waited;
    int owed;
    int kill_pass;
    int kill_column;
    string outcome;
    waited = 0;
    case (mode)
      KILL_RANDOM: repeat ($urandom_range(nb + 10)) @(negedge clk);
      KILL_SWEEP: begin
        while (!(passes >= 1 && !streaming && done_countdown > 2) && !record_seen &&
               waited < CASE_TIMEOUT) begin
          @(negedge clk);
          waited++;
        end
        repeat ($urandom_range(done_countdown - 1)) @(negedge clk);
      end
      KILL_SAVE: begin
        while (!(passes == 2 && streaming) && !record_seen && waited < CASE_TIMEOUT) begin
          @(negedge clk);
          waited++;
        end
        repeat ($urandom_range(nb)) @(negedge clk);
      end
      default: begin
        while (beats_seen.size() < exp_out_beats + exp_save_beats && waited < CASE_TIMEOUT) begin
          @(negedge clk);
          waited++;
        end
      end
    endcase
    kill_pass = passes;
    kill_column = col_next;

    // Name another buffer of the core first, which must not end the job
    disp_unld_kill_core = disp_unld_job.core;
    disp_unld_kill_buffer = disp_unld_job.buffer ^ CHAN_SEL_W'(1);
    disp_unld_kill = 1'b1;
    @(negedge clk);
    if (unld_disp_kill_ready !== 1'b1) begin
      $display("ERROR case %0d kill not taken", case_index);
      case_errors++;
    end
    disp_unld_kill_buffer = disp_unld_job.buffer;
    @(negedge clk);
    disp_unld_kill = 1'b0;

    // Wait for the kill to end the job, or for the record of a job already done
    waited = 0;
    while (!killed_seen && !(record_seen && done_seen) && waited < CASE_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    owed = 0;
    foreach (requests[r]) owed += int'(requests[r].beats);
    if (killed_seen) begin
      kills_done++;
      if (record_seen || done_seen) begin
        $display("ERROR case %0d wrote a record after its kill", case_index);
        case_errors++;
      end
      if (!release_seen) begin
        $display("ERROR case %0d kill did not release the core", case_index);
        case_errors++;
      end
      if (beats_seen.size() != owed) begin
        $display("ERROR case %0d kill left %0d beats for %0d requested", case_index,
                 beats_seen.size(), owed);
        case_errors++;
      end
    end else if (record_seen && done_seen) begin
      kills_ignored++;
      if (!kill_at_record) begin
        $display("ERROR case %0d kill in pass %0d ignored before the record was taken", case_index,
                 kill_pass);
        case_errors++;
      end
      check_memory(disp_unld_job.job.desc.addr_out[AXI_ADDR_W-1:0],
                   disp_unld_job.job.desc.addr_save[AXI_ADDR_W-1:0], -1);
    end else begin
      $display("ERROR case %0d neither killed nor done", case_index);
      case_errors++;
    end

    // The unit takes the next job at once
    repeat (2) @(negedge clk);
    if (!unld_disp_ready) begin
      $display("ERROR case %0d unit not ready after the kill", case_index);
      case_errors++;
    end
    if (case_errors == 0) begin
      passed++;
      outcome = killed_seen ? "job ended" : "record already written";
      $display("PASS case %0d: kill at point %0d (%s) in pass %0d at column %0d of %0d, %s",
               case_index, int'(mode), mode.name(), kill_pass, kill_column, nb, outcome);
    end else begin
      failed++;
      $display("FAIL case %0d: killed at point %0d (%s)", case_index, int'(mode), mode.name());
    end
  endtask

  // Hold the write client until words wait in the queue RAM, then flip the oldest of them
  task automatic flip_queued_word(input flip_mode_e flip, output int beat, output int address);
    int ids[$];
    int waited;
    int slice;
    int bits[2];
    beat = -1;
    address = -1;
    crn_macro_pkg::find_wrappers("u_dut.u_out_ram", ids);
    if (ids.size() != 1) begin
      $display("ERROR case %0d no single queue RAM in the wrapper registry (%0d found)",
               case_index, ids.size());
      case_errors++;
      return;
    end
    hold_write = 1;
    waited = 0;
    while (u_dut.u_queue.ram_count_q < 2 && waited < FLIP_WAIT) begin
      @(negedge clk);
      waited++;
    end
    repeat (2) @(negedge clk);
    if (u_dut.u_queue.ram_count_q < 2) begin
      $display("ERROR case %0d queue RAM never held two words", case_index);
      case_errors++;
      hold_write = 0;
      return;
    end
    address = int'(u_dut.u_queue.rd_ptr_q);
    beat = beats_seen.size() + int'(u_dut.u_queue.stage_count_q);
    slice = $urandom_range(3);
    bits[0] = slice * QUEUE_SLICE_W + $urandom_range(QUEUE_SLICE_W - 1);
    bits[1] = slice * QUEUE_SLICE_W +
        (bits[0] % QUEUE_SLICE_W + 1 + $urandom_range(QUEUE_SLICE_W - 2)) % QUEUE_SLICE_W;
    for (int f = 0; f < ((flip == FLIP_DOUBLE) ? 2 : 1); f++) begin
      bit flops;
      int id;
      int word;
      if (!crn_macro_pkg::request_flip(ids[0], address, bits[f], flops, id, word)) begin
        $display("ERROR case %0d no storage for bit %0d of queue word %0d", case_index, bits[f],
                 address);
        case_errors++;
      end
      @(negedge clk);
      crn_macro_pkg::clear_flip();
    end
    hold_write = 0;
  endtask

  // One record for a flipped word, none otherwise
  task automatic check_queue_log(input flip_mode_e flip, input int address);
    int want;
    want = (flip == FLIP_NONE) ? 0 : 1;
    expect_field("queue log records", log_events.size(), want);
    expect_field("queue log lost", log_lost, 0);
    if (want == 0 || log_events.size() != 1) return;
    expect_field("queue log kind", longint'(log_events[0].kind),
                 (flip == FLIP_DOUBLE) ? longint'(FK_RAM_UNCORR) : longint'(FK_RAM_CORRECTED));
    expect_field("queue log source", longint'(log_events[0].source), 6);
    expect_field("queue log address", longint'(log_events[0].addr), address);
    expect_field("queue log ring", longint'(log_events[0].ring), case_index % NUM_RINGS);
    expect_field("queue log desc_index", longint'(log_events[0].desc_index), case_index);
  endtask

  function automatic string flip_label(input flip_mode_e flip, input int beat, input int address);
    if (flip == FLIP_NONE) return "";
    return $sformatf(
        ", %s flip of beat %0d in queue word %0d",
        (flip == FLIP_DOUBLE) ? "double" : "single",
        beat,
        address
    );
  endfunction

  // Run the current case, with a flip of a queued word if asked
  task automatic run_case(input flip_mode_e flip, inout int passed, inout int failed);
    int waited;
    int flip_beat;
    int flip_addr;
    logic [AXI_ADDR_W-1:0] addr_out;
    logic [AXI_ADDR_W-1:0] addr_save;

    flip_beat = -1;
    flip_addr = -1;
    status_expected = exp_status;
    // An uncorrectable queue word ends the job ECC_ERROR
    if (flip == FLIP_DOUBLE) exp_status = int'(ST_ECC_ERROR);

    // Start the job
    log_events.delete();
    log_lost = 0;
    requests.delete();
    beats_seen.delete();
    rsp_delay.delete();
    answered = 0;
    responses_sent = 0;
    record_seen = 0;
    release_seen = 0;
    done_seen = 0;
    killed_seen = 0;
    kill_at_record = 0;
    stop_stream = 0;
    case_errors = 0;
    passes = 0;
    streaming = 0;
    done_countdown = -1;
    addr_out = 48'h0010_0000_0000 + AXI_ADDR_W'(case_index) * 48'h1_0000;
    addr_save = 48'h0020_0000_0000 + AXI_ADDR_W'(case_index) * 48'h1_0000;
    disp_unld_job = '0;
    disp_unld_job.core = CORE_W'(core);
    disp_unld_job.buffer = CHAN_SEL_W'(case_index % 3);
    disp_unld_job.rob_index = ROB_ADDR_W'(case_index % ROB_RECORDS);
    disp_unld_job.retried = case_index % 2 != 0;
    disp_unld_job.job.kind = JOB_MEM;
    disp_unld_job.job.ring = RING_W'(case_index % NUM_RINGS);
    disp_unld_job.job.desc_index = RING_IDX_W'(case_index);
    disp_unld_job.job.desc.tag = tag;
    disp_unld_job.job.desc.addr_out = 64'(addr_out);
    disp_unld_job.job.desc.addr_save = 64'(addr_save);
    disp_unld_job.job.desc.ctrl.whole_codeword = whole != 0;
    disp_unld_job.job.desc.ctrl.save_on_fail = save != 0;
    disp_unld_job.code.code_id = CODE_ID_W'(case_index % NUM_CODES);
    disp_unld_job.code.generation = GEN_W'(case_index);
    disp_unld_job.code.z = Z_W'(z);
    disp_unld_job.code.n_b = NB_W'(nb);
    disp_unld_job.code.m_b = MB_W'(mb);
    disp_unld_job.code.shorten = POS_W'(shorten);
    disp_unld_job.code.puncture = POS_W'(puncture);
    disp_unld_job.code.crc_en = crc_en != 0;
    disp_unld_job.result.iterations = ITER_W'(iterations);
    disp_unld_job.result.converged = converged != 0;
    disp_unld_job.result.unsat = UNSAT_W'(unsat);
    full_rate = case_index == 0 && flip == FLIP_NONE;
    slow_write = case_index % 2 == 1;
    write_stall = 0;

    disp_unld_valid = 1'b1;
    waited = 0;
    while (!unld_disp_ready && waited < CASE_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    if (!unld_disp_ready) begin
      $display("FAIL case %0d: unload never ready for a job within %0d cycles", case_index,
               CASE_TIMEOUT);
      failed++;
    end
    @(negedge clk);
    disp_unld_valid = 1'b0;

    if (kill_mode != KILL_NONE) begin
      run_kill(kill_mode, passed, failed);
      exp_status = status_expected;
      return;
    end

    if (flip != FLIP_NONE) flip_queued_word(flip, flip_beat, flip_addr);

    // Wait for the record
    waited = 0;
    while (!(record_seen && done_seen) && waited < CASE_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    if (!record_seen || !done_seen || !release_seen) begin
      $display("ERROR case %0d timed out (record %0d, release %0d, done %0d)", case_index,
               record_seen, release_seen, done_seen);
      case_errors++;
    end
    check_memory(addr_out, addr_save, flip == FLIP_DOUBLE ? flip_beat : -1);
    check_queue_log(flip, flip_addr);
    // The first case runs with the core and the write path at full rate
    if (case_index == 0 && flip == FLIP_NONE) begin
      if (nb == COL_MAX && z == LANES_MAX && last_beat_cycle - start_cycle <= RATE_LIMIT) begin
        passed++;
        $display(
            "PASS unload_rate: %0d columns at Z=%0d in %0d cycles from start to last output beat, limit %0d",
            nb, z, last_beat_cycle - start_cycle, RATE_LIMIT);
      end else begin
        failed++;
        $display(
            "FAIL unload_rate: %0d columns at Z=%0d in %0d cycles from start to last output beat, limit %0d",
            nb, z, last_beat_cycle - start_cycle, RATE_LIMIT);
      end
    end
    full_rate = 0;

    if (case_errors == 0) begin
      passed++;
      $display(
          "PASS case %0d: Z=%0d n_b=%0d S=%0d P=%0d crc=%0d whole=%0d status=%0d save=%0d beats%s",
          case_index, z, nb, shorten, puncture, crc_en, whole, exp_status, exp_save_beats,
          flip_label(flip, flip_beat, flip_addr));
    end else begin
      failed++;
      $display("FAIL case %0d: Z=%0d n_b=%0d S=%0d P=%0d crc=%0d whole=%0d%s", case_index, z, nb,
               shorten, puncture, crc_en, whole, flip_label(flip, flip_beat, flip_addr));
    end
    exp_status = status_expected;
  endtask

  initial begin
    string path;
    int file;
    int count;
    int passed;
    int failed;

    void'($urandom(32'h0b10ad));
    passed = 0;
    failed = 0;
    disp_unld_valid = 1'b0;
    disp_unld_kill = 1'b0;
    disp_unld_kill_core = '0;
    disp_unld_kill_buffer = '0;
    disp_unld_job = '0;
    core_unld_valid = '0;
    core_unld_col = '0;
    core_unld_dec = '0;
    core_unld_hard = '0;
    core_unld_erase = '0;
    core_disp_unld_done = '0;
    core_disp_unld_fault = '0;
    core_disp_unld_addr = '0;
    for (int c = 0; c < NUM_CORES; c++) core_disp_unld_mem[c] = MEM_ACC;
    dma_unld_wr_req_ready = 1'b0;
    dma_unld_wr_ready = 1'b0;
    dma_unld_wr_rsp_valid = 1'b0;
    dma_unld_wr_rsp_error = 1'b0;
    rob_unld_ready = 1'b0;
    log_unld_ready = 1'b0;
    core = 0;

    if (!$value$plusargs("vectors=%s", path)) path = "unload_vectors.txt";
    if ($value$plusargs("only=%d", only_case)) $display("Running case %0d only", only_case);
    if ($value$plusargs("kill=%d", kill_filter))
      $display("Running only the cases killed at point %0d", kill_filter);
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("FAIL tb_crn_unload: cannot open %s", path);
      $finish;
    end
    void'($fscanf(file, "%d\n", count));
    $display("Running %0d unload cases from %s", count, path);

    repeat (4) @(negedge clk);
    if (unld_disp_ready || unld_dma_wr_req_valid || unld_dma_wr_valid || unld_rob_valid) begin
      $display("FAIL reset_quiet: a valid or ready is high in reset");
      failed++;
    end else begin
      $display("PASS reset_quiet");
      passed++;
    end
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (case_index = 0; case_index < count; case_index++) begin
      // Read the case
      if ($fscanf(
              file,
              "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
              z,
              nb,
              mb,
              shorten,
              puncture,
              crc_en,
              whole,
              save,
              converged,
              iterations,
              unsat,
              fault,
              wr_error,
              core,
              tag
          ) != 15) begin
        $display("FAIL vector file ends early at case %0d", case_index);
        failed++;
        break;
      end
      for (int c = 0; c < nb; c++)
      void'($fscanf(file, "%h %h %h\n", col_dec[c], col_hard[c], col_erase[c]));
      void'($fscanf(
          file,
          "%d %d %d %d %d %d %d %d\n",
          exp_status,
          exp_crc_present,
          exp_crc_match,
          exp_corrected,
          exp_erasures,
          exp_bytes,
          exp_out_beats,
          exp_save_beats
      ));
      for (int b = 0; b < exp_out_beats; b++) void'($fscanf(file, "%h\n", exp_out[b]));
      for (int b = 0; b < exp_save_beats; b++) void'($fscanf(file, "%h\n", exp_save[b]));

      if (only_case >= 0 && case_index != only_case) continue;

      // Kill every third case at a point picked from the case number
      kill_mode = KILL_NONE;
      if (case_index % 3 == 2) kill_mode = kill_mode_e'(1 + (case_index / 3) % 4);
      if (kill_mode == KILL_SAVE && exp_save_beats == 0) kill_mode = KILL_RANDOM;
      if (kill_filter >= 0 && int'(kill_mode) != kill_filter) continue;
      run_case(FLIP_NONE, passed, failed);

      // Flip a queued word in the first long case without a kill or a write error, with the same
      // expected beats and record apart from what the flip changes
      if (!flips_done && kill_filter < 0 && kill_mode == KILL_NONE && wr_error == 0 &&
          exp_out_beats >= 8) begin
        flips_done = 1;
        repeat ($urandom_range(5)) @(negedge clk);
        run_case(FLIP_SINGLE, passed, failed);
        repeat ($urandom_range(5)) @(negedge clk);
        run_case(FLIP_DOUBLE, passed, failed);
      end
      repeat ($urandom_range(5)) @(negedge clk);
    end

    $display("%0d kills ended jobs, %0d came too late and the record was written", kills_done,
             kills_ignored);
    if (kill_filter < 0 && only_case < 0 && !flips_done) begin
      $display("FAIL no case long enough for the output queue flips");
      failed++;
    end
    if (kill_filter < 0 && only_case < 0 && kills_done == 0) begin
      $display("FAIL no job was killed");
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) $display("PASS tb_crn_unload");
    else $display("FAIL tb_crn_unload");
    $finish;
  end

endmodule

bind crn_unload crn_unload_chk #(.NUM_CORES(NUM_CORES)) u_chk (.*);
