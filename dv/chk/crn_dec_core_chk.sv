// Decoder core checker

module crn_dec_core_chk
  import crn_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic         [          2:0] state_q,
    input core_job_t                    job_q,
    input logic                         load_core_valid,
    input load_beat_t                   load_core_beat,
    input logic                         copy_core_rd_valid,
    input logic [CHAN_SEL_W-1:0]        copy_core_rd_buffer,
    input logic                         core_disp_start_ready,
    input logic                         core_disp_done_valid,
    input core_result_t                 core_disp_result,
    input logic                         core_unld_valid,
    input logic                         unld_core_ready,
    input logic         [    COL_W-1:0] core_unld_col,
    input logic         [LANES_MAX-1:0] core_unld_dec,
    input logic                         core_disp_unld_done,
    input logic                         seq_stop,
    input logic                         seq_pipe_valid,
    input logic                         pipe_seq_ready,
    input code_entry_t                  seq_pipe_entry,
    input logic                         pipe_iter_unsat_valid,
    input logic         [   ITER_W-1:0] pipe_iter_unsat_iter,
    input logic                         pipe_iter_unsat_first,
    input logic                         pipe_iter_change_valid,
    input logic         [   ITER_W-1:0] pipe_iter_change_iter,
    input logic                         pipe_iter_change_last,
    input logic                         disp_core_kill,
    input logic                         pipe_chan_rd_en,
    input logic         [    COL_W-1:0] pipe_chan_rd_col,
    input logic                         unload_rd_p1,
    input logic         [    COL_W-1:0] unload_rd_col_p1
);

  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_DECODE = 3'd1;
  localparam logic [2:0] STATE_HOLD = 3'd2;
  localparam logic [2:0] STATE_UNLOAD = 3'd3;

  logic busy;
  logic reading;
  logic [MB_W-1:0] layers_seen_q[2];

  assign busy = state_q != STATE_IDLE;
  assign reading = state_q == STATE_DECODE || state_q == STATE_UNLOAD;

  // A load or copy never touches the buffer in use
  core_load_other_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_core_valid && busy |-> load_core_beat.buffer != job_q.buffer);

  core_copy_other_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_core_rd_valid && reading |-> copy_core_rd_buffer != job_q.buffer);

  core_copy_not_loading :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_core_rd_valid && load_core_valid |-> copy_core_rd_buffer != load_core_beat.buffer);

  // Buffers 0 and 1 and the spare only
  core_buffer_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (load_core_valid |-> load_core_beat.buffer <= CHAN_SPARE) and
      (copy_core_rd_valid |-> copy_core_rd_buffer <= CHAN_SPARE));

  // Decode and unload reads never meet, and an idle read column is zero
  core_reads_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pipe_chan_rd_en && unload_rd_p1) && (pipe_chan_rd_en || pipe_chan_rd_col == '0) &&
      (unload_rd_p1 || unload_rd_col_p1 == '0));

  // Start only while idle, done is a pulse
  core_start_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n) core_disp_start_ready |-> !busy);

  core_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_disp_done_valid |=> !core_disp_done_valid);

  // Result held until the core is idle again
  core_result_held :
  assert property (@(posedge clk) disable iff (!rst_n || disp_core_kill)
      state_q >= STATE_HOLD && $past(
      state_q
  ) >= STATE_HOLD |-> $stable(
      core_disp_result
  ));

  // Unload handshake holds its word
  core_unload_stable :
  assert property (@(posedge clk) disable iff (!rst_n || disp_core_kill)
      core_unld_valid && !unld_core_ready |=> core_unld_valid && $stable(
      core_unld_col
  ) && $stable(
      core_unld_dec
  ));

  core_unload_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_disp_unld_done |=> !core_disp_unld_done);

  // The sequencer holds an offered entry
  core_seq_stable :
  assert property (@(posedge clk) disable iff (!rst_n || seq_stop)
      seq_pipe_valid && !pipe_seq_ready && !$past(
      seq_stop
  ) |=> seq_pipe_valid && $stable(
      seq_pipe_entry
  ));

  // Every layer of an iteration reports its checks before the stop decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layers_seen_q[0] <= '0;
      layers_seen_q[1] <= '0;
    end else if (pipe_iter_unsat_valid) begin
      layers_seen_q[pipe_iter_unsat_iter[0]] <= pipe_iter_unsat_first ? MB_W'(1) :
          layers_seen_q[pipe_iter_unsat_iter[0]] + MB_W'(1);
    end
  end

  core_decision_after_checks :
  assert property (@(posedge clk) disable iff (!rst_n || disp_core_kill)
      pipe_iter_change_valid && pipe_iter_change_last |->
      layers_seen_q[pipe_iter_change_iter[0]] == job_q.code.m_b);

endmodule

bind crn_dec_core crn_dec_core_chk u_dec_core_chk (.*);
