// Transmit job intake and payload packing

module crn_enc_in
  import crn_pkg::*;
  import crn_enc_pkg::*;
#(
    parameter int LANES = LANES_MAX
) (
    input logic clk,
    input logic rst_n,

    // Rings
    input  logic       [NUM_RINGS-1:0] ring_desc_valid,
    input  job_t       [NUM_RINGS-1:0] ring_desc_job,
    output logic       [NUM_RINGS-1:0] enc_ring_pop,
    input  ring_type_e [NUM_RINGS-1:0] ring_type,
    input  logic       [NUM_RINGS-1:0] ring_accepting,

    // Reorder buffer allocation
    input  logic [NUM_RINGS-1:0]                 rob_free,
    input  logic [NUM_RINGS-1:0][ROB_SLOT_W-1:0] rob_tail_slot,
    output logic [NUM_RINGS-1:0]                 enc_rob_alloc,

    // Code table
    output logic         [CODE_ID_W-1:0] enc_code_lookup_id,
    input  logic                         code_enc_valid,
    input  code_params_t                 code_enc_params,
    output logic                         enc_code_job_start,
    output logic         [CODE_ID_W-1:0] enc_code_job_id,
    output logic         [    GEN_W-1:0] enc_code_job_gen,

    // Column table build
    output logic         in_tbl_build_valid,
    output code_params_t in_tbl_build_code,
    input  logic         tbl_in_build_done,
    input  logic         tbl_in_build_ecc,

    // Payload reads
    output logic         in_dma_rd_req_valid,
    input  logic         dma_in_rd_req_ready,
    output dma_req_t     in_dma_rd_req,
    input  logic         dma_in_rd_valid,
    output logic         in_dma_rd_ready,
    input  dma_rd_data_t dma_in_rd_data,

    // Information columns
    output logic                  in_core_valid,
    input  logic                  core_in_ready,
    output enc_geom_t             in_core_geom,
    output logic                  in_core_error,
    output logic      [LANES-1:0] in_core_col,

    // Jobs to the egress
    output logic     in_out_job_valid,
    input  logic     out_in_job_ready,
    output enc_job_t in_out_job
);

  localparam int BEAT_W = AXI_DATA_W;
  localparam int BEAT_IDX_W = 8;
  localparam int CRC_W = 32;
  localparam int CRC_BYTES_W = $clog2(BEAT_BYTES + 1);
  localparam int FIFO_DEPTH = 4;
  localparam int FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int OFFSET_W = $clog2(BEAT_W);

  typedef enum logic [3:0] {
    IN_IDLE    = 4'd0,
    IN_LOOKUP  = 4'd1,
    IN_CHECK   = 4'd2,
    IN_BUILD   = 4'd3,
    IN_SIZE    = 4'd4,
    IN_LENGTHS = 4'd5,
    IN_REQUEST = 4'd6,
    IN_PUSH    = 4'd7,
    IN_PACK    = 4'd8
  } in_state_e;

  typedef enum logic [1:0] {
    BEAT_MEM  = 2'd0,
    BEAT_HOLD = 2'd1,
    BEAT_CRC  = 2'd2,
    BEAT_ZERO = 2'd3
  } beat_kind_e;

  typedef struct packed {
    logic              error;
    logic [BEAT_W-1:0] data;
  } info_beat_t;

  // Intake state
  in_state_e                       state_q;
  job_t                            job_q;
  code_params_t                    code_q;
  logic         [   NUM_RINGS-1:0] ring_request;
  logic         [   NUM_RINGS-1:0] ring_pick;
  logic         [   NUM_RINGS-1:0] ring_rotate_q;
  logic         [      RING_W-1:0] ring_index;
  logic                            take;
  logic         [  ROB_SLOT_W-1:0] slot_q;
  logic                            desc_bad;
  logic                            table_hit;
  logic                            cache_valid_q;
  logic         [   CODE_ID_W-1:0] cache_id_q;
  logic         [       GEN_W-1:0] cache_gen_q;
  enc_job_t                        out_job_q;

  // Job lengths
  logic         [       LEN_W-1:0] info_len_q;
  logic         [       LEN_W-1:0] code_len_q;
  logic         [       LEN_W-1:0] payload_len_q;
  logic         [     BEATS_W-1:0] mem_beats;
  logic         [    BEAT_IDX_W:0] info_beats;
  logic         [    BEAT_IDX_W:0] crc_beat;
  logic         [    OFFSET_W-1:0] crc_offset;
  logic         [ CRC_BYTES_W-1:0] tail_bytes;

  // Beat former
  logic                            pack_start;
  logic                            former_busy_q;
  logic         [    BEAT_IDX_W:0] beat_index_q;
  beat_kind_e                      beat_kind;
  logic                            beat_push;
  info_beat_t                      beat_in;
  logic         [      BEAT_W-1:0] tail_mask;
  logic         [      BEAT_W-1:0] mem_masked;
  logic                            mem_take;
  logic                            hold_valid_q;
  info_beat_t                      hold_q;
  logic                            error_q;

  // CRC
  logic                            crc_done;
  logic         [       CRC_W-1:0] crc_value;
  logic                            crc_ready_q;
  logic                            crc_wide_ready_q;
  logic         [       CRC_W-1:0] crc_value_q;
  logic         [    2*BEAT_W-1:0] crc_wide_q;

  // Info beat queue
  info_beat_t   [  FIFO_DEPTH-1:0] fifo_q;
  logic         [  FIFO_PTR_W-1:0] fifo_rd_q;
  logic         [  FIFO_PTR_W-1:0] fifo_wr_q;
  logic         [FIFO_COUNT_W-1:0] fifo_count_q;
  logic         [FIFO_COUNT_W-1:0] fifo_pops;
  logic                            fifo_room;
  info_beat_t                      window_lo;
  info_beat_t                      window_hi;

  // Column extractor
  logic         [    OFFSET_W-1:0] col_offset_q;
  logic         [       COL_W-1:0] col_count_q;
  logic         [      OFFSET_W:0] col_end;
  logic                            col_spans;
  logic                            col_ready;
  logic                            col_take;
  logic                            col_last;
  logic         [    2*BEAT_W-1:0] window;
  logic         [       LANES-1:0] window_shifted;
  logic                            unused_fields;
  logic         [       LANES-1:0] lane_mask_q;

  // Only the control word, tag, index and payload address are judged
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic tx_desc_bad(input job_t tx_job);
    return tx_job.desc.ctrl.reserved != '0 || tx_job.desc.addr_in[4:0] != '0 ||
        tx_job.desc.addr_in[63:48] != '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Pick a TX ring in rotation
  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_request
    assign ring_request[r] = ring_type[r] == RING_TX && ring_desc_valid[r] &&
        ring_accepting[r] && rob_free[r];
  end

  always_comb begin
    logic [NUM_RINGS-1:0] masked;
    masked = ring_request & ring_rotate_q;
    if (masked != '0) ring_pick = masked & (~masked + 1'b1);
    else ring_pick = ring_request & (~ring_request + 1'b1);
    ring_index = '0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (ring_pick[r]) ring_index = ring_index | RING_W'(r);
    end
  end

  // Consume a descriptor only when the previous job has left the packer
  assign take = state_q == IN_IDLE && ring_request != '0;
  assign enc_ring_pop = take ? ring_pick : '0;
  assign enc_rob_alloc = enc_ring_pop;

  assign desc_bad = tx_desc_bad(job_q);
  assign table_hit = cache_valid_q && cache_id_q == code_enc_params.code_id &&
      cache_gen_q == code_enc_params.generation;
  assign enc_code_lookup_id = job_q.desc.ctrl.code_id;

  // Sequence one job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= IN_IDLE;
      ring_rotate_q <= '1;
      cache_valid_q <= 1'b0;
      cache_id_q    <= '0;
      cache_gen_q   <= '0;
    end else begin
      case (state_q)
        IN_IDLE: begin
          if (take) begin
            state_q       <= IN_LOOKUP;
            ring_rotate_q <= ~((ring_pick - 1'b1) | ring_pick);
          end
        end
        IN_LOOKUP:  state_q <= IN_CHECK;
        IN_CHECK: begin
          if (desc_bad || !code_enc_valid) begin
            state_q <= IN_PUSH;
          end else if (table_hit) begin
            state_q <= IN_SIZE;
          end else begin
            state_q       <= IN_BUILD;
            cache_valid_q <= 1'b0;
          end
        end
        IN_BUILD: begin
          if (tbl_in_build_done) begin
            state_q       <= tbl_in_build_ecc ? IN_PUSH : IN_SIZE;
            cache_valid_q <= !tbl_in_build_ecc;
            cache_id_q    <= code_q.code_id;
            cache_gen_q   <= code_q.generation;
          end
        end
        IN_SIZE:    state_q <= IN_LENGTHS;
        IN_LENGTHS: state_q <= IN_REQUEST;
        IN_REQUEST: begin
          if (mem_beats == '0 || dma_in_rd_req_ready) state_q <= IN_PUSH;
        end
        IN_PUSH: begin
          if (out_in_job_ready) state_q <= out_job_q.encode ? IN_PACK : IN_IDLE;
        end
        default: begin
          if (col_take && col_last) state_q <= IN_IDLE;
        end
      endcase
    end
  end

  // Latch the job and its code snapshot
  always_ff @(posedge clk) begin
    if (take) begin
      job_q  <= ring_desc_job[ring_index];
      slot_q <= rob_tail_slot[ring_index];
    end
    if (state_q == IN_CHECK) code_q <= code_enc_params;
  end

  // Count the job against its code generation
  assign enc_code_job_start = state_q == IN_CHECK && !desc_bad && code_enc_valid;
  assign enc_code_job_id    = code_enc_params.code_id;
  assign enc_code_job_gen   = code_enc_params.generation;

  assign in_tbl_build_valid = state_q == IN_CHECK && !desc_bad && code_enc_valid && !table_hit;
  assign in_tbl_build_code  = code_enc_params;

  // Work out the lengths in two steps to keep the products off the subtractions
  always_ff @(posedge clk) begin
    if (state_q == IN_SIZE) begin
      info_len_q <= LEN_W'(COL_W'(code_q.n_b - NB_W'(code_q.m_b))) * LEN_W'(code_q.z);
      code_len_q <= LEN_W'(code_q.n_b) * LEN_W'(code_q.z);
    end
    if (state_q == IN_LENGTHS) begin
      payload_len_q <= info_len_q - LEN_W'(code_q.shorten) - (code_q.crc_en ? LEN_W'(CRC_W) : '0);
    end
  end

  // Derive beat counts from the payload length
  always_comb begin
    logic [LEN_W-1:0] payload_len;
    payload_len = payload_len_q;
    mem_beats = BEATS_W'((payload_len + LEN_W'(BEAT_W - 1)) >> OFFSET_W);
    info_beats = (BEAT_IDX_W + 1)'((info_len_q + LEN_W'(BEAT_W - 1)) >> OFFSET_W);
    crc_beat = (BEAT_IDX_W + 1)'(payload_len >> OFFSET_W);
    crc_offset = payload_len[OFFSET_W-1:0];
    tail_bytes = (payload_len[OFFSET_W-1:3] == '0) ? CRC_BYTES_W'(BEAT_BYTES) :
        CRC_BYTES_W'(payload_len[OFFSET_W-1:3]);
  end

  // Job record for the egress
  always_ff @(posedge clk) begin
    if (state_q == IN_CHECK) begin
      out_job_q <= '0;
      out_job_q.status <= desc_bad ? ST_BAD_DESCRIPTOR : !code_enc_valid ? ST_CODE_INVALID : ST_OK;
      out_job_q.ring <= job_q.ring;
      out_job_q.slot <= slot_q;
      out_job_q.desc_index <= job_q.desc_index;
      out_job_q.tag <= job_q.desc.tag;
      out_job_q.code_id <= job_q.desc.ctrl.code_id;
      out_job_q.generation <= (!desc_bad && code_enc_valid) ? code_enc_params.generation : '0;
      out_job_q.dest <= job_q.desc.ctrl.tx_dest;
      out_job_q.z <= code_enc_params.z;
      out_job_q.k_b <= COL_W'(code_enc_params.n_b - NB_W'(code_enc_params.m_b));
      out_job_q.n_b <= code_enc_params.n_b;
    end
    if (state_q == IN_BUILD && tbl_in_build_done && tbl_in_build_ecc) begin
      out_job_q.status <= ST_CODE_ECC_ERROR;
    end
    if (state_q == IN_LENGTHS) begin
      logic [LEN_W-1:0] info_kept;
      logic [LEN_W-1:0] parity_kept;
      info_kept   = info_len_q - LEN_W'(code_q.shorten);
      parity_kept = code_len_q - LEN_W'(code_q.puncture);
      out_job_q.encode       <= 1'b1;
      out_job_q.info_limit   <= (info_kept < parity_kept) ? info_kept : parity_kept;
      out_job_q.parity_limit <= parity_kept;
      out_job_q.length       <= parity_kept - LEN_W'(code_q.shorten);
    end
  end

  assign in_out_job_valid = state_q == IN_PUSH;
  assign in_out_job = out_job_q;

  // Read the payload in one request
  assign in_dma_rd_req_valid = state_q == IN_REQUEST && mem_beats != '0;
  assign in_dma_rd_req.addr = job_q.desc.addr_in[AXI_ADDR_W-1:0];
  assign in_dma_rd_req.beats = mem_beats;

  // Form information beats: payload, then the CRC, then shortened zeros
  assign pack_start = state_q == IN_PUSH && out_in_job_ready && out_job_q.encode;

  always_comb begin
    logic mem_part;
    logic crc_part;
    mem_part = BEATS_W'(beat_index_q) < mem_beats;
    crc_part = code_q.crc_en && (beat_index_q == crc_beat || beat_index_q == crc_beat + 1'b1);
    if (mem_part && crc_part) beat_kind = BEAT_HOLD;
    else if (mem_part) beat_kind = BEAT_MEM;
    else if (crc_part) beat_kind = BEAT_CRC;
    else beat_kind = BEAT_ZERO;
  end

  assign tail_mask = (crc_offset == '0) ? '1 : ~({BEAT_W{1'b1}} << crc_offset);

  assign mem_masked = (BEATS_W'(beat_index_q) == mem_beats - 1'b1) ?
      dma_in_rd_data.data & tail_mask : dma_in_rd_data.data;

  always_comb begin
    mem_take  = 1'b0;
    beat_push = 1'b0;
    beat_in   = '0;
    if (former_busy_q) begin
      case (beat_kind)
        BEAT_MEM: begin
          mem_take      = dma_in_rd_valid && fifo_room;
          beat_push     = mem_take;
          beat_in.data  = mem_masked;
          beat_in.error = error_q || dma_in_rd_data.error;
        end
        BEAT_HOLD: begin
          mem_take      = dma_in_rd_valid && !hold_valid_q;
          beat_push     = hold_valid_q && crc_wide_ready_q && fifo_room;
          beat_in.data  = hold_q.data | crc_wide_q[BEAT_W-1:0];
          beat_in.error = hold_q.error;
        end
        BEAT_CRC: begin
          beat_push = crc_wide_ready_q && fifo_room;
          beat_in.data  = (beat_index_q == crc_beat) ? crc_wide_q[BEAT_W-1:0] :
              crc_wide_q[2*BEAT_W-1:BEAT_W];
          beat_in.error = error_q;
        end
        default: begin
          beat_push     = fifo_room;
          beat_in.error = error_q;
        end
      endcase
    end
  end

  assign in_dma_rd_ready = mem_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      former_busy_q <= 1'b0;
      beat_index_q  <= '0;
      hold_valid_q  <= 1'b0;
      error_q       <= 1'b0;
    end else if (pack_start) begin
      former_busy_q <= 1'b1;
      beat_index_q  <= '0;
      hold_valid_q  <= 1'b0;
      error_q       <= 1'b0;
    end else begin
      if (mem_take && dma_in_rd_data.error) error_q <= 1'b1;
      if (mem_take && beat_kind == BEAT_HOLD) hold_valid_q <= 1'b1;
      if (beat_push) begin
        hold_valid_q <= 1'b0;
        beat_index_q <= beat_index_q + 1'b1;
        if (beat_index_q + 1'b1 == info_beats) former_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mem_take && beat_kind == BEAT_HOLD) begin
      hold_q.data  <= mem_masked;
      hold_q.error <= error_q || dma_in_rd_data.error;
    end
  end

  // CRC of the payload bytes as they arrive
  crn_crc32 u_crc (
      .clk(clk),
      .rst_n(rst_n),
      .src_crc_valid(mem_take && code_q.crc_en),
      .src_crc_first(beat_index_q == '0),
      .src_crc_last(BEATS_W'(beat_index_q) == mem_beats - 1'b1),
      .src_crc_bytes((BEATS_W'(beat_index_q) == mem_beats - 1'b1) ? tail_bytes :
                     CRC_BYTES_W'(BEAT_BYTES)),
      .src_crc_data(dma_in_rd_data.data),
      .crc_src_done(crc_done),
      .crc_src_value(crc_value)
  );

  // Place the CRC at its bit offset, one cycle after it is known
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_ready_q      <= 1'b0;
      crc_wide_ready_q <= 1'b0;
    end else if (pack_start) begin
      crc_ready_q      <= 1'b0;
      crc_wide_ready_q <= 1'b0;
    end else begin
      if (crc_done) crc_ready_q <= 1'b1;
      crc_wide_ready_q <= crc_ready_q;
    end
  end

  always_ff @(posedge clk) begin
    if (crc_done) crc_value_q <= crc_value;
    crc_wide_q <= (2 * BEAT_W)'(crc_value_q) << crc_offset;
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
  assign col_end = (OFFSET_W + 1)'(col_offset_q) + (OFFSET_W + 1)'(code_q.z);
  assign col_spans = col_end > (OFFSET_W + 1)'(BEAT_W);
  assign col_ready = state_q == IN_PACK && fifo_count_q != '0 &&
      (!col_spans || fifo_count_q > FIFO_COUNT_W'(1));
  assign col_last = col_count_q == out_job_q.k_b - 1'b1;
  assign col_take = col_ready && core_in_ready;

  assign window = {window_hi.data, window_lo.data};
  assign window_shifted = LANES'(window >> col_offset_q);
  assign unused_fields = ^{code_q, dma_in_rd_data.last};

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
    end else if (pack_start) begin
      col_offset_q <= '0;
      col_count_q  <= '0;
    end else if (col_take) begin
      col_offset_q <= col_end[OFFSET_W-1:0];
      col_count_q  <= col_count_q + 1'b1;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_mask
    always_ff @(posedge clk) begin
      if (state_q == IN_SIZE) lane_mask_q[lane] <= Z_W'(lane) < code_q.z;
    end
  end

  assign in_core_valid = col_ready;
  assign in_core_col = window_shifted & lane_mask_q;
  assign in_core_error = window_lo.error || (col_spans && window_hi.error);
  assign in_core_geom.z = code_q.z;
  assign in_core_geom.k_b = out_job_q.k_b;
  assign in_core_geom.m_b = code_q.m_b;
  assign in_core_geom.parity_row = code_q.parity_row;
  assign in_core_geom.parity_shift = code_q.parity_shift;

endmodule
