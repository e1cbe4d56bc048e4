// Layered check pipeline, both phases

module crn_check_pipe
  import crn_pkg::*;
#(
    parameter  int LANES    = 256,
    parameter  int RS_SLOTS = 4,
    localparam int SIDE_W   = COL_W + SHIFT_W + MSG_ADDR_W + 4,
    localparam int ACC_W    = LANES * 6,
    localparam int ACC_P    = (ACC_W + PARITY_SLICE - 1) / PARITY_SLICE,
    localparam int MSG_W    = LANES * 2 * EDGES_PER_MSG_WORD,
    localparam int MSG_P    = (MSG_W + PARITY_SLICE - 1) / PARITY_SLICE,
    localparam int CHAN_W   = LANES * 2,
    localparam int CHAN_P   = (CHAN_W + PARITY_SLICE - 1) / PARITY_SLICE,
    localparam int LBUF_W   = LANES * 8 + SIDE_W,
    localparam int LBUF_P   = (LBUF_W + PARITY_SLICE - 1) / PARITY_SLICE,
    localparam int LBUF_A_W = $clog2(LAYER_BUF_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Job
    input logic                   core_pipe_start,
    input logic                   core_pipe_flush,
    input logic                   core_pipe_run,
    input logic [        Z_W-1:0] core_pipe_z,
    input logic [       MB_W-1:0] core_pipe_mb,
    input logic [ENTRY_CNT_W-1:0] core_pipe_count,
    input logic [     ITER_W-1:0] core_pipe_max_iter,
    input logic [  2*WEIGHTS-1:0] core_pipe_weights,

    // Entry stream
    input  logic                          seq_pipe_valid,
    input  code_entry_t                   seq_pipe_entry,
    input  logic        [ENTRY_CNT_W-1:0] seq_pipe_index,
    input  logic                          seq_pipe_first,
    input  logic                          seq_pipe_uncorrectable,
    output logic                          pipe_seq_ready,

    // Accumulators and decisions
    output logic             pipe_acc_rd_en,
    output logic [COL_W-1:0] pipe_acc_rd_col,
    input  logic [ACC_W-1:0] acc_pipe_rd_word,
    input  logic [ACC_P-1:0] acc_pipe_rd_parity,
    output logic             pipe_acc_wr_en,
    output logic [COL_W-1:0] pipe_acc_wr_col,
    output logic [ACC_W-1:0] pipe_acc_wr_word,

    // Channel buffer being decoded
    output logic              pipe_chan_rd_en,
    output logic [ COL_W-1:0] pipe_chan_rd_col,
    input  logic [CHAN_W-1:0] chan_pipe_rd_word,
    input  logic [CHAN_P-1:0] chan_pipe_rd_parity,

    // Messages
    output logic                  pipe_msg_en,
    output logic                  pipe_msg_we,
    output logic [MSG_ADDR_W-1:0] pipe_msg_addr,
    output logic [     MSG_W-1:0] pipe_msg_wr_word,
    input  logic [     MSG_W-1:0] msg_pipe_rd_word,
    input  logic [     MSG_P-1:0] msg_pipe_rd_parity,

    // Layer buffer
    output logic                pipe_lbuf_rd_en,
    output logic [LBUF_A_W-1:0] pipe_lbuf_rd_addr,
    input  logic [  LBUF_W-1:0] lbuf_pipe_rd_word,
    input  logic [  LBUF_P-1:0] lbuf_pipe_rd_parity,
    output logic                pipe_lbuf_wr_en,
    output logic [LBUF_A_W-1:0] pipe_lbuf_wr_addr,
    output logic [  LBUF_W-1:0] pipe_lbuf_wr_word,

    // Iteration control
    output logic              pipe_iter_unsat_valid,
    output logic [ LANES-1:0] pipe_iter_unsat_lanes,
    output logic [ITER_W-1:0] pipe_iter_unsat_iter,
    output logic              pipe_iter_unsat_first,
    output logic              pipe_iter_change_valid,
    output logic [ LANES-1:0] pipe_iter_change_lanes,
    output logic [ITER_W-1:0] pipe_iter_change_iter,
    output logic              pipe_iter_change_first,
    output logic              pipe_iter_change_last,
    input  logic [ITER_W-1:0] iter_pipe_commit,
    input  logic              iter_pipe_stop,

    // Status
    output logic                     pipe_core_fault_valid,
    output mem_id_e                  pipe_core_fault_mem,
    output logic    [          15:0] pipe_core_fault_addr,
    output logic                     pipe_core_fault_code_ecc,
    output logic                     pipe_core_log_valid,
    output logic    [     COL_W-1:0] pipe_core_log_col,
    output logic                     pipe_core_drained,
    output logic    [MSG_ADDR_W-1:0] pipe_core_msg_words,
    output logic                     pipe_core_stall,
    output logic    [           1:0] pipe_core_stall_cause,
    output logic    [   LAYER_W-1:0] pipe_core_stall_distance
);

  localparam int LANE_GROUP = 32;
  localparam int EDGE_W = LANES * 2;
  localparam int READY_W = $clog2(LAYER_BUF_DEPTH + 1) + 1;

  // Zero counts
  localparam logic [1:0] ZC_NONE = 2'd0;
  localparam logic [1:0] ZC_ONE = 2'd1;
  localparam logic [1:0] ZC_MANY = 2'd2;

  logic clear;
  logic fault_seen_q;
  logic [LANES-1:0] lane_valid;

  assign clear = core_pipe_start || core_pipe_flush;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_valid
    assign lane_valid[lane] = Z_W'(lane) < core_pipe_z;
  end

  // ---------------------------------------------------------------------------
  // First phase: issue

  logic valid_p1;
  logic [COL_W-1:0] rd_col_p1;
  logic msg_rd_p1;
  issue_ctl_t ctl_p1;
  logic [1:0] wrq_count;
  logic msg_wr_grant;
  logic p2_advance;
  logic layer_done;
  logic entry_taken;
  logic code_fault;
  logic [ENTRY_CNT_W-1:0] code_index;
  logic [COL_MAX-1:0] chan_logged_q;

  crn_check_issue #(
      .RS_SLOTS(RS_SLOTS)
  ) u_issue (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .pipe_issue_clear        (clear),
      .pipe_issue_start        (core_pipe_start),
      .pipe_issue_run          (core_pipe_run),
      .pipe_issue_z            (core_pipe_z),
      .pipe_issue_mb           (core_pipe_mb),
      .pipe_issue_count        (core_pipe_count),
      .pipe_issue_max_iter     (core_pipe_max_iter),
      .pipe_issue_weights      (core_pipe_weights),
      .pipe_issue_fault_seen   (fault_seen_q),
      .seq_pipe_valid          (seq_pipe_valid),
      .seq_pipe_entry          (seq_pipe_entry),
      .seq_pipe_index          (seq_pipe_index),
      .seq_pipe_first          (seq_pipe_first),
      .seq_pipe_uncorrectable  (seq_pipe_uncorrectable),
      .pipe_seq_ready          (pipe_seq_ready),
      .iter_pipe_commit        (iter_pipe_commit),
      .iter_pipe_stop          (iter_pipe_stop),
      .pipe_issue_acc_wr_en    (pipe_acc_wr_en),
      .pipe_issue_acc_wr_col   (pipe_acc_wr_col),
      .pipe_issue_entry_taken  (entry_taken),
      .pipe_issue_layer_done   (layer_done),
      .pipe_issue_advance      (p2_advance),
      .pipe_issue_wrq_count    (wrq_count),
      .pipe_issue_msg_wr_grant (msg_wr_grant),
      .issue_pipe_valid_p1     (valid_p1),
      .issue_pipe_rd_col_p1    (rd_col_p1),
      .issue_pipe_ctl_p1       (ctl_p1),
      .issue_pipe_msg_rd_p1    (msg_rd_p1),
      .issue_pipe_code_fault   (code_fault),
      .issue_pipe_code_index   (code_index),
      .issue_pipe_msg_words    (pipe_core_msg_words),
      .pipe_core_stall         (pipe_core_stall),
      .pipe_core_stall_cause   (pipe_core_stall_cause),
      .pipe_core_stall_distance(pipe_core_stall_distance)
  );


  // ---------------------------------------------------------------------------
  // First phase: read, check and rotate

  logic valid_p2;
  logic valid_p3;
  logic valid_p4;
  logic valid_p5;
  issue_ctl_t ctl_p2;
  issue_ctl_t ctl_p3;
  issue_ctl_t ctl_p4;
  issue_ctl_t ctl_p5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p2 <= 1'b0;
      valid_p3 <= 1'b0;
      valid_p4 <= 1'b0;
      valid_p5 <= 1'b0;
    end else if (clear) begin
      valid_p2 <= 1'b0;
      valid_p3 <= 1'b0;
      valid_p4 <= 1'b0;
      valid_p5 <= 1'b0;
    end else begin
      valid_p2 <= valid_p1;
      valid_p3 <= valid_p2;
      valid_p4 <= valid_p3;
      valid_p5 <= valid_p4;
    end
  end

  // Stage controls are reset because the layer-end count of the second phase
  // adds stage fields under a valid, and gates do not cancel an unknown there.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_p2 <= '0;
      ctl_p3 <= '0;
      ctl_p4 <= '0;
      ctl_p5 <= '0;
    end else begin
      if (valid_p1) ctl_p2 <= ctl_p1;
      if (valid_p2) ctl_p3 <= ctl_p2;
      if (valid_p3) ctl_p4 <= ctl_p3;
      if (valid_p4) ctl_p5 <= ctl_p4;
    end
  end

  // RAM reads leave from the stage registers
  assign pipe_acc_rd_en   = valid_p1;
  assign pipe_acc_rd_col  = rd_col_p1;
  assign pipe_chan_rd_en  = valid_p1;
  assign pipe_chan_rd_col = rd_col_p1;

  // Register the RAM outputs
  logic [ ACC_W-1:0] acc_word_p3;
  logic [ ACC_P-1:0] acc_parity_p3;
  logic [CHAN_W-1:0] chan_word_p3;
  logic [CHAN_P-1:0] chan_parity_p3;
  logic [ MSG_W-1:0] msg_word_p3;
  logic [ MSG_P-1:0] msg_parity_p3;

  // Zero the accumulator word of a fresh column, whose RAM word has not been
  // written in this frame, so that no unwritten contents reach the checks
  always_ff @(posedge clk) begin
    if (valid_p2) begin
      acc_word_p3 <= acc_pipe_rd_word & {ACC_W{!ctl_p2.fresh}};
      acc_parity_p3 <= acc_pipe_rd_parity & {ACC_P{!ctl_p2.fresh}};
      chan_word_p3 <= chan_pipe_rd_word;
      chan_parity_p3 <= chan_pipe_rd_parity;
    end
    if (valid_p2 && ctl_p2.msg_read) begin
      msg_word_p3   <= msg_pipe_rd_word;
      msg_parity_p3 <= msg_pipe_rd_parity;
    end
  end

  // Check parity
  logic [ACC_P-1:0] acc_parity_calc_p3;
  logic [CHAN_P-1:0] chan_parity_calc_p3;
  logic [MSG_P-1:0] msg_parity_calc_p3;
  logic [CHAN_P-1:0] chan_slice_error_p3;
  logic acc_error_p3;
  logic msg_error_p3;
  logic chan_error_p3;

  crn_parity_gen #(
      .DATA_W(ACC_W)
  ) u_acc_check (
      .parity_data(acc_word_p3),
      .parity_bits(acc_parity_calc_p3)
  );

  crn_parity_gen #(
      .DATA_W(CHAN_W)
  ) u_chan_check (
      .parity_data(chan_word_p3),
      .parity_bits(chan_parity_calc_p3)
  );

  crn_parity_gen #(
      .DATA_W(MSG_W)
  ) u_msg_check (
      .parity_data(msg_word_p3),
      .parity_bits(msg_parity_calc_p3)
  );

  assign chan_slice_error_p3 = chan_parity_calc_p3 ^ chan_parity_p3;
  assign acc_error_p3 = valid_p3 && !ctl_p3.fresh && (acc_parity_calc_p3 != acc_parity_p3);
  assign msg_error_p3 = valid_p3 && ctl_p3.msg_read && (msg_parity_calc_p3 != msg_parity_p3);
  assign chan_error_p3 = valid_p3 && (chan_slice_error_p3 != '0);

  // Substitute fresh columns and erase lanes of a bad channel slice
  logic [LANES*8-1:0] fwd_in_p3;
  logic [ EDGE_W-1:0] c2v_p3;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic hard;
      logic erase;
      logic decision;
      logic [4:0] sum;
      hard = chan_word_p3[(lane/LANE_GROUP)*2*LANE_GROUP+(lane%LANE_GROUP)];
      erase = chan_word_p3[(lane/LANE_GROUP)*2*LANE_GROUP+LANE_GROUP+(lane%LANE_GROUP)] ||
          chan_slice_error_p3[lane/LANE_GROUP];
      decision = ctl_p3.fresh ? hard : acc_word_p3[lane*6+5];
      sum = ctl_p3.fresh ? 5'd0 : acc_word_p3[lane*6+:5];
      fwd_in_p3[lane*8+:8] = {erase, hard, decision, sum};
    end
    c2v_p3 = msg_word_p3[ctl_p3.slot*EDGE_W+:EDGE_W] & {EDGE_W{!ctl_p3.msg_zero}};
  end

  // Forward rotation
  logic [LANES*8-1:0] fwd_out_p4;
  logic [ EDGE_W-1:0] c2v_p4;

  crn_shift #(
      .LANES (LANES),
      .WIDTH (8),
      .STAGES(1)
  ) u_fwd_shift (
      .clk         (clk),
      .rst_n       (rst_n),
      .shift_en    (1'b1),
      .shift_z     (core_pipe_z),
      .shift_amount(ctl_p3.shift),
      .shift_in    (fwd_in_p3),
      .shift_out   (fwd_out_p4)
  );

  always_ff @(posedge clk) begin
    if (valid_p3) c2v_p4 <= c2v_p3;
  end

  // ---------------------------------------------------------------------------
  // First phase: lane arithmetic

  logic [3:0] extrinsic_p5[LANES];
  logic [LANES-1:0] hard_p5;
  logic [LANES-1:0] erase_p5;
  logic [1:0] old_decision_p5[LANES];
  logic [LANES-1:0] v2c_zero_p5;
  logic [LANES-1:0] v2c_negative_p5;
  logic [LANES-1:0] decision_bit_p5;
  logic [LANES-1:0] undecided_p5;

  logic [3:0] extrinsic_p4[LANES];
  logic [1:0] old_decision_p4[LANES];
  logic [LANES-1:0] v2c_zero_p4;
  logic [LANES-1:0] v2c_negative_p4;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [5:0] sum;
      logic signed [5:0] extrinsic;
      logic [1:0] v2c;
      logic hard;
      logic erase;
      logic decision;
      sum = 6'(signed'(fwd_out_p4[lane*8+:5]));
      decision = fwd_out_p4[lane*8+5];
      hard = fwd_out_p4[lane*8+6];
      erase = fwd_out_p4[lane*8+7];
      extrinsic = sum - value_of(c2v_p4[lane*2+:2]);
      v2c = ternary_of(channel_term(ctl_p4.weight, hard, erase) + extrinsic);
      extrinsic_p4[lane] = extrinsic[3:0];
      v2c_zero_p4[lane] = v2c == TERN_ZERO;
      v2c_negative_p4[lane] = v2c == TERN_MINUS;
      if (erase && sum == 6'sd0) old_decision_p4[lane] = TERN_ZERO;
      else old_decision_p4[lane] = decision ? TERN_MINUS : TERN_PLUS;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p4) begin
      for (int lane = 0; lane < LANES; lane++) begin
        extrinsic_p5[lane] <= extrinsic_p4[lane];
        hard_p5[lane] <= fwd_out_p4[lane*8+6];
        erase_p5[lane] <= fwd_out_p4[lane*8+7];
        old_decision_p5[lane] <= old_decision_p4[lane];
        v2c_zero_p5[lane] <= v2c_zero_p4[lane];
        v2c_negative_p5[lane] <= v2c_negative_p4[lane];
        decision_bit_p5[lane] <= fwd_out_p4[lane*8+5];
        undecided_p5[lane] <= old_decision_p4[lane] == TERN_ZERO;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // First phase: row totals and layer buffer push

  logic [LANES-1:0][1:0] zero_count_q;
  logic [LANES-1:0] sign_q;
  logic [LANES-1:0] syndrome_q;
  logic [LANES-1:0] undecided_q;
  logic [LANES-1:0][1:0] zero_count_next;
  logic [LANES-1:0] sign_next;
  logic [LANES-1:0] syndrome_next;
  logic [LANES-1:0] undecided_next;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [1:0] zero_base;
      zero_base = ctl_p5.place == '0 ? ZC_NONE : zero_count_q[lane];
      if (!v2c_zero_p5[lane]) zero_count_next[lane] = zero_base;
      else if (zero_base == ZC_NONE) zero_count_next[lane] = ZC_ONE;
      else zero_count_next[lane] = ZC_MANY;
      sign_next[lane] = (ctl_p5.place != '0 && sign_q[lane]) ^ v2c_negative_p5[lane];
      syndrome_next[lane] = (ctl_p5.place != '0 && syndrome_q[lane]) ^ decision_bit_p5[lane];
      undecided_next[lane] = (ctl_p5.place != '0 && undecided_q[lane]) || undecided_p5[lane];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p5) begin
      zero_count_q <= zero_count_next;
      sign_q <= sign_next;
      syndrome_q <= syndrome_next;
      undecided_q <= undecided_next;
    end
  end

  // Finished layer
  logic rs_push;

  assign rs_push = valid_p5 && ctl_p5.eol;

  // Unsatisfied checks of the finished layer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_iter_unsat_valid <= 1'b0;
      pipe_iter_unsat_iter  <= '0;
      pipe_iter_unsat_first <= 1'b0;
    end else begin
      pipe_iter_unsat_valid <= rs_push && !clear;
      if (rs_push) begin
        pipe_iter_unsat_iter  <= ctl_p5.iter;
        pipe_iter_unsat_first <= ctl_p5.layer_first;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rs_push) pipe_iter_unsat_lanes <= (syndrome_next | undecided_next) & lane_valid;
  end

  // Reserved entry bits and the shift are not needed past the rotation
  logic unused_entry_bits;

  assign unused_entry_bits = ^{ctl_p5.shift, ctl_p5.msg_read,
                               ctl_p5.msg_zero, ctl_p5.fresh};

  // Layer buffer write
  logic [LBUF_A_W-1:0] lbuf_wr_ptr_q;
  lbuf_side_t side_p5;

  always_comb begin
    side_p5.col = ctl_p5.col;
    side_p5.inv_shift = ctl_p5.inv_shift;
    side_p5.msg_word = ctl_p5.msg_word;
    side_p5.slot = ctl_p5.slot;
    side_p5.eol = ctl_p5.eol;
    side_p5.iter_last = ctl_p5.iter_last;
    for (int lane = 0; lane < LANES; lane++) begin
      pipe_lbuf_wr_word[lane*8+:8] = {
        old_decision_p5[lane], erase_p5[lane], hard_p5[lane], extrinsic_p5[lane]
      };
    end
    pipe_lbuf_wr_word[LANES*8+:SIDE_W] = side_p5;
  end

  assign pipe_lbuf_wr_en   = valid_p5;
  assign pipe_lbuf_wr_addr = lbuf_wr_ptr_q;

  // ---------------------------------------------------------------------------
  // Second phase

  logic [READY_W-1:0] ready_add_p4;
  logic [LBUF_A_W-1:0] lbuf_fault_addr;
  logic lbuf_error;
  logic update_drained;
  logic [MSG_ADDR_W-1:0] update_msg_addr;
  logic [MSG_W-1:0] update_msg_word;

  assign ready_add_p4 = (valid_p4 && ctl_p4.eol) ? READY_W'(ctl_p4.place) + READY_W'(1) : '0;

  crn_check_update #(
      .LANES   (LANES),
      .RS_SLOTS(RS_SLOTS)
  ) u_update (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pipe_upd_clear        (clear),
      .pipe_upd_run          (core_pipe_run),
      .pipe_upd_z            (core_pipe_z),
      .pipe_upd_lane_valid   (lane_valid),
      .pipe_upd_ready_add    (ready_add_p4),
      .pipe_upd_layer_end    (valid_p4 && ctl_p4.eol),
      .pipe_upd_rs_push      (rs_push),
      .pipe_upd_rs_zero_count(zero_count_next),
      .pipe_upd_rs_sign      (sign_next),
      .pipe_upd_rs_weight    (ctl_p5.weight),
      .pipe_upd_rs_iter      (ctl_p5.iter),
      .upd_lbuf_rd_en        (pipe_lbuf_rd_en),
      .upd_lbuf_rd_addr      (pipe_lbuf_rd_addr),
      .lbuf_upd_rd_word      (lbuf_pipe_rd_word),
      .lbuf_upd_rd_parity    (lbuf_pipe_rd_parity),
      .upd_iter_change_valid (pipe_iter_change_valid),
      .upd_iter_change_lanes (pipe_iter_change_lanes),
      .upd_iter_change_iter  (pipe_iter_change_iter),
      .upd_iter_change_first (pipe_iter_change_first),
      .upd_iter_change_last  (pipe_iter_change_last),
      .iter_upd_commit       (iter_pipe_commit),
      .iter_upd_stop         (iter_pipe_stop),
      .upd_acc_wr_en         (pipe_acc_wr_en),
      .upd_acc_wr_col        (pipe_acc_wr_col),
      .upd_acc_wr_word       (pipe_acc_wr_word),
      .upd_pipe_wrq_count    (wrq_count),
      .upd_msg_wr_addr       (update_msg_addr),
      .upd_msg_wr_word       (update_msg_word),
      .pipe_upd_msg_wr_grant (msg_wr_grant),
      .upd_pipe_advance      (p2_advance),
      .upd_pipe_entry_taken  (entry_taken),
      .upd_pipe_layer_done   (layer_done),
      .upd_pipe_fault        (lbuf_error),
      .upd_pipe_fault_addr   (lbuf_fault_addr),
      .upd_pipe_drained      (update_drained)
  );

  // Layer buffer write pointer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lbuf_wr_ptr_q <= '0;
    end else if (clear) begin
      lbuf_wr_ptr_q <= '0;
    end else if (valid_p5) begin
      lbuf_wr_ptr_q <= lbuf_wr_ptr_q + LBUF_A_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Message port: the first-phase read goes first. A read issued while the
  // write queue is full is held off by the message hazard, and the second
  // phase waits in the rare cycle where a full queue meets a read in flight.

  assign msg_wr_grant = wrq_count != '0 && !msg_rd_p1;
  assign pipe_msg_en = msg_rd_p1 || msg_wr_grant;
  assign pipe_msg_we = msg_wr_grant;
  assign pipe_msg_addr = msg_wr_grant ? update_msg_addr : ctl_p1.msg_word;
  assign pipe_msg_wr_word = update_msg_word;

  // ---------------------------------------------------------------------------
  // Faults, log and drain

  logic fault_now;
  mem_id_e fault_mem_now;
  logic [15:0] fault_addr_now;

  always_comb begin
    fault_now = 1'b1;
    fault_mem_now = MEM_CODE;
    fault_addr_now = '0;
    if (lbuf_error) begin
      fault_mem_now  = MEM_LAYER;
      fault_addr_now = 16'(lbuf_fault_addr);
    end else if (acc_error_p3) begin
      fault_mem_now  = MEM_ACC;
      fault_addr_now = 16'(ctl_p3.col);
    end else if (msg_error_p3) begin
      fault_mem_now  = MEM_MSG;
      fault_addr_now = 16'(ctl_p3.msg_word);
    end else if (code_fault) begin
      fault_mem_now  = MEM_CODE;
      fault_addr_now = 16'(code_index);
    end else begin
      fault_now = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_seen_q <= 1'b0;
      pipe_core_fault_valid <= 1'b0;
      pipe_core_fault_mem <= MEM_ACC;
      pipe_core_fault_addr <= '0;
      pipe_core_fault_code_ecc <= 1'b0;
    end else if (clear) begin
      fault_seen_q <= 1'b0;
      pipe_core_fault_valid <= 1'b0;
    end else begin
      pipe_core_fault_valid <= fault_now && core_pipe_run && !fault_seen_q;
      if (fault_now && core_pipe_run && !fault_seen_q) begin
        fault_seen_q <= 1'b1;
        pipe_core_fault_mem <= fault_mem_now;
        pipe_core_fault_addr <= fault_addr_now;
        pipe_core_fault_code_ecc <= fault_mem_now == MEM_CODE;
      end
    end
  end

  // Log each column's channel parity error once per frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_logged_q <= '0;
      pipe_core_log_valid <= 1'b0;
      pipe_core_log_col <= '0;
    end else if (clear) begin
      chan_logged_q <= '0;
      pipe_core_log_valid <= 1'b0;
    end else begin
      pipe_core_log_valid <= chan_error_p3 && !chan_logged_q[ctl_p3.col];
      if (chan_error_p3) begin
        chan_logged_q[ctl_p3.col] <= 1'b1;
        pipe_core_log_col <= ctl_p3.col;
      end
    end
  end

  assign pipe_core_drained = update_drained;

endmodule
