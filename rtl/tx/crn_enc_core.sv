// Dual-diagonal encoder core

module crn_enc_core
  import crn_pkg::*;
  import crn_enc_pkg::*;
#(
    parameter int LANES = LANES_MAX,
    parameter int OUT_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // Information columns
    input  logic                  in_core_valid,
    output logic                  core_in_ready,
    input  enc_geom_t             in_core_geom,
    input  logic                  in_core_error,
    input  logic      [LANES-1:0] in_core_col,

    // Column-ordered code table
    output logic                      core_tbl_rd_en,
    output logic      [    COL_W-1:0] core_tbl_rd_col,
    input  enc_slot_t [ENC_SLOTS-1:0] tbl_core_slots,

    // Codeword columns
    output logic             core_out_valid,
    input  logic             out_core_ready,
    output logic [LANES-1:0] core_out_col,
    output logic             core_out_last,
    output logic             core_out_error
);

  localparam int ROWS = LAYER_MAX;
  localparam int PTR_W = $clog2(OUT_DEPTH);
  localparam int COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef enum logic [1:0] {
    PH_INFO   = 2'd0,
    PH_SUM    = 2'd1,
    PH_ROTATE = 2'd2,
    PH_CHAIN  = 2'd3
  } phase_e;

  typedef struct packed {
    logic             last;
    logic             error;
    logic [LANES-1:0] col;
  } out_entry_t;

  // Job state
  phase_e                                  phase_q;
  enc_geom_t                               geom_q;
  logic       [    COL_W-1:0]              job_k_b;
  logic                                    error_q;
  logic       [    COL_W-1:0]              col_q;
  logic                                    info_take;
  logic                                    info_last;

  // Rotator pipeline
  logic                                    info_valid_s1;
  logic                                    info_first_s1;
  logic       [    LANES-1:0]              info_col_s1;
  logic       [ENC_SLOTS-1:0][   ROWS-1:0] row_hit_s1;
  logic       [ENC_SLOTS-1:0][   ROWS-1:0] row_hit_s2;
  logic       [ENC_SLOTS-1:0][   ROWS-1:0] row_hit_s3;
  logic       [ENC_SLOTS-1:0]              slot_used_s1;
  logic       [ENC_SLOTS-1:0]              slot_used_s2;
  logic       [ENC_SLOTS-1:0]              slot_used_s3;
  logic                                    info_valid_s2;
  logic                                    info_valid_s3;
  logic                                    info_first_s2;
  logic                                    info_first_s3;
  logic       [ENC_SLOTS-1:0][  LANES-1:0] rot_in;
  logic       [ENC_SLOTS-1:0][SHIFT_W-1:0] rot_amount;
  logic       [ENC_SLOTS-1:0][  LANES-1:0] rot_out_s3;

  // Row sums
  logic       [     ROWS-1:0][  LANES-1:0] lambda_q;
  logic       [     ROWS-1:0][  LANES-1:0] lambda_next;
  logic       [    LANES-1:0]              sum_q;
  logic       [    LANES-1:0]              sum_next;

  // Parity chain
  logic                                    p0_take;
  logic                                    p0_rot_s2;
  logic                                    p0_rot_s3;
  logic       [    LANES-1:0]              p0_q;
  logic       [    LANES-1:0]              chain_prev_q;
  logic       [  LAYER_W-1:0]              chain_index_q;
  logic       [    LANES-1:0]              chain_col;
  logic                                    chain_push;
  logic                                    chain_last;

  // Output queue
  out_entry_t [OUT_DEPTH-1:0]              queue_q;
  logic       [    PTR_W-1:0]              queue_wr_q;
  logic       [    PTR_W-1:0]              queue_rd_q;
  logic       [  COUNT_W-1:0]              queue_count_q;
  logic                                    queue_room;
  logic                                    queue_push;
  logic                                    queue_pop;
  out_entry_t                              queue_in;

  // Accept information columns
  assign queue_room = queue_count_q < COUNT_W'(OUT_DEPTH);
  assign core_in_ready = phase_q == PH_INFO && queue_room;
  assign info_take = in_core_valid && core_in_ready;
  assign job_k_b = (col_q == '0) ? in_core_geom.k_b : geom_q.k_b;
  assign info_last = col_q == job_k_b - 1'b1;

  // Read the circulants of the column
  assign core_tbl_rd_en = info_take;
  assign core_tbl_rd_col = col_q;

  // Sequence the job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q       <= PH_INFO;
      col_q         <= '0;
      error_q       <= 1'b0;
      chain_index_q <= '0;
    end else begin
      case (phase_q)
        PH_INFO: begin
          if (info_take) begin
            col_q   <= info_last ? '0 : col_q + 1'b1;
            error_q <= error_q || in_core_error;
            if (info_last) phase_q <= PH_SUM;
          end
        end
        PH_SUM: begin
          if (p0_take) phase_q <= PH_ROTATE;
        end
        PH_ROTATE: begin
          chain_index_q <= '0;
          if (p0_rot_s3) phase_q <= PH_CHAIN;
        end
        default: begin
          if (chain_push) begin
            chain_index_q <= chain_index_q + 1'b1;
            if (chain_last) begin
              phase_q <= PH_INFO;
              error_q <= 1'b0;
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (info_take && col_q == '0) geom_q <= in_core_geom;
  end

  // Stage the column beside the table read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_valid_s1 <= 1'b0;
      info_first_s1 <= 1'b0;
    end else begin
      info_valid_s1 <= info_take;
      if (info_take) info_first_s1 <= col_q == '0;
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

    // P^x p_0 borrows rotator 0 while no column is in flight
    if (k == 0) begin : g_p0
      assign rot_in[k]     = p0_take ? sum_q : info_col_s1;
      assign rot_amount[k] = p0_take ? geom_q.parity_shift : tbl_core_slots[k].shift;
    end else begin : g_info
      assign rot_in[k]     = info_col_s1;
      assign rot_amount[k] = tbl_core_slots[k].shift;
    end

    crn_shift #(
        .LANES(LANES),
        .WIDTH(1)
    ) u_rotator (
        .clk         (clk),
        .rst_n       (rst_n),
        .shift_en    (1'b1),
        .shift_z     (geom_q.z),
        .shift_amount(rot_amount[k]),
        .shift_in    (rot_in[k]),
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
      row_hit_s2    <= '0;
      row_hit_s3    <= '0;
      slot_used_s2  <= '0;
      slot_used_s3  <= '0;
      p0_rot_s2     <= 1'b0;
      p0_rot_s3     <= 1'b0;
    end else begin
      info_valid_s2 <= info_valid_s1;
      info_valid_s3 <= info_valid_s2;
      info_first_s2 <= info_first_s1 && info_valid_s1;
      info_first_s3 <= info_first_s2;
      row_hit_s2    <= row_hit_s1;
      row_hit_s3    <= row_hit_s2;
      slot_used_s2  <= slot_used_s1;
      slot_used_s3  <= slot_used_s2;
      p0_rot_s2     <= p0_take;
      p0_rot_s3     <= p0_rot_s2;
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

  // Emit p_0 once the last column has landed in the sums
  assign p0_take = phase_q == PH_SUM && !info_valid_s1 && !info_valid_s2 && !info_valid_s3 &&
      queue_room;

  always_ff @(posedge clk) begin
    if (p0_take) p0_q <= sum_q;
  end

  // Walk the dual diagonal
  assign chain_push = phase_q == PH_CHAIN && queue_room;
  assign chain_last = chain_index_q == LAYER_W'(geom_q.m_b - 2'd2);
  assign chain_col = lambda_q[chain_index_q] ^ chain_prev_q ^
      ((chain_index_q == geom_q.parity_row) ? p0_q : '0);

  always_ff @(posedge clk) begin
    if (p0_rot_s3) chain_prev_q <= rot_out_s3[0];
    else if (chain_push) chain_prev_q <= chain_col;
  end

  // Queue codeword columns
  always_comb begin
    queue_push = 1'b0;
    queue_in   = '0;
    if (info_take) begin
      queue_push     = 1'b1;
      queue_in.col   = in_core_col;
      queue_in.error = error_q || in_core_error;
    end else if (p0_take) begin
      queue_push     = 1'b1;
      queue_in.col   = sum_q;
      queue_in.error = error_q;
    end else if (chain_push) begin
      queue_push     = 1'b1;
      queue_in.col   = chain_col;
      queue_in.error = error_q;
      queue_in.last  = chain_last;
    end
  end

  assign queue_pop = core_out_valid && out_core_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_q    <= '0;
      queue_rd_q    <= '0;
      queue_count_q <= '0;
    end else begin
      if (queue_push) queue_wr_q <= queue_wr_q + 1'b1;
      if (queue_pop) queue_rd_q <= queue_rd_q + 1'b1;
      queue_count_q <= queue_count_q + COUNT_W'(queue_push) - COUNT_W'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) queue_q[queue_wr_q] <= queue_in;
  end

  assign core_out_valid = queue_count_q != '0;
  assign core_out_col   = queue_q[queue_rd_q].col;
  assign core_out_last  = queue_q[queue_rd_q].last;
  assign core_out_error = queue_q[queue_rd_q].error;

endmodule
