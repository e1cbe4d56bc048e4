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
    input logic       [2:0] state_q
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
    .state_q          (state_q)
);
