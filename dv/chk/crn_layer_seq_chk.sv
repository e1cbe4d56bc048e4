// Layer sequencer checker

module crn_layer_seq_chk
  import crn_pkg::*;
#(
    parameter  int PREFETCH   = 32,
    localparam int BUF_WORDS  = PREFETCH / ENTRIES_PER_WORD,
    localparam int BUF_CNT_W  = $clog2(BUF_WORDS + 1),
    localparam int DROP_CNT_W = $clog2(2 * BUF_WORDS + 2)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          seq_start,
    input logic        [ENTRY_CNT_W-1:0] seq_count,
    input logic                          seq_stop,
    input logic                          seq_code_req_valid,
    input logic        [POOL_WORD_W-1:0] seq_code_req_word,
    input logic                          code_seq_req_ready,
    input logic                          code_seq_rsp_valid,
    input logic                          seq_pipe_valid,
    input code_entry_t                   seq_pipe_entry,
    input logic        [ENTRY_CNT_W-1:0] seq_pipe_index,
    input logic                          seq_pipe_first,
    input logic                          pipe_seq_ready,
    input logic                          seq_running_q,
    input logic        [ENTRY_CNT_W-1:0] seq_last_index_q,
    input logic        [  BUF_CNT_W-1:0] buf_count_q,
    input logic        [  BUF_CNT_W-1:0] req_credit_q,
    input logic        [  BUF_CNT_W-1:0] req_live_q,
    input logic        [ DROP_CNT_W-1:0] rsp_drop_q,
    input logic                          rsp_push
);

  logic [ENTRY_CNT_W-1:0] stream_next_q;
  logic                   pipe_transfer;

  assign pipe_transfer = seq_pipe_valid && pipe_seq_ready;

  // Index expected on the next transfer of the job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_next_q <= '0;
    end else if (seq_start || seq_stop) begin
      stream_next_q <= '0;
    end else if (pipe_transfer) begin
      stream_next_q <= (seq_pipe_index == seq_last_index_q) ? '0 : seq_pipe_index + 1'b1;
    end
  end

  // Job commands
  a_start_count :
  assert property (@(posedge clk) !rst_n || !seq_start || seq_count != '0);

  a_start_stop_apart :
  assert property (@(posedge clk) !rst_n || !(seq_start && seq_stop));

  // Request handshake holds until granted
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_code_req_valid && !code_seq_req_ready |=>
      seq_code_req_valid && $stable(
      seq_code_req_word
  ));

  // Entry stream holds until taken, unless flushed
  a_pipe_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_pipe_valid && !pipe_seq_ready && !seq_start && !seq_stop |=>
      seq_pipe_valid && $stable(
      seq_pipe_entry
  ) && $stable(
      seq_pipe_index
  ) && $stable(
      seq_pipe_first
  ));

  // Entries in order, wrapping after the last
  a_pipe_order :
  assert property (@(posedge clk) !rst_n || !pipe_transfer || seq_pipe_index == stream_next_q);

  a_pipe_first :
  assert property (@(posedge clk)
      !rst_n || !seq_pipe_valid || seq_pipe_first == (seq_pipe_index == '0));

  a_pipe_index_range :
  assert property (@(posedge clk) !rst_n || !seq_pipe_valid || seq_pipe_index <= seq_last_index_q);

  a_pipe_running :
  assert property (@(posedge clk) !rst_n || !seq_pipe_valid || seq_running_q);

  // Buffer never overflows, credit covers everything in flight
  a_buf_room :
  assert property (@(posedge clk) !rst_n || !rsp_push || int'(buf_count_q) < BUF_WORDS);

  a_credit_range :
  assert property (@(posedge clk) !rst_n || int'(req_credit_q) <= BUF_WORDS);

  a_credit_cover :
  assert property (@(posedge clk)
      !rst_n || int'(buf_count_q) + int'(req_live_q) <= int'(req_credit_q));

  // Every response was owed
  a_rsp_owed :
  assert property (@(posedge clk)
      !rst_n || !code_seq_rsp_valid || req_live_q != '0 || rsp_drop_q != '0);

  a_drop_range :
  assert property (@(posedge clk) !rst_n || int'(rsp_drop_q) < (1 << DROP_CNT_W) - 1);

  // Stream seen to wrap
  c_wrap :
  cover property (@(posedge clk) pipe_transfer && seq_pipe_index == seq_last_index_q);

endmodule
