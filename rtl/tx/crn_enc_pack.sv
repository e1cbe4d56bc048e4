// Transmit payload packing into information columns

module crn_enc_pack
  import crn_pkg::*;
  import crn_enc_pkg::*;
#(
    parameter int LANES = LANES_MAX
) (
    input logic clk,
    input logic rst_n,

    // Jobs from the intake
    input  logic                       in_pack_job_valid,
    output logic                       pack_in_job_ready,
    input  enc_pack_t                  in_pack_job,
    output logic                       pack_in_release_valid,
    output logic      [ENC_BANK_W-1:0] pack_in_release_bank,

    // Payload beats
    input  logic         dma_pack_rd_valid,
    output logic         pack_dma_rd_ready,
    input  dma_rd_data_t dma_pack_rd_data,

    // Information columns
    output logic                   pack_core_valid,
    input  logic                   core_pack_ready,
    output enc_geom_t              pack_core_geom,
    output logic                   pack_core_error,
    output logic                   pack_core_ecc,
    output logic       [LANES-1:0] pack_core_col,
    output logic  [ENC_BANK_W-1:0] pack_tbl_rd_bank
);

  localparam int BEAT_W = AXI_DATA_W;
  localparam int CRC_W = 32;
  localparam int OFFSET_W = ENC_OFFSET_W;
  localparam int JOB_DEPTH = 4;
  localparam int JOB_PTR_W = $clog2(JOB_DEPTH);
  localparam int FIFO_DEPTH = 4;
  localparam int FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);

  typedef enum logic [1:0] {
    BEAT_MEM  = 2'd0,
    BEAT_HOLD = 2'd1,
    BEAT_CRC  = 2'd2,
    BEAT_ZERO = 2'd3
  } beat_kind_e;

  // Errors so far in the job, and among them any SLVERR or DECERR
  typedef struct packed {
    logic              error;
    logic              bus_error;
    logic [BEAT_W-1:0] data;
  } info_beat_t;

  // Job queue, read by the beat former and then by the column cutter
  enc_pack_t  [   JOB_DEPTH-1:0] job_fifo_q;
  logic       [     JOB_PTR_W:0] job_wr_q;
  logic       [     JOB_PTR_W:0] job_form_q;
  logic       [     JOB_PTR_W:0] job_cut_q;
  logic                          job_push;
  logic                          form_valid;
  enc_pack_t                     form_job;
  logic                          cut_valid;
  logic                          cut_step;
  logic       [     JOB_PTR_W:0] job_after_cut;
  logic                          after_cut_queued;
  enc_pack_t                     after_cut_job;
  enc_geom_t                     cut_geom_q;
  logic       [  ENC_BANK_W-1:0] cut_bank_q;
  logic       [       COL_W-1:0] cut_last_col_q;

  // Beat former
  logic       [ENC_BEAT_IDX_W-1:0] beat_index_q;
  beat_kind_e                    beat_kind;
  logic                          beat_push;
  logic                          beat_final;
  info_beat_t                    beat_in;
  logic       [      BEAT_W-1:0] tail_mask;
  logic       [      BEAT_W-1:0] mem_masked;
  logic                          mem_take;
  logic                          mem_last;
  logic                          hold_valid_q;
  info_beat_t                    hold_q;
  logic                          error_q;
  logic                          bus_error_q;
  logic                          mem_bus_error;

  // CRC
  logic                          crc_done;
  logic       [       CRC_W-1:0] crc_value;
  logic                          crc_ready_q;
  logic                          crc_wide_ready_q;
  logic       [       CRC_W-1:0] crc_value_q;
  logic       [    2*BEAT_W-1:0] crc_wide_q;

  // Info beat queue
  info_beat_t [  FIFO_DEPTH-1:0] fifo_q;
  logic       [  FIFO_PTR_W-1:0] fifo_rd_q;
  logic       [  FIFO_PTR_W-1:0] fifo_wr_q;
  logic       [FIFO_COUNT_W-1:0] fifo_count_q;
  logic       [FIFO_COUNT_W-1:0] fifo_pops;
  logic                          fifo_room;
  info_beat_t                    window_lo;
  info_beat_t                    window_hi;

  // Column cutter
  logic       [    OFFSET_W-1:0] col_offset_q;
  logic       [       COL_W-1:0] col_count_q;
  logic       [      OFFSET_W:0] col_end;
  logic                          col_spans;
  logic                          col_ready;
  logic                          col_take;
  logic                          col_last;
  logic       [    2*BEAT_W-1:0] window;
  logic       [       LANES-1:0] window_shifted;
  logic       [       LANES-1:0] lane_mask_q;
  logic                          unused_fields;

  // Queue jobs
  assign pack_in_job_ready = (job_wr_q - job_cut_q) != (JOB_PTR_W + 1)'(JOB_DEPTH);
  assign job_push = in_pack_job_valid && pack_in_job_ready;
  assign form_valid = job_form_q != job_wr_q;
  assign form_job = job_fifo_q[job_form_q[JOB_PTR_W-1:0]];
  assign cut_valid = job_cut_q != job_wr_q;
  assign cut_step = col_take && col_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_wr_q   <= '0;
      job_form_q <= '0;
      job_cut_q  <= '0;
    end else begin
      if (job_push) job_wr_q <= job_wr_q + 1'b1;
      if (beat_push && beat_final) job_form_q <= job_form_q + 1'b1;
      if (cut_step) job_cut_q <= job_after_cut;
    end
  end

  always_ff @(posedge clk) begin
    if (job_push) job_fifo_q[job_wr_q[JOB_PTR_W-1:0]] <= in_pack_job;
  end

  // Find the job after the cutter's, which may arrive in this cycle
  assign job_after_cut = job_cut_q + 1'b1;
  assign after_cut_queued = job_after_cut != job_wr_q;
  assign after_cut_job = after_cut_queued ? job_fifo_q[job_after_cut[JOB_PTR_W-1:0]] : in_pack_job;

  // Hold the cutter's job in registers. Its last column only picks between
  // two prepared jobs, because that column waits on the core's ready and the
  // geometry and lane mask fan out to every lane.
  always_ff @(posedge clk) begin
    if (cut_step) begin
      cut_geom_q     <= after_cut_job.geom;
      cut_bank_q     <= after_cut_job.bank;
      cut_last_col_q <= after_cut_job.geom.k_b - 1'b1;
    end else if (!cut_valid) begin
      cut_geom_q     <= in_pack_job.geom;
      cut_bank_q     <= in_pack_job.bank;
      cut_last_col_q <= in_pack_job.geom.k_b - 1'b1;
    end
  end

  // Form information beats: payload, then the CRC, then shortened zeros
  always_comb begin
    logic mem_part;
    logic crc_part;
    mem_part = BEATS_W'(beat_index_q) < form_job.mem_beats;
    crc_part = form_job.crc_en &&
        (beat_index_q == form_job.crc_beat || beat_index_q == form_job.crc_beat + 1'b1);
    if (mem_part && crc_part) beat_kind = BEAT_HOLD;
    else if (mem_part) beat_kind = BEAT_MEM;
    else if (crc_part) beat_kind = BEAT_CRC;
    else beat_kind = BEAT_ZERO;
  end

  assign mem_last = BEATS_W'(beat_index_q) == form_job.mem_beats - 1'b1;
  assign beat_final = beat_index_q + 1'b1 == form_job.info_beats;
  assign tail_mask = (form_job.crc_offset == '0) ? '1 :
      ~({BEAT_W{1'b1}} << form_job.crc_offset);
  assign mem_masked = mem_last ? dma_pack_rd_data.data & tail_mask : dma_pack_rd_data.data;
  assign mem_bus_error = dma_pack_rd_data.error && !dma_pack_rd_data.ecc;

  always_comb begin
    mem_take  = 1'b0;
    beat_push = 1'b0;
    beat_in   = '0;
    if (form_valid) begin
      case (beat_kind)
        BEAT_MEM: begin
          mem_take          = dma_pack_rd_valid && fifo_room;
          beat_push         = mem_take;
          beat_in.data      = mem_masked;
          beat_in.error     = error_q || dma_pack_rd_data.error;
          beat_in.bus_error = bus_error_q || mem_bus_error;
        end
        BEAT_HOLD: begin
          mem_take          = dma_pack_rd_valid && !hold_valid_q;
          beat_push         = hold_valid_q && crc_wide_ready_q && fifo_room;
          beat_in.data      = hold_q.data | crc_wide_q[BEAT_W-1:0];
          beat_in.error     = hold_q.error;
          beat_in.bus_error = hold_q.bus_error;
        end
        BEAT_CRC: begin
          beat_push = crc_wide_ready_q && fifo_room;
          beat_in.data  = (beat_index_q == form_job.crc_beat) ? crc_wide_q[BEAT_W-1:0] :
              crc_wide_q[2*BEAT_W-1:BEAT_W];
          beat_in.error = error_q;
          beat_in.bus_error = bus_error_q;
        end
        default: begin
          beat_push         = fifo_room;
          beat_in.error     = error_q;
          beat_in.bus_error = bus_error_q;
        end
      endcase
    end
  end

  assign pack_dma_rd_ready = mem_take;

  // The former starts each job from a clean state after the previous job's final beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index_q <= '0;
      hold_valid_q <= 1'b0;
      error_q      <= 1'b0;
      bus_error_q  <= 1'b0;
    end else if (beat_push && beat_final) begin
      beat_index_q <= '0;
      hold_valid_q <= 1'b0;
      error_q      <= 1'b0;
      bus_error_q  <= 1'b0;
    end else begin
      if (mem_take && dma_pack_rd_data.error) error_q <= 1'b1;
      if (mem_take && mem_bus_error) bus_error_q <= 1'b1;
      if (mem_take && beat_kind == BEAT_HOLD) hold_valid_q <= 1'b1;
      if (beat_push) begin
        hold_valid_q <= 1'b0;
        beat_index_q <= beat_index_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mem_take && beat_kind == BEAT_HOLD) begin
      hold_q.data      <= mem_masked;
      hold_q.error     <= error_q || dma_pack_rd_data.error;
      hold_q.bus_error <= bus_error_q || mem_bus_error;
    end
  end

  // CRC of the payload bytes as they arrive
  crn_crc32 u_crc (
      .clk          (clk),
      .rst_n        (rst_n),
      .src_crc_valid(mem_take && form_job.crc_en),
      .src_crc_first(beat_index_q == '0),
      .src_crc_last (mem_last),
      .src_crc_bytes(mem_last ? form_job.tail_bytes : ENC_CRC_BYTES_W'(BEAT_BYTES)),
      .src_crc_data (dma_pack_rd_data.data),
      .crc_src_done (crc_done),
      .crc_src_value(crc_value)
  );

  // Place the CRC at its bit offset, one cycle after it is known
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_ready_q      <= 1'b0;
      crc_wide_ready_q <= 1'b0;
    end else if (beat_push && beat_final) begin
      crc_ready_q      <= 1'b0;
      crc_wide_ready_q <= 1'b0;
    end else begin
      if (crc_done) crc_ready_q <= 1'b1;
      crc_wide_ready_q <= crc_ready_q;
    end
  end

  always_ff @(posedge clk) begin
    if (crc_done) crc_value_q <= crc_value;
    crc_wide_q <= (2 * BEAT_W)'(crc_value_q) << form_job.crc_offset;
  end

  // Queue information beats
  assign fifo_room = fifo_count_q < FIFO_COUNT_W'(FIFO_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_rd_q    <= '0;
      fifo_wr_q    <= '0;
      fifo_count_q <= '0;
    end else begin
      if (beat_push) fifo_wr_q <= fifo_wr_q + 1'b1;
      fifo_rd_q    <= fifo_rd_q + FIFO_PTR_W'(fifo_pops);
      fifo_count_q <= fifo_count_q + FIFO_COUNT_W'(beat_push) - fifo_pops;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_push) fifo_q[fifo_wr_q] <= beat_in;
  end

  assign window_lo = fifo_q[fifo_rd_q];
  assign window_hi = fifo_q[fifo_rd_q+1'b1];

  // Cut Z-bit columns from a two-beat window
  assign col_end = (OFFSET_W + 1)'(col_offset_q) + (OFFSET_W + 1)'(cut_geom_q.z);
  assign col_spans = col_end > (OFFSET_W + 1)'(BEAT_W);
  assign col_ready = cut_valid && fifo_count_q != '0 &&
      (!col_spans || fifo_count_q > FIFO_COUNT_W'(1));
  assign col_last = col_count_q == cut_last_col_q;
  assign col_take = col_ready && core_pack_ready;

  assign window = {window_hi.data, window_lo.data};
  assign window_shifted = LANES'(window >> col_offset_q);
  assign unused_fields = ^{dma_pack_rd_data.last, after_cut_job.mem_beats,
                           after_cut_job.info_beats, after_cut_job.crc_beat,
                           after_cut_job.crc_offset, after_cut_job.tail_bytes,
                           after_cut_job.crc_en, form_job.bank, form_job.geom};

  // The last column leaves no beat behind, so the next job starts clean
  always_comb begin
    fifo_pops = '0;
    if (col_take) begin
      if (col_last) fifo_pops = col_spans ? FIFO_COUNT_W'(2) : FIFO_COUNT_W'(1);
      else if (col_end >= (OFFSET_W + 1)'(BEAT_W)) fifo_pops = FIFO_COUNT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_offset_q <= '0;
      col_count_q  <= '0;
    end else if (col_take) begin
      col_offset_q <= col_last ? '0 : col_end[OFFSET_W-1:0];
      col_count_q  <= col_last ? '0 : col_count_q + 1'b1;
    end
  end

  // Lanes of the cutter's job, loaded with its geometry
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_mask
    always_ff @(posedge clk) begin
      if (cut_step) lane_mask_q[lane] <= Z_W'(lane) < after_cut_job.geom.z;
      else if (!cut_valid) lane_mask_q[lane] <= Z_W'(lane) < in_pack_job.geom.z;
    end
  end

  assign pack_core_valid = col_ready;
  assign pack_core_col = window_shifted & lane_mask_q;
  assign pack_core_error = window_lo.error || (col_spans && window_hi.error);
  assign pack_core_ecc = pack_core_error &&
      !(window_lo.bus_error || (col_spans && window_hi.bus_error));
  assign pack_core_geom = cut_geom_q;
  assign pack_tbl_rd_bank = cut_bank_q;

  // Release the bank with the job's last column
  assign pack_in_release_valid = cut_step;
  assign pack_in_release_bank = cut_bank_q;

endmodule
