// Dispatcher fault recovery testbench

module tb_crn_recovery;
  import crn_pkg::*;
  import crn_disp_pkg::*;

  localparam int NC = 4;
  localparam int SLOTS = CHAN_BUFS + 1;
  localparam int MAX_JOBS = 32;
  localparam int UNLOAD_CYCLES = 20;
  localparam int SAVE_CYCLES = 30;
  localparam int KILL_CYCLES = 6;
  localparam int TEST_CYCLES = 40_000;
  localparam logic [GEN_W-1:0] GEN = GEN_W'(1);

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Test knobs
  string       test_name;
  int          errors;
  int          n_b;
  int          dec_cycles      [MAX_JOBS];
  int          faults_planned  [MAX_JOBS];
  int          attempts        [MAX_JOBS];
  int          info_faults     [MAX_JOBS];
  int          save_faults     [MAX_JOBS];
  logic        save_job        [MAX_JOBS];
  logic [7:0]  fault_limit;
  logic [23:0] watchdog;
  logic [NUM_CORES_MAX-1:0] core_remove;
  logic [NUM_CORES_MAX-1:0] core_return;
  logic        abort;
  int          fill_delay;
  int          job_ring        [MAX_JOBS];

  // Scoreboard
  int          done_count      [MAX_JOBS];
  status_e     done_status     [MAX_JOBS];
  logic        done_retried    [MAX_JOBS];
  int          done_core       [MAX_JOBS];
  int          first_core      [MAX_JOBS];
  int          spare_beats;
  int          log_events;
  int          log_repeats;
  int          copy_jobs;
  int          kills;
  int          unload_passes   [MAX_JOBS];
  fault_event_t last_event;

  // Cycle watchdog over each whole test
  longint      cycle;
  longint      test_start;

  always @(posedge clk) begin
    cycle++;
    if (cycle - test_start > longint'(2 * TEST_CYCLES)) begin
      $display("%s: cycle watchdog at cycle %0d", test_name, cycle);
      $display("FAIL recovery_%s (cycle watchdog)", test_name);
      $finish;
    end
  end

  // Dispatcher ports
  logic         [NUM_RINGS-1:0]                 ring_aborting;
  logic         [NUM_RINGS-1:0]                 disp_ring_pop;
  logic         [NUM_RINGS-1:0]                 disp_rob_alloc;
  logic                                         disp_rob_valid;
  logic                                         rob_disp_ready;
  logic         [ROB_ADDR_W-1:0]                disp_rob_index;
  cpl_rec_t                                     disp_rob_rec;
  logic                                         rob_fill_done;
  logic         [ROB_ADDR_W-1:0]                rob_fill_index;
  logic         [ CODE_ID_W-1:0]                disp_code_lookup_id;
  code_params_t                                 code_params;
  logic                                         disp_code_job_start;
  logic         [ CODE_ID_W-1:0]                disp_code_job_id;
  logic         [     GEN_W-1:0]                disp_code_job_gen;
  logic                                         ingr_disp_req_valid;
  job_t                                         ingr_disp_req_job;
  logic                                         disp_ingr_rsp_valid;
  status_e                                      disp_ingr_rsp_status;
  code_params_t                                 disp_ingr_rsp_code;
  logic         [    CORE_W-1:0]                disp_ingr_rsp_core;
  logic         [CHAN_SEL_W-1:0]                disp_ingr_rsp_buffer;
  logic                                         ingr_disp_loaded;
  logic                                         disp_ingr_in_service;
  logic                                         ingr_disp_load_valid;
  logic                                         disp_ingr_load_ready;
  load_beat_t                                   ingr_disp_load_beat;
  logic         [NC-1:0]                        disp_core_load_valid;
  load_beat_t                                   disp_core_load_beat;
  logic         [NC-1:0]                        copy_core_rd_valid;
  logic         [CHAN_SEL_W-1:0]                copy_core_rd_buffer;
  logic         [COL_W-1:0]                     copy_core_rd_col;
  col_word_t    [NC-1:0]                        core_copy_rd_word;
  logic                                         disp_dma_rd_req_valid;
  dma_req_t                                     disp_dma_rd_req;
  logic                                         disp_dma_rd_ready;
  logic         [NC-1:0]                        disp_core_start_valid;
  logic         [NC-1:0]                        core_disp_start_ready;
  core_job_t    [NC-1:0]                        disp_core_job;
  logic         [NC-1:0]                        core_disp_done_valid;
  core_result_t [NC-1:0]                        core_disp_result;
  logic         [NC-1:0]                        core_disp_unld_done;
  logic         [NC-1:0]                        core_disp_unld_fault;
  logic                                         unld_disp_killed;
  logic         [    CORE_W-1:0]                unld_disp_killed_core;
  logic         [CHAN_SEL_W-1:0]                unld_disp_killed_buffer;
  logic                                         unld_disp_kill_ready;
  logic         [    CORE_W-1:0]                disp_unld_kill_core;
  logic         [CHAN_SEL_W-1:0]                disp_unld_kill_buffer;
  logic         [NC-1:0]                        disp_core_kill;
  logic                                         disp_unld_valid;
  logic                                         unld_disp_ready;
  unld_job_t                                    disp_unld_job;
  logic                                         disp_unld_kill;
  logic         [NUM_CORES_MAX-1:0]             disp_regs_in_service;
  logic         [NUM_CORES_MAX-1:0]             disp_regs_busy;
  logic         [             31:0]             disp_regs_fault_counts;
  logic                                         disp_regs_core_left;
  logic         [NC-1:0]                        disp_stats_fault;
  logic                                         disp_log_valid;
  fault_event_t                                 disp_log_event;
  logic [NC-1:0][SLOTS-1:0][RING_W-1:0]          disp_log_ring;
  logic [NC-1:0][SLOTS-1:0][RING_IDX_W-1:0]      disp_log_desc_index;
  logic         [    RING_W-1:0]                disp_log_copy_ring;
  logic         [RING_IDX_W-1:0]                disp_log_copy_desc_index;
  logic                                         unused;

  assign unused = ^{disp_log_ring, disp_log_desc_index, disp_ring_pop, disp_rob_alloc, disp_code_job_start, disp_code_job_id,
                    disp_code_job_gen, disp_ingr_rsp_code, disp_dma_rd_req_valid,
                    disp_dma_rd_req, disp_dma_rd_ready, disp_regs_busy, disp_regs_core_left,
                    disp_stats_fault, disp_code_lookup_id, disp_rob_rec.core};

  assign ring_aborting = {{(NUM_RINGS - 1) {1'b0}}, abort};

  always_comb begin
    code_params            = '0;
    code_params.generation = GEN;
    code_params.z          = Z_W'(16);
    code_params.n_b        = NB_W'(n_b);
    code_params.m_b        = MB_W'(3);
  end

  crn_dispatch #(
      .NUM_CORES(NC)
  ) u_dispatch (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ring_desc_valid       ('0),
      .ring_desc_job         ('0),
      .disp_ring_pop         (disp_ring_pop),
      .ring_type             ('0),
      .ring_accepting        ('1),
      .ring_aborting         (ring_aborting),
      .rob_free              ('1),
      .rob_tail_slot         ('0),
      .disp_rob_alloc        (disp_rob_alloc),
      .disp_rob_valid        (disp_rob_valid),
      .rob_disp_ready        (rob_disp_ready),
      .disp_rob_index        (disp_rob_index),
      .disp_rob_rec          (disp_rob_rec),
      .rob_fill_done         (rob_fill_done),
      .rob_fill_index        (rob_fill_index),
      .disp_code_lookup_id   (disp_code_lookup_id),
      .code_disp_valid       (1'b1),
      .code_disp_params      (code_params),
      .disp_code_job_start   (disp_code_job_start),
      .disp_code_job_id      (disp_code_job_id),
      .disp_code_job_gen     (disp_code_job_gen),
      .ingr_disp_req_valid   (ingr_disp_req_valid),
      .ingr_disp_req_job     (ingr_disp_req_job),
      .disp_ingr_rsp_valid   (disp_ingr_rsp_valid),
      .disp_ingr_rsp_status  (disp_ingr_rsp_status),
      .disp_ingr_rsp_code    (disp_ingr_rsp_code),
      .disp_ingr_rsp_core    (disp_ingr_rsp_core),
      .disp_ingr_rsp_buffer  (disp_ingr_rsp_buffer),
      .ingr_disp_loaded      (ingr_disp_loaded),
      .ingr_disp_loaded_error(1'b0),
      .ingr_disp_loaded_ecc  (1'b0),
      .disp_ingr_in_service  (disp_ingr_in_service),
      .ingr_disp_load_valid  (ingr_disp_load_valid),
      .disp_ingr_load_ready  (disp_ingr_load_ready),
      .ingr_disp_load_beat   (ingr_disp_load_beat),
      .disp_core_load_valid  (disp_core_load_valid),
      .disp_core_load_beat   (disp_core_load_beat),
      .copy_core_rd_valid    (copy_core_rd_valid),
      .copy_core_rd_buffer   (copy_core_rd_buffer),
      .copy_core_rd_col      (copy_core_rd_col),
      .core_copy_rd_word     (core_copy_rd_word),
      .disp_dma_rd_req_valid (disp_dma_rd_req_valid),
      .dma_disp_rd_req_ready (1'b0),
      .disp_dma_rd_req       (disp_dma_rd_req),
      .dma_disp_rd_valid     (1'b0),
      .disp_dma_rd_ready     (disp_dma_rd_ready),
      .dma_disp_rd_data      ('0),
      .disp_core_start_valid (disp_core_start_valid),
      .core_disp_start_ready (core_disp_start_ready),
      .disp_core_job         (disp_core_job),
      .core_disp_done_valid  (core_disp_done_valid),
      .core_disp_result      (core_disp_result),
      .core_disp_unld_done   (core_disp_unld_done),
      .core_disp_unld_fault  (core_disp_unld_fault),
      .core_disp_unld_mem    ('{default: MEM_ACC}),
      .core_disp_unld_addr   ('0),
      .disp_core_kill        (disp_core_kill),
      .disp_unld_valid       (disp_unld_valid),
      .unld_disp_ready       (unld_disp_ready),
      .disp_unld_job         (disp_unld_job),
      .disp_unld_kill        (disp_unld_kill),
      .unld_disp_kill_ready  (unld_disp_kill_ready),
      .disp_unld_kill_core   (disp_unld_kill_core),
      .disp_unld_kill_buffer (disp_unld_kill_buffer),
      .unld_disp_killed      (unld_disp_killed),
      .unld_disp_killed_core (unld_disp_killed_core),
      .unld_disp_killed_buffer(unld_disp_killed_buffer),
      .regs_disp_core_return (core_return),
      .regs_disp_core_remove (core_remove),
      .disp_regs_in_service  (disp_regs_in_service),
      .disp_regs_busy        (disp_regs_busy),
      .disp_regs_fault_counts(disp_regs_fault_counts),
      .disp_regs_core_left   (disp_regs_core_left),
      .disp_stats_fault      (disp_stats_fault),
      .regs_disp_fault_limit (fault_limit),
      .regs_disp_watchdog    (watchdog),
      .disp_log_valid        (disp_log_valid),
      .disp_log_event        (disp_log_event),
      .log_disp_ready        (1'b1),
      .disp_log_ring         (disp_log_ring),
      .disp_log_desc_index   (disp_log_desc_index),
      .disp_log_copy_ring    (disp_log_copy_ring),
      .disp_log_copy_desc_index(disp_log_copy_desc_index)
  );

  // Column word of job id and column, so a copy that moves the wrong data shows
  function automatic logic [31:0] pattern(int id, int col);
    return {8'hC0, 8'(id), 8'(col), 8'h5A};
  endfunction

  function automatic int job_of(logic [ROB_ADDR_W-1:0] index);
    return int'(index[ROB_SLOT_W-1:0]);
  endfunction

  // Core models: channel store, copy reads, decode with planned faults
  logic [31:0] chan         [NC][SLOTS][COL_MAX];
  logic        busy_q       [NC];
  logic        decoding_q   [NC];
  int          left_q       [NC];
  int          job_q        [NC];
  logic        fault_q      [NC];
  longint      started_q    [NC];
  logic [NC-1:0]            copy_valid_q [2];
  logic [NC-1:0][31:0]      copy_word_q  [2];

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      core_disp_start_ready[c] = !busy_q[c];
      core_disp_done_valid[c] = decoding_q[c] && left_q[c] == 0;
      core_disp_result[c] = '0;
      core_disp_result[c].iterations = ITER_W'(5);
      core_disp_result[c].converged = 1'b1;
      core_disp_result[c].fault = fault_q[c];
      core_disp_result[c].fault_mem = MEM_MSG;
      core_copy_rd_word[c] = '0;
      core_copy_rd_word[c].hard[31:0] = copy_word_q[1][c];
    end
  end

  always @(posedge clk) begin
    for (int c = 0; c < NC; c++) begin
      copy_valid_q[0][c] <= copy_core_rd_valid[c];
      copy_word_q[0][c] <= chan[c][copy_core_rd_buffer][copy_core_rd_col];
      if (disp_core_load_valid[c]) begin
        chan[c][disp_core_load_beat.buffer][disp_core_load_beat.col] <=
            disp_core_load_beat.word.hard[31:0];
      end
    end
    copy_valid_q[1] <= copy_valid_q[0];
    copy_word_q[1] <= copy_word_q[0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NC; c++) begin
        busy_q[c] <= 1'b0;
        decoding_q[c] <= 1'b0;
        left_q[c] <= 0;
        fault_q[c] <= 1'b0;
      end
    end else begin
      for (int c = 0; c < NC; c++) begin
        if (disp_core_start_valid[c]) begin
          int id;
          id = job_of(disp_core_job[c].rob_index);
          for (int col = 0; col < n_b; col++) begin
            if (chan[c][disp_core_job[c].buffer][col] !== pattern(id, col)) begin
              errors++;
              $display("[%0t] core %0d buffer %0d column %0d holds %h, job %0d expects %h", $time,
                       c, disp_core_job[c].buffer, col, chan[c][disp_core_job[c].buffer][col], id,
                       pattern(id, col));
              break;
            end
          end
          attempts[id]++;
          if (attempts[id] == 1) first_core[id] = c;
          busy_q[c] <= 1'b1;
          decoding_q[c] <= 1'b1;
          started_q[c] = cycle;
          job_q[c] <= id;
          left_q[c] <= dec_cycles[id];
          fault_q[c] <= attempts[id] <= faults_planned[id];
        end else if (disp_core_kill[c]) begin
          busy_q[c] <= 1'b0;
          decoding_q[c] <= 1'b0;

          // A watchdog kill comes exactly WATCHDOG cycles after the start
          if (!abort && cycle - started_q[c] != longint'(watchdog)) begin
            errors++;
            $display("[%0t] core %0d killed %0d cycles after its start, WATCHDOG %0d", $time, c,
                     cycle - started_q[c], watchdog);
          end
        end else if (core_disp_done_valid[c]) begin
          decoding_q[c] <= 1'b0;
          if (fault_q[c]) busy_q[c] <= 1'b0;
        end else if (decoding_q[c] && left_q[c] > 0) begin
          left_q[c] <= left_q[c] - 1;
        end
        if (unld_release[c]) busy_q[c] <= 1'b0;
      end
    end
  end

  // Copy words arrive two cycles after the read
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dispatch.u_copy.word_valid_q && !copy_valid_q[1][u_dispatch.u_copy.src_core_q]) begin
        errors++;
        $display("[%0t] copy word without its read", $time);
      end
      if (disp_core_load_valid != '0 && disp_core_load_beat.buffer == CHAN_SPARE) spare_beats++;
      if (u_dispatch.copy_start) copy_jobs++;
      if (disp_log_valid) begin
        log_events++;
        last_event = disp_log_event;
        if (disp_log_event.repeat_fault) log_repeats++;
      end
    end
  end

  // Copy event names. The core sends a channel parity event two cycles after each copy read,
  // and the dispatcher must name the copied job for it, also in the cycles after the copy ends
  // while the source buffer takes a new frame.
  logic [NC-1:0]         copy_event_q     [2];
  int                    copy_job_id;
  logic [    CORE_W-1:0] copy_src_core_q;
  logic [CHAN_SEL_W-1:0] copy_src_buffer_q;
  longint                name_cycle;
  longint                copy_end_cycle;
  int                    copy_events;
  int                    late_places;
  int                    name_errors;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_event_q[0] <= '0;
      copy_event_q[1] <= '0;
      copy_end_cycle = -10;
    end else begin
      name_cycle++;
      copy_event_q[0] <= copy_core_rd_valid;
      copy_event_q[1] <= copy_event_q[0];
      if (copy_event_q[1] != '0 || name_cycle <= copy_end_cycle + 3) begin
        if (copy_event_q[1] != '0) copy_events++;
        if (disp_log_copy_ring != RING_W'(job_ring[copy_job_id]) ||
            int'(disp_log_copy_desc_index) != copy_job_id) begin
          name_errors++;
          $display("[%0t] %s: copy event named job %0d on ring %0d, copied job %0d", $time,
                   test_name, disp_log_copy_desc_index, disp_log_copy_ring, copy_job_id);
        end
      end
      if (u_dispatch.adm_place && u_dispatch.adm_place_core == copy_src_core_q &&
          u_dispatch.adm_place_buffer == copy_src_buffer_q &&
          name_cycle <= copy_end_cycle + 3) begin
        late_places++;
        $display("[%0t] %s: frame %0d placed in the copy source %0d cycles after the copy ended",
                 $time, test_name, job_of({u_dispatch.adm_place_job.ring,
                                           u_dispatch.adm_place_job.slot}),
                 name_cycle - copy_end_cycle);
      end
      if (u_dispatch.copy_start) begin
        copy_job_id = job_of(u_dispatch.buf_rob_index_q[u_dispatch.copy_src_core]
                                                       [u_dispatch.copy_src_buffer]);
        copy_src_core_q   = u_dispatch.copy_src_core;
        copy_src_buffer_q = u_dispatch.copy_src_buffer;
      end
      if (u_dispatch.copy_done) copy_end_cycle = name_cycle;
    end
  end

  // Unload model: the information, a save pass for a failed job with save, then the record.
  // The core reports each pass done, with a planned parity fault. A kill that names the job
  // ends it KILL_CYCLES later without a record, and either end releases the core. Kills wait
  // while a job is being killed, and a kill of another job is taken and dropped.
  typedef enum {
    UM_IDLE,
    UM_INFO,
    UM_INFO_END,
    UM_SAVE,
    UM_SAVE_END,
    UM_RECORD,
    UM_KILL
  } unload_model_e;

  unload_model_e unld_state_q;
  unld_job_t     unld_job_q;
  int            unld_left_q;
  int            unld_id;
  logic          unld_rec_valid;
  logic          unld_kill_take;
  logic [NC-1:0] unld_release;
  int            kills_dropped;

  assign unld_id = job_of(unld_job_q.rob_index);
  assign unld_disp_ready = unld_state_q == UM_IDLE;
  assign unld_rec_valid = unld_state_q == UM_RECORD;
  assign rob_disp_ready = !unld_rec_valid;
  assign unld_disp_kill_ready = unld_state_q != UM_KILL;
  assign unld_kill_take = disp_unld_kill && unld_disp_kill_ready && unld_state_q != UM_IDLE &&
      unld_state_q != UM_RECORD && disp_unld_kill_core == unld_job_q.core &&
      disp_unld_kill_buffer == unld_job_q.buffer;
  assign unld_disp_killed = unld_state_q == UM_KILL && unld_left_q == 0;
  assign unld_disp_killed_core = unld_job_q.core;
  assign unld_disp_killed_buffer = unld_job_q.buffer;

  always_comb begin
    unld_release = '0;
    if (unld_rec_valid || unld_disp_killed) unld_release[unld_job_q.core] = 1'b1;
  end

  // Pulse the core's pass done, with a fault when one is planned for this attempt
  task automatic end_pass(input int faults);
    core_disp_unld_done[unld_job_q.core]  <= 1'b1;
    core_disp_unld_fault[unld_job_q.core] <= attempts[unld_id] <= faults;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unld_state_q <= UM_IDLE;
      unld_left_q <= 0;
      core_disp_unld_done <= '0;
      core_disp_unld_fault <= '0;
    end else begin
      core_disp_unld_done <= '0;
      core_disp_unld_fault <= '0;

      // No other record for a job while its unload runs
      if (disp_rob_valid && rob_disp_ready && unld_state_q != UM_IDLE &&
          unld_job_q.rob_index == disp_rob_index) begin
        errors++;
        $display("[%0t] %s: record of job %0d written while its unload runs", $time, test_name,
                 unld_id);
      end

      // Kills: only an aborted or faulted job may be ended
      if (disp_unld_kill && unld_disp_kill_ready && !unld_kill_take) kills_dropped++;
      if (unld_kill_take) begin
        kills++;
        if (!ring_aborting[unld_job_q.job.ring] &&
            !(core_disp_unld_done[unld_job_q.core] && core_disp_unld_fault[unld_job_q.core])) begin
          errors++;
          $display("[%0t] %s: kill of job %0d, which is neither aborted nor faulted", $time,
                   test_name, unld_id);
        end
      end else if (unld_state_q != UM_IDLE && unld_state_q != UM_KILL &&
                   core_disp_unld_done[unld_job_q.core] &&
                   core_disp_unld_fault[unld_job_q.core]) begin
        errors++;
        $display("[%0t] %s: unload fault of job %0d without a kill", $time, test_name, unld_id);
      end

      if (unld_kill_take) begin
        unld_state_q <= UM_KILL;
        unld_left_q  <= KILL_CYCLES;
      end else begin
        case (unld_state_q)
          UM_IDLE: begin
            if (disp_unld_valid) begin
              unld_state_q <= UM_INFO;
              unld_job_q   <= disp_unld_job;
              unld_left_q  <= UNLOAD_CYCLES;
              unload_passes[job_of(disp_unld_job.rob_index)]++;
            end
          end
          UM_INFO: begin
            if (unld_left_q > 0) begin
              unld_left_q <= unld_left_q - 1;
            end else begin
              end_pass(info_faults[unld_id]);
              unld_state_q <= UM_INFO_END;
            end
          end
          UM_INFO_END: begin
            if (save_job[unld_id]) begin
              unld_state_q <= UM_SAVE;
              unld_left_q  <= SAVE_CYCLES;
              unload_passes[unld_id]++;
            end else begin
              unld_state_q <= UM_RECORD;
            end
          end
          UM_SAVE: begin
            if (unld_left_q > 0) begin
              unld_left_q <= unld_left_q - 1;
            end else begin
              end_pass(save_faults[unld_id]);
              unld_state_q <= UM_SAVE_END;
            end
          end
          UM_SAVE_END: unld_state_q <= UM_RECORD;
          UM_RECORD: unld_state_q <= UM_IDLE;
          UM_KILL: begin
            if (unld_left_q > 0) unld_left_q <= unld_left_q - 1;
            else unld_state_q <= UM_IDLE;
          end
          default: unld_state_q <= UM_IDLE;
        endcase
      end
    end
  end

  // Reorder buffer model, one record a cycle, the unload first. A record's fill can be
  // held back by fill_delay cycles, so that a job keeps its buffer after its record.
  typedef struct {
    logic [ROB_ADDR_W-1:0] index;
    longint                due;
  } fill_t;

  fill_t  fills[$];
  longint rob_cycle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_fill_done <= 1'b0;
      rob_cycle = 0;
      fills.delete();
    end else begin
      rob_cycle++;
      rob_fill_done <= 1'b0;
      if (unld_rec_valid) begin
        complete(unld_id, save_job[unld_id] ? ST_DECODE_FAIL : ST_OK, unld_job_q.retried,
                 int'(unld_job_q.core));
        fills.push_back('{index: unld_job_q.rob_index, due: rob_cycle + longint'(fill_delay)});
      end else if (disp_rob_valid) begin
        complete(job_of(disp_rob_index), disp_rob_rec.status, disp_rob_rec.retried, -1);
        fills.push_back('{index: disp_rob_index, due: rob_cycle + longint'(fill_delay)});
      end

      // Fill the oldest record that is due
      if (fills.size() != 0 && fills[0].due <= rob_cycle) begin
        rob_fill_done  <= 1'b1;
        rob_fill_index <= fills[0].index;
        void'(fills.pop_front());
      end
    end
  end

  function automatic void complete(int id, status_e status, logic retried, int core);
    done_count[id]++;
    done_status[id] = status;
    done_retried[id] = retried;
    done_core[id] = core;
    $display("[%0t] %s: job %0d completes %s%s", $time, test_name, id, status.name(),
             retried ? " retried" : "");
    if (done_count[id] > 1) begin
      errors++;
      $display("job %0d completed %0d times", id, done_count[id]);
    end
  endfunction

  // Ingress model: ask for a buffer, then load the frame
  task automatic send_line(int id, int gap);
    job_t                  job;
    status_e               status;
    logic [    CORE_W-1:0] core;
    logic [CHAN_SEL_W-1:0] buffer;
    job = '0;
    job.kind = JOB_LINE;
    job.ring = RING_W'(job_ring[id]);
    job.slot = ROB_SLOT_W'(id);
    job.desc_index = RING_IDX_W'(id);
    job.desc.tag = 32'(id);
    job.desc.ctrl.max_iter = ITER_W'(10);
    job.desc.addr_out = 64'h1000;

    // Inputs change at the falling edge and outputs are sampled there
    @(negedge clk);
    ingr_disp_req_job   = job;
    ingr_disp_req_valid = 1'b1;
    @(negedge clk);
    while (!disp_ingr_rsp_valid) @(negedge clk);
    status = disp_ingr_rsp_status;
    core   = disp_ingr_rsp_core;
    buffer = disp_ingr_rsp_buffer;
    @(negedge clk);
    ingr_disp_req_valid = 1'b0;
    if (status != ST_OK) begin
      complete(id, status, 1'b0, -1);
      return;
    end

    // Load the columns in order
    for (int col = 0; col < n_b; col++) begin
      ingr_disp_load_beat = '0;
      ingr_disp_load_beat.core = core;
      ingr_disp_load_beat.buffer = buffer;
      ingr_disp_load_beat.col = COL_W'(col);
      ingr_disp_load_beat.last = col == n_b - 1;
      ingr_disp_load_beat.word.hard[31:0] = pattern(id, col);
      ingr_disp_load_valid = 1'b1;
      while (!disp_ingr_load_ready) @(negedge clk);
      @(negedge clk);
      ingr_disp_load_valid = 1'b0;
      repeat (gap) @(negedge clk);
    end
    ingr_disp_loaded = 1'b1;
    @(negedge clk);
    ingr_disp_loaded = 1'b0;
  endtask

  task automatic pulse_remove(logic [NUM_CORES_MAX-1:0] cores);
    @(negedge clk);
    core_remove = cores;
    @(negedge clk);
    core_remove = '0;
  endtask

  task automatic pulse_return(logic [NUM_CORES_MAX-1:0] cores);
    @(negedge clk);
    core_return = cores;
    @(negedge clk);
    core_return = '0;
  endtask

  // Start each test from reset with default knobs
  task automatic reset_all();
    test_start = cycle;
    $display("[%0t] %s: start", $time, test_name);
    rst_n <= 1'b0;
    n_b = 8;
    fault_limit <= 8'd0;
    watchdog <= '0;
    core_remove <= '0;
    core_return <= '0;
    abort = 1'b0;
    fill_delay = 0;
    ingr_disp_req_valid = 1'b0;
    ingr_disp_load_valid = 1'b0;
    ingr_disp_loaded = 1'b0;
    spare_beats = 0;
    log_events = 0;
    log_repeats = 0;
    copy_jobs = 0;
    kills = 0;
    kills_dropped = 0;
    copy_events = 0;
    late_places = 0;
    name_errors = 0;
    for (int i = 0; i < MAX_JOBS; i++) begin
      dec_cycles[i] = 100;
      faults_planned[i] = 0;
      attempts[i] = 0;
      info_faults[i] = 0;
      save_faults[i] = 0;
      save_job[i] = 1'b0;
      job_ring[i] = 0;
      unload_passes[i] = 0;
      done_count[i] = 0;
      first_core[i] = -1;
      done_core[i] = -1;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  // Wait for jobs to complete under the cycle watchdog
  task automatic wait_jobs(int count);
    int cycles;
    int done;
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
      done = 0;
      for (int i = 0; i < count; i++) if (done_count[i] != 0) done++;
    end while (done < count && cycles < TEST_CYCLES);
    if (done < count) begin
      errors++;
      $display("%s: cycle watchdog, %0d of %0d jobs completed", test_name, done, count);
    end
    repeat (20 + fill_delay) @(posedge clk);
    for (int c = 0; c < NC; c++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (u_dispatch.buf_state_q[c][s] != BUF_FREE) begin
          errors++;
          $display("%s: core %0d buffer %0d left in state %s", test_name, c, s,
                   u_dispatch.buf_state_q[c][s].name());
        end
      end
    end
  endtask

  task automatic expect_job(int id, status_e status, logic retried);
    if (done_count[id] != 1 || done_status[id] != status || done_retried[id] !== retried) begin
      errors++;
      $display("%s: job %0d completed %0d times with %s retried %0d, expected %s retried %0d",
               test_name, id, done_count[id], done_status[id].name(), done_retried[id],
               status.name(), retried);
    end
  endtask

  function automatic int cores_in_service();
    int count;
    count = 0;
    for (int c = 0; c < NC; c++) if (disp_regs_in_service[c]) count++;
    return count;
  endfunction

  // A fault on the first decode is re-decoded on another core
  task automatic test_fault_first();
    reset_all();
    faults_planned[0] = 1;
    send_line(0, 0);
    wait_jobs(1);
    expect_job(0, ST_OK, 1'b1);
    if (done_core[0] == first_core[0]) begin
      errors++;
      $display("%s: re-decode ran on the faulted core %0d", test_name, first_core[0]);
    end
    if (disp_regs_fault_counts[8*first_core[0]+:8] != 8'd1) begin
      errors++;
      $display("%s: fault counts %h", test_name, disp_regs_fault_counts);
    end
  endtask

  // A second fault completes the job with REPEAT_FAULT
  task automatic test_repeat_fault();
    reset_all();
    faults_planned[0] = 2;
    faults_planned[1] = 1;
    send_line(0, 0);
    send_line(1, 0);
    wait_jobs(2);
    expect_job(0, ST_REPEAT_FAULT, 1'b0);
    expect_job(1, ST_OK, 1'b1);
    if (log_events != 3 || log_repeats != 1) begin
      errors++;
      $display("%s: %0d fault events logged, %0d repeats, expected 3 and 1", test_name,
               log_events, log_repeats);
    end
  endtask

  // Every buffer holds a job that faults, the spare buffers take the copies
  task automatic test_all_faulted();
    reset_all();
    for (int i = 0; i < 2 * NC; i++) begin
      faults_planned[i] = 1;
      dec_cycles[i] = 150 - 10 * (i % NC);
    end
    for (int i = 0; i < 2 * NC; i++) send_line(i, 0);
    wait_jobs(2 * NC);
    for (int i = 0; i < 2 * NC; i++) expect_job(i, ST_OK, 1'b1);
    if (spare_beats == 0) begin
      errors++;
      $display("%s: no copy used a spare buffer", test_name);
    end
  endtask

  // At the fault limit the loaded job of the other buffer moves to another core
  task automatic test_fault_limit(int gap);
    int victim;
    reset_all();
    fault_limit <= 8'd1;
    faults_planned[0] = 1;
    dec_cycles[0] = 300;
    for (int i = 0; i < NC; i++) send_line(i, 0);
    send_line(NC, gap);
    wait_jobs(NC + 1);
    victim = first_core[0];
    expect_job(0, ST_OK, 1'b1);
    for (int i = 1; i <= NC; i++) expect_job(i, ST_OK, 1'b0);
    if (cores_in_service() != NC - 1 || disp_regs_in_service[victim]) begin
      errors++;
      $display("%s: in service %b after core %0d reached its limit", test_name,
               disp_regs_in_service, victim);
    end
    for (int i = 0; i <= NC; i++) begin
      if (done_core[i] == victim && i != 0 && first_core[i] != victim) begin
        errors++;
        $display("%s: job %0d completed on the removed core", test_name, i);
      end
    end
    if (first_core[NC] == victim) begin
      errors++;
      $display("%s: job %0d started on the removed core", test_name, NC);
    end
  endtask

  // Three cores out, the last reaches its limit with a loaded job and a waiting frame
  task automatic test_dr3();
    reset_all();
    fault_limit <= 8'd1;
    pulse_remove(4'b1110);
    faults_planned[0] = 1;
    dec_cycles[0] = 400;
    send_line(0, 0);
    send_line(1, 0);
    send_line(2, 0);
    wait_jobs(3);
    expect_job(0, ST_NO_CORE, 1'b0);
    expect_job(1, ST_NO_CORE, 1'b0);
    expect_job(2, ST_NO_CORE, 1'b0);
    if (cores_in_service() != 0 || disp_ingr_in_service) begin
      errors++;
      $display("%s: in service %b", test_name, disp_regs_in_service);
    end
    pulse_return(4'b1111);
    send_line(3, 0);
    wait_jobs(4);
    expect_job(3, ST_OK, 1'b0);
  endtask

  // A watchdog shorter than every decode ends in REPEAT_FAULT, never a hang
  task automatic test_watchdog();
    reset_all();
    watchdog <= 24'd50;
    for (int i = 0; i < 6; i++) send_line(i, 0);
    wait_jobs(6);
    for (int i = 0; i < 6; i++) expect_job(i, ST_REPEAT_FAULT, 1'b0);
    watchdog <= '0;
    send_line(6, 0);
    wait_jobs(7);
    expect_job(6, ST_OK, 1'b0);
  endtask

  // Abort while one job is copied, one waits for the copy engine, one is in its retry
  task automatic test_abort();
    reset_all();
    n_b = 100;
    faults_planned[0] = 1;
    faults_planned[1] = 1;
    faults_planned[2] = 1;
    dec_cycles[0] = 400;
    dec_cycles[1] = 292;
    dec_cycles[2] = 20;
    send_line(0, 0);
    send_line(1, 0);
    while (!u_dispatch.copy_start) @(negedge clk);
    repeat (20) @(negedge clk);
    if (u_dispatch.u_copy.busy_q !== 1'b1 || !u_dispatch.copy_pending) begin
      errors++;
      $display("%s: expected one copy running and one waiting", test_name);
    end
    abort = 1'b1;
    wait_jobs(2);
    expect_job(0, ST_ABORTED, 1'b0);
    expect_job(1, ST_ABORTED, 1'b0);
    abort = 1'b0;

    // Abort the retry itself
    send_line(2, 0);
    while (attempts[2] < 2) @(negedge clk);
    repeat (5) @(negedge clk);
    abort = 1'b1;
    wait_jobs(3);
    expect_job(2, ST_ABORTED, 1'b0);
    abort = 1'b0;
    send_line(3, 0);
    wait_jobs(4);
    expect_job(3, ST_OK, 1'b0);
  endtask

  // Abort while a line frame waits for a buffer behind eight decoding jobs
  task automatic test_abort_wait();
    reset_all();
    for (int i = 0; i < 2 * NC; i++) dec_cycles[i] = 2000;
    for (int i = 0; i < 2 * NC; i++) send_line(i, 0);
    fork
      send_line(2 * NC, 0);
    join_none
    repeat (50) @(negedge clk);
    if (done_count[2*NC] != 0 || !ingr_disp_req_valid) begin
      errors++;
      $display("%s: the ninth frame did not wait for a buffer", test_name);
    end
    abort = 1'b1;
    wait_jobs(2 * NC + 1);
    for (int i = 0; i <= 2 * NC; i++) expect_job(i, ST_ABORTED, 1'b0);
    abort = 1'b0;
  endtask

  function automatic int total_faults();
    int count;
    count = 0;
    for (int c = 0; c < NC; c++) count += int'(disp_regs_fault_counts[8*c+:8]);
    return count;
  endfunction

  task automatic expect_count(string what, int got, int want);
    if (got != want) begin
      errors++;
      $display("%s: %0d %s, expected %0d", test_name, got, what, want);
    end
  endtask

  // Wait until the unload model holds a job in the given pass
  task automatic wait_unload(int id, unload_model_e pass, int cycles_in);
    int waited;
    waited = 0;
    while (!(unld_state_q == pass && unld_id == id && unld_left_q <= cycles_in) &&
           waited < TEST_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= TEST_CYCLES) begin
      errors++;
      $display("%s: job %0d never reached unload pass %s", test_name, id, pass.name());
    end
  endtask

  // A parity fault found by the unload of the information is recovered like a decode fault
  task automatic test_unload_fault();
    reset_all();
    info_faults[0] = 1;
    info_faults[1] = 2;
    send_line(0, 0);
    send_line(1, 0);
    wait_jobs(2);
    expect_job(0, ST_OK, 1'b1);
    expect_job(1, ST_REPEAT_FAULT, 1'b0);
    if (done_core[0] == first_core[0]) begin
      errors++;
      $display("%s: re-decode ran on the faulted core %0d", test_name, first_core[0]);
    end
    expect_count("decodes of job 0", attempts[0], 2);
    expect_count("decodes of job 1", attempts[1], 2);
    expect_count("unload kills", kills, 3);
    expect_count("core faults counted", total_faults(), 3);
    expect_count("fault events logged", log_events, 3);
    expect_count("repeat faults logged", log_repeats, 1);
    if (last_event.kind != FK_PARITY || last_event.source != MEM_ACC) begin
      errors++;
      $display("%s: logged kind %s source %s, expected FK_PARITY MEM_ACC", test_name,
               last_event.kind.name(), last_event.source.name());
    end

    // With no other core in service the job completes NO_CORE
    pulse_remove(4'b1110);
    info_faults[2] = 1;
    send_line(2, 0);
    wait_jobs(3);
    expect_job(2, ST_NO_CORE, 1'b0);
    pulse_return(4'b1110);
    send_line(3, 0);
    wait_jobs(4);
    expect_job(3, ST_OK, 1'b0);
  endtask

  // A parity fault found while the saved copy of a failed frame is written is recovered like
  // any core fault, and the re-decode writes the output and the saved copy again
  task automatic test_save_fault();
    reset_all();
    save_job[0] = 1'b1;
    save_faults[0] = 1;
    save_job[1] = 1'b1;
    save_faults[1] = 2;
    save_job[2] = 1'b1;
    send_line(0, 0);
    send_line(1, 0);
    send_line(2, 0);
    wait_jobs(3);
    expect_job(0, ST_DECODE_FAIL, 1'b1);
    expect_job(1, ST_REPEAT_FAULT, 1'b0);
    expect_job(2, ST_DECODE_FAIL, 1'b0);
    if (done_core[0] == first_core[0]) begin
      errors++;
      $display("%s: re-decode ran on the faulted core %0d", test_name, first_core[0]);
    end
    expect_count("unload passes of job 0", unload_passes[0], 4);
    expect_count("unload passes of job 1", unload_passes[1], 4);
    expect_count("unload passes of job 2", unload_passes[2], 2);
    expect_count("unload kills", kills, 3);
    expect_count("core faults counted", total_faults(), 3);
  endtask

  function automatic int unload_waiting();
    int count;
    count = 0;
    for (int c = 0; c < NC; c++) begin
      for (int s = 0; s < SLOTS; s++) if (u_dispatch.buf_state_q[c][s] == BUF_UNLOAD_WAIT) count++;
    end
    return count;
  endfunction

  // Abort during the unload of the information and during a save pass, with a job waiting
  // for the unload each time, then the ring runs again
  task automatic test_abort_unload();
    reset_all();
    dec_cycles[1] = 90;
    dec_cycles[3] = 90;
    send_line(0, 0);
    send_line(1, 0);
    wait_unload(0, UM_INFO, UNLOAD_CYCLES / 2);
    expect_count("jobs waiting for the unload", unload_waiting(), 1);
    abort = 1'b1;
    wait_jobs(2);
    expect_job(0, ST_ABORTED, 1'b0);
    expect_job(1, ST_ABORTED, 1'b0);
    abort = 1'b0;
    expect_count("unload kills", kills, 2);

    save_job[2] = 1'b1;
    save_job[3] = 1'b1;
    send_line(2, 0);
    send_line(3, 0);
    wait_unload(2, UM_SAVE, SAVE_CYCLES / 2);
    expect_count("jobs waiting for the unload", unload_waiting(), 1);
    abort = 1'b1;
    wait_jobs(4);
    expect_job(2, ST_ABORTED, 1'b0);
    expect_job(3, ST_ABORTED, 1'b0);
    abort = 1'b0;
    expect_count("unload kills", kills, 4);

    // The ring runs again, a save pass included
    save_job[5] = 1'b1;
    send_line(4, 0);
    send_line(5, 0);
    wait_jobs(6);
    expect_job(4, ST_OK, 1'b0);
    expect_job(5, ST_DECODE_FAIL, 1'b0);
    expect_count("unload passes of job 5", unload_passes[5], 2);
    expect_count("unload kills", kills, 4);
    if (disp_regs_in_service[NC-1:0] != '1) begin
      errors++;
      $display("%s: in service %b after the aborts", test_name, disp_regs_in_service);
    end
  endtask

  // Unload picks against the core rotation, on while rotation_check is set
  logic               rotation_check;
  logic               rotation_valid_q;
  logic [NC-1:0]      rotation_waiting_q;
  int                 rotation_last;
  int                 rotation_picks;
  int                 rotation_wraps;
  int                 rotation_errors;

  function automatic int rotation_expect(logic [NC-1:0] waiting, int last);
    for (int c = last + 1; c < NC; c++) if (waiting[c]) return c;
    for (int c = 0; c < NC; c++) if (waiting[c]) return c;
    return -1;
  endfunction

  // Check each new unload request against the waiting cores of the cycle before
  always @(negedge clk) begin
    logic [NC-1:0] waiting;
    int expected;
    for (int c = 0; c < NC; c++) begin
      waiting[c] = 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        if (u_dispatch.buf_state_q[c][s] == BUF_UNLOAD_WAIT) waiting[c] = 1'b1;
      end
    end
    if (rotation_check && disp_unld_valid && !rotation_valid_q) begin
      expected = rotation_expect(rotation_waiting_q, rotation_last);
      rotation_picks++;
      if ($countones(rotation_waiting_q) > 1 && expected <= rotation_last) rotation_wraps++;
      if (int'(disp_unld_job.core) != expected) begin
        rotation_errors++;
        $display("[%0t] %s: unload of core %0d with cores %b waiting after core %0d, expected core %0d",
                 $time, test_name, disp_unld_job.core, rotation_waiting_q, rotation_last, expected);
      end
      rotation_last = int'(disp_unld_job.core);
    end
    rotation_valid_q <= disp_unld_valid;
    rotation_waiting_q <= waiting;
  end

  // Unloads follow the core rotation and wrap to the lowest waiting core
  task automatic test_unload_rotation();
    reset_all();
    rotation_last = -1;
    rotation_picks = 0;
    rotation_wraps = 0;
    rotation_errors = 0;
    rotation_check = 1'b1;
    dec_cycles[0] = 100;
    dec_cycles[1] = 90;
    dec_cycles[2] = 40;
    dec_cycles[3] = 5;
    save_job[3] = 1'b1;
    for (int i = 0; i < 4; i++) send_line(i, 0);
    wait_jobs(4);
    rotation_check = 1'b0;
    for (int i = 0; i < 4; i++) expect_job(i, i == 3 ? ST_DECODE_FAIL : ST_OK, 1'b0);
    expect_count("unload requests", rotation_picks, 4);
    expect_count("unload requests out of rotation", rotation_errors, 0);
    if (rotation_wraps == 0) begin
      errors++;
      $display("%s: no unload request wrapped with two cores waiting", test_name);
    end
  endtask

  // A core out of service between busy cores takes no frame
  task automatic test_skip_removed();
    reset_all();
    pulse_remove(4'b0010);
    for (int i = 0; i < 3; i++) dec_cycles[i] = 300;
    for (int i = 0; i < 3; i++) send_line(i, 0);
    wait_jobs(3);
    for (int i = 0; i < 3; i++) begin
      expect_job(i, ST_OK, 1'b0);
      if (first_core[i] == 1 || done_core[i] == 1) begin
        errors++;
        $display("%s: job %0d ran on core 1, which is out of service", test_name, i);
      end
    end
  endtask

  // Wait until the unload model hands over the record of a job
  task automatic wait_record(int id);
    int waited;
    waited = 0;
    while (!(unld_rec_valid && unld_id == id) && waited < TEST_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= TEST_CYCLES) begin
      errors++;
      $display("%s: record of job %0d never handed over", test_name, id);
    end
  endtask

  // Kills that meet. The abort of a job whose record is taken, but whose buffer is not yet
  // free, meets the unload fault of the next job on another ring. Then the abort of such a
  // job and of the job being unloaded, on two cores, ask for kills in the same cycle.
  task automatic test_kill_meet();
    reset_all();
    fill_delay = 40;
    job_ring[1] = 1;
    info_faults[1] = 1;
    send_line(0, 0);
    send_line(1, 0);
    wait_record(0);
    @(negedge clk);
    abort = 1'b1;
    wait_jobs(2);
    abort = 1'b0;
    expect_job(0, ST_OK, 1'b0);
    expect_job(1, ST_OK, 1'b1);
    expect_count("unload kills", kills, 1);
    expect_count("kills of a job past its record", kills_dropped, 1);

    // Two cores ask in one cycle
    send_line(2, 0);
    send_line(3, 0);
    wait_unload(3, UM_INFO, UNLOAD_CYCLES);
    $display("[%0t] %s: job 2 on core %0d, job 3 on core %0d", $time, test_name,
             first_core[2], first_core[3]);
    abort = 1'b1;
    wait_jobs(4);
    abort = 1'b0;
    expect_job(2, ST_OK, 1'b0);
    expect_job(3, ST_ABORTED, 1'b0);
    expect_count("unload kills", kills, 2);
    expect_count("kills of a job past its record", kills_dropped, 2);

    // Every core faults in its next unload, from buffers that held the killed jobs
    for (int i = 4; i < 8; i++) begin
      info_faults[i] = 1;
      dec_cycles[i] = 100 + 40 * (i - 4);
    end
    for (int i = 4; i < 8; i++) send_line(i, 0);
    wait_jobs(8);
    for (int i = 4; i < 8; i++) expect_job(i, ST_OK, 1'b1);
    expect_count("unload kills", kills, 6);
  endtask

  // A new frame asks for a buffer while the job of a faulted decode is copied, and is placed in
  // the copy source one, two or three cycles after the copy ends. Cores 2 and 3 are out of
  // service, so every other buffer holds a long decode and the copy goes to a spare buffer.
  task automatic test_copy_name(int delay);
    reset_all();
    pulse_remove(4'b1100);
    faults_planned[0] = 1;
    dec_cycles[0] = 60;
    job_ring[0] = 1;
    for (int i = 1; i < 4; i++) dec_cycles[i] = 600;
    for (int i = 0; i < 4; i++) send_line(i, 0);
    while (!u_dispatch.copy_start) @(negedge clk);
    repeat (delay) @(negedge clk);
    send_line(4, 0);
    wait_jobs(5);
    expect_job(0, ST_OK, 1'b1);
    for (int i = 1; i < 5; i++) expect_job(i, ST_OK, 1'b0);
    expect_count("frames placed in the copy source up to 3 cycles after the copy", late_places, 1);
    expect_count("copy events", copy_events, n_b);
    expect_count("copy events named wrongly", name_errors, 0);
  endtask

  initial begin
    string only;
    errors = 0;
    cycle = 0;
    test_start = 0;
    rst_n = 1'b0;
    rotation_check = 1'b0;
    if (!$value$plusargs("test=%s", only)) only = "all";
    if (only == "all" || only == "fault_first") begin
      test_name = "fault_first";
      test_fault_first();
    end
    if (only == "all" || only == "repeat_fault") begin
      test_name = "repeat_fault";
      test_repeat_fault();
    end
    if (only == "all" || only == "all_faulted") begin
      test_name = "all_faulted";
      test_all_faulted();
    end
    if (only == "all" || only == "fault_limit") begin
      test_name = "fault_limit";
      test_fault_limit(0);
    end
    if (only == "all" || only == "fault_limit_loading") begin
      test_name = "fault_limit_loading";
      test_fault_limit(60);
    end
    if (only == "all" || only == "dr3") begin
      test_name = "dr3";
      test_dr3();
    end
    if (only == "all" || only == "watchdog") begin
      test_name = "watchdog";
      test_watchdog();
    end
    if (only == "all" || only == "abort") begin
      test_name = "abort";
      test_abort();
    end
    if (only == "all" || only == "abort_wait") begin
      test_name = "abort_wait";
      test_abort_wait();
    end
    if (only == "all" || only == "unload_fault") begin
      test_name = "unload_fault";
      test_unload_fault();
    end
    if (only == "all" || only == "save_fault") begin
      test_name = "save_fault";
      test_save_fault();
    end
    if (only == "all" || only == "abort_unload") begin
      test_name = "abort_unload";
      test_abort_unload();
    end
    if (only == "all" || only == "unload_rotation") begin
      test_name = "unload_rotation";
      test_unload_rotation();
    end
    if (only == "all" || only == "skip_removed") begin
      test_name = "skip_removed";
      test_skip_removed();
    end
    if (only == "all" || only == "kill_meet") begin
      test_name = "kill_meet";
      test_kill_meet();
    end
    for (int late = 1; late <= 3; late++) begin
      if (only == "all" || only == $sformatf("copy_name%0d", late)) begin
        test_name = $sformatf("copy_name%0d", late);
        test_copy_name(late + 7);
      end
    end
    if (errors == 0) $display("PASS recovery_%s", only);
    else $display("FAIL recovery_%s (%0d errors)", only, errors);
    $finish;
  end

endmodule
