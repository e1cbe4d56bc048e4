// Check pipeline second phase

module crn_check_update
  import crn_pkg::*;
#(
    parameter  int LANES    = 256,
    parameter  int RS_SLOTS = 4,
    localparam int SIDE_W   = COL_W + SHIFT_W + MSG_ADDR_W + 4,
    localparam int ACC_W    = LANES * 6,
    localparam int MSG_W    = LANES * 2 * EDGES_PER_MSG_WORD,
    localparam int LBUF_W   = LANES * 8 + SIDE_W,
    localparam int LBUF_P   = (LBUF_W + PARITY_SLICE - 1) / PARITY_SLICE,
    localparam int LBUF_A_W = $clog2(LAYER_BUF_DEPTH),
    localparam int READY_W  = $clog2(LAYER_BUF_DEPTH + 1) + 1
) (
    input logic clk,
    input logic rst_n,

    // Job
    input logic             pipe_upd_clear,
    input logic             pipe_upd_run,
    input logic [  Z_W-1:0] pipe_upd_z,
    input logic [LANES-1:0] pipe_upd_lane_valid,

    // Finished layers from the first phase
    input logic [ READY_W-1:0]      pipe_upd_ready_add,
    input logic                     pipe_upd_layer_end,
    input logic                     pipe_upd_rs_push,
    input logic [   LANES-1:0][1:0] pipe_upd_rs_zero_count,
    input logic [   LANES-1:0]      pipe_upd_rs_sign,
    input logic [WEIGHT_W-1:0]      pipe_upd_rs_weight,
    input logic [  ITER_W-1:0]      pipe_upd_rs_iter,

    // Layer buffer
    output logic                upd_lbuf_rd_en,
    output logic [LBUF_A_W-1:0] upd_lbuf_rd_addr,
    input  logic [  LBUF_W-1:0] lbuf_upd_rd_word,
    input  logic [  LBUF_P-1:0] lbuf_upd_rd_parity,

    // Iteration control
    output logic              upd_iter_change_valid,
    output logic [ LANES-1:0] upd_iter_change_lanes,
    output logic [ITER_W-1:0] upd_iter_change_iter,
    output logic              upd_iter_change_first,
    output logic              upd_iter_change_last,
    input  logic [ITER_W-1:0] iter_upd_commit,
    input  logic              iter_upd_stop,

    // Accumulator write
    output logic             upd_acc_wr_en,
    output logic [COL_W-1:0] upd_acc_wr_col,
    output logic [ACC_W-1:0] upd_acc_wr_word,

    // Message write queue
    output logic [           1:0] upd_pipe_wrq_count,
    output logic [MSG_ADDR_W-1:0] upd_msg_wr_addr,
    output logic [     MSG_W-1:0] upd_msg_wr_word,
    input  logic                  pipe_upd_msg_wr_grant,

    // Status
    output logic                upd_pipe_advance,
    output logic                upd_pipe_entry_taken,
    output logic                upd_pipe_layer_done,
    output logic                upd_pipe_fault,
    output logic [LBUF_A_W-1:0] upd_pipe_fault_addr,
    output logic                upd_pipe_drained
);

  localparam int EDGE_W = LANES * 2;
  localparam int RS_PTR_W = $clog2(RS_SLOTS);
  localparam int WRQ_DEPTH = 2;

  // Ternary codes {sign, magnitude}

  // Zero counts
  localparam logic [1:0] ZC_ONE = 2'd1;
  localparam logic [1:0] ZC_MANY = 2'd2;

  // Entry fields kept in the layer buffer, same layout as in crn_check_pipe

  typedef struct packed {
    lbuf_side_t        side;
    logic [ITER_W-1:0] iter;
  } update_ctl_t;

  // Row-state queue, one slot per finished layer
  logic [LANES-1:0][1:0] rs_zero_count_q[RS_SLOTS];
  logic [LANES-1:0] rs_sign_q[RS_SLOTS];
  logic [WEIGHT_W-1:0] rs_weight_q[RS_SLOTS];
  logic [ITER_W-1:0] rs_iter_q[RS_SLOTS];
  logic [RS_PTR_W-1:0] rs_wr_ptr_q;
  logic [RS_PTR_W-1:0] rs_rd_ptr_q;
  logic rs_pop;

  always_ff @(posedge clk) begin
    if (pipe_upd_rs_push) begin
      rs_zero_count_q[rs_wr_ptr_q] <= pipe_upd_rs_zero_count;
      rs_sign_q[rs_wr_ptr_q] <= pipe_upd_rs_sign;
      rs_weight_q[rs_wr_ptr_q] <= pipe_upd_rs_weight;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_iter_q <= '{default: '0};
    end else if (pipe_upd_rs_push) begin
      rs_iter_q[rs_wr_ptr_q] <= pipe_upd_rs_iter;
    end
  end

  // ---------------------------------------------------------------------------
  // Pop

  logic [READY_W-1:0] entries_ready_q;
  logic [READY_W-1:0] entries_ready_avail;
  logic [READY_W-1:0] entries_ready_taken;
  logic [LBUF_A_W-1:0] lbuf_rd_ptr_q;
  logic p2_advance;
  logic issue_q0;
  logic valid_q1;
  logic valid_q2;
  logic valid_q3;
  logic valid_q4;
  logic [LBUF_A_W-1:0] lbuf_addr_q1;
  logic [LBUF_A_W-1:0] lbuf_addr_q2;
  logic [LBUF_W-1:0] lbuf_word_q2;
  logic [LBUF_P-1:0] lbuf_parity_q2;
  update_ctl_t ctl_q2;
  update_ctl_t ctl_q3;
  update_ctl_t ctl_q4;
  logic commit_q3;
  logic commit_q4;
  logic wait_q3;
  logic wait_q4;
  logic msg_due_q3;
  logic wrq_full_q3;

  assign entries_ready_avail = entries_ready_q + pipe_upd_ready_add;
  // Both next counts are formed before the late read decision picks one
  assign entries_ready_taken = entries_ready_avail - READY_W'(1);
  // A layer that ends in this cycle adds at least one entry, so the read is
  // decided without waiting for the sum
  assign issue_q0 = pipe_upd_run && p2_advance && (entries_ready_q != '0 || pipe_upd_layer_end);

  assign upd_lbuf_rd_en = issue_q0;
  assign upd_lbuf_rd_addr = lbuf_rd_ptr_q;

  // Hold while a speculative entry waits for the stop decision. Entries in
  // flight are at most one iteration before or after the commit point, so the
  // low two bits of the difference decide, which keeps a full compare out of
  // the write enables.
  assign commit_q3 = 2'(ctl_q3.iter - iter_upd_commit) != 2'd1;
  assign commit_q4 = 2'(ctl_q4.iter - iter_upd_commit) != 2'd1;
  assign wait_q3 = valid_q3 && !commit_q3 && !iter_upd_stop;
  assign wait_q4 = valid_q4 && !commit_q4 && !iter_upd_stop;
  assign p2_advance = !wait_q3 && !wait_q4 && !wrq_full_q3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries_ready_q <= '0;
      lbuf_rd_ptr_q <= '0;
      rs_wr_ptr_q <= '0;
      rs_rd_ptr_q <= '0;
      valid_q1 <= 1'b0;
      valid_q2 <= 1'b0;
      valid_q3 <= 1'b0;
      valid_q4 <= 1'b0;
    end else if (pipe_upd_clear) begin
      entries_ready_q <= '0;
      lbuf_rd_ptr_q <= '0;
      rs_wr_ptr_q <= '0;
      rs_rd_ptr_q <= '0;
      valid_q1 <= 1'b0;
      valid_q2 <= 1'b0;
      valid_q3 <= 1'b0;
      valid_q4 <= 1'b0;
    end else begin
      entries_ready_q <= issue_q0 ? entries_ready_taken : entries_ready_avail;
      if (issue_q0) lbuf_rd_ptr_q <= lbuf_rd_ptr_q + LBUF_A_W'(1);
      if (pipe_upd_rs_push) rs_wr_ptr_q <= rs_wr_ptr_q + RS_PTR_W'(1);
      if (rs_pop) rs_rd_ptr_q <= rs_rd_ptr_q + RS_PTR_W'(1);
      if (p2_advance) begin
        valid_q1 <= issue_q0;
        valid_q2 <= valid_q1;
        valid_q3 <= valid_q2;
        valid_q4 <= valid_q3;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lbuf_addr_q1 <= '0;
      lbuf_addr_q2 <= '0;
    end else begin
      if (p2_advance && issue_q0) lbuf_addr_q1 <= lbuf_rd_ptr_q;
      if (p2_advance && valid_q1) lbuf_addr_q2 <= lbuf_addr_q1;
    end
  end

  // The RAM output holds its word while the stage is stalled
  always_ff @(posedge clk) begin
    if (p2_advance && valid_q1) begin
      lbuf_word_q2   <= lbuf_upd_rd_word;
      lbuf_parity_q2 <= lbuf_upd_rd_parity;
    end
  end

  assign upd_pipe_advance = p2_advance;
  assign upd_pipe_entry_taken = p2_advance && valid_q1;

  // Check the layer buffer word
  logic [LBUF_P-1:0] lbuf_parity_calc_q2;

  crn_parity_gen #(
      .DATA_W(LBUF_W)
  ) u_lbuf_check (
      .parity_data(lbuf_word_q2),
      .parity_bits(lbuf_parity_calc_q2)
  );

  assign upd_pipe_fault = valid_q2 && (lbuf_parity_calc_q2 != lbuf_parity_q2);
  assign upd_pipe_fault_addr = lbuf_addr_q2;

  // ---------------------------------------------------------------------------
  // New messages, sums and decisions

  logic [WEIGHT_W-1:0] weight_q2;
  logic [EDGE_W-1:0] c2v_next_q2;
  logic [ACC_W-1:0] update_next_q2;
  logic [LANES-1:0] change_next_q2;

  assign ctl_q2.side = lbuf_word_q2[LANES*8+:SIDE_W];
  assign ctl_q2.iter = rs_iter_q[rs_rd_ptr_q];
  assign weight_q2   = rs_weight_q[rs_rd_ptr_q];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [5:0] extrinsic;
      logic signed [5:0] channel;
      logic signed [5:0] sum_new;
      logic [1:0] own;
      logic [1:0] zero_count;
      logic sign_negative;
      logic c2v_is_zero;
      logic c2v_negative;
      logic [1:0] c2v_new;
      logic [1:0] decision;
      logic [1:0] old_decision;
      logic hard;
      logic erase;
      logic decision_bit;
      extrinsic = 6'(signed'(lbuf_word_q2[lane*8+:4]));
      hard = lbuf_word_q2[lane*8+4];
      erase = lbuf_word_q2[lane*8+5];
      old_decision = lbuf_word_q2[lane*8+6+:2];
      zero_count = rs_zero_count_q[rs_rd_ptr_q][lane];
      sign_negative = rs_sign_q[rs_rd_ptr_q][lane];
      channel = channel_term(weight_q2, hard, erase);
      own = ternary_of(channel + extrinsic);
      c2v_is_zero = zero_count == ZC_MANY || (zero_count == ZC_ONE && own != TERN_ZERO);
      c2v_negative = (own == TERN_ZERO) ? sign_negative : (sign_negative ^ (own == TERN_MINUS));
      if (c2v_is_zero || !pipe_upd_lane_valid[lane]) c2v_new = TERN_ZERO;
      else c2v_new = c2v_negative ? TERN_MINUS : TERN_PLUS;
      sum_new  = extrinsic + value_of(c2v_new);
      decision = ternary_of(channel + sum_new);
      if (decision == TERN_ZERO && !erase) decision = hard ? TERN_MINUS : TERN_PLUS;
      decision_bit = (decision == TERN_ZERO) ? hard : (decision == TERN_MINUS);
      c2v_next_q2[lane*2+:2] = c2v_new;
      update_next_q2[lane*6+:6] = {decision_bit, sum_new[4:0]};
      change_next_q2[lane] = pipe_upd_lane_valid[lane] && (decision != old_decision);
    end
  end

  assign rs_pop = p2_advance && valid_q2 && ctl_q2.side.eol;
  assign upd_pipe_layer_done = rs_pop;

  logic [EDGE_W-1:0] c2v_q3;
  logic [ ACC_W-1:0] update_q3;
  logic [ LANES-1:0] change_q3;
  logic [ ACC_W-1:0] update_q4;

  always_ff @(posedge clk) begin
    if (p2_advance && valid_q2) begin
      c2v_q3 <= c2v_next_q2;
      update_q3 <= update_next_q2;
      change_q3 <= change_next_q2;
    end
  end

  // Stage controls reach the commit compares and the drain test
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_q3 <= '0;
      ctl_q4 <= '0;
    end else begin
      if (p2_advance && valid_q2) ctl_q3 <= ctl_q2;
      if (p2_advance && valid_q3) ctl_q4 <= ctl_q3;
    end
  end

  // Changed decisions for the stop decision
  assign upd_iter_change_valid = p2_advance && valid_q3 && commit_q3;
  assign upd_iter_change_lanes = change_q3;
  assign upd_iter_change_iter  = ctl_q3.iter;
  assign upd_iter_change_first = ctl_q3.side.msg_word == '0 && ctl_q3.side.slot == 2'd0;
  assign upd_iter_change_last  = ctl_q3.side.iter_last;

  // Inverse rotation
  crn_shift #(
      .LANES (LANES),
      .WIDTH (6),
      .STAGES(1)
  ) u_inv_shift (
      .clk         (clk),
      .rst_n       (rst_n),
      .shift_en    (p2_advance),
      .shift_z     (pipe_upd_z),
      .shift_amount(ctl_q3.side.inv_shift),
      .shift_in    (update_q3),
      .shift_out   (update_q4)
  );

  // Accumulator write, dropped for a discarded iteration. A committed entry at
  // the last stage never waits itself, so the enable is built apart from the
  // widely loaded advance.
  assign upd_acc_wr_en   = valid_q4 && commit_q4 && !wait_q3 && !wrq_full_q3;
  assign upd_acc_wr_col  = ctl_q4.side.col;
  assign upd_acc_wr_word = update_q4;

  // ---------------------------------------------------------------------------
  // Message words

  logic [EDGE_W-1:0] assembly_q[EDGES_PER_MSG_WORD-1];
  logic [MSG_W-1:0] msg_word_next;
  logic msg_enqueue;
  logic [MSG_W-1:0] wrq_word_q[WRQ_DEPTH];
  logic [MSG_ADDR_W-1:0] wrq_addr_q[WRQ_DEPTH];
  logic wrq_head_q;
  logic wrq_tail_q;
  logic [1:0] wrq_count_q;

  // A word that finds the queue full and the port taken by a read waits a cycle
  assign msg_due_q3 = valid_q3 && commit_q3 && (ctl_q3.side.slot == 2'd3 || ctl_q3.side.eol);
  assign wrq_full_q3 = msg_due_q3 && wrq_count_q == 2'(WRQ_DEPTH) && !pipe_upd_msg_wr_grant;
  assign msg_enqueue = p2_advance && msg_due_q3;

  // Unused slots of a layer's last word are written as zero
  always_comb begin
    for (int edge_index = 0; edge_index < EDGES_PER_MSG_WORD; edge_index++) begin
      if (2'(edge_index) == ctl_q3.side.slot) msg_word_next[edge_index*EDGE_W+:EDGE_W] = c2v_q3;
      else if (2'(edge_index) < ctl_q3.side.slot && edge_index < EDGES_PER_MSG_WORD - 1)
        msg_word_next[edge_index*EDGE_W+:EDGE_W] = assembly_q[edge_index];
      else msg_word_next[edge_index*EDGE_W+:EDGE_W] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (p2_advance && valid_q3 && commit_q3 && ctl_q3.side.slot != 2'd3) begin
      assembly_q[ctl_q3.side.slot] <= c2v_q3;
    end
    if (msg_enqueue) begin
      wrq_word_q[wrq_tail_q] <= msg_word_next;
      wrq_addr_q[wrq_tail_q] <= ctl_q3.side.msg_word;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrq_head_q  <= 1'b0;
      wrq_tail_q  <= 1'b0;
      wrq_count_q <= '0;
    end else if (pipe_upd_clear) begin
      wrq_head_q  <= 1'b0;
      wrq_tail_q  <= 1'b0;
      wrq_count_q <= '0;
    end else begin
      if (pipe_upd_msg_wr_grant) wrq_head_q <= !wrq_head_q;
      if (msg_enqueue) wrq_tail_q <= !wrq_tail_q;
      wrq_count_q <= wrq_count_q + 2'(msg_enqueue) - 2'(pipe_upd_msg_wr_grant);
    end
  end

  assign upd_pipe_wrq_count = wrq_count_q;
  assign upd_msg_wr_addr = wrq_addr_q[wrq_head_q];
  assign upd_msg_wr_word = wrq_word_q[wrq_head_q];

  // Committed work left after the stop decision
  assign upd_pipe_drained = iter_upd_stop && !(valid_q3 && commit_q3) &&
      !(valid_q4 && commit_q4) && wrq_count_q == '0;

endmodule
