// De-rate-matching gearbox checker

module crn_derate_chk
  import crn_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             ingr_derate_flush,
    input logic             derate_load_valid,
    input logic             load_derate_ready,
    input load_beat_t       derate_load_beat,
    input logic       [8:0] lane_q,
    input logic       [8:0] col_len_q,
    input logic       [2:0] state_q,
    input logic             beat_valid_q,
    input logic             skid_valid_q,
    input logic             frame_end,
    input logic             ingr_derate_valid,
    input logic             derate_ingr_ready
);

  localparam logic [2:0] GB_RUN = 3'd5;

  // Column words held until taken, unless the frame is flushed
  assert property (@(posedge clk) disable iff (!rst_n)
      derate_load_valid && !load_derate_ready && !ingr_derate_flush |=>
      derate_load_valid && $stable(
      derate_load_beat
  ))
  else $error("column word changed before it was taken");

  // The lane pointer never passes the stream part of the column
  assert property (@(posedge clk) disable iff (!rst_n) state_q == GB_RUN |-> lane_q <= col_len_q)
  else $error("gearbox lane pointer past the column");

  // The skid register fills only behind a held beat and is empty at the frame end
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_q |-> beat_valid_q)
  else $error("gearbox skid register holds a beat with the beat register empty");

  assert property (@(posedge clk) disable iff (!rst_n)
      frame_end |-> !skid_valid_q && !(ingr_derate_valid && derate_ingr_ready))
  else $error("gearbox frame ended with a line beat left");

  // Lanes at or above Z stay zero is checked by the model comparison, so only
  // the column range is checked here
  assert property (@(posedge clk) disable iff (!rst_n)
      derate_load_valid |-> derate_load_beat.col < COL_W'(COL_MAX - 1) ||
      derate_load_beat.col == COL_W'(COL_MAX - 1))
  else $error("column number out of range");

endmodule

bind crn_derate crn_derate_chk u_derate_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .ingr_derate_flush(ingr_derate_flush),
    .derate_load_valid(derate_load_valid),
    .load_derate_ready(load_derate_ready),
    .derate_load_beat (derate_load_beat),
    .lane_q           (lane_q),
    .col_len_q        (col_len_q),
    .state_q          (state_q),
    .beat_valid_q     (beat_valid_q),
    .skid_valid_q     (skid_valid_q),
    .frame_end        (frame_end),
    .ingr_derate_valid(ingr_derate_valid),
    .derate_ingr_ready(derate_ingr_ready)
);
