// ARQ first-copy combiner

module crn_arq_combine
  import crn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Frame control from the ingress
    input  logic                  ingr_arq_start,
    input  logic                  ingr_arq_combine,
    input  logic [AXI_ADDR_W-1:0] ingr_arq_addr,
    // Only the geometry of the code is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  code_params_t          ingr_arq_code,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  ingr_arq_flush,
    output logic                  arq_ingr_idle,
    output logic                  arq_ingr_error,
    output logic                  arq_ingr_ecc,

    // Column words from the gearbox
    input  logic       derate_arq_valid,
    output logic       arq_derate_ready,
    input  load_beat_t derate_arq_beat,

    // Load bus
    output logic       arq_load_valid,
    input  logic       load_arq_ready,
    output load_beat_t arq_load_beat,

    // First-copy reads
    output logic         arq_dma_rd_req_valid,
    input  logic         dma_arq_rd_req_ready,
    output dma_req_t     arq_dma_rd_req,
    input  logic         dma_arq_rd_valid,
    output logic         arq_dma_rd_ready,
    // The beat count already marks the end of the request
    /* verilator lint_off UNUSEDSIGNAL */
    input  dma_rd_data_t dma_arq_rd_data
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int WORD_BEATS = 2;
  localparam int FRAME_BEATS_W = NB_W + 1;
  localparam int DISCARD_W = FRAME_BEATS_W + 1;

  // First-copy request slots, the one offered to the engine and one behind it
  typedef struct packed {
    logic                     valid;
    logic                     flushed;
    logic [AXI_ADDR_W-1:0]    addr;
    logic [FRAME_BEATS_W-1:0] beats;
  } req_slot_t;

  logic                          combine_q;
  logic                          start_combine;
  req_slot_t                     offer_q;
  req_slot_t                     queued_q;
  req_slot_t                     offer_after;
  req_slot_t                     queued_after;
  req_slot_t                     new_slot;
  logic                          req_take;
  logic                          own_req_waiting;
  logic     [ FRAME_BEATS_W-1:0] frame_beats;

  // Beat accounting
  logic     [ FRAME_BEATS_W-1:0] expect_left_q;
  logic     [     DISCARD_W-1:0] discard_left_q;
  logic                          beat_take;
  logic                          beat_discard;
  logic                          beat_keep;
  logic                          flush_taken;
  logic     [     DISCARD_W-1:0] discard_add;
  logic                          error_q;
  logic                          bus_error_q;

  // First-copy column assembly
  logic                          phase_erase_q;
  logic     [     LANES_MAX-1:0] hold_hard_q;
  logic                          first_valid_q;
  col_word_t                     first_word_q;
  logic     [     LANES_MAX-1:0] z_mask_q;

  // Merge and output
  logic                          out_advance;
  logic                          merge;
  logic                          out_valid_q;
  load_beat_t                    out_beat_q;
  col_word_t                     merged;

  assign frame_beats = FRAME_BEATS_W'(ingr_arq_code.n_b) * FRAME_BEATS_W'(WORD_BEATS);

  // Latch the frame mode and the lane mask at the start of every frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      combine_q <= 1'b0;
    end else if (ingr_arq_start) begin
      combine_q <= ingr_arq_combine;
    end
  end

  always_ff @(posedge clk) begin
    if (start_combine) begin
      for (int lane = 0; lane < LANES_MAX; lane++) begin
        z_mask_q[lane] <= Z_W'(lane) < ingr_arq_code.z;
      end
    end
  end

  // Queue one request per combined frame
  //
  // A request offered to the engine is held until taken, also when its frame is
  // flushed. A flushed frame's request still waiting behind it is overwritten by
  // the next frame's, because it was never offered.
  assign start_combine = ingr_arq_start && ingr_arq_combine;
  assign req_take = offer_q.valid && dma_arq_rd_req_ready;

  always_comb begin
    new_slot         = '0;
    new_slot.valid   = 1'b1;
    new_slot.addr    = ingr_arq_addr;
    new_slot.beats   = frame_beats;
    offer_after      = req_take ? queued_q : offer_q;
    queued_after     = req_take ? '0 : queued_q;
    if (start_combine) begin
      if (!offer_after.valid) offer_after = new_slot;
      else queued_after = new_slot;
    end
    if (ingr_arq_flush) begin
      offer_after.flushed  = offer_after.valid;
      queued_after.flushed = queued_after.valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q  <= '0;
      queued_q <= '0;
    end else begin
      offer_q  <= offer_after;
      queued_q <= queued_after;
    end
  end

  assign arq_dma_rd_req_valid = offer_q.valid;
  assign arq_dma_rd_req.addr  = offer_q.addr;
  assign arq_dma_rd_req.beats = BEATS_W'(offer_q.beats);

  // The frame's own request has not been taken yet
  assign own_req_waiting = (offer_q.valid && !offer_q.flushed && !req_take) ||
      (queued_q.valid && !queued_q.flushed);

  // Sort returned beats into discarded and kept
  assign beat_discard = discard_left_q != '0;
  assign arq_dma_rd_ready = beat_discard || !phase_erase_q || !first_valid_q;
  assign beat_take = dma_arq_rd_valid && arq_dma_rd_ready;
  assign beat_keep = beat_take && !beat_discard;

  // Count the beats of a flushed frame that are still to come
  //
  // The beats of a request taken before or in the flush cycle are added at once,
  // and those of a request still waiting are added when the engine takes it. A
  // frame without combine has no beats of its own, so its flush must not hide an
  // earlier frame's flushed request that the engine takes in the same cycle.
  assign flush_taken = ingr_arq_flush && combine_q && !own_req_waiting;

  always_comb begin
    discard_add = '0;
    if (flush_taken) begin
      discard_add = DISCARD_W'(expect_left_q - FRAME_BEATS_W'(beat_keep));
    end else if (req_take && offer_q.flushed) begin
      discard_add = DISCARD_W'(offer_q.beats);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_left_q <= '0;
      expect_left_q  <= '0;
    end else begin
      discard_left_q <= discard_left_q - DISCARD_W'(beat_take && beat_discard) + discard_add;
      if (start_combine) begin
        expect_left_q <= frame_beats;
      end else if (ingr_arq_flush) begin
        expect_left_q <= '0;
      end else if (beat_keep) begin
        expect_left_q <= expect_left_q - 1'b1;
      end
    end
  end

  // Keep any error of the frame's own beats until the next start, and apart
  // from it any SLVERR or DECERR, which outranks a return buffer error
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q     <= 1'b0;
      bus_error_q <= 1'b0;
    end else if (ingr_arq_start) begin
      error_q     <= 1'b0;
      bus_error_q <= 1'b0;
    end else if (beat_keep && dma_arq_rd_data.error) begin
      error_q     <= 1'b1;
      bus_error_q <= bus_error_q || !dma_arq_rd_data.ecc;
    end
  end

  assign arq_ingr_error = error_q;
  assign arq_ingr_ecc   = error_q && !bus_error_q;

  // Pair the hard beat with the erasure beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_erase_q <= 1'b0;
      first_valid_q <= 1'b0;
    end else if (ingr_arq_flush || ingr_arq_start) begin
      phase_erase_q <= 1'b0;
      first_valid_q <= 1'b0;
    end else begin
      if (beat_keep) phase_erase_q <= !phase_erase_q;
      if (beat_keep && phase_erase_q) begin
        first_valid_q <= 1'b1;
      end else if (merge) begin
        first_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_keep && !phase_erase_q) hold_hard_q <= dma_arq_rd_data.data;
    if (beat_keep && phase_erase_q) begin
      first_word_q.hard  <= hold_hard_q;
      first_word_q.erase <= dma_arq_rd_data.data;
    end
  end

  // Merge a line column with its first copy
  always_comb begin
    for (int lane = 0; lane < LANES_MAX; lane++) begin
      logic line_hard;
      logic line_erase;
      logic first_hard;
      logic first_erase;
      line_hard   = derate_arq_beat.word.hard[lane];
      line_erase  = derate_arq_beat.word.erase[lane];
      first_hard  = first_word_q.hard[lane];
      first_erase = first_word_q.erase[lane];
      merged.hard[lane] = (line_erase && !first_erase) ? first_hard : line_hard;
      merged.erase[lane] = z_mask_q[lane] && ((line_erase && first_erase) ||
          (!line_erase && !first_erase && (line_hard != first_hard)));
    end
  end

  assign out_advance = !out_valid_q || load_arq_ready;
  assign merge = combine_q && derate_arq_valid && first_valid_q && out_advance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (ingr_arq_flush) begin
      out_valid_q <= 1'b0;
    end else if (out_advance) begin
      out_valid_q <= merge;
    end
  end

  always_ff @(posedge clk) begin
    if (merge) begin
      out_beat_q      <= derate_arq_beat;
      out_beat_q.word <= merged;
    end
  end

  // Frames without combine pass straight through
  always_comb begin
    if (combine_q) begin
      arq_derate_ready = first_valid_q && out_advance;
      arq_load_valid   = out_valid_q;
      arq_load_beat    = out_beat_q;
    end else begin
      arq_derate_ready = load_arq_ready;
      arq_load_valid   = derate_arq_valid;
      arq_load_beat    = derate_arq_beat;
    end
  end

  assign arq_ingr_idle = !out_valid_q;

endmodule
