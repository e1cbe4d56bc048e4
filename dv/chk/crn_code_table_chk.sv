// Code table checker

module crn_code_table_chk
  import crn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                                     regs_code_commit,
    input logic                                                     regs_code_invalidate,
    input logic                                                     code_regs_busy,
    input logic                                                     code_regs_done,
    input check_result_e                                            code_regs_result,
    input logic                                                     code_disp_valid,
    input code_params_t                                             code_disp_params,
    input logic          [NUM_CODES-1:0]                            cur_valid_q,
    input logic          [NUM_CODES-1:0][                GEN_W-1:0] cur_gen_q,
    input logic          [NUM_CODES-1:0][$clog2(ROB_RECORDS+1)-1:0] cur_jobs_q,
    input logic          [NUM_CODES-1:0][$clog2(ROB_RECORDS+1)-1:0] prev_jobs_q
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // The register block holds commits back while a validation runs
  a_commit_idle :
  assert property (regs_code_commit |-> !code_regs_busy);
  a_invalidate_idle :
  assert property (regs_code_invalidate |-> !code_regs_busy);

  // Results are reported when idle and name a known outcome
  a_done_idle :
  assert property (code_regs_done |-> !code_regs_busy);
  a_result_known :
  assert property (code_regs_done |-> code_regs_result <= CHK_ECC);

  // A valid code always carries a generation
  a_lookup_generation :
  assert property (code_disp_valid |-> code_disp_params.generation != '0);

  // Job counts stay within the reorder buffer
  for (genvar code = 0; code < NUM_CODES; code++) begin : g_code
    a_cur_jobs :
    assert property (32'(cur_jobs_q[code]) <= ROB_RECORDS);
    a_prev_jobs :
    assert property (32'(prev_jobs_q[code]) <= ROB_RECORDS);
    a_invalid_idle :
    assert property (!cur_valid_q[code] |-> cur_jobs_q[code] == '0);
    a_generation :
    assert property (cur_valid_q[code] |-> cur_gen_q[code] != '0);
  end

endmodule
