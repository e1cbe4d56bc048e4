// Decoder core copy and unload reads

module crn_core_out
  import crn_pkg::*;
#(
    parameter  int LANES      = 256,
    parameter  int BUFFERS    = 3,
    localparam int ACC_W      = LANES * 6,
    localparam int ACC_P      = (ACC_W + PARITY_SLICE - 1) / PARITY_SLICE,
    localparam int MSG_W      = LANES * 2 * EDGES_PER_MSG_WORD,
    localparam int MSG_P      = (MSG_W + PARITY_SLICE - 1) / PARITY_SLICE,
    localparam int CHAN_W     = LANES * 2,
    localparam int CHAN_P     = (CHAN_W + PARITY_SLICE - 1) / PARITY_SLICE,
    localparam int LANE_GROUP = 32,
    localparam int GROUPS     = LANES / LANE_GROUP
) (
    input logic clk,
    input logic rst_n,

    // Job and core state
    input logic                  state_idle,
    input logic                  state_hold,
    input logic                  state_unload,
    input logic                  sweep_done_q,
    input logic [CHAN_SEL_W-1:0] job_buffer,
    input logic [      NB_W-1:0] job_n_b,
    input logic                  disp_core_kill,

    // Memory read words
    input logic [     ACC_W-1:0]             acc_core_rd_word,
    input logic [     ACC_P-1:0]             acc_core_rd_parity,
    input logic [     MSG_W-1:0]             msg_core_rd_word,
    input logic [     MSG_P-1:0]             msg_core_rd_parity,
    input logic [   BUFFERS-1:0][CHAN_W-1:0] chan_core_rd_word,
    input logic [   BUFFERS-1:0][CHAN_P-1:0] chan_core_rd_parity,
    input logic [MSG_ADDR_W-1:0]             pipe_core_msg_words,

    // Reads on the shared memory ports
    output logic                  unload_rd_p1,
    output logic [     COL_W-1:0] unload_rd_col_p1,
    output logic                  sweep_rd_issue,
    output logic [MSG_ADDR_W-1:0] sweep_rd_addr,

    // Copy reads
    input  logic                       copy_core_rd_valid,
    input  logic      [CHAN_SEL_W-1:0] copy_core_rd_buffer,
    input  logic      [     COL_W-1:0] copy_core_rd_col,
    output logic                       core_copy_rd_valid,
    output col_word_t                  core_copy_rd_word,
    output logic                       copy_log_valid_q,
    output logic      [CHAN_SEL_W-1:0] copy_log_buffer_q,
    output logic      [     COL_W-1:0] copy_log_col_q,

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
    output logic                    unload_finish,
    output logic                    unload_log_valid_q,
    output logic    [    COL_W-1:0] unload_log_col_q
);

  // Column word from a channel word, lanes of a bad slice erased
  function automatic col_word_t chan_unpack(input logic [CHAN_W-1:0] packed_word,
                                            input logic [CHAN_P-1:0] slice_error);
    col_word_t word;
    word = '0;
    for (int group = 0; group < GROUPS; group++) begin
      word.hard[group*LANE_GROUP+:LANE_GROUP] = packed_word[group*2*LANE_GROUP+:LANE_GROUP];
      word.erase[group*LANE_GROUP+:LANE_GROUP] =
          packed_word[group*2*LANE_GROUP+LANE_GROUP+:LANE_GROUP] |
          {LANE_GROUP{slice_error[group]}};
    end
    return word;
  endfunction

  // Unload and sweep state
  logic [NB_W-1:0] unload_next_q;
  logic unload_lost;
  logic unload_move;
  logic unload_out_free;
  logic unload_hold_q;
  logic [COL_W-1:0] unload_hold_col_q;
  logic [NB_W-1:0] unload_taken_q;
  logic unload_cols_done;
  logic sweep_active_q;
  logic [MSG_ADDR_W:0] sweep_addr_q;
  logic sweep_check_q;
  logic [MSG_ADDR_W-1:0] sweep_check_addr_q;
  logic sweep_error;
  logic unload_acc_error;
  logic [CHAN_P-1:0] unload_chan_slice_error;

  // Copy reads, two cycles from request to word

  logic copy_valid_s1;
  logic [CHAN_SEL_W-1:0] copy_buffer_s1;
  logic [COL_W-1:0] copy_col_s1;
  logic [CHAN_P-1:0] copy_parity_calc_s1;
  logic [CHAN_P-1:0] copy_slice_error_s1;

  crn_parity_gen #(
      .DATA_W(CHAN_W)
  ) u_copy_check (
      .parity_data(chan_core_rd_word[copy_buffer_s1]),
      .parity_bits(copy_parity_calc_s1)
  );

  assign copy_slice_error_s1 = copy_parity_calc_s1 ^ chan_core_rd_parity[copy_buffer_s1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_valid_s1 <= 1'b0;
      copy_buffer_s1 <= '0;
      copy_col_s1 <= '0;
      core_copy_rd_valid <= 1'b0;
    end else begin
      copy_valid_s1 <= copy_core_rd_valid;
      if (copy_core_rd_valid) begin
        copy_buffer_s1 <= copy_core_rd_buffer;
        copy_col_s1 <= copy_core_rd_col;
      end
      core_copy_rd_valid <= copy_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (copy_valid_s1) begin
      core_copy_rd_word <= chan_unpack(chan_core_rd_word[copy_buffer_s1], copy_slice_error_s1);
    end
  end

  // Register a copy read's channel parity event for its own log input
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_log_valid_q  <= 1'b0;
      copy_log_buffer_q <= '0;
      copy_log_col_q    <= '0;
    end else begin
      copy_log_valid_q <= copy_valid_s1 && copy_slice_error_s1 != '0;
      if (copy_valid_s1) begin
        copy_log_buffer_q <= copy_buffer_s1;
        copy_log_col_q    <= copy_col_s1;
      end
    end
  end

  // Unload: one column per transfer. Reads leave from registers one cycle
  // after they are chosen, and the RAM output holds the word until it moves
  // to the output register. A read that lands while the held word is still
  // waiting replaces it, so that column is read again.

  logic [ACC_P-1:0] unload_acc_parity_calc;
  logic [CHAN_P-1:0] unload_chan_parity_calc;
  col_word_t unload_chan_word;

  crn_parity_gen #(
      .DATA_W(ACC_W)
  ) u_unload_acc_check (
      .parity_data(acc_core_rd_word),
      .parity_bits(unload_acc_parity_calc)
  );

  crn_parity_gen #(
      .DATA_W(CHAN_W)
  ) u_unload_chan_check (
      .parity_data(chan_core_rd_word[job_buffer]),
      .parity_bits(unload_chan_parity_calc)
  );

  assign unload_chan_slice_error = unload_chan_parity_calc ^ chan_core_rd_parity[job_buffer];
  assign unload_chan_word = chan_unpack(chan_core_rd_word[job_buffer], unload_chan_slice_error);
  assign unload_acc_error = unload_move && (unload_acc_parity_calc != acc_core_rd_parity);

  assign unload_out_free = !core_unld_valid || unld_core_ready;
  assign unload_move = unload_hold_q && unload_out_free;
  assign unload_lost = unload_rd_p1 && unload_hold_q && !unload_out_free;
  assign unload_cols_done = unload_taken_q == job_n_b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unload_rd_p1      <= 1'b0;
      unload_rd_col_p1  <= '0;
      unload_next_q     <= '0;
      unload_hold_q     <= 1'b0;
      unload_hold_col_q <= '0;
      unload_taken_q    <= '0;
      core_unld_valid   <= 1'b0;
    end else if (!state_unload || disp_core_kill) begin
      unload_rd_p1    <= 1'b0;
      unload_rd_col_p1 <= '0;
      unload_next_q   <= '0;
      unload_hold_q   <= 1'b0;
      unload_taken_q  <= '0;
      core_unld_valid <= 1'b0;
    end else begin
      // Choose the next read, going back to a replaced column
      if (unload_lost) begin
        unload_rd_p1 <= 1'b1;
        unload_rd_col_p1 <= unload_hold_col_q;
        unload_next_q <= NB_W'(unload_hold_col_q) + NB_W'(1);
      end else begin
        unload_rd_p1 <= unload_next_q < job_n_b;
        unload_rd_col_p1 <= (unload_next_q < job_n_b) ? COL_W'(unload_next_q) : '0;
        if (unload_next_q < job_n_b) unload_next_q <= unload_next_q + NB_W'(1);
      end

      // Word held at the RAM output
      if (unload_rd_p1) begin
        unload_hold_q <= !unload_lost;
        unload_hold_col_q <= unload_rd_col_p1;
      end else if (unload_move) begin
        unload_hold_q <= 1'b0;
      end

      if (unload_move) core_unld_valid <= 1'b1;
      else if (unld_core_ready) core_unld_valid <= 1'b0;
      if (core_unld_valid && unld_core_ready) unload_taken_q <= unload_taken_q + NB_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (unload_move) begin
      core_unld_col   <= unload_hold_col_q;
      core_unld_hard  <= unload_chan_word.hard;
      core_unld_erase <= unload_chan_word.erase;
      core_unld_dec   <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        core_unld_dec[lane] <= acc_core_rd_word[lane*6+5];
      end
    end
  end

  // Message parity sweep beside the first unload
  assign sweep_rd_addr  = sweep_addr_q[MSG_ADDR_W-1:0];
  assign sweep_rd_issue = sweep_active_q && sweep_addr_q < (MSG_ADDR_W + 1)'(pipe_core_msg_words);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b0;
      sweep_addr_q <= '0;
      sweep_check_q <= 1'b0;
      sweep_check_addr_q <= '0;
    end else if (disp_core_kill || state_idle) begin
      sweep_active_q <= 1'b0;
      sweep_addr_q   <= '0;
      sweep_check_q  <= 1'b0;
    end else begin
      if (state_hold && unld_core_start && !sweep_done_q) begin
        sweep_active_q <= 1'b1;
        sweep_addr_q   <= '0;
      end else if (sweep_rd_issue) begin
        sweep_addr_q <= sweep_addr_q + (MSG_ADDR_W + 1)'(1);
      end else begin
        sweep_active_q <= 1'b0;
      end
      sweep_check_q <= sweep_rd_issue;
      if (sweep_rd_issue) sweep_check_addr_q <= sweep_addr_q[MSG_ADDR_W-1:0];
    end
  end

  logic [MSG_P-1:0] sweep_parity_calc;

  crn_parity_gen #(
      .DATA_W(MSG_W)
  ) u_sweep_check (
      .parity_data(msg_core_rd_word),
      .parity_bits(sweep_parity_calc)
  );

  assign sweep_error   = sweep_check_q && (sweep_parity_calc != msg_core_rd_parity);
  assign unload_finish = state_unload && unload_cols_done && !sweep_active_q && !sweep_check_q;

  // Unload faults, first one kept. The flag is cleared when the job leaves the
  // core, so that the unload of the next job never reads a stale fault.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_disp_unld_done  <= 1'b0;
      core_disp_unld_fault <= 1'b0;
      core_disp_unld_mem   <= MEM_ACC;
      core_disp_unld_addr  <= '0;
    end else begin
      core_disp_unld_done <= unload_finish && !unld_core_release && !disp_core_kill;
      if (disp_core_kill || unld_core_release ||
          (state_hold && unld_core_start && !sweep_done_q)) begin
        core_disp_unld_fault <= 1'b0;
        core_disp_unld_mem   <= MEM_ACC;
        core_disp_unld_addr  <= '0;
      end else if (!core_disp_unld_fault && unload_acc_error) begin
        core_disp_unld_fault <= 1'b1;
        core_disp_unld_mem   <= MEM_ACC;
        core_disp_unld_addr  <= 16'(unload_hold_col_q);
      end else if (!core_disp_unld_fault && sweep_error) begin
        core_disp_unld_fault <= 1'b1;
        core_disp_unld_mem   <= MEM_MSG;
        core_disp_unld_addr  <= 16'(sweep_check_addr_q);
      end
    end
  end

  // Register an unload read's channel parity event
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unload_log_valid_q <= 1'b0;
      unload_log_col_q   <= '0;
    end else begin
      unload_log_valid_q <= unload_move && unload_chan_slice_error != '0;
      if (unload_move) unload_log_col_q <= unload_hold_col_q;
    end
  end

endmodule
