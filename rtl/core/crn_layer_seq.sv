// Layer sequencer, streams a code's entries once per iteration

module crn_layer_seq
  import crn_pkg::*;
#(
    parameter int PREFETCH = 32
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           seq_start,
    input  logic        [POOL_ENTRY_W-1:0] seq_base,
    input  logic        [ ENTRY_CNT_W-1:0] seq_count,
    input  logic                           seq_stop,
    output logic                           seq_code_req_valid,
    output logic        [ POOL_WORD_W-1:0] seq_code_req_word,
    input  logic                           code_seq_req_ready,
    input  logic                           code_seq_rsp_valid,
    input  code_rsp_t                      code_seq_rsp,
    output logic                           seq_pipe_valid,
    output code_entry_t                    seq_pipe_entry,
    output logic        [ ENTRY_CNT_W-1:0] seq_pipe_index,
    output logic                           seq_pipe_first,
    output logic                           seq_pipe_uncorrectable,
    input  logic                           pipe_seq_ready
);

  localparam int SLOT_W = $clog2(ENTRIES_PER_WORD);
  localparam int BUF_WORDS = PREFETCH / ENTRIES_PER_WORD;
  localparam int BUF_PTR_W = (BUF_WORDS > 1) ? $clog2(BUF_WORDS) : 1;
  localparam int BUF_CNT_W = $clog2(BUF_WORDS + 1);
  localparam int WORD_OFS_W = ENTRY_CNT_W - SLOT_W;
  // Responses still owed to a stopped job: the live ones plus one pending
  // request, so twice the buffer is ample
  localparam int DROP_CNT_W = $clog2(2 * BUF_WORDS + 2);

  // Job registers
  logic                        seq_running_q;
  logic      [POOL_WORD_W-1:0] seq_base_word_q;
  logic      [ENTRY_CNT_W-1:0] seq_last_index_q;
  logic      [ WORD_OFS_W-1:0] seq_last_word_q;

  // Request side
  logic                        req_grant;
  logic                        req_issue;
  logic                        req_stale_q;
  logic      [ WORD_OFS_W-1:0] req_offset_q;
  logic      [  BUF_CNT_W-1:0] req_credit_q;
  logic      [  BUF_CNT_W-1:0] req_live_q;
  logic      [ DROP_CNT_W-1:0] rsp_drop_q;
  logic                        rsp_drop;
  logic                        rsp_push;

  // Word buffer
  code_rsp_t                   buf_word_q       [BUF_WORDS];
  logic      [  BUF_PTR_W-1:0] buf_wr_ptr_q;
  logic      [  BUF_PTR_W-1:0] buf_rd_ptr_q;
  logic      [  BUF_CNT_W-1:0] buf_count_q;
  logic                        buf_pop;
  code_rsp_t                   buf_head;

  // Entry stream
  logic                        seq_flush;
  logic                        out_load;
  logic      [ENTRY_CNT_W-1:0] out_index_q;
  logic      [     SLOT_W-1:0] out_slot;
  logic                        out_last_of_word;

  assign seq_flush = seq_start || seq_stop;

  // Job setup
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_running_q    <= 1'b0;
      seq_base_word_q  <= '0;
      seq_last_index_q <= '0;
      seq_last_word_q  <= '0;
    end else if (seq_flush) begin
      seq_running_q    <= seq_start;
      seq_base_word_q  <= POOL_WORD_W'(seq_base >> SLOT_W);
      seq_last_index_q <= seq_count - 1'b1;
      seq_last_word_q  <= WORD_OFS_W'((seq_count - 1'b1) >> SLOT_W);
    end
  end

  // Issue a word request while the buffer has room for it and everything in
  // flight
  assign req_grant = seq_code_req_valid && code_seq_req_ready;
  assign req_issue = seq_running_q && !seq_flush && (!seq_code_req_valid || req_grant) &&
      (req_credit_q < BUF_CNT_W'(BUF_WORDS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_code_req_valid <= 1'b0;
      seq_code_req_word  <= '0;
      req_offset_q       <= '0;
    end else if (seq_flush) begin
      seq_code_req_valid <= seq_code_req_valid && !req_grant;
      req_offset_q       <= '0;
    end else if (req_issue) begin
      seq_code_req_valid <= 1'b1;
      seq_code_req_word  <= seq_base_word_q + POOL_WORD_W'(req_offset_q);
      req_offset_q       <= (req_offset_q == seq_last_word_q) ? '0 : req_offset_q + 1'b1;
    end else if (req_grant) begin
      seq_code_req_valid <= 1'b0;
    end
  end

  // A request left waiting at a flush cannot be withdrawn, so it is marked
  // stale and its response is dropped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_stale_q <= 1'b0;
    end else if (seq_flush) begin
      req_stale_q <= seq_code_req_valid && !req_grant;
    end else if (req_grant) begin
      req_stale_q <= 1'b0;
    end
  end

  // Buffer credit, one per word requested and not yet popped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_credit_q <= '0;
    end else if (seq_flush) begin
      req_credit_q <= '0;
    end else if (req_issue || buf_pop) begin
      req_credit_q <= req_credit_q + BUF_CNT_W'(req_issue) - BUF_CNT_W'(buf_pop);
    end
  end

  // Count responses owed, live and stale. Responses return in grant order, and
  // every stale grant precedes every live one.
  assign rsp_drop = code_seq_rsp_valid && (rsp_drop_q != '0);
  assign rsp_push = code_seq_rsp_valid && (rsp_drop_q == '0) && !seq_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_live_q <= '0;
      rsp_drop_q <= '0;
    end else if (seq_flush) begin
      req_live_q <= '0;
      rsp_drop_q <= rsp_drop_q + DROP_CNT_W'(req_live_q) + DROP_CNT_W'(req_grant) -
          DROP_CNT_W'(code_seq_rsp_valid);
    end else begin
      req_live_q <= req_live_q + BUF_CNT_W'(req_grant && !req_stale_q) -
          BUF_CNT_W'(code_seq_rsp_valid && !rsp_drop);
      rsp_drop_q <= rsp_drop_q + DROP_CNT_W'(req_grant && req_stale_q) - DROP_CNT_W'(rsp_drop);
    end
  end

  // Word buffer
  always_ff @(posedge clk) begin
    if (rsp_push) buf_word_q[buf_wr_ptr_q] <= code_seq_rsp;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_wr_ptr_q <= '0;
      buf_rd_ptr_q <= '0;
      buf_count_q  <= '0;
    end else if (seq_flush) begin
      buf_wr_ptr_q <= '0;
      buf_rd_ptr_q <= '0;
      buf_count_q  <= '0;
    end else begin
      if (rsp_push) buf_wr_ptr_q <= next_ptr(buf_wr_ptr_q);
      if (buf_pop) buf_rd_ptr_q <= next_ptr(buf_rd_ptr_q);
      if (rsp_push || buf_pop) begin
        buf_count_q <= buf_count_q + BUF_CNT_W'(rsp_push) - BUF_CNT_W'(buf_pop);
      end
    end
  end

  function automatic logic [BUF_PTR_W-1:0] next_ptr(input logic [BUF_PTR_W-1:0] ptr);
    return (ptr == BUF_PTR_W'(BUF_WORDS - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Pick the next entry from the head word
  assign buf_head = buf_word_q[buf_rd_ptr_q];
  assign out_slot = out_index_q[SLOT_W-1:0];
  assign out_last_of_word = (out_slot == SLOT_W'(ENTRIES_PER_WORD - 1)) ||
      (out_index_q == seq_last_index_q);
  assign out_load = seq_running_q && !seq_flush && (buf_count_q != '0) &&
      (!seq_pipe_valid || pipe_seq_ready);
  assign buf_pop = out_load && out_last_of_word;

  // Entry output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_pipe_valid <= 1'b0;
      out_index_q    <= '0;
    end else if (seq_flush) begin
      seq_pipe_valid <= 1'b0;
      out_index_q    <= '0;
    end else if (out_load) begin
      seq_pipe_valid <= 1'b1;
      out_index_q    <= (out_index_q == seq_last_index_q) ? '0 : out_index_q + 1'b1;
    end else if (pipe_seq_ready) begin
      seq_pipe_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      seq_pipe_entry         <= buf_head.entry[out_slot];
      seq_pipe_uncorrectable <= buf_head.uncorrectable[out_slot];
      seq_pipe_index         <= out_index_q;
      seq_pipe_first         <= (out_index_q == '0);
    end
  end

endmodule
