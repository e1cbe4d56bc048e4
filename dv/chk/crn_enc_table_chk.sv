// Encoder table checker

module crn_enc_table_chk
  import crn_pkg::*;
  import crn_enc_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        busy_q,
    input logic [       ENC_BANKS-1:0] build_bank_q,
    input logic [       ENC_BANKS-1:0] fill_copy_q,
    input logic                        in_tbl_build_valid,
    input logic                        core_tbl_rd_en,
    input logic [      ENC_BANK_W-1:0] pack_tbl_rd_bank,
    input logic                        code_enc_rsp_valid,
    input logic [                 2:0] rsp_count_q,
    input logic [                 2:0] credit_used_q,
    input logic                        rsp_pop,
    input logic                        word_valid,
    input logic                        place_valid_q,
    input logic                        place_last_q,
    input logic                        place_pop,
    input logic                        place_done,
    input logic [ENTRIES_PER_WORD-1:0] entry_grant,
    input code_rsp_t [               3:0] rsp_q,
    input logic [                 1:0] rsp_rd_q,
    input code_rsp_t                   head_q
);

  // Builds start only while idle, and the core never reads the bank being built
  a_build_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) in_tbl_build_valid |-> !busy_q);

  a_no_read_of_build_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_tbl_rd_en && busy_q |-> !build_bank_q[pack_tbl_rd_bank]);

  // A build has exactly one bank, and its fill counts are copied into that
  // bank as the last word enters the second stage
  a_build_bank_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q |-> $onehot(build_bank_q));

  a_copy_of_last_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_copy_q != '0 |-> fill_copy_q == build_bank_q && place_valid_q && place_last_q);

  // Responses always find room
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) credit_used_q <= 3'd4);

  a_rsp_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      code_enc_rsp_valid |-> rsp_count_q < 3'd4 || rsp_pop);

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      code_enc_rsp_valid |-> credit_used_q > rsp_count_q);

  // A resolved word places an entry or leaves in every cycle, and the head
  // word moves into the second stage whenever that stage is free
  a_word_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      place_valid_q |-> entry_grant != '0 || place_pop);

  a_word_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_valid && (!place_valid_q || place_pop) |-> rsp_pop);

  // The registered head word is the queue's head, and zero while the queue is empty
  a_head_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_q == (rsp_count_q != 3'd0 ? rsp_q[rsp_rd_q] : '0));

  a_idle_queue_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !busy_q |-> rsp_count_q == 3'd0);

  // Both stages hold words of the build in progress only, and the build ends
  // with no word queued or requested
  a_place_in_build :
  assert property (@(posedge clk) disable iff (!rst_n) place_valid_q |-> busy_q);

  a_done_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      place_done |-> rsp_count_q == 3'd0 && credit_used_q == 3'd0 && !word_valid);

endmodule

bind crn_enc_table crn_enc_table_chk u_enc_table_chk (.*);
