// First-phase issue of the check pipeline

module crn_check_issue
  import crn_pkg::*;
#(
    parameter int RS_SLOTS = 4
) (
    input logic clk,
    input logic rst_n,

    // Job
    input logic                   pipe_issue_clear,
    input logic                   pipe_issue_start,
    input logic                   pipe_issue_run,
    input logic [        Z_W-1:0] pipe_issue_z,
    input logic [       MB_W-1:0] pipe_issue_mb,
    input logic [ENTRY_CNT_W-1:0] pipe_issue_count,
    input logic [     ITER_W-1:0] pipe_issue_max_iter,
    input logic [  2*WEIGHTS-1:0] pipe_issue_weights,
    input logic                   pipe_issue_fault_seen,

    // Entry stream
    input  logic                          seq_pipe_valid,
    input  code_entry_t                   seq_pipe_entry,
    input  logic        [ENTRY_CNT_W-1:0] seq_pipe_index,
    input  logic                          seq_pipe_first,
    input  logic                          seq_pipe_uncorrectable,
    output logic                          pipe_seq_ready,

    // Iteration control
    input logic [ITER_W-1:0] iter_pipe_commit,
    input logic              iter_pipe_stop,

    // Second phase
    input logic             pipe_issue_acc_wr_en,
    input logic [COL_W-1:0] pipe_issue_acc_wr_col,
    input logic             pipe_issue_entry_taken,
    input logic             pipe_issue_layer_done,
    input logic             pipe_issue_advance,
    input logic [      1:0] pipe_issue_wrq_count,
    input logic             pipe_issue_msg_wr_grant,

    // Issued entry, one cycle after its issue
    output logic       issue_pipe_valid_p1,
    output logic [COL_W-1:0] issue_pipe_rd_col_p1,
    output issue_ctl_t issue_pipe_ctl_p1,
    output logic       issue_pipe_msg_rd_p1,

    // Status
    output logic                     issue_pipe_code_fault,
    output logic    [ENTRY_CNT_W-1:0] issue_pipe_code_index,
    output logic    [ MSG_ADDR_W-1:0] issue_pipe_msg_words,
    output logic                     pipe_core_stall,
    output logic    [           1:0] pipe_core_stall_cause,
    output logic    [    LAYER_W-1:0] pipe_core_stall_distance
);

  localparam int RS_CNT_W = $clog2(RS_SLOTS + 1);
  localparam int CREDIT_W = $clog2(LAYER_BUF_DEPTH + 1);
  localparam int WRQ_DEPTH = 2;
  localparam int MSG_CNT_W = MSG_ADDR_W + 1;

  // Stall causes
  localparam logic [1:0] CAUSE_COLUMN = 2'd0;
  localparam logic [1:0] CAUSE_MESSAGE = 2'd1;
  localparam logic [1:0] CAUSE_BUFFER = 2'd2;
  localparam logic [1:0] CAUSE_DECISION = 2'd3;

  // ---------------------------------------------------------------------------
  // Issue register

  // The entry waits here for its hazards to clear. Its column hazard is looked
  // up a cycle ahead, with that cycle's scoreboard set and clear forwarded, so
  // the issue decision starts from flops and the RAM reads leave from flops
  // one cycle later.
  logic take_p0;
  logic issue_p0;
  logic valid_p0;
  code_entry_t entry_p0;
  logic [ENTRY_CNT_W-1:0] index_p0;
  logic first_p0;
  logic iter_last_p0;
  logic uncorrectable_p0;
  logic pending_p0;
  logic sb_take_pending;
  logic sb_hold_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p0 <= 1'b0;
      pending_p0 <= 1'b0;
    end else if (pipe_issue_clear) begin
      valid_p0 <= 1'b0;
      pending_p0 <= 1'b0;
    end else begin
      if (take_p0) valid_p0 <= 1'b1;
      else if (issue_p0) valid_p0 <= 1'b0;
      pending_p0 <= take_p0 ? sb_take_pending : sb_hold_pending;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_p0 <= '0;
      index_p0 <= '0;
      first_p0 <= 1'b0;
      iter_last_p0 <= 1'b0;
      uncorrectable_p0 <= 1'b0;
    end else if (take_p0) begin
      entry_p0 <= seq_pipe_entry;
      index_p0 <= seq_pipe_index;
      first_p0 <= seq_pipe_first;
      iter_last_p0 <= seq_pipe_index == pipe_issue_count - ENTRY_CNT_W'(1);
      uncorrectable_p0 <= seq_pipe_uncorrectable;
    end
  end

  assign take_p0 = seq_pipe_valid && pipe_issue_run && (!valid_p0 || issue_p0);
  assign pipe_seq_ready = take_p0;

  // ---------------------------------------------------------------------------
  // Issue

  logic [PLACE_W-1:0] place_p0;
  logic [LAYER_W-1:0] layer_p0;
  logic [ITER_W-1:0] iter_p0;
  logic [MSG_ADDR_W-1:0] word_p0;
  logic [1:0] slot_p0;
  logic word_start_p0;
  logic msg_read_p0;
  logic [3:0] weight_index_p0;
  logic [WEIGHT_W-1:0] weight_p0;
  logic [SHIFT_W-1:0] inv_shift_p0;
  logic active_p0;
  logic hazard_column_p0;
  logic hazard_message_p0;
  logic hazard_buffer_p0;
  logic hazard_iteration_p0;
  logic [LAYER_W-1:0] sb_layer;
  logic [COL_MAX-1:0] fresh_q;
  issue_ctl_t ctl_p0;

  logic [CREDIT_W-1:0] lbuf_credit_q;
  logic [RS_CNT_W-1:0] layers_in_flight_q;
  logic [MSG_CNT_W-1:0] msg_outstanding_q;
  logic [MSG_CNT_W-1:0] msg_words_q;

  assign slot_p0 = place_p0[1:0];
  assign word_start_p0 = slot_p0 == 2'd0;
  assign msg_read_p0 = word_start_p0 && iter_p0 != '0;
  assign weight_index_p0 = (iter_p0 > ITER_W'(WEIGHTS - 1)) ? 4'(WEIGHTS - 1) : iter_p0[3:0];
  assign weight_p0 = pipe_issue_weights[weight_index_p0*WEIGHT_W+:WEIGHT_W];
  assign inv_shift_p0 = (entry_p0.shift == '0) ? '0 :
      SHIFT_W'(pipe_issue_z - Z_W'(entry_p0.shift));

  // Stall conditions
  assign active_p0 = pipe_issue_run && !iter_pipe_stop && !pipe_issue_fault_seen && (iter_p0 < pipe_issue_max_iter);
  assign hazard_column_p0 = pending_p0;
  assign hazard_message_p0 = msg_read_p0 &&
      (pipe_issue_wrq_count == 2'(WRQ_DEPTH) || msg_outstanding_q >= msg_words_q);
  assign hazard_buffer_p0 = (lbuf_credit_q == CREDIT_W'(LAYER_BUF_DEPTH)) ||
      (place_p0 == '0 && layers_in_flight_q == RS_CNT_W'(RS_SLOTS));
  assign hazard_iteration_p0 = first_p0 && iter_p0 >= ITER_W'(2) &&
      iter_pipe_commit < iter_p0 - ITER_W'(1);

  assign issue_p0 = valid_p0 && active_p0 && !uncorrectable_p0 && !hazard_column_p0 &&
      !hazard_message_p0 && !hazard_buffer_p0 && !hazard_iteration_p0;

  always_comb begin
    ctl_p0.col = entry_p0.col;
    ctl_p0.shift = entry_p0.shift;
    ctl_p0.inv_shift = inv_shift_p0;
    ctl_p0.msg_word = word_p0;
    ctl_p0.slot = slot_p0;
    ctl_p0.place = place_p0;
    ctl_p0.eol = entry_p0.eol;
    ctl_p0.iter_last = iter_last_p0;
    ctl_p0.layer_first = layer_p0 == '0;
    ctl_p0.msg_read = msg_read_p0;
    ctl_p0.msg_zero = iter_p0 == '0;
    ctl_p0.fresh = fresh_q[entry_p0.col];
    ctl_p0.weight = weight_p0;
    ctl_p0.iter = iter_p0;
  end

  // Position in the code
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_p0 <= '0;
      layer_p0 <= '0;
      iter_p0  <= '0;
      word_p0  <= '0;
    end else if (pipe_issue_clear) begin
      place_p0 <= '0;
      layer_p0 <= '0;
      iter_p0  <= '0;
      word_p0  <= '0;
    end else if (issue_p0) begin
      if (iter_last_p0) begin
        place_p0 <= '0;
        layer_p0 <= '0;
        iter_p0  <= iter_p0 + ITER_W'(1);
        word_p0  <= '0;
      end else if (entry_p0.eol) begin
        place_p0 <= '0;
        layer_p0 <= layer_p0 + LAYER_W'(1);
        word_p0  <= word_p0 + MSG_ADDR_W'(1);
      end else begin
        place_p0 <= place_p0 + PLACE_W'(1);
        word_p0  <= word_p0 + MSG_ADDR_W'(slot_p0 == 2'd3);
      end
    end
  end

  // Column scoreboard
  crn_col_scoreboard u_scoreboard (
      .clk                (clk),
      .rst_n              (rst_n),
      .sb_flush           (pipe_issue_clear),
      .pipe_sb_hold_col   (entry_p0.col),
      .sb_pipe_hold_next  (sb_hold_pending),
      .sb_pipe_hold_layer (sb_layer),
      .pipe_sb_take_col   (seq_pipe_entry.col),
      .sb_pipe_take_next  (sb_take_pending),
      .pipe_sb_set_valid  (issue_p0),
      .pipe_sb_set_col    (entry_p0.col),
      .pipe_sb_set_layer  (layer_p0),
      .pipe_sb_clear_valid(pipe_issue_acc_wr_en),
      .pipe_sb_clear_col  (pipe_issue_acc_wr_col)
  );

  // Stall report
  logic stall_p0;
  logic [1:0] stall_cause_p0;
  logic [LAYER_W:0] distance_raw_p0;
  logic [LAYER_W-1:0] distance_p0;

  assign stall_p0 = valid_p0 && active_p0 && !uncorrectable_p0 && !issue_p0;
  assign distance_raw_p0 = {1'b0, layer_p0} - {1'b0, sb_layer};
  assign distance_p0 = LAYER_W'(distance_raw_p0[LAYER_W] ?
      distance_raw_p0 + (LAYER_W + 1)'(pipe_issue_mb) : distance_raw_p0);

  always_comb begin
    if (hazard_column_p0) stall_cause_p0 = CAUSE_COLUMN;
    else if (hazard_message_p0) stall_cause_p0 = CAUSE_MESSAGE;
    else if (hazard_iteration_p0 || !pipe_issue_advance) stall_cause_p0 = CAUSE_DECISION;
    else stall_cause_p0 = CAUSE_BUFFER;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_core_stall <= 1'b0;
      pipe_core_stall_cause <= '0;
      pipe_core_stall_distance <= '0;
    end else begin
      pipe_core_stall <= stall_p0;
      pipe_core_stall_cause <= stall_cause_p0;
      pipe_core_stall_distance <= hazard_column_p0 ? distance_p0 : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Issued entry, whose RAM reads leave from these registers

  // The read column is zero without a read, so the core can merge it with the
  // unload column without a select
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_pipe_valid_p1 <= 1'b0;
      issue_pipe_rd_col_p1 <= '0;
      issue_pipe_msg_rd_p1 <= 1'b0;
    end else if (pipe_issue_clear) begin
      issue_pipe_valid_p1 <= 1'b0;
      issue_pipe_rd_col_p1 <= '0;
      issue_pipe_msg_rd_p1 <= 1'b0;
    end else begin
      issue_pipe_valid_p1 <= issue_p0;
      issue_pipe_rd_col_p1 <= issue_p0 ? entry_p0.col : '0;
      issue_pipe_msg_rd_p1 <= issue_p0 && msg_read_p0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_pipe_ctl_p1 <= '0;
    end else if (issue_p0) begin
      issue_pipe_ctl_p1 <= ctl_p0;
    end
  end

  assign issue_pipe_code_fault = valid_p0 && active_p0 && uncorrectable_p0;
  assign issue_pipe_code_index = index_p0;

  // Occupancy of the layer buffer and the row-state queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layers_in_flight_q <= '0;
      lbuf_credit_q <= '0;
    end else if (pipe_issue_clear) begin
      layers_in_flight_q <= '0;
      lbuf_credit_q <= '0;
    end else begin
      layers_in_flight_q <= layers_in_flight_q + RS_CNT_W'(issue_p0 && place_p0 == '0) -
          RS_CNT_W'(pipe_issue_layer_done);
      lbuf_credit_q <= lbuf_credit_q + CREDIT_W'(issue_p0) - CREDIT_W'(pipe_issue_entry_taken);
    end
  end

  // Accumulator writes clear the fresh bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '0;
    end else if (pipe_issue_start) begin
      fresh_q <= '1;
    end else if (pipe_issue_acc_wr_en) begin
      fresh_q[pipe_issue_acc_wr_col] <= 1'b0;
    end
  end

  // A word is read again only after its previous write, one code length of
  // words earlier in the same cyclic order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_outstanding_q <= '0;
      msg_words_q <= '0;
    end else if (pipe_issue_clear) begin
      msg_outstanding_q <= '0;
      msg_words_q <= pipe_issue_start ? '0 : msg_words_q;
    end else begin
      msg_outstanding_q <= msg_outstanding_q + MSG_CNT_W'(issue_p0 && word_start_p0) -
          MSG_CNT_W'(pipe_issue_msg_wr_grant);
      if (issue_p0 && word_start_p0 && iter_p0 == '0) msg_words_q <= msg_words_q + MSG_CNT_W'(1);
    end
  end

  assign issue_pipe_msg_words = msg_words_q[MSG_ADDR_W-1:0];

  // Reserved entry bits are not used
  logic unused_entry_bits;

  assign unused_entry_bits = ^entry_p0.reserved;

endmodule
