// Egress checker

module crn_enc_out_chk
  import crn_pkg::*;
  import crn_enc_pkg::*;
#(
    parameter int LANES = LANES_MAX,
    parameter int TX_DEPTH = 8,
    parameter int BUF_W = ((LANES > STREAM_W) ? LANES : STREAM_W) + STREAM_W,
    localparam int FILL_W = $clog2(BUF_W + 1),
    localparam int TX_COUNT_W = $clog2(TX_DEPTH + 1),
    localparam int LEAD_W = $clog2(TX_DEPTH - 1),
    localparam int TX_BEATS_W = LEN_W - $clog2(STREAM_W) + 1
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      tx_tvalid,
    input logic                      tx_tready,
    input logic     [  STREAM_W-1:0] tx_tdata,
    input logic                      tx_tuser,
    input logic     [    RING_W-1:0] tx_tdest,
    input logic                      tx_tlast,
    input logic                      out_rob_valid,
    input logic                      rob_out_ready,
    input logic     [ROB_ADDR_W-1:0] out_rob_index,
    input cpl_rec_t                  out_rob_rec,
    input logic     [TX_COUNT_W-1:0] tx_count_q,
    input logic     [    FILL_W-1:0] fill_q,
    input logic                      emit,
    input logic                      emit_last,
    input logic                      emit_two,
    input logic                      emit_last_two,
    input logic     [    LEAD_W-1:0] lead_q,
    input logic                      tx_push,
    input logic     [     BUF_W-1:0] buf_q,
    input logic     [TX_BEATS_W-1:0] beats_sent_q,
    input logic     [TX_BEATS_W-1:0] beats_total,
    input enc_job_t                  job_q,
    input logic     [FILL_W-1:0]     fill_after,
    input logic     [           2:0] lasts_gone_q,
    input logic     [           1:0] cpl_count_q,
    input logic     [TX_COUNT_W-1:0] ahead_q,
    input logic                      unsent_cut,
    input logic                      abort_cut,
    input logic                      any_take,
    input logic     [       Z_W-1:0] core_out_keep
);

  logic [STREAM_W-1:0] tail_mask;

  // Egress handshake
  a_tx_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_tvalid && !tx_tready |=> tx_tvalid && $stable(
      tx_tdata
  ) && $stable(
      tx_tlast
  ) && $stable(
      tx_tuser
  ) && $stable(
      tx_tdest
  ));

  a_tuser_only_on_tlast :
  assert property (@(posedge clk) disable iff (!rst_n) tx_tvalid && tx_tuser |-> tx_tlast);

  // Record handshake
  a_rob_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_rob_valid && !rob_out_ready |=> out_rob_valid && $stable(
      out_rob_rec
  ) && $stable(
      out_rob_index
  ));

  // Every popped last beat has a record waiting or about to be queued
  a_lasts_bound :
  assert property (@(posedge clk) disable iff (!rst_n) lasts_gone_q <= 3'd3);

  a_cpl_bound :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_count_q <= 2'd2);

  // The last beat of a frame empties the gearbox, so the next frame starts aligned
  a_last_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
      emit && (emit_last || (emit_two && emit_last_two)) |-> fill_after == '0);

  // A second beat is queued only beside a first one of the same frame, and
  // only while the gearbox holds more than one beat
  a_two_after_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      emit_two |-> emit && !emit_last && fill_q > FILL_W'(STREAM_W));


  // Queues and gearbox
  a_tx_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) tx_count_q <= TX_COUNT_W'(TX_DEPTH));

  // Past two beats the queue grows only by the lead that double beats built
  // while the port took every beat, and a beat held waiting drops the lead
  a_tx_queue_lead :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_count_q >= TX_COUNT_W'(2) + TX_COUNT_W'(lead_q) |-> !tx_push);

  a_lead_drop :
  assert property (@(posedge clk) disable iff (!rst_n) tx_tvalid && !tx_tready |=> lead_q == '0);

  // Beats of earlier frames are counted within the queue, and a frame cut
  // behind them leaves no beat to end with a discard beat
  a_ahead_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ahead_q <= tx_count_q);

  a_unsent_no_discard :
  assert property (@(posedge clk) disable iff (!rst_n) unsent_cut |=> beats_sent_q == '0);

  // An abort of a frame on the port leaves only the beat offered and not taken
  a_abort_keeps_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_cut && ahead_q == '0 |=> tx_count_q == TX_COUNT_W'($past(
      tx_tvalid && !tx_tready
  )));

  a_fill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fill_q < FILL_W'(BUF_W));

  // The buffer holds a double push and a column behind a partial beat
  if (BUF_W < 2 * STREAM_W || BUF_W < LANES + STREAM_W) begin : g_buf_check
    $error("the gearbox buffer must hold two beats and a column behind a partial beat");
  end

  // Count in 32 bits, so that a fill count that wraps cannot hide an overflow
  a_take_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      any_take |-> 32'(fill_after) + 32'(core_out_keep) < BUF_W);

  // Port fields are low while no beat is offered
  a_tx_idle_low :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tx_tvalid |-> !tx_tlast && !tx_tuser && tx_tdata == '0 && tx_tdest == '0);

  a_beats_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      emit |-> beats_sent_q < beats_total && (!emit_two || beats_sent_q + 1'b1 < beats_total));

  // Bits past E are zero on the last beat
  always_comb begin
    tail_mask = '0;
    if (job_q.length[5:0] != '0) tail_mask = {STREAM_W{1'b1}} << job_q.length[5:0];
  end

  a_tail_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      emit && emit_last |-> (buf_q[STREAM_W-1:0] & tail_mask) == '0);

  a_tail_zero_two :
  assert property (@(posedge clk) disable iff (!rst_n)
      emit_two && emit_last_two |-> (buf_q[2*STREAM_W-1:STREAM_W] & tail_mask) == '0);

endmodule

bind crn_enc_out crn_enc_out_chk #(
    .LANES(LANES),
    .BUF_W(BUF_W),
    .TX_DEPTH(TX_DEPTH)
) u_enc_out_chk (.*);
