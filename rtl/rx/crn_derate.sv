// De-rate-matching gearbox

module crn_derate
  import crn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Frame setup
    input  logic                       ingr_derate_start,
    input  logic                       ingr_derate_flush,
    // Only the geometry of the code is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  code_params_t               ingr_derate_code,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [ CORE_W-1:0] ingr_derate_core,
    input  logic [     CHAN_SEL_W-1:0] ingr_derate_buffer,
    output logic                       derate_ingr_setup_done,
    output logic         [BEATS_W-1:0] derate_ingr_beats,
    output logic                       derate_ingr_idle,

    // Line beats
    input  logic                ingr_derate_valid,
    output logic                derate_ingr_ready,
    input  logic [STREAM_W-1:0] ingr_derate_hard,
    input  logic [STREAM_W-1:0] ingr_derate_erase,

    // Column words
    output logic       derate_load_valid,
    input  logic       load_derate_ready,
    output load_beat_t derate_load_beat
);

  localparam int OFFSET_W = $clog2(STREAM_W);
  localparam int CHUNK_W = OFFSET_W + 1;
  localparam int LANE_W = Z_W;

  typedef enum logic [2:0] {
    GB_IDLE,
    GB_SETUP_PRODUCT,
    GB_SETUP_LIMITS,
    GB_SETUP_COL0,
    GB_SETUP_COL1,
    GB_RUN
  } gb_state_e;

  gb_state_e                  state_q;
  logic                       advance;

  // Frame constants
  logic       [   CORE_W-1:0] core_q;
  logic [     CHAN_SEL_W-1:0] buffer_q;
  logic       [      Z_W-1:0] z_q;
  logic       [     NB_W-1:0] n_b_q;
  logic       [     NB_W-1:0] k_b_q;
  logic       [    POS_W-1:0] shorten_q;
  logic       [    POS_W-1:0] puncture_q;
  logic       [    LEN_W-1:0] info_len_q;
  logic       [    LEN_W-1:0] code_len_q;
  logic       [    LEN_W-1:0] info_end_q;
  logic       [    LEN_W-1:0] sent_end_q;
  logic       [LANES_MAX-1:0] z_mask_q;

  // Column walk, lengths known two columns ahead
  logic                       look_shift;
  logic       [     NB_W-1:0] look_col_q;
  logic                       mid_parity_q;
  logic       [    COL_W-1:0] col_q;
  logic       [    LEN_W-1:0] next_base_q;
  logic       [   LANE_W-1:0] col_len_q;
  logic       [   LANE_W-1:0] next_len_q;
  logic       [   LANE_W-1:0] next_len;
  logic                       col_parity_q;
  logic                       next_parity_q;
  logic       [   LANE_W-1:0] lane_q;
  logic       [ OFFSET_W-1:0] offset_q;
  logic                       beat_valid_q;
  logic       [ STREAM_W-1:0] beat_hard_q;
  logic       [ STREAM_W-1:0] beat_erase_q;
  logic       [   LANE_W-1:0] lanes_left;
  logic       [  CHUNK_W-1:0] beat_left;
  logic       [  CHUNK_W-1:0] chunk_len;
  logic                       chunk_go;
  logic                       col_end;
  logic                       frame_end;
  logic                       beat_used;
  logic                       beat_take;
  logic                       beat_free;
  logic                       beat_load;
  logic                       skid_valid_q;
  logic       [ STREAM_W-1:0] skid_hard_q;
  logic       [ STREAM_W-1:0] skid_erase_q;

  // Stage 2, chunk aligned to bit 0
  logic                       s2_valid_q;
  logic       [ STREAM_W-1:0] s2_hard_q;
  logic       [ STREAM_W-1:0] s2_erase_q;
  logic       [ OFFSET_W-1:0] s2_offset_q;
  logic       [  CHUNK_W-1:0] s2_len_q;
  logic       [   LANE_W-1:0] s2_lane_q;
  logic                       s2_col_end_q;
  logic       [    COL_W-1:0] s2_col_q;
  logic                       s2_last_q;
  logic                       s2_parity_q;
  logic       [   LANE_W-1:0] s2_col_len_q;
  logic       [ STREAM_W-1:0] s2_chunk_mask;

  // Stage 3, chunk masked and placed
  logic                       s3_valid_q;
  logic       [ STREAM_W-1:0] s3_hard_q;
  logic       [ STREAM_W-1:0] s3_erase_q;
  logic       [   LANE_W-1:0] s3_lane_q;
  logic                       s3_col_end_q;
  logic       [    COL_W-1:0] s3_col_q;
  logic                       s3_last_q;
  logic                       s3_parity_q;
  logic       [   LANE_W-1:0] s3_col_len_q;
  logic       [LANES_MAX-1:0] s3_place_hard;
  logic       [LANES_MAX-1:0] s3_place_erase;
  logic       [LANES_MAX-1:0] s3_fill_erase;
  logic       [LANES_MAX-1:0] acc_hard_q;
  logic       [LANES_MAX-1:0] acc_erase_q;

  // Output
  logic                       out_valid_q;
  load_beat_t                 out_beat_q;

  // Lanes of a column that come from the line, given the end of its stream part
  function automatic logic [LANE_W-1:0] stream_lanes(
      input logic [LEN_W-1:0] stream_end, input logic [LEN_W-1:0] base, input logic [Z_W-1:0] z);
    logic [LEN_W-1:0] room;
    if (stream_end <= base) return '0;
    room = stream_end - base;
    return (room >= LEN_W'(z)) ? LANE_W'(z) : LANE_W'(room);
  endfunction

  assign advance = !out_valid_q || load_derate_ready;

  // Frame setup
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= GB_IDLE;
    end else if (ingr_derate_flush) begin
      state_q <= GB_IDLE;
    end else begin
      case (state_q)
        GB_IDLE: if (ingr_derate_start) state_q <= GB_SETUP_PRODUCT;
        GB_SETUP_PRODUCT: state_q <= GB_SETUP_LIMITS;
        GB_SETUP_LIMITS: state_q <= GB_SETUP_COL0;
        GB_SETUP_COL0: state_q <= GB_SETUP_COL1;
        GB_SETUP_COL1: state_q <= GB_RUN;
        default: if (advance && frame_end) state_q <= GB_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == GB_IDLE && ingr_derate_start) begin
      core_q     <= ingr_derate_core;
      buffer_q   <= ingr_derate_buffer;
      z_q        <= ingr_derate_code.z;
      n_b_q      <= ingr_derate_code.n_b;
      k_b_q      <= ingr_derate_code.n_b - NB_W'(ingr_derate_code.m_b);
      shorten_q  <= ingr_derate_code.shorten;
      puncture_q <= ingr_derate_code.puncture;
      for (int lane = 0; lane < LANES_MAX; lane++) begin
        z_mask_q[lane] <= Z_W'(lane) < ingr_derate_code.z;
      end
    end
    if (state_q == GB_SETUP_PRODUCT) begin
      info_len_q <= LEN_W'(k_b_q) * LEN_W'(z_q);
      code_len_q <= LEN_W'(n_b_q) * LEN_W'(z_q);
    end
    if (state_q == GB_SETUP_LIMITS) begin
      info_end_q <= info_len_q - LEN_W'(shorten_q);
      sent_end_q <= code_len_q - LEN_W'(puncture_q);
      derate_ingr_beats <= BEATS_W'((code_len_q - LEN_W'(shorten_q) - LEN_W'(puncture_q) +
                                     LEN_W'(STREAM_W - 1)) >> OFFSET_W);
    end
  end

  assign derate_ingr_setup_done = state_q == GB_RUN;
  assign derate_ingr_idle = state_q == GB_IDLE && !s2_valid_q && !s3_valid_q && !out_valid_q;

  // Length of the column after next
  assign next_len = stream_lanes(next_parity_q ? sent_end_q : info_end_q, next_base_q, z_q);

  // Chunk of the held beat that goes into the current column
  assign lanes_left = col_len_q - lane_q;
  assign beat_left = CHUNK_W'(STREAM_W) - CHUNK_W'(offset_q);
  assign chunk_len = (LANE_W'(beat_left) < lanes_left) ? beat_left : CHUNK_W'(lanes_left);
  assign chunk_go = state_q == GB_RUN && advance && (lanes_left == '0 || beat_valid_q);
  assign col_end = chunk_go && (lanes_left == '0 || LANE_W'(chunk_len) == lanes_left);
  assign frame_end = col_end && col_q == COL_W'(n_b_q - 1'b1);
  assign beat_used  = chunk_go && lanes_left != '0 && (CHUNK_W'(offset_q) + chunk_len == CHUNK_W'(STREAM_W));
  assign beat_take = ingr_derate_valid && derate_ingr_ready;
  assign beat_free = !beat_valid_q || beat_used;
  assign beat_load = beat_free && (skid_valid_q || beat_take);

  // Take a beat whenever the skid register is empty, so that the ready is a flop
  // decode and the column walk only decides where the beat goes
  assign derate_ingr_ready = state_q == GB_RUN && !skid_valid_q;

  // Walk columns and beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
      offset_q     <= '0;
      lane_q       <= '0;
      col_q        <= '0;
    end else if (ingr_derate_flush || state_q != GB_RUN) begin
      beat_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
      offset_q     <= '0;
      lane_q       <= '0;
      col_q        <= '0;
    end else begin
      if (beat_load) begin
        beat_valid_q <= 1'b1;
      end else if (beat_used || frame_end) begin
        beat_valid_q <= 1'b0;
      end
      if (beat_take && !beat_free) begin
        skid_valid_q <= 1'b1;
      end else if (beat_free) begin
        skid_valid_q <= 1'b0;
      end
      if (chunk_go && lanes_left != '0) offset_q <= offset_q + OFFSET_W'(chunk_len);
      if (frame_end) offset_q <= '0;
      if (col_end) begin
        lane_q <= '0;
        col_q  <= col_q + 1'b1;
      end else if (chunk_go) begin
        lane_q <= lane_q + LANE_W'(chunk_len);
      end
    end
  end

  // Load the beat register from the skid register first
  always_ff @(posedge clk) begin
    if (beat_load) begin
      beat_hard_q  <= skid_valid_q ? skid_hard_q : ingr_derate_hard;
      beat_erase_q <= skid_valid_q ? skid_erase_q : ingr_derate_erase;
    end
    if (beat_take && !beat_free) begin
      skid_hard_q  <= ingr_derate_hard;
      skid_erase_q <= ingr_derate_erase;
    end
  end

  // Shift the column look-ahead by one column
  assign look_shift = state_q == GB_SETUP_COL0 || state_q == GB_SETUP_COL1 ||
      (col_end && !ingr_derate_flush);

  always_ff @(posedge clk) begin
    if (state_q == GB_SETUP_LIMITS) begin
      next_base_q   <= '0;
      look_col_q    <= '0;
      next_parity_q <= k_b_q == '0;
    end else if (look_shift) begin
      col_len_q     <= next_len_q;
      col_parity_q  <= mid_parity_q;
      next_len_q    <= next_len;
      mid_parity_q  <= next_parity_q;
      next_base_q   <= next_base_q + LEN_W'(z_q);
      look_col_q    <= look_col_q + 1'b1;
      next_parity_q <= look_col_q + 1'b1 >= k_b_q;
    end
  end

  // Stage 2, shift the beat down to the chunk start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else if (ingr_derate_flush) begin
      s2_valid_q <= 1'b0;
    end else if (advance) begin
      s2_valid_q <= chunk_go;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && chunk_go) begin
      s2_hard_q    <= beat_hard_q;
      s2_erase_q   <= beat_erase_q;
      s2_offset_q  <= offset_q;
      s2_len_q     <= (lanes_left == '0) ? '0 : chunk_len;
      s2_lane_q    <= lane_q;
      s2_col_end_q <= col_end;
      s2_col_q     <= col_q;
      s2_last_q    <= frame_end;
      s2_parity_q  <= col_parity_q;
      s2_col_len_q <= col_len_q;
    end
  end

  always_comb begin
    for (int i = 0; i < STREAM_W; i++) s2_chunk_mask[i] = CHUNK_W'(i) < s2_len_q;
  end

  // Stage 3, keep the chunk bits and place them at their lane
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
    end else if (ingr_derate_flush) begin
      s3_valid_q <= 1'b0;
    end else if (advance) begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && s2_valid_q) begin
      s3_hard_q    <= (s2_hard_q >> s2_offset_q) & s2_chunk_mask;
      s3_erase_q   <= (s2_erase_q >> s2_offset_q) & s2_chunk_mask;
      s3_lane_q    <= s2_lane_q;
      s3_col_end_q <= s2_col_end_q;
      s3_col_q     <= s2_col_q;
      s3_last_q    <= s2_last_q;
      s3_parity_q  <= s2_parity_q;
      s3_col_len_q <= s2_col_len_q;
    end
  end

  assign s3_place_hard  = LANES_MAX'(s3_hard_q) << s3_lane_q;
  assign s3_place_erase = LANES_MAX'(s3_erase_q) << s3_lane_q;

  // Punctured lanes are erased, shortened lanes stay hard 0
  always_comb begin
    for (int lane = 0; lane < LANES_MAX; lane++) begin
      s3_fill_erase[lane] = s3_parity_q && z_mask_q[lane] && LANE_W'(lane) >= s3_col_len_q;
    end
  end

  // Assemble the column
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_hard_q  <= '0;
      acc_erase_q <= '0;
      out_valid_q <= 1'b0;
    end else if (ingr_derate_flush) begin
      acc_hard_q  <= '0;
      acc_erase_q <= '0;
      out_valid_q <= 1'b0;
    end else if (advance) begin
      out_valid_q <= s3_valid_q && s3_col_end_q;
      if (s3_valid_q) begin
        if (s3_col_end_q) begin
          acc_hard_q  <= '0;
          acc_erase_q <= '0;
        end else begin
          acc_hard_q  <= acc_hard_q | s3_place_hard;
          acc_erase_q <= acc_erase_q | s3_place_erase;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance && s3_valid_q && s3_col_end_q) begin
      out_beat_q.core       <= core_q;
      out_beat_q.buffer     <= buffer_q;
      out_beat_q.col        <= s3_col_q;
      out_beat_q.last       <= s3_last_q;
      out_beat_q.word.hard  <= acc_hard_q | s3_place_hard;
      out_beat_q.word.erase <= acc_erase_q | s3_place_erase | s3_fill_erase;
    end
  end

  assign derate_load_valid = out_valid_q;
  assign derate_load_beat  = out_beat_q;

endmodule
