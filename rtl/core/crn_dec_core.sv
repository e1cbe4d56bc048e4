// Layered Gallager-E decoder core

module crn_dec_core
  import crn_pkg::*;
#(
    parameter int LANES   = 256,
    parameter int CORE_ID = 0
) (
    input logic clk,
    input logic rst_n,

    // Load bus and re-decode copies
    input  logic                        load_core_valid,
    input  load_beat_t                  load_core_beat,
    input  logic                        copy_core_rd_valid,
    input  logic       [CHAN_SEL_W-1:0] copy_core_rd_buffer,
    input  logic       [     COL_W-1:0] copy_core_rd_col,
    output logic                        core_copy_rd_valid,
    output col_word_t                   core_copy_rd_word,

    // Dispatcher
    input  logic         disp_core_start_valid,
    output logic         core_disp_start_ready,
    input  core_job_t    disp_core_job,
    output logic         core_disp_done_valid,
    output core_result_t core_disp_result,

    // Unload
    input  logic                    unld_core_start,
    output logic                    core_unld_valid,
    input  logic                    unld_core_ready,
    output logic    [    COL_W-1:0] core_unld_col,
    output logic    [LANES_MAX-1:0] core_unld_dec,
    output logic    [LANES_MAX-1:0] core_unld_hard,
    output logic    [LANES_MAX-1:0] core_unld_erase,
    output logic                    core_disp_unld_done,
    output logic                    core_disp_unld_fault,
    output mem_id_e                 core_disp_unld_mem,
    output logic    [         15:0] core_disp_unld_addr,
    input  logic                    unld_core_release,
    input  logic                    disp_core_kill,

    // Code store
    output logic                        seq_code_req_valid,
    output logic      [POOL_WORD_W-1:0] seq_code_req_word,
    input  logic                        code_seq_req_ready,
    input  logic                        code_seq_rsp_valid,
    input  code_rsp_t                   code_seq_rsp,

    // Fault log and performance
    output logic                       core_log_valid,
    output fault_event_t               core_log_event,
    output logic                       core_copy_log_valid,
    output fault_event_t               core_copy_log_event,
    output logic                       core_perf_stall,
    output logic         [        1:0] core_perf_cause,
    output logic         [LAYER_W-1:0] core_perf_distance
);

  localparam int SIDE_W = COL_W + SHIFT_W + MSG_ADDR_W + 4;
  localparam int ACC_W = LANES * 6;
  localparam int ACC_P = (ACC_W + PARITY_SLICE - 1) / PARITY_SLICE;
  localparam int MSG_W = LANES * 2 * EDGES_PER_MSG_WORD;
  localparam int MSG_P = (MSG_W + PARITY_SLICE - 1) / PARITY_SLICE;
  localparam int CHAN_W = LANES * 2;
  localparam int CHAN_P = (CHAN_W + PARITY_SLICE - 1) / PARITY_SLICE;
  localparam int LBUF_W = LANES * 8 + SIDE_W;
  localparam int LBUF_P = (LBUF_W + PARITY_SLICE - 1) / PARITY_SLICE;
  localparam int LBUF_A_W = $clog2(LAYER_BUF_DEPTH);
  localparam int LANE_GROUP = 32;
  localparam int GROUPS = LANES / LANE_GROUP;
  // Buffers 0 and 1 and the spare
  localparam int BUFFERS = CHAN_BUFS + 1;

  if (LANES % LANE_GROUP != 0 || LANES > LANES_MAX || LANES < LANE_GROUP) begin : g_lanes_check
    $error("LANES must be a multiple of 32 from 32 to 256");
  end

  if (int'(CHAN_SPARE) != BUFFERS - 1) begin : g_spare_check
    $error("the spare must be the last channel buffer");
  end

  typedef enum logic [2:0] {
    CORE_IDLE   = 3'd0,
    CORE_DECODE = 3'd1,
    CORE_HOLD   = 3'd2,
    CORE_UNLOAD = 3'd3
  } core_state_e;

  // Channel word from a column word, one 64-bit slice per 32 lanes
  function automatic logic [CHAN_W-1:0] chan_pack(input col_word_t word);
    logic [CHAN_W-1:0] packed_word;
    for (int group = 0; group < GROUPS; group++) begin
      packed_word[group*2*LANE_GROUP+:LANE_GROUP] = word.hard[group*LANE_GROUP+:LANE_GROUP];
      packed_word[group*2*LANE_GROUP+LANE_GROUP+:LANE_GROUP] =
          word.erase[group*LANE_GROUP+:LANE_GROUP];
    end
    return packed_word;
  endfunction

  core_state_e state_q;
  core_job_t job_q;
  logic start_pulse_q;
  logic sweep_done_q;

  // Pipe and iteration control
  logic pipe_run;
  logic pipe_flush;
  logic pipe_acc_rd_en;
  logic [COL_W-1:0] pipe_acc_rd_col;
  logic pipe_acc_wr_en;
  logic [COL_W-1:0] pipe_acc_wr_col;
  logic [ACC_W-1:0] pipe_acc_wr_word;
  logic pipe_chan_rd_en;
  logic [COL_W-1:0] pipe_chan_rd_col;
  logic pipe_msg_en;
  logic pipe_msg_we;
  logic [MSG_ADDR_W-1:0] pipe_msg_addr;
  logic [MSG_W-1:0] pipe_msg_wr_word;
  logic pipe_lbuf_rd_en;
  logic [LBUF_A_W-1:0] pipe_lbuf_rd_addr;
  logic pipe_lbuf_wr_en;
  logic [LBUF_A_W-1:0] pipe_lbuf_wr_addr;
  logic [LBUF_W-1:0] pipe_lbuf_wr_word;
  logic pipe_iter_unsat_valid;
  logic [LANES-1:0] pipe_iter_unsat_lanes;
  logic [ITER_W-1:0] pipe_iter_unsat_iter;
  logic pipe_iter_unsat_first;
  logic pipe_iter_change_valid;
  logic [LANES-1:0] pipe_iter_change_lanes;
  logic [ITER_W-1:0] pipe_iter_change_iter;
  logic pipe_iter_change_first;
  logic pipe_iter_change_last;
  logic [ITER_W-1:0] iter_pipe_commit;
  logic iter_pipe_stop;
  logic iter_core_busy;
  logic [ITER_W-1:0] iter_core_iterations;
  logic iter_core_converged;
  logic [UNSAT_W-1:0] iter_core_unsat;
  logic pipe_core_fault_valid;
  mem_id_e pipe_core_fault_mem;
  logic [15:0] pipe_core_fault_addr;
  logic pipe_core_fault_code_ecc;
  logic pipe_core_log_valid;
  logic [COL_W-1:0] pipe_core_log_col;
  logic pipe_core_drained;
  logic [MSG_ADDR_W-1:0] pipe_core_msg_words;

  // Sequencer
  logic seq_start;
  logic seq_stop;
  logic seq_pipe_valid;
  code_entry_t seq_pipe_entry;
  logic [ENTRY_CNT_W-1:0] seq_pipe_index;
  logic seq_pipe_first;
  logic seq_pipe_uncorrectable;
  logic pipe_seq_ready;

  // Memories
  logic core_acc_rd_en;
  logic [COL_W-1:0] core_acc_rd_col;
  logic [ACC_W-1:0] acc_core_rd_word;
  logic [ACC_P-1:0] acc_core_rd_parity;
  logic core_msg_en;
  logic core_msg_we;
  logic [MSG_ADDR_W-1:0] core_msg_addr;
  logic [MSG_W-1:0] msg_core_rd_word;
  logic [MSG_P-1:0] msg_core_rd_parity;
  logic [BUFFERS-1:0] core_chan_en;
  logic [BUFFERS-1:0] core_chan_we;
  logic [BUFFERS-1:0][COL_W-1:0] core_chan_addr;
  logic [BUFFERS-1:0][CHAN_W-1:0] core_chan_wr_word;
  logic [BUFFERS-1:0][CHAN_W-1:0] chan_core_rd_word;
  logic [BUFFERS-1:0][CHAN_P-1:0] chan_core_rd_parity;
  logic [LBUF_W-1:0] lbuf_core_rd_word;
  logic [LBUF_P-1:0] lbuf_core_rd_parity;

  // Unload
  logic unload_rd_p1;
  logic [COL_W-1:0] unload_rd_col_p1;
  logic sweep_rd_issue;
  logic [MSG_ADDR_W-1:0] sweep_rd_addr;
  logic unload_log_valid_q;
  logic [COL_W-1:0] unload_log_col_q;
  logic copy_log_valid_q;
  logic [CHAN_SEL_W-1:0] copy_log_buffer_q;
  logic [COL_W-1:0] copy_log_col_q;
  logic decode_done_normal;
  logic decode_done_fault;
  logic unload_finish;

  // Fields routed or used by other units
  logic unused_fields;

  assign unused_fields = ^{load_core_beat.core, load_core_beat.last, job_q.rob_index};

  // ---------------------------------------------------------------------------
  // Job control

  assign core_disp_start_ready = state_q == CORE_IDLE;
  assign pipe_run = state_q == CORE_DECODE;
  assign decode_done_fault = pipe_run && pipe_core_fault_valid;
  assign decode_done_normal = pipe_run && !start_pulse_q && pipe_core_drained && !iter_core_busy &&
      !pipe_core_fault_valid;
  assign pipe_flush = disp_core_kill || decode_done_fault || decode_done_normal;
  assign seq_start = start_pulse_q && !disp_core_kill;
  assign seq_stop = pipe_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CORE_IDLE;
      start_pulse_q <= 1'b0;
      sweep_done_q <= 1'b0;
    end else begin
      start_pulse_q <= 1'b0;
      if (disp_core_kill) begin
        state_q <= CORE_IDLE;
      end else begin
        case (state_q)
          CORE_IDLE: begin
            if (disp_core_start_valid) begin
              state_q <= CORE_DECODE;
              start_pulse_q <= 1'b1;
              sweep_done_q <= 1'b0;
            end
          end
          CORE_DECODE: begin
            if (decode_done_fault) state_q <= CORE_IDLE;
            else if (decode_done_normal) state_q <= CORE_HOLD;
          end
          CORE_HOLD: begin
            if (unld_core_release) state_q <= CORE_IDLE;
            else if (unld_core_start) state_q <= CORE_UNLOAD;
          end
          CORE_UNLOAD: begin
            if (unld_core_release) begin
              state_q <= CORE_IDLE;
            end else if (unload_finish) begin
              state_q <= CORE_HOLD;
              sweep_done_q <= 1'b1;
            end
          end
          default: state_q <= CORE_IDLE;
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q <= '0;
    end else if (core_disp_start_ready && disp_core_start_valid) begin
      job_q <= disp_core_job;
    end
  end

  // Result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_disp_done_valid <= 1'b0;
      core_disp_result <= '0;
    end else begin
      core_disp_done_valid <= (decode_done_fault || decode_done_normal) && !disp_core_kill;
      if (decode_done_fault) begin
        core_disp_result <= '0;
        core_disp_result.fault <= 1'b1;
        core_disp_result.code_ecc <= pipe_core_fault_code_ecc;
        core_disp_result.fault_mem <= pipe_core_fault_mem;
        core_disp_result.fault_addr <= pipe_core_fault_addr;
      end else if (decode_done_normal) begin
        core_disp_result <= '0;
        core_disp_result.iterations <= iter_core_iterations;
        core_disp_result.converged <= iter_core_converged;
        core_disp_result.unsat <= iter_core_unsat;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Layer sequencer, check pipeline and iteration control

  crn_layer_seq #(
      .PREFETCH(32)
  ) u_layer_seq (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .seq_start             (seq_start),
      .seq_base              (job_q.code.base),
      .seq_count             (job_q.code.count),
      .seq_stop              (seq_stop),
      .seq_code_req_valid    (seq_code_req_valid),
      .seq_code_req_word     (seq_code_req_word),
      .code_seq_req_ready    (code_seq_req_ready),
      .code_seq_rsp_valid    (code_seq_rsp_valid),
      .code_seq_rsp          (code_seq_rsp),
      .seq_pipe_valid        (seq_pipe_valid),
      .seq_pipe_entry        (seq_pipe_entry),
      .seq_pipe_index        (seq_pipe_index),
      .seq_pipe_first        (seq_pipe_first),
      .seq_pipe_uncorrectable(seq_pipe_uncorrectable),
      .pipe_seq_ready        (pipe_seq_ready)
  );

  crn_check_pipe #(
      .LANES(LANES)
  ) u_check_pipe (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .core_pipe_start         (start_pulse_q),
      .core_pipe_flush         (pipe_flush),
      .core_pipe_run           (pipe_run),
      .core_pipe_z             (job_q.code.z),
      .core_pipe_mb            (job_q.code.m_b),
      .core_pipe_count         (job_q.code.count),
      .core_pipe_max_iter      (job_q.max_iter),
      .core_pipe_weights       (job_q.code.weights),
      .seq_pipe_valid          (seq_pipe_valid),
      .seq_pipe_entry          (seq_pipe_entry),
      .seq_pipe_index          (seq_pipe_index),
      .seq_pipe_first          (seq_pipe_first),
      .seq_pipe_uncorrectable  (seq_pipe_uncorrectable),
      .pipe_seq_ready          (pipe_seq_ready),
      .pipe_acc_rd_en          (pipe_acc_rd_en),
      .pipe_acc_rd_col         (pipe_acc_rd_col),
      .acc_pipe_rd_word        (acc_core_rd_word),
      .acc_pipe_rd_parity      (acc_core_rd_parity),
      .pipe_acc_wr_en          (pipe_acc_wr_en),
      .pipe_acc_wr_col         (pipe_acc_wr_col),
      .pipe_acc_wr_word        (pipe_acc_wr_word),
      .pipe_chan_rd_en         (pipe_chan_rd_en),
      .pipe_chan_rd_col        (pipe_chan_rd_col),
      .chan_pipe_rd_word       (chan_core_rd_word[job_q.buffer]),
      .chan_pipe_rd_parity     (chan_core_rd_parity[job_q.buffer]),
      .pipe_msg_en             (pipe_msg_en),
      .pipe_msg_we             (pipe_msg_we),
      .pipe_msg_addr           (pipe_msg_addr),
      .pipe_msg_wr_word        (pipe_msg_wr_word),
      .msg_pipe_rd_word        (msg_core_rd_word),
      .msg_pipe_rd_parity      (msg_core_rd_parity),
      .pipe_lbuf_rd_en         (pipe_lbuf_rd_en),
      .pipe_lbuf_rd_addr       (pipe_lbuf_rd_addr),
      .lbuf_pipe_rd_word       (lbuf_core_rd_word),
      .lbuf_pipe_rd_parity     (lbuf_core_rd_parity),
      .pipe_lbuf_wr_en         (pipe_lbuf_wr_en),
      .pipe_lbuf_wr_addr       (pipe_lbuf_wr_addr),
      .pipe_lbuf_wr_word       (pipe_lbuf_wr_word),
      .pipe_iter_unsat_valid   (pipe_iter_unsat_valid),
      .pipe_iter_unsat_lanes   (pipe_iter_unsat_lanes),
      .pipe_iter_unsat_iter    (pipe_iter_unsat_iter),
      .pipe_iter_unsat_first   (pipe_iter_unsat_first),
      .pipe_iter_change_valid  (pipe_iter_change_valid),
      .pipe_iter_change_lanes  (pipe_iter_change_lanes),
      .pipe_iter_change_iter   (pipe_iter_change_iter),
      .pipe_iter_change_first  (pipe_iter_change_first),
      .pipe_iter_change_last   (pipe_iter_change_last),
      .iter_pipe_commit        (iter_pipe_commit),
      .iter_pipe_stop          (iter_pipe_stop),
      .pipe_core_fault_valid   (pipe_core_fault_valid),
      .pipe_core_fault_mem     (pipe_core_fault_mem),
      .pipe_core_fault_addr    (pipe_core_fault_addr),
      .pipe_core_fault_code_ecc(pipe_core_fault_code_ecc),
      .pipe_core_log_valid     (pipe_core_log_valid),
      .pipe_core_log_col       (pipe_core_log_col),
      .pipe_core_drained       (pipe_core_drained),
      .pipe_core_msg_words     (pipe_core_msg_words),
      .pipe_core_stall         (core_perf_stall),
      .pipe_core_stall_cause   (core_perf_cause),
      .pipe_core_stall_distance(core_perf_distance)
  );

  crn_iter_ctrl #(
      .LANES(LANES)
  ) u_iter_ctrl (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .core_iter_start       (start_pulse_q),
      .core_iter_early_term  (job_q.early_term),
      .core_iter_max_iter    (job_q.max_iter),
      .pipe_iter_unsat_valid (pipe_iter_unsat_valid),
      .pipe_iter_unsat_lanes (pipe_iter_unsat_lanes),
      .pipe_iter_unsat_iter  (pipe_iter_unsat_iter),
      .pipe_iter_unsat_first (pipe_iter_unsat_first),
      .pipe_iter_change_valid(pipe_iter_change_valid),
      .pipe_iter_change_lanes(pipe_iter_change_lanes),
      .pipe_iter_change_iter (pipe_iter_change_iter),
      .pipe_iter_change_first(pipe_iter_change_first),
      .pipe_iter_change_last (pipe_iter_change_last),
      .iter_pipe_commit      (iter_pipe_commit),
      .iter_pipe_stop        (iter_pipe_stop),
      .iter_core_busy        (iter_core_busy),
      .iter_core_iterations  (iter_core_iterations),
      .iter_core_converged   (iter_core_converged),
      .iter_core_unsat       (iter_core_unsat)
  );

  // ---------------------------------------------------------------------------
  // Memories and port sharing

  assign core_acc_rd_en = pipe_acc_rd_en || unload_rd_p1;
  assign core_acc_rd_col = unload_rd_col_p1 | pipe_acc_rd_col;

  assign core_msg_en = pipe_msg_en || sweep_rd_issue;
  assign core_msg_we = pipe_msg_we && !sweep_rd_issue;
  assign core_msg_addr = sweep_rd_issue ? sweep_rd_addr : pipe_msg_addr;

  // Channel ports: load writes, then copy reads, then decode and unload
  // reads, which never meet a load or copy on the same buffer. Decode and
  // unload read columns are zero while they do not read, so they are merged
  // without a select.
  always_comb begin
    for (int buffer = 0; buffer < BUFFERS; buffer++) begin
      logic load_write;
      logic copy_read;
      logic core_read;
      load_write = load_core_valid && load_core_beat.buffer == CHAN_SEL_W'(buffer);
      copy_read = copy_core_rd_valid && copy_core_rd_buffer == CHAN_SEL_W'(buffer);
      core_read = job_q.buffer == CHAN_SEL_W'(buffer) && (pipe_chan_rd_en || unload_rd_p1);
      core_chan_en[buffer] = load_write || copy_read || core_read;
      core_chan_we[buffer] = load_write;
      if (load_write) core_chan_addr[buffer] = load_core_beat.col;
      else if (copy_read) core_chan_addr[buffer] = copy_core_rd_col;
      else core_chan_addr[buffer] = unload_rd_col_p1 | pipe_chan_rd_col;
      core_chan_wr_word[buffer] = chan_pack(load_core_beat.word);
    end
  end

  crn_core_mem #(
      .LANES  (LANES),
      .BUFFERS(BUFFERS),
      .SIDE_W (SIDE_W)
  ) u_core_mem (
      .clk                (clk),
      .core_acc_rd_en     (core_acc_rd_en),
      .core_acc_rd_col    (core_acc_rd_col),
      .acc_core_rd_word   (acc_core_rd_word),
      .acc_core_rd_parity (acc_core_rd_parity),
      .core_acc_wr_en     (pipe_acc_wr_en),
      .core_acc_wr_col    (pipe_acc_wr_col),
      .core_acc_wr_word   (pipe_acc_wr_word),
      .core_msg_en        (core_msg_en),
      .core_msg_we        (core_msg_we),
      .core_msg_addr      (core_msg_addr),
      .core_msg_wr_word   (pipe_msg_wr_word),
      .msg_core_rd_word   (msg_core_rd_word),
      .msg_core_rd_parity (msg_core_rd_parity),
      .core_chan_en       (core_chan_en),
      .core_chan_we       (core_chan_we),
      .core_chan_addr     (core_chan_addr),
      .core_chan_wr_word  (core_chan_wr_word),
      .chan_core_rd_word  (chan_core_rd_word),
      .chan_core_rd_parity(chan_core_rd_parity),
      .core_lbuf_rd_en    (pipe_lbuf_rd_en),
      .core_lbuf_rd_addr  (pipe_lbuf_rd_addr),
      .lbuf_core_rd_word  (lbuf_core_rd_word),
      .lbuf_core_rd_parity(lbuf_core_rd_parity),
      .core_lbuf_wr_en    (pipe_lbuf_wr_en),
      .core_lbuf_wr_addr  (pipe_lbuf_wr_addr),
      .core_lbuf_wr_word  (pipe_lbuf_wr_word)
  );

  // ---------------------------------------------------------------------------
  // Copy reads, unload and message parity sweep

  crn_core_out #(
      .LANES  (LANES),
      .BUFFERS(BUFFERS)
  ) u_core_out (
      .clk                 (clk),
      .rst_n               (rst_n),
      .state_idle          (state_q == CORE_IDLE),
      .state_hold          (state_q == CORE_HOLD),
      .state_unload        (state_q == CORE_UNLOAD),
      .sweep_done_q        (sweep_done_q),
      .job_buffer          (job_q.buffer),
      .job_n_b             (job_q.code.n_b),
      .disp_core_kill      (disp_core_kill),
      .acc_core_rd_word    (acc_core_rd_word),
      .acc_core_rd_parity  (acc_core_rd_parity),
      .msg_core_rd_word    (msg_core_rd_word),
      .msg_core_rd_parity  (msg_core_rd_parity),
      .chan_core_rd_word   (chan_core_rd_word),
      .chan_core_rd_parity (chan_core_rd_parity),
      .pipe_core_msg_words (pipe_core_msg_words),
      .unload_rd_p1        (unload_rd_p1),
      .unload_rd_col_p1    (unload_rd_col_p1),
      .sweep_rd_issue      (sweep_rd_issue),
      .sweep_rd_addr       (sweep_rd_addr),
      .copy_core_rd_valid  (copy_core_rd_valid),
      .copy_core_rd_buffer (copy_core_rd_buffer),
      .copy_core_rd_col    (copy_core_rd_col),
      .core_copy_rd_valid  (core_copy_rd_valid),
      .core_copy_rd_word   (core_copy_rd_word),
      .copy_log_valid_q    (copy_log_valid_q),
      .copy_log_buffer_q   (copy_log_buffer_q),
      .copy_log_col_q      (copy_log_col_q),
      .unld_core_start     (unld_core_start),
      .core_unld_valid     (core_unld_valid),
      .unld_core_ready     (unld_core_ready),
      .core_unld_col       (core_unld_col),
      .core_unld_dec       (core_unld_dec),
      .core_unld_hard      (core_unld_hard),
      .core_unld_erase     (core_unld_erase),
      .core_disp_unld_done (core_disp_unld_done),
      .core_disp_unld_fault(core_disp_unld_fault),
      .core_disp_unld_mem  (core_disp_unld_mem),
      .core_disp_unld_addr (core_disp_unld_addr),
      .unld_core_release   (unld_core_release),
      .unload_finish       (unload_finish),
      .unload_log_valid_q  (unload_log_valid_q),
      .unload_log_col_q    (unload_log_col_q)
  );

  // ---------------------------------------------------------------------------
  // Channel parity events

  always_comb begin
    core_log_valid = pipe_core_log_valid || unload_log_valid_q;
    core_log_event = '0;
    core_log_event.kind = FK_CHAN_PARITY;
    core_log_event.source = MEM_CHAN;
    core_log_event.core = CORE_W'(CORE_ID);
    core_log_event.addr = {
      7'h00, job_q.buffer, unload_log_valid_q ? unload_log_col_q : pipe_core_log_col
    };
  end

  always_comb begin
    core_copy_log_valid = copy_log_valid_q;
    core_copy_log_event = '0;
    core_copy_log_event.kind = FK_CHAN_PARITY;
    core_copy_log_event.source = MEM_CHAN;
    core_copy_log_event.core = CORE_W'(CORE_ID);
    core_copy_log_event.addr = {7'h00, copy_log_buffer_q, copy_log_col_q};
  end

endmodule
