// Code validator checker

module crn_code_check_chk
  import crn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   tbl_chk_start,
    input logic                   chk_tbl_busy,
    input logic                   chk_tbl_done,
    input logic                   chk_code_req_valid,
    input logic [POOL_WORD_W-1:0] chk_code_req_word,
    input logic                   code_chk_req_ready,
    input logic                   code_chk_rsp_valid,
    input logic [            1:0] outstanding_q,
    input logic [            1:0] fifo_fill_q
);

  // Longest validation: 640 entries, one per cycle, plus the word fetches
  localparam int BUSY_MAX = 2000;

  int busy_cycles;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) busy_cycles <= 0;
    else busy_cycles <= chk_tbl_busy ? busy_cycles + 1 : 0;
  end

  a_start_idle :
  assert property (tbl_chk_start |-> !chk_tbl_busy);
  a_done_idle :
  assert property (chk_tbl_done |-> !chk_tbl_busy);
  a_finishes :
  assert property (busy_cycles < BUSY_MAX);

  // Requests hold, and never outrun the word buffer
  a_req_held :
  assert property (chk_code_req_valid && !code_chk_req_ready |=> chk_code_req_valid && $stable(
      chk_code_req_word
  ));
  a_req_busy :
  assert property (chk_code_req_valid |-> chk_tbl_busy);
  a_rsp_expected :
  assert property (code_chk_rsp_valid |-> outstanding_q != '0);
  a_buffer_room :
  assert property (32'(outstanding_q) + 32'(fifo_fill_q) <= 2);

endmodule
