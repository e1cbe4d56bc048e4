// Code store checker

module crn_code_store_chk
  import crn_pkg::*;
#(
    parameter int NUM_CORES = 4
) (
    input logic clk,
    input logic rst_n,

    input logic         [  NUM_CORES-1:0]                  seq_code_req_valid,
    input logic         [  NUM_CORES-1:0][POOL_WORD_W-1:0] seq_code_req_word,
    input logic         [  NUM_CORES-1:0]                  code_seq_req_ready,
    input logic         [  NUM_CORES-1:0]                  code_seq_rsp_valid,
    input logic                                            chk_code_req_valid,
    input logic         [POOL_WORD_W-1:0]                  chk_code_req_word,
    input logic                                            code_chk_req_ready,
    input logic                                            code_chk_rsp_valid,
    input logic                                            enc_code_req_valid,
    input logic         [POOL_WORD_W-1:0]                  enc_code_req_word,
    input logic                                            code_enc_req_ready,
    input logic                                            code_enc_rsp_valid,
    input logic                                            regs_pool_req_valid,
    input logic                                            pool_regs_rsp_valid,
    input logic         [           15:0]                  pool_regs_corrected_count,
    input logic                                            code_log_valid,
    input fault_event_t                                    code_log_event,
    input logic                                            log_code_ready
);

  // Fixed pipeline from grant to answer
  localparam int RSP_LATENCY = 4;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // One grant per cycle
  a_one_grant :
  assert property ($onehot0({code_seq_req_ready, code_chk_req_ready, code_enc_req_ready}));

  // Requests hold until granted, and every grant is answered in order
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    a_seq_req_held :
    assert property (seq_code_req_valid[core] && !code_seq_req_ready[core] |=>
                     seq_code_req_valid[core] && $stable(
        seq_code_req_word[core]
    ));
    a_seq_word_range :
    assert property (seq_code_req_valid[core] |-> 32'(seq_code_req_word[core]) < POOL_WORDS);
    a_seq_ready_needs_valid :
    assert property (code_seq_req_ready[core] |-> seq_code_req_valid[core]);
    a_seq_answered :
    assert property (seq_code_req_valid[core] && code_seq_req_ready[core] |->
                     ##RSP_LATENCY code_seq_rsp_valid[core]);
    a_seq_answer_granted :
    assert property (code_seq_rsp_valid[core] |-> $past(
        seq_code_req_valid[core] && code_seq_req_ready[core], RSP_LATENCY
    ));
  end

  a_chk_req_held :
  assert property (chk_code_req_valid && !code_chk_req_ready |=> chk_code_req_valid && $stable(
      chk_code_req_word
  ));
  a_chk_word_range :
  assert property (chk_code_req_valid |-> 32'(chk_code_req_word) < POOL_WORDS);
  a_chk_answered :
  assert property (chk_code_req_valid && code_chk_req_ready |-> ##RSP_LATENCY code_chk_rsp_valid);
  a_chk_answer_granted :
  assert property (code_chk_rsp_valid |-> $past(
      chk_code_req_valid && code_chk_req_ready, RSP_LATENCY
  ));
  a_enc_req_held :
  assert property (enc_code_req_valid && !code_enc_req_ready |=> enc_code_req_valid && $stable(
      enc_code_req_word
  ));
  a_enc_answered :
  assert property (enc_code_req_valid && code_enc_req_ready |-> ##RSP_LATENCY code_enc_rsp_valid);

  // Window answers are single pulses to a held request
  a_window_pulse :
  assert property (pool_regs_rsp_valid |=> !pool_regs_rsp_valid);
  a_window_held :
  assert property (pool_regs_rsp_valid |-> $past(regs_pool_req_valid));

  // The corrected count only grows
  a_count_grows :
  assert property (pool_regs_corrected_count >= $past(pool_regs_corrected_count));

  // Log events hold until taken
  a_log_held :
  assert property (code_log_valid && !log_code_ready |=> code_log_valid && $stable(code_log_event));
  a_log_source :
  assert property (code_log_valid |-> code_log_event.source == MEM_CODE);
  a_log_kind :
  assert property (code_log_valid |->
                   code_log_event.kind inside {FK_CODE_CORRECTED, FK_CODE_UNCORR});

endmodule
