// Rate matcher, egress gearbox and transmit completions

module crn_enc_out
  import crn_pkg::*;
  import crn_enc_pkg::*;
#(
    parameter int LANES = LANES_MAX,
    parameter int TX_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    // Jobs from the intake
    input  logic     in_out_job_valid,
    output logic     out_in_job_ready,
    input  enc_job_t in_out_job,

    // Codeword columns
    input  logic             core_out_valid,
    output logic             out_core_ready,
    input  logic [LANES-1:0] core_out_col,
    input  logic [  Z_W-1:0] core_out_keep,
    input  logic             core_out_last,
    input  logic             core_out_error,
    input  logic             core_out_ecc,

    // Ring state
    input logic [NUM_RINGS-1:0] ring_aborting,

    // Transmit egress
    output logic                tx_tvalid,
    input  logic                tx_tready,
    output logic [STREAM_W-1:0] tx_tdata,
    output logic                tx_tuser,
    output logic [  RING_W-1:0] tx_tdest,
    output logic                tx_tlast,

    // Completion record
    output logic                      out_rob_valid,
    input  logic                      rob_out_ready,
    output logic     [ROB_ADDR_W-1:0] out_rob_index,
    output cpl_rec_t                  out_rob_rec
);

  // A column lands behind up to one beat, and a double push reads two beats
  localparam int BUF_W = ((LANES > STREAM_W) ? LANES : STREAM_W) + STREAM_W;
  localparam int FILL_W = $clog2(BUF_W + 1);
  localparam int JOB_DEPTH = 4;
  localparam int JOB_PTR_W = $clog2(JOB_DEPTH);
  localparam int JOB_COUNT_W = $clog2(JOB_DEPTH + 1);
  localparam int TX_LOW = 2;
  localparam int LEAD_W = $clog2(TX_DEPTH - TX_LOW + 1);
  localparam int TX_PTR_W = $clog2(TX_DEPTH);
  localparam int TX_COUNT_W = $clog2(TX_DEPTH + 1);
  localparam int CPL_DEPTH = 2;
  localparam int CPL_PTR_W = $clog2(CPL_DEPTH);
  localparam int CPL_COUNT_W = $clog2(CPL_DEPTH + 1);
  localparam int LASTS_W = 3;
  localparam int BEAT_SHIFT = $clog2(STREAM_W);
  localparam int TX_BEATS_W = LEN_W - BEAT_SHIFT + 1;

  typedef enum logic [2:0] {
    OUT_IDLE  = 3'd0,
    OUT_RUN   = 3'd1,
    OUT_CUT   = 3'd2,
    OUT_DRAIN = 3'd3,
    OUT_DONE  = 3'd4
  } out_state_e;

  typedef struct packed {
    logic                last;
    logic                user;
    logic [RING_W-1:0]   dest;
    logic [STREAM_W-1:0] data;
  } tx_beat_t;

  typedef struct packed {
    logic                  beat;
    logic [ROB_ADDR_W-1:0] index;
    cpl_rec_t              rec;
  } cpl_entry_t;

  // Job queue
  enc_job_t   [  JOB_DEPTH-1:0] job_fifo_q;
  logic       [  JOB_PTR_W-1:0] job_rd_q;
  logic       [  JOB_PTR_W-1:0] job_wr_q;
  logic       [JOB_COUNT_W-1:0] job_count_q;
  logic                         job_push;
  logic                         job_pop;
  enc_job_t                     job_head;
  logic                         next_valid_q;
  enc_job_t                     next_q;
  logic                         next_pop;
  logic                         job_load;
  logic                         job_skip;
  logic                         chain_take;

  // Frame state
  out_state_e                   state_q;
  enc_job_t                     job_q;
  status_e                      status_q;
  logic                         all_in_q;
  logic                         last_seen_q;
  logic       [ TX_BEATS_W-1:0] beats_sent_q;
  logic       [ TX_BEATS_W-1:0] beats_total;
  logic                         aborting;
  logic                         finish;
  logic                         finish_ready;
  logic                         frame_ready;
  logic                         frame_done;
  status_e                      cut_status;
  logic                         unused_fields;

  // Gearbox
  logic       [      BUF_W-1:0] buf_q;
  logic       [     FILL_W-1:0] fill_q;
  logic       [     FILL_W-1:0] fill_after;
  logic       [      LANES-1:0] keep_mask;
  logic       [      BUF_W-1:0] col_placed;
  logic                         emit_ready;
  logic                         two_ready;
  logic                         emit;
  logic                         emit_last;
  logic                         emit_two;
  logic                         emit_last_two;
  logic                         col_ready;
  logic                         col_take;
  logic                         any_take;
  logic                         cut_now;

  // Egress queue
  tx_beat_t   [   TX_DEPTH-1:0] tx_fifo_q;
  logic       [   TX_PTR_W-1:0] tx_rd_q;
  logic       [   TX_PTR_W-1:0] tx_wr_q;
  logic       [ TX_COUNT_W-1:0] tx_count_q;
  logic                         tx_room;
  logic                         tx_room_two;
  logic       [     LEAD_W-1:0] lead_q;
  logic                         tx_push;
  logic                         tx_pop;
  logic       [   TX_PTR_W-1:0] tx_wr_next;
  logic       [ TX_COUNT_W-1:0] tx_count_next;
  logic       [ TX_COUNT_W-1:0] ahead_q;
  logic       [   TX_PTR_W-1:0] frame_start_q;
  logic                         unsent_cut;
  logic                         abort_cut;
  tx_beat_t                     tx_in;
  tx_beat_t                     tx_in_two;
  tx_beat_t                     tx_head;

  // Completion queue
  cpl_entry_t [  CPL_DEPTH-1:0] cpl_fifo_q;
  logic       [  CPL_PTR_W-1:0] cpl_rd_q;
  logic       [  CPL_PTR_W-1:0] cpl_wr_q;
  logic       [CPL_COUNT_W-1:0] cpl_count_q;
  logic                         cpl_room;
  logic                         cpl_push;
  logic                         cpl_pop;
  cpl_entry_t                   cpl_in;
  logic       [    LASTS_W-1:0] lasts_gone_q;

  // Queue jobs
  assign out_in_job_ready = job_count_q < JOB_COUNT_W'(JOB_DEPTH);
  assign job_push = in_out_job_valid && out_in_job_ready;
  assign job_pop = job_count_q != '0 && (!next_valid_q || next_pop);
  assign job_head = job_fifo_q[job_rd_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_rd_q    <= '0;
      job_wr_q    <= '0;
      job_count_q <= '0;
    end else begin
      if (job_push) job_wr_q <= job_wr_q + 1'b1;
      if (job_pop) job_rd_q <= job_rd_q + 1'b1;
      job_count_q <= job_count_q + JOB_COUNT_W'(job_push) - JOB_COUNT_W'(job_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (job_push) job_fifo_q[job_wr_q] <= in_out_job;
  end

  // Stage the next job so that its frame can follow the current one at once
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) next_valid_q <= 1'b0;
    else if (job_pop) next_valid_q <= 1'b1;
    else if (next_pop) next_valid_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (job_pop) next_q <= job_head;
  end

  // Frame control
  assign aborting = ring_aborting[job_q.ring];
  assign beats_total = TX_BEATS_W'((job_q.length + LEN_W'(STREAM_W - 1)) >> BEAT_SHIFT);
  // The fill after this cycle's beats leave is used only in cycles without a
  // cut, so it is worked out from the beats that leave when there is none, and
  // the abort input reaches the column handshake through the cut alone
  assign fill_after = !emit_ready ? fill_q :
      two_ready ? ((fill_q >= FILL_W'(2 * STREAM_W)) ? fill_q - FILL_W'(2 * STREAM_W) : '0) :
      (fill_q >= FILL_W'(STREAM_W)) ? fill_q - FILL_W'(STREAM_W) : '0;
  assign cpl_room = cpl_count_q < CPL_COUNT_W'(CPL_DEPTH);

  // The queue holds two beats, plus one for each time two beats were queued
  // in one cycle since the port last held a beat waiting. The gearbox queues
  // two beats when it holds them, which happens only for columns wider than a
  // beat, so a frame of Z above 64 runs ahead of the port while the port takes
  // every beat. The beats queued ahead cover the cycles that a later frame
  // needs to gather its first beat from narrow columns.
  assign tx_room = tx_count_q < TX_COUNT_W'(TX_LOW) + TX_COUNT_W'(lead_q);
  assign tx_room_two = tx_count_q <= TX_COUNT_W'(TX_DEPTH - 2);
  assign emit_ready = state_q == OUT_RUN && tx_room &&
      (fill_q >= FILL_W'(STREAM_W) || (all_in_q && fill_q != '0));
  assign emit_last = beats_sent_q == beats_total - 1'b1;
  assign two_ready = emit_ready && !emit_last && tx_room_two &&
      (fill_q >= FILL_W'(2 * STREAM_W) || (all_in_q && fill_q > FILL_W'(STREAM_W)));
  assign emit = emit_ready && !cut_now;
  assign emit_two = two_ready && !cut_now;
  assign emit_last_two = beats_sent_q + 1'b1 == beats_total - 1'b1;
  assign cut_now = state_q == OUT_RUN &&
      (aborting || (core_out_valid && core_out_error && !all_in_q));

  // An abort ranks above a bus error, and a bus error above a return buffer error
  always_comb begin
    if (aborting) cut_status = ST_ABORTED;
    else if (core_out_ecc) cut_status = ST_ECC_ERROR;
    else cut_status = ST_DMA_READ_ERROR;
  end

  // A frame cut while beats of earlier frames are still queued has offered
  // none of its own, so its queued beats are dropped and it sends nothing.
  // Those beats were queued early only to keep the port busy.
  assign unsent_cut = cut_now && ahead_q != '0;

  // An abort of a frame on the port keeps only the beat offered there, which
  // must wait for TREADY, and drops the rest, so the discard beat is next
  assign abort_cut = state_q == OUT_RUN && aborting;

  // The core sends only columns with kept lanes. The cut is applied last, so
  // that the abort inputs reach the column handshake through few gates.
  assign col_ready = state_q == OUT_RUN && core_out_valid && !all_in_q &&
      fill_after < FILL_W'(STREAM_W);
  assign col_take = col_ready && !cut_now;

  // Last beat of a frame queued, its record follows once its columns are all in
  assign finish_ready = emit_ready && (emit_last || (two_ready && emit_last_two));
  assign frame_ready = finish_ready && (all_in_q || (col_ready && core_out_last)) && cpl_room;
  assign finish = finish_ready && !cut_now;
  assign frame_done = frame_ready && !cut_now;

  // The next frame starts in the cycle after the last beat, and its first
  // column is taken beside that beat, so the port never idles between frames.
  assign job_load = next_valid_q && next_q.encode && (state_q == OUT_IDLE || frame_done);
  assign job_skip = next_valid_q && !next_q.encode && state_q == OUT_IDLE && cpl_room;
  assign next_pop = job_load || job_skip;
  // With every column in, only an abort cuts, so the chained take is the last
  // beat's readiness and neither job's ring aborting
  assign chain_take = next_valid_q && next_q.encode && frame_ready && state_q == OUT_RUN &&
      all_in_q && core_out_valid && !aborting && !ring_aborting[next_q.ring];
  assign any_take = col_take || chain_take;

  always_comb begin
    out_core_ready = 1'b0;
    if (state_q == OUT_RUN) begin
      out_core_ready = any_take || (!aborting && core_out_error && !all_in_q);
    end else if (state_q == OUT_DRAIN) begin
      out_core_ready = !last_seen_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= OUT_IDLE;
      status_q     <= ST_OK;
      all_in_q     <= 1'b0;
      last_seen_q  <= 1'b0;
      beats_sent_q <= '0;
    end else if (job_load) begin
      state_q      <= OUT_RUN;
      status_q     <= next_q.status;
      all_in_q     <= chain_take && core_out_last;
      last_seen_q  <= chain_take && core_out_last;
      beats_sent_q <= '0;
    end else begin
      case (state_q)
        OUT_IDLE: ;
        OUT_RUN: begin
          if (cut_now) begin
            state_q     <= OUT_CUT;
            status_q    <= cut_status;
            last_seen_q <= last_seen_q || (!aborting && core_out_last);
            if (unsent_cut) beats_sent_q <= '0;
          end else begin
            if (col_take && core_out_last) begin
              all_in_q    <= 1'b1;
              last_seen_q <= 1'b1;
            end
            if (emit) begin
              beats_sent_q <= beats_sent_q + (emit_two ? TX_BEATS_W'(2) : TX_BEATS_W'(1));
              if (frame_done) state_q <= OUT_IDLE;
              else if (finish) state_q <= OUT_DRAIN;
            end
          end
        end
        OUT_CUT: begin
          if (beats_sent_q == '0 || tx_room) state_q <= OUT_DRAIN;
        end
        OUT_DRAIN: begin
          if (last_seen_q || (core_out_valid && core_out_last)) state_q <= OUT_DONE;
          // Raise a return buffer error to a bus error found later in the payload
          if (status_q == ST_ECC_ERROR && out_core_ready && core_out_valid && core_out_error &&
              !core_out_ecc)
            status_q <= ST_DMA_READ_ERROR;
        end
        default: begin
          if (cpl_room) state_q <= OUT_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (job_load) job_q <= next_q;
  end

  // Pack kept lanes behind the bits already held
  for (genvar lane = 0; lane < LANES; lane++) begin : g_keep
    assign keep_mask[lane] = Z_W'(lane) < core_out_keep;
  end

  assign col_placed = BUF_W'(core_out_col & keep_mask) << fill_after;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (state_q != OUT_RUN || cut_now) begin
      fill_q <= '0;
    end else begin
      fill_q <= fill_after + (any_take ? FILL_W'(core_out_keep) : '0);
    end
  end

  // Bits past the fill are kept zero, so the last beat is zero past E
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_q <= '0;
    end else if (state_q != OUT_RUN || cut_now) begin
      buf_q <= '0;
    end else if (emit || any_take) begin
      buf_q <= (emit_two ? buf_q >> (2 * STREAM_W) : emit ? buf_q >> STREAM_W : buf_q) |
          (any_take ? col_placed : '0);
    end
  end

  // Queue egress beats, a cut frame ends with a discard beat
  always_comb begin
    tx_push = 1'b0;
    tx_in = '0;
    tx_in.dest = job_q.dest;
    tx_in_two = '0;
    tx_in_two.dest = job_q.dest;
    tx_in_two.data = buf_q[2*STREAM_W-1:STREAM_W];
    tx_in_two.last = emit_last_two;
    if (emit) begin
      tx_push    = 1'b1;
      tx_in.data = buf_q[STREAM_W-1:0];
      tx_in.last = emit_last;
    end else if (state_q == OUT_CUT && beats_sent_q != '0 && tx_room) begin
      tx_push    = 1'b1;
      tx_in.last = 1'b1;
      tx_in.user = 1'b1;
    end
  end

  assign tx_pop = tx_tvalid && tx_tready;
  assign tx_wr_next = tx_wr_q + TX_PTR_W'(tx_push) + TX_PTR_W'(emit_two);
  assign tx_count_next = tx_count_q + TX_COUNT_W'(tx_push) + TX_COUNT_W'(emit_two) -
      TX_COUNT_W'(tx_pop);

  // Track the beats of earlier frames ahead of the frame in the gearbox
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_q       <= '0;
      frame_start_q <= '0;
    end else if (job_load) begin
      ahead_q       <= tx_count_next;
      frame_start_q <= tx_wr_next;
    end else if (tx_pop && ahead_q != '0) begin
      ahead_q <= ahead_q - 1'b1;
    end
  end

  // Move the queue pointers, taking back the beats of a cut frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_rd_q    <= '0;
      tx_wr_q    <= '0;
      tx_count_q <= '0;
      lead_q     <= '0;
    end else begin
      if (unsent_cut) begin
        tx_wr_q    <= frame_start_q;
        tx_count_q <= ahead_q - TX_COUNT_W'(tx_pop);
      end else if (abort_cut) begin
        tx_wr_q    <= tx_rd_q + TX_PTR_W'(tx_tvalid);
        tx_count_q <= TX_COUNT_W'(tx_tvalid && !tx_tready);
      end else begin
        tx_wr_q    <= tx_wr_next;
        tx_count_q <= tx_count_next;
      end
      if (tx_pop) tx_rd_q <= tx_rd_q + 1'b1;
      if (tx_tvalid && !tx_tready) lead_q <= '0;
      else if (emit_two && lead_q != LEAD_W'(TX_DEPTH - TX_LOW)) lead_q <= lead_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (tx_push) tx_fifo_q[tx_wr_q] <= tx_in;
    if (emit_two) tx_fifo_q[tx_wr_q+1'b1] <= tx_in_two;
  end

  // Gate the head entry with the valid, because queue entries have no reset
  // and the port must be known from reset. This adds one gate to the port.
  assign tx_tvalid = tx_count_q != '0;
  assign tx_head   = tx_tvalid ? tx_fifo_q[tx_rd_q] : '0;
  assign tx_tdata  = tx_head.data;
  assign tx_tlast  = tx_head.last;
  assign tx_tuser  = tx_head.user;
  assign tx_tdest  = tx_head.dest;

  // Completion record of a frame, or of a job that was not encoded
  always_comb begin
    cpl_push              = 1'b0;
    cpl_in                = '0;
    cpl_in.index          = {job_q.ring, job_q.slot};
    cpl_in.beat           = beats_sent_q != '0 || emit;
    cpl_in.rec.status     = status_q;
    cpl_in.rec.code_id    = job_q.code_id;
    cpl_in.rec.generation = job_q.generation;
    cpl_in.rec.tag        = job_q.tag;
    cpl_in.rec.desc_index = job_q.desc_index;
    cpl_in.rec.ring       = job_q.ring;
    if (job_skip) begin
      cpl_push = 1'b1;
      cpl_in.index = {next_q.ring, next_q.slot};
      cpl_in.beat = 1'b0;
      cpl_in.rec.status     = status_e'((next_q.status == ST_CODE_ECC_ERROR &&
                                        ring_aborting[next_q.ring]) ? ST_ABORTED : next_q.status);
      cpl_in.rec.code_id = next_q.code_id;
      cpl_in.rec.generation = next_q.generation;
      cpl_in.rec.tag = next_q.tag;
      cpl_in.rec.desc_index = next_q.desc_index;
      cpl_in.rec.ring = next_q.ring;
    end else if (frame_done || (state_q == OUT_DONE && cpl_room)) begin
      cpl_push = 1'b1;
    end
  end

  // A record leaves only after the last beat of its frame has left the port
  assign cpl_pop = out_rob_valid && rob_out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_rd_q     <= '0;
      cpl_wr_q     <= '0;
      cpl_count_q  <= '0;
      lasts_gone_q <= '0;
    end else begin
      if (cpl_push) cpl_wr_q <= cpl_wr_q + 1'b1;
      if (cpl_pop) cpl_rd_q <= cpl_rd_q + 1'b1;
      cpl_count_q <= cpl_count_q + CPL_COUNT_W'(cpl_push) - CPL_COUNT_W'(cpl_pop);
      lasts_gone_q <= lasts_gone_q + LASTS_W'(tx_pop && tx_tlast) -
          LASTS_W'(cpl_pop && cpl_fifo_q[cpl_rd_q].beat);
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_push) cpl_fifo_q[cpl_wr_q] <= cpl_in;
  end

  assign out_rob_valid = cpl_count_q != '0 && (!cpl_fifo_q[cpl_rd_q].beat || lasts_gone_q != '0);
  assign out_rob_index = cpl_fifo_q[cpl_rd_q].index;
  assign out_rob_rec   = cpl_fifo_q[cpl_rd_q].rec;
  assign unused_fields = ^{job_q, next_q};

endmodule
