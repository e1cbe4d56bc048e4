// Dual-diagonal encoder core

module crn_enc_core
  import crn_pkg::*;
  import crn_enc_pkg::*;
#(
    parameter int LANES = LANES_MAX,
    parameter int INFO_DEPTH = 8,
    parameter int OUT_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,

    // Information columns
    input  logic                  in_core_valid,
    output logic                  core_in_ready,
    input  enc_geom_t             in_core_geom,
    input  logic                  in_core_error,
    input  logic                  in_core_ecc,
    input  logic      [LANES-1:0] in_core_col,

    // Column-ordered code table
    output logic                      core_tbl_rd_en,
    output logic      [    COL_W-1:0] core_tbl_rd_col,
    input  enc_slot_t [ENC_SLOTS-1:0] tbl_core_slots,

    // Sent codeword columns
    output logic             core_out_valid,
    input  logic             out_core_ready,
    output logic [LANES-1:0] core_out_col,
    output logic [  Z_W-1:0] core_out_keep,
    output logic             core_out_last,
    output logic             core_out_error,
    output logic             core_out_ecc
);

  localparam int ROWS = LAYER_MAX;
  localparam int INFO_PTR_W = $clog2(INFO_DEPTH);
  localparam int INFO_COUNT_W = $clog2(INFO_DEPTH + 1);
  localparam int OUT_PTR_W = $clog2(OUT_DEPTH);
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef struct packed {
    logic             last;
    logic             error;
    logic             bus_error;
    logic [Z_W-1:0]   keep;
    logic [LANES-1:0] col;
  } out_entry_t;

  typedef struct packed {
    logic       job;
    out_entry_t entry;
  } info_entry_t;

  // Job whose parity is pending, from its last information column on
  typedef struct packed {
    logic      job;
    logic      error;
    logic      bus_error;
    enc_geom_t geom;
  } parity_job_t;

  // Information stage
  enc_geom_t                                 geom_q;
  enc_geom_t                                 job_geom;
  logic                                      job_q;
  logic                                      error_q;
  logic                                      bus_error_q;
  logic                                      in_bus_error;
  logic        [       COL_W-1:0]            col_q;
  logic        [       LEN_W-1:0]            info_pos_q;
  logic        [         Z_W-1:0]            info_keep;
  logic                                      info_sent_last;
  logic                                      info_take;
  logic                                      info_last;

  // Rotator pipeline
  logic                                      info_valid_s1;
  logic                                      info_first_s1;
  logic                                      info_last_s1;
  logic        [       LANES-1:0]            info_col_s1;
  logic        [   ENC_SLOTS-1:0][ ROWS-1:0] row_hit_s1;
  logic        [   ENC_SLOTS-1:0][ ROWS-1:0] row_hit_s2;
  logic        [   ENC_SLOTS-1:0][ ROWS-1:0] row_hit_s3;
  logic        [   ENC_SLOTS-1:0]            slot_used_s1;
  logic        [   ENC_SLOTS-1:0]            slot_used_s2;
  logic        [   ENC_SLOTS-1:0]            slot_used_s3;
  logic                                      info_valid_s2;
  logic                                      info_valid_s3;
  logic                                      info_first_s2;
  logic                                      info_first_s3;
  logic                                      info_last_s2;
  logic                                      info_last_s3;
  logic        [   ENC_SLOTS-1:0][LANES-1:0] rot_out_s3;

  // Row sums of the job in the rotators
  logic        [        ROWS-1:0][LANES-1:0] lambda_q;
  logic        [        ROWS-1:0][LANES-1:0] lambda_next;
  logic        [       LANES-1:0]            sum_q;
  logic        [       LANES-1:0]            sum_next;
  logic                                      handoff;

  // Parity of the previous job
  logic                                      par_valid_q;
  parity_job_t                               par_job_q;
  logic        [        ROWS-1:0][LANES-1:0] lambda_par_q;
  logic        [       LANES-1:0]            p0_q;
  logic                                      p0_rot_s1;
  logic                                      p0_rot_s2;
  logic                                      p0_rot_s3;
  logic        [       LANES-1:0]            p0_rotated_s3;
  logic                                      par_ready_q;
  logic        [     LAYER_W-1:0]            par_index_q;
  logic        [     LAYER_W-1:0]            chain_index;
  logic        [       LEN_W-1:0]            par_pos_q;
  logic        [         Z_W-1:0]            par_keep;
  logic                                      par_final;
  logic                                      par_turn;
  logic                                      par_sent_q;
  logic                                      par_quiet;
  logic                                      par_step;
  logic                                      par_push;
  logic        [       LANES-1:0]            chain_prev_q;
  logic        [       LANES-1:0]            chain_col;
  out_entry_t                                par_entry;

  // Information columns waiting for the parity ahead of them
  info_entry_t [  INFO_DEPTH-1:0]            info_fifo_q;
  logic        [  INFO_PTR_W-1:0]            info_wr_q;
  logic        [  INFO_PTR_W-1:0]            info_rd_q;
  logic        [INFO_COUNT_W-1:0]            info_count_q;
  logic                                      info_push;
  logic                                      info_pop;
  info_entry_t                               info_in;
  info_entry_t                               info_head;

  // Output queue
  out_entry_t  [   OUT_DEPTH-1:0]            out_fifo_q;
  logic        [   OUT_PTR_W-1:0]            out_wr_q;
  logic        [   OUT_PTR_W-1:0]            out_rd_q;
  logic        [ OUT_COUNT_W-1:0]            out_count_q;
  logic                                      out_room;
  logic                                      out_push;
  logic                                      out_pop;
  out_entry_t                                out_in;

  // Accept information columns. The last one waits until the parity set is free.
  assign job_geom = (col_q == '0) ? in_core_geom : geom_q;
  assign info_last = col_q == job_geom.k_b - 1'b1;
  assign core_in_ready = info_count_q < INFO_COUNT_W'(INFO_DEPTH) && (!info_last || !par_valid_q);
  assign info_take = in_core_valid && core_in_ready;

  // Sent share of the column
  assign info_keep = enc_keep(job_geom.info_limit, info_pos_q, job_geom.z);
  assign info_sent_last = !job_geom.parity_sent &&
      info_pos_q + LEN_W'(job_geom.z) >= job_geom.info_limit;

  // Read the circulants of the column
  assign core_tbl_rd_en = info_take;
  assign core_tbl_rd_col = col_q;

  // Step through the columns of a job
  assign in_bus_error = in_core_error && !in_core_ecc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_q       <= '0;
      info_pos_q  <= '0;
      error_q     <= 1'b0;
      bus_error_q <= 1'b0;
      job_q       <= 1'b0;
    end else if (info_take) begin
      col_q       <= info_last ? '0 : col_q + 1'b1;
      info_pos_q  <= info_last ? '0 : info_pos_q + LEN_W'(job_geom.z);
      error_q     <= !info_last && (error_q || in_core_error);
      bus_error_q <= !info_last && (bus_error_q || in_bus_error);
      if (info_last) job_q <= !job_q;
    end
  end

  always_ff @(posedge clk) begin
    if (info_take && col_q == '0) geom_q <= in_core_geom;
  end

  // Queue sent information columns
  assign info_push = info_take && info_keep != '0;

  always_comb begin
    info_in                 = '0;
    info_in.job             = job_q;
    info_in.entry.col       = in_core_col;
    info_in.entry.keep      = info_keep;
    info_in.entry.error     = error_q || in_core_error;
    info_in.entry.bus_error = bus_error_q || in_bus_error;
    info_in.entry.last      = info_sent_last;
  end

  // Stage the column beside the table read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_valid_s1 <= 1'b0;
      info_first_s1 <= 1'b0;
      info_last_s1  <= 1'b0;
    end else begin
      info_valid_s1 <= info_take;
      info_first_s1 <= info_take && col_q == '0;
      info_last_s1  <= info_take && info_last;
    end
  end

  always_ff @(posedge clk) begin
    if (info_take) info_col_s1 <= in_core_col;
  end

  // Decode the row of every circulant
  for (genvar k = 0; k < ENC_SLOTS; k++) begin : g_slot
    assign slot_used_s1[k] = info_valid_s1 && tbl_core_slots[k].valid;
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      assign row_hit_s1[k][row] = slot_used_s1[k] && tbl_core_slots[k].row == LAYER_W'(row);
    end

    crn_shift #(
        .LANES(LANES),
        .WIDTH(1)
    ) u_rotator (
        .clk         (clk),
        .rst_n       (rst_n),
        .shift_en    (1'b1),
        .shift_z     (geom_q.z),
        .shift_amount(tbl_core_slots[k].shift),
        .shift_in    (info_col_s1),
        .shift_out   (rot_out_s3[k])
    );
  end

  // Carry row selects alongside the rotators
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_valid_s2 <= 1'b0;
      info_valid_s3 <= 1'b0;
      info_first_s2 <= 1'b0;
      info_first_s3 <= 1'b0;
      info_last_s2  <= 1'b0;
      info_last_s3  <= 1'b0;
      row_hit_s2    <= '0;
      row_hit_s3    <= '0;
      slot_used_s2  <= '0;
      slot_used_s3  <= '0;
    end else begin
      info_valid_s2 <= info_valid_s1;
      info_valid_s3 <= info_valid_s2;
      info_first_s2 <= info_first_s1;
      info_first_s3 <= info_first_s2;
      info_last_s2  <= info_last_s1;
      info_last_s3  <= info_last_s2;
      row_hit_s2    <= row_hit_s1;
      row_hit_s3    <= row_hit_s2;
      slot_used_s2  <= slot_used_s1;
      slot_used_s3  <= slot_used_s2;
    end
  end

  // Add rotated columns into the row sums
  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      lambda_next[row] = info_first_s3 ? '0 : lambda_q[row];
      for (int k = 0; k < ENC_SLOTS; k++) begin
        if (row_hit_s3[k][row]) lambda_next[row] = lambda_next[row] ^ rot_out_s3[k];
      end
    end
    sum_next = info_first_s3 ? '0 : sum_q;
    for (int k = 0; k < ENC_SLOTS; k++) begin
      if (slot_used_s3[k]) sum_next = sum_next ^ rot_out_s3[k];
    end
  end

  // Row sums are flops because up to eight rows change in one cycle
  always_ff @(posedge clk) begin
    if (info_valid_s3) begin
      lambda_q <= lambda_next;
      sum_q    <= sum_next;
    end
  end

  // Hand the finished sums to the parity set, so the next job can start at once
  assign handoff = info_valid_s3 && info_last_s3;

  always_ff @(posedge clk) begin
    if (handoff) begin
      lambda_par_q <= lambda_next;
      p0_q         <= sum_next;
    end
    if (info_take && info_last) begin
      par_job_q.job <= job_q;
      par_job_q.error <= error_q || in_core_error;
      par_job_q.bus_error <= bus_error_q || in_bus_error;
      par_job_q.geom <= job_geom;
    end
  end

  // Rotate p_0 on its own rotator while the next job uses the others
  crn_shift #(
      .LANES(LANES),
      .WIDTH(1)
  ) u_p0_rotator (
      .clk         (clk),
      .rst_n       (rst_n),
      .shift_en    (1'b1),
      .shift_z     (par_job_q.geom.z),
      .shift_amount(par_job_q.geom.parity_shift),
      .shift_in    (p0_q),
      .shift_out   (p0_rotated_s3)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p0_rot_s1 <= 1'b0;
      p0_rot_s2 <= 1'b0;
      p0_rot_s3 <= 1'b0;
    end else begin
      p0_rot_s1 <= handoff;
      p0_rot_s2 <= p0_rot_s1;
      p0_rot_s3 <= p0_rot_s2;
    end
  end

  // Parity columns: p_0 first, then the dual diagonal walked one row a cycle
  assign chain_index = par_index_q - 1'b1;
  assign chain_col = lambda_par_q[chain_index] ^ chain_prev_q ^
      ((chain_index == par_job_q.geom.parity_row) ? p0_q : '0);
  assign par_keep = enc_keep(par_job_q.geom.parity_limit, par_pos_q, par_job_q.geom.z);
  assign par_final = par_index_q == LAYER_W'(par_job_q.geom.m_b - 1'b1);

  // Parity follows the job's own information columns and precedes the next
  // job's. Punctured rows are still walked, without a slot in the output.
  assign par_turn = info_count_q == '0 || info_head.job != par_job_q.job;
  assign par_quiet = par_sent_q || !par_job_q.geom.parity_sent;
  assign par_step = par_valid_q && par_ready_q && (par_keep == '0 || (par_turn && out_room));
  assign par_push = par_step && par_keep != '0;

  always_comb begin
    par_entry           = '0;
    par_entry.col       = (par_index_q == '0) ? p0_q : chain_col;
    par_entry.keep      = par_keep;
    par_entry.error     = par_job_q.error;
    par_entry.bus_error = par_job_q.bus_error;
    par_entry.last      = par_pos_q + LEN_W'(par_job_q.geom.z) >= par_job_q.geom.parity_limit;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      par_valid_q <= 1'b0;
      par_ready_q <= 1'b0;
      par_sent_q  <= 1'b0;
      par_index_q <= '0;
    end else begin
      if (info_take && info_last) par_valid_q <= 1'b1;
      if (p0_rot_s3) par_ready_q <= 1'b1;
      if (par_push && par_entry.last) par_sent_q <= 1'b1;
      if (par_step) begin
        par_index_q <= par_final ? '0 : par_index_q + 1'b1;
        if (par_final) begin
          par_valid_q <= 1'b0;
          par_ready_q <= 1'b0;
          par_sent_q  <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (info_take && info_last) par_pos_q <= info_pos_q + LEN_W'(job_geom.z);
    else if (par_step) par_pos_q <= par_pos_q + LEN_W'(par_job_q.geom.z);
    if (p0_rot_s3) chain_prev_q <= p0_rotated_s3;
    else if (par_step && par_index_q != '0) chain_prev_q <= chain_col;
  end

  // Queue information columns
  assign info_head = info_fifo_q[info_rd_q];
  assign info_pop = info_count_q != '0 && out_room && !par_push &&
      (!par_valid_q || par_quiet || info_head.job == par_job_q.job);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_wr_q    <= '0;
      info_rd_q    <= '0;
      info_count_q <= '0;
    end else begin
      if (info_push) info_wr_q <= info_wr_q + 1'b1;
      if (info_pop) info_rd_q <= info_rd_q + 1'b1;
      info_count_q <= info_count_q + INFO_COUNT_W'(info_push) - INFO_COUNT_W'(info_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (info_push) info_fifo_q[info_wr_q] <= info_in;
  end

  // Queue sent columns
  assign out_room = out_count_q < OUT_COUNT_W'(OUT_DEPTH);
  assign out_push = par_push || info_pop;
  assign out_in   = par_push ? par_entry : info_head.entry;
  assign out_pop  = core_out_valid && out_core_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_wr_q    <= '0;
      out_rd_q    <= '0;
      out_count_q <= '0;
    end else begin
      if (out_push) out_wr_q <= out_wr_q + 1'b1;
      if (out_pop) out_rd_q <= out_rd_q + 1'b1;
      out_count_q <= out_count_q + OUT_COUNT_W'(out_push) - OUT_COUNT_W'(out_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (out_push) out_fifo_q[out_wr_q] <= out_in;
  end

  assign core_out_valid = out_count_q != '0;
  assign core_out_col   = out_fifo_q[out_rd_q].col;
  assign core_out_keep  = out_fifo_q[out_rd_q].keep;
  assign core_out_last  = out_fifo_q[out_rd_q].last;
  assign core_out_error = out_fifo_q[out_rd_q].error;
  assign core_out_ecc   = out_fifo_q[out_rd_q].error && !out_fifo_q[out_rd_q].bus_error;

endmodule
